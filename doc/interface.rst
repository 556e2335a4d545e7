Gable-ECMP interface specification
==================================

Gable-ECMP takes a lookup key on a valid/ready stream, finds the longest
matching route in the key's VRF, resolves the route's forwarding index through
at most two levels of ECMP groups to a next hop, and returns the result on a
second valid/ready stream, in key order and at a fixed latency. Software
programs the tables through a command stream and reads status through an
AXI4-Lite register port. This document specifies everything seen at those
ports. Sizes that differ between builds are named here and listed in the
Builds section.

All ports belong to one clock, ``clk_i``. Every stream transfers a beat in a
cycle where its valid and ready are both high at the rising edge.

Ports
-----

================  =====  ==========================  ==========================================
Port              Dir    Width                       Meaning
================  =====  ==========================  ==========================================
clk_i             in     1                           clock, 333 MHz
rst_ni            in     1                           reset, active low, asynchronous assertion
key_valid_i       in     1                           key stream valid
key_ready_o       out    1                           key stream ready
key_data_i        in     351 (``gbl_key_t``)         lookup key
res_valid_o       out    1                           result stream valid
res_ready_i       in     1                           result stream ready
res_data_o        out    89 (``gbl_result_t``)       lookup result
port_live_i       in     ports                       liveness per egress port, 1 is up
s_axil_*          both   address 12, data 32         AXI4-Lite register port
cmd_tvalid_i      in     1                           command stream valid
cmd_tready_o      out    1                           command stream ready
cmd_tdata_i       in     64                          command beat
cmd_tlast_i       in     1                           last beat of a command
cmd_tuser_i       in     1                           first beat of a command
cpl_tvalid_o      out    1                           completion stream valid
cpl_tready_i      in     1                           completion stream ready
cpl_tdata_o       out    64                          completion beat
cpl_tlast_o       out    1                           last beat of a completion
cpl_tuser_o       out    1                           first beat of a completion
irq_o             out    1                           interrupt, active high, level
================  =====  ==========================  ==========================================

``port_live_i`` may change at any time. It passes a two-flop synchronizer.

Key
---

The key is a packed struct, most significant field first.

============  =====  ======================================================
Field         Bits   Meaning
============  =====  ======================================================
key_id        16     returned unchanged in the result
vrf           10     VRF; values at or above the build's VRF count trap
family        1      0 for IPv4, 1 for IPv6
src_addr      128    source address; IPv4 uses bits 31:0
dst_addr      128    destination address; IPv4 uses bits 31:0
protocol      8      IP protocol
src_port      16     L4 source port
dst_port      16     L4 destination port
flow_label    20     IPv6 flow label, ignored for IPv4
ingress_port  8      ingress port, carried and not used
============  =====  ======================================================

Bit 127 of an IPv6 address is its first bit on the wire, and bit 31 of an IPv4
address is its first. For IPv4 the key's address bits 127:32 are ignored
everywhere.

Result
------

============  =====  ======================================================
Field         Bits   Meaning
============  =====  ======================================================
key_id        16     from the key
action        2      0 forward, 1 drop, 2 trap
reason        4      why the packet was dropped or trapped, see below
code          8      route's trap or drop code, or the miss code
match_src     2      0 none, 1 trie, 2 ternary table, 3 host table
match_len     8      length of the matched prefix
backup        1      1 when the backup member was used
nexthop       16     next-hop index used
port          8      egress port of the next hop
rewrite_ptr   20     rewrite pointer of the next hop
mtu_class     4      MTU class of the next hop
============  =====  ======================================================

The last three fields form ``gbl_nexthop_t``. For a drop or trap the
``nexthop`` field and the next-hop fields are zero.

====  ==============  ============================================================
Code  Reason          Cause
====  ==============  ============================================================
0     none            forwarded
1     no route        no prefix matched; the action and code come from ``CTRL``
2     route           the matched route's own drop or trap action
3     parity          the lookup read a table word with bad parity
4     group invalid   the group entry is not valid or has an illegal size
5     no member       the bucket has no owner, or primary and backup are both down
6     bad VRF         the key's VRF is at or above the build's VRF count
7     bad index       a group, bucket or next-hop index is out of range
====  ==============  ============================================================

Reasons 3 to 7 always trap, with code zero. The code of a drop or trap is the
route's code for reason 2 and the miss code of ``CTRL`` for reason 1.
``match_src`` and ``match_len`` describe the route that matched whatever the
outcome, and are zero when no route was found or the lookup failed before the
match was known (see Parity errors). The ``backup`` bit tells that the
next-hop backup was used. An overlay bucket that turned to its backup underlay
group because of a down bit does not set it.

When several causes apply, the earliest in the pipeline wins: bad VRF, then
parity in the seed, trie or result memory, then the route's action, then the
overlay group, the underlay group and the next hop, then the liveness choice.

Lookup timing and flow control
------------------------------

A key is accepted in clock 0. Its result is written into the result FIFO in
clock 55 and is on ``res_valid_o`` in clock 56 when the FIFO is empty and the
consumer is ready, so the latency is 56 clocks for both families. Results leave
in key order, one per accepted key.

``key_ready_o`` is low in one clock of every 16 (the reserved slot), before
initialization has finished, during reset, and while all 64 result credits are
taken. A credit is taken when a key is accepted and returned when a result is
transferred. Output backpressure therefore stops admission but never loses or
repeats a lookup. With the output always ready the block accepts 15 keys in 16
clocks, which is 312.2 M lookups per second at 333 MHz. ``key_ready_o`` does not
depend on ``key_valid_i``.

A result's payload is fixed when it is first offered on ``res_valid_o`` and does
not change until it is transferred.

Longest-prefix match
--------------------

Routes are kept per VRF and family. IPv4 prefixes of length 0 to 32 and IPv6
prefixes of length 0 to 64 live in the trie. IPv6 prefixes of length 65 to 128
live in the long-prefix unit: /128 host routes in the host table and /65 to
/127 in the ternary table. The longest matching prefix wins, so a host route
beats a ternary entry, which beats a trie match.

Trie layout
~~~~~~~~~~~

Each level of the trie has its own table (node bank). A row of a bank holds one
full node or two leaves. A full node is ``gbl_node_t`` in the low bits of the
row, with the parity bit at the top of the row. A leaf sits in a half row with
its parity bit at the top of that half. A half row is 83 bits in the large
build and 80 in the small one. Half row 0 is the low half. The
even-parity rule holds for each half of a leaf row and for the whole row, so a
row of two good leaves also has good parity as a whole.

The low bits of a full node (82 in the large build, 79 in the small one) are
its prefix part, laid out exactly as a leaf, and its child part sits above
them. A prefix part, of a node or of a leaf, takes one of two forms, told
apart by its bit 0: the array form (``gbl_leaf_t``, an internal bitmap and a
result base) and the inline form (``gbl_leaf_inline_t``, see Inline prefix
parts). A leaf in the inline form is called an inline leaf.

