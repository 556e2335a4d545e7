Test plan
=========

Gable-ECMP is verified at two levels. The hardest units (trie walk, admission,
key and hash, command dispatch, registers, initialization and scrubbing) have
testbenches of their own. The whole block is driven by one top-level testbench
through bus-functional models of every port, and every result is compared with
the reference model in ``dv/top/gbl_ref_pkg.sv``, which keeps routes in
associative arrays and finds the longest match by brute force. Tables are
loaded by raw writes built from the model's routes and groups by the image
builder in ``dv/top/gbl_image_pkg.sv``, which can also write prefix parts in
the inline form wherever they fit. Every run starts from a random initial
state, with all bound checkers in ``rtl/chk/`` active.

Every top-level run of ``dv/top/tests*.list`` also goes through a second,
four-state simulator (``make test-sim2``, outside CI) with the same bound
checkers. There registers start unknown rather than random, so a checker that
reads control state which was never reset or was loaded from an unwritten
entry fails as soon as it compares such a value. A run passes when the simulator
exits without an error and the testbench prints its pass line. Its random
draws differ from Verilator's, so a test's stimulus differs between the two.

Tests are named ``bench build test`` and listed in ``dv/unit/*/tests.list`` and
``dv/top/tests*.list``, which ``make test`` and CI run. Top-level runs that take
a minute or more of simulation each are listed in ``dv/top/long.list`` and run
by ``make test-long`` outside CI: both builds' ``group_random_aging``, the large
build's ``group_weight_few_idle``, ``group_hit_cancel``, ``group_raw_progress``,
``group_remove_parity`` and ``long_capacity``, ``group_remove_bound`` and
``group_remove_bound_load`` in both builds, the small build's
``group_hit_cancel_held``, ``route_update_rate`` and ``route_churn`` in both
builds, the small build's ``route_churn_full``,
``route_delete_reserve_sequence``, ``route_prune_reserve_sequence``,
``route_delete_full_reserve`` and
``route_delete_reset_full``, and
``route_delete_full_memory`` in both builds. The long
loads that measure memory per prefix, capacity and the update rate are in
``dv/top/measure.list`` (``make measure``). The requirements' corner cases and the review findings
map to tests as below. A case whose unit is not built yet is kept here with
the rule it must check, so the test is written when the unit lands.

Lookup path
-----------

=======================================  ============================================
Case                                     Tests
=======================================  ============================================
one route, one group                     top lookup_default_nexthop, lookup_one_group
a default route alone                    top lookup_default_nexthop,
                                         trie_walk default_route
a prefix length that is a multiple of    top lookup_stride_multiple,
the stride                               trie_walk stride_multiple
every node-boundary length (IPv4 /2,     top lookup_node_boundary, lookup_every_length,
/8, /14, /20, /26, /32; IPv6 /64)        trie_walk boundaries
leaves and full nodes side by side       trie_walk leaf_mix, top lookup_random_v4
random prefix sets, both families        top lookup_random, lookup_random_v4,
                                         lookup_random_v6, trie_walk random
child arrays across a bank's first tile  trie_walk tile_boundary
boundary, so that child counts carry
into the next bank's tile-row bits
next hop, underlay, overlay              top lookup_nexthop, lookup_underlay,
                                         lookup_overlay
drop and trap routes, miss actions       top lookup_drop_trap, lookup_miss,
                                         lookup_reasons
invalid group, index out of range        top lookup_group_invalid, lookup_group_range,
                                         lookup_bucket_empty
every group at the smallest size         top lookup_all_groups, lookup_group_range
bad VRF, last VRF                        top lookup_bad_vrf, lookup_last_vrf
parity in node, leaf, result, group,     top lookup_parity_node, lookup_parity_leaf,
bucket, next hop                         lookup_parity_result, lookup_parity_group,
                                         lookup_parity_bucket, raw_parity
inline prefix parts in leaves and full   top lookup_inline_image
nodes, counts 0 to 3, full-length
entries on the last level, checked by
the testbench's own walk of the image
first; unused result words with bad
parity never read (DR-21, DR-22)
activity written on every hit            top lookup_activity
a walk that ends in a compute clock      top lookup_walk_end_parity,
reads no further level, and a lookup     lookup_trap_second_parity
trapped there on parity takes no trap
or second log from the bad row it still
reads (DR-45)
CRC-32 and CRC-16 against Python         top lookup_crc, key_hash vectors
symmetric hashing, per-VRF seeds         top lookup_symmetric, lookup_vrf_seeds
=======================================  ============================================

Liveness and failover
---------------------

=======================================  ============================================
Case                                     Tests
=======================================  ============================================
failover within the specified time       top lookup_failover, admit failover
failover with output backpressure and    top lookup_failover_backpressure,
a full FIFO, stable payload              lookup_failover_full_fifo, admit liveness
liveness flapping                        top lookup_liveness_flap,
                                         lookup_liveness_flap_backpressure
both members dead                        top lookup_both_dead
a group whose last live member dies      top lookup_last_member
overlay down bit                         top lookup_overlay_down
=======================================  ============================================

Flow control, commands and registers
------------------------------------

=======================================  ============================================
Case                                     Tests
=======================================  ============================================
full rate and specified latency          top rate, lookup_latency, admit full_rate,
                                         admit latency
output backpressure, no loss             top backpressure, lookup_random_backpressure,
                                         admit backpressure, admit credits
register map, access types, strobes,     top reg_reset, reg_access, int_status,
SLVERR, interrupts, counters             counters, regs (every test)
command framing, resync after reset      top cmd_framing, cmd_reset_packet, cmd_random,
                                         cmd_dispatch framing, reset_mid_packet
raw access to every table                top raw_tables
drain mark before completion             top drain_raw, drain_nexthop,
                                         cmd_dispatch drain
raw progress under full load             top raw_progress
completion backpressure, fence           top cpl_backpressure, fence,
                                         cmd_dispatch fence, overlap
scrubber finds a bad word                top scrub_parity, lookup_random_scrub,
                                         init_scrub all
scrubber pacing from the last grant,     init_scrub all; gbl_scrubber_chk
a clock sooner to a table chosen early,  a_request_paced, a_one_request,
one table asked at a time                a_grant_requested
reset in mid-traffic, first cycle after  top reset_traffic, reset_first_cycle,
reset                                    admit reset, key_hash reset
initialization alone on every table,     top init_alone (both builds),
one row per clock, with the scrubber at  init_scrub all; gbl_port_arbiter_chk
its fastest and a raw write waiting      a_init_first, a_init_alone
from the first clock (DR-47)
result memory rows of eight lanes: word  init_scrub lanes; gbl_port_arbiter_chk
accesses of every requester, masked row  a_sram_row, a_no_row, a_row_no_fill,
writes and row reads of the engine, and  a_read_data, a_read_row
lookups reading the row of their word,
against a model of the words; fills of
every lane in every tile row
=======================================  ============================================

Route updates
-------------

=======================================  ============================================
Case                                     Tests
=======================================  ============================================
add, delete, modify mixes, statuses      top route_mix, route_mix_v4, route_mix_v6,
                                         route_status; route_engine random
a lookup in flight across a commit;      top route_mix, route_commit_pair, route_dr1,
two commits in one flight                route_versions_nexthop; route_engine atomic
a default route alone, empty VRF         top route_default_alone, route_empty_vrf
add and delete on consecutive commands   top route_add_delete; route_engine add_delete
stride multiples and node boundaries     top route_boundary; route_engine boundaries
parity in a node being replaced          top route_parity_replace; route_engine parity
a bad word that is only copied           top route_parity_sibling
parity in a free-list record             top route_parity_free; node_alloc bad_link,
                                         bad_head_link
a bad or unlinked buddy or neighbour     node_alloc bad_neighbour, bad_leftover, bad_leftover_merge
on a free
a cascade from a lower order next to a   node_alloc bad_leftover_cascade
block left by an abandoned list
a limbo block held across 32,768         node_alloc limbo_wrap
admissions
pool exhaustion; delete then add         top route_pool_exhaust; node_alloc exhaust,
reusing the block under load             limbo_release
a full table: adds refused, deletes      top route_full_table
complete, adds placed again
exact-size blocks and tail give-back,    node_alloc exact_size, tail_after_split
a tail after a split
pieces of a free merging through limbo   node_alloc piece_coalesce, split_coalesce
pools of odd and even sizes that are     node_alloc odd_pool (every bench run uses
not powers of two                        such pools)
the result pool's reserve: adds          node_alloc reserve, reserve_wait
refused, deletes allowed, smaller
blocks still given to adds, a refused
add waiting for limbo
deletes on a full result memory through  node_alloc reserve_whole
the reserve taken whole, five words to
four, 33 to 32 and four to four, each
followed by an add of the surplus: the
counters add up to the pool after each
a reserve request that finds nothing     node_alloc reserve_out_wait
waits while the reserve block is out,
and an aborted delete gives it back
whole
reset with the hold full and the         node_alloc reserve_hold_reset
reserve block out
in mixed traffic, a reserve request      node_alloc reserve_mix (formal build)
that waits while the reserve block
taken whole is out, until the engine
model gives that block back
every delete with a smaller result       route_engine lengths, boundaries (with
array through the whole-take path: kept  +STALL) and random, each with +WHOLE;
free, held request, copy and second      checker a_held_in_second_pass,
commit, lookups checked across both      a_reserve_free_after_commit,
commits (no listed run takes a prune     a_whole_completes_last
through this path)
an odd node block whose last unit holds  node_alloc stale_last_row
half of an old full node
a one-unit block split from old full     node_alloc stale_split
nodes, and the unit beside the last one
zones of a quarter of a pool that is     node_alloc zone_fill, zone_merge; checker
not a power of two; no free block or     a_insert_in_zone, a_head_in_zone,
merge across a zone bound                a_zone_register
the allocator's read-modify-write of a   node_alloc rmw_race; share checker
half row against the engine's            a_one_rmw_open
no block handed out while a live path    formal gbl_alloc_pool node, result (bounded),
or an unretired lookup can reach it      node_reach, result_reach; checker
                                         a_alloc_not_reachable in every run
reset in mid-command                     top route_reset; route_engine reset_mid
prune                                    top route_prune; route_engine prune
a prune gives back every block of a      top route_reclaim; route_engine reclaim
subtree of several levels (leaves, full
nodes, array and inline parts, blocks
held as a power of two): pools as they
were before its routes, under full
lookup load
a bad word in a detached subtree: the    route_engine reclaim_parity
row logged, the blocks under it counted
in ROUTE_LEAK and left allocated, all
else freed
reset during a reclaim walk              route_engine reclaim_reset
a keeper left without children: its      route_engine reconvert, remove_nodes
parent's array of two or 64 full nodes
copied back as leaves under a root row
and a level-1 node, pools back to their
figure with the leaves; a sibling with
a child, a bad sibling word (row
logged, status ok) and a full node bank
skip the copy; the next walk repeated
after the second commit
reset during a reconversion              route_engine reconvert_reset
a drain mark held across 32,768          route_engine mark_wrap
admissions
500K route updates per second            top route_update_rate; route_engine rate
500K route updates per second in one     top route_rate_dense, route_rate_full_node
node with a large result array under
full lookup load, in both builds: 64
host routes under a /26, /27 and /28
with twelve of them deleted and added
back, and a last-level node holding all
127 of its prefixes under a mix of
deletes, modifies and adds; every
result the old or the new state, none
lost, at most 666 clocks per update
on average
500K route updates per second under      top route_rate_child_copy (both builds)
full lookup load when each add below
one of 64 leaves copies their array as
full nodes and its delete surveys the
new node's array and copies the 64 back
as leaves, a dozen pairs; every result
old or new, none lost
500K route updates per second under      top route_rate_survey (both builds)
full lookup load when each delete
empties a node of 64 full nodes,
surveys all 64 and copies the other 63,
and its add copies them back with the
new node, a dozen pairs; every result
old or new, none lost
the same two cases with the scrubber     top route_rate_child_copy_scrub,
reading every 64 clocks, held to 666     route_rate_survey_scrub (both builds)
clocks per update
child arrays over node bank lines        top route_lines_sizes (both builds)
under full lookup load: one parent
grown from 1 to 64 leaves and shrunk
from 64 full nodes to 1, its first,
middle and last child deleted and
added back at every size, a grandchild
deleted and added back, small arrays
beside spacer arrays of 1 to 7 leaves
until arrays of both forms have started
and ended on every row of a line; the
parent's child bitmap and form after
every change, keys on the changed
prefixes and on children up to eight
chunks away, pools back to their
figure, every route looked up at the
end
arrays of 1 to 3 children of 48          top route_lines_neighbours (both builds)
parents in 8 VRFs that share lines of
the level-4 bank, 480 random adds and
deletes of children and grandchildren
in batches of eight under full lookup
load; no half row in two arrays, pools
against the reachable units, every
route of the model looked up at the
end
result arrays in rows of eight words:    route_engine rows_share
arrays that start and end inside a row,
two live arrays in one row whose words
the masked row writes of a rebuild of
either keep, an array over two rows
with another array in its last row
a gather from an array over two rows,    route_engine rows_gather
and with a bad word in either row:
status parity, the word's address
logged, nothing written or taken
a rebuild that reads a bad word from a   route_engine rows_parity
row puts each survivor of the word in a
new word with inverted parity, the
last word's lone entry included, and
reports nothing
the largest array, 64 words, rebuilt     route_engine rows_largest
both ways at its first, last and middle
entries and modified in place, every
word against the reference
row accesses of the result-array job     route_engine rows_rate
and clocks per update for a 64-word
array, 15 lookups in 16
node banks in lines of eight rows:       route_engine lines_sizes
arrays of every size from 1 to 64, as
leaves and as full nodes, each built
with the new child last, first and in
the middle; after every add no half of
the bank outside the new array has
changed, and arrays start and end
inside a line
leaf arrays of every size from 1 to 64   route_engine lines_convert
copied as full nodes by a child below
the first, a middle and the last leaf,
and copied back as leaves by its
delete; no other half of the bank
changed
arrays placed inside lines beside live   route_engine lines_place; checker
neighbours; a lone last leaf merged      a_line_write_inside
into a row whose own old half or whose
other half has bad parity, the other
half kept bit for bit, and the merged
row's parity left inverted when that
half is the bad one; a lone
first leaf at an odd half beside a bad
live leaf, which still traps; three
full nodes inside a line and back to
three leaves
scan jobs on arrays of 1, 5, 13 and 64   route_engine lines_scan; checker
leaves and full nodes naming all, none,  a_scan_no_write, a_scan_order,
one and random nodes: every named node   a_scan_stream_in_scan
in child order as the memory image
holds it, the job ends after its last
node and nothing is written
500K route updates per second under      route_engine lines_rate_copy,
the bench's lookup load when each add    lines_rate_survey (both builds), with
below one of 64 leaves copies their      the line accesses of every copier job
array as full nodes and its delete
copies them back, and when each delete
empties one of 64 full nodes and its
add copies them back, a dozen pairs
the next walk during the current         route_engine overlap, walk_hazard, random
command's copies; a commit on a row the
walk has read
back-to-back commands on one path:       top route_dependent_convert,
conversion, collapse, add and delete     route_dependent_collapse,
flaps, modify, a random burst over a     route_dependent_flap, route_dependent_modify,
few /16s                                 route_dependent_region
a delete that leaves its node a prefix   route_engine delete_in_place
or a child rewrites it in place without
a node block, a prune's childless node
goes back to a leaf, a gather of a bad
result word changes nothing
a delete or prune that empties its node  route_engine remove_nodes, collapse
removes it: a leaf beside a sibling,
chains up to a keeper with a prefix or
another child and up to the root entry,
a keeper losing its last child,
last-level full-length prefixes, the
fallback on a full node pool, prunes;
pools back to their figure before the
adds
a removal's copy leaves nothing behind:  route_engine remove_siblings
an empty sibling dropped with the
removed leaf, a keeper without a prefix
removed when its other children are
empty, a keeper with a prefix left
childless, an emptied full node removed
from an array whose other nodes have no
child (copied as leaves) with and
without an empty sibling; pools back to
their figure before the adds and no
empty node or childless full array
under the VRF
a sibling's removal beside a last-level  route_engine survey_review,
full node with full-length prefixes
keeps that node full and its prefixes
found; a keeper without a prefix over
all 64 children as full nodes, 63 of
them emptied in place, removed with its
last child and its whole array freed;
pools back to their figure before the
adds                                     top route_survey_last_level
a prune of a whole node on a full node   route_engine prune_emptied
pool: a leaf a delete emptied in place,
then its prune, which completes ok and
leaves the pools as they were; a node
with prefixes and a child emptied in
place by its prune, with what it held
freed; each emptied node then removed
by a prune once the pool has a block
inline prefix parts: one to five         route_engine inline
prefixes and back, a leaf gaining a
child beside inline siblings,
last-level full-length prefixes,
modify, prune, a bad inline leaf,
lookups across each commit
a stale walk that read a bad word which  route_engine stale_parity
the commit before it unlinks
one node grown from one to five          top route_inline_grow
prefixes and shrunk in random order
(inline to array form and back), with
position-0 prefixes, in-place modifies
and a covering route in one pass
the last level: three prefixes with a    top route_inline_last_level
full-length one, then a fourth and a
fifth (review finding DR-15)
a child under one of several inline      top route_inline_child
siblings turns the leaf array into full
nodes, then a prefix added to and
deleted from a full node's prefix part
(DR-17)
deletes on a full node bank all          top route_delete_full
complete ok, at random and one large
child array after another; deleted
routes go in again, refused adds leave
the pools as they were, pool registers
add up
a bad word in the leaf or node a         top route_inline_parity
command changes (inline, array, last
level, IPv6): status parity, nothing
changed, the row logged; a bad sibling
only copied keeps its bad parity
(DR-16)
a prune, and right behind it a command   top route_stale_walk_parity
whose walk passes the pruned subtree
with a bad word in it: only the reclaim
walk's parity report
reset during an add that converts a      top route_reset_inline
node, then an add and a lookup waiting
in the first clock after reset (DR-26)
=======================================  ============================================

Route memory
------------

These tests check the route memory from outside. The testbench walks every
root row and every node and leaf it reaches by raw reads, decodes the words
as the trie layout describes, and counts the units of every child array and
result array by the allocator's size rule (``ch_block_units`` in
``dv/top/tests_churn.svh``). With the engines idle each pool's
``POOL_ALLOC`` must equal that count, and no two reachable blocks may share a
unit. The list is ``dv/top/tests_churn.list``, run in CI.

=======================================  ============================================
Case                                     Tests
=======================================  ============================================
1/16 of the small build's stated table   top route_churn (small, 1,024 IPv4, 256
loaded (1,024 IPv4, 256 IPv6, 128 host   IPv6, 128 host routes); the 3/16 run, the
routes), then ten rounds that each       large build's run (four rounds) and
                                         ``route_churn_full``, the small build's
                                         whole stated table, are in
                                         ``dv/top/long.list``
delete a random quarter of the trie
routes and add a quarter not in
the table, lookups at full rate checked
by the versioned scoreboard, no add or
delete with no space, every route found
and pool usage equal to the reachable
count at the end
a prune over a subtree of four levels    top route_prune_bad_word
whose level-3 node has bad parity:
``ROUTE_LEAK`` rises by exactly the
units the bad word names and reaches,
every other block comes back, the bad
word's row is logged
two prunes over damaged words: in an     top route_prune_bad_words
IPv4 /8 a level-4 full node and one
leaf of a level-4 leaf array whose row
holds a good leaf of the same array,
then a level-7 full node under an IPv6
/32;
``ROUTE_LEAK`` rises by exactly the
units under the damaged words, each
pool allocates the reachable units and
the leak, ``PERR_LOG`` names one of the
damaged rows
on a full result memory, a delete to a   top route_delete_reserve_sequence (small,
small array, which takes the reserve     in ``dv/top/long.list``)
block whole, an add, then a delete that
needs a whole 64-word block, which must
complete ok (the add may be refused for
space);
the memory is filled with 64-word
arrays, and deletes in a 127-entry node
split the last large free block until
one 64-word block is left
the same sequence with prunes of a /32   top route_prune_reserve_sequence (small,
in place of the delete to a small array  in ``dv/top/long.list``)
and of the delete that needs a 64-word
block, both of which must complete ok
the IPv6 last-level node bank filled     top route_prune_emptied_node
with leaf arrays until one-leaf arrays
are refused too: a delete in a full
array leaves its leaf linked and
completes ok, a prune of that leaf's
/58, which holds only the emptied node,
must complete ok, and pool usage equals
the reachable count when full and at
the end
a 33-leaf array in a block that held     top route_scrub_odd_leaf
full nodes, then a scrub pass (checked
by a control word reported twice): no
parity error from the unwritten half
row
chains of single prefixes down every     top route_delete_removes_nodes
level, deleted deepest first,
shallowest first and at random: pool
usage back to its figure before the
chain and equal to the reachable count
after every delete, lookups across each
delete under full load
arrays of 24 IPv4 level-3 nodes and two  top route_reconvert_leaves
IPv6 level-1 nodes that gain and lose
children: pool usage back to the
leaf-array figure and equal to the
reachable count, lookups at full rate
an emptied full node removed beside a    top route_delete_drops_siblings
childless one, which goes back to a
leaf, and a leaf emptied by a raw write
as the fallback leaves it, dropped by
the next removal from its array: pool
usage back to its figure before the
routes and equal to the reachable
count, lookups at full rate
deletes on a full result memory, filled  top route_delete_full_memory (small and
with 64-word arrays until an add         large), route_delete_full_reserve (small),
completes with no space, then with       all in ``dv/top/long.list``
lookups at full rate two deletes in a
row (five words to four, then one that
needs a 64-word block), an add, and
deletes that shrink arrays of two to 64
words in random order with adds between
them that take freed space: every
delete completes ok, and at the end
pool usage equals the reachable count
and every pool's units add up to its
size; the second test first fills every
free block below 64 words with two-word
arrays, so that the first delete splits
the reserve block
reset after the last beat of a delete    top route_delete_reset_full (small, in
on a full result memory and before its   ``dv/top/long.list``)
completion: every pool free after
reset, and after the same fill the same
delete completes ok with nothing lost
an array of full nodes whose children    top route_delete_childless_full
are deleted one by one (IPv4 level 4,
IPv6 level 8): pool usage after every
delete as the formats give it, and the
array copied back as leaves once no
node in it has a child
=======================================  ============================================

Long prefixes
-------------

=======================================  ============================================
Case                                     Tests
=======================================  ============================================
host over ternary over trie, longest     top long_ranking
ternary, lowest entry on a tie
statuses of long route commands          top long_status
random long routes over trie routes      top long_random; long_prefix random
full host-route capacity                 top long_capacity; long_prefix fill
moves never miss, overflow to ternary,   top long_moves; long_prefix moves, overflow
no space
one move placed where one will do        top long_moves; long_prefix one_move
parity in a host way and a ternary       top long_parity_host, long_parity_ternary;
entry, repair by prune                   long_prefix parity
=======================================  ============================================

Groups
------

=======================================  ============================================
Case                                     Tests
=======================================  ============================================
random group and member commands with    top group_random, group_random_aging;
every status                             group_engine random, create_delete
removing a member changes no other       top group_random (scoreboard check);
primary; adding moves only idle buckets  group_engine add_remove, checker a_remove_keeps
a group whose last live member dies      top group_last_member; group_engine last_member
a weight increase with too few idle      top group_weight_few_idle;
buckets                                  group_engine scan_unbalanced
a backup on the same port as its         top group_backup_port; group_engine scan_port
primary; repair after a port change
an emptied group refilled at once        top group_empty_refill
a hit between the scan's read and write  top group_hit_cancel; group_engine scan_hit,
                                         scan_hit_load
a hit on an aging write held behind raw  top group_hit_cancel_held; group_engine
access                                   scan_hit_held
a hit one clock before, in and after     group_engine scan_hit_timed, checker
the clock of the scan's write            a_scan_hit_stops; formal gbl_group_keep scan
the scan opens groups under a stream of  top group_scan_stream_other,
commands on other groups and on its own  group_scan_stream_own (member commands,
                                         then swaps of the scanned group with
                                         ``AGING_UNBALANCED`` within the pass
                                         bound); group_engine scan_stream,
                                         scan_member_stream, scan_entry_stream
                                         (swaps, deletes and creates); checker
                                         a_scan_forward, a_scan_visits,
                                         a_opening_turns
an add moves only idle buckets, flows    top group_add_idle_only
kept active below the idle period
a remove keeps every surviving bucket,   top group_remove_keeps
seen through lookups
hits while buckets move see the old or   top group_candidate_hits
the new owner only
scan steps at most one per interval      top group_scan_pacing; group_engine scan_pace
scan stopped and restarted               top group_weight_few_idle, group_scan_restart;
                                         group_engine scan_restart
a swap leaves the scanned group no       group_engine scan_swap_end (the pass ends
larger than the scan's offset            balanced with no further visit, the next
                                         pass reads the new region only); checker
                                         c_end_step
a member command over a bucket with bad  top group_remove_parity (rebuilt bucket,
parity                                   status parity with the log, count and
                                         interrupts, the old owner's count kept, a
                                         weight change that must read the bad
                                         bucket and one that reads none, repair by
                                         swap); group_engine parity
down bit before the first bucket write   group_engine down_first
a removal while the scan holds a         top group_remove_during_scan
candidate of the same group
a remove while the scan opens a group    group_engine remove_open
a group left by a raw write with a       group_engine swap_zero_limit (swap and add
member limit of zero                     refused with status range, delete frees
                                         the buckets), scan_zero_limit (the scan
                                         passes over it and balances the groups
                                         after it on both levels)
raw access bound during a scan           top group_raw_progress
member remove bound, 4,096 buckets       top group_remove_bound; group_engine
                                         remove_bound
remove bound while the scan opens a      top group_remove_bound_load
512-member group under full load
=======================================  ============================================

Formal proofs
-------------

The formal proofs document describes each harness, its runs and what it
leaves out. The table maps each property to its formal task and to the
checker that asserts it in every simulation. A task marked unbounded is a
k-induction proof, or a proof by property-directed reachability where its
``.sby`` file names ``abc pdr``. A bounded task holds only to the depth that
the formal proofs document gives.

=======================================  ============================================
Property                                 Formal task; checker
=======================================  ============================================
every accepted key yields exactly one    ``gbl_lookup_order`` pipe and order on
result, in order                         gbl_top with free table data and free
                                         maintenance units, unbounded;
                                         ``gbl_admit_order`` prove (admission with
                                         any in-order channel), unbounded;
                                         gbl_admit_chk a_one_result_in_order,
                                         a_fifo_write_timing
each key reaches the result FIFO         ``gbl_lookup_order`` pipe, unbounded;
exactly ``L`` clocks after acceptance    gbl_admit_chk a_fifo_write_timing,
(interface specification, Concurrent     gbl_top_chk alignment assertions
access), which bounds every drain
lookups leave every table free at least  ``gbl_lookup_order`` pipe a_slot_free,
one clock in 16                          unbounded; gbl_top_chk a_slot_free
a held maintenance request is granted    ``gbl_port_grant`` prove and
within its proved wait, in the access    prove_early, unbounded;
clock or a clock early, and through      gbl_port_arbiter_chk a_grant_wait,
the next-hop share                       a_round_robin; gbl_mnt_share_chk
                                         a_one_turn
no operation, raw read and write,        ``gbl_cmd_bound`` prove, unbounded, with
next-hop, seed and group down commands   the grant and drain waits above and
complete within the interface bounds     each table's read latency taken from
                                         the RTL (not proved);
                                         gbl_cmd_dispatch_bound_chk
                                         a_own_cpl_bound; gbl_cmd_dispatch_chk
                                         a_raw_read_return
every long-prefix command completes      ``gbl_long_prefix_bound`` prove on the
within the engine bounds of the          long-prefix engine with free table
interface, from the engine's accept      words, unbounded, with the grant waits
                                         above and each table's read latency
                                         taken from the RTL (not proved);
                                         gbl_long_prefix_bound_chk a_cpl_bound
route add, delete, modify and prune      not proved: ``gbl_route_bound`` pdr on
complete within the interface bounds     the route engine with a model allocator
                                         and free table words, not finished
                                         (``make formal-route-bound``);
                                         gbl_route_bound_chk a_cpl_bound
every group command completes within     ``gbl_group_engine_bound`` remove, add,
the group bounds of the interface, from  weight, create, delete and swap on the
the first clock the engine is offered    group engine with its units cut out,
it                                       unbounded, each unit held to its own
                                         proof: ``gbl_group_bound`` remove, add,
                                         swap, fill and scan on the bucket unit
                                         and ``gbl_group_quota_bound`` prove and
                                         paused on the quota unit, unbounded;
                                         gbl_group_engine_bound_chk
                                         a_group_bound; the specification's
                                         member remove bound measured by top
                                         group_remove_bound
a member pass of the quota unit with a   ``gbl_group_quota_bound`` zero,
member limit of zero never ends, so the  unbounded; a command's pass never starts
engine never starts one                  with a limit of zero in every
                                         ``gbl_group_engine_bound`` task
                                         (h_quota_bounded); the scan's only in
                                         simulation, group_engine scan_zero_limit
a member add, remove or weight pass      ``gbl_group_keep`` keep on the bucket unit,
keeps every surviving owner              unbounded (its bmc task by hand);
                                         gbl_group_bucket_keep_chk a_owner_kept,
                                         a_head_parity; gbl_group_bucket_chk
                                         a_remove_keeps
aging moves only idle buckets with no    ``gbl_group_keep`` aging on the bucket
hit up to the write                      unit, unbounded (its scan task by hand);
                                         gbl_group_bucket_chk a_scan_move_idle,
                                         a_scan_no_hit, a_scan_hit_stops
the allocator never hands out a block    ``gbl_alloc_pool`` node and result,
in use                                   bounded, with the reach tasks that show
                                         the depth holds a reuse;
                                         gbl_node_alloc_reuse_chk
                                         a_alloc_not_reachable
a lookup across a commit sees the old    in part: ``gbl_walk_commit`` prove on
or the new longest match                 three trie walks with free table words,
                                         unbounded (a walk across one commit
                                         write returns the walk before or after
                                         it); ``gbl_engine_commit`` bmc on the
                                         route engine with a model allocator,
                                         bounded, ``make formal-commit`` (the
                                         first command's builds go to fresh
                                         blocks ahead of its commit; no second
                                         commit is reached, so the drain rule
                                         is checked in simulation only); the
                                         join assumes what the formal proofs
                                         document names;
                                         gbl_route_commit_chk a_old_or_new in
                                         every top-level run and
                                         gbl_route_engine_chk a_commit_drained
                                         in every run with the route engine
=======================================  ============================================

Measurements
------------

``make measure`` runs the long loads outside CI, from the tables described
below. ``measure_bits`` loads the IPv4 table in random order and prints the
trie and result memory in use per prefix from the pool registers.
``measure_capacity`` loads a build's stated tables and then looks up every
route against the model. ``measure_update_rate`` runs a mixed add, delete and
modify trace over a loaded table under full lookup load and prints the update
rate with the lookup rate and latency of the same run.

Cover points
------------

``make test`` builds every testbench with coverage on and then checks the
merged data of all its runs. At least 90 % of the lines and 90 % of the
branches of ``rtl/`` must be hit, and every cover point below must be hit at
least once. The bound checkers in ``rtl/chk/`` are left out of the line and
branch figures, and so are the other lines listed with their reasons in
``dv/coverage_waivers.tsv``. A waiver that matches no line fails the check, so
the list follows the RTL.

The cover points are the checkers' cover properties. A property inside a
generate loop is one point, hit when any of its instances is hit.

==========================  ==========================  ============================================
Checker                     Cover point                 Case
==========================  ==========================  ============================================
gbl_trie_walk_chk           c_perr_level                a parity error reported by a trie level
gbl_trie_walk_chk           c_mnt_beside_lookup         a maintenance grant in the clock after a
                                                        lookup read of the same level
gbl_trie_walk_chk           c_perr_walk                 a walk that leaves with a parity error
gbl_trie_walk_chk           c_bad_vrf_walk              a walk of a VRF out of range
gbl_trie_walk_chk           c_full_rate                 keys on 16 clocks in a row
gbl_trie_stage_chk          c_tile_carry                a node bank asked with a child count's
                                                        carry into its tile-row bits
gbl_ecmp_select_chk         c_group_perr                a parity error in a group word
gbl_ecmp_select_chk         c_bucket_perr               a parity error in a bucket word
gbl_ecmp_select_chk         c_back_to_back              lookup bucket reads in two clocks in a row
gbl_nexthop_chk             c_perr_a                    a parity error in a next-hop copy A word
gbl_nexthop_chk             c_perr_b                    a parity error in a next-hop copy B word
gbl_nexthop_chk             c_backup_read               a read of a backup's next hop
gbl_group_bucket_chk        c_scan_move                 a bucket moved by the aging scan
gbl_group_bucket_chk        c_scan_cancel               a scan move cancelled by a hit
gbl_group_bucket_chk        c_scan_repair_after_hit     a backup repair written after a hit
gbl_group_control_chk       c_opening_set_aside         a group opening set aside for a command
gbl_group_control_chk       c_remove                    a member remove completed
gbl_group_region_chk        c_op_done                   a region check, set or clear done
gbl_route_reclaim_chk       c_pipelined                 two or more reclaim reads in flight
gbl_route_reclaim_chk       c_release_before_mark       a prune's completion sent before its
                                                        reclaim walk may start
gbl_route_reconvert_chk     c_commit                    an array of full nodes committed back as
                                                        leaves
gbl_route_reconvert_chk     c_bad_word                  a sibling read with bad parity that stops
                                                        a reconversion
gbl_route_survey_chk        c_empty_dropped             an empty sibling dropped from a removal's
                                                        copy
gbl_route_survey_chk        c_leaf_copy                 a removal's array of full nodes copied as
                                                        leaves
gbl_route_node_copy_chk     c_partial_line_write        a line write of a copy that marks neither
                                                        the first nor the last lane of its line
gbl_route_node_copy_chk     c_rmw                       a lone leaf merged into its row by a
                                                        read-modify-write
gbl_route_node_copy_chk     c_scan                      a node passed on a copier's scan stream
==========================  ==========================  ============================================

The cases in the tables above are checked by their directed tests, each of
which fails unless it reached its case (for example, the failover tests check
that results were offered on both sides of the fall, and the drain tests that
lookups were in flight across the write).

Generated prefix tables
-----------------------

The measurement tests load prefix tables made by ``dv/scripts/gen_prefixes.py``
on fixed seeds, and the generated files are kept in ``dv/tests/cases/``. Each
line holds one prefix as VRF, family (0 for IPv4), length, address in hex with
the host bits zero, and forwarding index in hex (``gbl_fwd_t``). The lines are
in random order, and the first line of each file names the seed and the
arguments that made it. Running the script without arguments makes every file
again.

=============================  ====  =========================================
File                           Seed  Contents
=============================  ====  =========================================
prefixes_small.txt             101   16,384 IPv4, 4,096 IPv6 and 2,048 /128
                                     prefixes in 64 VRFs
prefixes_small_extra.txt       101   4,096 further prefixes of the same mix
                                     and blocks, added by the update trace
prefixes_large_v4.txt          201   262,144 IPv4 prefixes in 1,024 VRFs
prefixes_large_v6.txt          202   65,536 IPv6 and 16,384 /128 prefixes in
                                     1,024 VRFs
=============================  ====  =========================================

The largest file is under 6 MB, so the tests read every table from a file and
none is generated inside the testbench. The large update-rate run loads the
first lines of the large files and takes its adds from the lines after them.

Length mix
~~~~~~~~~~

The mix follows the public summaries of the global routing table. In those
reports the /24s are a little under 60 percent of IPv4 prefixes, the /22s and
/23s come next at about 10 percent each, and lengths below /16 and above /24
are rare. For IPv6 the /48s are about half of all prefixes and the /32s are the
next group at about a tenth, followed by /64, /44 and /40. The shares below
are the generator's weights, in percent of each family's prefixes below /65.
The large files hold every length within 0.2 percentage points of its weight,
and the small ones within about one point.

======  =====  ======  =====  ======  =====
IPv4    Share  IPv4    Share  IPv4    Share
======  =====  ======  =====  ======  =====
/8      0.02   /17     0.90   /26     0.35
/9      0.02   /18     1.5    /27     0.30
/10     0.05   /19     2.7    /28     0.30
/11     0.10   /20     4.0    /29     0.35
/12     0.25   /21     4.8    /30     0.50
/13     0.45   /22     10.0   /31     0.10
/14     0.80   /23     9.4    /32     2.0
/15     0.90   /24     58.4
/16     1.5    /25     0.30
======  =====  ======  =====  ======  =====

==========  =====  ==========  =====
IPv6        Share  IPv6        Share
==========  =====  ==========  =====
/32         11.0   /45 to /47  4.1
/33 to /35  1.6    /48         50.5
/36         2.5    /49 to /55  2.4
/37 to /39  1.1    /56         4.0
/40         5.0    /57 to /63  2.4
/41 to /43  1.3    /64         8.6
/44         5.5
==========  =====  ==========  =====

Host routes (/128) are given as a count of their own, a third of the IPv6
lines in the small table and a fifth in the large one.

Clustering
~~~~~~~~~~

Prefixes are placed in blocks, so that populated blocks hold several prefixes
as they do in real tables. Each VRF keeps its own blocks.

* An IPv4 prefix longer than /16 opens a new /16 block with probability 1/8
  and otherwise joins one of the VRF's /16 blocks, chosen uniformly. A prefix
  longer than /20 then opens a new /20 inside that /16 with probability 1/3
  and otherwise joins one of its /20s. The remaining bits are random. New /16
  blocks are unicast (first byte 1 to 223, not 10 or 127).
* An IPv4 prefix of /16 or shorter covers one of the VRF's /16 blocks with
  probability 1/2, and otherwise lies anywhere in unicast space.
* An IPv6 prefix joins one of the VRF's /32 blocks (a new one with probability
  1/10, inside 2000::/3). A prefix longer than /40 joins one of that block's
  /40s (a new one with probability 1/3).
* A /128 joins one of the VRF's /64 subnets (a new one with probability 1/4,
  inside one of the /40 blocks), with a random interface identifier.

In the large IPv4 table this gives 32,215 populated /16s holding on average
7.8 prefixes longer than /16, and 89,619 populated /20s holding on average 2.5
prefixes longer than /20, 63 percent of them two or more. In the large IPv6
table the populated /32s hold 6.2 prefixes and the populated /40s 2.2 on
average.

VRFs and forwarding
~~~~~~~~~~~~~~~~~~~

VRFs 0 to 3 are busy and take 40, 15, 10 and 5 percent of the prefixes. The
other 30 percent fall on the rest of the build's VRFs, with a share that falls
as one over the VRF's rank (VRF 4 first). The forwarding index names a next
hop from 1 to 64 for 55 percent of the prefixes, an underlay group from 1 to 8
for 25 percent and an overlay group 1 or 2 for 12 percent. The other 8 percent
drop or trap with a random code. These are the next hops and groups that the
route tests set up.
