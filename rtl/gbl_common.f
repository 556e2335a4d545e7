rtl/gbl_pkg.sv
rtl/gbl_sram_sp.sv
rtl/gbl_sync.sv
rtl/gbl_reset_sync.sv
rtl/gbl_delay.sv
rtl/gbl_port_arbiter.sv
rtl/gbl_admit.sv
rtl/gbl_key_hash.sv
rtl/gbl_trie_csa_sum.sv
rtl/gbl_trie_level.sv
rtl/gbl_trie_stage.sv
rtl/gbl_trie_walk.sv
rtl/gbl_result_merge.sv
rtl/gbl_ecmp_select.sv
rtl/gbl_nexthop.sv
rtl/gbl_mem_init.sv
rtl/gbl_scrubber.sv
rtl/gbl_cmd_parser.sv
rtl/gbl_cmd_exec.sv
rtl/gbl_cmd_cpl.sv
rtl/gbl_cmd_dispatch.sv
rtl/gbl_regs.sv
rtl/gbl_host_hash.sv
rtl/gbl_host_table.sv
rtl/gbl_ternary_table.sv
rtl/gbl_long_prefix_reader.sv
rtl/gbl_long_prefix_cmd.sv
rtl/gbl_long_prefix_walk.sv
rtl/gbl_long_prefix_probe.sv
rtl/gbl_long_prefix_engine.sv
rtl/gbl_long_prefix.sv
rtl/gbl_route_pkg.sv
rtl/gbl_route_node_copy.sv
rtl/gbl_route_result_copy.sv
rtl/gbl_route_walk.sv
rtl/gbl_route_plan.sv
rtl/gbl_route_jobs.sv
rtl/gbl_route_update.sv
rtl/gbl_route_engine.sv
rtl/gbl_node_alloc_pkg.sv
rtl/gbl_node_alloc_port.sv
rtl/gbl_node_alloc_report.sv
rtl/gbl_node_alloc_slot.sv
rtl/gbl_node_alloc_lists.sv
rtl/gbl_node_alloc_build.sv
rtl/gbl_node_alloc_pool.sv
rtl/gbl_node_alloc.sv
rtl/gbl_route_reclaim.sv
rtl/gbl_route_survey.sv
rtl/gbl_route_reconvert.sv
rtl/gbl_group_divider.sv
rtl/gbl_group_member_fetch.sv
rtl/gbl_group_quota.sv
rtl/gbl_group_quota_map.sv
rtl/gbl_group_member_port.sv
rtl/gbl_group_bucket_port.sv
rtl/gbl_group_activity_port.sv
rtl/gbl_group_bucket.sv
rtl/gbl_group_region.sv
rtl/gbl_group_decode.sv
rtl/gbl_group_unbalanced.sv
rtl/gbl_group_scan_walk.sv
rtl/gbl_group_aging_tick.sv
rtl/gbl_group_control.sv
rtl/gbl_group_engine.sv
rtl/gbl_mnt_share.sv
rtl/gbl_route_unit.sv
rtl/gbl_top.sv
