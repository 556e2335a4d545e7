Formal proofs
=============

``make formal`` runs SymbiYosys on the formal build, whose sizes are in the
Builds section of the interface specification. Each property is also a
concurrent assertion in a checker of ``rtl/chk/``, so every simulation checks
it too, and the test plan's Formal proofs section names them.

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

The long-prefix bound check (``formal/gbl_long_prefix_bound_fv.sv``) runs the
long-prefix engine alone. Every word its tables return is a free input, so the
proof holds for any contents, and each grant comes within the wait that the
grant proofs give (interface specification, Concurrent access), with the read
latency of the RTL. It asserts the two engine bounds of the interface
specification at the completion. The harness gives each engine state the
latest clock at which it can be entered and the longest it can last, and
those helper assertions make the bound inductive at depth 4. With each
bound one clock lower in a copy of the harness, the induction fails on the
bound assertion, so the stated bounds are the tightest that these helpers
give, though not shown to be reached. With the engine's longest path raised
to nine moves in a copy of the RTL, the proof fails. The cover
task grants every request at once and reaches the new route's write after a
one-move search at step 32, after a walk of two moves at step 48, and that
walk's completion with status ok at step 49, the steps that the engine's
states give with no grant wait (13 minutes, run by hand).

The group bound checks prove the completion bounds of every group command in
three layers, each on the formal build with free table words and the grant
waits of the grant proofs (interface specification, Concurrent access).
``gbl_group_bound`` runs the bucket unit alone and proves that a pass of each
mode (fill, swap, add or weight, remove) ends within 301 clocks a bucket plus
251, and an aging visit within 468, for any size the unit is given and any
below-quota map. ``gbl_group_quota_bound`` runs the quota unit alone and proves
that a command's member passes end within 416 clocks a member row plus 153, and
a clear within 51 a row plus 153, for any nonzero member limit. Its paused task
proves the scan's unit quiet 99 clocks into a pause, and its zero task proves
that with a member limit of zero the first pass never ends. The engine
therefore never starts a pass with that limit. A swap of such a group is
refused at its checks and the scan passes over it. ``gbl_group_engine_bound``
runs the group engine with those three units cut out by the script and held
only to what their proofs show, with the sequencer, scan walk, aging timer and
occupancy record as built. It proves the bounds of the interface
specification's group table, counted from the first clock a command is
presented while no other command runs, with one aging step in the way, for any
group entry, a member limit of zero included. Every task also asserts that the
command's quota unit is never started with a member limit of zero
(``h_quota_bounded``). The scan's quota unit is held only to its pause, so for
the scan this is seen in simulation only (``group_engine scan_zero_limit``).
Each harness gives every state an upper bound on the clocks left, taken from
the remaining grant waits, and asserts that this falls by at least one a clock,
which makes each bound inductive at depth 2. With one clock less in the engine
harness's fixed part, the remove task's induction fails. The unit bounds keep a
few clocks of slack: the bucket remove task also proves with 300 clocks a
bucket, and the member passes with 261 for the second pass of a row. The
engine's cover tasks, run by hand (commit d24441c), reach a completion with
status ok for a remove (step 13), a delete (step 18), a create (step 33) and a
swap (step 36), and a remove that waited for an aging visit (step 22), in 12 s
to 40 s each. The bucket unit's cover task, last run on commit ec66348, whose
group engine accepts a zero member limit, reaches a bucket pass of 16 buckets
(step 27) and an aging visit that moved its bucket (step 19). The unit
contracts rest on three points the harnesses take from the RTL without proof: a
unit reports done only in a job it started, each unit is idle when the
sequencer starts it, and a hit on a level comes only in a clock whose table
port the lookup holds. The checker ``gbl_group_engine_bound_chk`` makes the
same check in every simulation, adding every clock in which a request waits
past its proved wait.

