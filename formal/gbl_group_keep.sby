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
bmc: read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_group_quota_map.sv gbl_group_member_port.sv gbl_group_bucket_port.sv gbl_group_activity_port.sv gbl_group_bucket.sv gbl_group_keep_fv.sv --top gbl_group_keep_fv
cover: read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_group_quota_map.sv gbl_group_member_port.sv gbl_group_bucket_port.sv gbl_group_activity_port.sv gbl_group_bucket.sv gbl_group_keep_fv.sv --top gbl_group_keep_fv
keep: read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_group_quota_map.sv gbl_group_member_port.sv gbl_group_bucket_port.sv gbl_group_activity_port.sv gbl_group_bucket.sv gbl_group_keep_fv.sv -G MemberOnly=1 --top gbl_group_keep_fv
scan: read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_group_quota_map.sv gbl_group_member_port.sv gbl_group_bucket_port.sv gbl_group_activity_port.sv gbl_group_bucket.sv gbl_group_keep_fv.sv -G ScanOnly=1 --top gbl_group_keep_fv
aging: read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_group_quota_map.sv gbl_group_member_port.sv gbl_group_bucket_port.sv gbl_group_activity_port.sv gbl_group_bucket.sv gbl_group_keep_fv.sv -G ScanOnly=1 --top gbl_group_keep_fv
prep -top gbl_group_keep_fv
flatten
opt -full
opt_dff -sat
opt_clean

[files]
../rtl/cfg/formal/gbl_cfg_pkg.sv
../rtl/gbl_pkg.sv
../rtl/gbl_group_quota_map.sv
../rtl/gbl_group_member_port.sv
../rtl/gbl_group_bucket_port.sv
../rtl/gbl_group_activity_port.sv
../rtl/gbl_group_bucket.sv
gbl_group_keep_fv.sv
