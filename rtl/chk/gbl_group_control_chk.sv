// Assertions for gbl_group_control

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
module gbl_group_control_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                cmd_valid_i,
    input logic                cmd_ready_o,
    input gbl_eng_cmd_t        cmd_i,
    input logic                cpl_valid_o,
    input logic                cpl_ready_i,
    input gbl_eng_cpl_t        cpl_o,
    input gbl_mnt_req_t        grp_req_o,
    input logic                grp_gnt_i,
    input gbl_group_t          entry_q,
    input logic         [31:0] aging_interval_i,
    input logic                scan_take,
    input logic                scan_level_next,
    input logic         [ 1:0] scan_open,
    input logic                opening_busy,
    input logic                opening_level,
    input logic                scan_quota_run_o,
    input logic                scan_quota_drop_o,
    input logic                scan_quota_quiet_i
);

  // Commands accepted and not yet completed
  logic         outstanding_q;
  logic         remove_q;
  longint       elapsed_q;
  longint       remove_bound;
  logic         cmd_take;
  logic         cpl_take;
  gbl_mnt_req_t grp_req_prev_q;
  logic         grp_waiting_q;

  assign cmd_take = cmd_valid_i && cmd_ready_o;
  assign cpl_take = cpl_valid_o && cpl_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q  <= 1'b0;
      remove_q       <= 1'b0;
      elapsed_q      <= 0;
      grp_req_prev_q <= '0;
      grp_waiting_q  <= 1'b0;
    end else begin
      if (cmd_take) begin
        outstanding_q <= 1'b1;
        remove_q      <= cmd_i.hdr.opcode == OpMemberRemove;
        elapsed_q     <= 0;
      end else begin
        if (cpl_take) outstanding_q <= 1'b0;
        if (outstanding_q && !cpl_valid_o) elapsed_q <= elapsed_q + 1;
      end
      grp_req_prev_q <= grp_req_o;
      grp_waiting_q  <= grp_req_o.valid && !grp_gnt_i;
    end
  end

  // The specification's bound for a member remove, counted to the completion
  assign remove_bound = 96 * (longint'(1) << entry_q.log2_size) +
      64 * longint'(entry_q.member_limit) + 1024;

  // Handshakes
  a_cpl_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ))
  else $error("completion dropped or changed before it was taken");

  a_cmd_hold_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ready_o |-> !cpl_valid_o)
  else $error("command ready while a completion waits");

  // One completion per command, in order
  a_one_cpl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> outstanding_q)
  else $error("completion without a command");

  a_one_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ready_o |-> !outstanding_q)
  else $error("second command accepted before the first completed");

  // Member remove bound
  a_remove_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && remove_q |-> elapsed_q <= remove_bound)
  else $error("member remove took %0d clocks, bound %0d", elapsed_q, remove_bound);

  // Group table request held until granted
  a_grp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grp_waiting_q |-> grp_req_o == grp_req_prev_q)
  else $error("group table request changed before its grant");

  // Steps of one level are an interval apart, unless the interval was
  // written since the level's last step
  logic [ 1:0][31:0] step_gap_q;
  logic [ 1:0]       step_seen_q;
  logic [ 1:0]       interval_moved_q;
  logic [31:0]       interval_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) interval_prev_q <= '0;
    else interval_prev_q <= aging_interval_i;
  end

  for (genvar level = 0; level < 2; level++) begin : g_pace
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_gap_q[level]       <= '0;
        step_seen_q[level]      <= 1'b0;
        interval_moved_q[level] <= 1'b0;
      end else if (scan_take && (scan_level_next == 1'(level))) begin
        step_gap_q[level]       <= 32'd1;
        step_seen_q[level]      <= 1'b1;
        interval_moved_q[level] <= 1'b0;
      end else begin
        if (step_gap_q[level] != '1) step_gap_q[level] <= step_gap_q[level] + 1'b1;
        if (aging_interval_i != interval_prev_q) interval_moved_q[level] <= 1'b1;
      end
    end

    a_scan_pace :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        scan_take && (scan_level_next == 1'(level)) && step_seen_q[level] &&
        !interval_moved_q[level] && (aging_interval_i == interval_prev_q) |->
        step_gap_q[level] >= aging_interval_i)
    else
      $error(
          "aging steps of level %0d %0d clocks apart, interval %0d",
          level,
          step_gap_q[level],
          aging_interval_i
      );
  end

  // The scan's quota unit leaves the tables with no request waiting, is
  // dropped only while set aside, and holds one level's opening at a time
  a_opening_leaves_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      scan_quota_run_o
  ) |-> $past(
      scan_quota_quiet_i
  ))
  else $error("scan opening set aside with a table request waiting");

  a_opening_drop_aside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_quota_drop_o |-> !scan_quota_run_o && opening_busy)
  else $error("scan opening dropped while running or while none is held");

  a_opening_one_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_take && opening_busy && !scan_open[scan_level_next] |->
      scan_level_next == opening_level)
  else
    $error(
        "scan step on level %0d while level %0d holds an opening", scan_level_next, opening_level
    );

  c_opening_set_aside :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(scan_quota_run_o) && opening_busy);

  c_remove :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_take && remove_q);

endmodule

bind gbl_group_control gbl_group_control_chk u_group_control_chk (.*);
