# A lookup in flight across a route commit returns the old or the new longest
# match, on the route unit and the trie walk of the formal build. The add task
# is a bounded check run by hand: it takes far longer than the formal target's
# budget. It sends one route add of any length and index on a fixed key's path
# from empty tables, with up to four lookups of that key at any clocks, and its
# depth of 80 holds the allocator's lists (ready at step 14), the add, which
# completes about 40 clocks after acceptance, its commit and the lookups that
# leave up to 27 clocks after it. The cover task shows a lookup of the key that
# returns the new route.
[tasks]
add
cover

[options]
add: mode bmc
add: depth 80
cover: mode cover
cover: depth 80

[engines]
smtbmc yices

[script]
read_slang -f rtl/gbl_formal.f gbl_route_commit_fv.sv -G CmdLimit=1 -G AddOnly=1 -G FixedKey=1 --top gbl_route_commit_fv
prep -top gbl_route_commit_fv
setundef -zero -params t:$mem_v2
memory_map
flatten
opt -full
opt_clean

[files]
rtl ../rtl
gbl_route_commit_fv.sv
