Formal proofs
=============

``make formal`` runs SymbiYosys on the formal build (16-bit addresses, stride 2,
16 buckets). Each property is also a concurrent assertion in a checker of
``rtl/chk/``, so every simulation checks it too, and the test plan's Formal
proofs section names them.

The lookup proof runs on ``gbl_top`` itself. It keeps the lookup path as built
and frees everything that reaches it only as data: every table's read data is
a free input at its RAM wrapper, and initialization, the route unit, the group
engine, the scrubber, the command dispatcher, the registers, the next-hop
share and the long-prefix engine are black boxes with free outputs. None of
them drives a lookup's valid, key id or timing, so this is the smallest cut
that still holds all of the pipeline's control, and the proof holds whatever
those units do. The pipe task proves the FIFO write timing on the real
pipeline, and the order task assumes exactly that timing with the pipeline
units cut away, which keeps both tasks short.

Every ``.sby`` file reads the formal build's file list, ``rtl/gbl_formal.f``, and
copies ``rtl/`` whole, so a module added to the build reaches every proof
without an edit of the proofs.

The route commit check (``formal/gbl_route_commit_fv.sv``) runs the route engine
with the trie walk's node banks and their port arbiters as built, and a result
memory read two clocks after the walk as the merge reads it. It keeps the route
set of one watched key and asserts that a lookup of that key returns, with no
parity trap, the longest match of the route set after one of the commands
between the last one done when it started and the last one accepted when it
left. The engine's state makes each bounded step costly. With the real
allocator, even one add on a fixed key took 20 s and more for each step past
35, and over a minute past 45, far from the depth of about 150 that a delete, a
modify or an add over an existing route needs (a setup add, then the command,
its commit and the lookups in flight across it). So the harness can put a model
allocator in place of ``gbl_node_alloc``, one that hands out any block that is
neither in use nor draining, which is the rule ``gbl_alloc_pool`` checks, and the
add task checks one case: one add of any length and forwarding index on a fixed
key's path into empty tables, with up to four lookups of the key at any clocks,
to depth 66. Its cover task (11 minutes) reaches the add done at step 33, and
at step 55 a lookup that started before the add was done and returns the new
route. The add task has not run to its depth. On this shared machine it checked
every step up to 55 without a failure in 29 minutes, a step then took four
minutes, and we stopped it, so it is not a pass and property 1 of the
requirements is not proved. In simulation the checker ``gbl_route_commit_chk``
makes the same check on every lookup of every top-level test, against a model
of all trie routes, with the real allocator.

The long-prefix bound check (``formal/gbl_long_prefix_bound_fv.sv``) runs the
long-prefix engine alone. Every word its tables return is a free input, so the
proof holds for any contents, and each grant comes within the wait that the
grant proofs give, 48 clocks on the ternary table and 49 on a host way, with
the read latency of the RTL. It asserts the two engine bounds of the interface
specification at the completion. The harness gives each engine state the
latest clock at which it can be entered and the longest it can last, and
those helper assertions make the bound inductive at depth 4. With each
bound one clock lower in a copy of the harness, the induction fails on the
bound assertion, so the stated bounds are the tightest that these helpers
give, though not shown to be reached. With the engine's longest path raised
to nine moves in a copy of the RTL, the proof no longer passes. The cover
task grants every request at once and reaches the new route's write after a
one-move search at step 32, after a walk of two moves at step 48, and that
walk's completion with status ok at step 49, the steps that the engine's
states give with no grant wait (13 minutes, run by hand).

The route bound check (``formal/gbl_route_bound_fv.sv``) runs the route
engine as built, with its walk, plan, back end, node and result copiers,
reconversion and reclaim walk. Every word its tables return is a free input.
The allocator is replaced by a model that takes one request at a time,
answers it within ``a`` clocks and accepts a free within ``f``, where ``a``
and ``f`` are free inputs held from reset (up to 255). That answer time is an
assumption, because no proof bounds the real allocator's. The root table
grants within 48 clocks, the wait of ``gbl_port_grant`` prove. Every other
port grants within 147 clocks, three waits of ``gbl_port_grant`` prove_early,
because the route unit shares it with the allocator and a locked
read-modify-write of the allocator can pass two accesses ahead. That rule of
the share is asserted in simulation by ``gbl_mnt_share_chk``, not proved. A
read returns two clocks after its grant, and every lookup retires exactly 46
clocks after its admission, which is the timing that ``gbl_lookup_order`` pipe
proves, so every drain mark passes within 46 clocks. Commands arrive at any
time. The harness tracks one that the engine accepts while it holds no other
command, with its back end and reclaim walk idle, and asserts that its
completion is offered within the bound of its class in the interface
specification, and that every table request stays up and unchanged until its
grant. The next command can be accepted and walk meanwhile.

