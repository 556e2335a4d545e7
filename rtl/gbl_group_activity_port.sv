// Activity port and candidate of the aging step
//
// An aging step reads its bucket's activity entry, tells the caller whether
// the bucket is idle, and may write the idle mark back. The bucket stays our
// candidate from the activity read until the step ends, and a lookup hit on it
// in between raises the cancel flag, which drops a mark not yet granted.
module gbl_group_activity_port
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic                              scan_start_i,
    input  logic                              step_end_i,
    input  logic         [BucketPtrWidth-1:0] bucket_i,
    input  gbl_hit_t                          hit_i,
    input  logic         [  ActTimeWidth-1:0] act_time_i,
    input  logic         [  ActTimeWidth-1:0] idle_period_i,
    input  logic                              mark_set_i,
    output logic                              cand_hit_o,
    output logic                              cancel_o,
    output logic                              back_o,
    output logic                              bad_o,
    output logic                              idle_o,
    output logic                              marked_o,
    output logic                              busy_o,
    output gbl_mnt_req_t                      act_req_o,
    input  logic                              act_gnt_i,
    // Read data is matched to our own grants, so rvalid is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  gbl_mnt_rsp_t                      act_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ActivityWidth = $bits(gbl_activity_t);

  gbl_mnt_req_t                       act_req_q;
  logic                               act_wr_pend_q;
  gbl_activity_t                      act_wr_word_q;
  logic                               act_port_free;
  logic                               act_wr_load;
  logic                               act_rd_want_q;
  logic                               act_rd_load;
  logic          [               1:0] act_rd_pipe_q;
  logic                               cand_armed_q;
  logic          [BucketPtrWidth-1:0] cand_bucket_q;
  logic                               cand_hit;
  logic                               cancel_q;
  logic                               cancel;
  logic                               act_back_q;
  logic          [   ActivityWidth:0] act_word_q;
  gbl_activity_t                      activity;

  assign cand_hit = cand_armed_q && hit_i.valid && (hit_i.bucket == cand_bucket_q);
  assign cancel = cancel_q || cand_hit;

  // Activity port
  // A mark still waiting for its grant is withdrawn on a hit, as the bucket
  // port withdraws a move
  assign act_port_free = !act_req_q.valid || act_gnt_i;
  assign act_wr_load = act_port_free && act_wr_pend_q && !cancel;
  assign act_rd_load = act_port_free && !act_wr_pend_q && act_rd_want_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_req_q     <= '0;
      act_rd_pipe_q <= '0;
    end else begin
      act_rd_pipe_q <= {act_rd_pipe_q[0], act_req_q.valid && !act_req_q.we && act_gnt_i};
      if (act_req_q.valid && act_req_q.we && cand_hit && !act_gnt_i) begin
        act_req_q.valid <= 1'b0;
      end else if (act_port_free) begin
        act_req_q.valid <= act_wr_load || act_rd_load;
        act_req_q.we    <= act_wr_load;
        act_req_q.addr  <= MntAddrWidth'(bucket_i);
        act_req_q.wdata <= act_wr_load ? MntDataWidth'({^act_wr_word_q, act_wr_word_q}) : '0;
      end
    end
  end

  // A mark is hidden in a clock with a hit on our level, as the bucket port
  // hides a move
  always_comb begin
    act_req_o       = act_req_q;
    act_req_o.valid = act_req_q.valid && !(act_req_q.we && hit_i.valid);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_wr_pend_q <= 1'b0;
      act_wr_word_q <= '0;
    end else if (mark_set_i) begin
      act_wr_pend_q           <= 1'b1;
      act_wr_word_q.idle_mark <= 1'b1;
      act_wr_word_q.stamp     <= activity.stamp;
    end else if (act_wr_load || cancel) begin
      act_wr_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_rd_want_q <= 1'b0;
    end else if (start_i) begin
      act_rd_want_q <= scan_start_i;
    end else if (act_rd_load) begin
      act_rd_want_q <= 1'b0;
    end
  end

  // Candidate and the word read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_armed_q  <= 1'b0;
      cand_bucket_q <= '0;
      cancel_q      <= 1'b0;
      act_back_q    <= 1'b0;
      act_word_q    <= '0;
    end else if (start_i) begin
      cand_armed_q <= 1'b0;
      cancel_q     <= 1'b0;
      act_back_q   <= 1'b0;
    end else begin
      if (act_req_q.valid && !act_req_q.we && act_gnt_i) begin
        cand_armed_q  <= 1'b1;
        cand_bucket_q <= bucket_i;
      end else if (step_end_i) begin
        cand_armed_q <= 1'b0;
      end
      if (cand_hit) begin
        cancel_q <= 1'b1;
      end
      if (act_rd_pipe_q[1]) begin
        act_back_q <= 1'b1;
        act_word_q <= act_rsp_i.rdata[ActivityWidth:0];
      end
    end
  end

  // Idle test
  logic [ActTimeWidth-1:0] activity_age;

  assign activity     = gbl_activity_t'(act_word_q[ActivityWidth-1:0]);
  assign activity_age = act_time_i - activity.stamp;

  assign cand_hit_o   = cand_hit;
  assign cancel_o     = cancel_q;
  assign back_o       = act_back_q;
  assign bad_o        = ^act_word_q;
  assign idle_o       = activity.idle_mark || (activity_age >= idle_period_i);
  assign marked_o     = activity.idle_mark;
  assign busy_o       = act_wr_pend_q || (act_req_q.valid && act_req_q.we);

endmodule
