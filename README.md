# Gable-ECMP

Gable-ECMP is a forwarding-lookup block for a data-center switch pipeline. It
finds the longest matching IPv4 or IPv6 prefix of a key's VRF in tree-bitmap
tries held in single-port SRAM, resolves the route through overlay and underlay
ECMP groups to a next hop, and chooses between each bucket's primary and backup
member by port liveness. Lookups run at 15 keys in 16 clocks with a fixed
latency, and software changes tables through a command stream while lookups
run.

```
 key ─> admit ─> key/hash ──────────── delay ─────────────┐
          │      trie walk (root + 10 levels) ─> result ──┤
          │      long-prefix unit (host + ternary) ─> merge <┘
          │                                     │
          │                       overlay ECMP ─┴─> underlay ECMP ─> next hop (A, B)
          v                                                            │
 result <─ result FIFO, liveness choice <── port_live_i               │
          ^────────────────────────────────────────────────────────────┘
 AXI4-Lite ─> registers        commands ─> dispatch ─> completions
                                            │ hand-off
                route engine + node allocator, long-prefix engine, group engine
 init, scrubber, raw access, engines ─> one port arbiter per table
```

The design is in `doc/architecture.rst`, everything seen at the ports is in
`doc/interface.rst`, and the review findings are in `doc/design_review.rst`.
Software uses `include/gbl_regs.h`.

## Features that work

- Longest-prefix match for IPv4 (/0 to /32) and IPv6 (/0 to /128) per VRF:
  stride-6 tree-bitmap tries with full nodes and half-row leaves for lengths up
  to /64, a two-bank 4-way host table for /128 and a 32-entry ternary table for
  /65 to /127, parity on every word.
- Route add, delete, modify and prune by command while lookups run, built
  copy-on-write and committed with one write, each commit after the previous
  commit's drain mark. The next command's walk runs during the current
  command's copies and is repeated when the commit rewrites a row it has read.
  A buddy allocator per node bank and for the result memory that hands out
  blocks of the exact size asked and gives the rest of each block back as
  aligned pieces, with pools of any whole number of units, a reserve in the
  result memory for deletes, and limbo until the drain mark.
- Host routes placed by one move where one will do, otherwise by cuckoo moves
  (at most eight), with overflow into the ternary table.
- Forwarding to a next hop, an underlay group or an overlay group, and drop or
  trap routes with a code. The miss action is a register.
- Both ECMP levels: group tables, buckets with primary and backup, per-bucket
  activity written on every hit, overlay down bits. Group create, delete,
  member add, remove and weight change and group swap by command, with quotas
  by cumulative rounding, an aging scan that moves only idle buckets, and an
  emptied underlay group's down bit set before its bucket pass. Group regions
  are checked row by row against regions of their own kind.
- Liveness choice when a result is first offered, with a stable payload while
  it waits, and failover within 3 clocks.
- CRC-32 and CRC-16/CCITT flow hashes with per-VRF seeds and a symmetric mode.
- Credits against a 64-entry result FIFO, so output backpressure never drops or
  repeats a lookup.
- Commands: raw read and write of every table, next-hop, seed and group down
  writes, fence, framing recovery, drain marks before every completion, and
  completions in command order while the three engines run side by side.
- Registers over AXI4-Lite with counters, parity log, interrupts, the activity
  time, pool usage and aging status. Table initialization after reset and a
  paced scrubber.
- Three builds from one source: large (spine), small (leaf) and formal.

## Building and testing

