# Completion bounds of the route engine's commands. The pdr task has its own
# make target outside CI and has not finished. The prove task is k-induction
# without helper assertions, whose step fails from a state no run reaches.
# The cover task grants every request at once.
[tasks]
pdr
prove
cover

[options]
pdr: mode prove
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 60
vcd off

[engines]
pdr: abc pdr
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
pdr: read_slang -f rtl/gbl_formal.f gbl_route_bound_fv.sv --top gbl_route_bound_fv
prove: read_slang -f rtl/gbl_formal.f gbl_route_bound_fv.sv --top gbl_route_bound_fv
cover: read_slang -f rtl/gbl_formal.f gbl_route_bound_fv.sv -G GrantNow=1 --top gbl_route_bound_fv
prep -top gbl_route_bound_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
rtl ../rtl
gbl_route_bound_fv.sv