The bound is not proved. The pdr task (``make formal-route-bound``, outside
CI) ran for 47 minutes on the shared machine without an answer, its deepest
frame 28 and no counterexample, so it is a failure and is listed in the known
issues. An earlier form of the harness, which let no other command into the
engine, found in 2 minutes a request that changed its fill bit while waiting.
No unit of the engine ever sets that bit, and every flop behind it only holds
its reset value of zero, yet the bit is free in the model. We have not found
which step of the script frees it, and other fields that a unit never writes
after reset (the reclaim walk's write enable and data) may be free in the
same way. The hold assertion leaves the fill bit out. With that change the
earlier form ran for 15 minutes, to frame 39 without a counterexample, before
we stopped it. The prove task, k-induction to depth 8 with no helper
assertions, passes its base case and fails its step on the hold assertion of
a node bank, from a state that no run reaches (112 s). It needs helper
assertions on the state of every unit, as the long-prefix harness has, and
none were written. The cover task grants every request at once. In 25
minutes it reached a prune and a modify completed with status ok at step 25
and a delete at step 26, and its time-out stopped it at step 26 before an add
was reached. No bounded check reaches any of the bounds, which are thousands of clocks
deep. In simulation the checker ``gbl_route_bound_chk`` asserts the
same bounds on every command that the engine accepts while it holds no other,
with the real allocator and tables, and it adds the clocks in which the engine
waits for an allocator answer or a free, or a grant waits past the limits
above. With the add bound lowered to 20 clocks in a copy of the checker,
``route_engine small add_delete`` and ``top small route_add_delete`` fail on
it.

.. list-table::
   :header-rows: 1
   :widths: 22 50 14 14

   * - task
     - property
     - mode
     - wall, CPU
   * - ``gbl_lookup_order`` pipe
     - each key reaches the result FIFO exactly 46 clocks after acceptance with its own key id, and lookups leave every table one clock in 16
     - k-induction
     - 141 s, 48 s
   * - ``gbl_lookup_order`` order
     - every accepted key yields exactly one result, in order, through admission, credits, the FIFO and output backpressure
     - k-induction
     - 92 s, 22 s
   * - ``gbl_admit_order`` prove
     - the same on ``gbl_admit`` alone with any in-order pipeline
     - k-induction
     - 56 s, 18 s
   * - ``gbl_port_grant`` prove
     - a held maintenance request is granted within 48 clocks, 96 through the next-hop share
     - property-directed reachability
     - 51 s, 24 s
   * - ``gbl_port_grant`` prove_early
     - the same within 49 and 98 clocks where the port is chosen a clock early
     - property-directed reachability
     - 216 s, 55 s, see below
   * - ``gbl_cmd_bound`` prove
     - every command the dispatcher executes completes within the bound of the interface specification, with the grant waits of both ``gbl_port_grant`` tasks and each table's read latency
     - k-induction
     - 216 s, 216 s, see below
   * - ``gbl_long_prefix_bound`` prove
     - every long-prefix command completes within the bound of the interface specification after the engine accepts it, with the grant waits of both ``gbl_port_grant`` tasks, each table's read latency and any table contents; a command that moves no resident within the lower one
     - k-induction
     - 23 s, 23 s, see below
   * - ``gbl_group_keep`` keep
     - a member add, remove or weight pass keeps every surviving owner
     - k-induction
     - 7 s, 4 s
   * - ``gbl_group_keep`` aging
     - an aging visit moves only a bucket that was idle with no hit up to its write
     - k-induction
     - 3 s, 2 s
   * - ``gbl_alloc_pool`` node
     - the level-1 node pool never hands out a block in use
     - bounded, depth 40
     - 212 s, 164 s at depth 32
   * - ``gbl_alloc_pool`` result
     - the result pool never hands out a block in use
     - bounded, depth 40
     - 72 s, 59 s
   * - ``gbl_alloc_pool`` node_reach, result_reach
     - a drained block is handed out again within the depth (expected to fail, and does)
     - bounded, depth 40
     - 35 s, 34 s and 20 s, 20 s at depth 32
   * - ``gbl_route_bound`` pdr (``make formal-route-bound``)
     - a route add, delete, modify or prune that the engine accepts with no other command in it completes within the bound of the interface specification, with the allocator's answer time free
     - property-directed reachability
     - not finished, stopped after 47 min with frame 28 its deepest and no counterexample
   * - ``gbl_route_commit`` add (by hand)
     - a lookup in flight across an add's commit returns the old or the new longest match
     - bounded, depth 66
     - not finished, stopped after step 55 at 29 min


The times are from one ``make formal`` run, on the tree before the RAM wrapper's
group registers, on a shared 8-core machine with a load average between 15
and 23. The whole run took 19.9 minutes of wall time and 11.8 CPU-minutes, one
task at a time. After the result memory's request moved a clock ahead and the
arbiter's early choice got its own proof, ``gbl_lookup_order`` pipe and order
and ``gbl_port_grant`` prove and prove_early were run again and passed (the
prove_early time is from that run). When the harness of ``gbl_cmd_bound`` took
the early grant waits, the host table ways' read latency and the raised
bounds, its prove task was run again alone, with the command that `make
formal` uses, and passed (the time is from that run, at a load average
between 14 and 19). The task ``gbl_long_prefix_bound`` prove was added
later and run alone by ``make formal FORMAL_TASKS=gbl_long_prefix_bound:prove``,
at a load average of about 26. The allocator tasks went to depth 40 when
the pools began to pause after each block of their build, and were run again
then. The bounded tasks ``gbl_group_keep`` bmc
(depth 16) and scan (depth 20), ``gbl_route_commit`` add and every cover task
stay in their ``.sby`` files and are run by hand. The cover tasks reach a tagged
result (step 48), a share wait of 95 clocks, a next-hop write's completion,
a host table way's word returning for the tracked raw read (step 7, run with
the new harness) and a moved bucket. The cover task of the early choice, ``gbl_port_grant``
cover_early, has not been run.
