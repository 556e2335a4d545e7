Gable-ECMP microarchitecture
============================

Gable-ECMP is one synchronous block on a single 333 MHz clock. A lookup enters
as a packed key, walks a fixed-latency pipeline of single-port SRAM stages and
leaves as a result 54 clocks later. The pipeline never stalls. Keys are only
admitted when a credit guarantees a place in the result FIFO, and one input
slot in 16 is left empty, so every SRAM sees at least one free cycle in 16 for
maintenance. Software changes tables through engines that use those free
cycles, and a lookup in flight is never disturbed by them.

This document explains how the block is built. What is visible at the ports is
specified in the interface specification, and the figures there are the ones
that count.

Block diagram
-------------

::

   key ──> gbl_admit ──> gbl_key_hash ──────────(delay)───────────┐
             │ credits     gbl_trie_walk L0 .. L10 ──> result addr │
             │                         │                            v
             │                   gbl_result_merge <── gbl_long_prefix
             │                         v
             │             gbl_ecmp_select (overlay) ── down bits
             │                         v
             │             gbl_ecmp_select (underlay)
             │                         v
             │                   gbl_nexthop (copies A and B)
             v                         v
   result <── result FIFO and liveness choice <── port_live_i (synchronized)

   AXI4-Lite ──> gbl_regs           commands ──> gbl_cmd_dispatch ──> completions
                                                 │ hand-off
                     gbl_route_unit (gbl_route_engine, gbl_node_alloc),
                     gbl_long_prefix, gbl_group_engine
   gbl_mem_init, gbl_scrubber, engines, gbl_cmd_dispatch ──> per-table gbl_port_arbiter

Units
-----

==================  =========================================================
Module              Job
==================  =========================================================
gbl_top             wiring, the maintenance fabric, delay lines
gbl_admit           slot counter, credits, admission and retirement counts,
                    result FIFO, liveness choice on the way out
gbl_key_hash        per-VRF seed read, symmetric ordering, CRC-32 and CRC-16
gbl_trie_walk       root table and node levels, best match, result address
gbl_result_merge    result memory read, ranking against the long-prefix unit,
                    decoding of the forwarding index
gbl_ecmp_select     group table, bucket memory and activity memory of one
                    level; two instances
gbl_nexthop         both next-hop copies
gbl_port_arbiter    one per table, shares the port between the lookup and
                    maintenance
gbl_sram_sp         single-port RAM wrapper, two-clock registered read
gbl_mem_init        writes the empty value into every table after reset
gbl_scrubber        background parity reads
gbl_cmd_dispatch    command framing, raw access, next-hop, seed and down-bit
                    writes, hand-off to the engines, drain marks, completions
gbl_regs            AXI4-Lite registers, counters, interrupts, activity time
gbl_route_unit      the route engine and the node allocator with the share
                    modules of their common table requesters
gbl_route_engine    route add, delete, modify and prune by copy-on-write
gbl_node_alloc      binary buddy pools of the node banks and the result
                    memory, limbo until the drain mark
gbl_long_prefix     host table, ternary table and their update engine
gbl_group_engine    group and member commands, quotas, bucket rewrite, aging
                    scan, member tables
gbl_mnt_share       two requesters on one table requester, with a lock for
                    read-modify-write
==================  =========================================================

The lookup pipeline
-------------------

A level takes three clocks. The address is registered into the RAM wrapper,
the data comes back registered two clocks later, and in that clock we check
parity and compute the next address. The table gives the clock at which each
step ends, counting the key handshake as clock 0.

========  =======================================================
Clocks    Step
========  =======================================================
0         key accepted
1 to 33   trie levels 0 to 10, level 0 being the root table
34        result address of the best trie match
35 to 37  result memory read, merge and decode
38 to 43  overlay group table, then overlay bucket
44 to 49  underlay group table, then underlay bucket
50 to 52  both next-hop copies
53        written into the result FIFO
54        visible at the output
========  =======================================================

IPv4 and IPv6 take the same path and the same latency, so results stay in
order without a reorder buffer. An IPv4 key, or any walk that ends early, leaves
later level stages idle, and their RAMs serve maintenance instead. The seed read
and both hashes finish by clock 7 and ride in a delay line to clock 35, beside
the key's identifier. A lookup that has already been trapped or dropped makes no
further table reads.

The level's compute clock is the tightest path. We build the key's bit masks a
clock early and fold the child base into the carry-save popcount, so one
carry-propagate add remains. The best match's bitmap, result base and position
ride with the key, and the popcount for its result address is done once, in
clock 34.

Trie layout
-----------

