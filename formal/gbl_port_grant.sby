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
direct: read_slang -f rtl/gbl_formal.f gbl_port_grant_fv.sv --top gbl_port_grant_fv
early: read_slang -f rtl/gbl_formal.f gbl_port_grant_fv.sv -G RequestEarly=1 --top gbl_port_grant_fv
prep -top gbl_port_grant_fv
flatten
opt -full
opt_clean

[files]
rtl ../rtl
gbl_port_grant_fv.sv