=================  ===========  ===========  =========================================
Field              Bits, large  Bits, small  Meaning
=================  ===========  ===========  =========================================
parity             165          159          even parity of the row
child_bitmap       164:101      158:95       children present, or full-length prefixes
child_base         100:83       94:80        first child, counted in half rows
child_leaf         82           79           children are leaves (1) or full nodes (0)
internal_bitmap    81:19        78:16        prefixes that end inside the node (array
                                             form)
result_base        18:0         15:0         first result entry of the node (array
                                             form)
=================  ===========  ===========  =========================================

The key bits of a lookup are the address, left-padded with zeros to whole
strides: IPv4 uses ``V4Pad`` zero bits and the 32 address bits (36 bits, six
levels of stride 6), IPv6 uses ``V6Pad`` zero bits and address bits 127:64 (66
bits, eleven levels). Level ``l`` consumes stride bits ``c`` starting at bit
``l * stride`` from the top. Level 0 is the root table, indexed by
``family * VRFs + vrf``, and every root entry is a full node.

Inside a node a prefix of length ``j`` (0 to stride-1) whose first ``j`` bits
are ``b`` sits at internal position ``p = 2^j - 1 + b``. Its result entry is
``result_base + popcount(internal_bitmap[p-1:0])``. Its prefix length is
``l * stride + j - pad``. For example, with four pad bits an IPv4 /24 sits at
``j = 4`` in a level-4 node, and the /24s of one /20 share that node.

If ``child_bitmap[c]`` is set in a node that is not on the family's last level,
the walk continues at child ``i = popcount(child_bitmap[c-1:0])``: the leaf at
half row ``child_base + i`` when ``child_leaf`` is 1, otherwise the full node at
row ``child_base / 2 + i``. A leaf has no children. On the family's last level
(IPv4 level 5, IPv6 level 10) ``child_bitmap[c]`` marks the full-length prefix
(/32 or /64), whose result entry is ``result_base + popcount(internal_bitmap)
+ popcount(child_bitmap[c-1:0])``. That holds only for a node whose prefix part is
in the array form. In a node with an inline prefix part the full-length prefixes
are inline entries, and on the last level the child bitmap is written as zero
and lookups ignore it.

An array leaf is matched like a full node whose child bitmap is empty, so it
holds no full-length prefix. Bit 0 of a prefix part in the array form is
``result_base[0]``, which must be 0 in the large and small builds because that
bit marks the inline form there.

Inline prefix parts
~~~~~~~~~~~~~~~~~~~

A prefix part in the inline form holds up to three prefixes of its node itself,
each as its position and its forwarding index, and the node has no result
array. It has bit 0 set. In the large build it takes the low 79 bits of the
82-bit prefix part:

==========  ==========  ===========================================================
Field       Bits        Meaning
==========  ==========  ===========================================================
is_inline   0           1 for the inline form
zero        1           written as 0, so that no inline form looks like a free block
count       3:2         entries in use, 0 to 3
entry[0]    28:4        position (bits 28:22) and ``gbl_fwd_t`` (bits 21:4)
entry[1]    53:29       as entry[0], 25 bits higher
entry[2]    78:54       as entry[0], 50 bits higher
unused      81:79       written as 0
==========  ==========  ===========================================================

A prefix of ``j`` bits ``b`` inside the node (``j`` from 0 to 5) has position
``2^j - 1 + b`` (0 to 62). On the family's last level a full-length prefix whose
last chunk is ``c`` has position ``63 + c`` (63 to 126), so an inline prefix
part there can hold /32 and /64 prefixes. Entries ``0`` to ``count - 1`` are in
use and sorted by ascending position, which is ascending length, and entries at
or above ``count`` are written as zero. For example, a level-4 IPv4 leaf holding
10.1.2.0/23 and 10.1.2.0/24 has count 2, the /23 in entry 0 at position
``2^3 - 1 + 1 = 8`` and the /24 in entry 1 at position ``2^4 - 1 + 2 = 17``,
because the chunk of 10.1.2.0 at level 4 is ``001000`` in binary.

The small build's leaf is 79 bits and holds exactly these fields without the
unused bits. The formal build's leaf is 10 bits and has no room for the inline
form, so there every prefix part is in the array form and bit 0 is only the
result base's low bit. Parity covers the half row of a leaf and the whole row
of a full node, as for the array form. Raw reads and writes see the inline form
as any other bits of the table's word.

A lookup that reads a node or leaf with an inline prefix part at level ``l``
with chunk ``c`` compares every entry in use with the key's path positions
``2^j - 1 + (c >> (6 - j))`` for ``j`` from 0 to 5 and, on the family's last
level only, ``63 + c``. The last entry that equals one of them is the node's match,
and its length is ``l * 6 + j - pad``, or 32 or 64 for a full-length entry. That
match replaces any shorter one found at an earlier level, and its forwarding
index is used directly, with no result memory read, so a bad word in the result
memory cannot trap it. The result reports it as any other trie match, with
``match_src`` 1 and that length. When no entry matches, the best match of the
earlier levels stands. Either way a leaf ends the walk, while a full node
continues by its child bitmap as usual and a longer match below it replaces its
match. A lookup that finds bad parity in a word with an inline prefix part traps
with reason parity, as for any other word.

Result memory
~~~~~~~~~~~~~

A result word holds two ``gbl_result_entry_t`` of 19 bits and one parity bit.
Entry index ``e`` is in word ``e / 2``, low half when ``e`` is even. An entry
holds a forwarding index (``gbl_fwd_t``) and one reserved bit, written as zero.

==========  ===========  =========================================================
Type        Value        Index
==========  ===========  =========================================================
next hop    0            next-hop index; forwarded without a liveness check
underlay    1            underlay group
overlay     2            overlay group
special     3            bit 15 set traps, clear drops; bits 7:0 are the code
==========  ===========  =========================================================

Groups and buckets
------------------

Both group levels have a group table, a bucket memory and an activity memory.
An overlay group's members are underlay groups, and an underlay group's members
are next hops.

=============  ===========  ===========  ========================================
Group field    Bits, large  Bits, small  Meaning
=============  ===========  ===========  ========================================
parity         52           43           even parity of the word
valid          51           42           entry in use
resilient      50           41           resilient (1) or plain (0)
hash_sel       49:48        40:39        0 CRC-32 bits 15:0, 1 CRC-32 bits 31:16,
                                         2 CRC-16, 3 CRC-32 bits 15:0 XOR CRC-16
log2_size      47:44        38:35        log2 of the bucket count, 4 to 12
bucket_base    43:27        34:21        first bucket
member_base    26:10        20:7         first member-table row, for the engine
member_limit   9:0          6:0          members the region can hold
=============  ===========  ===========  ========================================

The bucket of a lookup is ``bucket_base + (hash & (2^log2_size - 1))``. A
bucket (``gbl_bucket_t``) holds a primary and a backup member reference, each
a valid bit, a member slot and a target (next hop or underlay group).

