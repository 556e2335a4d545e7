Memory sizing
=============

The node banks of levels 1 to 10 and the result memory are each served by a
buddy pool. A pool is built zone by zone as the aligned blocks of its units, so
a depth can be any whole number of RAM tiles. The depths below were chosen
when a pool had to hold a power of two of units, and were measured when every
block was rounded up to a power of two. Blocks now take their exact size, and
the depths are to be set again from new loads once the inline leaf format is
in. Node units are half rows and result units are words.

Use is read from the pool usage registers once a load is done and the freed
blocks have left limbo. Headroom in the tables below is the units of a bank
divided by the units in use.

Large build
-----------

Each depth of the large build is the smallest power of two that is at least
1.25 times the units in use after a random-order load of the stated tables.
The quarter above the measured use covers the blocks that copy-on-write holds
while a command runs and the split blocks that a random load order leaves
behind.

The large build's figures come from two runs of ``make measure``.
``top large measure_bits`` loads the 262,144 IPv4 prefixes of
``prefixes_large_v4.txt`` in the file's random order. ``top large
measure_capacity`` loads those together with the 65,536 IPv6 prefixes and the
16,384 host routes of ``prefixes_large_v6.txt``, shuffled, and then looks up
every route. Host routes go to the host table and take no trie memory. Bank 0
is the root table, one row for each VRF and family, and no pool serves it.

======  =======  =======  ==========  ==========  =====  ========
Bank    Rows     Units    Used, IPv4  Used, all   Use    Headroom
======  =======  =======  ==========  ==========  =====  ========
0       2,048    root
1       8,192    16,384   6,050       8,792       54 %   1.86
2       32,768   65,536   24,285      32,607      50 %   2.01
3       65,536   131,072  80,256      102,220     78 %   1.28
4       131,072  262,144  173,156     192,904     74 %   1.36
5       32,768   65,536   15,776      34,929      53 %   1.88
6       32,768   65,536   0           42,823      65 %   1.53
7       65,536   131,072  0           55,685      42 %   2.35
8       65,536   131,072  0           80,386      61 %   1.63
9       16,384   32,768   0           17,963      55 %   1.82
10      8,192    16,384   0           12,738      78 %   1.29
result  262,144  262,144  183,823     248,076     95 %   1.06
======  =======  =======  ==========  ==========  =====  ========

"Used, IPv4" is from ``top large measure_bits`` and "Used, all" from ``top
large measure_capacity``, and use and headroom are taken at the second. The
second run places all 344,064 routes, refuses none, leaks no unit and finds
every route in 344,064 lookups checked against the reference model. Its load
takes 15,338,757 clocks, 44.6 clocks per route, and the run takes 42 minutes
of wall time.

Node rows are 166 bits, so a half row is 83 bits, and result words are 39
bits. The result memory stays at 262,144 words. Free-list links are now as
wide as each pool's unit address, but a result record keeps its two links in a
word's two 18-bit forwarding fields, and the large build's result pointer
(19 bits, counting entries) names no more words either. At the stated load it
is 95 percent used, which leaves less than the quarter that the node banks
keep, so a larger result memory needs a two-word result record and a wider
result pointer first.

``top large measure_bits`` places all 262,144 IPv4 prefixes and refuses none.
They take 299,523 half rows of 83 bits and 183,823 result words of 39 bits,
which is 122.2 bits per prefix against the target of at most 96. The 1,024 root
rows in use add 0.65 bits per prefix. The figure counts memory in use, so the
depths do not change it. The load takes 12,166,576 clocks, 46.4 clocks per
route, and 31 minutes of wall time on a shared machine.

The banks and the result memory of levels 1 to 10 provide 86,376,448 bits,
329.5 bits per IPv4 prefix of the 256K load or 263.6 bits per trie prefix of
the stated IPv4 and IPv6 load. The root table adds 339,968 bits.

Small build
-----------

The small build's figures come from ``top small measure_capacity`` in ``make
measure``, which loads the 16,384 IPv4, 4,096 IPv6 and 2,048 host routes of
``prefixes_small.txt`` in random order, refuses none and finds every route.
Its depths were set earlier from the same load, as the architecture document
describes, and this run shows the same use. Node rows are 160 bits and result
words 39 bits.

======  =======  ===========  ===========  =====  ========
Bank    Rows     Units        Units used   Use    Headroom
======  =======  ===========  ===========  =====  ========
0       128      root
1       1,024    2,048        640          31 %   3.20
2       4,096    8,192        4,512        55 %   1.82
3       8,192    16,384       6,417        39 %   2.55
4       8,192    16,384       11,487       70 %   1.43
5       2,048    4,096        2,245        55 %   1.82
6       2,048    4,096        2,730        67 %   1.50
7       4,096    8,192        3,597        44 %   2.28
8       4,096    8,192        5,009        61 %   1.64
9       1,024    2,048        1,175        57 %   1.74
10      1,024    2,048        855          42 %   2.40
result  32,768   32,768       15,578       48 %   2.10
======  =======  ===========  ===========  =====  ========
