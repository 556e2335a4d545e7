[tasks]
prove
paused
zero
cover

[options]
prove: mode prove
prove: depth 2
paused: mode prove
paused: depth 2
zero: mode prove
zero: depth 2
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -f rtl/gbl_formal.f gbl_group_quota_bound_fv.sv --top gbl_group_quota_bound_fv
zero: read_slang -f rtl/gbl_formal.f gbl_group_quota_bound_fv.sv -G ZeroLimit=1 --top gbl_group_quota_bound_fv
cover: read_slang -f rtl/gbl_formal.f gbl_group_quota_bound_fv.sv --top gbl_group_quota_bound_fv
paused: read_slang -f rtl/gbl_formal.f gbl_group_quota_bound_fv.sv -G Paused=1 --top gbl_group_quota_bound_fv
prep -top gbl_group_quota_bound_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
rtl ../rtl
gbl_group_quota_bound_fv.sv