==============  ===========  ===========  ========================================
Bucket field    Bits, large  Bits, small  Meaning
==============  ===========  ===========  ========================================
parity          52           46           even parity of the word
primary.valid   51           45           primary reference in use
primary.slot    50:42        44:39        member slot of the primary
primary.target  41:26        38:23        next hop or underlay group of the primary
backup.valid    25           22           backup reference in use
backup.slot     24:16        21:16        member slot of the backup
backup.target   15:0         15:0         next hop or underlay group of the backup
==============  ===========  ===========  ========================================

Every lookup that reads a bucket also writes that bucket's activity entry
(``gbl_activity_t``) with the current activity time (register ``TIME``). The
entry has the same layout in every build.

============  =====  ========================================================
Field         Bits   Meaning
============  =====  ========================================================
parity        16     even parity of the word
idle_mark     15     set by the aging scan, cleared by a lookup
stamp         14:0   activity time of the bucket's last lookup
============  =====  ========================================================

An overlay bucket names the primary underlay group unless that group's down
bit is set and the backup is valid, in which case it names the backup. An
underlay bucket hands both next hops on. A bucket whose primary is not valid
traps with reason no member.

Liveness choice and failover
----------------------------

The choice between primary and backup next hop is made when the result is
first offered. The primary is used if its port is live, else the backup if it
is valid and its port is live, else the lookup traps with reason no member. A
port number at or above the build's port count counts as down. A route that
names a next hop directly is forwarded whatever its port's state.

Every result first offered 16 or more clocks after a liveness bit falls
reflects the fall. A result offered earlier and held by backpressure keeps its
choice, because its payload must not change while valid.

Hashes
------

Both hashes run over a 40-byte string, each field big-endian: address A (16
bytes), address B (16), protocol (1), port A (2), port B (2) and the flow label
(3 bytes, the 20-bit label right-aligned). For IPv4 each address is 12 zero
bytes followed by the four address bytes, and the flow label is taken as zero.
A is the source and B the destination, unless the VRF's seed entry has its
symmetric bit set and the source address is greater than the destination, or
the addresses are equal and the source port is greater, in which case both
addresses and ports are swapped.

The CRC-32 equals Python's ``zlib.crc32(string, crc32_seed)`` and the CRC-16
equals ``binascii.crc_hqx(string, crc16_seed)``, with the seeds of the key's
VRF. A seed entry (``gbl_seed_t``) has the same layout in every build.

============  =====  ========================================================
Field         Bits   Meaning
============  =====  ========================================================
parity        49     even parity of the word
symmetric     48     symmetric hash (1), see above
crc16_seed    47:32  seed of the CRC-16
crc32_seed    31:0   seed of the CRC-32
============  =====  ========================================================

Tables
------

Every word has even parity over the whole stored word, with the parity bit at
its top. The all-zero word is the empty value of every table.

=====  ====================  ================  ======================================
Id     Table                 Rows              Word
=====  ====================  ================  ======================================
0      seed                  VRFs              ``gbl_seed_t`` + parity (50 bits)
1-11   node level 0-10       per level         full node or two leaves (166 bits)
12     result                result words      two entries + parity (39 bits)
13     overlay group         overlay groups    ``gbl_group_t`` + parity (53 bits)
14     overlay bucket        overlay buckets   ``gbl_bucket_t`` + parity (53 bits)
15     overlay activity      overlay buckets   ``gbl_activity_t`` + parity (17 bits)
16     underlay group        underlay groups   as table 13
17     underlay bucket       underlay buckets  as table 14
18     underlay activity     underlay buckets  as table 15
19     next hop A            next hops         ``gbl_nexthop_t`` + parity (33 bits)
20     next hop B            next hops         copy of table 19
21-28  host bank b, way w    host sets         ``gbl_host_way_t`` + parity, table
                                               21 + 4b + w
29     overlay member        overlay buckets   ``gbl_member_t`` + parity
30     underlay member       underlay buckets  ``gbl_member_t`` + parity
31     ternary               ternary entries   ``gbl_ternary_t`` + parity, in flops
=====  ====================  ================  ======================================

Widths are for the large build. In the small build the node rows are 160 bits
and the group and bucket words are narrower. The formal build has 8 levels, so
tables 9 to 11 do not exist there.

Commands
--------

A command is one packet on the command stream. Its first beat has
``cmd_tuser_i`` set and is the header, and its last beat has ``cmd_tlast_i``
set. Payload beats follow the header.

==========  =====  ==========================================================
Header      Bits   Meaning
==========  =====  ==========================================================
opcode      63:56  operation
tag         55:48  returned in the completion
fence       47     wait until every earlier command has completed
reserved    46:40  ignored
arg         39:0   operation arguments
==========  =====  ==========================================================

======  ==============  =======  ==============================================
Opcode  Operation       Payload  Header argument and payload
======  ==============  =======  ==============================================
0x00    no operation    0        none; with the fence bit it is a barrier
0x01    raw read        0        arg 36:32 table, arg 19:0 row
0x02    raw write       3        arg 36:32 table, 25:24 parity mode, 19:0 row;
                                 payload word bits 63:0, 127:64, 191:128
0x03    next-hop write  1        arg 15:0 index; payload 31:0 ``gbl_nexthop_t``
0x04    seed write      1        arg 9:0 VRF; payload 48:0 ``gbl_seed_t``
0x10    route add       3        arg 9:0 VRF, 16 family, 31:24 length; payload
                                 address 127:64, address 63:0, 17:0 forwarding
0x11    route delete    2        as route add, without the forwarding beat
0x12    route modify    3        as route add
0x13    route prune     2        as route delete
0x20    group create    1        arg 11:0 group, 16 level (1 overlay); payload
                                 19:0 bucket base, 39:20 member base, 49:40
                                 member limit, 53:50 log2 size, 55:54 hash
                                 select, 56 resilient
0x21    group delete    0        arg as group create
0x22    group down      0        arg 11:0 underlay group, 16 down bit
0x23    member add      1        arg as group create; payload 15:0 target,
                                 31:16 weight, 40:32 member slot
0x24    member remove   1        as member add; only the slot is used
0x25    member weight   1        as member add
0x26    group swap      1        arg as group create; payload 19:0 new bucket
                                 base, 23:20 new log2 size
======  ==============  =======  ==============================================

A raw write's parity mode is 0 to compute the parity bit (the top bit of the
table's word) from the payload below it, 1 to write the inverted parity for
error injection, and 2 to write the word exactly as given (needed for rows of
two leaves, whose parity bits sit in each half). Mode 3 completes with status
range. Bits above the table's width
are ignored. Raw reads and writes bypass every consistency rule, including the
copy-on-write commit of routes.

A next-hop write updates copy A and then copy B. A route that names a next
hop directly, and every primary member, is read from copy A, and every backup
member from copy B. Route commands go to the route engine, or to the long-prefix
unit for IPv6 lengths above 64, and group commands other than group down go to
the group engine.

Route commands
~~~~~~~~~~~~~~

