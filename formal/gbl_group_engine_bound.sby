[tasks]
remove
add
weight
create
delete
swap
cover
cover_create
cover_delete
cover_swap

[options]
remove: mode prove
remove: depth 2
add: mode prove
add: depth 2
weight: mode prove
weight: depth 2
create: mode prove
create: depth 2
delete: mode prove
delete: depth 2
swap: mode prove
swap: depth 2
cover: mode cover
cover: depth 24
cover: vcd off
cover_create: mode cover
cover_create: depth 45
cover_create: vcd off
cover_delete: mode cover
cover_delete: depth 30
cover_delete: vcd off
cover_swap: mode cover
cover_swap: depth 45
cover_swap: vcd off

[engines]
smtbmc bitwuzla

[script]
remove: read_slang -f rtl/gbl_formal.f gbl_group_engine_bound_fv.sv --top gbl_group_engine_bound_fv
create: read_slang -f rtl/gbl_formal.f gbl_group_engine_bound_fv.sv -G Opcode=32 --top gbl_group_engine_bound_fv
cover_create: read_slang -f rtl/gbl_formal.f gbl_group_engine_bound_fv.sv -G Opcode=32 --top gbl_group_engine_bound_fv
delete: read_slang -f rtl/gbl_formal.f gbl_group_engine_bound_fv.sv -G Opcode=33 --top gbl_group_engine_bound_fv
cover_delete: read_slang -f rtl/gbl_formal.f gbl_group_engine_bound_fv.sv -G Opcode=33 --top gbl_group_engine_bound_fv
swap: read_slang -f rtl/gbl_formal.f gbl_group_engine_bound_fv.sv -G Opcode=38 --top gbl_group_engine_bound_fv
cover_swap: read_slang -f rtl/gbl_formal.f gbl_group_engine_bound_fv.sv -G Opcode=38 --top gbl_group_engine_bound_fv
cover: read_slang -f rtl/gbl_formal.f gbl_group_engine_bound_fv.sv --top gbl_group_engine_bound_fv
add: read_slang -f rtl/gbl_formal.f gbl_group_engine_bound_fv.sv -G Opcode=35 --top gbl_group_engine_bound_fv
weight: read_slang -f rtl/gbl_formal.f gbl_group_engine_bound_fv.sv -G Opcode=37 --top gbl_group_engine_bound_fv
prep -top gbl_group_engine_bound_fv
cutpoint w:u_engine.quota_mem_req w:u_engine.quota_nh_req w:u_engine.map_clear w:u_engine.map_set w:u_engine.map_slot w:u_engine.quota_quiet w:u_engine.quota_done w:u_engine.quota_parity w:u_engine.quota_slot_valid w:u_engine.quota_any_before w:u_engine.quota_any_after w:u_engine.quota_above_count w:u_engine.quota_perr w:u_engine.scan_mem_req w:u_engine.scan_nh_req w:u_engine.scan_map_clear w:u_engine.scan_map_set w:u_engine.scan_map_slot w:u_engine.scan_quota_quiet w:u_engine.scan_quota_done w:u_engine.scan_quota_parity w:u_engine.scan_slot_valid w:u_engine.scan_any_before w:u_engine.scan_any_after w:u_engine.scan_above_count w:u_engine.scan_quota_perr w:u_engine.above_any w:u_engine.bucket_bkt_req w:u_engine.bucket_act_req w:u_engine.bucket_mem_req w:u_engine.bucket_done w:u_engine.bucket_perr
flatten
opt -full
opt_dff -sat
opt_clean

[files]
rtl ../rtl
gbl_group_engine_bound_fv.sv
