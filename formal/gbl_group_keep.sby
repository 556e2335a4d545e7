[tasks]
bmc
keep
scan
aging
cover

[options]
bmc: mode bmc
bmc: depth 16
keep: mode prove
keep: depth 2
scan: mode bmc
scan: depth 20
aging: mode prove
aging: depth 2
cover: mode cover
cover: depth 20

[engines]
bmc: smtbmc bitwuzla
keep: smtbmc bitwuzla
scan: smtbmc --keep-going bitwuzla
aging: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc: read_slang -f rtl/gbl_formal.f gbl_group_keep_fv.sv --top gbl_group_keep_fv
cover: read_slang -f rtl/gbl_formal.f gbl_group_keep_fv.sv --top gbl_group_keep_fv
keep: read_slang -f rtl/gbl_formal.f gbl_group_keep_fv.sv -G MemberOnly=1 --top gbl_group_keep_fv
scan: read_slang -f rtl/gbl_formal.f gbl_group_keep_fv.sv -G ScanOnly=1 --top gbl_group_keep_fv
aging: read_slang -f rtl/gbl_formal.f gbl_group_keep_fv.sv -G ScanOnly=1 --top gbl_group_keep_fv
prep -top gbl_group_keep_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
rtl ../rtl
gbl_group_keep_fv.sv
