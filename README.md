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
The test plan, the formal proofs, the memory sizing and the synthesis and
layout runs each have their own document in `doc/`. Software uses
`include/gbl_regs.h`.

## Features that work

- Longest-prefix match for IPv4 (/0 to /32) and IPv6 (/0 to /128) per VRF:
  stride-6 tree-bitmap tries with full nodes and half-row leaves for lengths up
  to /64, whose prefixes sit either in a result array or, up to three of them,
  inline in the node itself, matched in every level with no result read; a
  two-bank 4-way host table for /128 and a 32-entry ternary table for /65 to
  /127; parity on every word.
- Route add, delete, modify and prune by command while lookups run, built
  copy-on-write and committed with one write, each commit after the previous
  commit's drain mark. The next command's walk runs during the current
  command's copies and is repeated when the commit rewrites a row it has read.
  A walk reports bad parity only once the back end takes it, so a pass that is
  repeated reports nothing (`route_engine small stale_parity`). The route
  engine writes prefix parts inline where they fit and moves them between the
  inline and array forms with one commit write (`route_engine small inline`).
  A delete that leaves its node a prefix or a child rewrites the node's
  prefix part in place without a node block (`route_engine small
  delete_in_place`), and a delete or prune that empties its node removes it
  with every ancestor it leaves empty, by one copy of the keeper's child
  array, or writes the emptied node in place when the node bank has no block
  for that copy (`route_engine small remove_nodes`). Before that copy the
  engine reads the keeper's array, leaves out every node that holds no prefix
  and no child, removes the keeper as well when nothing else is left under
  it, and copies an array of full nodes as leaves when no node that stays has
  a child (`route_engine small remove_siblings`, `top small
  route_delete_drops_siblings`).
  A prune of a whole node whose parent keeps other prefixes or children does
  the same on a full node bank, and so does a prune of a leaf that a delete
  has emptied in place (`route_engine small prune_emptied`, `top small
  route_prune_emptied_node`). After a prune's commit
  the engine walks the detached subtrees and frees every block that hangs
  under words with good parity, and counts in `ROUTE_LEAK` only the units under
  a bad word (`route_engine small reclaim`, `route_engine small
  reclaim_parity`, `top small route_reclaim`, `top small
  route_prune_bad_words`). When a delete or prune takes
  the last child of a keeper whose parent's array then holds no node with a
  child, the engine copies that array back as leaves and commits a second time
  in the same command (`route_engine small reconvert`, `top small
  route_reconvert_leaves`).
  A buddy allocator per node bank and for the result memory that hands out
  blocks of up to 32 units at the exact size asked and gives the rest of each
  block back as aligned pieces, and a larger request its whole power-of-two
  block, with pools of any whole number of units, node pools in four zones
  (small blocks from the low end, large ones from the high end), a reserve in
  the result memory for deletes, and limbo until the drain mark. A delete
  whose smaller result array would split the last reserve block takes it
  whole, moves its array back into its old block after a second commit and
  gives the reserve block back, so on a full result memory every delete
  completes (`node_alloc small reserve_whole`, `top small
  route_delete_reserve_sequence`), and so does such a prune (`top small
  route_prune_reserve_sequence`).
- A result memory of eight words a row, each word with its own write enable.
  Lookups, raw access, the scrubber and the allocator use single words, and
  the route engine reads and writes a result array a whole row at a time, so
  an update in a node with a large result array stays within the rate target
  under full lookup load (`route_engine small rows_share`, `top small
  route_rate_full_node`).
- Node banks below the root of eight rows a line, each row with its own write
  enable. Lookups and every other requester use single rows, and each bank's
  copier reads and writes a child array a whole line at a time, and scans an
  array a line at a time for the removal's survey and the reconversion's
  check, so an update that copies or surveys a 64-node array stays within the
  rate target under full lookup load (`top small route_rate_child_copy`,
  `top small route_rate_survey`). A masked line write leaves every other row
  of its line as it was (`route_engine small lines_sizes`, `lines_place`).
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
  it waits, and failover within 4 clocks.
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
per build, with line, branch and cover-point coverage on, and runs every test
of `dv/unit/*/tests.list` and `dv/top/tests*.list`. Then `dv/coverage.py`
merges the data of every run and checks it: at least 90 % of the lines and
90 % of the branches of `rtl/`, with the exclusions and their reasons in
`dv/coverage_waivers.tsv`, and every cover point of the test plan hit. The
coverage check counts as one more test, so a miss fails the stage and shows as
`FAIL coverage check` and as one failed test in the closing line
`N passed, N failed`. The per-file figures go to `build/sim/coverage_report.txt`.
`.ci/run` installs what is missing and runs `make lint`, `make elab`,
`make test`, `make formal` and `make mutants`, prints each stage's wall and
CPU time, and at its end repeats the coverage verdict and then the test count
as its last line. The runner compiles through ccache when it is installed, and at
most one top-level compile per 8 GB of memory runs at a time on the machine.
Every test of a testbench starts in a process of its own, because Verilator
inlines every task into its caller, and for the same reason the unit benches
run their most-called commands and checks in server processes or as class
methods, which are compiled once. A bench
whose `tests.list` has a `cxxopt` line is compiled at that C++ optimization
level. With `--subset` the runner builds a testbench with only the selected
tests in it, which is how a top-level mutant's build holds just the tests its
table row names. A unit mutant's bench is built with the test stage's flags,
so that the objects its change leaves alone come from the compiler cache.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the large, small and formal builds, waivers with reasons in `rtl/lint/gbl_waivers.vlt`, and the bound checkers read with each build for connections to missing signals |
| `make test` | unit and top-level tests, directed and random on fixed seeds, from a random initial state, with every bound checker, then the coverage check |
| `make elab` | synthesis reads each shipped build whole and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs and bounded checks of the formal build (`formal/`) |
| `make formal-commit` | the route engine's bounded commit check and the walk commit cover (outside CI) |
| `make formal-route-bound` | the route command bound proof by PDR (outside CI, not finished; see the known issues) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of `rtl/` |
| `make test-long` | the runs of `dv/top/long.list` and `dv/unit/*/long.list` (outside CI): top-level runs of a minute or more, the large-build runs of the dependent-route and aging-scan tests, the allocator's large-build runs and the formal-size runs of the unit benches |
| `make measure` | long loads through the command port that measure memory per prefix, capacity and the update rate (outside CI) |
| `make coverage` | the same as `make test` |
| `make synth-units`, `make synth` | synthesis and timing at the slow corner, per unit and whole |
| `make test-sim2` | every run of `dv/top/tests*.list` in both builds in the second, four-state simulator, with every bound checker (outside CI); `SIM2_TESTS` names a smaller set |
| `make pnr` | synthesis, layout and equivalence of unit tops on ASAP7, and a gate-level run of the small top (outside CI, see Layout) |
| `make pnr-rows` | the same for the unit tops named in `PNR_UNITS` alone, rewriting only their rows of the layout table (outside CI) |

