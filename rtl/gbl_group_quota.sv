// Member-table passes of the group engine: quotas, backup choices and clears
//
// We walk a group's member rows twice, from the highest slot down. The first
// pass only reads: it checks parity, sums the weights and finds what the
// wrap-around of rule B needs (the top run of members on one port, the lowest
// member off that port). The second pass divides out each member's bound,
// derives the quota of the member above it, picks its backup and writes the rows
// back, so a command that fails in the first pass has changed nothing. The
// change a command makes to its own slot is applied to the rows as they are
// read, and written in the second pass. A pause holds back the table requests
// of either pass. A drop ends either pass at once and discards a row write not
// yet granted, which leaves every row it has not rewritten as it was.
module gbl_group_quota
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  logic                                clear_i,
    input  logic                                pause_i,
    input  logic                                drop_i,
    input  logic         [                 1:0] subst_i,
    input  logic                                ports_i,
    input  logic                                reset_counts_i,
    input  logic                                overlay_i,
    input  logic         [  BucketPtrWidth-1:0] member_base_i,
    input  logic         [MemberLimitWidth-1:0] member_limit_i,
    input  logic         [   Log2SizeWidth-1:0] log2_size_i,
    input  logic         [  MemberIdxWidth-1:0] slot_i,
    input  logic         [                15:0] target_i,
    input  logic         [     WeightWidth-1:0] weight_i,
    output gbl_mnt_req_t                        mem_req_o,
    input  logic                                mem_gnt_i,
    input  gbl_mnt_rsp_t                        mem_rsp_i,
    output gbl_mnt_req_t                        nh_req_o,
    input  logic                                nh_gnt_i,
    input  gbl_mnt_rsp_t                        nh_rsp_i,
    output logic                                map_clear_o,
    output logic                                map_set_o,
    output logic         [  MemberIdxWidth-1:0] map_slot_o,
    output logic                                quiet_o,
    output logic                                done_o,
    output logic                                parity_o,
    output logic                                slot_valid_o,
    output logic                                any_before_o,
    output logic                                any_after_o,
    output logic         [MemberLimitWidth-1:0] above_count_o,
    output gbl_perr_t                           perr_o
);

  // Substitution of the command's own slot
  localparam logic [1:0] SubstNone = 2'd0;
  localparam logic [1:0] SubstAdd = 2'd1;
  localparam logic [1:0] SubstRemove = 2'd2;
  localparam logic [1:0] SubstWeight = 2'd3;

  localparam int unsigned KeyWidth = (PortIdWidth > MemberIdxWidth) ? PortIdWidth : MemberIdxWidth;
  localparam int unsigned WeightSumWidth = WeightWidth + MemberIdxWidth;
  localparam int unsigned NumWidth = WeightSumWidth + GroupLog2Max + 2;
  localparam int unsigned DenWidth = WeightSumWidth + 1;
  localparam int unsigned SlotCountWidth = MemberLimitWidth;

  typedef enum logic [2:0] {
    QIdle,
    QPassRead,
    QPassWrite,
    QLast,
    QClear,
    QFinish
  } quota_state_e;

  typedef enum logic [1:0] {
    YTake,
    YDivide,
    YWrite
  } write_step_e;

  quota_state_e                      state_q;
  write_step_e                       step_q;

  // Job, held for the whole walk
  logic         [               1:0] subst_q;
  logic                              ports_q;
  logic                              reset_counts_q;
  logic                              overlay_q;
  logic         [BucketPtrWidth-1:0] member_base_q;
  logic         [SlotCountWidth-1:0] member_limit_q;
  logic         [ Log2SizeWidth-1:0] log2_size_q;
  logic         [MemberIdxWidth-1:0] slot_q;
  logic         [              15:0] target_q;
  logic         [   WeightWidth-1:0] weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      subst_q        <= SubstNone;
      ports_q        <= 1'b0;
      reset_counts_q <= 1'b0;
      overlay_q      <= 1'b0;
      member_base_q  <= '0;
      member_limit_q <= '0;
      log2_size_q    <= '0;
      slot_q         <= '0;
      target_q       <= '0;
      weight_q       <= '0;
    end else if (start_i) begin
      subst_q        <= subst_i;
      ports_q        <= ports_i && !clear_i;
      reset_counts_q <= reset_counts_i;
      overlay_q      <= overlay_i;
      member_base_q  <= member_base_i;
      member_limit_q <= member_limit_i;
      log2_size_q    <= log2_size_i;
      slot_q         <= slot_i;
      target_q       <= target_i;
      weight_q       <= weight_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Row fetch
  // ---------------------------------------------------------------------------

  logic                             walking;
  logic                             pass_read_end;
  logic                             first_take;
  logic                             second_take;
  logic                             item_take;
  logic                             stop_after_read;
  logic                             wr_set;
  logic        [BucketPtrWidth-1:0] wr_set_addr;
  gbl_member_t                      wr_set_row;
  logic                             wr_pend;
  logic                             port_idle;
  logic                             item_valid;
  logic        [MemberIdxWidth-1:0] item_slot;
  gbl_member_t                      item_row;
  logic                             item_before;
  logic                             item_bad;
  logic        [      KeyWidth-1:0] item_key;

  assign walking = (state_q == QPassRead) || (state_q == QPassWrite);

  gbl_group_member_fetch #(
      .KeyWidth(KeyWidth)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .clear_i       (clear_i),
      .start_limit_i (member_limit_i),
      .walking_i     (walking),
      .reread_i      ((state_q == QPassRead) && pass_read_end),
      .hold_i        ((state_q == QPassWrite) && stop_after_read),
      .pause_i       (pause_i),
      .drop_i        (drop_i),
      .subst_i       (subst_q),
      .ports_i       (ports_q),
      .overlay_i     (overlay_q),
      .member_base_i (member_base_q),
      .member_limit_i(member_limit_q),
      .slot_i        (slot_q),
      .target_i      (target_q),
      .weight_i      (weight_q),
      .wr_set_i      (wr_set),
      .wr_addr_i     (wr_set_addr),
      .wr_row_i      (wr_set_row),
      .wr_pend_o     (wr_pend),
      .port_idle_o   (port_idle),
      .quiet_o       (quiet_o),
      .item_take_i   (item_take),
      .item_valid_o  (item_valid),
      .item_slot_o   (item_slot),
      .item_row_o    (item_row),
      .item_before_o (item_before),
      .item_bad_o    (item_bad),
      .item_key_o    (item_key),
      .mem_req_o     (mem_req_o),
      .mem_gnt_i     (mem_gnt_i),
      .mem_rsp_i     (mem_rsp_i),
      .nh_req_o      (nh_req_o),
      .nh_gnt_i      (nh_gnt_i),
      .nh_rsp_i      (nh_rsp_i),
      .perr_o        (perr_o)
  );

  // ---------------------------------------------------------------------------
  // First pass: weights, parity and the wrap of rule B
  // ---------------------------------------------------------------------------

  logic [WeightSumWidth-1:0] weight_sum_q;
  logic                      error_q;
  logic                      slot_valid_q;
  logic                      any_before_q;
  logic                      any_after_q;
  logic                      top_seen_q;
  logic [      KeyWidth-1:0] top_key_q;
  logic                      suffix_open_q;
  logic [MemberIdxWidth-1:0] suffix_low_q;
  logic                      off_valid_q;
  logic [MemberIdxWidth-1:0] off_slot_q;
  logic [MemberIdxWidth-1:0] lowest_q;
  logic [SlotCountWidth-1:0] items_left_q;

  assign first_take = (state_q == QPassRead) && item_valid;
  assign pass_read_end = first_take && (items_left_q == SlotCountWidth'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_sum_q  <= '0;
      error_q       <= 1'b0;
      slot_valid_q  <= 1'b0;
      any_before_q  <= 1'b0;
      any_after_q   <= 1'b0;
      top_seen_q    <= 1'b0;
      top_key_q     <= '0;
      suffix_open_q <= 1'b0;
      suffix_low_q  <= '0;
      off_valid_q   <= 1'b0;
      off_slot_q    <= '0;
      lowest_q      <= '0;
    end else if (start_i) begin
      weight_sum_q  <= '0;
      error_q       <= 1'b0;
      slot_valid_q  <= 1'b0;
      any_before_q  <= 1'b0;
      any_after_q   <= 1'b0;
      top_seen_q    <= 1'b0;
      suffix_open_q <= 1'b0;
      off_valid_q   <= 1'b0;
    end else if (first_take) begin
      if (item_bad) begin
        error_q <= 1'b1;
      end
      if (item_slot == slot_q) begin
        slot_valid_q <= item_before;
      end
      if (item_before) begin
        any_before_q <= 1'b1;
      end
      if (item_row.valid) begin
        any_after_q  <= 1'b1;
        weight_sum_q <= weight_sum_q + WeightSumWidth'(item_row.weight);
        lowest_q     <= item_slot;
        if (!top_seen_q) begin
          top_seen_q    <= 1'b1;
          top_key_q     <= item_key;
          suffix_open_q <= 1'b1;
          suffix_low_q  <= item_slot;
        end else begin
          if (suffix_open_q && item_key == top_key_q) begin
            suffix_low_q <= item_slot;
          end else begin
            suffix_open_q <= 1'b0;
          end
          if (item_key != top_key_q) begin
            off_valid_q <= 1'b1;
            off_slot_q  <= item_slot;
          end
        end
      end
    end
  end

  // The command's own checks come from the first pass

  always_comb begin
    stop_after_read = error_q;
    if (subst_q == SubstAdd && slot_valid_q) stop_after_read = 1'b1;
    if ((subst_q == SubstRemove || subst_q == SubstWeight) && !slot_valid_q) begin
      stop_after_read = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Second pass: bounds, quotas, backups and row writes
  // ---------------------------------------------------------------------------

  logic [WeightSumWidth-1:0] weight_above_q;
  logic [WeightSumWidth-1:0] weight_cum;
  logic [      NumWidth-1:0] numerator_shift_q;
  logic [      NumWidth-1:0] numerator_q;
  logic [      DenWidth-1:0] denominator;
  logic                      div_start;
  logic                      div_busy;
  logic                      div_done;
  logic [GroupSizeWidth-1:0] div_quotient;
  logic [GroupSizeWidth-1:0] bound_now_q;

  assign weight_cum  = weight_sum_q - weight_above_q;
  assign denominator = {weight_sum_q, 1'b0};

  // The numerator's shift and its add take a clock each before the divider.
  // Their inputs last changed with the previous member's take, at least a
  // division earlier, so the register is current at every start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      numerator_shift_q <= '0;
      numerator_q       <= '0;
    end else begin
      numerator_shift_q <= NumWidth'(weight_cum) << (32'(log2_size_q) + 1);
      numerator_q       <= numerator_shift_q + NumWidth'(weight_sum_q);
    end
  end

  gbl_group_divider #(
      .NumWidth (NumWidth),
      .DenWidth (DenWidth),
      .QuotWidth(GroupSizeWidth)
  ) u_divider (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (div_start),
      .numerator_i  (numerator_q),
      .denominator_i(denominator),
      .busy_o       (div_busy),
      .done_o       (div_done),
      .quotient_o   (div_quotient)
  );

  // Neighbours above the current slot
  logic                             above_valid_q;
  logic        [MemberIdxWidth-1:0] above_slot_q;
  logic        [      KeyWidth-1:0] above_key_q;
  logic                             above_alt_valid_q;
  logic        [MemberIdxWidth-1:0] above_alt_slot_q;

  // Member whose quota waits for the bound of the next valid slot below
  logic                             held_valid_q;
  logic        [MemberIdxWidth-1:0] held_slot_q;
  gbl_member_t                      held_row_q;
  logic        [GroupSizeWidth-1:0] held_bound_q;

  // Current item
  logic                             cur_alt_valid;
  logic        [MemberIdxWidth-1:0] cur_alt_slot;
  gbl_member_t                      cur_row_q;
  logic        [MemberIdxWidth-1:0] cur_slot_q;

  // Rule B for the current item
  always_comb begin
    cur_alt_valid = item_row.alt_valid;
    cur_alt_slot  = item_row.alt_slot;
    if (ports_q) begin
      cur_alt_valid = 1'b0;
      cur_alt_slot  = '0;
      if (item_slot >= suffix_low_q) begin
        if (off_valid_q) begin
          cur_alt_valid = 1'b1;
          cur_alt_slot  = off_slot_q;
        end else if (above_valid_q) begin
          cur_alt_valid = 1'b1;
          cur_alt_slot  = above_slot_q;
        end else if (lowest_q != item_slot) begin
          cur_alt_valid = 1'b1;
          cur_alt_slot  = lowest_q;
        end
      end else if (above_key_q != item_key) begin
        cur_alt_valid = 1'b1;
        cur_alt_slot  = above_slot_q;
      end else begin
        cur_alt_valid = above_alt_valid_q;
        cur_alt_slot  = above_alt_slot_q;
      end
    end
  end

  logic                             held_write;
  logic        [GroupSizeWidth-1:0] held_quota;
  logic        [GroupSizeWidth-1:0] bound_below;
  gbl_member_t                      held_row_out;
  logic        [SlotCountWidth-1:0] above_count_q;
  logic                             clear_write;
  logic        [SlotCountWidth-1:0] clear_left_q;
  logic        [MemberIdxWidth-1:0] clear_slot_q;

  assign second_take = (state_q == QPassWrite) && (step_q == YTake) && item_valid && !wr_pend;
  assign div_start   = second_take && item_row.valid && (weight_sum_q != '0);

  // The held member's quota is its bound less the bound of the next member below
  assign bound_below = (state_q == QLast) ? '0 : bound_now_q;
  assign held_quota  = held_bound_q - bound_below;

  always_comb begin
    held_row_out       = held_row_q;
    held_row_out.quota = held_quota;
  end

  assign held_write  = held_valid_q && !wr_pend &&
      (((state_q == QPassWrite) && (step_q == YWrite)) || (state_q == QLast));
  assign clear_write = (state_q == QClear) && !wr_pend && (clear_left_q != '0);

  // Row writes
  always_comb begin
    wr_set      = 1'b0;
    wr_set_addr = '0;
    wr_set_row  = '0;
    if (held_write) begin
      wr_set      = 1'b1;
      wr_set_addr = member_base_q + BucketPtrWidth'(held_slot_q);
      wr_set_row  = held_row_out;
    end else if (second_take && !item_row.valid && item_slot == slot_q &&
                 subst_q != SubstNone) begin
      wr_set      = 1'b1;
      wr_set_addr = member_base_q + BucketPtrWidth'(item_slot);
      wr_set_row  = item_row;
    end else if (clear_write) begin
      wr_set      = 1'b1;
      wr_set_addr = member_base_q + BucketPtrWidth'(clear_slot_q);
      wr_set_row  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_left_q <= '0;
      clear_slot_q <= '0;
    end else if (start_i) begin
      clear_left_q <= clear_i ? member_limit_i : '0;
      clear_slot_q <= MemberIdxWidth'(member_limit_i - 1'b1);
    end else if (clear_write) begin
      clear_left_q <= clear_left_q - 1'b1;
      clear_slot_q <= clear_slot_q - 1'b1;
    end
  end

  // Quota bitmap and the count of members above quota
  assign map_clear_o = (state_q == QPassRead) && pass_read_end;
  assign map_set_o   = held_write && (held_quota > held_row_q.count);
  assign map_slot_o  = held_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_count_q <= '0;
    end else if (start_i) begin
      above_count_q <= '0;
    end else if (held_write && (held_row_q.count > held_quota)) begin
      above_count_q <= above_count_q + 1'b1;
    end
  end

  // Walk of the second pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_above_q    <= '0;
      bound_now_q       <= '0;
      above_valid_q     <= 1'b0;
      above_slot_q      <= '0;
      above_key_q       <= '0;
      above_alt_valid_q <= 1'b0;
      above_alt_slot_q  <= '0;
      held_valid_q      <= 1'b0;
      held_slot_q       <= '0;
      held_row_q        <= '0;
      held_bound_q      <= '0;
      cur_row_q         <= '0;
      cur_slot_q        <= '0;
    end else if (start_i) begin
      weight_above_q <= '0;
      above_valid_q  <= 1'b0;
      held_valid_q   <= 1'b0;
    end else begin
      if (second_take && item_row.valid) begin
        cur_row_q           <= item_row;
        cur_row_q.alt_valid <= cur_alt_valid;
        cur_row_q.alt_slot  <= cur_alt_slot;
        if (reset_counts_q) begin
          cur_row_q.count <= '0;
        end
        cur_slot_q        <= item_slot;
        weight_above_q    <= weight_above_q + WeightSumWidth'(item_row.weight);
        above_valid_q     <= 1'b1;
        above_slot_q      <= item_slot;
        above_key_q       <= item_key;
        above_alt_valid_q <= cur_alt_valid;
        above_alt_slot_q  <= cur_alt_slot;
        if (weight_sum_q == '0) begin
          bound_now_q <= '0;
        end
      end
      if (div_done) begin
        bound_now_q <= div_quotient;
      end
      if (held_write || ((state_q == QPassWrite) && (step_q == YWrite) && !held_valid_q)) begin
        held_valid_q <= (state_q != QLast);
        held_slot_q  <= cur_slot_q;
        held_row_q   <= cur_row_q;
        held_bound_q <= bound_now_q;
      end
    end
  end

  assign item_take = first_take || second_take;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      items_left_q <= '0;
    end else if (start_i || (state_q == QPassRead && pass_read_end)) begin
      items_left_q <= start_i ? member_limit_i : member_limit_q;
    end else if (item_take) begin
      items_left_q <= items_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= QIdle;
      step_q  <= YTake;
    end else if (drop_i) begin
      state_q <= QIdle;
      step_q  <= YTake;
    end else begin
      case (state_q)
        QIdle: begin
          if (start_i) begin
            state_q <= clear_i ? QClear : QPassRead;
          end
        end
        QPassRead: begin
          if (pass_read_end) begin
            state_q <= QPassWrite;
            step_q  <= YTake;
          end
        end
        QPassWrite: begin
          if (stop_after_read) begin
            state_q <= QFinish;
          end else begin
            case (step_q)
              YTake: begin
                if (second_take) begin
                  step_q <= item_row.valid ? YDivide : YTake;
                  if (!item_row.valid && items_left_q == SlotCountWidth'(1)) begin
                    state_q <= QLast;
                  end
                end
              end
              YDivide: begin
                if (!div_busy) begin
                  step_q <= YWrite;
                end
              end
              default: begin
                if (held_write || !held_valid_q) begin
                  step_q <= YTake;
                  if (items_left_q == '0) begin
                    state_q <= QLast;
                  end
                end
              end
            endcase
          end
        end
        QLast: begin
          if (!held_valid_q && !wr_pend && port_idle) begin
            state_q <= QFinish;
          end
        end
        QClear: begin
          if (clear_left_q == '0 && !wr_pend && port_idle) begin
            state_q <= QFinish;
          end
        end
        default: begin
          state_q <= QIdle;
        end
      endcase
    end
  end

  assign done_o        = (state_q == QFinish);
  assign parity_o      = error_q;
  assign slot_valid_o  = slot_valid_q;
  assign any_before_o  = any_before_q;
  assign any_after_o   = any_after_q;
  assign above_count_o = above_count_q;

endmodule
