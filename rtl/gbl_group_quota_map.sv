// Below-quota bitmaps and above-quota counts of the group engine, one per level
module gbl_group_quota_map
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        level_i,
    input  logic                        map_overlay_i,
    input  logic                        map_clear_i,
    input  logic                        map_set_i,
    input  logic [  MemberIdxWidth-1:0] map_slot_i,
    input  logic                        drop_i,
    input  logic [  MemberIdxWidth-1:0] drop_slot_i,
    input  logic                        above_load_i,
    input  logic [MemberLimitWidth-1:0] above_count_i,
    input  logic                        above_drop_i,
    output logic                        below_any_o,
    output logic [  MemberIdxWidth-1:0] below_first_o,
    output logic [                 1:0] above_any_o
);

  logic [            1:0][     MemberCount-1:0] below_q;
  logic [            1:0][MemberLimitWidth-1:0] above_q;
  logic [MemberCount-1:0]                       below_level;

  assign below_level = below_q[level_i];
  assign below_any_o = below_level != '0;

  // Lowest member below quota, found by a binary tree rather than a chain, so
  // that 512 members cost nine mux levels
  localparam int unsigned SlotLevels = (MemberCount > 1) ? $clog2(MemberCount) : 1;
  localparam int unsigned SlotLeaves = 1 << SlotLevels;

  always_comb begin
    logic [SlotLeaves-1:0]                     node_any;
    logic [SlotLeaves-1:0][MemberIdxWidth-1:0] node_pos;

    node_any = SlotLeaves'(below_level);
    for (int leaf = 0; leaf < SlotLeaves; leaf++) begin
      node_pos[leaf] = MemberIdxWidth'(leaf);
    end
    for (int level = 0; level < SlotLevels; level++) begin
      for (int node = 0; node < (SlotLeaves >> (level + 1)); node++) begin
        node_pos[node] = node_any[2*node] ? node_pos[2*node] : node_pos[2*node+1];
        node_any[node] = node_any[2*node] || node_any[2*node+1];
      end
    end
    below_first_o = node_any[0] ? node_pos[0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_q <= '0;
    end else begin
      if (map_clear_i) begin
        below_q[map_overlay_i] <= '0;
      end else if (map_set_i) begin
        below_q[map_overlay_i][map_slot_i] <= 1'b1;
      end
      if (drop_i) begin
        below_q[level_i][drop_slot_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (above_load_i) begin
      above_q[map_overlay_i] <= above_count_i;
    end else if (above_drop_i && (above_q[level_i] != '0)) begin
      above_q[level_i] <= above_q[level_i] - 1'b1;
    end
  end

  assign above_any_o[0] = above_q[0] != '0;
  assign above_any_o[1] = above_q[1] != '0;

endmodule