The vendor tools behind `elab`, `synth`, `test-sim2` and `pnr` are named only
in `tools/`, whose README gives their versions and the step each one runs.

## Formal proofs

`make formal` runs SymbiYosys on the formal build (16-bit addresses, stride 2,
16 buckets). Each property is also a concurrent assertion in a checker of
`rtl/chk/`, so every simulation checks it too. The formal proofs document (`doc/formal.rst`) describes each
harness, what it proves, to which depth, and its run time, and the known issues
below list what is not proved. Of the commit property, only the trie walk's
side is proved without a depth limit.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| lookup rate, IPv4 and IPv6, output always ready | 312 M/s | 0.9375 per clock = 312.2 M/s at 333 MHz | `make test` (`top small rate`) |
| latency, both families | at most 56 clocks | 56 clocks (55 before the result memory's request moved a clock ahead of its access, 54 before the next-hop table's) | `make test` (`top small rate`, `top large lookup_latency`) |
| failover after a liveness fall | within 16 clocks | 3 to 4 clocks (3 in the last CI run) | `make test` (`top small lookup_failover`) |
| route update time, route engine alone with a model allocator, one free cycle in 16 | at most 666 clocks (500K/s) | 114.6 (small) and 120.0 (large) clocks per update over a random mix, inline writing on, with a removal's survey of its keeper's array; 352.5 in both builds for updates in a 64-word result array; 378.0 for adds below one of 64 leaves with their deletes and 417.3 for deletes that empty one of 64 full nodes with their re-adds, in both builds | `make test` (`route_engine small rate`, `route_engine large rate`, `route_engine small rows_rate`, `route_engine large rows_rate`, `route_engine lines_rate_copy`, `route_engine lines_rate_survey`, both builds) |
| route update time at the top in one node with a large result array, under full lookup load | at most 666 clocks (500K/s) | 346.5 (small) and 346.4 (large) clocks per update for a /26, /27 and /28 with their 64 host routes, twelve of them deleted and added back; 331.4 and 331.3 for a last-level node holding all 127 of its prefixes under deletes, modifies and adds; lookups at 312.2 M/s meanwhile, every result old or new; 1,258 and 1,515 clocks before the result memory held eight words a row | `make test` (`top small route_rate_dense`, `top large route_rate_dense`, `top small route_rate_full_node`, `top large route_rate_full_node`) |
| route update time at the top when an update copies or surveys a 64-node child array, under full lookup load | at most 666 clocks (500K/s) | 426.2 clocks per update in both builds for adds below one of 64 leaves and their deletes; 416.1 (small) and 417.4 (large) for deletes that empty one of 64 full nodes and their re-adds; lookups at 312.2 M/s meanwhile, every result old or new; the same with the scrubber reading every 64 clocks, though the runs cannot show which table it read; 2,458.2 and 1,924.8 before the node banks held eight rows a line | `make test` (`top small route_rate_child_copy`, `top large route_rate_child_copy`, `top small route_rate_survey`, `top large route_rate_survey`, and the same with `_scrub`) |
| host routes placed with lookups running | 16K (large), 2K (small) | 16,384 and 2,048, none refused | `make test-long` (`top large long_capacity`), `make test` (`top small long_capacity`) |
| worst setup slack, whole top with every engine, large build, slow corner | at least 0 at 3.0 ns, aim 150 ps | +112 ps by ideal-clock timing and +3 ps by the layout estimate (1328567), met but short of the aim by both, with the node banks of levels 1 to 10 in lines of eight rows and 1,123,699 cells where there were 621,516, on the level-1 bank copier's request register into the level-1 bank's early group write data, and by the estimate on the level-4 bank's read group register through the word's parity into the walk's parity report; +199 and +2 ps on b63dd75, with the result memory in rows of eight words, on the route engine's walk opcode into its plan's old child bitmap, and by the estimate on the reconversion's busy flag into the reclaim's level cursor, with every result merge endpoint at +591 ps or more and every endpoint of the row-wide array job at +435 ps or more; +69 and +129 ps on 5735db1, on the route engine's survey state into the trie walk's level-5 early row enables, and by the estimate on the reclaim's free into a node pool's free slot flag, after the scrubber's pacing compares moved ahead of its grant, which put every scrubber endpoint at +478 ps or more; +88 and +13 ps on the tree before (99e49e3), on the group engine's region state into its record macros, and by the estimate on the group engine's bucket overlay flag through the scrubber's grant and pacing carry chain into its request valid flop; +86 and +33 ps on 23da3bc, on the ECMP selector's lookup bucket request into the same flop, with every route unit path at +213 ps or more; +61 and +17 ps on 1dc2f72, on the route engine's free into a node pool's free slot base, before that base moved a clock after its take; -119 and +21 ps on f8c9d6c (and the same on cb36efc), on a node pool's operation order into its list counts through unbuffered fan-outs, after the trie's child add was shortened and its tile-row carry taken apart, which put the trie walk's worst path at +383 ps; the best run is on the tree just before (385a740), +70 and +17 ps, on the trie walk's row enables of the level-5 bank; before that -18 and +23 ps on the level-4 bank's row enables, after the node pools' list count and listed flag were registered a clock ahead; before that -119 and +10 ps on the per-zone list counts (c832ab9), -6 and +6 ps with zones by address bits (476ca6d), -152 and +35 ps before that, and +59 and +12 ps before exact sizes | `make synth` |
| worst setup slack of each unit alone, large build, slow corner | at least 0 at 3.0 ns | see the table below | `make synth-units` |
| unit tops laid out at 333 MHz, setup and hold at WC and BC, routing, router DRC, equivalence | no negative slack, every net routed, no violation, proved | every unit top laid out meets every figure: the port arbiter, the result merge at the small build's sizes (eight RAM macros), and the trie walk and the route unit at the formal build's on 1328567 with the node bank lines, the result merge only once hold repair could add more buffers (it missed hold at BC by 46 ps on 35 outputs with the repair's default cap), the large build's next-hop table (64 RAM macros) and the host table on the tree with the RAM wrapper's group registers, the group engine at the small build's sizes on the tree before it, and the other 9 unit tops on earlier trees, not laid out again (see Layout); the trie's level-4 stage with its bank misses setup at WC by 3,272 ps after the clock tree at best, in two attempts (see the known issues) | `make pnr`, the rows of single units by `make pnr-rows` |
| small build's synthesized top in one top-level test, from unknown register values | passes, control outputs known | `top small lookup_one_group` passes on 1328567, 659,369 cells with the node bank lines where there were 480,431, control outputs known in every clock out of reset | `make pnr` (`make pnr-gate` alone) |
| member remove in a 4,096-bucket group of 512 members under full lookup load | within the specification's bound (427,008 clocks) | 136,385 clocks | `make test-long` (`top large group_remove_bound`) |
| initialization after reset | none set | 2,219 clocks (large), 2,143 (small): the 2,048 rows at one a clock (2,050 clocks in `init_scrub small all`), then the allocator's build of its free lists, whose writes take every other clock on the node banks that choose a clock early; 4,138 and 4,131 while initialization too took every other clock there, 2,089 and 2,083 before any table chose early | `make test` (every top-level log) |
| line and branch coverage of `rtl/` with the listed exclusions, checkers' cover points | 90 %, 90 %, every point | 99.3 % of lines, 97.6 % of branches, 17 of 17 points, on commit 61c9c51 | `make test` |
| bits per IPv4 prefix, large build with 256K generated prefixes | at most 96 | 88.1 in use with all 262,144 placed, on commit 385a740 with the node pools in zones of a quarter each and again at the new depths on commit 8fe52f1; the banks and result memory provide 218.2 bits per IPv4 prefix at the depths set from it (174.5 per stated IPv4 and IPv6 prefix, see the sizing document); 122.2 in use before the inline prefix parts and the exact-size allocator; the small build's 16K load places all 16,384 at 91.3 in use | `make measure` (`top large measure_bits`, `top small measure_bits`) |
| stated load of the small build (16K IPv4, 4K IPv6, 2K host), random order, then a lookup of every route | all placed and found | 22,528 of 22,528 placed, every lookup matching the model, at the depths set from it, fullest pool 78 % (level 4, 9,532 of 12,288 half rows), result memory 56 % (3,460 of 6,144 words), on commit 94a00ee | `make measure` (`top small measure_capacity`) |
| stated load of the large build (256K IPv4, 64K IPv6, 16K host), random order, then a lookup of every route | all placed and found | 344,064 of 344,064 placed, every lookup matching the model, at the depths set from it on commit 8fe52f1, with the fullest pool at 80 % (level 7, 52,165 of 65,536 half rows) and the result memory at 78 % (55,814 of 71,680 words); the same use on commit 385a740 at the earlier depths | `make measure` (`top large measure_capacity`) |
| route updates per second on the full small table under full lookup load | at least 500K | 4.46 M (74.7 clocks per update, 4,000 mixed updates), lookups at 312.2 M/s and 54 clocks meanwhile, measured on commit 9a9a26e and not repeated since | `make measure` (`top small measure_update_rate`) |
| route updates per second at the top under full lookup load, small build | at least 500K | 2.13 M (156.1 clocks per update, 2,000 mixed updates over 5,150 prefixes), lookups at 312.2 M/s and 54 clocks meanwhile | `make test-long` (`top small route_update_rate`) |
| route updates per second at the top under full lookup load, large build, 12,078 prefixes loaded | at least 500K | 2.31 M (144.2 clocks per update, 3,000 mixed updates), lookups at 312.2 M/s and 54 clocks meanwhile, measured before blocks took their exact size and not repeated since | `make test-long` (`top large route_update_rate`) |
| route updates per second under full lookup load, large build, 32,768 prefixes loaded | at least 500K | 4.00 M (83.3 clocks per update, 4,000 mixed updates: 1,664 adds, 1,369 deletes, 967 modifies), lookups at 312.2 M/s and 56 clocks meanwhile, all 346,153 results returned and each matching the old or the new state, on commit 5ace250 (4.06 M and 82.0 clocks on 0fbc687) | `make measure` (`top large measure_update_rate`) |
| route churn at the small build's whole stated table, lookups at full rate | no add or delete refused, nothing leaked | 22,528 loaded, then ten rounds of 5,120 deletes and 5,120 adds with none refused, 9.3 M results checked with no mismatch, every pool's allocated units equal to the units reachable from the root rows, on commit 6952776 with the level-3 and level-4 banks raised to 6,144 and 8,192 rows (at 4,096 and 6,144 rows every round refused adds) | `make test-long` (`top small route_churn_full`) |
| route churn on the large build, shorter run, lookups at full rate | no add or delete refused, nothing leaked | 10,240 routes (8,192 IPv4, 2,048 IPv6) and 512 host routes loaded, then four rounds of 2,560 deletes and 2,560 adds with none refused, 1.78 M results checked with no mismatch, every pool's allocated units equal to the units reachable from the root rows, latency 56 clocks, on commit 5ace250 (the large build's depths have not changed since) | `make test-long` (`top large route_churn`) |