The test command is `make test`. It builds every testbench with Verilator once
per build and runs every test of `dv/unit/*/tests.list` and
`dv/top/tests*.list`, and it ends with a line `N passed, N failed`. `.ci/run`
installs what is missing and runs `make lint`, `make elab`, `make test`,
`make formal` and `make mutants`, prints each stage's wall time, and repeats the test count as
its last line. The runner compiles through ccache when it is installed, and at
most one top-level compile per 8 GB of memory runs at a time on the machine.
Every test of a testbench starts in a process of its own, because Verilator
inlines every task into its caller, and for the same reason the unit benches
run their most-called commands and checks in server processes or as class
methods, which are compiled once. A bench
whose `tests.list` has a `cxxopt` line is compiled at that C++ optimization
level. With `--subset` the runner builds a testbench with only the selected
tests in it, which is how a mutant's build holds just the tests its table row
names.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the large, small and formal builds; waivers with reasons in `rtl/lint/gbl_waivers.vlt` |
| `make test` | unit and top-level tests, directed and random on fixed seeds, from a random initial state, with every bound checker |
| `make elab` | synthesis reads each shipped build whole and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs and bounded checks of the formal build (`formal/`) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of `rtl/` |
| `make test-long` | the runs of `dv/top/long.list` and `dv/unit/*/long.list` (outside CI): top-level runs of a minute or more, the large-build runs of the dependent-route and aging-scan tests, the allocator's large-build runs and the formal-size runs of the unit benches |
| `make measure` | long loads through the command port that measure memory per prefix, capacity and the update rate (outside CI) |
| `make coverage` | line and branch coverage of `rtl/` and the checkers' cover points over every test, against 90 % (outside CI) |
| `make synth-units`, `make synth` | synthesis and timing at the slow corner, per unit and whole |
| `make test-sim2` | five top-level tests in the second simulator (outside CI) |

The vendor tools behind `elab`, `synth` and `test-sim2` are named only in
`tools/`, whose README gives their versions.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| lookup rate, IPv4 and IPv6, output always ready | 312 M/s | 0.9375 per clock = 312.2 M/s at 333 MHz | `make test` (`top small rate`) |
| latency, both families | at most 56 clocks | 54 clocks | `make test` (`top small rate`, `top large lookup_latency`) |
| failover after a liveness fall | within 16 clocks | 3 clocks | `make test` (`top small lookup_failover`) |
| route update time, route engine alone with a model allocator, one free cycle in 16 | at most 666 clocks (500K/s) | 106 to 116 clocks per update | `make test` (`route_engine small rate`, `route_engine large rate`) |
| host routes placed with lookups running | 16K (large), 2K (small) | 16,384 and 2,048, none refused | `make test-long` (`top large long_capacity`), `make test` (`top small long_capacity`) |
| worst setup slack, whole top with every engine, large build, slow corner | at least 0 at 3.0 ns | +6 ps by the layout estimate, +73 ps by ideal-clock timing (510,071 cells, no failing path) | `make synth` |
| worst setup slack, group engine alone, large build, slow corner | at least 0 at 3.0 ns | +30 ps by the layout estimate, +90 ps by ideal-clock timing (55,894 cells) | `make synth-units SYN_UNITS=gbl_group_engine` |
| worst setup slack, route unit with the allocator, large build, slow corner | at least 0 at 3.0 ns | +84 ps by the layout estimate, +112 ps by ideal-clock timing (213,069 cells) | `make synth-units SYN_UNITS=gbl_route_unit` |
| member remove in a 4,096-bucket group of 512 members under full lookup load | within the specification's bound (427,008 clocks) | 136,385 clocks | `make test-long` (`top large group_remove_bound`) |
| initialization after reset | none set | 2,089 clocks (large), 2,083 (small) | `make test` (every top-level log) |
| worst setup slack, long-prefix unit alone, slow corner | at least 0 at 3.0 ns | +801 ps (large), +795 ps (small), estimate without layout | the synthesis script of `make synth-units`, run for this unit alone |
| bits per IPv4 prefix, large build with 256K generated prefixes | at most 96 | 122.2 (all 262,144 placed, 10,000 sampled lookups matching the model); the small build's 16K load gives 125.7; misses, see the known issues | `make measure` (`top large measure_bits`, `top small measure_bits`) |
| stated load of the small build (16K IPv4, 4K IPv6, 2K host), random order, then a lookup of every route | all placed and found | 22,528 of 22,528 placed, every lookup matching the model, fullest pool 70 % | `make measure` (`top small measure_capacity`) |
| stated load of the large build (256K IPv4, 64K IPv6, 16K host), random order, then a lookup of every route | all placed and found | 344,064 of 344,064 placed, every lookup matching the model, result memory 95 % used | `make measure` (`top large measure_capacity`) |
| route updates per second on the full small table under full lookup load | at least 500K | 4.46 M (74.7 clocks per update, 4,000 mixed updates), lookups at 312.2 M/s and 54 clocks meanwhile, measured on commit 9a9a26e and not repeated since | `make measure` (`top small measure_update_rate`) |
| route updates per second at the top under full lookup load, small build | at least 500K | 2.13 M (156.1 clocks per update, 2,000 mixed updates over 5,150 prefixes), lookups at 312.2 M/s and 54 clocks meanwhile | `make test-long` (`top small route_update_rate`) |
| route updates per second at the top under full lookup load, large build, 12,078 prefixes loaded | at least 500K | 2.31 M (144.2 clocks per update, 3,000 mixed updates), lookups at 312.2 M/s and 54 clocks meanwhile, measured before blocks took their exact size and not repeated since | `make test-long` (`top large route_update_rate`) |

