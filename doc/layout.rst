Synthesis and layout
====================

Synthesis timing
----------------

Each unit top is synthesized alone at the slow corner with the clock of
3.0 ns, and every port takes a fifth of the period for the neighbouring
unit's register and the wire (``syn/gbl.sdc``). The first slack is the
synthesis tool's estimate of the layout and the second is ideal-clock timing
of the netlist. Figures from ``make synth-units``, large build. The trie walk,
the result merge, the port arbiter and the route unit were taken on 1328567,
with the node banks of levels 1 to 10 in lines of eight rows, the lane select
in the RAM wrapper and the copiers' line accesses. The port arbiter's unit top
has one lane, its default. The ECMP selector, the next-hop table, the
long-prefix unit and the group engine were taken on an earlier tree, after the result memory's early request
and the host table's response registers, the key unit after the RAM wrapper's
group registers, the scrubber on 5735db1, and the rest on earlier trees. The
RAM wrapper's group address registers now hold only the row bits of one tile
in every table asked a clock early, which the figures of the units other than
the trie walk, the result merge, the port arbiter and the route unit predate.
So do the RAM wrapper's lane select and the lane index pins of the one-lane
tables.

The group engine's paths within 150 ps have been pipelined. The unbalanced
count is only as wide as the number of groups, which took its carry chain,
at +140 ps by ideal-clock timing, off the list of worst paths. The next run of the same
engine then showed the bucket pass's rewrite decision at +75 ps, from the
buffered word's parity through the rewrite compare into the write request, so
the buffer now takes each word's parity as it arrives. The route unit's figure is with the node pools in four zones of a quarter each.

The node pools' list heads, counts and flags sit in ``gbl_node_alloc_lists``,
written through one-hot registers that name the operation's list and the
split's list a clock ahead, which took the pools' operation order off the
list of worst paths. The first run with them (1dc2f72) had the route unit
alone at +5 ps by the estimate and -45 ps by ideal-clock timing, from the
retirement count input through the limbo release into a pool's free slot
base. Synthesis had merged the slot's two base adds, the step past a taken
piece and the held block's rest, with the load of a new free, so the whole
free handshake ran into one carry chain. The base now moves in the clock
after a take or a held load, by a registered step, and the add starts from
flops alone. A taken piece costs no clock, since the sequencer spends at
least two on every piece, and only the first piece of a held block's rest
waits one clock. The route unit then gave +71 ps and +314 ps (23da3bc), on a
pool's next link register to the maintenance request output. On b63dd75, with
the row-wide result array job, it gave +69 ps and +243 ps on a pool's
operation base register to the same output. On 1328567, with each node
bank's copier making line accesses, it has 375,852 cells and gives +116 ps
and +271 ps, both on an update slot's allocation flag into a node pool's free
slot flag.

The trie walk grew from 115,408 cells to 524,567 with the node bank lines,
because each group's read and write registers hold a whole line. It gives
+108 ps by the estimate, from level 9's read group register through the
select between its groups, whose select lines fan out to about 1,200 pins,
and the level's match into its lookup register. By ideal-clock timing it
gives +184 ps, from level 2's read group register into the level-3 bank's
early group address register.

Whole top
~~~~~~~~~

``make synth`` synthesizes the whole ``gbl_top`` of the large build with the
same library and clock. The target is positive slack, with every path aimed
at 150 ps or more.

=========  =========  ===========  ===============  ==================================================
Tree       Cells      Estimate ps  Ideal clock ps   Worst path
=========  =========  ===========  ===============  ==================================================
1328567    1,123,699  +3           +112             the level-1 bank copier's request register into
                                                    the level-1 bank's early group write data (the
                                                    estimate's worst is the level-4 bank's read group
                                                    register through the word's parity into the
                                                    walk's parity report); the node banks in lines of
                                                    eight rows
b63dd75    621,516    +2           +199             the route engine's walk opcode into its plan's old
                                                    child bitmap (the estimate's worst is the
                                                    reconversion's busy flag into the reclaim's level
                                                    cursor); the result memory in rows of eight
                                                    words, every result merge endpoint at +591 ps or
                                                    more
