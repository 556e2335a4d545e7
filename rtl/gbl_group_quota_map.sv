// Below-quota bitmaps and above-quota counts of the group engine
//
// Each level keeps a map for the group its aging scan has open, and commands
// keep one more for their own group, so a command never disturbs the scan's
// map. The bucket unit reads and drops in the map of the job it starts, which
// we pick at its start in a one-hot register, so that the choice costs the
// wide read one gate. A command that changes the scan's group copies its map
// into that level's scan map.
module gbl_group_quota_map
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic                        scan_i,
    input  logic                        level_i,
    input  logic                        cmd_clear_i,
    input  logic                        cmd_set_i,
    input  logic [  MemberIdxWidth-1:0] cmd_slot_i,
    input  logic                        cmd_above_load_i,
    input  logic [MemberLimitWidth-1:0] cmd_above_count_i,
    input  logic                        scan_level_i,
    input  logic                        scan_clear_i,
    input  logic                        scan_set_i,
    input  logic [  MemberIdxWidth-1:0] scan_slot_i,
    input  logic                        scan_above_load_i,
    input  logic [MemberLimitWidth-1:0] scan_above_count_i,
    input  logic                        copy_i,
    input  logic                        copy_level_i,
    input  logic                        drop_i,
    input  logic [  MemberIdxWidth-1:0] drop_slot_i,
    input  logic                        above_drop_i,
    output logic                        below_any_o,
    output logic [  MemberIdxWidth-1:0] below_first_o,
    output logic [                 1:0] above_any_o
);

  // Map 0 is the underlay scan's, 1 the overlay scan's, 2 the commands'
  localparam int unsigned Maps = 3;
  localparam int unsigned CmdMap = 2;

  logic [Maps-1:0][MemberCount-1:0] below_q;
  logic [Maps-1:0][MemberLimitWidth-1:0] above_q;
  logic [Maps-1:0] read_sel_q;
  logic [MemberCount-1:0] below_read;

  // Map of the bucket unit's job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_sel_q <= Maps'(1) << CmdMap;
    end else if (start_i) begin
      read_sel_q <= Maps'(1) << (scan_i ? 32'(level_i) : CmdMap);
    end
  end

  always_comb begin
    below_read = '0;
    for (int map = 0; map < Maps; map++) begin
      below_read = below_read | (below_q[map] & {MemberCount{read_sel_q[map]}});
    end
  end

  assign below_any_o = below_read != '0;

  // Lowest member below quota, found by a binary tree rather than a chain, so
  // that 512 members cost nine mux levels
  localparam int unsigned SlotLevels = (MemberCount > 1) ? $clog2(MemberCount) : 1;
  localparam int unsigned SlotLeaves = 1 << SlotLevels;

  always_comb begin
    logic [SlotLeaves-1:0]                     node_any;
    logic [SlotLeaves-1:0][MemberIdxWidth-1:0] node_pos;

    node_any = SlotLeaves'(below_read);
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

  // Below-quota bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_q <= '0;
    end else begin
      if (cmd_clear_i) begin
        below_q[CmdMap] <= '0;
      end else if (cmd_set_i) begin
        below_q[CmdMap][cmd_slot_i] <= 1'b1;
      end
      if (copy_i) begin
        below_q[copy_level_i] <= below_q[CmdMap];
      end else if (scan_clear_i) begin
        below_q[scan_level_i] <= '0;
      end else if (scan_set_i) begin
        below_q[scan_level_i][scan_slot_i] <= 1'b1;
      end
      for (int map = 0; map < Maps; map++) begin
        if (drop_i && read_sel_q[map]) begin
          below_q[map][drop_slot_i] <= 1'b0;
        end
      end
    end
  end

  // Above-quota counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else begin
      if (cmd_above_load_i) begin
        above_q[CmdMap] <= cmd_above_count_i;
      end
      if (copy_i) begin
        above_q[copy_level_i] <= above_q[CmdMap];
      end else if (scan_above_load_i) begin
        above_q[scan_level_i] <= scan_above_count_i;
      end
      for (int map = 0; map < Maps; map++) begin
        if (above_drop_i && read_sel_q[map] && (above_q[map] != '0)) begin
          above_q[map] <= above_q[map] - 1'b1;
        end
      end
    end
  end

  assign above_any_o[0] = above_q[0] != '0;
  assign above_any_o[1] = above_q[1] != '0;

endmodule
