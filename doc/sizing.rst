Memory sizing
=============

The node banks of levels 1 to 10 and the result memory are each served by a
buddy pool, built zone by zone, so a depth can be any whole number of RAM
tiles. Node units are half rows and result units are words. We read the use of
each pool from its usage registers once a load is done and the freed blocks
have left limbo. Headroom in the tables below is the units of a bank divided by
the largest of its measured uses.

Each depth is at least 1.25 times the larger use of the two loads of its
build, and in the small build also of its use under churn, rounded up to whole tiles of the RAM wrapper (2,048 rows). The quarter
above the measured use covers the blocks that copy-on-write holds while a
command runs, the split blocks that a random load order leaves behind and the
result pool's reserve. A bank that needs less than one tile still takes a whole
2,048-row macro, so it gets the whole tile. Bank 0 is the root table, one row
for each VRF and family, which no pool serves and whose depth we kept.

The result pointer and the node pointer keep their widths. The smaller result
memories need fewer address bits, but a narrower result pointer makes the leaf
narrower, and the small build's leaf holds its three inline prefixes with no
bit to spare. The node rows also stay within the same five macro columns.

Large build
-----------

``top large measure_bits`` loads the 262,144 IPv4 prefixes of
``prefixes_large_v4.txt`` in the file's random order. ``top large
measure_capacity`` loads those together with the 65,536 IPv6 prefixes and the
16,384 host routes of ``prefixes_large_v6.txt``, shuffled, and then looks up
every route. Host routes go to the host table and take no trie memory. We ran
both of ``make measure`` on commit 385a740 at the earlier depths. Neither
refused an add, and a pool's use does not depend on its depth while nothing is
refused. "Used, IPv4" is from ``top large measure_bits`` and "Used, all" from
``top large measure_capacity``, and use is taken at the second.

======  =======  =======  ==========  ==========  =====  ========
Bank    Rows     Units    Used, IPv4  Used, all   Use    Headroom
======  =======  =======  ==========  ==========  =====  ========
0       2,048    root
1       6,144    12,288   5,454       8,196       67 %   1.50
2       20,480   40,960   21,921      29,651      72 %   1.38
3       61,440   122,880  76,481      96,589      79 %   1.27
4       100,352  200,704  137,939     157,535     78 %   1.27
5       18,432   36,864   10,153      29,306      79 %   1.26
6       24,576   49,152   0           38,855      79 %   1.27
7       32,768   65,536   0           52,165      80 %   1.26
8       45,056   90,112   0           69,382      77 %   1.30
9       12,288   24,576   0           17,963      73 %   1.37
10      6,144    12,288   0           7,076       58 %   1.74
result  71,680   71,680   55,807      55,814      78 %   1.28
======  =======  =======  ==========  ==========  =====  ========

``top large measure_capacity`` placed all 344,064 routes, refused none, leaked
no unit and found every route in 344,064 lookups checked against the model.
Its load took 17,455,771 clocks, 50.7 clocks per route, and the run 57 minutes
of wall time on a loaded machine. The inline prefix parts cut the result
memory's use from 248,076 words to 55,814, so it shrinks from 262,144 words
to 71,680.

We replayed the allocation traces of both runs under the design's placement
rules at the new depths (``dv/scripts/alloc_replay.py``, rule of four zones of
a quarter each). Neither refuses a request. At the new depths, on commit
8fe52f1, ``top large measure_bits`` places all 262,144 prefixes with the same
use in every pool, and the replay of its own trace hands out all 200,341
blocks at the bases the design gave them. ``top large
measure_capacity`` places all 344,064 routes at the new depths with the same
use, refuses none, leaks no unit and finds every route, in 17,451,776 clocks
of load.

Bits per prefix
---------------

``top large measure_bits`` places all 262,144 IPv4 prefixes and refuses none.
They take 251,948 half rows of 83 bits and 55,807 result words of 39 bits,
which is 88.1 bits per prefix against the target of at most 96. The 1,024 root
rows in use add 0.65 bits per prefix. The load takes 13,434,408 clocks, 51.2
clocks per route, and the run took 46 minutes. This figure counts memory in
use, so the depths do not change it.

The provisioned figure counts every bit of the large build's banks and result
memory. Rows are 166 bits and result words 39 bits.

