// Assertions for the route engine's sibling survey
module gbl_route_survey_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   survey_start,
    input logic                                   survey_busy,
    input logic                                   survey_done,
    input logic                                   reconvert_busy,
    input logic                                   reclaim_busy,
    input logic                [      Levels-1:0] survey_job_valid,
    input gbl_route_node_job_t                    survey_job,
    input logic                [      Levels-1:0] update_job_valid,
    input logic                [      Levels-1:0] reconvert_job_valid,
    input logic                [      Levels-1:0] node_busy,
    input gbl_route_plan_t                        plan,
    input logic                                   idle,
    input logic                                   scanning,
    input logic                                   node_valid,
    input logic                [      Stride-1:0] node_pos,
    input logic                [LevelIdxBits-1:0] level,
    input logic                [   ChildBits-1:0] old_bits,
    input logic                [   ChildBits-1:0] kept,
    input logic                [   ChildBits-1:0] empty,
    input logic                                   leaf,
    input logic                                   child_seen
);

  logic            scan_sent_q;
  logic [Stride:0] next_pos_q;

  // A survey starts from idle on a removal whose keeper keeps a child, and
  // scans one bank below the root table
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    survey_start |-> idle && plan.remove && plan.cj_new_bits != '0);

  a_level_below_root :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !idle |-> level != '0 && 32'(level) < Levels);

  // One scan job, on the survey's bank, of the nodes that stay, and only
  // while no copier has a job. The back end has no job out before the copy
  // asks for its block, and offers none until the survey is done.
  a_job_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    survey_job_valid != '0 |-> survey_job_valid == Levels'(1) << level);

  a_job_scan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    survey_job_valid != '0 |-> survey_job.scan && survey_job.old_bits == old_bits
        && survey_job.old_leaf == leaf && (survey_job.new_bits & ~old_bits) == '0);

  a_job_copiers_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    survey_job_valid != '0 |-> node_busy == '0);

  a_job_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) survey_job_valid != '0 |-> !scan_sent_q);

  a_no_other_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    survey_busy |-> update_job_valid == '0 && reconvert_job_valid == '0);

  // Streamed nodes come only in the scan, in child-bit order, each one that
  // stays and no other
  a_node_in_scan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) node_valid |-> scanning);

  a_node_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    node_valid |-> old_bits[node_pos] && kept[node_pos]);

  a_node_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    node_valid |-> (Stride + 1)'(node_pos) >= next_pos_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_sent_q <= 1'b0;
      next_pos_q  <= '0;
    end else if (idle) begin
      scan_sent_q <= 1'b0;
      next_pos_q  <= '0;
    end else begin
      if (survey_job_valid != '0) scan_sent_q <= 1'b1;
      if (node_valid) next_pos_q <= (Stride + 1)'(node_pos) + 1'b1;
    end
  end

  // The share's second requester is the reclaim walk's alone, and the survey
  // and the reconversion never scan together
  a_share_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    survey_busy |-> !reconvert_busy && !reclaim_busy);

  // Only nodes that stay can be dropped as empty
  a_empty_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) survey_done |-> (empty & ~kept) == '0);

  // Empty siblings dropped, and a full array copied as leaves
  c_empty_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) survey_done && empty != '0);

  c_leaf_copy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) survey_done && !leaf && !child_seen);

endmodule

bind gbl_route_engine gbl_route_survey_chk u_route_survey_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .survey_start       (survey_start),
    .survey_busy        (survey_busy),
    .survey_done        (survey_done),
    .reconvert_busy     (reconvert_busy),
    .reclaim_busy       (reclaim_busy),
    .survey_job_valid   (survey_job_valid),
    .survey_job         (survey_job),
    .update_job_valid   (update_job_valid),
    .reconvert_job_valid(reconvert_job_valid),
    .node_busy          (node_busy),
    .plan               (plan),
    .idle               (u_survey.state_q == u_survey.SurIdle),
    .scanning           (u_survey.state_q == u_survey.SurScan),
    .node_valid         (u_survey.node_valid_q),
    .node_pos           (u_survey.node_pos_q),
    .level              (u_survey.level_q),
    .old_bits           (u_survey.old_q),
    .kept               (u_survey.kept_q),
    .empty              (u_survey.empty_q),
    .leaf               (u_survey.leaf_q),
    .child_seen         (u_survey.child_seen_q)
);
