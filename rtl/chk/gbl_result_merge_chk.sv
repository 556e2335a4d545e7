// Assertions for gbl_result_merge

// Waived: disable iff reads the asynchronous reset inside clocked properties,
// and lint reports that as a reset used both ways. Assertions build no logic.
/* verilator lint_off SYNCASYNCNET */
module gbl_result_merge_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       walk_valid_i,
    input logic                       walk_bad_vrf_i,
    input logic                       walk_perr_i,
    input logic                       walk_hit_i,
    input logic                       walk_inline_i,
    input logic        [LenWidth-1:0] walk_len_i,
    input gbl_fwd_t                   walk_fwd_i,
    input logic                       lp_perr_i,
    input logic                       lp_host_hit_i,
    input logic                       lp_ternary_hit_i,
    input gbl_lk_ctx_t                ctx_i,
    input logic        [ MntReqs-1:0] result_mnt_gnt_o,
    input gbl_perr_t                  perr_o,
    input logic                       ctx_valid_o,
    input gbl_lk_ctx_t                ctx_o,
    input logic                       walk_arb_req_c35
);

  localparam int unsigned MergeClocks = ClkMergeOut - ClkWalkOut;

  logic [MergeClocks-1:0] valid_history_q;
  logic [MergeClocks-1:0] read_history_q;
  logic                   forward_c35;
  logic                   inline_used_c35;

  assign forward_c35 = ctx_i.action == ActForward;
  assign inline_used_c35 = walk_valid_i && forward_c35 && !walk_bad_vrf_i && !walk_perr_i &&
      !lp_perr_i && !lp_host_hit_i && !lp_ternary_hit_i && walk_inline_i;

  // Lookups and result reads by age, bit 0 being the previous clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_history_q <= '0;
      read_history_q  <= '0;
    end else begin
      valid_history_q <= {valid_history_q[MergeClocks-2:0], walk_valid_i};
      read_history_q  <= {read_history_q[MergeClocks-2:0], walk_arb_req_c35};
    end
  end

  // Known outputs
  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {ctx_valid_o, perr_o.valid, result_mnt_gnt_o}
  ))
  else $error("ctx_valid_o, perr_o.valid or a result grant is unknown");

  // Fixed latency, one context per lookup
  a_ctx_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_o == valid_history_q[MergeClocks-1])
  else $error("ctx_valid_o not exactly MergeClocks clocks after walk_valid_i");

  a_ctx_identity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_valid_o |-> (ctx_o.key_id == $past(
      ctx_i.key_id, MergeClocks
  )) && (ctx_o.hash == $past(
      ctx_i.hash, MergeClocks
  )))
  else $error("key_id or hash changed in the merge");

  // Result memory port
  a_read_needs_trie :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_arb_req_c35 |-> walk_valid_i && forward_c35 && walk_hit_i)
  else $error("result read without a trie hit on a forwarded lookup");

  a_no_read_when_inline :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_inline_i |-> !walk_arb_req_c35)
  else $error("result read for an inline trie hit");

  a_no_read_when_trapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_valid_i && !forward_c35 |-> !walk_arb_req_c35)
  else $error("result read for a lookup that is already trapped");

  a_no_read_when_outranked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_valid_i && (walk_bad_vrf_i || walk_perr_i || lp_perr_i ||
                       lp_host_hit_i || lp_ternary_hit_i) |-> !walk_arb_req_c35)
  else $error("result read although the trie's match is not used");

  // The read is asked a clock ahead of its access, where the grant shows
  a_result_port_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_arb_req_c35 |=> result_mnt_gnt_o == '0)
  else $error("maintenance granted in a lookup's result read clock");

  a_result_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(result_mnt_gnt_o))
  else $error("more than one result table grant");

  // Outcome
  a_trap_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_valid_o && $past(
      walk_valid_i && !forward_c35, MergeClocks
  ) |-> ctx_o == $past(
      ctx_i, MergeClocks
  ))
  else $error("an earlier trap was changed by the merge");

  a_bad_vrf_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_valid_o && $past(
      walk_valid_i && forward_c35 && walk_bad_vrf_i, MergeClocks
  ) |-> (ctx_o.action == ActTrap) && (ctx_o.reason == RsnBadVrf))
  else $error("bad VRF did not trap with its reason");

  a_forward_has_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_o && (ctx_o.action == ActForward) |->
      (ctx_o.match_src != SrcNone) && (ctx_o.reason == RsnNone))
  else $error("forwarded without a match or with a reason");

  // An inline hit is decoded from the index it carried
  a_inline_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_valid_o && $past(
      inline_used_c35, MergeClocks
  ) |-> (ctx_o.match_src == SrcTrie) && (ctx_o.fwd == $past(
      walk_fwd_i, MergeClocks
  )) && (ctx_o.match_len == $past(
      walk_len_i, MergeClocks
  )))
  else $error("inline trie hit not decoded from its carried index");

  c_inline_route :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inline_used_c35);

  a_direct_nexthop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_o && ctx_o.direct |-> (ctx_o.action == ActForward) &&
      (ctx_o.fwd.type_sel == FwdNexthop) && (ctx_o.nh_primary == ctx_o.fwd.index) &&
      !ctx_o.backup_valid)
  else $error("direct next hop decoded wrongly");

  a_group_not_direct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_o && (ctx_o.action == ActForward) && (ctx_o.fwd.type_sel != FwdNexthop) |->
      !ctx_o.direct)
  else $error("group route marked direct");

  // Parity report
  a_perr_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      perr_o.valid |-> read_history_q[MergeClocks-1])
  else $error("result parity reported without a lookup read");

  a_perr_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      perr_o.valid |-> (perr_o.table_id == TblResult) && (32'(perr_o.addr) < ResultWords))
  else $error("result parity report with a wrong table or row");

  a_perr_traps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      perr_o.valid |-> ctx_valid_o && (ctx_o.action == ActTrap) && (ctx_o.reason == RsnParity) &&
      (ctx_o.match_src == SrcTrie))
  else $error("result parity error did not trap its lookup");

endmodule

bind gbl_result_merge gbl_result_merge_chk u_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .walk_valid_i    (walk_valid_i),
    .walk_bad_vrf_i  (walk_res_i.bad_vrf),
    .walk_perr_i     (walk_res_i.perr),
    .walk_hit_i      (walk_res_i.hit),
    .walk_inline_i   (walk_res_i.inline_hit),
    .walk_len_i      (walk_res_i.match_len),
    .walk_fwd_i      (walk_res_i.fwd),
    .lp_perr_i       (lp_res_i.perr),
    .lp_host_hit_i   (lp_res_i.host_hit),
    .lp_ternary_hit_i(lp_res_i.ternary_hit),
    .ctx_i           (ctx_i),
    .result_mnt_gnt_o(result_mnt_gnt_o),
    .perr_o          (perr_o),
    .ctx_valid_o     (ctx_valid_o),
    .ctx_o           (ctx_o),
    .walk_arb_req_c35(walk_arb_req_c35)
);
