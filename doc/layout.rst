Synthesis and layout
====================

Synthesis timing
----------------

Each unit top is synthesized alone at the slow corner with the clock of
3.0 ns, and every port takes a fifth of the period for the neighbouring unit's
register and the wire (``syn/gbl.sdc``). The first slack is the synthesis
tool's estimate of the layout and the second is ideal-clock timing of the
netlist. The README's table of synthesis timing per unit gives the figures of
``make synth-units`` for the large build, all taken on 70bd133. That tree has
the node banks of levels 1 to 10 in lines of eight rows, the lane select in
the RAM wrapper and the copiers' line accesses. The port arbiter's unit top
has one lane, its default.

The two largest units give these figures:

====================  =======  ===========  ==============  ==============================
Unit                  Cells    Estimate ps  Ideal clock ps  Worst paths
====================  =======  ===========  ==============  ==============================
``gbl_trie_walk``     524,567  +108         +184            by the estimate, level 9's read
                                                            group register through the
                                                            select between its groups into
                                                            its lookup register, and by
                                                            ideal-clock timing, level 2's
                                                            read group register into the
                                                            level-3 bank's early group
                                                            address register
``gbl_route_unit``    375,852  +116         +271            by both, an update slot's
                                                            allocation flag into the result
                                                            pool's free slot flag
====================  =======  ===========  ==============  ==============================

Each group's read and write registers in the trie walk hold a whole line,
which accounts for most of its cells. The select lines between a level's
groups fan out to about 1,200 pins.

The route unit's node pools are in four zones of a quarter each. Their list
heads, counts and flags sit in ``gbl_node_alloc_lists``, written through
one-hot registers that name the operation's list and the split's list a clock
ahead, which keeps the pools' operation order off the worst paths. A pool's
free slot base moves in the clock after a take or a held load, by a registered
step, which lets the add start from flops alone. If the base moved in the same
clock, synthesis would merge the slot's two base adds (the step past a taken
piece and the held block's rest) with the load of a new free, and the whole
free handshake would run into one carry chain. A taken piece costs no clock,
since the sequencer spends at least two on every piece. Only the first piece
of a held block's rest waits one clock.

The reconversion's busy flag selects every port, request and free that the
route engine shares with the reconversion, with fan-outs of about 50. It is a
flop of its own rather than a decode of the state, moved with the state into
and out of idle and asserted equal to the decode.

A grant from any table's port arbiter follows the lookup request in the same
clock and decides the scrubber's elapsed count and next table. The scrubber
therefore makes its 17-bit pacing compare twice from registered state, once
for a clock with a grant and once for a clock without, and the grant only
picks the result. After a grant one clock has passed, so that compare is
against a constant and needs no adder. The scrubber's checker holds the
request valid flop to a pacing model that makes one compare after the grant's
choice.

The group engine's unbalanced count is only as wide as the number of groups,
which keeps its carry chain off the worst paths. Its worst path by ideal-clock
timing, at +68 ps, runs from the activity time input into the bucket pass's
state register, and by the estimate, at +97 ps, from the quota map's read
select into its above-quota flags. Neither has been worked on. The bucket pass's buffer takes each word's parity as the word
arrives, which keeps the parity off the rewrite decision's path into the write
request.

Whole top
~~~~~~~~~

``make synth`` synthesizes the whole ``gbl_top`` of the large build with the
same library and clock, and ``make synth BUILD=small`` that of the small
build. The target is positive slack, with each path aimed at 150 ps or more.
Both builds were synthesized on 0ae05e3. Both meet the clock by both timings,
and both are short of the aim by the estimate.

=====  =========  =========  ===========  ===========  ====================================
Build  Cells      Registers  Estimate ps  Ideal clock  Worst paths
                                          ps
=====  =========  =========  ===========  ===========  ====================================
large  1,123,699  275,161    +3           +112         by the estimate, the level-4 bank's
                                                       read group register through the
                                                       word's parity into the walk's parity
                                                       report, and by ideal-clock timing,
                                                       the level-1 bank copier's request
                                                       register into the level-1 bank's
                                                       early group write data
small  659,369    162,377    +4           +304         by the estimate, the reclaim's free
                                                       valid register into the result
                                                       pool's free slot flag, and by
                                                       ideal-clock timing, the level-2 bank
                                                       copier's request register into the
                                                       level-2 bank's early group write
                                                       data
=====  =========  =========  ===========  ===========  ====================================

In the large build the next nine of the ten worst path groups by ideal-clock
timing are the free slot flags, bases and add flags of the node pools, from
the allocator's limbo read register, at +158 ps to +240 ps. No endpoint of the
result merge is among the top's 5,000 worst by ideal-clock timing, the last
of which is at +482 ps. In the small build the ten worst groups, at +304 ps to
+429 ps, are the early group write data of five node banks, two levels'
lookup registers and the free slot flags of two node pools and the result
pool. None of these
paths has been worked on.

Layout
------

``make pnr`` takes unit tops through synthesis and then through the router
under the stock OpenROAD-flow-scripts with the ASAP7 platform and its fakeram
macros, from one flow configuration (``pnr/config.mk``) and one constraint file
(``pnr/gbl.sdc``). The clock is 3.0 ns (333 MHz). Each input has a maximum
delay of 600 ps and a minimum of 30 ps, each output a maximum of 600 ps and a
minimum of -20 ps, and the reset is timed like any other input once the flow
has buffered it. The port delays count from a virtual clock that the router
keeps aligned with the clock tree's arrival at the unit's registers, as a
neighbouring unit on the same tree would see it.

