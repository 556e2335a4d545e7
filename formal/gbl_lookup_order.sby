# One result per key in order, on gbl_top of the formal build.
#
# The cut keeps the lookup path as built and frees everything that reaches it
# only as data. Every table's read data is free (a cut point on each
# gbl_sram_sp rdata_o), and the maintenance units are black boxes with free
# outputs: initialization, the route unit, the group engine, the scrubber, the
# command dispatcher, the registers, the next-hop share and the long-prefix
# engine. None of them drives a lookup's valid, key id or timing. They reach
# the lookup path through table words, down bits, register fields and
# init_done, which become free inputs, so the proof holds whatever they do.
# The order task also takes the pipeline units as black boxes, because it
# assumes at the FIFO write exactly what the pipe task proves there. The cover
# and reach tasks show a tagged key reaching the FIFO on the real pipeline and
# leaving as a result under the order task's assumptions.

[tasks]
pipe
order
cover
reach

[options]
pipe: mode prove
pipe: depth 2
order: mode prove
order: depth 2
cover: mode cover
cover: depth 50
reach: mode cover
reach: depth 50

[engines]
pipe: smtbmc yices
order: smtbmc bitwuzla
cover: smtbmc yices
reach: smtbmc yices

[script]
pipe: read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_sram_sp.sv gbl_sync.sv gbl_reset_sync.sv gbl_delay.sv gbl_port_arbiter.sv gbl_admit.sv gbl_key_hash.sv gbl_trie_csa_sum.sv gbl_trie_level.sv gbl_trie_stage.sv gbl_trie_walk.sv gbl_result_merge.sv gbl_ecmp_select.sv gbl_nexthop.sv gbl_mem_init.sv gbl_scrubber.sv gbl_cmd_parser.sv gbl_cmd_exec.sv gbl_cmd_cpl.sv gbl_cmd_dispatch.sv gbl_regs.sv gbl_host_hash.sv gbl_host_table.sv gbl_ternary_table.sv gbl_long_prefix_reader.sv gbl_long_prefix_cmd.sv gbl_long_prefix_walk.sv gbl_long_prefix_probe.sv gbl_long_prefix_engine.sv gbl_long_prefix.sv gbl_route_pkg.sv gbl_route_node_copy.sv gbl_route_result_copy.sv gbl_route_walk.sv gbl_route_plan.sv gbl_route_jobs.sv gbl_route_update.sv gbl_route_engine.sv gbl_node_alloc_pkg.sv gbl_node_alloc_port.sv gbl_node_alloc_report.sv gbl_node_alloc_slot.sv gbl_node_alloc_pool.sv gbl_node_alloc.sv gbl_group_divider.sv gbl_group_member_fetch.sv gbl_group_quota.sv gbl_group_quota_map.sv gbl_group_member_port.sv gbl_group_bucket_port.sv gbl_group_activity_port.sv gbl_group_bucket.sv gbl_group_region.sv gbl_group_decode.sv gbl_group_unbalanced.sv gbl_group_aging_tick.sv gbl_group_scan_walk.sv gbl_group_control.sv gbl_group_engine.sv gbl_mnt_share.sv gbl_route_unit.sv gbl_top.sv gbl_lookup_order_fv.sv --top gbl_lookup_order_fv --blackboxed-module gbl_mem_init --blackboxed-module gbl_route_unit --blackboxed-module gbl_group_engine --blackboxed-module gbl_scrubber --blackboxed-module gbl_cmd_dispatch --blackboxed-module gbl_regs --blackboxed-module gbl_mnt_share --blackboxed-module gbl_long_prefix_engine
cover: read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_sram_sp.sv gbl_sync.sv gbl_reset_sync.sv gbl_delay.sv gbl_port_arbiter.sv gbl_admit.sv gbl_key_hash.sv gbl_trie_csa_sum.sv gbl_trie_level.sv gbl_trie_stage.sv gbl_trie_walk.sv gbl_result_merge.sv gbl_ecmp_select.sv gbl_nexthop.sv gbl_mem_init.sv gbl_scrubber.sv gbl_cmd_parser.sv gbl_cmd_exec.sv gbl_cmd_cpl.sv gbl_cmd_dispatch.sv gbl_regs.sv gbl_host_hash.sv gbl_host_table.sv gbl_ternary_table.sv gbl_long_prefix_reader.sv gbl_long_prefix_cmd.sv gbl_long_prefix_walk.sv gbl_long_prefix_probe.sv gbl_long_prefix_engine.sv gbl_long_prefix.sv gbl_route_pkg.sv gbl_route_node_copy.sv gbl_route_result_copy.sv gbl_route_walk.sv gbl_route_plan.sv gbl_route_jobs.sv gbl_route_update.sv gbl_route_engine.sv gbl_node_alloc_pkg.sv gbl_node_alloc_port.sv gbl_node_alloc_report.sv gbl_node_alloc_slot.sv gbl_node_alloc_pool.sv gbl_node_alloc.sv gbl_group_divider.sv gbl_group_member_fetch.sv gbl_group_quota.sv gbl_group_quota_map.sv gbl_group_member_port.sv gbl_group_bucket_port.sv gbl_group_activity_port.sv gbl_group_bucket.sv gbl_group_region.sv gbl_group_decode.sv gbl_group_unbalanced.sv gbl_group_aging_tick.sv gbl_group_scan_walk.sv gbl_group_control.sv gbl_group_engine.sv gbl_mnt_share.sv gbl_route_unit.sv gbl_top.sv gbl_lookup_order_fv.sv --top gbl_lookup_order_fv --blackboxed-module gbl_mem_init --blackboxed-module gbl_route_unit --blackboxed-module gbl_group_engine --blackboxed-module gbl_scrubber --blackboxed-module gbl_cmd_dispatch --blackboxed-module gbl_regs --blackboxed-module gbl_mnt_share --blackboxed-module gbl_long_prefix_engine
order: read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_sram_sp.sv gbl_sync.sv gbl_reset_sync.sv gbl_delay.sv gbl_port_arbiter.sv gbl_admit.sv gbl_key_hash.sv gbl_trie_csa_sum.sv gbl_trie_level.sv gbl_trie_stage.sv gbl_trie_walk.sv gbl_result_merge.sv gbl_ecmp_select.sv gbl_nexthop.sv gbl_mem_init.sv gbl_scrubber.sv gbl_cmd_parser.sv gbl_cmd_exec.sv gbl_cmd_cpl.sv gbl_cmd_dispatch.sv gbl_regs.sv gbl_host_hash.sv gbl_host_table.sv gbl_ternary_table.sv gbl_long_prefix_reader.sv gbl_long_prefix_cmd.sv gbl_long_prefix_walk.sv gbl_long_prefix_probe.sv gbl_long_prefix_engine.sv gbl_long_prefix.sv gbl_route_pkg.sv gbl_route_node_copy.sv gbl_route_result_copy.sv gbl_route_walk.sv gbl_route_plan.sv gbl_route_jobs.sv gbl_route_update.sv gbl_route_engine.sv gbl_node_alloc_pkg.sv gbl_node_alloc_port.sv gbl_node_alloc_report.sv gbl_node_alloc_slot.sv gbl_node_alloc_pool.sv gbl_node_alloc.sv gbl_group_divider.sv gbl_group_member_fetch.sv gbl_group_quota.sv gbl_group_quota_map.sv gbl_group_member_port.sv gbl_group_bucket_port.sv gbl_group_activity_port.sv gbl_group_bucket.sv gbl_group_region.sv gbl_group_decode.sv gbl_group_unbalanced.sv gbl_group_aging_tick.sv gbl_group_scan_walk.sv gbl_group_control.sv gbl_group_engine.sv gbl_mnt_share.sv gbl_route_unit.sv gbl_top.sv gbl_lookup_order_fv.sv -G OrderPart=1 --top gbl_lookup_order_fv --blackboxed-module gbl_mem_init --blackboxed-module gbl_route_unit --blackboxed-module gbl_group_engine --blackboxed-module gbl_scrubber --blackboxed-module gbl_cmd_dispatch --blackboxed-module gbl_regs --blackboxed-module gbl_mnt_share --blackboxed-module gbl_long_prefix_engine --blackboxed-module gbl_key_hash --blackboxed-module gbl_trie_walk --blackboxed-module gbl_result_merge --blackboxed-module gbl_ecmp_select --blackboxed-module gbl_nexthop --blackboxed-module gbl_long_prefix
reach: read_slang gbl_cfg_pkg.sv gbl_pkg.sv gbl_sram_sp.sv gbl_sync.sv gbl_reset_sync.sv gbl_delay.sv gbl_port_arbiter.sv gbl_admit.sv gbl_key_hash.sv gbl_trie_csa_sum.sv gbl_trie_level.sv gbl_trie_stage.sv gbl_trie_walk.sv gbl_result_merge.sv gbl_ecmp_select.sv gbl_nexthop.sv gbl_mem_init.sv gbl_scrubber.sv gbl_cmd_parser.sv gbl_cmd_exec.sv gbl_cmd_cpl.sv gbl_cmd_dispatch.sv gbl_regs.sv gbl_host_hash.sv gbl_host_table.sv gbl_ternary_table.sv gbl_long_prefix_reader.sv gbl_long_prefix_cmd.sv gbl_long_prefix_walk.sv gbl_long_prefix_probe.sv gbl_long_prefix_engine.sv gbl_long_prefix.sv gbl_route_pkg.sv gbl_route_node_copy.sv gbl_route_result_copy.sv gbl_route_walk.sv gbl_route_plan.sv gbl_route_jobs.sv gbl_route_update.sv gbl_route_engine.sv gbl_node_alloc_pkg.sv gbl_node_alloc_port.sv gbl_node_alloc_report.sv gbl_node_alloc_slot.sv gbl_node_alloc_pool.sv gbl_node_alloc.sv gbl_group_divider.sv gbl_group_member_fetch.sv gbl_group_quota.sv gbl_group_quota_map.sv gbl_group_member_port.sv gbl_group_bucket_port.sv gbl_group_activity_port.sv gbl_group_bucket.sv gbl_group_region.sv gbl_group_decode.sv gbl_group_unbalanced.sv gbl_group_aging_tick.sv gbl_group_scan_walk.sv gbl_group_control.sv gbl_group_engine.sv gbl_mnt_share.sv gbl_route_unit.sv gbl_top.sv gbl_lookup_order_fv.sv -G OrderPart=1 --top gbl_lookup_order_fv --blackboxed-module gbl_mem_init --blackboxed-module gbl_route_unit --blackboxed-module gbl_group_engine --blackboxed-module gbl_scrubber --blackboxed-module gbl_cmd_dispatch --blackboxed-module gbl_regs --blackboxed-module gbl_mnt_share --blackboxed-module gbl_long_prefix_engine --blackboxed-module gbl_key_hash --blackboxed-module gbl_trie_walk --blackboxed-module gbl_result_merge --blackboxed-module gbl_ecmp_select --blackboxed-module gbl_nexthop --blackboxed-module gbl_long_prefix
hierarchy -top gbl_lookup_order_fv
cutpoint -blackbox
cutpoint w:*.rdata_o a:src=*gbl_sram_sp.sv* %i
prep -top gbl_lookup_order_fv
flatten
opt -full
opt_clean