## Known issues

- A member add, remove or weight change that reads a bucket with bad parity
  rebuilds that bucket as ownerless and completes ok, so the lost word's owner
  keeps the bucket in its count and a resilient group can stay unbalanced
  until a swap (`top group_remove_parity`). The test injects one bad word
  per command, and the case where a weight change leaves a bad bucket unread,
  which the specification allows, has not been seen in a run.
- A steady stream of successful create, delete or swap commands on the group
  that the aging scan is opening restarts that group's pass each time, so such
  a stream can keep that one group from being opened. Member commands on any
  group, and every command on other groups, cannot.
- The top-level test of a hit on a held aging write makes the case likely
  (16 flows a round over 32 rounds) but cannot see from outside whether a
  hit fell between the scan's read and its write. The pacing test allows one
  extra move per window, because a visit's write can be held by a command.
- In the allocator, once an order's list has been abandoned, frees at that
  order merge only with the list head until reset, so a pool fragments after
  a fault (the counts stay exact). A bad record that is still linked in a
  live list and is met as a buddy or neighbour is reported again on every
  free that reads it.
- A node that loses its last child beside siblings goes back to a leaf only
  when every sibling is childless. Otherwise, or when no block is free for the
  leaves, the array stays full nodes, which is valid but not the smallest
  layout. Most such attempts in the random runs fall back, and each fallback
  costs one copy of the parent's array. A command that attempts it holds the
  next command's walk until its copy ends.
- A stale walk runs to its end before it is repeated, so it can report a
  parity error on a bad word that the command before it has just pruned. This
  has been reasoned out but not tested.
- The result pool keeps a reserve for deletes, so on a table that adds have
  filled a delete completes (`top small route_full_table`, where a node pool
  fills first). Two deletes that each shrink a result array of more than 32
  words on a full and fragmented result memory can still leave the second
  without space. No test sets up that case. Node pools keep no reserve,
  because the architecture has deletes change nodes in place, but the route
  engine still copies a node array for a delete that removes a child, so a
  delete can still find a node pool full until that change is built.
- The formal build keeps array leaves only and its node records span two
  units, so the proofs see neither inline leaves nor one-unit node records and
  their tag rule, which the large and small builds ship.
- A host route is placed with one move when one will do, and otherwise by a
  random path of at most eight moves, so a /128 can overflow to the ternary
  table while a longer path of moves exists.
- The large build's 256K IPv4 load (`make measure`, `top large measure_bits`)
  places every prefix but takes 122.2 bits per prefix against the
  requirements' 96. Two sizing passes have been made, and bank depths cannot
  lower a figure that counts memory in use. The figure was measured when the
  buddy pools rounded every block up to a power of two, and most /24 prefixes
  of a populated /20 still take a leaf and a result block of their own. The
  small build's 16K load gives 125.7 bits. Blocks now take their exact size,
  but neither load has been run again, and the inline leaf format is not in
  yet, so the miss stands.
- The large build's result memory is 95 % used at its stated load. Free-list
  links are now as wide as each pool's unit address, but a result record
  holds its links in a word's two 18-bit forwarding fields and the large
  build's result pointer counts at most 262,144 words, so a larger result
  memory needs a two-word result record and a wider pointer. The node banks
  keep at least a quarter free. The bank depths have not been changed for
  pools of any size yet.
- The large build's update-rate load (`top large measure_update_rate`) has not
  been run.
- The whole top meets 3.0 ns at the slow corner with 6 ps to spare by the
  layout estimate (`make synth`), so the margin is thin. Between runs on
  intermediate versions of this tree, paths whose logic had not changed moved
  by up to about 100 ps. The worst path runs from the command executor's slot
  table into the route engine's leak counter through the commit grant. No
  layout has been run.
