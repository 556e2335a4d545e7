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
read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_admit.sv gbl_admit_order_fv.sv --top gbl_admit_order_fv
prep -top gbl_admit_order_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
../rtl/cfg/formal/gbl_cfg_pkg.sv
../rtl/gbl_pkg.sv
../rtl/gbl_admit.sv
gbl_admit_order_fv.sv