[files]
../rtl/cfg/formal/gbl_cfg_pkg.sv
../rtl/gbl_pkg.sv
../rtl/gbl_sram_sp.sv
../rtl/gbl_sync.sv
../rtl/gbl_reset_sync.sv
../rtl/gbl_delay.sv
../rtl/gbl_port_arbiter.sv
../rtl/gbl_admit.sv
../rtl/gbl_key_hash.sv
../rtl/gbl_trie_csa_sum.sv
../rtl/gbl_trie_level.sv
../rtl/gbl_trie_stage.sv
../rtl/gbl_trie_walk.sv
../rtl/gbl_result_merge.sv
../rtl/gbl_ecmp_select.sv
../rtl/gbl_nexthop.sv
../rtl/gbl_mem_init.sv
../rtl/gbl_scrubber.sv
../rtl/gbl_cmd_parser.sv
../rtl/gbl_cmd_exec.sv
../rtl/gbl_cmd_cpl.sv
../rtl/gbl_cmd_dispatch.sv
../rtl/gbl_regs.sv
../rtl/gbl_host_hash.sv
../rtl/gbl_host_table.sv
../rtl/gbl_ternary_table.sv
../rtl/gbl_long_prefix_reader.sv
../rtl/gbl_long_prefix_cmd.sv
../rtl/gbl_long_prefix_walk.sv
../rtl/gbl_long_prefix_probe.sv
../rtl/gbl_long_prefix_engine.sv
../rtl/gbl_long_prefix.sv
../rtl/gbl_route_pkg.sv
../rtl/gbl_route_node_copy.sv
../rtl/gbl_route_result_copy.sv
../rtl/gbl_route_walk.sv
../rtl/gbl_route_plan.sv
../rtl/gbl_route_jobs.sv
../rtl/gbl_route_update.sv
../rtl/gbl_route_engine.sv
../rtl/gbl_node_alloc_pkg.sv
../rtl/gbl_node_alloc_port.sv
../rtl/gbl_node_alloc_report.sv
../rtl/gbl_node_alloc_slot.sv
../rtl/gbl_node_alloc_pool.sv
../rtl/gbl_node_alloc.sv
../rtl/gbl_group_divider.sv
../rtl/gbl_group_member_fetch.sv
../rtl/gbl_group_quota.sv
../rtl/gbl_group_quota_map.sv
../rtl/gbl_group_member_port.sv
../rtl/gbl_group_bucket_port.sv
../rtl/gbl_group_activity_port.sv
../rtl/gbl_group_bucket.sv
../rtl/gbl_group_region.sv
../rtl/gbl_group_decode.sv
../rtl/gbl_group_unbalanced.sv
../rtl/gbl_group_aging_tick.sv
../rtl/gbl_group_scan_walk.sv
../rtl/gbl_group_control.sv
../rtl/gbl_group_engine.sv
../rtl/gbl_mnt_share.sv
../rtl/gbl_route_unit.sv
../rtl/gbl_top.sv
gbl_lookup_order_fv.sv
