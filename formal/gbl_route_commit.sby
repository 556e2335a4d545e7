# A lookup in flight across a route commit returns the old or the new longest
# match, on the route engine and the trie walk of the formal build, with the
# model allocator of the harness. The add task is a bounded check run by hand,
# because it takes far longer than the formal target's budget. It sends one
# route add of any length and forwarding index on a fixed key's path into empty
# tables, with up to four lookups of that key at any clocks. The cover task
# reaches the add done (completed, drain mark passed) at step 33 when it is
# accepted at its earliest clock, so the depth of 66 holds the add, its commit
# and every lookup that starts by then, 27 clocks each. The cover task also
# reaches, at step 55, a lookup that started before the add was done and
# returns the new route.
[tasks]
add
cover

[options]
add: mode bmc
add: depth 66
cover: mode cover
cover: depth 66

[engines]
smtbmc yices

[script]
read_slang -f rtl/gbl_formal.f gbl_route_commit_fv.sv -G CmdLimit=1 -G AddOnly=1 -G FixedKey=1 -G AbstractAlloc=1 --top gbl_route_commit_fv
prep -top gbl_route_commit_fv
setundef -zero -params t:$mem_v2
memory_map
flatten
opt -full
opt_clean

[files]
rtl ../rtl
gbl_route_commit_fv.sv
