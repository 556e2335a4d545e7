[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/gbl_formal.f gbl_cmd_bound_fv.sv --top gbl_cmd_bound_fv
prep -top gbl_cmd_bound_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
rtl ../rtl
gbl_cmd_bound_fv.sv
