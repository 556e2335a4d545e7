[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
prove: vcd off
cover: mode cover
cover: depth 50
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -f rtl/gbl_formal.f gbl_long_prefix_bound_fv.sv --top gbl_long_prefix_bound_fv
cover: read_slang -f rtl/gbl_formal.f gbl_long_prefix_bound_fv.sv -G GrantNow=1 --top gbl_long_prefix_bound_fv
prep -top gbl_long_prefix_bound_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
rtl ../rtl
gbl_long_prefix_bound_fv.sv