A route add installs a prefix (exists if it is already present, no space if a
bank or the result memory is full). A route delete removes one (not found if
absent). A delete or prune that leaves its node with no prefix and no child
removes the node, together with every ancestor left with no prefix and no
other child, by copying the child array of the nearest ancestor that stays
without it. That copy takes a node block, and when the node bank has none the
delete writes an empty prefix part into the node in place instead and the
node stays in the trie, so a delete never completes with no space because of
a node bank. The next delete or prune that removes a node from the same
array removes the emptied node with it. A result array that shrinks is built in free
memory, so the result memory keeps a reserve for deletes: one free block of
``2^stride`` words (64 at stride 6), the size of the largest result array. An
add whose result array would take or split the last free block of that size,
while no larger block is free, waits while freed result memory is still draining, and completes with
no space if that still holds once nothing is draining. A delete or prune may
take the block. A delete or prune whose smaller array would split the last
such block takes it whole and gives it back before it completes, so on a
table that adds have filled every delete completes, whatever adds ran in
between. Such a delete commits twice at the same word, the second time after
the first commit's drain mark, and so takes at least two drain times before
it completes. A route modify changes the
forwarding index of an existing prefix. A route prune detaches the subtree
under a prefix and gives its memory back. It completes after its commit's
drain mark as every command does, and the engine then reads each detached word
once and frees the result arrays and child arrays it names. A word with bad
parity, or one that holds an allocator free record, is reported as a parity
error, and every block under it is left allocated and counted in
``ROUTE_LEAK``. So a prune is how software recovers a range whose words
have bad parity before adding its routes again. There is one exception. A
prune whose length falls on a level boundary, on a full node bank, while the
covered node's word has bad parity or holds a free record, writes nothing and
completes with no space, and lookups of the range keep trapping. Software
must first free node memory of that level (by deleting or pruning other
routes) and then repeat the prune. A removal's survey of a sibling word with
bad parity does not report it, and the command completes ok. The next route command starts
only when the allocator has taken every free of the prune, so the memory is
there for that command. The wait is bounded under Concurrent access. A prune
completes with not found only when it finds neither a prefix nor a child to
detach under its own, so a prune of a range that holds only a node a delete
emptied in place completes ok. IPv4
lengths 0 to 32 and IPv6 lengths 0 to 64 go to the trie.
IPv6 lengths 65 to 128 go to the long-prefix unit: 128 to the host table and 65
to 127 to the ternary table. (The formal build's trie holds 16 address bits of
either family, so there the long-prefix unit takes IPv6 lengths 17 to 128.)
A prune of a length that goes to the trie leaves the host and ternary routes
under it, and a long-prefix prune clears its exact route only. An IPv4 length
above 32, a VRF at or above the build's VRF count, or, for a route that goes
to the trie, a special index with any of bits 14:8 set (a reserved form)
completes with status range. The long-prefix unit does not check the reserved
bits and installs such an index, which its lookups take as bit 15 says, so
software must not send one. A next-hop or group index at or
above the build's count is installed, and its lookups trap with reason bad
index. Address bits beyond the length are ignored. An IPv4 command uses
address bits 31:0 and ignores bits 127:32, as a key does.

The route engine builds every changed node and result array in free memory and
commits with one write of an existing word, so a lookup sees the whole old path
or the whole new one. A modify that only changes a forwarding index writes the
result entry in place. Every commit, including an in-place modify, waits until
the drain mark of the previous commit has passed. Without that wait a lookup
that read its trie path before one commit could read its result entry after a
second one and return a next hop that was never correct for it.

A host route is placed in one of two 4-way sets, one in each host bank. The
set index comes from ``h = zlib.crc32(s)`` over the 18-byte string ``s`` of the
VRF as two bytes, most significant first, followed by the 16 address bytes
(bit 127 first). Bank 0 uses set ``h mod S`` and bank 1 set ``(h >> 16) mod
S``, with ``S`` the build's host sets per bank. A new route goes to the
emptier of its two sets (bank 0 on a tie), in its lowest free way. When both are full the
unit moves resident routes to their other sets, writing each new copy before
clearing the old one, so a lookup in flight always finds every resident route.
If any of the eight residents has a free way in its other set, the lowest such
way (bank 0 first) takes it and the add needs that one move. Otherwise the
unit follows a path of moves chosen at random, so a route can overflow while a
longer path of moves exists. An add moves at most eight resident routes. A route that still can't be
placed goes to the ternary table as a /128 entry, and only when that is full
does the add complete with status no space. A /128
route is reported with match source host wherever it is stored. A /65 to /127
route takes the lowest free ternary entry. Among ternary entries of equal length
that match, the lowest entry wins, and an entry whose length is outside 65 to
128 never matches. A host way holds ``gbl_host_way_t`` and a ternary entry
``gbl_ternary_t``, with the same layouts in every build.

============  =======  ======================================================
Host way      Bits     Meaning
============  =======  ======================================================
parity        157      even parity of the word
valid         156      way in use
vrf           155:146  VRF
addr          145:18   IPv6 address
fwd           17:0     forwarding index (``gbl_fwd_t``)
============  =======  ======================================================

============  =======  ======================================================
Ternary       Bits     Meaning
============  =======  ======================================================
parity        165      even parity of the word
valid         164      entry in use
vrf           163:154  VRF
len           153:146  prefix length
addr          145:18   IPv6 address
fwd           17:0     forwarding index (``gbl_fwd_t``)
============  =======  ======================================================

A long-prefix command reads the route's two host sets and every ternary entry.
A bad word among them makes an add, delete or modify complete with status
parity and change nothing, while a prune ignores parity and clears the
matching word, which is how software removes a damaged entry. Its statuses
rank range first, then parity, then exists, not found or no space. For an add
or modify, a forwarding beat with any of bits 63 to 18 set is out of range,
while the trie's add and modify ignore those bits.

Group commands
~~~~~~~~~~~~~~

Each group has a member region of ``member_limit`` rows in its level's member
table, starting at row ``member_base``. Member slot ``s`` is row ``member_base +
s``. A row holds ``gbl_member_t``: valid, target (next hop for an underlay
group, underlay group for an overlay group), weight, quota, count (the buckets
whose primary is this member) and the member's backup choice.

=============  ===========  ===========  ========================================
Member field   Bits, large  Bits, small  Meaning
=============  ===========  ===========  ========================================
parity         69           66           even parity of the word
valid          68           65           row in use
target         67:52        64:49        next hop or underlay group
weight         51:36        48:33        member weight
quota          35:23        32:20        buckets due to the member
count          22:10        19:7         buckets whose primary is this member
alt_valid      9            6            backup choice valid
alt_slot       8:0          5:0          backup choice's member slot
=============  ===========  ===========  ========================================

==========  ============================================================
Command     Effect and checks
==========  ============================================================
create      Range if the group index, the log2 size, the bucket region,
            the member region or ``member_limit`` (1 to the build's
            members per group) is out of range, or if either region
            overlaps that of another valid group of the level. Exists if
            the group is valid. Writes every bucket of the region empty
            (no owner), clears every member row of the region, then
            writes the group entry.
