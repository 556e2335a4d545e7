// Assertions for gbl_group_bucket

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
module gbl_group_bucket_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic         [               2:0] mode_q,
    input logic                              overlay_q,
    input logic         [MemberIdxWidth-1:0] slot_q,
    input logic         [  ActTimeWidth-1:0] act_time_i,
    input logic         [  ActTimeWidth-1:0] idle_period_i,
    input gbl_hit_t                          ovl_hit_i,
    input gbl_hit_t                          und_hit_i,
    input gbl_mnt_req_t                      bkt_req_o,
    input logic                              bkt_gnt_i,
    input gbl_mnt_rsp_t                      bkt_rsp_i,
    input gbl_mnt_req_t                      act_req_o,
    input logic                              act_gnt_i,
    input gbl_mnt_rsp_t                      act_rsp_i,
    input gbl_mnt_req_t                      mem_req_o,
    input logic                              mem_gnt_i,
    input logic                              start_i,
    input logic                              cancel_q,
    input logic                              lookup_idle,
    input logic                              done_o
);

  localparam logic [2:0] ModeRemove = 3'd3;
  localparam logic [2:0] ModeScan = 3'd4;
  localparam int unsigned BucketWidth = $bits(gbl_bucket_t);
  localparam int unsigned ActivityWidth = $bits(gbl_activity_t);

  // Requests held until granted
  logic         cand_hit_q;
  gbl_mnt_req_t bkt_prev_q;
  gbl_mnt_req_t act_prev_q;
  gbl_mnt_req_t mem_prev_q;
  logic         bkt_waiting_q;
  logic         act_waiting_q;
  logic         mem_waiting_q;
  gbl_hit_t     level_hit;

  assign level_hit = overlay_q ? ovl_hit_i : und_hit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkt_prev_q    <= '0;
      act_prev_q    <= '0;
      mem_prev_q    <= '0;
      bkt_waiting_q <= 1'b0;
      act_waiting_q <= 1'b0;
      mem_waiting_q <= 1'b0;
    end else begin
      bkt_prev_q    <= bkt_req_o;
      act_prev_q    <= act_req_o;
      mem_prev_q    <= mem_req_o;
      bkt_waiting_q <= bkt_req_o.valid && !bkt_gnt_i;
      act_waiting_q <= act_req_o.valid && !act_gnt_i;
      mem_waiting_q <= mem_req_o.valid && !mem_gnt_i;
    end
  end

  // An aging write may instead be withdrawn in the clock after a hit on its
  // bucket, and hidden in a clock with any hit on its level
  a_bkt_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bkt_waiting_q |-> (bkt_req_o == bkt_prev_q) ||
      ((mode_q == ModeScan) && bkt_prev_q.we && !bkt_req_o.valid &&
       (cand_hit_q || level_hit.valid)))
  else $error("bucket request changed before its grant");

  a_act_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_waiting_q |-> (act_req_o == act_prev_q) ||
      ((mode_q == ModeScan) && act_prev_q.we && !act_req_o.valid &&
       (cand_hit_q || level_hit.valid)))
  else $error("activity request changed before its grant");

  a_mem_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_waiting_q |-> mem_req_o == mem_prev_q)
  else $error("member request changed before its grant");

  // A job ends with its member lookup and member writes finished, because the
  // next job may be on the other level's member table
  a_done_member_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> lookup_idle && !mem_req_o.valid)
  else $error("bucket job ended with a member lookup or request still running");

  // Words read by the engine, by bucket row
  logic          [             1:0][MntAddrWidth-1:0] bkt_rd_addr_q;
  logic          [             1:0]                   bkt_rd_q;
  logic          [             1:0][MntAddrWidth-1:0] act_rd_addr_q;
  logic          [             1:0]                   act_rd_q;
  logic          [   BucketWidth:0]                   seen_bucket     [int];
  gbl_activity_t                                      scan_activity_q;
  logic                                               scan_hit_q;
  logic          [MntAddrWidth-1:0]                   scan_addr_q;
  logic                                               scan_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkt_rd_addr_q   <= '0;
      bkt_rd_q        <= '0;
      act_rd_addr_q   <= '0;
      act_rd_q        <= '0;
      scan_activity_q <= '0;
      scan_hit_q      <= 1'b0;
      scan_addr_q     <= '0;
      scan_armed_q    <= 1'b0;
      cand_hit_q      <= 1'b0;
    end else begin
      cand_hit_q    <= scan_armed_q && level_hit.valid &&
          (MntAddrWidth'(level_hit.bucket) == scan_addr_q);
      bkt_rd_q <= {bkt_rd_q[0], bkt_req_o.valid && !bkt_req_o.we && bkt_gnt_i};
      bkt_rd_addr_q <= {bkt_rd_addr_q[0], bkt_req_o.addr};
      act_rd_q <= {act_rd_q[0], act_req_o.valid && !act_req_o.we && act_gnt_i};
      act_rd_addr_q <= {act_rd_addr_q[0], act_req_o.addr};
      if (act_req_o.valid && !act_req_o.we && act_gnt_i) begin
        scan_armed_q <= 1'b1;
        scan_addr_q  <= act_req_o.addr;
        scan_hit_q   <= 1'b0;
      end else if (done_o) begin
        scan_armed_q <= 1'b0;
      end else if (scan_armed_q && level_hit.valid &&
                   MntAddrWidth'(level_hit.bucket) == scan_addr_q) begin
        scan_hit_q <= 1'b1;
      end
      if (act_rd_q[1]) begin
        scan_activity_q <= gbl_activity_t'(act_rsp_i.rdata[ActivityWidth-1:0]);
      end
    end
  end

  // Bucket words read in the current pass, by level and row; simulation only.
  // The lookup and the verdict are registered, so each property reads a flop.
  logic        bkt_write;
  gbl_bucket_t new_word;
  logic        remove_bad_q;
  logic        remove_unread_q;
  gbl_bucket_t scan_old_q;
  logic        scan_idle;
  logic        scan_move;

  assign bkt_write = bkt_req_o.valid && bkt_req_o.we && bkt_gnt_i;
  assign new_word  = gbl_bucket_t'(bkt_req_o.wdata[BucketWidth-1:0]);

  function automatic int bucket_key(logic overlay, logic [MntAddrWidth-1:0] addr);
    return {11'(overlay), addr};
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_bucket.delete();
      remove_bad_q    <= 1'b0;
      remove_unread_q <= 1'b0;
      scan_old_q      <= '0;
    end else begin
      remove_bad_q    <= 1'b0;
      remove_unread_q <= 1'b0;
      if (start_i) seen_bucket.delete();
      if (bkt_write && (mode_q == ModeRemove)) begin
        if (!seen_bucket.exists(bucket_key(overlay_q, bkt_req_o.addr))) begin
          remove_unread_q <= 1'b1;
        end else begin
          gbl_bucket_t old_word;
          logic        old_bad;
          old_word =
              gbl_bucket_t'(seen_bucket[bucket_key(overlay_q, bkt_req_o.addr)][BucketWidth-1:0]);
          old_bad = ^seen_bucket[bucket_key(overlay_q, bkt_req_o.addr)];
          if (!old_bad && old_word.primary.valid && (old_word.primary.slot != slot_q) &&
              (new_word.primary != old_word.primary)) begin
            remove_bad_q <= 1'b1;
          end
        end
      end
      if (bkt_rd_q[1]) begin
        seen_bucket[bucket_key(overlay_q, bkt_rd_addr_q[1])] = bkt_rsp_i.rdata[BucketWidth:0];
        scan_old_q <= gbl_bucket_t'(bkt_rsp_i.rdata[BucketWidth-1:0]);
      end
    end
  end

  // A word with bad parity has no owner we can trust, and is rewritten
  a_remove_keeps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !remove_bad_q)
  else $error("member remove changed the primary of a bucket that another member owned");

  a_remove_reads_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !remove_unread_q)
  else $error("member remove wrote a bucket it had not read in this pass");

  // An aging move writes only a bucket read idle, with no hit since the read
  assign scan_idle = scan_activity_q.idle_mark ||
      ((act_time_i - scan_activity_q.stamp) >= idle_period_i);
  assign scan_move = bkt_write && (mode_q == ModeScan) && scan_old_q.primary.valid &&
      (new_word.primary != scan_old_q.primary);

  a_scan_move_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_move |-> scan_idle)
  else $error("aging moved bucket %0d, which was not idle", bkt_req_o.addr);

  // A hit cancels the move and the idle mark; a backup repair still goes ahead
  a_scan_no_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mode_q == ModeScan) && (scan_move || (act_req_o.valid && act_req_o.we && act_gnt_i)) |->
      !scan_hit_q)
  else $error("aging moved or marked bucket %0d after a hit", scan_addr_q);

  a_scan_repair_keeps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mode_q == ModeScan) && bkt_write && scan_hit_q |->
      new_word.primary == scan_old_q.primary)
  else $error("aging changed the primary of bucket %0d after a hit", scan_addr_q);

  // Once a hit on the candidate has been seen after its activity read, no
  // write that changes its primary and no idle mark is offered to the port,
  // in the hit's own clock included
  logic scan_hit_now;
  logic scan_move_offered;
  logic scan_mark_offered;

  assign scan_hit_now = scan_armed_q && level_hit.valid &&
      (MntAddrWidth'(level_hit.bucket) == scan_addr_q);
  assign scan_move_offered = bkt_req_o.valid && bkt_req_o.we && (bkt_req_o.addr == scan_addr_q) &&
      (new_word.primary != scan_old_q.primary);
  assign scan_mark_offered = act_req_o.valid && act_req_o.we;

  a_scan_hit_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mode_q == ModeScan) && (scan_hit_q || scan_hit_now) |->
      !scan_move_offered && !scan_mark_offered)
  else $error("aging offered a move or mark of bucket %0d after a hit", scan_addr_q);

  a_scan_same_bucket :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mode_q == ModeScan) && bkt_write |-> bkt_req_o.addr == scan_addr_q)
  else $error("aging wrote a bucket other than its candidate");

  c_scan_move :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scan_move);

  c_scan_cancel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cancel_q && (mode_q == ModeScan));

  c_scan_repair_after_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (mode_q == ModeScan) && bkt_write && scan_hit_q);

endmodule

bind gbl_group_bucket gbl_group_bucket_chk u_group_bucket_chk (.*);
