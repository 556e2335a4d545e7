// Route engine port on the result memory: entry-array rebuilds and modifies
//
// An array job reads the old array a row of ResultLanes words at a time, from
// the row of its first word to the row of its last, into a FIFO of two rows,
// and takes each word of the array from its lane of the head row. It walks the
// old and new entry bits together, one entry a clock, and packs the surviving
// entries and the new one two to a word into a row register, which is written
// with the mask of the words it holds when its last lane is filled or the
// array ends. The old entries of an inline prefix part come with the job
// instead. A gather collects the surviving entries into an inline prefix part,
// and any bad word it reads makes the job bad. A modify reads the one word
// under the table lock by a word access, checks it and writes it back with the
// new entry, or gives up on bad parity without a write.
//
// Bad parity in a rebuild. Parity covers a whole word, so we can't tell which
// of its two entries is wrong. Every surviving entry of a bad old word is
// written into a new word with inverted parity, so a lookup of either entry
// of that new word traps, even when the other one came from a good word or is
// the new route. The two survivors of one bad word can land in two new words,
// and both are then bad. An entry that the command removes carries nothing, so
// a bad word whose entries are all removed leaves no bad word behind.
//
// The lane select from a row sits in its own clock between the row FIFO and a
// two-word FIFO, which also holds each word's parity check, so the entry walk
// picks between two registered entries.
module gbl_route_result_copy
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     job_valid_i,
    input  gbl_route_result_job_t                    job_i,
    output logic                                     job_busy_o,
    output logic                                     job_bad_o,
    output logic                                     write_gnt_o,
    output gbl_leaf_inline_t                         gather_o,
    output logic                  [MntAddrWidth-1:0] bad_addr_o,
    output gbl_mnt_req_t                             mnt_req_o,
    output gbl_result_row_t                          row_wdata_o,
    output logic                                     mnt_lock_o,
    input  logic                                     mnt_gnt_i,
    input  gbl_mnt_rsp_t                             mnt_rsp_i,
    input  gbl_result_row_t                          row_rdata_i
);

  localparam int unsigned Lanes = ResultLanes;
  localparam int unsigned LaneShift = $clog2(Lanes);
  localparam int unsigned LaneWidth = ResultLaneBits;
  localparam logic [LaneWidth-1:0] LastLane = LaneWidth'(Lanes - 1);
  localparam logic [MntAddrWidth-1:0] LaneAddrMask = MntAddrWidth'(Lanes - 1);
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned EntryWidth = ResultEntryWidth;
  localparam int unsigned WordWidth = ResultWordWidth;

  typedef enum logic [2:0] {
    ModIdle  = 3'd0,
    ModRead  = 3'd1,
    ModWait  = 3'd2,
    ModWrite = 3'd3,
    ModGrant = 3'd4
  } modify_e;

  // Old word taken from its lane, with its parity check
  typedef struct packed {
    logic                  bad;
    logic [EntryWidth-1:0] high;
    logic [EntryWidth-1:0] low;
  } gbl_route_old_word_t;

  typedef logic [Lanes-1:0][WordWidth-1:0] row_words_t;

  gbl_route_result_job_t                            job_q;
  logic                                             active_q;
  logic                                             bad_q;

  logic                  [     EntryCountWidth-1:0] rd_rows_q;
  logic                  [     EntryCountWidth-1:0] rd_index_q;
  logic                  [        MntAddrWidth-1:0] rd_addr_q;
  logic                  [           MatchBits-1:0] cs_mask_q;
  logic                  [     EntryCountWidth-1:0] cs_entry_q;
  logic                  [     EntryCountWidth-1:0] out_index_q;
  logic                                             lo_valid_q;
  logic                  [          EntryWidth-1:0] lo_entry_q;
  logic                                             lo_bad_q;

  gbl_result_row_t                                  row_fifo_q      [FifoDepth];
  logic                                             row_wr_q;
  logic                                             row_rd_q;
  logic                  [      FifoCountWidth-1:0] row_count_q;
  logic                  [      FifoCountWidth-1:0] rd_pending_q;

  logic                  [     EntryCountWidth-1:0] take_left_q;
  logic                  [           LaneWidth-1:0] take_lane_q;
  gbl_route_old_word_t                              word_fifo_q     [FifoDepth];
  logic                                             word_wr_q;
  logic                                             word_rd_q;
  logic                  [      FifoCountWidth-1:0] word_count_q;

  logic                                             out_valid_q;
  logic                  [           WordWidth-1:0] out_data_q;

  row_words_t                                       pack_words_q;
  logic                  [               Lanes-1:0] pack_mask_q;
  logic                  [           LaneWidth-1:0] pack_lane_q;
  logic                  [        MntAddrWidth-1:0] pack_addr_q;
  logic                                             pack_full_q;

  modify_e                                          mod_state_q;
  logic                  [           WordWidth-1:0] mod_word_q;
  logic                                             lock_q;

  gbl_mnt_req_t                                     req_q;
  gbl_result_row_t                                  req_row_q;
  logic                                             req_copy_q;
  logic                                             read_c1;
  logic                                             read_c2;
  logic                                             read_copy_c1;
  logic                                             read_copy_c2;

  logic                                             job_start;
  logic                  [     EntryCountWidth-1:0] start_words;
  logic                  [           LaneWidth-1:0] start_lane;
  logic                  [       EntryCountWidth:0] start_span;
  logic                  [     EntryCountWidth-1:0] start_rows;
  logic                  [        MntAddrWidth-1:0] start_old_addr;
  logic                  [        MntAddrWidth-1:0] start_new_addr;

  logic                                             slot_free;
  logic                                             req_granted;
  logic                                             load_out;
  logic                                             load_copy;
  logic                                             load_mod_read;
  logic                                             load_mod_write;

  logic                  [       MatchPosWidth-1:0] cs_pos;
  logic                  [(1 << MatchPosWidth)-1:0] cs_old_bits;
  logic                  [(1 << MatchPosWidth)-1:0] cs_new_bits;
  logic                                             cs_any;
  logic                                             cs_is_new;
  logic                                             cs_old;
  logic                                             cs_emit;
  logic                                             cs_step;
  logic                                             cs_last_old;
  logic                                             row_push;
  logic                                             row_pop;
  row_words_t                                       head_words;
  logic                  [           WordWidth-1:0] take_word;
  logic                                             word_take;
  logic                                             word_pop;
  gbl_route_old_word_t                              walk_word;
  logic                  [          EntryWidth-1:0] emit_entry;
  logic                                             emit_bad;
  logic                                             word_push;
  logic                  [           WordWidth-1:0] word_data;
  logic                                             flush_lo;
  logic                                             pack_move;
  logic                                             pack_end;
  logic                                             rsp_copy;
  logic                                             rsp_mod;
  logic                                             job_done;
  gbl_fwd_t                                         old_inline_fwd;
  gbl_leaf_inline_t                                 gather_q;

  logic                  [        MntAddrWidth-1:0] bad_addr_q;
  logic                                             unused_new_base;

  function automatic logic [WordWidth-1:0] pack_word(
      input logic [EntryWidth-1:0] high, input logic [EntryWidth-1:0] low, input logic bad);
    return {^{high, low} ^ bad, high, low};
  endfunction

  function automatic logic [LaneWidth-1:0] lane_of(input logic [MntAddrWidth-1:0] addr);
    return LaneWidth'(addr & LaneAddrMask);
  endfunction

  function automatic logic [LaneWidth-1:0] lane_next(input logic [LaneWidth-1:0] lane);
    return (lane == LastLane) ? '0 : lane + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Job start
  // ---------------------------------------------------------------------------

  // Rows from the row of the first old word to that of the last
  assign job_start = job_valid_i && !active_q;
  assign start_old_addr = MntAddrWidth'(job_i.old_base);
  assign start_new_addr = MntAddrWidth'(job_i.new_base);
  assign start_words = job_i.old_inline ? '0
      : EntryCountWidth'(({1'b0, job_i.old_count} + 1'b1) >> 1);
  assign start_lane = lane_of(start_old_addr);
  assign start_span = (EntryCountWidth + 1)'(start_lane) + (EntryCountWidth + 1)'(start_words) - 1'b1;
  assign start_rows = (start_words == '0) ? '0 : EntryCountWidth'((start_span >> LaneShift) + 1'b1);

  // ---------------------------------------------------------------------------
  // Entry stream
  // ---------------------------------------------------------------------------

  assign cs_pos = MatchPosWidth'(gbl_route_first_set(128'(cs_mask_q)));
  assign cs_any = |cs_mask_q;
  assign cs_is_new = job_q.new_valid && cs_pos == job_q.new_pos;
  assign cs_old_bits = $bits(cs_old_bits)'(job_q.old_bits);
  assign cs_new_bits = $bits(cs_new_bits)'(job_q.new_bits);
  assign cs_old = cs_old_bits[cs_pos];
  assign cs_emit = cs_is_new || (cs_old && cs_new_bits[cs_pos]);
  assign cs_last_old = cs_entry_q + 1'b1 == job_q.old_count;

  // A low entry goes into the low half register, which the pair before it has
  // emptied, so only a high entry waits for the output word register
  assign cs_step = active_q && !job_q.modify && cs_any
      && (!cs_emit || !out_index_q[0] || !out_valid_q)
      && (!cs_old || job_q.old_inline || word_count_q != '0);
  assign word_pop = cs_step && cs_old && !job_q.old_inline && (cs_entry_q[0] || cs_last_old);

  // Old entries of an inline leaf come from the job, in position order
  always_comb begin
    old_inline_fwd = '0;
    for (int unsigned slot = 0; slot < InlineTypeSlots; slot++) begin
      if (32'(cs_entry_q) == slot) old_inline_fwd = job_q.old_leaf.entry[slot].fwd;
    end
  end

  assign walk_word = word_fifo_q[word_rd_q];
  assign emit_entry = cs_is_new ? EntryWidth'(job_q.fwd)
      : job_q.old_inline ? EntryWidth'(old_inline_fwd)
      : cs_entry_q[0] ? walk_word.high : walk_word.low;
  assign emit_bad = !cs_is_new && !job_q.old_inline && walk_word.bad;

  assign flush_lo = active_q && !job_q.modify && !cs_any && lo_valid_q && !out_valid_q;
  assign word_push = ((cs_step && cs_emit && out_index_q[0]) || flush_lo) && !job_q.gather;
  assign word_data = flush_lo ? pack_word(
      '0, lo_entry_q, lo_bad_q
  ) : pack_word(
      emit_entry, lo_entry_q, lo_bad_q || emit_bad
  );

  // ---------------------------------------------------------------------------
  // Row reads and the word taken from each
  // ---------------------------------------------------------------------------

  assign rsp_copy = mnt_rsp_i.rvalid && read_c2 && read_copy_c2;
  assign rsp_mod = mnt_rsp_i.rvalid && read_c2 && !read_copy_c2;
  assign row_push = rsp_copy;

  always_ff @(posedge clk_i) begin
    if (row_push) begin
      row_fifo_q[row_wr_q] <= row_rdata_i;
    end
  end

  // Lane select of the next old word, a clock ahead of the walk
  assign head_words = row_words_t'(row_fifo_q[row_rd_q]);
  assign take_word = head_words[take_lane_q];
  assign word_take = take_left_q != '0 && row_count_q != '0
      && word_count_q != FifoCountWidth'(FifoDepth);
  assign row_pop = word_take && (take_lane_q == LastLane || take_left_q == EntryCountWidth'(1));

  always_ff @(posedge clk_i) begin
    if (word_take) begin
      word_fifo_q[word_wr_q].bad  <= ^take_word;
      word_fifo_q[word_wr_q].high <= take_word[2*EntryWidth-1:EntryWidth];
      word_fifo_q[word_wr_q].low  <= take_word[EntryWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_wr_q     <= 1'b0;
      row_rd_q     <= 1'b0;
      row_count_q  <= '0;
      rd_pending_q <= '0;
      word_wr_q    <= 1'b0;
      word_rd_q    <= 1'b0;
      word_count_q <= '0;
    end else begin
      if (row_push) row_wr_q <= !row_wr_q;
      if (row_pop) row_rd_q <= !row_rd_q;
      if (word_take) word_wr_q <= !word_wr_q;
      if (word_pop) word_rd_q <= !word_rd_q;
      row_count_q  <= row_count_q + FifoCountWidth'(row_push) - FifoCountWidth'(row_pop);
      rd_pending_q <= rd_pending_q + FifoCountWidth'(load_copy) - FifoCountWidth'(row_push);
      word_count_q <= word_count_q + FifoCountWidth'(word_take) - FifoCountWidth'(word_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_left_q <= '0;
      take_lane_q <= '0;
    end else if (job_start) begin
      take_left_q <= start_words;
      take_lane_q <= start_lane;
    end else if (word_take) begin
      take_left_q <= take_left_q - 1'b1;
      take_lane_q <= lane_next(take_lane_q);
    end
  end

  // ---------------------------------------------------------------------------
  // New words packed into a row
  // ---------------------------------------------------------------------------

  // Output word register, then its lane of the row register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (word_push) begin
      out_valid_q <= 1'b1;
    end else if (pack_move) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_push) begin
      out_data_q <= word_data;
    end
  end

  // A row is written when its last lane is filled, or once the walk has ended
  assign pack_move = out_valid_q && !pack_full_q;
  assign pack_end = active_q && !job_q.modify && !cs_any && !lo_valid_q && !out_valid_q
      && pack_mask_q != '0 && !pack_full_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (pack_move && pack_lane_q == LaneWidth'(lane)) begin
        pack_words_q[lane] <= out_data_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_mask_q <= '0;
      pack_lane_q <= '0;
      pack_addr_q <= '0;
      pack_full_q <= 1'b0;
    end else if (job_start) begin
      pack_mask_q <= '0;
      pack_lane_q <= lane_of(start_new_addr);
      pack_addr_q <= start_new_addr & ~LaneAddrMask;
      pack_full_q <= 1'b0;
    end else if (load_out) begin
      pack_mask_q <= '0;
      pack_addr_q <= pack_addr_q + MntAddrWidth'(Lanes);
      pack_full_q <= 1'b0;
    end else if (pack_move) begin
      pack_mask_q[pack_lane_q] <= 1'b1;
      pack_lane_q <= lane_next(pack_lane_q);
      pack_full_q <= pack_lane_q == LastLane;
    end else if (pack_end) begin
      pack_full_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Port requests
  // ---------------------------------------------------------------------------

  // Writes before reads, so the read-ahead never blocks the output
  assign req_granted = req_q.valid && mnt_gnt_i;
  assign slot_free = !req_q.valid || mnt_gnt_i;
  assign load_out = slot_free && pack_full_q;
  assign load_copy = slot_free && !pack_full_q && active_q && !job_q.modify
      && rd_index_q != rd_rows_q
      && ({1'b0, rd_pending_q} + {1'b0, row_count_q}) < (FifoCountWidth + 1)'(FifoDepth);
  assign load_mod_read = slot_free && mod_state_q == ModRead;
  assign load_mod_write = slot_free && mod_state_q == ModWrite;

  // A row access names its row by the word address of lane 0, with a mask
  // that is not zero. The modify is a word access with a zero mask.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q      <= '0;
      req_copy_q <= 1'b0;
    end else if (slot_free) begin
      req_q.valid <= load_out || load_copy || load_mod_read || load_mod_write;
      req_q.we    <= load_out || load_mod_write;
      req_copy_q  <= load_copy;
      if (load_out) begin
        req_q.lanes <= pack_mask_q;
        req_q.addr  <= pack_addr_q;
      end else if (load_copy) begin
        req_q.lanes <= '1;
        req_q.addr  <= rd_addr_q;
      end else if (load_mod_read) begin
        req_q.lanes <= '0;
        req_q.addr  <= MntAddrWidth'(job_q.entry >> 1);
      end else if (load_mod_write) begin
        req_q.lanes <= '0;
        req_q.wdata <= MntDataWidth'(mod_word_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_out) begin
      req_row_q <= gbl_result_row_t'(pack_words_q);
    end
  end

  assign mnt_req_o   = req_q;
  assign row_wdata_o = req_row_q;
  assign mnt_lock_o  = lock_q;
  assign write_gnt_o = req_granted && req_q.we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_c1      <= 1'b0;
      read_c2      <= 1'b0;
      read_copy_c1 <= 1'b0;
      read_copy_c2 <= 1'b0;
    end else begin
      read_c1      <= req_granted && !req_q.we;
      read_c2      <= read_c1;
      read_copy_c1 <= req_copy_q;
      read_copy_c2 <= read_copy_c1;
    end
  end

  // ---------------------------------------------------------------------------
  // Modify in place
  // ---------------------------------------------------------------------------

  // The lock covers the read and the write; a bad word ends it without a write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mod_state_q <= ModIdle;
      lock_q      <= 1'b0;
      bad_q       <= 1'b0;
    end else begin
      unique case (mod_state_q)
        ModIdle: begin
          if (job_start && job_i.modify) begin
            mod_state_q <= ModRead;
            bad_q       <= 1'b0;
          end else if (job_start) begin
            bad_q <= 1'b0;
          end else if (word_pop && job_q.gather && walk_word.bad) begin
            bad_q <= 1'b1;
          end
        end
        ModRead: begin
          if (load_mod_read) begin
            mod_state_q <= ModWait;
            lock_q      <= 1'b1;
          end
        end
        ModWait: begin
          if (rsp_mod && (^mnt_rsp_i.rdata[WordWidth-1:0])) begin
            mod_state_q <= ModIdle;
            lock_q      <= 1'b0;
            bad_q       <= 1'b1;
          end else if (rsp_mod) begin
            mod_state_q <= ModWrite;
          end
        end
        ModWrite: begin
          if (load_mod_write) mod_state_q <= ModGrant;
        end
        ModGrant: begin
          if (req_granted) begin
            mod_state_q <= ModIdle;
            lock_q      <= 1'b0;
          end
        end
        default: mod_state_q <= ModIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_mod) begin
      if (job_q.entry[0]) begin
        mod_word_q <= pack_word(EntryWidth'(job_q.fwd), mnt_rsp_i.rdata[EntryWidth-1:0], 1'b0);
      end else begin
        mod_word_q <=
            pack_word(mnt_rsp_i.rdata[2*EntryWidth-1:EntryWidth], EntryWidth'(job_q.fwd), 1'b0);
      end
    end
  end

  assign job_bad_o = bad_q;

  // ---------------------------------------------------------------------------
  // Gather into an inline leaf
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_q <= '0;
    end else if (job_start) begin
      gather_q           <= '0;
      gather_q.is_inline <= 1'b1;
    end else if (cs_step && cs_emit && job_q.gather) begin
      for (int unsigned slot = 0; slot < InlineTypeSlots; slot++) begin
        if (32'(out_index_q) == slot) begin
          gather_q.entry[slot].pos <= InlinePosWidth'(cs_pos);
          gather_q.entry[slot].fwd <= gbl_fwd_t'(emit_entry[FwdWidth-1:0]);
        end
      end
      gather_q.count <= gather_q.count + 1'b1;
    end
  end

  assign gather_o = gather_q;

  // Word address of the first bad word a gather reads
  always_ff @(posedge clk_i) begin
    if (word_pop && job_q.gather && walk_word.bad && !bad_q) begin
      bad_addr_q <= MntAddrWidth'(job_q.old_base) + MntAddrWidth'(cs_entry_q >> 1);
    end
  end

  assign bad_addr_o = bad_addr_q;

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------

  assign job_done = active_q && (job_q.modify ? (mod_state_q == ModIdle && !req_q.valid)
      : (!cs_any && !lo_valid_q && !out_valid_q && pack_mask_q == '0 && !pack_full_q
         && !req_q.valid));
  assign job_busy_o = active_q;

  // The row register takes the new base from the job as it starts
  assign unused_new_base = ^job_q.new_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (job_start) begin
      active_q <= 1'b1;
    end else if (job_done) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q     <= '0;
      rd_rows_q <= '0;
      rd_addr_q <= '0;
    end else if (job_start) begin
      job_q     <= job_i;
      rd_rows_q <= start_rows;
      rd_addr_q <= start_old_addr & ~LaneAddrMask;
    end else if (load_copy) begin
      rd_addr_q <= rd_addr_q + MntAddrWidth'(Lanes);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_index_q  <= '0;
      cs_mask_q   <= '0;
      cs_entry_q  <= '0;
      out_index_q <= '0;
      lo_valid_q  <= 1'b0;
    end else if (job_start) begin
      rd_index_q  <= '0;
      cs_mask_q   <= job_i.modify ? '0 : (job_i.old_bits | job_i.new_bits);
      cs_entry_q  <= '0;
      out_index_q <= '0;
      lo_valid_q  <= 1'b0;
    end else begin
      if (load_copy) rd_index_q <= rd_index_q + 1'b1;
      if (cs_step) cs_mask_q[cs_pos] <= 1'b0;
      if (cs_step && cs_old) cs_entry_q <= cs_entry_q + 1'b1;
      if (cs_step && cs_emit) begin
        out_index_q <= out_index_q + 1'b1;
        lo_valid_q  <= !out_index_q[0] && !job_q.gather;
      end else if (flush_lo) begin
        lo_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_bad_q <= 1'b0;
    end else if (cs_step && cs_emit && !out_index_q[0]) begin
      lo_bad_q <= emit_bad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cs_step && cs_emit && !out_index_q[0]) begin
      lo_entry_q <= emit_entry;
    end
  end

endmodule