delete      Not found if the group is not valid. Writes the group entry
            empty (all zero). Both regions may be reused once it completes.
member add  Not found if the group is not valid. Range if the slot is at
            or above ``member_limit`` or the target is out of range.
            Exists if the slot is valid. Writes the member, sets every
            quota, then gives each bucket without an owner a primary by
            rule A and a backup by rule B.
remove      Not found if the group or the slot is not valid. Clears the
            member and sets every quota. Each bucket whose primary was the
            member gets a new primary by rule A and a backup by rule B, and
            each bucket whose backup was the member gets a backup by rule
            B. With no member left those buckets have no owner.
weight      Not found if the group or the slot is not valid. Writes the
            weight and sets every quota. A bucket that has an owner
            keeps it, and each bucket without an owner gets a primary
            by rule A and a backup by rule B. The target field is
            ignored.
swap        Not found if the group is not valid. Range if the group's
            member limit is zero, or if the new region or size is out of
            range or overlaps a valid group of the level, the swapped
            group's own old region included. Fills
            the new region as if every bucket had no owner and every count
            were zero, then writes the group entry's base and size in one
            write. The old region is free once the swap completes.
==========  ============================================================

Every group command checks its group index first: an index at or above the
level's group count completes with status range. The other checks follow in
the order of the table: the group's existence, then the ranges of the other
fields, then the member slot's existence. A bucket without an owner holds the
empty word (all zero). A member row holds valid, target, weight, quota and
count as the model keeps them, and its backup choice field, which software
should not rely on.

A group entry whose member limit is zero can only be left by a raw write of
the group table, because create refuses that limit. Such a group has no
members. A member command or a swap of it completes with status range and
changes nothing, the aging scan passes over it as over a plain group, and a
delete frees its bucket region. The occupancy record of the regions is not
changed by raw writes, so the member rows that the group held before the raw
write stay in use for create until reset. For example, software that
finds a zero limit in a group it created deletes the group and creates it
again with new member rows.

A member remove reads every bucket of the group, in ascending order. A member
add or weight change reads the buckets in ascending order only while a valid
member is below its quota: bucket ``b`` is read exactly when, after the
buckets before ``b`` have been handled, some valid member's count is below its
quota. The buckets after that point are left unread. For example, a weight
change in a group whose buckets all have an owner and whose quotas do not
change reads no bucket at all.

A bucket word with bad parity that a member command reads cannot be trusted
for its owner. The command gives that bucket a primary by rule A and a backup
by rule B as if it had no owner, reports the parity error (``PERR_COUNT``,
``PERR_LOG`` and interrupt bit 2, as for every parity error), finishes its
pass and completes with status parity. Unlike other failed commands it has
changed its group: the member, the quotas and every other bucket are as they
would be after status ok. The lost word's owner keeps the bucket in its count,
so that member's count may be one higher than the buckets it holds, and a
resilient group may stay counted in ``AGING_UNBALANCED``. A group swap of the
group rebuilds every count and bucket and leaves the group as if no word had
been lost. A bad word that a member add or weight change leaves unread keeps
its bad parity and is not reported, and lookups that read it trap with reason
parity until it is rewritten.

Quotas follow cumulative rounding over the valid members in ascending slot
order. With ``W`` the total weight and ``C_k`` the weight of the members up to
and including slot ``k``, member ``k``'s bound is ``B_k = floor((2 * size *
C_k + W) / (2 * W))`` and its quota is ``B_k - B_j``, where ``j`` is the
previous valid slot (``B = 0`` before the first). The quotas add up to the
group size. With ``W = 0`` every quota is zero. For example weights 1, 1 and 2
in a 16-bucket group give bounds 4, 8 and 16 and quotas 4, 4 and 8.

Rule A gives buckets their primaries. The buckets that need one are taken in
ascending order, and each goes to the valid member with the lowest slot whose
count is below its quota, whose count then rises by one. If no member is below
quota the bucket has no owner, which traps with reason no member.

Rule B chooses a backup for a primary in slot ``p``: the first valid member
after ``p`` in cyclic slot order whose port differs from the primary's, else
the first valid member after ``p``, else none. For an underlay group the port
of a member is the port of its next hop in copy A. For an overlay group every
member counts as a port of its own, so the backup is the next valid member.

An underlay group's down bit is set by the group engine when a member remove
that leaves no member has passed its checks, before the engine rewrites the
first bucket, and cleared when a member add to a group that had none has
written its buckets. Software
can set and clear it at any time with the group down command.

Resilient groups and aging
~~~~~~~~~~~~~~~~~~~~~~~~~~

A member add or a weight change moves no bucket that has an owner. The aging
scan moves such buckets later, and only idle ones. When ``AGING_INTERVAL`` is
not zero the scan of each level visits at most one bucket every
``AGING_INTERVAL`` clocks. A visit that writes needs two bucket-table cycles,
so under full lookup load it takes at least 32 clocks, and opening a group
reads every member's next hop. It takes the valid resilient groups in index order and their buckets
in ascending order, and starts again after the last group. At the start of a
group it sets every member's backup choice by rule B from the current next-hop
ports.

A bucket is idle when its activity entry has the idle mark set, or when
``(TIME - stamp) mod 2^15`` is at least ``IDLE_PERIOD``. For an idle bucket
whose primary is above its quota while another member is below quota, the scan
moves the primary by rule A and writes the backup by rule B. An idle bucket
that is not moved gets its idle mark set, so that timer wrap cannot make an old
entry look recent. For any bucket whose backup differs from the backup choice
of its primary, the backup is rewritten, which is how a next-hop write that
moves a member to another port is repaired. A lookup that hits the bucket
after the scan's activity read, up to and including the clock of the write,
cancels the move and the mark. A backup rewrite goes ahead, because it moves
no flow.

Commands and the scan share the engine. A command waits for at most one scan
step, which is one bucket visit, or a group read and one turn of a group's
opening. A turn ends once a command has waited 256 clocks and the table reads
already issued have returned. The opening is then set aside and resumes where
it stopped at its level's next step. While a command waits, the engine takes
one scan step before it whenever a level has a step due, and the two levels
take turns. A level whose group is not yet open also waits while the other
level's opening is in progress.

No command sends the scan back. A member command or a swap that completes on
the group being scanned (with status ok, or parity for a bucket word) leaves
that group open with the quotas and backup choices it has just written, and
the scan goes on from the bucket offset it had reached. If a swap leaves the
group no larger than that offset, the group's pass ends at the level's next
step. A delete of the group ends its pass, and the scan goes on with the next
group. A level's pass therefore takes at most

``P = G + sum over the valid resilient groups of (2^n + ceil(m / 4) + 5)``

