Memory sizing
=============

The node banks of levels 1 to 10 and the result memory are each served by a
buddy pool, built zone by zone, so a depth can be any whole number of RAM
tiles. Node units are half rows and result units are words. The use of each
pool is read from its usage registers once a load is done and the freed blocks
have left limbo. Headroom in the tables below is the units of a bank divided by
the largest of its measured uses.

Each depth is at least 1.25 times the larger use of the two loads of its
build, and in the small build also of its use under churn. The quarter above
the measured use covers the blocks that copy-on-write holds while a command
runs, the split blocks that a random load order leaves behind and the result
pool's reserve. A node bank is rounded up to whole tiles of 2,048 rows. Its
rows sit eight to a line in macros of 256 rows by 34 bits, five macros to a
row, so a tile is 256 lines held in a tile row of 40 macros. A bank that needs
less than one tile still gets a whole tile, because its 40 macros hold 256
lines in any case. The result memory is rounded up to a multiple of 2,048
words. It holds eight words a row in macros of 2,048 rows by 39 bits, one
macro column for each word, so a tile row of eight macros holds 16,384 words
and the words past the depth in the last tile row are not used. Bank 0 is the
root table, one row for each VRF and family in five 2,048-row macros. No pool
serves it, and its depth follows the VRF count.

The node and result pointers are wider than the depths need. A narrower result
pointer would make the leaf narrower, and the small build's leaf holds its
three inline prefixes with no bit to spare. With these widths a node row fits
in five macro columns.

Every measurement below was taken on a commit that predates the result
memory's rows of eight words and the node banks' lines of eight rows, and none
has been repeated on the current tree. Rows and lines change where a pool's
units sit in the macros, not the pools or their placement rules, so the use is
expected to be the same. Load clocks may differ.

Large build
-----------

``top large measure_bits`` loads the 262,144 IPv4 prefixes of
``prefixes_large_v4.txt`` in the file's random order. ``top large
measure_capacity`` loads those together with the 65,536 IPv6 prefixes and the
16,384 host routes of ``prefixes_large_v6.txt``, shuffled, and then looks up
every route. Host routes go to the host table and take no trie memory. Both
ran at the depths below on commit 8fe52f1 (``make measure``), and neither
refused an add. "Used, IPv4" is from ``top large measure_bits`` and "Used,
all" from ``top large measure_capacity``, and use is taken at the second.
"Macros" counts the 256-row macros of a node bank and the 2,048-row macros of
the root table and the result memory.

======  =======  =======  ==========  ==========  =====  ========  ======
Bank    Rows     Units    Used, IPv4  Used, all   Use    Headroom  Macros
======  =======  =======  ==========  ==========  =====  ========  ======
0       2,048    root                                              5
1       6,144    12,288   5,454       8,196       67 %   1.50      120
2       20,480   40,960   21,921      29,651      72 %   1.38      400
3       61,440   122,880  76,481      96,589      79 %   1.27      1,200
4       100,352  200,704  137,939     157,535     78 %   1.27      1,960
5       18,432   36,864   10,153      29,306      79 %   1.26      360
6       24,576   49,152   0           38,855      79 %   1.27      480
7       32,768   65,536   0           52,165      80 %   1.26      640
8       45,056   90,112   0           69,382      77 %   1.30      880
9       12,288   24,576   0           17,963      73 %   1.37      240
10      6,144    12,288   0           7,076       58 %   1.74      120
result  71,680   71,680   55,807      55,814      78 %   1.28      40
======  =======  =======  ==========  ==========  =====  ========  ======

``top large measure_capacity`` placed all 344,064 routes, refused none, leaked
no unit and found every route in 344,064 lookups checked against the model.
Its load took 17,451,776 clocks, 50.7 clocks per route. The replay of the
``top large measure_bits`` trace under the design's placement rules (``make
alloc-replay``, four zones of a quarter each) hands out all 200,341 blocks at
the bases the design gave them. A replay at these depths of the ``top large
measure_capacity`` trace of commit 385a740 refuses no request.

The large build's depths come from its two loads only, because its whole
stated table has not been run under churn. ``large route_churn`` in ``make
test-long`` churns 10,752 of its routes in four rounds.

Small build
-----------

``top small measure_bits`` loads the 16,384 IPv4 prefixes of
``prefixes_small.txt`` in random order, and ``top small measure_capacity``
loads its 16,384 IPv4, 4,096 IPv6 and 2,048 host routes in random order and
looks up every route. Both ran on commit 94a00ee (``make measure``), where
banks 3 and 4 were shallower than below. A pool's use does not depend on its
depth while nothing is refused, and both runs placed every route, refused
none, leaked nothing and found every route. Node rows are 160 bits and result
words 39 bits.

