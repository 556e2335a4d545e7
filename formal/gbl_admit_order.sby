[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -f rtl/gbl_formal.f gbl_admit_order_fv.sv --top gbl_admit_order_fv
prep -top gbl_admit_order_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
rtl ../rtl
gbl_admit_order_fv.sv