steps of that level, where ``G`` is the level's group count, ``2^n`` is the
largest size the group has during the pass and ``m`` is its member limit. One
step reads each group entry, at most ``2^n`` steps visit buckets, and an
opening takes at most ``ceil(m / 4) + 5`` turns. With ``AGING_INTERVAL`` at 1
and one command after another, the engine runs at most two commands between
two steps of a level, unless that level waits for the other level's opening.
For example, the small build's overlay level with two resilient groups of at
most 32 buckets and 4 member rows, and no resilient underlay group, has
``P = 128 + 2 * 38 = 204``, so whatever the commands, each of the two groups
ends a pass within 410 completions.

A group whose pass ends with a member still above quota is counted in
``AGING_UNBALANCED`` until a later pass ends balanced or the group is deleted.
Where the scan starts after ``AGING_INTERVAL`` leaves zero is not specified.

Plain groups are never scanned. Their buckets change only by member add and
remove as above, and by swap.

A member remove, in a group of ``2^n`` buckets and ``m`` member rows, completes
within ``96 * 2^n + 64 * m + 1,024`` clocks of its last command beat, when no
earlier command is pending, under
full lookup load.

We have also proved a bound for every group command on the group engine of the
formal build, from the first clock the engine is offered the command while no
other command runs, to the clock in which it offers the completion. The proof
takes each grant wait that the port proofs give (see Concurrent access) in
place of the free cycles of full lookup load, any table contents, and a drain
mark that passes ``L + 1`` clocks after it is set, with ``L`` as under
Concurrent access. The bound includes one aging step that the command may wait
for. ``n`` and ``m`` are the group's log2 size and member limit, ``n'`` and
``m'`` the new log2 size and member limit of a create and the new log2 size of
a swap. ``S`` is the width of a group size, ``GroupLog2Max + 1``.

=====================  ====================================  ==========================  ==========================  =================
Group command          Bound                                 large, small                formal                      formal, largest
=====================  ====================================  ==========================  ==========================  =================
member add, remove     301 * 2^n + (411 + S) m + L + 931     301 * 2^n + 424 m + 986     301 * 2^n + 416 m + 977     7,457
and weight change
group create           301 * 2^n' + 51 m' + L + 1,008        301 * 2^n' + 51 m' + 1,063  301 * 2^n' + 51 m' + 1,054  6,074
group delete           L + 588                               643                         634                         634
group swap             301 * 2^n' + (411 + S) m + L + 1,022  301 * 2^n' + 424 m + 1,077  301 * 2^n' + 416 m + 1,068  7,548
=====================  ====================================  ==========================  ==========================  =================

Only the formal column is proved, by ``make formal``. The large and small
columns evaluate the same expressions, which hold there only if the unit
proofs carry over to those sizes, and we have not run them there. Each bucket
of a pass costs up to 301 clocks because the proof lets the bucket read and
write and both member reads of a lookup each wait their full grant, one after
another. Each member row costs up to ``411 + S`` clocks over the two member
passes, for its two reads, two next-hop reads, its write and its division. The
member tables serve no lookups, so their grants come within a few clocks in
practice. The specification's remove bound above is not proved, and ``make
test-long`` measures it (``top large group_remove_bound``).

Completions
-----------

Every command gets one completion packet, which starts with a header beat
(``cpl_tuser_o`` set). A raw read that succeeds adds three beats holding word bits 63:0,
127:64 and 191:128, zero above the table's width.

==========  =====  ==========================================================
Header      Bits   Meaning
==========  =====  ==========================================================
opcode      63:56  the command's opcode
tag         55:48  the command's tag
status      47:40  see below
reserved    39:32  zero
info        31:0   zero
==========  =====  ==========================================================

====  ================  ====================================================
Code  Status            Cause
====  ================  ====================================================
0x00  ok                executed
0x01  malformed         wrong number of beats, or a new first beat arrived
                        before the last one
0x02  bad opcode        unknown opcode
0x03  range             table, row, index, VRF or group out of range
0x04  not supported     the operation or table does not exist in this build
0x05  parity            the command read a word with bad parity
0x06  no space          a table or pool is full
0x07  not found         the route or member does not exist
0x08  exists            the route or member already exists
====  ================  ====================================================

A command that fails changes nothing, except a member command that read a
bucket word with bad parity (see Group commands). Completions leave in command
order. The
dispatcher executes raw, next-hop, seed and group down commands itself, in
order, and hands route and group commands to the route engine, the long-prefix
unit and the group engine, each of which executes its own commands in order.
Commands of different executors can run at the same time. Two exceptions keep
command order where it matters: a raw read or write of a table that an engine
owns waits until that engine has completed every earlier command, and a group
down command waits until the group engine has. A next-hop write does not wait,
so a group command that is still running may choose backups from the new port.
A fenced command starts only after every earlier command has completed, which
means that its completion packet has been transferred.

A command that writes a table completes only after every lookup accepted before
its last write to a table that lookups read has left the pipeline (its drain
mark has passed). So once software sees the completion, no lookup can still
read the state the command replaced, and a later command may reuse it.

Framing errors
~~~~~~~~~~~~~~

After reset, after a malformed packet and between packets, beats without
``cmd_tuser_i`` are dropped until a first beat arrives. Each dropped beat is counted in
``DROP_BEAT_COUNT``. A packet that ends before its payload is complete, or that
does not end on its last payload beat, completes as malformed; in the second
case the following beats up to ``cmd_tlast_i`` are dropped. A first beat that
arrives inside an open packet closes that packet as malformed and starts a new
one. The malformed completion carries the opcode and tag of the packet's header.
A packet with an unknown opcode is consumed up to ``cmd_tlast_i`` and completes
with status bad opcode.

Registers
---------

The AXI4-Lite port has 32-bit registers at word-aligned byte addresses. Write
address and write data are accepted independently, and one write and one read
are handled at a time. Byte strobes apply to writable registers. An address
that is not in the table answers with SLVERR, reads returning zero. Writes to
read-only registers are ignored with OKAY. ``AxPROT`` is ignored.

======  ================  ====  ==========  =======================================
Offset  Name              Type  Reset       Contents
======  ================  ====  ==========  =======================================
0x000   ID                RO    0x47424C45  block identifier
0x004   VERSION           RO    0x00010000  interface version
0x008   VRFS              RO    build       VRF count
0x00C   PORTS             RO    build       port count
0x010   NEXTHOPS          RO    build       next-hop count
0x014   UGROUPS           RO    build       underlay group count
0x018   OGROUPS           RO    build       overlay group count
0x020   CTRL              RW    0           bit 0 miss traps (1) or drops (0);
                                            bits 15:8 miss code; bit 31 writes 1 to
                                            clear every counter and the parity log,
                                            reads 0
0x024   STATUS            RO    0           bit 0 initialization done
0x028   SCRUB_INTERVAL    RW    0           clocks between scrub reads, 0 stops
0x02C   TIME_TICK         RW    333         clocks per activity time unit, 0 stops
0x030   TIME              RO    0           activity time, 15 bits
0x034   IDLE_PERIOD       RW    256         aging idle period in time units
0x038   AGING_INTERVAL    RW    0           clocks between aging reads, 0 stops
0x040   INT_STATUS        W1C   0           bit 0 trap, bit 1 command error,
                                            bit 2 parity error