The group bounds leave a few things out. They are counted from the first
clock the engine is offered a command, not from its last command beat, so the
dispatcher's clocks around it are not covered. They take the member tables'
general 49-clock grant wait and add every wait one after another, so they are
far looser than the specification's member remove bound, which is
measured in simulation only (``top group_remove_bound``), and they hold on the
formal build only. Each engine task presents commands of one kind only, so a
delete's or swap's drain wait is exercised only before a later delete or swap.
The ``gbl_group_keep`` proofs cover one member pass or one aging visit of the
bucket unit after reset.

The route bound check (``formal/gbl_route_bound_fv.sv``) runs the route
engine as built, with its walk, plan, back end, node and result copiers,
reconversion and reclaim walk. Every word its tables return is a free input.
The allocator is replaced by a model that takes one request at a time,
answers it within ``a`` clocks and accepts a free within ``f``, where ``a``
and ``f`` are free inputs held from reset (up to 255). That answer time is an
assumption, because no proof bounds the real allocator's. Each port grants
within the wait that the interface specification gives the route engine under
Concurrent access. That is one wait of ``gbl_port_grant`` prove on the root
table and three waits of ``gbl_port_grant`` prove_early on every other port,
because the route unit shares those with the allocator and a locked
read-modify-write of the allocator can pass two accesses ahead. That rule of
the share is asserted in simulation by ``gbl_mnt_share_chk``, not proved. A
read returns two clocks after its grant, and every lookup retires exactly
``L`` clocks after its admission (``L`` as under Concurrent access in the
interface specification), which is the timing that ``gbl_lookup_order`` pipe
proves, so every drain mark passes within ``L`` clocks. Commands arrive at any
time. The harness tracks one that the engine accepts while it holds no other
command, with its back end and reclaim walk idle, and asserts that its
completion is offered within the bound of its class in the interface
specification, and that every table request stays up and unchanged until its
grant. The next command can be accepted and walk meanwhile.