======  =======  =======  ==========  ==========  =======  =====  ========  ======
Bank    Rows     Units    Used, IPv4  Used, all   Churn    Use    Headroom  Macros
======  =======  =======  ==========  ==========  =======  =====  ========  ======
0       128      root                                                       5
1       2,048    4,096    398         604         678      17 %   6.04      40
2       4,096    8,192    3,182       4,212       6,077    74 %   1.35      80
3       6,144    12,288   4,549       5,817       9,010    73 %   1.36      120
4       8,192    16,384   8,258       9,532       11,611   71 %   1.41      160
5       2,048    4,096    630         1,874       2,483    61 %   1.65      40
6       2,048    4,096    0           2,482       3,156    77 %   1.30      40
7       4,096    8,192    0           3,363       3,916    48 %   2.09      80
8       4,096    8,192    0           4,334       4,339    53 %   1.89      80
9       2,048    4,096    0           1,175       1,217    30 %   3.37      40
10      2,048    4,096    0           467         491      12 %   8.34      40
result  6,144    6,144    3,460       3,460       2,598    56 %   1.78      8
======  =======  =======  ==========  ==========  =======  =====  ========  ======

Banks 1, 5, 6, 9 and 10 need less than one tile, so most of their headroom is the
rounding to a whole tile. The IPv6 routes of this load take no result word, so
the result memory's use is that of the IPv4 load. The root table needs only 128
rows, and it still takes five 2,048-row macros.

``top small route_churn_full`` (``make test-long``) loads the whole stated
table, 16,384 IPv4, 4,096 IPv6 and 2,048 host routes, and then runs ten rounds
that each delete a random quarter and add a fresh quarter with lookups at full
rate. Once the spare routes of the generated file run out, the fresh routes
are loaded routes moved to a nearby VRF, so they share fewer nodes than the
generated table. The "Churn" column is the largest use read at the end of a
round. The run on commit 6952776, with banks 3 and 4 set by hand to the depths
above, which 2e3d61d made the default, refused no add or delete and
leaked nothing. The churn use sets the
depths of banks 3 and 4, because depths from their loads alone would leave
them less than a quarter above it, and bank 3 below it. Every other bank's
depth from its loads already leaves a quarter above its churn use.

Macros
------

===============================  ==========  ======  =====
Memory                           Macro       Large   Small
===============================  ==========  ======  =====
node banks of levels 1 to 10     256 x 34    6,400   720
root table                       2,048 x 39  5       5
result memory                    2,048 x 39  40      8
===============================  ==========  ======  =====

A trie walk takes the macros of its node banks and root table, 6,405 in the
large build and 725 in the small. These counts follow from the depths and the
RAM wrapper's tiling.

Bits per prefix
---------------

``top large measure_bits`` places all 262,144 IPv4 prefixes and refuses none.
They take 251,948 half rows of 83 bits and 55,807 result words of 39 bits,
which is 88.1 bits per prefix against the target of at most 96. The 1,024 root
rows in use add 0.65 bits per prefix. The clocks of this load were recorded
on commit 385a740, with deeper banks and result memory, at 13,434,408 (51.2
clocks per route). ``top small measure_bits`` places all 16,384 prefixes of
the small build in 17,017 half rows of 80 bits and 3,460 words, which is 91.3
bits per prefix. These figures count memory in use, so the depths do not
change them.

The provisioned memory is counted in two ways, both computed from the depths
and widths of the configuration packages rather than measured. Table words
are the rows of each table times its row width (166 bits in the large build,
160 in the small) and the result words times 39 bits. Macro bits are the bits
of every macro that holds those tables, 8,704 in a 256-row macro and 79,872 in
a 2,048-row macro. They add the bits that a row leaves empty in its five
macros (4 or 10 in a node bank, 29 or 35 in the root table), the 10,240 words
of the result memory's last tile row that lie past its depth in either build,
and the 1,920 rows of each root macro that the small build's root table does
not use.

=============================================  ==========  ==========  ========
Large build                                    Bits        Per stated  Per IPv4
                                                           prefix      prefix
=============================================  ==========  ==========  ========
in use after the IPv4 load                     23,088,157  n/a         88.1
table words, levels 1 to 10 and result memory  57,190,400  174.5       218.2
the same with the root table                   57,530,368  175.6       219.5
macro bits, levels 1 to 10 and result memory   58,900,480  179.8       224.7
the same with the root table                   59,299,840  181.0       226.2
=============================================  ==========  ==========  ========

=============================================  ==========  ==========  ========
Small build                                    Bits        Per stated  Per IPv4
                                                           prefix      prefix
=============================================  ==========  ==========  ========
in use after the IPv4 load                     1,496,300   n/a         91.3
table words, levels 1 to 10 and result memory  6,137,856   299.7       374.6
the same with the root table                   6,158,336   300.7       375.9
macro bits, levels 1 to 10 and result memory   6,905,856   337.2       421.5
the same with the root table                   7,305,216   356.7       445.9
=============================================  ==========  ==========  ========

A stated prefix is one of the IPv4 and IPv6 prefixes that a build is sized for
(262,144 and 65,536 in the large build, 16,384 and 4,096 in the small), and
the IPv4 column divides the same bits by the IPv4 prefixes alone. The target
is met by the memory in use. The provisioned memory per IPv4 prefix is more
than twice the target, because the banks also hold the IPv6 table and keep a
quarter of headroom. The small build's figures are higher still, because its
banks that need less than one tile, its five root macros and the unused rows
of its result macros weigh more against its smaller tables.
