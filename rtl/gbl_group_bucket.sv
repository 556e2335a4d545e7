// Bucket rewrite and aging step of the group engine
//
// A bucket pass streams a group's buckets through one decision stage in
// ascending order. A bucket that needs a primary gets the cursor member, the
// lowest slot still below quota, whose row and backup we fetch from the member
// table when the cursor moves on. An aging step visits one bucket: it reads the
// activity entry and the bucket, looks up the primary's row, and moves, marks
// or repairs the bucket. A hit before the write is granted turns a move into a
// repair and drops the mark. A word with bad parity in a member add, remove or
// weight pass cannot be decoded, so we report it and give the bucket a primary
// as if it had no owner; its former owner's count keeps the lost bucket. An
// add or weight pass ends once no member is below quota, because no bucket
// after that point can change.
module gbl_group_bucket
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  logic         [                 2:0] mode_i,
    input  logic                                overlay_i,
    input  logic         [  BucketPtrWidth-1:0] bucket_base_i,
    input  logic         [   Log2SizeWidth-1:0] log2_size_i,
    input  logic         [  BucketPtrWidth-1:0] member_base_i,
    input  logic         [  MemberIdxWidth-1:0] slot_i,
    input  logic         [    ActTimeWidth-1:0] act_time_i,
    input  logic         [    ActTimeWidth-1:0] idle_period_i,
    input  gbl_hit_t                            ovl_hit_i,
    input  gbl_hit_t                            und_hit_i,
    input  logic                                cmd_map_clear_i,
    input  logic                                cmd_map_set_i,
    input  logic         [  MemberIdxWidth-1:0] cmd_map_slot_i,
    input  logic                                cmd_above_load_i,
    input  logic         [MemberLimitWidth-1:0] cmd_above_count_i,
    input  logic                                scan_map_level_i,
    input  logic                                scan_map_clear_i,
    input  logic                                scan_map_set_i,
    input  logic         [  MemberIdxWidth-1:0] scan_map_slot_i,
    input  logic                                scan_above_load_i,
    input  logic         [MemberLimitWidth-1:0] scan_above_count_i,
    input  logic                                map_copy_i,
    input  logic                                map_copy_level_i,
    output logic         [                 1:0] above_any_o,
    output gbl_mnt_req_t                        bkt_req_o,
    input  logic                                bkt_gnt_i,
    // Read data is matched to our own grants, so rvalid is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  gbl_mnt_rsp_t                        bkt_rsp_i,
    output gbl_mnt_req_t                        act_req_o,
    input  logic                                act_gnt_i,
    input  gbl_mnt_rsp_t                        act_rsp_i,
    output gbl_mnt_req_t                        mem_req_o,
    input  logic                                mem_gnt_i,
    input  gbl_mnt_rsp_t                        mem_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                done_o,
    output gbl_perr_t                           perr_o
);

  // Pass modes
  localparam logic [2:0] ModeFill = 3'd0;
  localparam logic [2:0] ModeSwap = 3'd1;
  localparam logic [2:0] ModeAdd = 3'd2;
  localparam logic [2:0] ModeRemove = 3'd3;
  localparam logic [2:0] ModeScan = 3'd4;

  localparam int unsigned BucketWidth = $bits(gbl_bucket_t);
  localparam int unsigned SizeWidth = GroupSizeWidth;

  typedef enum logic [3:0] {
    BIdle,
    BNext,
    BCursor,
    BBackup,
    BDrain,
    BScanRead,
    BScanPrimary,
    BScanTarget,
    BScanWrite,
    BScanCommitOld,
    BScanCommitNew,
    BDone
  } bucket_state_e;

  bucket_state_e                      state_q;

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------

  logic          [               2:0] mode_q;
  logic                               overlay_q;
  logic          [BucketPtrWidth-1:0] bucket_base_q;
  logic          [     SizeWidth-1:0] size_q;
  logic          [BucketPtrWidth-1:0] member_base_q;
  logic          [MemberIdxWidth-1:0] slot_q;
  logic                               reads_bucket;
  logic                               scan_mode;
  logic          [     SizeWidth-1:0] proc_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q        <= ModeFill;
      overlay_q     <= 1'b0;
      bucket_base_q <= '0;
      size_q        <= '0;
      member_base_q <= '0;
      slot_q        <= '0;
    end else if (start_i) begin
      mode_q        <= mode_i;
      overlay_q     <= overlay_i;
      bucket_base_q <= bucket_base_i;
      size_q        <= (mode_i == ModeScan) ? SizeWidth'(1) : SizeWidth'(1) << log2_size_i;
      member_base_q <= member_base_i;
      slot_q        <= slot_i;
    end
  end

  assign reads_bucket = (mode_q == ModeAdd) || (mode_q == ModeRemove);
  assign scan_mode    = (mode_q == ModeScan);

  // ---------------------------------------------------------------------------
  // Below-quota bitmaps and above-quota counts
  // ---------------------------------------------------------------------------

  logic                      below_any;
  logic [MemberIdxWidth-1:0] below_first;
  logic                      map_drop;
  logic [MemberIdxWidth-1:0] map_drop_slot;
  logic                      above_drop;

  gbl_group_quota_map u_quota_map (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .scan_i            (mode_i == ModeScan),
      .level_i           (overlay_i),
      .cmd_clear_i       (cmd_map_clear_i),
      .cmd_set_i         (cmd_map_set_i),
      .cmd_slot_i        (cmd_map_slot_i),
      .cmd_above_load_i  (cmd_above_load_i),
      .cmd_above_count_i (cmd_above_count_i),
      .scan_level_i      (scan_map_level_i),
      .scan_clear_i      (scan_map_clear_i),
      .scan_set_i        (scan_map_set_i),
      .scan_slot_i       (scan_map_slot_i),
      .scan_above_load_i (scan_above_load_i),
      .scan_above_count_i(scan_above_count_i),
      .copy_i            (map_copy_i),
      .copy_level_i      (map_copy_level_i),
      .drop_i            (map_drop),
      .drop_slot_i       (map_drop_slot),
      .above_drop_i      (above_drop),
      .below_any_o       (below_any),
      .below_first_o     (below_first),
      .above_any_o       (above_any_o)
  );

  // ---------------------------------------------------------------------------
  // Member table port and lookups
  // ---------------------------------------------------------------------------

  logic                                 mem_wr_pend_q;
  logic                                 mem_wr_set;
  logic            [MemberIdxWidth-1:0] mem_wr_set_slot;
  gbl_member_t                          mem_wr_set_row;
  logic                                 lookup_start;
  logic            [MemberIdxWidth-1:0] lookup_slot;
  logic                                 lookup_idle;
  logic                                 lookup_done;
  logic            [MemberIdxWidth-1:0] lookup_slot_q;
  gbl_member_t                          lookup_row_q;
  gbl_member_ref_t                      lookup_alt_q;
  logic                                 rsp_back;
  logic                                 rsp_bad;
  logic            [MemberIdxWidth-1:0] mem_rd_slot;

  gbl_group_member_port u_member_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .member_base_i (member_base_q),
      .wr_set_i      (mem_wr_set),
      .wr_slot_i     (mem_wr_set_slot),
      .wr_row_i      (mem_wr_set_row),
      .wr_pend_o     (mem_wr_pend_q),
      .lookup_start_i(lookup_start),
      .lookup_slot_i (lookup_slot),
      .lookup_idle_o (lookup_idle),
      .lookup_done_o (lookup_done),
      .lookup_slot_o (lookup_slot_q),
      .lookup_row_o  (lookup_row_q),
      .lookup_alt_o  (lookup_alt_q),
      .rsp_back_o    (rsp_back),
      .rsp_bad_o     (rsp_bad),
      .rd_slot_o     (mem_rd_slot),
      .mem_req_o     (mem_req_o),
      .mem_gnt_i     (mem_gnt_i),
      .mem_rsp_i     (mem_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Bucket table port and read stream
  // ---------------------------------------------------------------------------

  logic                        bkt_wr_pend_q;
  logic                        bkt_wr_busy;
  logic                        bkt_wr_set;
  logic                        bkt_wr_set_move;
  gbl_bucket_t                 bkt_wr_set_word;
  logic                        bkt_moved;
  logic                        bkt_rd_load;
  logic                        bkt_rd_back;
  logic                        bkt_rd_busy;
  logic                        stream_on;
  logic                        buf_pop;
  logic                        head_valid;
  // The word's own parity bit is left to the bound checker, which checks the
  // buffer's parity verdict against it
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [BucketWidth:0] head_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        head_bad;
  logic                        scan_rd_want_q;
  logic                        cancel_q;
  logic                        scan_cancel;
  logic                        cand_hit;
  gbl_hit_t                    level_hit;
  gbl_bucket_t                 scan_repair_q;
  logic                        scan_repair_need_q;

  assign level_hit = overlay_q ? ovl_hit_i : und_hit_i;
  assign scan_cancel = cancel_q || cand_hit;
  assign stream_on   = reads_bucket &&
      ((state_q == BNext) || (state_q == BCursor) || (state_q == BBackup));

  gbl_group_bucket_port u_bucket_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .stream_on_i   (stream_on),
      .reads_bucket_i(reads_bucket),
      .scan_mode_i   (scan_mode),
      .size_i        (size_q),
      .bucket_base_i (bucket_base_q),
      .wr_addr_i     (bucket_base_q + BucketPtrWidth'(proc_offset_q)),
      .wr_set_i      (bkt_wr_set),
      .wr_move_i     (bkt_wr_set_move),
      .wr_word_i     (bkt_wr_set_word),
      .scan_rd_want_i(scan_rd_want_q),
      .hit_valid_i   (level_hit.valid),
      .cand_hit_i    (cand_hit),
      .cancel_i      (cancel_q),
      .repair_word_i (scan_repair_q),
      .repair_need_i (scan_repair_need_q),
      .buf_pop_i     (buf_pop),
      .wr_pend_o     (bkt_wr_pend_q),
      .wr_busy_o     (bkt_wr_busy),
      .move_granted_o(bkt_moved),
      .rd_load_o     (bkt_rd_load),
      .rd_back_o     (bkt_rd_back),
      .rd_busy_o     (bkt_rd_busy),
      .head_valid_o  (head_valid),
      .head_word_o   (head_word),
      .head_bad_o    (head_bad),
      .bkt_req_o     (bkt_req_o),
      .bkt_gnt_i     (bkt_gnt_i),
      .bkt_rsp_i     (bkt_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Cursor: the lowest member below quota, with its row and backup
  // ---------------------------------------------------------------------------

  logic                                 cur_valid_q;
  logic            [MemberIdxWidth-1:0] cur_slot_q;
  gbl_member_t                          cur_row_q;
  gbl_member_ref_t                      cur_alt_q;
  logic                                 cur_dirty_q;
  logic                                 cur_take;
  logic                                 cur_full;
  logic                                 cur_load;
  gbl_member_ref_t                      cur_ref;

  assign cur_ref.valid  = 1'b1;
  assign cur_ref.slot   = cur_slot_q;
  assign cur_ref.target = cur_row_q.target;
  assign cur_full       = (cur_row_q.count + 1'b1) >= cur_row_q.quota;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_slot_q  <= '0;
      cur_row_q   <= '0;
      cur_alt_q   <= '0;
      cur_dirty_q <= 1'b0;
    end else if (start_i) begin
      cur_valid_q <= 1'b0;
      cur_dirty_q <= 1'b0;
    end else if (cur_load) begin
      cur_valid_q <= 1'b1;
      cur_slot_q  <= lookup_slot_q;
      cur_row_q   <= lookup_row_q;
      cur_alt_q   <= lookup_alt_q;
      cur_dirty_q <= 1'b0;
    end else if (cur_take) begin
      cur_row_q.count <= cur_row_q.count + 1'b1;
      cur_dirty_q     <= !cur_full;
      cur_valid_q     <= !cur_full;
    end else if (mem_wr_set && (state_q == BDrain)) begin
      cur_dirty_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Aging candidate and activity entry
  // ---------------------------------------------------------------------------

  logic                 act_wr_set;
  logic                 act_back_q;
  logic                 scan_act_bad;
  logic                 bucket_idle;
  logic                 activity_marked;
  logic                 act_busy;
  logic                 bkt_back_q;
  logic [BucketWidth:0] scan_word_q;

  gbl_group_activity_port u_activity_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .scan_start_i (mode_i == ModeScan),
      .step_end_i   (state_q == BDone),
      .bucket_i     (bucket_base_q),
      .hit_i        (level_hit),
      .act_time_i   (act_time_i),
      .idle_period_i(idle_period_i),
      .mark_set_i   (act_wr_set),
      .cand_hit_o   (cand_hit),
      .cancel_o     (cancel_q),
      .back_o       (act_back_q),
      .bad_o        (scan_act_bad),
      .idle_o       (bucket_idle),
      .marked_o     (activity_marked),
      .busy_o       (act_busy),
      .act_req_o    (act_req_o),
      .act_gnt_i    (act_gnt_i),
      .act_rsp_i    (act_rsp_i)
  );

  // Bucket word of the aging step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkt_back_q     <= 1'b0;
      scan_word_q    <= '0;
      scan_rd_want_q <= 1'b0;
    end else if (start_i) begin
      bkt_back_q     <= 1'b0;
      scan_rd_want_q <= mode_i == ModeScan;
    end else begin
      if (bkt_rd_back && scan_mode) begin
        bkt_back_q  <= 1'b1;
        scan_word_q <= bkt_rsp_i.rdata[BucketWidth:0];
      end
      if (bkt_rd_load) begin
        scan_rd_want_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision stage
  // ---------------------------------------------------------------------------

  gbl_bucket_t old_word;
  logic        old_bad;
  logic        needs_primary;
  logic        needs_backup;
  logic        always_write;
  gbl_bucket_t new_word;
  gbl_bucket_t scan_old;
  logic        scan_old_bad;
  logic        scan_move_q;
  logic        scan_move_ok;
  logic        scan_moved_q;
  gbl_member_t scan_primary_q;
  gbl_perr_t   perr_q;

  assign old_word = gbl_bucket_t'(head_word[BucketWidth-1:0]);
  assign old_bad = head_bad;
  assign always_write = (mode_q == ModeFill) || (mode_q == ModeSwap);
  always_comb begin
    case (mode_q)
      ModeSwap: needs_primary = 1'b1;
      ModeAdd: needs_primary = old_bad || !old_word.primary.valid;
      ModeRemove:
      needs_primary = old_bad || (old_word.primary.valid && (old_word.primary.slot == slot_q));
      default: needs_primary = 1'b0;
    endcase
  end
  assign needs_backup = (mode_q == ModeRemove) && !old_bad && old_word.primary.valid &&
      old_word.backup.valid && (old_word.backup.slot == slot_q);

  assign scan_old = gbl_bucket_t'(scan_word_q[BucketWidth-1:0]);
  assign scan_old_bad = ^scan_word_q;
  assign scan_move_ok = bucket_idle && (lookup_row_q.count > lookup_row_q.quota) && below_any &&
      !scan_cancel;

  // Next primary and backup of the head bucket
  always_comb begin
    new_word = old_word;
    if (mode_q == ModeFill) begin
      new_word = '0;
    end else if (needs_primary) begin
      if (cur_valid_q) begin
        new_word.primary = cur_ref;
        new_word.backup  = cur_alt_q;
      end else begin
        new_word = '0;
      end
    end
  end

  logic head_ready;
  logic pass_end;

  assign pass_end = (state_q == BNext) && ((proc_offset_q == size_q) ||
                                           ((mode_q == ModeAdd) && !below_any && !cur_valid_q));
  assign head_ready = (state_q == BNext) && !pass_end && head_valid && !bkt_wr_pend_q &&
      !mem_wr_pend_q;

  always_comb begin
    bkt_wr_set      = 1'b0;
    bkt_wr_set_move = 1'b0;
    bkt_wr_set_word = new_word;
    buf_pop         = 1'b0;
    cur_take        = 1'b0;
    lookup_start    = 1'b0;
    lookup_slot     = below_first;
    cur_load        = 1'b0;
    mem_wr_set      = 1'b0;
    mem_wr_set_slot = cur_slot_q;
    mem_wr_set_row  = cur_row_q;
    map_drop        = 1'b0;
    map_drop_slot   = cur_slot_q;
    above_drop      = 1'b0;
    act_wr_set      = 1'b0;
    case (state_q)
      BNext: begin
        if (head_ready) begin
          if (needs_primary && !cur_valid_q && below_any) begin
            lookup_start = 1'b1;
            lookup_slot  = below_first;
          end else if (needs_primary) begin
            buf_pop    = reads_bucket;
            bkt_wr_set = always_write || old_bad || (new_word != old_word);
            if (cur_valid_q) begin
              cur_take = 1'b1;
              if (cur_full) begin
                mem_wr_set           = 1'b1;
                mem_wr_set_row.count = cur_row_q.count + 1'b1;
                map_drop             = 1'b1;
              end
            end
          end else if (needs_backup) begin
            lookup_start = 1'b1;
            lookup_slot  = old_word.primary.slot;
          end else begin
            buf_pop    = reads_bucket;
            bkt_wr_set = always_write;
          end
        end
      end
      BCursor: begin
        cur_load = lookup_done;
      end
      BBackup: begin
        if (lookup_idle && !bkt_wr_pend_q) begin
          bkt_wr_set             = 1'b1;
          bkt_wr_set_word        = old_word;
          bkt_wr_set_word.backup = lookup_alt_q;
          buf_pop                = 1'b1;
        end
      end
      BDrain: begin
        if (cur_valid_q && cur_dirty_q && !mem_wr_pend_q) begin
          mem_wr_set = 1'b1;
        end
      end
      BScanRead: begin
        if (act_back_q && bkt_back_q && !scan_act_bad && !scan_old_bad &&
            (scan_old.primary.valid || below_any)) begin
          lookup_start = 1'b1;
          lookup_slot  = scan_old.primary.valid ? scan_old.primary.slot : below_first;
        end
      end
      BScanPrimary: begin
        if (lookup_done && scan_old.primary.valid) begin
          if (scan_move_ok) begin
            lookup_start = 1'b1;
            lookup_slot  = below_first;
          end else begin
            if (lookup_alt_q != scan_old.backup) begin
              bkt_wr_set             = 1'b1;
              bkt_wr_set_word        = scan_old;
              bkt_wr_set_word.backup = lookup_alt_q;
            end
            act_wr_set = bucket_idle && !activity_marked && !scan_cancel;
          end
        end
      end
      BScanTarget: begin
        if (lookup_done) begin
          bkt_wr_set                     = 1'b1;
          bkt_wr_set_move                = 1'b1;
          bkt_wr_set_word                = scan_old;
          bkt_wr_set_word.primary.valid  = 1'b1;
          bkt_wr_set_word.primary.slot   = lookup_slot_q;
          bkt_wr_set_word.primary.target = lookup_row_q.target;
          bkt_wr_set_word.backup         = lookup_alt_q;
        end
      end
      BScanCommitOld: begin
        if (!mem_wr_pend_q) begin
          mem_wr_set           = 1'b1;
          mem_wr_set_slot      = scan_old.primary.slot;
          mem_wr_set_row       = scan_primary_q;
          mem_wr_set_row.count = scan_primary_q.count - 1'b1;
          above_drop           = (scan_primary_q.count - 1'b1) == scan_primary_q.quota;
        end
      end
      BScanCommitNew: begin
        if (!mem_wr_pend_q) begin
          mem_wr_set           = 1'b1;
          mem_wr_set_slot      = lookup_slot_q;
          mem_wr_set_row       = lookup_row_q;
          mem_wr_set_row.count = lookup_row_q.count + 1'b1;
          map_drop             = (lookup_row_q.count + 1'b1) >= lookup_row_q.quota;
          map_drop_slot        = lookup_slot_q;
        end
      end
      default: begin
      end
    endcase
  end

  // Offsets of the decision stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proc_offset_q <= '0;
    end else if (start_i) begin
      proc_offset_q <= '0;
    end else if (buf_pop || (bkt_wr_set && !reads_bucket && !scan_mode)) begin
      proc_offset_q <= proc_offset_q + 1'b1;
    end
  end

  // Aging step state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_move_q        <= 1'b0;
      scan_primary_q     <= '0;
      scan_repair_q      <= '0;
      scan_repair_need_q <= 1'b0;
      scan_moved_q       <= 1'b0;
    end else if (start_i) begin
      scan_move_q        <= 1'b0;
      scan_repair_need_q <= 1'b0;
      scan_moved_q       <= 1'b0;
    end else begin
      if (state_q == BScanPrimary && lookup_done) begin
        scan_primary_q       <= lookup_row_q;
        scan_move_q          <= scan_move_ok;
        scan_repair_q        <= scan_old;
        scan_repair_q.backup <= lookup_alt_q;
        scan_repair_need_q   <= lookup_alt_q != scan_old.backup;
      end
      if (bkt_moved) begin
        scan_moved_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  logic writes_idle;

  assign writes_idle = !bkt_wr_busy && !mem_wr_pend_q && !mem_req_o.valid && !act_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BIdle;
    end else begin
      case (state_q)
        BIdle: begin
          if (start_i) begin
            state_q <= (mode_i == ModeScan) ? BScanRead : BNext;
          end
        end
        BNext: begin
          if (pass_end) begin
            state_q <= BDrain;
          end else if (lookup_start) begin
            state_q <= needs_primary ? BCursor : BBackup;
          end
        end
        BCursor: begin
          if (lookup_done) state_q <= BNext;
        end
        BBackup: begin
          if (bkt_wr_set) state_q <= BNext;
        end
        BDrain: begin
          if (!(cur_valid_q && cur_dirty_q) && writes_idle && !bkt_rd_busy) begin
            state_q <= BDone;
          end
        end
        BScanRead: begin
          if (act_back_q && bkt_back_q) begin
            if (scan_act_bad || scan_old_bad) begin
              state_q <= BDone;
            end else if (scan_old.primary.valid || below_any) begin
              state_q <= scan_old.primary.valid ? BScanPrimary : BScanTarget;
            end else begin
              state_q <= BDone;
            end
          end
        end
        BScanPrimary: begin
          if (lookup_done) begin
            state_q <= lookup_start ? BScanTarget : BScanWrite;
          end
        end
        BScanTarget: begin
          if (lookup_done) state_q <= BScanWrite;
        end
        BScanWrite: begin
          if (writes_idle) begin
            if (!scan_moved_q) begin
              state_q <= BDone;
            end else begin
              state_q <= scan_move_q ? BScanCommitOld : BScanCommitNew;
            end
          end
        end
        BScanCommitOld: begin
          if (mem_wr_set) state_q <= BScanCommitNew;
        end
        BScanCommitNew: begin
          if (mem_wr_set) state_q <= BDrain;
        end
        default: begin
          state_q <= BIdle;
        end
      endcase
    end
  end

  // Parity reports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q <= '0;
    end else begin
      perr_q.valid <= 1'b0;
      if (buf_pop && old_bad) begin
        perr_q.valid    <= 1'b1;
        perr_q.table_id <= overlay_q ? TblOvlBucket : TblUndBucket;
        perr_q.addr     <= MntAddrWidth'(bucket_base_q + BucketPtrWidth'(proc_offset_q));
      end else if (state_q == BScanRead && act_back_q && bkt_back_q &&
                   (scan_act_bad || scan_old_bad)) begin
        perr_q.valid <= 1'b1;
        perr_q.table_id <= scan_act_bad ? (overlay_q ? TblOvlActivity : TblUndActivity) :
            (overlay_q ? TblOvlBucket : TblUndBucket);
        perr_q.addr <= MntAddrWidth'(bucket_base_q);
      end else if (rsp_back && rsp_bad) begin
        perr_q.valid    <= 1'b1;
        perr_q.table_id <= overlay_q ? TblOvlMember : TblUndMember;
        perr_q.addr     <= MntAddrWidth'(member_base_q + BucketPtrWidth'(mem_rd_slot));
      end
    end
  end

  assign done_o = (state_q == BDone);
  assign perr_o = perr_q;

endmodule