Nodes are stride-6 tree-bitmap nodes with a 64-bit child bitmap, a 63-bit
internal bitmap, a child base and a result base. A node's children are
contiguous, and so are its results, so offsets are popcounts of the bitmap bits
below the key's position.

The address is right-aligned. IPv4 gets four leading pad bits, so six levels
hold 36 bits, and IPv6 gets two, so eleven levels hold 66. At the last level
the child bitmap marks full-length prefixes, whose results follow the internal
ones. The alignment matters for memory. Internet tables are dominated by /24
IPv4 and /48 IPv6 prefixes. With four pad bits an IPv4 /24 is length 4 in the
node of its /20, so the /24s of a populated /20 share one node. IPv4 node
boundaries fall at /2, /8, /14, /20 and /26.

Most nodes have no children, so a childless node is stored as a leaf of half a
row: internal bitmap, result base and parity. A node's child array is either
all full nodes or all leaves, marked by a flag in the node, and child pointers
count half rows. A result word holds two entries, and result pointers count
entries. A node that keeps prefixes but loses its last child goes back to a
leaf by a copy of the parent's array committed at the parent. When it has
siblings, the whole array must become leaves, and the walk has not read the
siblings. The copier therefore turns each full sibling into a leaf as it
copies it and reports any sibling that still has children. Then the new
blocks are freed at once and the command is planned again from the same walk,
keeping the array as full nodes. The same fallback is taken when no block is
free for the leaves. A full node without children is valid, only not the
smallest layout.

Group indirection
-----------------

The forwarding index is a 2-bit type and a 16-bit index: next hop, underlay
group, overlay group or a special action (drop, or trap with a code). An
overlay group's buckets name underlay groups. A single-port memory gives one
access per clock, so the two levels are separate instances with their own
memories, and an overlay chain is at most two levels deep by construction.

The group entry gives the bucket base, log2 size (4 to 12), mode and hash
select. The hash select lets the two levels of one lookup use independent hash
bits. Each bucket holds a primary and a backup member, and every bucket hit
writes the activity memory of its level with the current coarse time, in the
same clock as the bucket read, because the activity memory is a RAM of its own.

The next-hop table is held in two copies, written together, so the primary's
and the backup's entries are read in the same stage. Both ride in the result
FIFO entry. The liveness choice is made when a result is loaded into the
output register, which is when it is first offered. From then on its payload
is held until the consumer takes it. The liveness vector passes a two-flop
synchronizer, so every result offered from about four clocks after a liveness
bit falls already reflects it.

In the overlay stage the backup underlay group is used when the primary's down
bit is set. The down bits are flops in the overlay instance, written by the
group down command. The command's write is registered once in the overlay
instance and lands a clock after the command has been executed.

Flow control and ordering
-------------------------

``gbl_admit`` owns a free-running 4-bit slot counter and accepts a key when the
slot is not the reserved one, initialization has finished and a credit is
free. Credits start at the result FIFO depth (64) and return when a result
leaves. Because latency is fixed, a lookup in flight always has its FIFO entry,
and output backpressure only stops admission. Full rate is 15 keys in 16
clocks, 312.2 M lookups per second.

``gbl_admit`` also counts lookups admitted and retired (written into the FIFO).
When a command's last table write is granted, the dispatcher records the
admission count as a drain mark. The mark has passed when the retirement count
reaches it, at most 53 clocks later, and only then is the command's completion
sent.

Each table's ``gbl_port_arbiter`` gives the port to the lookup stage whenever
it holds a lookup. Otherwise initialization wins, and the owning engine, raw
access and the scrubber share the free cycles round-robin. The scrubber is
further paced by its interval register, so no requester can starve another.

Commands
--------

``gbl_cmd_dispatch`` frames packets by the start flag in TUSER, checks their
length and ranges, and executes raw reads and writes, next-hop writes (copy A,
then copy B), seed writes and group down writes itself. A command whose last
write has been granted waits in an in-order completion queue for its drain
mark, while the next command starts. A fenced command waits until the queue is
empty. After reset or a malformed packet, beats are dropped until a start flag
arrives, so the tail of a packet cut by reset is never parsed as a header.

Route and group commands go to their engine through one hand-off register. The
hand-off pushes a pending entry into the completion queue, and the engine's
completion fills the oldest pending entry of that engine later, with its
status and drain mark. So the three engines and the dispatcher's own commands
run side by side while completions still leave in command order. We hand a
command off only when the execution slot is empty, because the slot pushes its
completion late and would otherwise overtake. A raw access to a table that an
engine owns, and a group down command, wait in the slot until that engine has
completed every earlier command (the engine's open count in the completion
queue is zero), so those keep command order.

