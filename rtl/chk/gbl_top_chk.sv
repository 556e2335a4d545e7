// Alignment of the delay lines with the lookup pipeline
module gbl_top_chk
  import gbl_pkg::*;
#(
    parameter int unsigned LookupPorts = 1
) (
    input logic                   clk_i,
    input logic                   rst_n,
    input logic                   admit_lk_valid_c1,
    input logic                   key_dly_valid_c35,
    input logic                   hash_dly_valid_c35,
    input logic                   walk_merge_valid_c35,
    input logic                   merge_ovl_valid_c39,
    input logic                   ovl_und_valid_c45,
    input logic                   und_nh_valid_c51,
    input logic                   nh_admit_valid_c54,
    input logic [LookupPorts-1:0] lookup_req
);

  a_walk_follows_admit :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   admit_lk_valid_c1 |-> ##(ClkWalkOut - ClkWalkIn) walk_merge_valid_c35);

  a_hash_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_n) hash_dly_valid_c35 == walk_merge_valid_c35);

  a_key_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_n) key_dly_valid_c35 == walk_merge_valid_c35);

  a_merge_follows_walk :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   walk_merge_valid_c35 |-> ##(ClkMergeOut - ClkWalkOut) merge_ovl_valid_c39);

  a_overlay_follows_merge :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   merge_ovl_valid_c39 |-> ##6 ovl_und_valid_c45);

  a_underlay_follows_overlay :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   ovl_und_valid_c45 |-> ##6 und_nh_valid_c51);

  a_fifo_follows_underlay :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   und_nh_valid_c51 |-> ##(ClkFifoWrite - ClkUnderlayOut) nh_admit_valid_c54);

  // Every table that lookups use is left free at least one clock in 16
  localparam int unsigned BusyLimit = 15;

  for (genvar port = 0; port < LookupPorts; port++) begin : g_slot
    logic [4:0] busy_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        busy_q <= '0;
      end else if (!lookup_req[port]) begin
        busy_q <= '0;
      end else if (busy_q != '1) begin
        busy_q <= busy_q + 1'b1;
      end
    end

    a_slot_free :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        lookup_req[port] |-> 32'(busy_q) < BusyLimit)
    else $error("lookup port %0d busy for 16 clocks in a row", port);
  end

endmodule

bind gbl_top gbl_top_chk #(
    .LookupPorts(1 + gbl_cfg_pkg::Levels + 1 + 3 + 3 + 2 + gbl_pkg::HostTables)
) u_top_chk (
    .clk_i(clk_i),
    .rst_n(rst_n),
    .admit_lk_valid_c1(admit_lk_valid_c1),
    .key_dly_valid_c35(key_dly_valid_c35),
    .hash_dly_valid_c35(hash_dly_valid_c35),
    .walk_merge_valid_c35(walk_merge_valid_c35),
    .merge_ovl_valid_c39(merge_ovl_valid_c39),
    .ovl_und_valid_c45(ovl_und_valid_c45),
    .und_nh_valid_c51(und_nh_valid_c51),
    .nh_admit_valid_c54(nh_admit_valid_c54),
    .lookup_req({
      u_key_hash.key_arb_req_c1,
      u_trie_walk.level_lk_req,
      u_result_merge.walk_arb_req_c35,
      u_overlay.lk_group_req_c0,
      u_overlay.lk_bucket_req_c3,
      u_overlay.lk_bucket_req_c3,
      u_underlay.lk_group_req_c0,
      u_underlay.lk_bucket_req_c3,
      u_underlay.lk_bucket_req_c3,
      u_nexthop.lk_nh_req_c0,
      {gbl_pkg::HostTables{u_long_prefix.u_host.lk_req_i}}
    })
);