The flow times at the slow corner (WC) and repairs hold at both corners. The
hold repairs after the clock tree and after the global route may each add
buffers up to half the design's instance count (``HOLD_BUFFER_PERCENT`` in
``pnr/config.mk``). The repair's default cap is a fifth, and with it the
result merge missed hold at BC by up to 46 ps on 35 output ports (1328567).
The stock flow has no variable for that cap, so ``pnr/hold_buffers.tcl``
passes it to both repairs. Because the stock step inserts its hold buffers
after the last repair of slew and load, ``pnr/post_grt.tcl`` repairs these
again on the global routes before detailed routing. ``pnr/corners.tcl`` then
reports setup and hold at WC and at the fast corner (BC) on the extracted
wires, with the wiring opens and antenna faults, and writes the endpoints that
miss hold at either corner to a separate report. The router's rule check gives
the DRC count, and the flow's final report the pins over their slew or load
limit. Each routed netlist is proved equivalent to its RTL in the checker's
one-way mode, where every power-up state of the netlist must act as some
power-up state of the RTL and registers need not pair one to one, with the RAM
macros compared at their pins.

Last, the small build's whole ``gbl_top`` is synthesized and its netlist runs
``top small lookup_one_group`` in the second simulator with the platform's
cell models and ``syn/asap7_macros_sim.v``, starting from unknown register
values. The testbench checks there that every control output is known in each
clock once a reset has been seen. ``make pnr`` runs outside CI, and
``tools/pnr_table.py`` writes the README's layout table from its reports.
``make pnr-rows`` with ``PNR_UNITS`` set lays out only the named units and
rewrites only their rows.

Each unit is laid out alone, at the large build's sizes where it fits. The
next-hop table also takes the large build's sizes, and its 64 RAM macros take
a die of about 0.55 mm². The ECMP selector, the host table and the result
merge use the small build's sizes, where the result memory is eight RAM
macros. The long-prefix unit is laid out as its engine, its ternary table and
its host table. A unit whose maintenance buses give it far more pins than
cells gets a die as large as its pins need. The dispatcher's 26,827 pins take
a die of about 0.4 mm² for 3,300 µm² of cells.

Units past 40,000 cells are laid out at reduced sizes. The group engine is
laid out at the small build's, 23,646 cells with 20 RAM macros. The trie walk
and the route unit stay past 40,000 cells even at the small build's sizes
(50,986 cells with 100 RAM macros, and 204,822 cells, recorded in f314c34), so
they are laid out at the formal build's. There the walk has eight levels of
stride 2 whose node banks, 8 to 32 rows each, are flops, and the route unit
has no RAM. On 1328567 they have 30,821 and 48,560 cells. The formal build
keeps one result word a row and one node row a line. These two layouts show
how the units' pipelines, ports and control fare in layout, but not the
registers and buses a whole line wide, the logic depth of a stride-6 level or
the walk's RAM macros.

The rows of the layout table were taken on the trees below. A commit that
only records figures names the tree just before it.

==========================================  ======  ==========================
Unit                                        Build   Tree
==========================================  ======  ==========================
``gbl_port_arbiter``                        large   1328567
``gbl_result_merge``                        small   1328567
``gbl_trie_walk``, ``gbl_route_unit``       formal  1328567
``gbl_nexthop``                             large   recorded in 088f2bd
``gbl_host_table``                          small   recorded in 088f2bd
``gbl_group_engine``                        small   recorded in f314c34
``gbl_key_hash``                            large   recorded in 4c75fc2
``gbl_ecmp_select``                         small   recorded in 4c75fc2
``gbl_admit``, ``gbl_cmd_dispatch``,        large   recorded in 47da505
``gbl_regs``, ``gbl_scrubber``,
``gbl_mem_init``,
``gbl_long_prefix_engine``,
``gbl_ternary_table``
``gbl_trie_stage``                          large   recorded in d65de99
==========================================  ======  ==========================

The units not taken on 1328567 were not laid out again, though every table's
RAM wrapper and port arbiter have changed since. The route unit's node copier
has changed after 1328567 only for lines of one row, which the formal build
uses, and the route unit's layout predates that change. The level-4 trie
stage with its bank fails layout, as the README's known issues describe.

Hold buffers at the fast corner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the cap at half, the result merge (5,209 cells on 1328567) took 4,812
hold buffers behind the clock tree and 1,166 after the global route, and met
hold by 53 ps at WC and 16 ps at BC. The repairs of the port arbiter, the trie
walk and the route unit on 1328567 all stayed below the default cap. The most
was the route unit's 9,739 buffers behind the clock tree, for 58,589 instances
after placement.

Outputs are the hard endpoints for hold at BC, and not at WC, because the port
delays' virtual clock has one arrival for both corners, near the clock tree's
at WC. On the result merge a hold check at an output counts from 265 ps at
both corners, and the tree reaches the register that drives
``result_row_rdata_o[4]`` at 264 ps at WC but at 138 ps at BC. At BC that
output must therefore hold about 127 ps longer than it would against a
neighbour whose clock arrives with ours. This is how the port model times the
fast corner, not a relaxed clock.
