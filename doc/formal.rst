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

The group bound checks prove the completion bounds of every group command in
three layers, each on the formal build with free table words and the grant
waits of the grant proofs (48 clocks on the group, bucket and activity tables,
49 on the member tables, 98 on next-hop copy A). ``gbl_group_bound`` runs the
bucket unit alone and proves that a pass of each mode (fill, swap, add or
weight, remove) ends within 301 clocks a bucket plus 251, and an aging visit
within 468, for any size the unit is given and any below-quota map.
``gbl_group_quota_bound`` runs the quota unit alone and proves that a command's
member passes end within 416 clocks a member row plus 153, and a clear within
51 a row plus 153, for any nonzero member limit. Its paused task proves the
scan's unit quiet 99 clocks into a pause, and its zero task proves that with
a member limit of zero the first pass never ends. The engine therefore never
starts a pass with that limit. A swap of such a group is refused at its checks
and the scan passes over it. ``gbl_group_engine_bound``
runs the group engine with those three units cut out by the script and held
only to what their proofs show, with the sequencer, scan walk, aging timer and
occupancy record as built. It proves the bounds of the interface
specification's group table, counted from the first clock a command is
presented while no other command runs, with one aging step in the way, for
any group entry, a member limit of zero included. Every task also asserts
that the command's quota unit is never started with a member limit of zero
(``h_quota_bounded``). The scan's quota unit is held only to its pause, so
for the scan this is seen in simulation only (``group_engine
scan_zero_limit``). Each
harness gives every state an upper bound on the clocks left, taken from the
remaining grant waits, and asserts that this falls by at least one a clock,
which makes each bound inductive at depth 2. With one clock less in the
engine harness's fixed part, the remove task's induction fails. The unit
bounds keep a few clocks of slack: the bucket remove task also proves with 300
clocks a bucket, and the member passes with 261 for the second pass of a row.
The engine's cover tasks, run by hand after the zero member limit was
refused, reach a completion with status ok for a remove (step 13), a delete
(step 18, where the tree before reached it at step 21), a create (step 33)
and a swap (step 36), and a remove that waited for an aging visit (step 22),
in 12 s to 40 s each. The bucket unit's cover task, last run before that
change, reaches a bucket pass of 16 buckets (step 27) and an aging visit that
moved its bucket (step 19). The unit
contracts rest on three points the harnesses take from the RTL without proof:
a unit reports done only in a job it started, each unit is idle when the
sequencer starts it, and a hit on a level comes only in a clock whose table
port the lookup holds. The checker ``gbl_group_engine_bound_chk`` makes the same
check in every simulation, adding every clock in which a request waits past
its proved wait.

The group bounds leave a few things out. They are counted from the first
clock the engine is offered a command, not from its last command beat, so the
dispatcher's clocks around it are not covered. They take the member tables'
general 49-clock grant wait and add every wait one after another, so they are
far looser than the specification's member remove bound, which is still
measured in simulation only (``top group_remove_bound``), and they hold on the
formal build only. Each engine task presents commands of one kind only, so a
delete's or swap's drain wait is exercised only before a later delete or swap.
The ``gbl_group_keep`` proofs cover one member pass or one aging visit of the
bucket unit after reset.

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
   * - ``gbl_group_bound`` remove, add, swap, fill
     - a bucket pass of each mode ends within 301 clocks a bucket plus 251 of its start
     - k-induction
     - 3 s, 4 s; 3 s, 3 s; 2 s, 2 s; 1 s, 1 s
   * - ``gbl_group_bound`` scan
     - an aging visit ends within 468 clocks of its start
     - k-induction
     - 1 s, 1 s
   * - ``gbl_group_quota_bound`` prove
     - a command's member passes end within 416 clocks a member row plus 153, a clear within 51 a row plus 153
     - k-induction
     - 2 s, 3 s
   * - ``gbl_group_quota_bound`` paused
     - the quota unit holds no request 99 clocks into a pause
     - k-induction
     - under 1 s
   * - ``gbl_group_quota_bound`` zero
     - with a member limit of zero the member pass never ends
     - k-induction
     - under 1 s
   * - ``gbl_group_engine_bound`` remove, add, weight, create, delete, swap
     - every group command offers its completion within the interface bound of its kind, with the three units held to their proved bounds
     - k-induction
     - 10 s, 10 s; 11 s, 11 s; 9 s, 9 s; 10 s, 11 s; 5 s, 5 s; 8 s, 8 s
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
then. The fourteen group bound tasks were added later. After the zero member
limit was refused they were run again by ``make formal FORMAL_TASKS=...``
with those tasks only, at a load average between 9 and 11, and all passed in
74 s of wall time and 1.3 CPU-minutes together (their times are from that
run). The bounded tasks ``gbl_group_keep`` bmc
(depth 16) and scan (depth 20), ``gbl_route_commit`` add and every cover task
stay in their ``.sby`` files and are run by hand. The cover tasks reach a tagged
result (step 48), a share wait of 95 clocks, a next-hop write's completion,
a host table way's word returning for the tracked raw read (step 7, run with
the new harness) and a moved bucket. The cover task of the early choice, ``gbl_port_grant``
cover_early, has not been run.