5735db1    616,863    +129         +69              the route engine's survey state into the trie
                                                    walk's level-5 early row enables (the estimate's
                                                    worst is the reclaim's free into a node pool's
                                                    free slot flag); every scrubber endpoint at
                                                    +478 ps or more
99e49e3    616,864    +13          +88              the group engine's region state into its record
                                                    macros (the estimate's worst is the group engine's
                                                    bucket overlay flag through the scrubber's grant
                                                    and pacing carry chain into its request valid
                                                    flop)
23da3bc    611,775    +33          +86              ECMP selector's lookup bucket request, through the
                                                    scrubber's arbitration and a carry chain, into the
                                                    scrubber's request valid flop (the estimate's worst
                                                    is the scrubber's own read pipeline into the same
                                                    flop); every route unit path at +213 ps or more
1dc2f72    610,678    +17          +61              the route engine's free into a node pool's free
                                                    slot base, through the merged carry chain; next
                                                    the reconversion's busy decode into the level-1
                                                    bank's early row registers at +78 ps
=========  =========  ===========  ===============  ==================================================

The reconversion's busy flag selected every port, request and free that the
route engine shares with it, and was decoded from its state with fan-outs of
about 50. It is now a flop of its own, moved with the state into and out of
idle and asserted equal to the decode, and its path is off the list.

The scrubber's request valid flop was then the estimate's worst endpoint. A
grant from any table's port arbiter, which follows the lookup request in the
same clock, chose the elapsed count and the next table and then went through
the 17-bit pacing compare. We now make the compare twice from registered
state, once for a clock with a grant and once for a clock without, and the
grant only picks the result. After a grant one clock has passed, so that
compare is against a constant and needs no adder. The behaviour is unchanged,
and the scrubber's checker holds the request valid flop to a pacing model
written the old way. The whole top was still short of the 150 ps aim on
5735db1, on paths that were not among the worst before. On b63dd75, with the
result memory in rows of eight words, ideal-clock timing gives +199 ps, but
the estimate gives +2 ps on the reconversion's busy flag into the reclaim's
level cursor (``make synth``). Neither path has been worked on.

On 1328567 the node banks of levels 1 to 10 hold eight rows a line, and the
top has 1,123,699 cells and 275,161 registers. Both timings meet and both
are short of the aim, +3 ps by the estimate and +112 ps by ideal-clock
timing. The ten worst path groups by ideal-clock timing are the level-1
bank's early group write data, from its copier's request register, and the
free slot flags, bases and add flags of the node pools, from the allocator's
limbo read register, at +158 ps to +240 ps. No endpoint of the result merge
is among the top's 5,000 worst by ideal-clock timing, the last of which is at
+482 ps. None of these paths has been worked on.

Layout
------

``make pnr`` takes unit tops through synthesis and then through the router
under the stock OpenROAD-flow-scripts with the ASAP7 platform and its fakeram
macros, from one flow configuration (``pnr/config.mk``) and one constraint file
(``pnr/gbl.sdc``). The clock is 3.0 ns (333 MHz). Every input has a maximum
delay of 600 ps and a minimum of 30 ps, every output a maximum of 600 ps and a
minimum of -20 ps, and the reset is timed like any other input once the flow
has buffered it. The port delays count from a virtual clock that the router
keeps aligned with the clock tree's arrival at the unit's registers, as a
neighbouring unit on the same tree would see it.