===========================================  ===========  ===========  ===========
Memory                                       Bits         Per stated   Per IPv4
                                                          prefix       prefix
===========================================  ===========  ===========  ===========
in use after the 256K IPv4 load              23,088,157   n/a          88.1
banks of levels 1 to 10 and result memory    57,190,400   174.5        218.2
the same with the root table                 57,530,368   175.6        219.5
earlier depths, banks and result memory      86,376,448   263.6        329.5
===========================================  ===========  ===========  ===========

A stated prefix is one of the 262,144 IPv4 and 65,536 IPv6 prefixes that the
large build is sized for, and the IPv4 column divides the same bits by the
262,144 IPv4 prefixes alone. The target is met by the memory in use. The
provisioned memory per IPv4 prefix is more than twice the target, because the
banks also hold the IPv6 table and keep a quarter of headroom. In macros the
node banks of levels 1 to 10 hold eight rows a line in the 256-row macros of
34 bits, five columns and 170 bits a row, so a tile of 256 lines holds 2,048
rows and the banks take 6,400 macros, where five columns of the 2,048-row
macros, 195 bits a row, took 800. The root table keeps five 2,048-row macros.
The result memory holds eight words a row, one macro column for each, so its
71,680 words take five tile rows of eight macros, 40 where one word a row took
35. The tiles then hold 59,299,840 bits with the root table (67,491,840 with
the node banks in 2,048-row macros). The small build's node banks take 720
of the 256-row macros where they took 90 of the larger ones, and its result
memory takes one tile row of eight macros, of whose 2,048 rows its 6,144
words use 768.

Small build
-----------

The small build's figures come from ``top small measure_bits``, which loads
the 16,384 IPv4 prefixes of ``prefixes_small.txt`` in random order, and ``top
small measure_capacity``, which loads its 16,384 IPv4, 4,096 IPv6 and 2,048
host routes in random order and looks up every route. We ran both at the
earlier depths on commit 385a740 and again at the depths below on commit
94a00ee. Each pool's use was the same in both, and the second runs placed
every route, refused none, leaked nothing and found every route. The IPv4 load
takes 91.3 bits per prefix. Node rows are 160 bits and result words 39 bits.

======  =======  =======  ==========  ==========  =======  =====  ========
Bank    Rows     Units    Used, IPv4  Used, all   Churn    Use    Headroom
======  =======  =======  ==========  ==========  =======  =====  ========
0       128      root
1       2,048    4,096    398         604         678      17 %   6.04
2       4,096    8,192    3,182       4,212       6,077    74 %   1.35
3       6,144    12,288   4,549       5,817       9,010    73 %   1.36
4       8,192    16,384   8,258       9,532       11,611   71 %   1.41
5       2,048    4,096    630         1,874       2,483    61 %   1.65
6       2,048    4,096    0           2,482       3,156    77 %   1.30
7       4,096    8,192    0           3,363       3,916    48 %   2.09
8       4,096    8,192    0           4,334       4,339    53 %   1.89
9       2,048    4,096    0           1,175       1,217    30 %   3.37
10      2,048    4,096    0           467         491      12 %   8.34
result  6,144    6,144    3,460       3,460       2,598    56 %   1.78
======  =======  =======  ==========  ==========  =======  =====  ========

Banks 1, 9 and 10 need less than one tile, so most of their headroom is the
rounding to a whole tile. The IPv6 routes of this load take no result word, so
the result memory's use is that of the IPv4 load.

The small build also takes its use under churn into account. ``top small
route_churn_full`` (``make test-long``) loads the whole stated table, 16,384
IPv4, 4,096 IPv6 and 2,048 host routes, and then runs ten rounds that each
delete a random quarter and add a fresh quarter with lookups at full rate.
Once the spare routes of the generated file run out, the fresh routes are
loaded routes moved to a nearby VRF, so they share fewer nodes than the
generated table. The "Churn" column is the largest use read at the end of a
round. At the depths sized from the two loads alone (banks 3 and 4 at 4,096
and 6,144 rows), bank 3 filled in the first round and every round refused
adds. Banks 3 and 4 now take 6,144 and 8,192 rows, 1.25 times their churn use
rounded up to whole tiles, and with them the run refused no add or delete and
leaked nothing (commit 6952776 with these depths). Every other bank already had a quarter
of headroom over its churn use. The large build has not been run under churn,
so its depths come from its two loads only.
