// Assertions for the route engine's sibling survey
module gbl_route_survey_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  survey_start,
    input logic                                  survey_busy,
    input logic                                  survey_done,
    input logic                                  reconvert_busy,
    input logic                                  reclaim_busy,
    input gbl_mnt_req_t   [          Levels-1:0] survey_mnt_req,
    input gbl_route_plan_t                       plan,
    input logic                                  idle,
    input logic                                  reading,
    input logic           [     LevelIdxBits-1:0] level,
    input logic           [        ChildBits-1:0] kept,
    input logic           [        ChildBits-1:0] empty,
    input logic                                  leaf,
    input logic                                  child_seen,
    input logic           [  ChildCountWidth-1:0] req_index,
    input logic           [  ChildCountWidth-1:0] ret_index
);

  logic [Levels-1:0] req_valid;

  for (genvar bank = 0; bank < Levels; bank++) begin : g_valid
    assign req_valid[bank] = survey_mnt_req[bank].valid;
  end

  // A survey starts from idle on a removal whose keeper keeps a child, and
  // reads one bank below the root table
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    survey_start |-> idle && plan.remove && plan.cj_new_bits != '0);

  a_read_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid != '0 |-> reading);

  a_read_one_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      req_valid
  ) && (req_valid == '0 || (req_valid == Levels'(1) << level && level != '0)));

  a_returns_follow_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_index <= req_index);

  // The share's second requester serves one of its three users at a time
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
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .survey_start  (survey_start),
    .survey_busy   (survey_busy),
    .survey_done   (survey_done),
    .reconvert_busy(reconvert_busy),
    .reclaim_busy  (reclaim_busy),
    .survey_mnt_req(survey_mnt_req),
    .plan          (plan),
    .idle          (u_survey.state_q == u_survey.SurIdle),
    .reading       (u_survey.state_q == u_survey.SurRead),
    .level         (u_survey.level_q),
    .kept          (u_survey.kept_q),
    .empty         (u_survey.empty_q),
    .leaf          (u_survey.leaf_q),
    .child_seen    (u_survey.child_seen_q),
    .req_index     (u_survey.req_index_q),
    .ret_index     (u_survey.ret_index_q)
);
