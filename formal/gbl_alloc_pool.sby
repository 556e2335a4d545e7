[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 32

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_node_alloc_pkg.sv gbl_node_alloc_port.sv gbl_node_alloc_report.sv gbl_node_alloc_pool.sv gbl_alloc_pool_fv.sv --top gbl_alloc_pool_fv
prep -top gbl_alloc_pool_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
../rtl/cfg/formal/gbl_cfg_pkg.sv
../rtl/gbl_pkg.sv
../rtl/gbl_node_alloc_pkg.sv
../rtl/gbl_node_alloc_port.sv
../rtl/gbl_node_alloc_report.sv
../rtl/gbl_node_alloc_pool.sv
gbl_alloc_pool_fv.sv