- `gbl_node_alloc_pool` has 620 lines of logic, a little above the 600-line
  guide, after its usage counters and bad-record report moved to
  `gbl_node_alloc_report` and its request slots and block pieces to
  `gbl_node_alloc_slot`. `gbl_group_bucket` (572), `gbl_group_control` (585)
  and `gbl_long_prefix_engine` (595) sit just under it.
- Two mutants are waived with their reasons in `dv/mutants/waivers.tsv`.
  Row 9 changes only a value that the read pointer never selects. Its proof
  (`make mutant-proofs`, Yosys's equiv passes matching both netlists signal by
  signal) closed in 1,943 s on a loaded machine, too long for the per-landing
  run, so CI keeps the waiver. Row 27 changes the reset value of a register
  that every region check loads before reading it, and has no proof yet.
  Rows 7 and 23 are proved equivalent in every mutation run, row 7 by the
  equiv passes and row 23 by eqy.
- `make formal` proves two of the requirements' five properties without a
  depth limit and checks two more to a bounded depth, at unit level on the
  formal build. One result per key in order is proved on the admission unit
  with the pipeline taken as any in-order channel, and the completion bound is
  proved for raw table access with the arbiter's grant wait assumed, not
  proved. The allocator property is checked on one pool at a time to depth
  32, on the formal build's level-1 node pool cut to 16 half rows (with
  records of two units) and on its result pool cut to 8 words. Its reach
  tasks show that this depth holds an allocation, its free, the free's drain
  and the reuse of the same units (steps 27 and 29). The drain is the limbo
  FIFO's rule written into the harness, so the FIFO itself is checked only in
  simulation by the allocator's bound checkers. The property has no proof
  without a depth limit: k-induction to depth 20 on the result pool ends
  undecided, its induction step starting from free lists that no run
  builds, and PDR on the result pool did not close in 25 minutes. The member-pass property is checked to depth 16, and the aging
  visit's rule that only idle buckets with no hit up to the write's own clock
  move is checked to depth 20, both on the bucket unit with free quota maps
  and member rows. The property that a
  lookup across a commit sees the old or the new longest match has no proof,
  because no route add that creates nodes completes in the formal build.
  In simulation it is checked by the top-level scoreboard, which accepts for
  a key in flight across commits only a state between the oldest and the
  newest command in flight. No concurrent assertion states it, and the
  route engine's checker asserts only that no walk is used after a row it
  read was rewritten.
- Coverage is measured by `make coverage` but is not part of CI. Building the
  test stage with coverage adds 7 to 14 CPU-minutes by measurement, which
  would take CI over its budget of 100 CPU-minutes. `make coverage` on the tree
  before this change set (commit 9a9a26e) gave 99.4 % of lines and 97.6 % of
  branches with the exclusions of `dv/coverage_waivers.tsv` (95.2 % and
  95.9 % with only the checkers left out), and 15 of 16 cover points. The
  missed point, a parity error in a backup's next-hop word, is reached by the
  new `top small lookup_parity_nexthop`. The figure has not been taken again
  on this tree. Verilator records no hit for a branch of the form
  `if (...) return ...;`, so seven such lines are excluded with that reason.
- Place and route, equivalence checking and gate-level simulation (`make pnr`)
  are not built. The synthesis slack figures are estimates without layout.
- The synthesis library for the RAM macros exists only at the typical corner,
  so macro timing is not at the slow corner.
- Only five top-level tests are run in the second simulator (`make test-sim2`),
  outside CI.
- Verilator 5.052 misjudges some assertions on nets declared inside generate
  blocks, so several checkers assert on ports and flops only.
- CI takes longer than its ten-minute aim. A run of `.ci/run` in a fresh
  clone with an empty HOME on 8 cores, on commit a2864f0 with the machine
  otherwise idle, took 12.2 minutes of wall time and 80.5 CPU-minutes: 372
  tests passed with none failed, all five formal tasks passed, and all 29
  mutant rows passed (25 killed, 2 proved, 2 waived). The C++ compile of the two top-level
  testbenches is the largest single cost, because Verilator flattens the
  design and the tests into one module.
- The allocator bench's `small random.1` run (`+BUSY=2`) draws its background
  lookup load from another random stream since the bench's helpers moved into
  a class, so it makes 1,857 allocations where it made 1,851. It passes.
