// Bucket table port of the bucket pass
//
// We keep one request register on the bucket table. A pending write goes out
// first, then a read of the pass's stream or of the aging step. Stream reads
// run ahead of the decision stage into a four-word buffer, so that a pass
// issues one read in every free cycle while the buffer has room.
module gbl_group_bucket_port
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  logic                                 stream_on_i,
    input  logic                                 reads_bucket_i,
    input  logic                                 scan_mode_i,
    input  logic         [   GroupSizeWidth-1:0] size_i,
    input  logic         [   BucketPtrWidth-1:0] bucket_base_i,
    input  logic         [   BucketPtrWidth-1:0] wr_addr_i,
    input  logic                                 wr_set_i,
    input  logic                                 wr_move_i,
    input  gbl_bucket_t                          wr_word_i,
    input  logic                                 scan_rd_want_i,
    input  logic                                 hit_valid_i,
    input  logic                                 cand_hit_i,
    input  logic                                 cancel_i,
    input  gbl_bucket_t                          repair_word_i,
    input  logic                                 repair_need_i,
    input  logic                                 buf_pop_i,
    output logic                                 wr_pend_o,
    output logic                                 wr_busy_o,
    output logic                                 move_granted_o,
    output logic                                 rd_load_o,
    output logic                                 rd_back_o,
    output logic                                 rd_busy_o,
    output logic                                 head_valid_o,
    output logic         [$bits(gbl_bucket_t):0] head_word_o,
    output logic                                 head_bad_o,
    output gbl_mnt_req_t                         bkt_req_o,
    input  logic                                 bkt_gnt_i,
    // Read data is matched to our own grants, so rvalid is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  gbl_mnt_rsp_t                         bkt_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned BucketWidth = $bits(gbl_bucket_t);
  localparam int unsigned SizeWidth = GroupSizeWidth;
  localparam int unsigned BufferDepth = 4;
  localparam int unsigned BufferIdxWidth = 2;
  localparam int unsigned CountWidth = 3;

  gbl_mnt_req_t                      bkt_req_q;
  logic                              bkt_port_free;
  logic                              bkt_wr_pend_q;
  logic         [BucketPtrWidth-1:0] bkt_wr_addr_q;
  gbl_bucket_t                       bkt_wr_word_q;
  logic                              bkt_wr_move_q;
  logic                              bkt_wr_load;
  logic                              bkt_wr_drop;
  gbl_bucket_t                       bkt_wr_load_word;
  logic                              bkt_rd_want;
  logic         [BucketPtrWidth-1:0] bkt_rd_addr;
  logic                              bkt_rd_load;
  logic         [               1:0] bkt_rd_pipe_q;
  logic                              bkt_move_q;
  logic                              bkt_withdraw;
  logic                              cancel;

  assign cancel = cancel_i || cand_hit_i;

  // A move still waiting for its grant is withdrawn when a lookup hits its
  // bucket, which can only happen in a clock that the lookup takes, so the
  // move is never granted after the hit. A backup repair that the move carried
  // is queued again as a write of its own.
  assign bkt_withdraw = bkt_req_q.valid && bkt_req_q.we && bkt_move_q && cand_hit_i && !bkt_gnt_i;
  assign bkt_port_free = !bkt_req_q.valid || bkt_gnt_i;
  assign bkt_wr_drop = bkt_wr_pend_q && bkt_wr_move_q && cancel && !repair_need_i;
  assign bkt_wr_load = bkt_port_free && bkt_wr_pend_q && !bkt_wr_drop;
  assign bkt_rd_load = bkt_port_free && !bkt_wr_pend_q && bkt_rd_want;
  assign bkt_wr_load_word = (bkt_wr_move_q && cancel) ? repair_word_i : bkt_wr_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkt_req_q     <= '0;
      bkt_rd_pipe_q <= '0;
      bkt_move_q    <= 1'b0;
    end else begin
      bkt_rd_pipe_q <= {bkt_rd_pipe_q[0], bkt_req_q.valid && !bkt_req_q.we && bkt_gnt_i};
      if (bkt_withdraw) begin
        bkt_req_q.valid <= 1'b0;
        bkt_move_q      <= 1'b0;
      end else if (bkt_port_free) begin
        bkt_req_q.valid <= bkt_wr_load || bkt_rd_load;
        bkt_req_q.we    <= bkt_wr_load;
        bkt_move_q      <= bkt_wr_load && bkt_wr_move_q && !cancel;
        if (bkt_wr_load) begin
          bkt_req_q.addr  <= MntAddrWidth'(bkt_wr_addr_q);
          bkt_req_q.wdata <= MntDataWidth'({^bkt_wr_load_word, bkt_wr_load_word});
        end else begin
          bkt_req_q.addr  <= MntAddrWidth'(bkt_rd_addr);
          bkt_req_q.wdata <= '0;
        end
      end
    end
  end

  // A move is hidden in any clock in which the lookup reports a hit on our
  // level, so a hit on the candidate in the grant clock itself still withdraws
  // it. The lookup holds the table's port in that clock anyway, so this costs
  // no grant, and the hit's valid alone keeps the bucket compare out of the
  // request path.
  always_comb begin
    bkt_req_o       = bkt_req_q;
    bkt_req_o.valid = bkt_req_q.valid && !(bkt_move_q && hit_valid_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkt_wr_pend_q <= 1'b0;
      bkt_wr_addr_q <= '0;
      bkt_wr_word_q <= '0;
      bkt_wr_move_q <= 1'b0;
    end else if (wr_set_i) begin
      bkt_wr_pend_q <= 1'b1;
      bkt_wr_addr_q <= wr_addr_i;
      bkt_wr_word_q <= wr_word_i;
      bkt_wr_move_q <= wr_move_i;
    end else if (bkt_withdraw) begin
      bkt_wr_pend_q <= repair_need_i;
      bkt_wr_word_q <= repair_word_i;
      bkt_wr_move_q <= 1'b0;
    end else if (bkt_wr_load || bkt_wr_drop) begin
      bkt_wr_pend_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read stream and its buffer
  // ---------------------------------------------------------------------------

  logic [     SizeWidth-1:0]                rd_offset_q;
  logic [    CountWidth-1:0]                in_flight_q;
  logic [    CountWidth-1:0]                buf_count_q;
  logic [BufferIdxWidth-1:0]                buf_head_q;
  logic [BufferIdxWidth-1:0]                buf_tail_q;
  logic [   BufferDepth-1:0][BucketWidth:0] buf_word_q;
  logic [   BufferDepth-1:0]                buf_bad_q;
  logic                                     buf_push;
  logic                                     stream_rd_want;

  assign stream_rd_want = stream_on_i && (rd_offset_q != size_i) &&
      ((in_flight_q + buf_count_q) < CountWidth'(BufferDepth));
  assign bkt_rd_want = stream_rd_want || scan_rd_want_i;
  assign bkt_rd_addr = scan_mode_i ? bucket_base_i : bucket_base_i + BucketPtrWidth'(rd_offset_q);
  assign buf_push = bkt_rd_pipe_q[1] && !scan_mode_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_offset_q <= '0;
      in_flight_q <= '0;
      buf_count_q <= '0;
      buf_head_q  <= '0;
      buf_tail_q  <= '0;
      buf_word_q  <= '0;
      buf_bad_q   <= '0;
    end else if (start_i) begin
      rd_offset_q <= '0;
      in_flight_q <= '0;
      buf_count_q <= '0;
      buf_head_q  <= '0;
      buf_tail_q  <= '0;
    end else begin
      if (bkt_rd_load && !scan_mode_i) begin
        rd_offset_q <= rd_offset_q + 1'b1;
      end
      in_flight_q <= in_flight_q + CountWidth'(bkt_rd_load && !scan_mode_i) - CountWidth'(buf_push);
      buf_count_q <= buf_count_q + CountWidth'(buf_push) - CountWidth'(buf_pop_i);
      if (buf_push) begin
        buf_word_q[buf_tail_q] <= bkt_rsp_i.rdata[BucketWidth:0];
        buf_bad_q[buf_tail_q]  <= ^bkt_rsp_i.rdata[BucketWidth:0];
        buf_tail_q             <= buf_tail_q + 1'b1;
      end
      if (buf_pop_i) begin
        buf_head_q <= buf_head_q + 1'b1;
      end
    end
  end

  // Fill and swap read nothing and see every bucket without an owner. The
  // parity of a word is taken as it enters the buffer, because the decision
  // stage's rewrite compare sits behind it in the same clock.
  assign head_valid_o   = reads_bucket_i ? (buf_count_q != '0) : 1'b1;
  assign head_word_o    = reads_bucket_i ? buf_word_q[buf_head_q] : '0;
  assign head_bad_o     = reads_bucket_i && buf_bad_q[buf_head_q];

  assign wr_pend_o      = bkt_wr_pend_q;
  assign wr_busy_o      = bkt_wr_pend_q || (bkt_req_q.valid && bkt_req_q.we);
  assign move_granted_o = bkt_req_o.valid && bkt_req_o.we && bkt_gnt_i && bkt_move_q;
  assign rd_load_o      = bkt_rd_load;
  assign rd_back_o      = bkt_rd_pipe_q[1];
  assign rd_busy_o      = in_flight_q != '0;

endmodule