0x044   INT_ENABLE        RW    0           same bits
0x050   PERR_COUNT        RO    0           parity errors seen
0x054   PERR_LOG          RO    0           first error: bit 31 valid, 4:0 table
0x058   PERR_ADDR         RO    0           first error's row
0x060   LOOKUP_COUNT      RO    0           keys accepted
0x064   FWD_COUNT         RO    0           results forwarded
0x068   DROP_COUNT        RO    0           results dropped
0x06C   TRAP_COUNT        RO    0           results trapped
0x070   BACKUP_COUNT      RO    0           results forwarded by the backup
0x080   REASON_COUNT[r]   RO    0           results with reason r, at 0x080 + 4r,
                                            r from 0 to 7
0x0A0   CMD_COUNT         RO    0           completions sent
0x0A4   CMD_ERR_COUNT     RO    0           completions with a status other than ok
0x0A8   DROP_BEAT_COUNT   RO    0           command beats dropped while resyncing
0x0B0   AGING_UNBALANCED  RO    0           groups whose last aging pass ended
                                            with a member above quota
0x0B4   ROUTE_LEAK        RO    0           units that route prunes left
                                            allocated under words with bad
                                            parity or free records
0x100   POOL_ALLOC[p]     RO    0           units allocated in pool p, at
                                            0x100 + 16p
0x104   POOL_FREE[p]      RO    0           units free in pool p, at 0x104 + 16p
0x108   POOL_LEAK[p]      RO    0           units leaked in pool p, at 0x108 + 16p
======  ================  ====  ==========  =======================================

The node allocator keeps one pool per node bank of levels 1 and up and one for
the result memory. Pool ``p`` below ``levels - 1`` holds level ``p + 1`` and
counts half rows, and pool ``levels - 1`` holds the result memory and counts
words, so the large build has pools 0 to 10. A freed unit counts as allocated
until it leaves limbo. A block takes exactly the units of its array when the
array has 32 units or fewer, and the next power of two of units when it has
more. In the formal build a node block is also rounded up to whole rows. The
last unit of every pool (the last row of a formal-build node pool) is never
handed out, so after reset ``POOL_FREE[p]`` reads the pool's units less one
(less two there). Whenever no allocation or free is in progress,
``POOL_ALLOC[p] + POOL_FREE[p] + POOL_LEAK[p]`` equals that value.

Register bits that the table does not name read as zero and ignore writes.
Counters and the writable interval registers are 32 bits wide, and counters
wrap. ``SCRUB_INTERVAL`` values above 65,535 act as 65,535. A result counts when it is transferred on
the result stream, and a completion when its header beat is transferred. An
interrupt status bit is set by each trap result, each completion with an error
status and each parity error (lookup, command or scrubber). ``irq_o`` is the OR
of the status bits that are enabled. The activity time advances by one every
``TIME_TICK`` clocks and wraps at 15 bits. A write of ``TIME_TICK`` restarts
the count, so the first step after the write comes ``TIME_TICK`` clocks later.

Parity errors
-------------

A lookup that reads a word with bad parity traps with reason parity. An IPv6
lookup reads its two host sets and every ternary entry, used or not, and an
IPv4 lookup reads neither. The scrubber reads every word of every table, one
read every ``SCRUB_INTERVAL`` clocks, in cycles that lookups leave free. Every
parity report, from a lookup or the scrubber, increments ``PERR_COUNT``, sets
interrupt bit 2 and, if ``PERR_LOG`` is not yet valid, records its table and
row. A lookup makes at most one report per stage, so a lookup that finds both
of its next-hop words bad reports copy A only. The trie walk makes at most one
report a clock. When lookups at several levels find bad words in the same
clock, the lowest level is reported and the others trap without a report. A raw
read returns the word as stored, parity bit included, and reports nothing.

A route command that rebuilds a result array writes every new result word that
takes an entry from a word with bad parity with bad parity too, so a lookup of
either entry of that new word traps, even when the other entry came from a good
word or is the route just added. An entry that the command removes carries
nothing forward. A word with bad parity that the route engine must decode (on
its walk, the node it changes, or a result word that a delete reads to move
the node's remaining prefixes into the node word) makes the command complete
with status parity and change nothing.

A lookup trapped for bad VRF, or for parity in the seed, the trie or the
long-prefix unit, has ``match_src`` and ``match_len`` zero. A parity error in
the result word keeps the trie's match in both fields.

Reset and initialization
------------------------

There is one clock domain and one reset. While ``rst_ni`` is low every output
valid and ready is low. After ``rst_ni`` rises the block leaves reset two
clocks later. The register port accepts transfers from then on. The block then
writes the empty value into every word of every table. ``STATUS`` bit 0 rises
when it is done, and only then do ``key_ready_o`` and ``cmd_tready_o`` rise.
A command presented earlier, such as a raw write in the first clock after
reset, is therefore held on the command port until initialization has ended,
and then executed as usual. The scrubber starts only after initialization, so
``SCRUB_INTERVAL`` may be written at any time without a read of an unwritten
word.

Initialization writes one row of every 2,048-row tile of a table in each
clock. A node bank of levels 1 to 10 is written a line of eight rows at a
time, one line of every tile in each clock, so it is empty after 256 writes,
and the result memory a row of eight words at a time. Every table is empty
after at most 2,048 writes. The allocator then writes one free record for each block of
its initial lists, so a pool whose zones are not powers of two takes longer.
``STATUS`` bit 0 rises at most 2,304 clocks after ``rst_ni`` rises, after
2,143 clocks in the small build and 2,219 in the large one (``top
init_alone``).

Reset discards every lookup in flight and every queued result, and every
register returns to its reset value. A completion packet that was being sent
is cut off: ``cpl_tvalid_o`` falls with no last beat, and the consumer must
drop the partial packet. A command packet that was arriving is lost, and its
remaining beats are dropped as described under Framing errors.

Concurrent access
-----------------

Lookups always win a table's port. Maintenance (initialization, commands and
the scrubber) uses the cycles that lookups leave free, at least one in 16 on
every table. Among the owning engine, raw access and the scrubber the free
cycles go round-robin, so none can starve another. Until initialization has
written a table, no other request is granted on it. Once initialization has
finished, a maintenance request that is held is therefore granted within 48
clocks (three free cycles), whatever the lookups do. A table whose port is
chosen a clock before its access gives the grant a clock after the choice, so
there the bound is 49 clocks. These are the trie's node banks below the root,
the result memory, the next-hop copies, the host table's ways and the member
tables. Next-hop copy A has one engine slot
for the dispatcher's next-hop writes and the group engine's reads, and a
request there is granted within 98 clocks, because the other side's request
may already be waiting for its grant. A read of a host table way returns its
word three clocks after the grant, and a read of any other table two clocks
after it.

A command that the dispatcher executes itself, arriving well formed when every
earlier command's completion has been transferred, offers its completion
header within the bound below after its last command beat, whatever the
engines and the scrubber are doing. ``L`` is the clock in which a key's result
is written into the result FIFO (55 in the large and small builds, 46 in the
formal build), which bounds every drain mark. The bound holds for every status
of the command.