The slot raises its table request from a register of that table's port, a
clock after the slot may go, and puts the word's parity bit on top as the word
leaves the slot. Both keep the slot's decode out of the table arbiters and of
the engines that wait on their grants, at the cost of one clock per raw
access.

The route engine and the node allocator both reach the node banks and the
result memory through the engine requester of each table. A
``gbl_mnt_share`` per table passes their requests round-robin. A request it
has passed on stays until granted, and a requester that raises its lock bit
with a read keeps the table until it drops the bit. The engine and the
allocator use the lock for the read-modify-write of a row whose two halves
belong to different owners, because the RAM macros have no write mask. Next-hop
copy A is shared the same way between the dispatcher's writes and the group
engine's reads of member ports.

Long-prefix unit
----------------

An IPv6 key's two host sets come from zlib's CRC-32 of the VRF and address,
the low bits for bank 0 and the bits from 16 up for bank 1. The key reads one
set in all eight ways in clock 2 and compares it in clock 4. In the same clock
2 it compares every ternary entry and keeps each entry's outcome, length and
forwarding index, and the longest /65 to /127 hit is reduced over clocks 3 to
5. A /128 found in either table becomes the host hit. The result waits in a
delay line until clock 35, where the merge ranks it above the trie.

The unit's engine runs one command at a time. It reads the route's two sets
and scans the 32 ternary entries, then places the route. A new /128 goes to
the emptier set, bank 0 on a tie, in the lowest free way. When both sets are
full the engine first looks for a single move. It hashes the eight residents
it has just read, one a clock, reads their other sets and keeps a free bit per
way, and moves the first resident that has room. Only when none has room does
it plan a random path of at most eight moves. Either way the moves are written
backwards from the free way, so every copy is written before its old word is
overwritten. Because a lookup reads both banks in one clock, it always finds a
copy. The ternary entries are flops written as one register each, and they
are read through the same port arbiter as a table so that raw access,
initialization and the scrubber reach them like any other table.

Route engine
------------

The route engine has a front end and a back end. The front end checks a
command and walks its VRF's trie from the root entry to the node holding the
prefix, one word per level, checking parity on each word and keeping the
path. The back end turns the walk into at most one result-array rebuild, one
child-array rebuild and a chain of new single nodes. It asks the allocator for
all their blocks at once, then streams every rebuild on its own bank at the
same time, with pipelined reads and one access per free cycle.

When the builds are written and the previous commit's drain mark has passed,
one write of an existing word commits the change. That word is the changed
node, the nearest surviving ancestor, or the root entry. A modify instead
rewrites its result word in place under the lock. The unlinked blocks are then
freed with the commit's mark and wait in limbo. The next command's walk runs
during the current command's copies and is repeated if the commit rewrote a
row on its path. The frees need no check of their own. A freed block is linked
only from the commit word or from other freed blocks, because the trie is a
tree and copy-on-write rewrites only that one reachable word. So a walk that
reached a freed block read the commit row, and it is repeated if it read that
row before the commit. A command that tries to turn a sibling array into
leaves holds the next walk until its copy has ended, because it may be planned
again from its own walk. The held mark is watched every clock and dropped once it has
passed, because a 16-bit mark compared after a long idle stretch would look
like one still ahead.


Node allocator
--------------

