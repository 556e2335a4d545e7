// Assertions for gbl_trie_walk
module gbl_trie_walk_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     lk_valid_i,
    input logic         [VrfWidth-1:0]              lk_vrf_i,
    input logic                                     lk_family_i,
    input gbl_mnt_req_t [  Levels-1:0][MntReqs-1:0] node_mnt_req_i,
    input logic         [  Levels-1:0][MntReqs-1:0] node_mnt_gnt_o,
    input gbl_mnt_rsp_t [  Levels-1:0][MntReqs-1:0] node_mnt_rsp_o,
    input gbl_perr_t                                perr_o,
    input logic                                     walk_valid_o,
    input logic                                     walk_bad_vrf,
    input logic                                     walk_perr,
    input logic                                     walk_hit,
    input logic                                     walk_inline,
    input logic         [LenWidth-1:0]              walk_len,
    input logic         [  Levels-1:0]              level_lk_req
);

  localparam int unsigned WalkLatency = ClkWalkOut - ClkWalkIn;
  localparam int unsigned ReadLatency = SramReadLatency;
  localparam int unsigned MaxLen = (V4AddrWidth > V6AddrWidth) ? V4AddrWidth : V6AddrWidth;

  logic                   vrf_ok;
  logic [WalkLatency-1:0] lk_valid_history;

  assign vrf_ok = 32'(lk_vrf_i) < VrfCount;

  // Lookups in flight, by clocks since entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_history <= '0;
    end else begin
      lk_valid_history <= {lk_valid_history[WalkLatency-2:0], lk_valid_i};
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Fixed latency, one result per lookup
  a_walk_latency :
  assert property (lk_valid_i |-> ##WalkLatency walk_valid_o);

  a_walk_origin :
  assert property (walk_valid_o |-> lk_valid_history[WalkLatency-1]);

  a_family_known :
  assert property (lk_valid_i |-> !$isunknown(lk_family_i));

  a_control_known :
  assert property (!$isunknown({walk_valid_o, perr_o.valid}));

  // VRF range
  a_bad_vrf :
  assert property (lk_valid_i && !vrf_ok |-> ##WalkLatency walk_bad_vrf && !walk_hit && !walk_inline &&
                   !walk_perr);

  a_good_vrf :
  assert property (lk_valid_i && vrf_ok |-> ##WalkLatency !walk_bad_vrf);

  a_one_hit_form :
  assert property (walk_valid_o && walk_inline |-> !walk_hit && !walk_bad_vrf);

  if (InlineLeaves) begin : g_inline
    c_inline_walk :
    cover property (walk_valid_o && walk_inline);
  end else begin : g_array_only
    a_no_inline :
    assert property (walk_valid_o |-> !walk_inline);
  end

  a_len_range :
  assert property (walk_valid_o && (walk_hit || walk_inline) && !walk_perr |->
                   32'(walk_len) <= MaxLen);

  a_root_read :
  assert property (level_lk_req[0] == (lk_valid_i && vrf_ok));

  // IPv4 stops at its own last level
  if (V4Levels < Levels) begin : g_v4_end
    a_v4_no_read :
    assert property (lk_valid_i && (lk_family_i == FamilyV4) |->
                     ##(LevelClocks * V4Levels) !level_lk_req[V4Levels]);
  end

  // Parity reports name a level that a lookup read three clocks earlier
  a_perr_table :
  assert property (perr_o.valid |->
                   (perr_o.table_id >= TblNode0) &&
                   (32'(perr_o.table_id) < 32'(TblNode0) + Levels));

  for (genvar level = 0; level < Levels; level++) begin : g_level
    // The lookup owns the port; gbl_trie_stage_chk checks that it only reads
    a_lk_owns_port :
    assert property (level_lk_req[level] |-> node_mnt_gnt_o[level] == '0);

    a_gnt_onehot :
    assert property ($onehot0(node_mnt_gnt_o[level]));

    if (level > 0) begin : g_descent
      a_read_after_parent :
      assert property (level_lk_req[level] |-> $past(level_lk_req[level-1], LevelClocks));
    end

    a_perr_level :
    assert property (perr_o.valid && (perr_o.table_id == TblNode0 + level) |-> $past(
        level_lk_req[level], LevelClocks
    ) && (32'(perr_o.addr) < NodeRows[level]));

    c_perr_level :
    cover property (perr_o.valid && (perr_o.table_id == TblNode0 + level));

    c_mnt_beside_lookup :
    cover property (level_lk_req[level] ##1 (node_mnt_gnt_o[level] != '0));

    // Maintenance handshake and read return
    for (genvar req = 0; req < MntReqs; req++) begin : g_req
      a_gnt_requested :
      assert property (node_mnt_gnt_o[level][req] |-> node_mnt_req_i[level][req].valid);

      a_req_held :
      assert property (node_mnt_req_i[level][req].valid && !node_mnt_gnt_o[level][req] |=>
                       node_mnt_req_i[level][req].valid && $stable(
          node_mnt_req_i[level][req]
      ));

      a_rsp_after_read :
      assert property (node_mnt_gnt_o[level][req] && !node_mnt_req_i[level][req].we |->
                       ##ReadLatency node_mnt_rsp_o[level][req].rvalid);

      a_rsp_origin :
      assert property (node_mnt_rsp_o[level][req].rvalid |-> $past(
          node_mnt_gnt_o[level][req] && !node_mnt_req_i[level][req].we, ReadLatency
      ));
    end
  end

  c_perr_walk :
  cover property (walk_valid_o && walk_perr);

  c_bad_vrf_walk :
  cover property (walk_valid_o && walk_bad_vrf);

  c_full_rate :
  cover property (lk_valid_i [* 16]);

endmodule

bind gbl_trie_walk gbl_trie_walk_chk u_trie_walk_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lk_valid_i    (lk_valid_i),
    .lk_vrf_i      (lk_vrf_i),
    .lk_family_i   (lk_family_i),
    .node_mnt_req_i(node_mnt_req_i),
    .node_mnt_gnt_o(node_mnt_gnt_o),
    .node_mnt_rsp_o(node_mnt_rsp_o),
    .perr_o        (perr_o),
    .walk_valid_o  (walk_valid_o),
    .walk_bad_vrf  (walk_res_o.bad_vrf),
    .walk_perr     (walk_res_o.perr),
    .walk_hit      (walk_res_o.hit),
    .walk_inline   (walk_res_o.inline_hit),
    .walk_len      (walk_res_o.match_len),
    .level_lk_req  (level_lk_req)
);