### Synthesis timing per unit

Each unit top is synthesized alone at the slow corner with a 3.0 ns clock
(`make synth-units`, large build). The first slack is the synthesis tool's
estimate of the layout and the second is ideal-clock timing of the netlist.
The synthesis and layout document (`doc/layout.rst`) gives the constraints
and the tree each row was taken on.

| unit | cells | estimate ps | ideal clock ps | worst path |
| --- | ---: | ---: | ---: | --- |
| `gbl_admit` | 32,727 | +348 | +770 | result store read pointer to result data |
| `gbl_key_hash` | 8,372 | +323 | +992 | lookup valid input to seed port grant output |
| `gbl_trie_walk` | 524,567 | +108 | +184 | level 9's read group register through the select between its groups, now a whole line wide, and the level's match into its lookup register, on 1328567 with the node banks in lines of eight rows; by ideal-clock timing level 2's read group register into the level-3 bank's early group address register (before: 115,408 cells, +306 and +176, on level 5's child count and add into its row register for level 6) |
| `gbl_result_merge` | 8,093 | +928 | +994 | the RAM wrapper's read group register through the select between groups and the word's parity into the context output, on 1328567, with the lane select moved into the RAM wrapper (before, on b63dd75: 7,814 cells, +519 and +983, on the same path through the merge's own lane select) |
| `gbl_ecmp_select` | 11,904 | +985 | +906 | bucket table's maintenance request input to a group's read row register; with the bucket and activity tables asked a clock early, in the clock of the bucket add, it was 15,537 cells, +291 and -211 from the group word through the add into a bucket group's row enable, so they stay asked in the access clock (before: 11,883 cells, +893 and +774) |
| `gbl_nexthop` | 7,683 | +1,225 | +825 | context valid input to a group's row enable register (before the group registers loaded in every clock: 8,499 cells, +1,204 and +875) |
| `gbl_cmd_dispatch` | 28,533 | +503 | +996 | slot word to the raw request output |
| `gbl_regs` | 5,009 | +1,028 | +1,121 | write strobe to a counter |
| `gbl_scrubber` | 10,546 | +875 | +1,166 | a read in flight to the parity report, on 5735db1, with the pacing compares made ahead of the grant (before: 10,557 cells, +875 and +999, and 10,390 cells, +996 and +1,164 before the host table's late words) |
| `gbl_mem_init` | 8,110 | +1,939 | +1,899 | grant input to a row counter |
| `gbl_port_arbiter` | 965 | +937 | +897 | lookup request input to the RAM write enable, on 1328567, with the lane index output, at the unit top's default of one lane (before, on b63dd75: 964 cells, +909 and +859) |
| `gbl_long_prefix` | 86,513 | +169 | +636 | engine's way word to its walk's path register, after the host ways' response registers (before: 81,973 cells, +194 and +212) |
| `gbl_route_unit` | 375,852 | +116 | +271 | an update slot's allocation flag into a node pool's free slot flag, on 1328567, with each node bank's copier making line accesses (before, on b63dd75: 275,892 cells, +69 and +243, on a node pool's operation base register to the maintenance request output) |
| `gbl_group_engine` | 62,178 | +160 | +152 | aging interval input to the aging tick, after the member tables moved to early requests (before: 55,952 cells, +163 and +317) |

## Layout

`make pnr` takes unit tops through synthesis and the router under the stock
OpenROAD-flow-scripts with the ASAP7 platform and its RAM macros, from one
flow configuration (`pnr/config.mk`) and one constraint file (`pnr/gbl.sdc`),
at 333 MHz. Units past 40,000 cells are laid out at reduced sizes: the group
engine at the small build's, and the trie walk and the route unit at the
formal build's. The synthesis and layout document (`doc/layout.rst`)
describes the flow, the port delays and which tree each row was taken on.
`tools/pnr_table.py` writes the table below from the reports.

<!-- pnr results begin -->
| unit | build | synthesized cells | setup WC ps | hold WC ps | setup BC ps | hold BC ps | router DRC | opens | antennas | slew / load limits | equivalence |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| `gbl_port_arbiter` | large | 965 | 1260 | 39 | 1524 | 30 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_admit` | large | 32,727 | 1362 | 32 | 1555 | 29 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_key_hash` | large | 8,372 | 1311 | 37 | 1522 | 26 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_nexthop` | large | 8,499 | 611 | 20 | 1195 | 15 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_cmd_dispatch` | large | 28,533 | 509 | 17 | 1382 | 3 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_regs` | large | 5,009 | 1502 | 40 | 1634 | 27 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_ecmp_select` | small | 6,103 | 499 | 46 | 1084 | 23 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_scrubber` | large | 10,390 | 1177 | 104 | 1775 | 25 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_mem_init` | large | 8,110 | 1959 | 37 | 2140 | 23 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_long_prefix_engine` | large | 21,809 | 1475 | 22 | 1897 | 27 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_ternary_table` | large | 38,891 | 1169 | 57 | 1448 | 30 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_host_table` | small | 18,467 | 461 | 31 | 1225 | 19 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_result_merge` | small | 5,209 | 990 | 53 | 1335 | 16 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_group_engine` | small | 23,646 | 664 | 65 | 1158 | 28 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_trie_walk` | formal | 30,821 | 775 | 59 | 1232 | 28 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_route_unit` | formal | 48,560 | 1138 | 40 | 1678 | 23 | 0 | 0 | 0 | 0 / 0 | equivalent |
| `gbl_trie_stage` | large | failed: step layout failed |

| gate-level run | size | test |
| --- | ---: | --- |
| `gbl_top` netlist, small build, from X | 659,369 cells | `lookup_one_group` passed |
<!-- pnr results end -->

## Known issues

- A member command that reads a bucket with bad parity completes with status
  parity and leaves the lost word's owner with a count one higher than the
  buckets it holds, so a resilient group can stay counted in
  `AGING_UNBALANCED` until software swaps it (`top group_remove_parity`). The
  test injects one bad word per command. Rebuilding the group's buckets
  after such a command would make every count exact, but it would move
  flows in buckets whose primary is live, which the resilient rule forbids
  outside an idle move, so it is not done.
- The aging scan's pass bound in the interface specification counts at most
  ceil(m / 4) + 5 turns for an opening of m member rows. This follows from the
  member passes' allowance of 64 clocks per row in the remove bound and is
  asserted by the scan walk's checker in every test, but it is not proved.
- The top-level test of a hit on a held aging write makes the case likely
  (16 flows a round over 32 rounds) but cannot see from outside whether a
  hit fell between the scan's read and its write. The pacing test allows one
  extra move per window, because a visit's write can be held by a command.
- In the allocator, once the list of an order in a zone has been abandoned,
  every merge step at that order in that zone merges only with the list head
  until reset, so a pool fragments after a fault (the counts stay exact). A bad record that is still linked in a
  live list and is met as a buddy or neighbour is reported again on every
  free that reads it.
- The wait of a route command behind a prune's reclaim walk is bounded in the
  interface specification by `192 W + 96 A (2W + 1)` clocks for `W` detached
  words, which assumes that every free merges through every order and is
  therefore loose. The count walk below a bad word follows that word's own
  pointer fields, so a flip in a child base, bitmap or leaf flag makes the
  `ROUTE_LEAK` count wrong and the walk longer, though it frees nothing there.
  `ROUTE_LEAK` and the pool registers settle only once the next route command
  has started. Reset during the walk is tested in the route engine's bench
  only.
- An array of full nodes none of whose nodes has a child any more is copied
  back as leaves only by a delete or prune that removes a node from it or
  takes the last child of one of them. An array left childless by the
  node-bank fallback, by a reconversion skipped for a bad word or a full node
  bank, or by a prune that empties its node in place stays full until then.
  An array that holds a word with bad parity stays full, because that word is
  copied as it is.
- A delete that finds no node block for the copy that removes its node
  writes the node empty in place. That node stays in its parent's array until
  the next delete or prune that removes a node from the same array, until it
  takes a prefix again and a later delete empties it, or until a prune covers
  it.
- The node banks below the root are built from the PDK's 256-row macro, eight
  rows a line, five macros a row: 6,400 macros in the large build where the
  2,048-row macros took 800, and 720 in the small build where they took 90.
  The macros' own area is about a tenth smaller, but their placement halos
  and the many more pins are not counted, and no bank of full size has been
  laid out in either form. Each group's read and write registers of a line
  bank and each bank's copier hold whole lines, about 129,000 more flops in
  the large build and 48,000 in the small, and with their selects the whole
  top grew from 621,516 synthesized cells to 1,123,699 (`make synth`, large
  build) and the small top's netlist from 480,431 to 659,369 (`make pnr`).
  Each group keeps its own copy of the write data, now a whole line, so that
  no register drives the whole macro field; taking a line write's data from
  the copier's held request instead would save most of the write half, and
  is not built.
- The formal build keeps one row a line, so the proofs never see two blocks
  in one line. A checker bound to each node copier asserts in every
  simulation that a line write marks only rows of its job's new array, but
  no proof covers the lane masks.
- A node array of an odd number of half rows above 32 takes a whole
  power-of-two block, and the allocator clears the row of its last leaf before
  it answers, so a scrub never reports that row (`node_alloc small
  odd_whole_block`, and `top small route_odd_whole_block`, which fails on
  the tree before the fix with the scrubber reporting that row).
- The formal build keeps array leaves only and its node records span two
  units, so the proofs see neither inline leaves nor one-unit node records and
  their tag rule, which the large and small builds ship.
- A host route is placed with one move when one will do, and otherwise by a
  random path of at most eight moves, so a /128 can overflow to the ternary
  table while a longer path of moves exists.
- The large build's 256K IPv4 load (`make measure`, `top large measure_bits`)
  places all 262,144 prefixes at 88.1 bits per prefix in use with the node
  pools in zones of a quarter each (commit 385a740, and again at the new
  depths on commit 8fe52f1). Before the node pools
  were split into zones, 692 adds completed with no space, all in the level-3
  bank at 57 % allocated. The small build's 16K load places every prefix at
  91.3 bits (`top small measure_bits`). The banks and result memory that the
  large build provides at its new depths come to 218.2 bits per IPv4 prefix
  of that load, or 174.5 per stated IPv4 and IPv6 prefix, because they also
  hold the IPv6 table and keep a quarter of headroom, so the target of 96 is
  met by the memory in use only.
- Blocks of up to 32 units take their exact size, and a larger request takes
  its whole power-of-two block. With exact sizes for every request, the small
  build's level-2 node bank (pool 1) fragmented at its stated load. The tail
  of a large child array's block went back as small pieces, one- and two-node
  arrays took them, and when the large array grew and moved they kept its old
  block from merging back. `top small measure_capacity` then refused 1,240
  adds, all requests of 34 to 112 units, with the pool 38 % allocated, and
  `top small measure_bits` refused 120. With large requests rounded up, both
  runs place every route (fullest pool 61 %, 91.3 bits per prefix). Small
  arrays still leave tail pieces. Each node pool is now split into four zones
  of about a quarter each, whatever its size, small blocks taken from the low
  end and large ones from the high end, with no merge across a zone bound.
  A replay of the large load's allocation trace chose the zones over other
  rules (`make alloc-replay`, the Node allocator section of the architecture).
  In that replay, with every node bank cut to 70 %, zones by the top address
  bits refused no request on the trace of the design before the zones and 9 on
  the trace of the design with them, and the zones of a quarter each refuse
  none on either, so the margin depends on the trace. The 88.1 bits per
  prefix above were measured with zones by the top address bits. A load of
  other shape can still fragment a pool, and only the generated loads have
  been replayed. The zones keep four sets of list heads and counts per node
  pool; with heads and counts cut to the bits a zone can need, the route unit
  takes 261,904 cells where the zones by address bits took 312,101 (`make
  synth-units`). The formal build's pools are one zone each, so the proofs
  never see a rounded request or a large request's choice of zone.
- A leaf row carries a parity bit per half, and lookups and the route engine
  check only their own half, but the allocator checks an order-0 free record
  by its whole row. An upset in a live leaf that shares its row with a free
  order-0 block then makes the allocator abandon that block's list, leaking
  its blocks until reset, or free a neighbour without merging. The scrubber
  reports such a row in any case. Not fixed.
- The bank depths of both builds are 1.25 times the use measured at their
  stated loads, rounded up to whole RAM tiles (the sizing document). The
  small build's stated load was run again at its new depths and places every
  route, and so do the large build's two loads (`top large measure_bits` and
  `top large measure_capacity` on commit 8fe52f1). The runs of `make test-long`
  ran at these depths on commit 907eb78, with the results given below under
  CI. The small build's
  level-3 and level-4 banks were raised afterwards from their use under
  churn (`route_churn_full`), as the sizing document gives.
  The smaller banks leave less room for a load of another shape than the
  generated one, and only the generated loads have been measured.
- On a full node bank, a prune whose length falls on a level boundary empties
  its node in place only when the walk read that node's word with good
  parity and without a free record. Otherwise it still completes with no
  space and changes nothing, because what the word names can't be freed once
  the word is rewritten. No test reaches this case.
- The whole top meets 3.0 ns at the slow corner, but its worst path is short
  of the 150 ps aim: +199 ps by ideal-clock timing and only +2 ps by the
  layout estimate (`make synth` on b63dd75, with the result memory in rows of
  eight words). The estimate's worst runs from the route engine's reconversion
  busy flag into the reclaim's level cursor, whose endpoints are at +411 ps or
  more by ideal-clock timing, and the ideal-clock worst from the route
  engine's walk opcode into its plan's old child bitmap. Neither has been
  worked on. After three attempts, 5735db1 gave +69 ps by ideal-clock timing
  and +129 ps by the layout estimate. Its ideal-clock worst ran from the route
  engine's survey state into the trie walk's level-5 early row enables, a path
  that was not among the 5,000 worst endpoints on the tree before, and the
  estimate's worst from the reclaim's free into a node pool's free slot flag.
  The third attempt took the scrubber's grant out of its pacing carry chain.
  On the tree before it (99e49e3) the top gave +88 and +13 ps, the estimate's
  worst running from the group engine's bucket overlay flag through the
  scrubber's grant and that chain into its request valid flop, and on 23da3bc
  +86 and +33 ps from the ECMP selector's lookup bucket request into the same
  flop. Every scrubber endpoint is now at +478 ps or more by ideal-clock
  timing, and neither new worst path has been worked on. On 23da3bc every
  route unit path was at +213 ps or more. The first attempt (1dc2f72), with
  the node pools' lists in their own unit, gave +61 and +17 ps on the route
  engine's free into a node pool's free slot base, where synthesis had merged
  the slot's base adds with the load of the free, and +78 ps on the
  reconversion's busy decode into the level-1 bank's early row registers. The
  slot's base now moves a clock after its take from a registered step, and the
  busy flag is a flop of its own (the synthesis and layout document). Earlier
  trees missed by 119 ps on the node pools' list counts (f8c9d6c, cb36efc),
  and met by 70 ps on the trie walk's row enables of the level-5 bank
  (385a740). Synthesis draws the netlist anew on any change of the text, and
  runs on intermediate versions of this tree moved paths with unchanged logic
  by up to about 100 ps.
- The small build's whole top, synthesized for the gate-level run of
  `make pnr`, meets 3.0 ns with 0.3 ps to spare by the layout estimate and
  89 ps by ideal-clock timing (`make pnr-gate` on b63dd75), the estimate on
  the long-prefix engine's way word into its write data and ideal-clock timing
  on the route engine's survey state into the trie walk's level-4 early write
  data. On an earlier tree it gave 2 ps and 62 ps, on the route engine's walk
  into its plan and on its leak counter, and an intermediate version of that
  tree missed by 205 ps in ideal-clock timing on the leak counter.
  `make synth` times the large build's top unless `BUILD=small` is given.
- `gbl_node_alloc_pool` is still above the 600-line guide. Its usage
  counters and bad-record report are in `gbl_node_alloc_report`, its request
  slots and block pieces in `gbl_node_alloc_slot`, its list flops in
  `gbl_node_alloc_lists` and its initial block walk in `gbl_node_alloc_build`,
  which took it from 865 to 808 lines that are neither blank nor comment. `gbl_group_bucket` (572), `gbl_group_control` (585)
  and `gbl_long_prefix_engine` (595) sit just under it.
- One mutant is waived with its reason in `dv/mutants/waivers.tsv`.
  Row 9 changes only a value that the read pointer never selects. Its proof
  (`make mutant-proofs`, Yosys's equiv passes matching both netlists signal by
  signal) closed in 1,943 s on a loaded machine, too long for the per-landing
  run, so CI keeps the waiver. Rows 7, 23 and 27 are proved equivalent on the
  small build in every mutation run, row 7 by the equiv passes and rows 23 and
  27 by eqy. Row 27 changes the reset value of a register that every region
  check loads before reading it. Its proof leaves the region unit's state
  machine unmatched, so that PDR finds the invariant from the reset state, and
  replaces the record RAM by one whose read data is an input shared by both
  designs while every RAM input is proved equal. It closed in 178 s of wall
  time and 78 CPU-seconds on a loaded machine.
- Row 24 survived its last run because its line number had not followed the
  node pool's edits. The mutation run takes the line nearest the row's number
  that holds the row's text, which on main was the free step's next-link flag
  for a buddy past the pool or zone (line 492), not the damaged-head branch
  the row was drawn on. The row names that branch again (line 551), and
  `run_mutants.py --only 24` kills it with `node_alloc small bad_head_link`.
  The fault that was applied instead, put into a copy of `rtl/` by hand and
  run through the whole allocator bench, passes 7 of its 40 runs
  (`bad_head_link`, both `bad_neighbour` runs, the three `bad_leftover`
  tests and `reserve_hold_reset`) and fails the other 33, each on the checker
  assertion `a_insert_listed`.
- Rows 5, 17, 18, 20 and 31 have left the mutant table because the lines
  they changed are gone, and the table was topped up to 30 rows by
  `draw_mutants.py --fill 30` from the units that lost them, with the kind
  that brings the table nearest to half control logic. Rows 17 and 20 left
  with the node copier's rewrite for line accesses, and rows 35 and 36 took
  their place. `run_mutants.py --only` killed rows 16, 35 and 36 with
  `route_engine small random` on that change; the other rows were not run
  on it.
- `make formal` proves three of the requirements' five properties without a
  depth limit, one of them only in part, and checks a fourth to a bounded
  depth, all on the formal build (see the formal proofs document). Of the
  fifth, the commit property, it proves the trie walk's side without a depth
  limit, and `make formal-commit` checks the route engine's side to depth 30.
  Its harness now carries the result memory's row buses and the node banks'
  line buses, and with the node copiers' line accesses it passed to depth 30
  (2,043 s of wall time on a loaded machine).
  The completion bound is proved for the commands that the dispatcher
  executes itself, and for every long-prefix command (host and ternary
  routes) on the long-prefix engine alone, from its accept to its completion. The dispatcher's clocks
  around an engine command, its hand-off and the drain wait of the last
  write, are not proved, so no long-prefix bound from the last command beat
  is proved. The ternary table's port serves no lookups, so by our reading
  of its arbiter its grant comes within a few clocks (not proved), yet the
  proof takes the general 48-clock wait for each of the `T` reads of a
  command's scan. The long-prefix bounds are loose by up to about 45 clocks a
  ternary entry (1,440 clocks in the large and small builds) until a grant
  proof of that port without lookups replaces the assumption. Route
  add, delete, modify and prune have no proved bound. Their bounds
  in the interface specification are sums of accesses taken from the RTL,
  and the route engine's harness with a model allocator (`make
  formal-route-bound`, outside CI) did not finish: PDR ran for 47 minutes
  without an answer, and k-induction with no helper assertions fails its
  step from a state that no run reaches.
  The bounds are checked only in simulation, by `gbl_route_bound_chk`, and
  they also rest on an allocator answer time and on the route unit's share
  passing at most two allocator accesses ahead, which no proof covers. The group commands' bounds are
  proved on the group engine alone, with the limits that the formal proofs
  document lists, and the specification's member remove bound is measured in
  simulation only (`top group_remove_bound`). The grant waits are proved once
  initialization has finished, and each command bound holds for a command
  that finds no earlier command pending. The allocator property is checked on one pool at a time to depth
  40, on the formal build's level-1 node pool cut to 16 half rows (with
  records of two units) and on its result pool cut to 8 words. Its reach
  tasks show that this depth holds an allocation, its free, the free's drain
  and the reuse of the same units (steps 35 and 37). The drain is the limbo
  FIFO's rule written into the harness, so the FIFO itself is checked only in
  simulation by the allocator's bound checkers. The property has no proof
  without a depth limit: k-induction to depth 20 on the result pool ends
  undecided, its induction step starting from free lists that no run
  builds, and PDR on the result pool did not close in 25 minutes. The property that a lookup across a commit sees the old
  or the new longest match is not proved whole. A walk across one commit
  write returns the walk before or after it, without a depth limit. The
  route engine's check reaches only the first command after reset in its 30
  clocks and no second commit, so the rule that commits come a drain apart,
  and with it a second command and a leaf reconversion's or a delete's second
  commit, is checked in simulation only (`a_commit_drained`), and a prune's
  reclaim is not reached.
  The formal build has no inline prefix parts. What joins the parts is
  assumed (see the formal proofs document). In simulation
  `gbl_route_commit_chk` checks the whole property on every lookup of every
  top-level test. The earlier route commit harness's add task, bounded at
  depth 66 and run by hand, did not finish (stopped after step 55 at 29
  minutes), so it is not a pass.
- Verilator records no hit for a branch of the form `if (...) return ...;`,
  so seven such lines are left out of the coverage figures with that reason.
- The trie walk and the route unit are laid out only at the formal build's
  sizes and the group engine only at the small build's (see Layout). The
  whole top has not been laid out, nor any unit at the large build's sizes
  where it holds many RAM macros.
- The small build's trie walk (50,986 cells, 100 RAM macros), past the
  40,000-cell guide, was laid out once outside `make pnr` at 40 % core
  utilization to see how the stride-6 levels and their macros fare, and
  missed by far. After the clock tree and repair, setup at WC was -1,052 ps,
  from the lookup's VRF input to the write data of a level-0 macro. Over its
  die of 0.86 mm² the clock tree reaches the registers after about 1.0 ns,
  while the port delays' virtual clock spans 543 ps to 987 ps of that, and
  hold repair at 3,866 endpoints took back setup slack. The run was stopped
  before routing. As in the large next-hop table below, the path runs from a
  port to a macro pin in one clock across a die of this size.
- The largest trie level stage with its bank, `gbl_trie_stage` at level 4 of
  the large build at its earlier depth (320 RAM macros, 2.7 mm², now 245),
  does not meet timing after two attempts of `make pnr-rows` with `PNR_UNITS=gbl_trie_stage` on four cores.
  The first missed setup at WC by 3,272 ps after the clock tree, from the
  request input to a far group's write-data register, and by 461 ps on the
  compute clock's path to the next level's row after the global route's
  repair, when it was ended for lack of memory. The second, with the group
  registers loaded in every clock, missed by 4,250 ps after the clock tree on
  the same crossing through the arbiter's write-data mux, and was stopped.
  Neither reached routing, the BC corner or the router's checks, so the stage
  has no hold, DRC or equivalence figures. The paths are split in the
  architecture document's wrapper section, with the fixes not yet built. No
  smaller bank was laid out in their place.
- The result memory (40 macros) and the ECMP selector have not been laid out
  at the large build's sizes.
- The large build's next-hop table, 64 RAM macros, meets every figure laid
  out alone (`make pnr`: setup +611 ps at WC, hold +20 ps at WC and +15 ps at
  BC). Before its reads went through the RAM wrapper's group registers the
  same flow gave setup +396 ps and hold -7 ps at BC, with 680 to 810 ps of hold
  buffers on the maintenance inputs into the macros (see the architecture
  document's section on the RAM wrapper). It now asks its reads in the clock
  the lookup enters, which made the latency 55 clocks. It was not laid out
  again after the arbiter's and the wrapper's later changes.
- Tables whose arbiter chooses one clock early (the trie's node banks, the
  result memory, the next-hop copies, the host table ways and the member
  tables) grant the engine, raw access or the
  scrubber at most every other clock, because a request granted in one clock
  is not known to be followed by another. Such a requester alone on the table
  runs at half rate there, as the scrubber does at interval 1.
  Initialization is exempt and writes one row per clock. On these tables a
  held request is granted within 49 clocks (98 through the next-hop share),
  one more than elsewhere, as the interface specification now states, and the
  command bounds rose with it to ``L + 55`` and ``L + 152``.
- Initialization's grant on a table chosen a clock early is now given in the
  choosing clock, so it depends on the lookup's early request. In the trie
  walk this makes the path from a level's word through the next bank's
  request into that bank's initialization grant output the worst on an
  earlier tree, at +22 ps by the layout estimate and +99 ps by ideal-clock
  timing (`make synth-units`). On 1328567 no grant output is among the
  walk's 5,000 worst endpoints by ideal-clock timing, the last at +552 ps. In
  the top that output runs on to the initialization unit's row counters,
  which are not near the banks.
- The `gbl_cmd_bound` proof takes each table's read latency (three clocks
  after the grant on a host table way, two elsewhere) from the RTL as an
  assumption that no proof covers, and so does `gbl_long_prefix_bound`. It is
  checked in simulation only, by the dispatcher's checker
  `gbl_cmd_dispatch_chk` (`a_raw_read_return`).
  We do not know whether the raw and seed bound ``L + 55`` is tight. With
  ``L + 54`` in a copy of the harness, the induction step fails from a state
  in which a raw read has waited 46 clocks in the completion queue, which the
  RTL does not allow because a raw read takes no drain mark, so that run
  decided nothing.
- The ECMP selector's bucket and activity tables (128 and 64 RAM macros in
  the large build) still take their request in the access clock and drive
  their tiles from one point. Asked in the clock of the bucket add instead,
  the add and the decode of 64 tile rows missed the clock by 211 ps by
  ideal-clock timing (`make synth-units`), and the latency budget has no
  clock left for them. The group tables, the key unit's seed table and the
  ternary table also take their request in the access clock, but each is one
  group of at most four tile rows (two to five macros), so no path of theirs
  crosses more than one group's field.
- The layout reads the RAM macro's only Liberty view, at the typical corner,
  for both the slow and the fast corner.
- The host table (small build, 40 RAM macros) missed hold after two earlier
  attempts, by 23 ps at WC and 14 ps at BC, on a maintenance input into a
  macro's write data and on a response output. Its sets are now asked a clock
  early, so every maintenance input reaches the macros through the RAM
  wrapper's registers, and it meets every figure (`make pnr`: hold +31 ps at
  WC and +19 ps at BC). Its maintenance responses now leave a register of
  their own before the ports, a clock later, and it has not been laid out
  again since.
- The synthesis library for the RAM macros exists only at the typical corner,
  so macro timing is not at the slow corner.
- The gate-level run covers one top-level test, `top small lookup_one_group`
  (`make pnr`), on the synthesized netlist without wire delays.
- In the second simulator (`make test-sim2`, outside CI) the 199 top-level
  runs of `dv/top/tests*.list` gave 198 passed and 1 failed on commit
  2f58176, in 41 minutes on one core shared with other jobs. The failing run
  is `small lookup_underlay`. Every result matched the reference model, but
  only 19 came from a backup port, where the test requires at least 20 to
  have exercised failover. Its list line has no `+SEED`, so its keys and
  downed ports follow the simulator's own random stream, which differs from
  Verilator's, where the same line gives 41 backup results. With the second
  simulator's seeds 2, 3 and 4 the run gave 41, 30 and 27 and passed. The
  test's stimulus has not been widened, so the run stays failing there.
- A removal surveys its keeper's array every time, even when the array can
  hold no empty node and is not of full nodes, and the next command's walk
  waits for the survey (Design review findings, DR-77).
- A prune on a level boundary, on a full node bank, whose covered node has
  bad parity completes with no space and writes nothing, so software must
  free node memory of that level before the prune can recover the range.
  Rewriting the bad word in place is not built, and no test covers the case
  (Design review findings, DR-78).
- Verilator 5.052 misjudges some assertions on nets declared inside generate
  blocks, so several checkers assert on ports and flops only.
- CI exceeds its time and CPU budgets. The last run of `.ci/run`, in a
  fresh clone with an empty HOME on 8 cores with nothing else running, on
  commit 7d576dd, passed: 503 passed and none failed, the coverage check
  included (98.3 % of lines, 97.7 % of branches, 35 of 35 cover points); all
  28 formal tasks passed; and all 30 mutant rows passed. It took 55.9
  minutes of wall time and 357.3 CPU-minutes by the shell's count, while the
  stages report 298.8 for the tests (builds 123.7, runs 148.4), 25.7 for
  formal beside them, 55.4 for the mutants and 3.1 for lint and elab, whose
  sum is higher. We have not found where the two counts differ.
  The top-level builds, which grew with the node banks' lines, took 1,415 s
  (small) and 1,450 s (large) of wall time with coverage, so the test stage
  waits on them. The run on 0a5a6fa, on a machine loaded to 8 to 26, took
  62.0 minutes and 322.3 CPU-minutes. The run before, on 2f58176 with a
  load of 9 to 13, took 22.0 minutes and 139.7 CPU-minutes, against the
  budget of 30 minutes and 110 CPU-minutes. Compiling the tests'
  sequences at -O0 saved 152 of 874 CPU-seconds of the small top's build but
  made five of its runs 1.6 to 1.9 times as long, so the runner keeps -O1.
  Profiles of top-level runs spend most of their time evaluating the
  design a clock at a time, mostly on route adds through the command port.
  To meet the budget, some runs that once ran in CI now run only in
  `make test-long`: the formal-size runs of every unit bench; the large-build
  runs of `route_dependent_convert`, `route_dependent_collapse`,
  `route_dependent_flap`, `route_dependent_modify`, `route_dependent_region`,
  `group_scan_stream_other`, `group_remove_keeps` and `group_candidate_hits`
  (their small-build runs stay in CI); the churn run over 3/16 of the small
  build's stated table (CI runs 1/16); and the two reserve sequences, which
  now fill the result memory at its shipped depth. `make test-long` also
  holds the other long runs of `dv/top/long.list` and `dv/unit/*/long.list`,
  and it is the gate that must pass before a release. Its last run, on
  commit 907eb78 (before the result memory rows), passed 96 runs and failed
  3 in 10,080 s of wall time on a machine shared with other builds: `node_alloc
  formal random` failed ("allocation did not complete"; it passes on 385a740
  and first fails on d34cf10), and `top large route_delete_full_memory` and
  `top small route_churn_full` hit the runner's 2,400 s wall-clock limit.
  Run again alone with no limit, those two passed in 3,745 s and 4,368 s, so
  the gate now gives each run 10,800 s, as `make measure` does. The
  allocator run stopped because of its bench. Its random mix kept a result
  block that the pool had handed out whole from its reserve, and then waited
  for a reserve request that the pool holds until that block comes back, as
  the architecture document's section on the node allocator states. The
  bench now gives such a block back on its own, as the engine does, and
  `node_alloc formal reserve_mix` repeats the case. With that change every
  run of the allocator's `long.list` passed, but `make test-long` has not
  been run again as a whole, so the gate has not yet passed. The reserve
  sequences passed at the shipped depth. `make test-long` has not been run on the
  result memory rows.
- The allocator bench's `small random.1` run (`+BUSY=2`) draws its background
  lookup load from another random stream since the bench's helpers moved into
  a class, so it makes 1,857 allocations where it made 1,851. It passes.
