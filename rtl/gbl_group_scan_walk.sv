// Aging scan position of each level and the opening held by the scan
//
// Each level keeps the group its scan is at, whether that group is open, the
// next bucket to visit and the entry it was opened with. The position only
// moves forward: a command that completes on the group never sends it back.
// A member command or a swap leaves the group open with the quotas and backup
// choices it has just written, and a delete moves the scan on to the next
// group. A swap to a region no larger than the offset ends the pass at the
// level's next step, so the offset never has to go back.
module gbl_group_scan_walk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned GroupIdxWidth = 12
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               level_i,
    input  logic                                               entry_back_i,
    input  gbl_group_t                                         entry_i,
    input  logic                                               entry_bad_i,
    input  logic                                               opening_i,
    input  logic                                               opening_start_i,
    input  logic                                               quota_done_i,
    input  logic                                               quota_quiet_i,
    input  logic                                               quota_parity_i,
    input  logic                                               visit_i,
    input  logic                                               visit_done_i,
    input  logic                                               end_i,
    input  logic       [              1:0]                     above_any_i,
    input  logic                                               cmd_done_i,
    input  logic                                               cmd_level_i,
    input  logic       [GroupIdxWidth-1:0]                     cmd_group_i,
    input  logic                                               cmd_keep_i,
    input  logic                                               cmd_delete_i,
    input  gbl_group_t                                         cmd_entry_i,
    output logic       [              1:0][ GroupIdxWidth-1:0] group_o,
    output logic       [              1:0][GroupSizeWidth-1:0] offset_o,
    output logic       [              1:0]                     open_o,
    output logic       [              1:0]                     beyond_o,
    output gbl_group_t [              1:0]                     entry_o,
    output logic                                               opening_busy_o,
    output logic                                               opening_level_o,
    output logic                                               opening_end_o,
    output logic                                               quota_drop_o,
    output logic                                               above_load_o,
    output logic                                               map_copy_o,
    output logic       [             31:0]                     unbalanced_o
);

  logic       [1:0][ GroupIdxWidth-1:0] group_q;
  logic       [1:0][GroupSizeWidth-1:0] offset_q;
  logic       [1:0]                     open_q;
  gbl_group_t [1:0]                     entry_q;
  logic                                 busy_q;
  logic                                 busy_level_q;
  logic                                 done_q;

  function automatic logic [GroupIdxWidth-1:0] next_group(input logic level,
                                                          input logic [GroupIdxWidth-1:0] group);
    logic [31:0] groups;
    groups = level ? OverlayGroups : UnderlayGroups;
    return (32'(group) + 1 >= groups) ? '0 : group + 1'b1;
  endfunction

  // Step events
  logic last_visit;
  logic pass_end;
  logic close;

  assign last_visit = visit_i && visit_done_i &&
      ((offset_q[level_i] + 1'b1) == (GroupSizeWidth'(1) << entry_q[level_i].log2_size));
  assign pass_end = last_visit || end_i;
  assign opening_end_o = opening_i && (done_q || quota_done_i) && quota_quiet_i;
  // A group with a member limit of zero has no members to balance, so the
  // scan passes over it as over a plain group rather than open it
  assign close = (entry_back_i && (entry_bad_i || !entry_i.valid || !entry_i.resilient ||
      (entry_i.member_limit == '0))) || (opening_end_o && quota_parity_i) || pass_end;

  // Command events on the scan's group
  logic cmd_touches;
  logic cmd_changes;
  logic cmd_adopt;
  logic cmd_leave;

  assign cmd_touches = cmd_done_i && (cmd_group_i == group_q[cmd_level_i]);
  assign cmd_changes = cmd_touches && (cmd_keep_i || cmd_delete_i);
  assign cmd_adopt   = cmd_touches && cmd_keep_i && cmd_entry_i.resilient;
  assign cmd_leave   = cmd_touches && cmd_delete_i;

  // Position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q  <= '0;
      offset_q <= '0;
      open_q   <= '0;
      entry_q  <= '0;
    end else begin
      if (close) begin
        open_q[level_i]   <= 1'b0;
        offset_q[level_i] <= '0;
        group_q[level_i]  <= next_group(level_i, group_q[level_i]);
      end else if (entry_back_i) begin
        entry_q[level_i] <= entry_i;
      end else if (opening_end_o) begin
        open_q[level_i] <= 1'b1;
      end else if (visit_i && visit_done_i) begin
        offset_q[level_i] <= offset_q[level_i] + 1'b1;
      end
      if (cmd_adopt) begin
        open_q[cmd_level_i]  <= 1'b1;
        entry_q[cmd_level_i] <= cmd_entry_i;
      end
      if (cmd_leave) begin
        open_q[cmd_level_i]   <= 1'b0;
        offset_q[cmd_level_i] <= '0;
        group_q[cmd_level_i]  <= next_group(cmd_level_i, group_q[cmd_level_i]);
      end
    end
  end

  for (genvar level = 0; level < 2; level++) begin : g_beyond
    assign beyond_o[level] = (offset_q[level] >> entry_q[level].log2_size) != '0;
  end

  assign group_o = group_q;
  assign offset_o = offset_q;
  assign open_o = open_q;
  assign entry_o = entry_q;

  // Opening on the scan's quota unit, held across steps. It may finish just
  // after its last step, so the end is held until the level's next step.
  assign quota_drop_o = cmd_changes && busy_q && (busy_level_q == cmd_level_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      busy_level_q <= 1'b0;
      done_q       <= 1'b0;
    end else if (opening_start_i) begin
      busy_q       <= 1'b1;
      busy_level_q <= level_i;
      done_q       <= 1'b0;
    end else if (opening_end_o || quota_drop_o) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (quota_done_i && busy_q) begin
      done_q <= 1'b1;
    end
  end

  assign opening_busy_o  = busy_q;
  assign opening_level_o = busy_level_q;
  assign above_load_o    = opening_end_o && !quota_parity_i;
  assign map_copy_o      = cmd_adopt;

  // Unbalanced groups
  gbl_group_unbalanced #(
      .GroupIdxWidth(GroupIdxWidth)
  ) u_unbalanced (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pass_end_i    (pass_end),
      .pass_level_i  (level_i),
      .pass_group_i  (group_q[level_i]),
      .pass_above_i  (above_any_i[level_i]),
      .delete_i      (cmd_done_i && cmd_delete_i),
      .delete_level_i(cmd_level_i),
      .delete_group_i(cmd_group_i),
      .unbalanced_o  (unbalanced_o)
  );

endmodule
