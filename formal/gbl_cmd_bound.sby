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
read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_cmd_parser.sv gbl_cmd_exec.sv gbl_cmd_cpl.sv gbl_cmd_dispatch.sv gbl_cmd_bound_fv.sv --top gbl_cmd_bound_fv
prep -top gbl_cmd_bound_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
../rtl/cfg/formal/gbl_cfg_pkg.sv
../rtl/gbl_pkg.sv
../rtl/gbl_cmd_parser.sv
../rtl/gbl_cmd_exec.sv
../rtl/gbl_cmd_cpl.sv
../rtl/gbl_cmd_dispatch.sv
gbl_cmd_bound_fv.sv