The bound is not proved. The pdr task (``make formal-route-bound``, outside CI)
ran for 47 minutes on a loaded machine without an answer (commit 1a6aff2), its
deepest frame 28 and no counterexample, so it is a failure and is listed in
the known issues. The fill bit of a request is free in the model, although no
unit of the engine ever sets it and every flop behind it only holds its reset
value of zero. A form of the harness that lets no other command into the engine
found, in 2 minutes, a request that changed its fill bit while waiting. We have
not found which step of the script frees the bit, and other fields that a unit
never writes after reset (the reclaim walk's write enable and data) may be free
in the same way. The hold assertion therefore leaves the fill bit out, and with
it left out that form ran for 15 minutes, to frame 39, without a counterexample
before it was stopped. The prove task, k-induction to depth 8 with no helper
assertions, passes its base case and fails its step on the hold assertion of a
node bank, from a state that no run reaches (112 s). It needs helper assertions
on the state of every unit, as the long-prefix harness has, and none are
written. The cover task grants every request at once. Run with no time-out, it
reached an add, a delete, a modify and a prune completed with status ok, the
add at step 33, in 2,087 s of wall time and 1,511 CPU-seconds at a load average
of 8 to 19 (commit 43c9df4). Of the route bound tasks, only the cover task has
been run with the node copiers' line accesses in the harness. No bounded check
reaches any of the bounds, which are thousands of clocks deep. In simulation
the checker ``gbl_route_bound_chk`` asserts the same bounds on every command
that the engine accepts while it holds no other, with the real allocator and
tables, and it adds the clocks in which the engine waits for an allocator
answer or a free, or a grant waits past the limits above. With the add bound
lowered to 20 clocks in a copy of the checker, ``route_engine small
add_delete`` and ``top small route_add_delete`` fail on it.

.. list-table::
   :header-rows: 1
   :widths: 22 50 14 14

   * - task
     - property
     - mode
     - wall, CPU
   * - ``gbl_lookup_order`` pipe
     - each key reaches the result FIFO exactly ``L`` clocks after acceptance with its own key id, and lookups leave every table one clock in 16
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
   * - ``gbl_walk_commit`` prove
     - a walk across one commit write returns the walk of the tables before or after it; each bank is asked at a fixed clock after the key and the lookup owns its port
     - k-induction, depth 30
     - 61 s, 94 s
   * - ``gbl_walk_commit`` cover (``make formal-commit``)
     - a lookup that entered before the commit returns the after word, and one returns the before word (both reached at step 29)
     - cover, depth 32
     - 51 s, 52 s
   * - ``gbl_engine_commit`` bmc (``make formal-commit``)
     - the first command's builds go to fresh blocks, whole rows at a time, ahead of its commit; commits a drain apart (never reached, see below)
     - bounded, depth 30
     - 2,043 s, 1,496 s
   * - ``gbl_engine_commit`` reach (by hand)
     - a build followed by a commit (expected to fail, and does, at step 28)
     - bounded, depth 30
     - 702 s, CPU time not recorded
   * - ``gbl_engine_commit`` reach_second (by hand)
     - a commit followed by another (not reached within the depth)
     - bounded, depth 30
     - 728 s, 543 s

   * - ``gbl_route_bound`` pdr (``make formal-route-bound``)
     - a route add, delete, modify or prune that the engine accepts with no other command in it completes within the bound of the interface specification, with the allocator's answer time free
     - property-directed reachability
     - not finished, stopped after 47 min with frame 28 its deepest and no counterexample
   * - ``gbl_route_commit`` add (by hand)
     - a lookup in flight across an add's commit returns the old or the new longest match
     - bounded, depth 66
     - not finished, stopped after step 55 at 29 min


The times in the table are wall time and CPU time, one task at a time on a
shared 8-core machine. A commit named beside a run below is the commit that
recorded the run's figures. A time that the list below does not give to another
run is from one ``make formal`` run on commit c7705ed, at a load average of 15
to 23, which took 19.9 minutes of wall time and 11.8 CPU-minutes.

* ``gbl_lookup_order`` pipe and order and ``gbl_port_grant`` prove and
  prove_early were run again, each alone, with the result memory asked a clock
  ahead and the arbiter's early choice, and passed (commit c2d80cd). Only the
  prove_early time is from that run.
* ``gbl_cmd_bound`` prove, with the early grant waits, the host table ways'
  read latency and the bounds of the interface specification in its harness,
  was run alone with the command that ``make formal`` uses, at a load average
  of 14 to 19 (commit f10fbc3).
* ``gbl_long_prefix_bound`` prove was run alone by ``make formal
  FORMAL_TASKS=gbl_long_prefix_bound:prove``, at a load average of about 26
  (commit bc5f734).
* The allocator tasks run to depth 40, because the pools pause after each
  block of their build, and all four were run at that depth (commit 4600560).
  A time marked at depth 32 is from the run on commit c7705ed.
* The fourteen group bound tasks were run by ``make formal FORMAL_TASKS=...``
  with those tasks only, at a load average of 9 to 11, and all passed in 74 s
  of wall time and 1.3 CPU-minutes together (commit 172870e).
* The walk commit prove task was run alone by ``make formal
  FORMAL_TASKS=gbl_walk_commit:prove``, at a load average of 7 to 11 (commit
  26e839a). Its base case and induction run as two solver processes, so its
  CPU time exceeds its wall time, and it adds about a minute and a half of CPU
  time to ``make formal``.
* The walk commit cover time is from one ``make formal-commit`` run, which
  took 15 minutes of wall time, at a load average of 7 to 11 (commit 8ef5817).
* The engine commit bmc task was run alone with the command that ``make
  formal-commit`` uses and passed, at a load average of 8 to 19 (commit
  43c9df4), and the reach task was run by hand (commit 04a9d9d), both with the
  node copiers' line accesses, whose data the harness carries on each node bank's line bus. The
  reach_second task was run pinned to two cores beside a simulator build
  (commit 26e839a) and has not been run with the line accesses.

The formal build keeps one row a line, so every line access in the engine
commit harness names its row and marks lane 0, and the harness's rule for a
build is the same as for a row access. The reach task ends as an error rather
than a failure, because the witness tool stops with a Python assertion while
it converts the trace, so its failing step is read from the engine's log and
the model's assertion list (``model/design_aiger.ywa``).

The bounded tasks ``gbl_group_keep`` bmc (depth 16) and scan (depth 20),
``gbl_route_commit`` add and every cover task but the walk commit one stay in
their ``.sby`` files and are run by hand. The cover tasks reach a tagged
result (step 48), a share wait of 95 clocks, a next-hop write's completion, a
host table way's word returning for the tracked raw read (step 7) and a moved
bucket. The cover task of the early choice, ``gbl_port_grant`` cover_early,
has not been run.

Lookups across a commit
-----------------------

The requirements' commit property says that a lookup in flight across a
commit returns the old or the new longest match, never a shorter one. No
harness runs the route unit whole. We split the property into a proof on the
trie walk, a bounded check on the route engine and an argument that joins
them, all on the formal build.

The walk commit proof (``formal/gbl_walk_commit_fv.sv``, task prove) runs
three copies of the trie walk with their node banks' port arbiters and RAM
wrappers as built, each with a result memory that is read two clocks after the
walk, as the merge reads it. All three copies take the same lookups in the
same clocks, and a lookup may start in any clock. The before and after copies
carry no maintenance traffic. The live copy takes any maintenance traffic on
every table, and its first write of a chosen row of a chosen table is the
commit. The table, the row and the clock are free, so the commit may be a
root entry, a node row of any level or an in-place rewrite of a result word.
Every RAM wrapper's read data is a free input, and the harness ties the words
that the copies read in the same clock as follows:

* a row that the before copy reads gives the live copy the same word, except
  the commit row once the commit has been written
* a row that the after copy reads gives the live copy the same word once the
  commit has been written
* the before and after copies read the same word from every row except the
  commit row, and every word they read has good parity
* for a leaf only the half that is read is tied, because the other half may
  belong to another owner, such as an allocator record
* every other row is free in every clock, which stands for any write, before
  or after the commit, to a block that no walk of the tables before the commit
  reads

Under these assumptions k-induction at depth 30 proves the following. Every
lookup's walk result and result entry equal the before copy's or the after
copy's (``a_old_or_new``). Each node bank is asked for a lookup only
3 × level − 1 clocks after the walk takes a key, the root table in that
clock (``a_ask_time``), and the lookup owns the port in that clock
(``a_ask_port``). The walk result leaves exactly 25 clocks after the key
(``a_walk_time``). The depth spans a lookup's
whole flight, 25 clocks of walk and two more to its result word. The cover
task reaches, at step 29, a lookup that entered before the commit and returns
the after word, and one that returns the before word although the commit was
written before it left. In a copy of the RTL whose level checks a leaf's
parity over the whole row, the prove task fails ``a_old_or_new`` at step 29.

The engine commit check (``formal/gbl_engine_commit_fv.sv``) runs the route
engine with each table's port arbiter and RAM wrapper as built and with a
model allocator, which hands out any block that is neither in use nor waiting
for its drain mark (the rule that ``gbl_alloc_pool`` checks). Every wrapper's
read data is free, so the engine walks and copies any table contents. Lookups
take any table's port in any clock, lookups are admitted and retired in any
clock, and route adds, deletes, modifies and prunes of any VRF, key, length
and forwarding index arrive in any clock. A unit is fresh from the
allocator's answer until the next commit. An engine write of a node row whose
two halves are fresh, or of a fresh result word, is a build, and any other
engine write is a commit. Three assertions are checked:

* ``a_half``: no node row is written with one half fresh and the other not
* ``a_build_first``: no build shares a commit's clock
* ``a_commit_drained``: a commit comes only once every lookup admitted before
  the previous commit has retired

The bmc task holds to depth 30. Its reach task asserts that no build is ever
followed by a commit and fails first at step 28, the earliest clock at which a
command that builds can commit. The reach_second task asserts that no commit
ever follows another, and it passes to depth 30 (commit 26e839a). So the depth
holds the first command's builds and its commit, with any table contents, but
no second commit, and ``a_commit_drained`` is never put to the test by the bmc
task. Each step past 25 costs about twice the one before. In a run of the bmc
task alone that took 467 s (commit 26e839a), the solver had spent 193 s by the
end of step 28 and 449 s by the end of step 29, so a deeper run is out of
reach. In simulation ``a_commit_drained`` of ``gbl_route_engine_chk`` makes the
same check on every engine write, with the real allocator. There a node row
counts as a build when either half is fresh, because the real allocator's odd
blocks end in the low half of a row whose other half has another owner. In a
copy of the RTL whose route update commits without waiting for the previous
commit's mark, ``a_commit_drained`` fails in 24 of the 43 runs of the route
engine bench.

We join the parts as follows. A lookup reads its table words between its
admission and its retirement. That follows from the pipeline's fixed clocks
(the walk takes the key one clock after acceptance, and ``gbl_lookup_order``
pipe proves the FIFO write ``L`` clocks after it), though no harness checks it
against the counts. If each commit waits for
the previous commit's drain mark, a lookup meets at most one commit, and
every other engine write in its flight goes to a unit handed out since the
last commit. The allocator hands out only blocks that are neither in use nor
in limbo. If the blocks in use are exactly those that a walk of the current
tables can reach, the tables just before and just after that commit meet the
walk proof's assumptions, and the lookup returns the walk of one of them.
That walk returns the longest match of the route set before or after the
command if the engine builds the tables correctly.

The parts stand as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - status
     - part
   * - proved, unbounded
     - a walk across one commit write returns the walk of the tables before
       or after it, for a commit at any table and row, with lookups started in
       any clock (``gbl_walk_commit`` prove)
   * - bounded, depth 30
     - the first command after reset writes its builds to fresh blocks only,
       whole rows at a time, ahead of its commit (``gbl_engine_commit`` bmc)
   * - bounded, depth 40
     - the allocator never hands out a block in use, on one pool at a time
       (``gbl_alloc_pool``)
   * - not proved
     - that commits come a drain apart, and so every case with a second
       commit: a command after the first, and the second commit of a leaf
       reconversion (full nodes back to leaves) or of a delete's second pass.
       The prune's reclaim, which runs after its commit's drain, is not
       reached either
   * - not proved
     - that the blocks in use are exactly those a walk can reach (the
       copy-on-write rule, with ``a_free_mark`` in simulation only), that the
       allocator's own writes keep what a walk reads, and that the tables after
       each command hold its route set
   * - not proved
     - inline prefix parts and their conversions to and from arrays, because
       the formal build's leaf has no room for an inline entry

So the commit property is not proved as the requirements state it. The array
leaf conversions of the formal build are covered by the walk proof as single
commit writes. The engine check covers them only where their builds and commit
fit in the first 30 clocks, which was not checked for any of them, and the
reconversion back to leaves needs a second commit, which it does not reach. In
simulation ``a_old_or_new`` of ``gbl_route_commit_chk`` checks the whole
property on every lookup of every top-level test, against a model of all trie
routes and with the real allocator, and ``a_commit_drained`` checks the drain
rule in every run that holds the route engine.

The route commit harness (``formal/gbl_route_commit_fv.sv``) runs the
engine, the walk and a route-set model of one watched key together. Its add
task sends one add into empty tables and is bounded at depth 66. It did not
finish: it checked every step up to 55 in 29 minutes, a step then took four
minutes and it was stopped, so it is not a pass.
