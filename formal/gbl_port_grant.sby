[tasks]
prove direct
prove_early early prove
cover direct
cover_early early cover

[options]
prove: mode prove
cover: mode cover
cover: depth 100

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
direct: read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_port_arbiter.sv gbl_mnt_share.sv gbl_port_grant_fv.sv --top gbl_port_grant_fv
early: read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_port_arbiter.sv gbl_mnt_share.sv gbl_port_grant_fv.sv -G RequestEarly=1 --top gbl_port_grant_fv
prep -top gbl_port_grant_fv
flatten
opt -full
opt_clean

[files]
../rtl/cfg/formal/gbl_cfg_pkg.sv
../rtl/gbl_pkg.sv
../rtl/gbl_port_arbiter.sv
../rtl/gbl_mnt_share.sv
gbl_port_grant_fv.sv