The flow times at the slow corner (WC) and repairs hold at both corners.
The hold repairs after the clock tree and after the global route may each add
buffers up to half the design's instance count (``HOLD_BUFFER_PERCENT`` in
``pnr/config.mk``), where the repair's own cap is a fifth. The stock flow has
no variable for that cap, so ``pnr/hold_buffers.tcl`` passes it to both
repairs. Because the stock step inserts its hold buffers after the last
repair of slew and load, ``pnr/post_grt.tcl`` repairs these again on the
global routes before detailed routing. ``pnr/corners.tcl`` then reports setup
and hold at WC and at the fast corner (BC) on the extracted wires, with the
wiring opens and antenna faults, and writes every endpoint that misses hold
at either corner to a report of its own. The router's own rule check gives
the DRC count, and the flow's final report the pins over their slew or load
limit. Each routed netlist is proved
equivalent to its RTL in the checker's one-way mode, where every power-up
state of the netlist must act as some power-up state of the RTL and registers
need not pair one to one, with the RAM macros compared at their pins. Last,
the small build's whole ``gbl_top`` is synthesized and its netlist runs ``top
small lookup_one_group`` in the second simulator with the platform's cell
models and ``syn/asap7_macros_sim.v``, starting from unknown register values.
The testbench checks there that every control output is known in each clock
once a reset has been seen. ``make pnr`` runs outside CI, and
``tools/pnr_table.py`` writes the table below from its reports.

Each unit is laid out alone. The large build is used where a unit fits, and
so is the next-hop table, whose 64 RAM macros take a die of about 0.55 mm².
The ECMP selector, the host table and the result merge use the small build's
sizes. The port arbiter, the result merge, the trie walk and the route unit
rows were laid out on 1328567, with the node banks of levels 1 to 10 in lines
of eight rows and the lane select in the RAM wrapper. The small build's
result memory is eight RAM macros. The next-hop and host table rows were laid
out on the tree with the RAM wrapper's group registers, and the other rows on
an earlier tree; those units were not laid out again, though every table's
RAM wrapper and port arbiter have changed since. The long-prefix
unit, 79,126 cells whole, is laid out as its engine, its ternary table and its
host table. A unit whose maintenance buses give it far more pins than cells
gets a die as large as its pins need, so the dispatcher's 26,827 pins take a
die of about 0.4 mm² for 3,300 µm² of cells.

Units past 40,000 cells are laid out at reduced sizes. The group engine,
55,952 cells at the large build's sizes, is laid out at the small build's,
23,646 cells with 20 RAM macros. The trie walk and the route unit stay past
40,000 cells even at the small build's sizes (50,986 cells with 100 RAM
macros, and 204,822 cells), so they are laid out at the formal build's. There
the walk has eight levels of stride 2 whose node banks, 8 to 32 rows each,
are flops (30,821 cells on 1328567, 29,640 on an earlier tree), and the
route unit has 48,560 cells on 1328567 and no RAM (49,929 on b63dd75). The
formal build keeps one result word a row and one node row a line, so neither
layout shows the cost of registers and buses a whole line wide.
These two layouts show how the units' pipelines, ports and control fare in
layout, but not the logic depth of a stride-6 level or the walk's RAM macros.
``make pnr-rows`` with ``PNR_UNITS`` set lays out only the named units and
rewrites only their rows below.

Hold buffers at the fast corner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On 1328567 the result merge was first laid out with the repair's default cap
of a fifth. Both hold repairs stopped at it, after 2,601 buffers behind the
clock tree and 3,122 after the global route, and 35 endpoints missed hold at
BC by 40 ps to 46 ps. All 35 were output ports, bits of the maintenance
response and of the row read data, and no endpoint missed hold at WC. With
the cap at half, a new synthesis of the same RTL, again 5,209 cells, took
4,812 and 1,166 buffers and met hold by 53 ps at WC and 16 ps at BC, and
setup by 990 ps at WC. The port arbiter,
the trie walk and the route unit were laid out once, with the raised cap, and
each of their repairs stayed below the default cap as well (the most was the
route unit's 9,739 buffers behind the clock tree, for 58,589 instances after
placement).

Outputs miss hold at BC and not at WC because the port delays' virtual clock
has one arrival for both corners, near the clock tree's at WC. On the result
merge a hold check at an output counts from 265 ps at both corners, and the
tree reaches the register that drives
``result_row_rdata_o[4]`` at 264 ps at WC but at 138 ps at BC. At BC that
output must therefore hold about 127 ps longer than it would against a
neighbour whose clock arrives with ours. This is how the port model times the
fast corner, not a relaxed clock, and it has not been changed.