The node allocator keeps one binary buddy pool for each node bank of levels 1
and up and one for the result memory. Each pool runs on its own table port, so
different pools work at once. A node pool counts half rows and the result pool
counts result words. The last unit of every pool is never handed out. Each free
block's first unit holds a tagged record with its order and the links of its
order's free list, and the list heads and block counts are kept in flops. The
tag is a pattern that no live word can hold: the low 19 bits all ones in a node
pool (a live leaf's result base is even), or an entry's reserved bit in the
result pool.

An allocation takes the head of the smallest list that fits and splits it. The
upper halves go onto the empty smaller lists, and the handed-out block's tag
is cleared. A free reads its buddy's first unit. While the buddy is free with
the same order, we unlink it and merge one order up, then put the block on its
list. Every record the allocator reads is parity-checked. A bad record read
through a list head abandons that list, counts the list's units as leaked and
reports the row. A buddy, or a buddy's neighbour, that is bad or does not link
back is left alone: nothing is written around it and the block is freed at
its own order without merging, so one bad record never costs a list twice.
Once an order's list has been abandoned, a free at that order merges only
with the list head until reset, so blocks left behind by the abandoned list
are never unlinked or merged into service. The allocator acts on a record's
checks one clock after its last word arrives, and the usage counters (free,
allocated and leaked units) take their step one clock after the decision, to
meet the clock. Freed blocks wait in a limbo FIFO until their drain mark has passed, and
blocks of an aborted command skip it. Every waiting mark is watched every
clock and flagged once it has passed, so a block may wait in limbo across any
number of admission-count wraps. An allocation that finds
nothing waits while its pool has blocks in limbo, and otherwise fails with no
space.

Group engine
------------

The group engine runs its commands in order. It keeps each group's
members in a private member table, computes quotas with a shift-subtract
divider, one member at a time, and rewrites buckets in one pass over the
group's region with reads pipelined at one per free cycle. The aging scan runs
beside the commands at the rate of ``AGING_INTERVAL``. It holds its candidate
bucket in a register from the activity read to the write and drops the move
when the overlay or underlay stage reports a hit on that bucket in between.
A move or an idle mark is also kept off the table port in any clock in which
the level reports a hit, so a hit in the write's own clock still cancels it.
Only the hit's valid bit gates the request, which keeps the address compare
out of the grant path. At the top a hit always comes with the lookup holding
that port, so this costs no grant.

The scan opens a group on a quota unit of its own, with its own below-quota
map per level, so commands never disturb an opening. When a command has
waited 256 clocks the opening is set aside. It issues no new reads, lets the
issued ones return and resumes at its level's next step with its progress
kept. A member command that completes on the group being opened has just
rewritten every quota and backup choice, so its map is copied into the scan's
and the group counts as open. A create, delete or swap of that group drops the
opening and restarts the group's pass.
Bucket and member regions of valid groups are recorded so that a create or a
swap that overlaps another group is refused.

Protection, reset and registers
-------------------------------

Every word has even parity with the parity bit at its top. Lookups check every
word they read and trap on a bad one. The scrubber reads every word of every
table in free cycles and reports bad parity. The first failing table and row
are held in log registers with a count, and trap, command-error and parity
events set interrupt status bits.

There is one clock and one active-low reset, asserted asynchronously and
released through a synchronizer. After reset ``gbl_mem_init`` writes the empty
value (all zeros, which has good parity) into every word of every table, using
all cycles. A table deeper than 2,048 rows is written with fills. The port
arbiter passes the fill flag of a granted initialization write to
``gbl_sram_sp``, which then writes the same row of every 2,048-row macro tile
in one clock (row 5 also clears rows 2053, 4101 and so on). Such a table is
empty after 2,048 clocks. The group engine's member tables are still written
one row per clock, and the underlay member table, the deeper of the two, sets
the time. The node allocator builds its free lists only after
``gbl_mem_init`` is done, because a fill that came later would overwrite a
list record. The key and command ports stay not ready until both have
finished, while the register port works from the first cycle.

Builds
------

Every size is a parameter of one configuration package per build, and each
build has its own file list that compiles its own ``gbl_cfg_pkg``. The large
build serves a spine and the small one a leaf. The formal build (16-bit
addresses, stride 2, 16 buckets) is for proofs. The figures are in the Builds
section of the interface specification.

The small build's node bank and result memory depths are set from a
random-order load of its stated tables (16K IPv4, 4K IPv6 and 2K host routes,
``top small measure_capacity`` in ``make measure``). Each depth is the power
of two that leaves at least 30 percent of its units free at that load, which
covers the copies that copy-on-write holds while a command runs. The large
build's depths are set the same way from a random-order load of its stated
tables (256K IPv4, 64K IPv6 and 16K host routes, ``top large
measure_capacity``), each the smallest power of two at least 1.25 times the
units in use. The result memory is the exception. Its free-list links are 18
bits wide, so it cannot pass 262,144 words, and at that load it is 95 percent
used. The measured use of every bank is in the sizing document.

======  =======  ==============  ========
Level   Rows     Units in use    Use
======  =======  ==============  ========
1       1,024    640             31 %
2       4,096    4,512           55 %
3       8,192    6,417           39 %
4       8,192    11,487          70 %
5       2,048    2,245           55 %
6       2,048    2,730           67 %
7       4,096    3,597           44 %
8       4,096    5,009           61 %
9       1,024    1,175           57 %
10      1,024    855             42 %
result  32,768   15,578 words    48 %
======  =======  ==============  ========

Node units are half rows. Level 0 is the root table, 128 rows for 64 VRFs and
two families. The wider result pointer of the small build (16 bits) makes its
node row 160 bits, so the child pointer is 15 bits to keep the row even. In the formal build a leaf is too
narrow to hold a node pool's free record, so only the result pool works there.
