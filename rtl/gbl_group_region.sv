// Occupancy record of bucket and member regions, one bit per row
//
// Each level keeps one bit per bucket and one per member-table row, in 64-bit
// words of a private RAM, so regions of any base and length are compared row
// by row and each kind only against its own kind. A check reads the words a
// region touches one a clock. A set or clear writes the words the region
// covers whole and reads, merges and writes back the partial words at its two
// ends. After reset we clear the RAM and hold any operation until that is done.
module gbl_group_region
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      op_valid_i,
    input  logic [               1:0] op_i,
    input  logic                      overlay_i,
    input  logic                      bucket_use_i,
    input  logic [BucketPtrWidth-1:0] bucket_base_i,
    input  logic [  BucketPtrWidth:0] bucket_length_i,
    input  logic                      member_use_i,
    input  logic [BucketPtrWidth-1:0] member_base_i,
    input  logic [  BucketPtrWidth:0] member_length_i,
    output logic                      done_o,
    output logic                      overlap_o
);

  localparam logic [1:0] OpCheck = 2'd0;
  localparam logic [1:0] OpSet = 2'd1;
  localparam logic [1:0] OpClear = 2'd2;

  localparam int unsigned WordBits = 64;
  localparam int unsigned WordShift = 6;
  localparam int unsigned UndWords = (UnderlayBuckets + WordBits - 1) / WordBits;
  localparam int unsigned OvlWords = (OverlayBuckets + WordBits - 1) / WordBits;
  localparam int unsigned RecordWords = 2 * (UndWords + OvlWords);
  localparam int unsigned RecordAddrWidth = (RecordWords > 1) ? $clog2(RecordWords) : 1;
  localparam int unsigned RowCmpWidth = (BucketPtrWidth + 1 > WordShift) ? BucketPtrWidth + 1 :
      WordShift + 1;
  localparam int unsigned WordIdxWidth = RowCmpWidth - WordShift;

  // Word offsets of the four bitmaps in the RAM
  localparam logic [RecordAddrWidth-1:0] UndBucketOffset = '0;
  localparam logic [RecordAddrWidth-1:0] UndMemberOffset = RecordAddrWidth'(UndWords);
  localparam logic [RecordAddrWidth-1:0] OvlBucketOffset = RecordAddrWidth'(2 * UndWords);
  localparam logic [RecordAddrWidth-1:0] OvlMemberOffset = RecordAddrWidth'(2 * UndWords + OvlWords);

  typedef enum logic [2:0] {
    RInit,
    RIdle,
    RBucket,
    RMember,
    RDrain,
    RDone
  } region_state_e;

  region_state_e                    state_q;
  logic                             pending_q;
  logic                             overlap_q;

  // Operation and row ranges
  logic          [             1:0] op_q;
  logic                             overlay_q;
  logic                             bucket_use_q;
  logic                             member_use_q;
  logic          [ RowCmpWidth-1:0] bucket_first_q;
  logic          [ RowCmpWidth-1:0] bucket_last_q;
  logic          [ RowCmpWidth-1:0] member_first_q;
  logic          [ RowCmpWidth-1:0] member_last_q;
  logic          [BucketPtrWidth:0] bucket_end;
  logic          [BucketPtrWidth:0] member_end;

  assign bucket_end = {1'b0, bucket_base_i} + bucket_length_i - 1'b1;
  assign member_end = {1'b0, member_base_i} + member_length_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q           <= OpCheck;
      overlay_q      <= 1'b0;
      bucket_use_q   <= 1'b0;
      member_use_q   <= 1'b0;
      bucket_first_q <= '0;
      bucket_last_q  <= '0;
      member_first_q <= '0;
      member_last_q  <= '0;
    end else if (op_valid_i) begin
      op_q           <= op_i;
      overlay_q      <= overlay_i;
      bucket_use_q   <= bucket_use_i;
      member_use_q   <= member_use_i;
      bucket_first_q <= RowCmpWidth'(bucket_base_i);
      bucket_last_q  <= RowCmpWidth'(bucket_end);
      member_first_q <= RowCmpWidth'(member_base_i);
      member_last_q  <= RowCmpWidth'(member_end);
    end
  end

  // Current word and the region's bits in it
  logic                       member_phase;
  logic [    RowCmpWidth-1:0] first;
  logic [    RowCmpWidth-1:0] last;
  logic [   WordIdxWidth-1:0] word_q;
  logic [   WordIdxWidth-1:0] last_word;
  logic                       word_last;
  logic [       WordBits-1:0] mask;
  logic                       mask_full;
  logic [RecordAddrWidth-1:0] word_offset;

  assign member_phase = state_q == RMember;
  assign first        = member_phase ? member_first_q : bucket_first_q;
  assign last         = member_phase ? member_last_q : bucket_last_q;
  assign last_word    = WordIdxWidth'(last >> WordShift);
  assign word_last    = word_q >= last_word;

  always_comb begin
    for (int bit_idx = 0; bit_idx < WordBits; bit_idx++) begin
      logic [RowCmpWidth-1:0] row;
      row = {word_q, WordShift'(bit_idx)};
      mask[bit_idx] = (row >= first) && (row <= last);
    end
  end

  assign mask_full = &mask;

  always_comb begin
    case ({
      overlay_q, member_phase
    })
      2'b00:   word_offset = UndBucketOffset;
      2'b01:   word_offset = UndMemberOffset;
      2'b10:   word_offset = OvlBucketOffset;
      default: word_offset = OvlMemberOffset;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Word walk
  // ---------------------------------------------------------------------------

  logic                       walking;
  logic                       is_check;
  logic                       merge_q;
  logic [                1:0] rd_pipe_q;
  logic [       WordBits-1:0] mask_c1_q;
  logic [       WordBits-1:0] mask_c2_q;
  logic [       WordBits-1:0] ram_rdata;
  logic                       word_read;
  logic                       word_write;
  logic                       word_step;
  logic                       merge_back;
  logic [       WordBits-1:0] word_merged;
  logic [RecordAddrWidth-1:0] init_word_q;
  logic                       init_last;

  assign walking    = (state_q == RBucket) || (state_q == RMember);
  assign is_check   = op_q == OpCheck;
  assign merge_back = merge_q && rd_pipe_q[1];
  assign init_last  = init_word_q == RecordAddrWidth'(RecordWords - 1);

  // A check reads every word. A set or clear writes a whole word at once, and
  // reads a partial word first and writes it back merged when the data returns.
  assign word_read  = walking && !merge_q && (is_check || !mask_full);
  assign word_write = walking && (merge_back || (!is_check && !merge_q && mask_full));
  assign word_step  = walking && (is_check || word_write);

  always_comb begin
    word_merged = ram_rdata;
    if (op_q == OpSet) word_merged = ram_rdata | mask_c2_q;
    if (op_q == OpClear) word_merged = ram_rdata & ~mask_c2_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= RInit;
      pending_q   <= 1'b0;
      init_word_q <= '0;
      word_q      <= '0;
      merge_q     <= 1'b0;
      overlap_q   <= 1'b0;
    end else begin
      if (op_valid_i) begin
        pending_q <= 1'b1;
      end
      case (state_q)
        RInit: begin
          init_word_q <= init_word_q + 1'b1;
          if (init_last) begin
            state_q <= RIdle;
          end
        end
        RIdle: begin
          if (pending_q) begin
            pending_q <= 1'b0;
            overlap_q <= 1'b0;
            state_q <= bucket_use_q ? RBucket : (member_use_q ? RMember : RDone);
            word_q <= WordIdxWidth'((bucket_use_q ? bucket_first_q : member_first_q) >> WordShift);
          end
        end
        RBucket, RMember: begin
          if (word_read && !is_check) begin
            merge_q <= 1'b1;
          end else if (merge_back) begin
            merge_q <= 1'b0;
          end
          if (word_step) begin
            if (!word_last) begin
              word_q <= word_q + 1'b1;
            end else if (member_phase || !member_use_q) begin
              state_q <= RDrain;
            end else begin
              state_q <= RMember;
              word_q  <= WordIdxWidth'(member_first_q >> WordShift);
            end
          end
        end
        RDrain: begin
          if (rd_pipe_q == '0) begin
            state_q <= RDone;
          end
        end
        default: begin
          state_q <= RIdle;
        end
      endcase

      if (rd_pipe_q[1] && is_check && ((ram_rdata & mask_c2_q) != '0)) begin
        overlap_q <= 1'b1;
      end
    end
  end

  // Masks travel with the reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q <= '0;
      mask_c1_q <= '0;
      mask_c2_q <= '0;
    end else begin
      rd_pipe_q <= {rd_pipe_q[0], word_read};
      if (word_read) begin
        mask_c1_q <= mask;
      end
      if (rd_pipe_q[0]) begin
        mask_c2_q <= mask_c1_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record RAM
  // ---------------------------------------------------------------------------

  logic                       ram_req;
  logic                       ram_we;
  logic [RecordAddrWidth-1:0] ram_addr;
  logic [       WordBits-1:0] ram_wdata;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = word_offset + RecordAddrWidth'(word_q);
    ram_wdata = '0;
    if (state_q == RInit) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_word_q;
    end else if (word_read || word_write) begin
      ram_req = 1'b1;
      ram_we  = word_write;
      if (merge_back) ram_wdata = word_merged;
      else if (op_q == OpSet) ram_wdata = '1;
    end
  end

  gbl_sram_sp #(
      .Depth(RecordWords),
      .Width(WordBits)
  ) u_record (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign done_o    = state_q == RDone;
  assign overlap_o = overlap_q;

endmodule