===================================  ===========  ============  ========
Command                              Bound        large, small  formal
===================================  ===========  ============  ========
no operation, group down             ``L + 5``    60            51
raw read, raw write, seed write      ``L + 55``   110           101
next-hop write                       ``L + 152``  207           198
===================================  ===========  ============  ========

The long-prefix unit runs one command at a time. Its engine reads the route's
two host sets, one word from each host way, and every ternary entry, one entry
for each grant of the ternary port. A /128 add whose two sets are full then
reads the other sets of the eight residents, four reads on each host way, and
when no resident can move there it walks a path of at most eight moves,
reading one set for each. A path of ``m`` moves takes ``m + 1`` writes. The
last resident on the path goes to the free way, each other resident over the
one after it, and the new route over the first, so a move needs no separate
clear. With ``T`` ternary entries, the engine offers its completion within
the bound below of the clock in which it accepted the command, whatever the
tables hold, bad parity included, once initialization has finished. Each
grant takes the wait stated above.

==========================================  ================  ============  ========
Long-prefix command                         Bound             large, small  formal
==========================================  ================  ============  ========
one that moves no resident: every delete,   ``48 T + 55``     1,591         247
modify and prune, every /65 to /127
command, an add that finds a free way
any, a /128 add that moves residents or     ``48 T + 1,105``  2,641         1,297
goes to the ternary table included
==========================================  ================  ============  ========

The worst case is a /128 add whose one-move search finds nothing and whose
walk places the route after eight moves. Its reads take at most ``48 T + 2``
clocks, the one-move search 208, each of the eight walk steps 55, each of the
nine writes 50, and the steps between them 5. The dispatcher adds the clocks
from the command's last beat to the engine's accept, and it holds the
completion until the drain mark of the last write has passed, at most ``L``
clocks after that write. We have not proved those clocks for commands that an
engine executes, so the table gives the engine's part only.

The route engine walks the next command while the back end builds and
commits the current one, so we state its bound for a command that the engine
accepts while it holds no other command, with its back end idle and no
reclaim walk running. The next command may be accepted meanwhile. The bound
counts from the accept to the completion offered by the engine, and it holds
for every status and any table contents, bad parity included. Each grant on a
node bank below the root or on the result memory takes at most 147 clocks
(three waits of 49), because the engine shares those ports with the allocator,
whose locked read-modify-write can pass two accesses ahead. A root table
grant takes at most 48. An access then costs ``S = 151`` clocks with the read
latency and the clock to issue the next one. With ``N`` levels and ``C =
2^stride`` children per array, the parts are one walk ``2 + 153 N``, one
child-array or result-array job ``(2C + 4) S + 4`` (every job of a phase runs
on its own bank at once), a commit ``L + 2S + 4`` with the drain mark of the
previous commit, and the next command's walk passes, ``4 N S``, whose reads go
ahead of the copies. A removal also surveys its keeper's array before it asks
for a block, and again for each keeper the survey removes, at most ``N - 1``
arrays of ``C S + 8`` clocks each (one read a node, and the clocks to start the
survey and to plan again). ``a`` is the longest time the allocator takes to
answer one request and ``f`` the longest time it takes to accept one free.

==============================  =================================  ==============  ========
Route command                   Bound                              large, small    formal
==============================  =================================  ==============  ========
modify                          walk, job, commit, passes, 8       28,634          8,234
add                             walk, job, commit, passes, 12,     28,638 +        8,238 +
                                ``2(N + 2)`` answers,              ``26a + 13f``   ``20a + 10f``
                                ``N + 2`` frees
delete, prune                   the add's, a reconversion          175,677 +       17,514 +
                                ``8 + CS + job + 2L + 2S``, a      ``28a + 15f``   ``22a + 12f``
                                second pass ``job + commit + 2``,
                                surveys ``(N - 1)(CS + 8)``, two
                                more answers and frees
==============================  =================================  ==============  ========

The allocation count covers a removal whose plan falls back to the in-place
write and asks again. The figures are sums of the accesses each step can
make, taken from the RTL, and they take every access at its longest wait,
so they are loose. They have not been proved (see the known issues). The
checker ``gbl_route_bound_chk`` checks them in every simulation, with the
allocator's and the frees' waits as they occur.

A route command that follows a prune waits for that prune's reclaim on top of
its own time. With ``W`` words in the detached subtrees, the reclaim makes
``W`` reads and at most ``2W + 1`` frees, one result array per word and one
child array per array. Under full lookup load a read waits for at most four
engine grants of its bank, 192 clocks, because a read of the next command's
walk and two allocator accesses may go first. An allocator access waits for
at most two, 96 clocks. A free of ``n`` units takes at most ``A`` allocator
accesses, one merge through every order for each aligned piece of ``n``, so
the wait is at most ``192 W + 96 A (2W + 1)`` clocks. The bound assumes that
every free merges that far, which a real table never does, so it is loose.
With a model allocator that answers at once, the reclaim of 82 words takes
1,293 clocks under full lookup load (``route_engine small reclaim``, run by
``make test``), one word in each free cycle of its bank.

=====  ======  =============================================
Build  ``A``   Counted for
=====  ======  =============================================
large  565     result memory of 2^18 words, five pieces
small  460     result memory of 2^15 words, five pieces
=====  ======  =============================================

The table counts ``A`` for result memories with at least as many address bits
as any pool of either build has. A free's accesses grow with its pool's
address bits, so the figures bound every free.

=========================================  ====================================
Case                                       Outcome
=========================================  ====================================
two commands on one word                   executed in command order
raw write and a lookup in flight           the lookup sees the old or the new
                                           word; no order across words
next-hop write and a lookup in flight      the lookup may see the new primary
                                           and the old backup entry
group down write and a lookup              the lookup sees the old or new bit
liveness fall and a stalled result         the result keeps its choice
a command completion and later lookups     every later lookup sees the new
                                           state
=========================================  ====================================

Builds
------

=============================  =========  ========  =======
Parameter                      large      small     formal
=============================  =========  ========  =======
VRFs                           1,024      64        4
ports                          256        64        4
stride                         6          6         2
IPv4 / IPv6 trie address bits  32 / 64    32 / 64   16 / 16
levels                         11         11        8
node rows, all levels          329,728    36,992    232
result words (2 entries each)  71,680     6,144     64
host sets per bank             4,096      512       2
next hops                      65,536     8,192     16
underlay groups / buckets      4,096 /    512 /     4 / 16
                               131,072    16,384
overlay groups / buckets       1,024 /    128 /     2 / 16
                               16,384     2,048
members per group              512        64        4
group log2 size                4 to 12    4 to 12   2 to 4
=============================  =========  ========  =======

The customer's figures give the large build 4,096 groups over 128K buckets.
With the smallest group at 64 buckets only half of the groups would fit, so the
smallest group is 16 buckets (log2 size 4), and every group can be created at
once.
