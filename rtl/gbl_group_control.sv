// Command and aging-scan sequencer of the group engine
//
// One job runs at a time. A command is checked against its header, its group
// entry and the occupancy record, then runs the member passes and the bucket
// pass it needs, writes the group entry last and completes with the mark of
// its last table write. Between commands the aging scan takes its turn: each
// level's timer asks for one step, which either opens the next valid resilient
// group (its entry and the member passes that set quotas and backups, run by a
// quota unit of the scan's own) or visits one bucket of the open group. An
// opening that keeps a command waiting too long is set aside with its progress
// kept, and goes on at the level's next step. The scan's position is kept in
// gbl_group_scan_walk, and no command sends it back.
module gbl_group_control
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                cmd_valid_i,
    output logic                                cmd_ready_o,
    input  gbl_eng_cmd_t                        cmd_i,
    output logic                                cpl_valid_o,
    input  logic                                cpl_ready_i,
    output gbl_eng_cpl_t                        cpl_o,
    input  logic         [ DrainCountWidth-1:0] admit_count_i,
    input  logic         [ DrainCountWidth-1:0] retire_count_i,
    input  logic         [                31:0] aging_interval_i,
    input  logic                                write_granted_i,
    output gbl_mnt_req_t                        grp_req_o,
    output logic                                grp_overlay_o,
    input  logic                                grp_gnt_i,
    // Read data is matched to our own grants, so rvalid is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  gbl_mnt_rsp_t                        grp_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                quota_start_o,
    output logic                                quota_clear_o,
    output logic         [                 1:0] quota_subst_o,
    output logic                                quota_ports_o,
    output logic                                quota_reset_counts_o,
    output logic                                job_overlay_o,
    output logic         [  BucketPtrWidth-1:0] job_member_base_o,
    output logic         [MemberLimitWidth-1:0] job_member_limit_o,
    output logic         [   Log2SizeWidth-1:0] job_log2_size_o,
    output logic         [  BucketPtrWidth-1:0] job_bucket_base_o,
    output logic         [  MemberIdxWidth-1:0] job_slot_o,
    output logic         [                15:0] job_target_o,
    output logic         [     WeightWidth-1:0] job_weight_o,
    input  logic                                quota_done_i,
    input  logic                                quota_parity_i,
    input  logic                                quota_slot_valid_i,
    input  logic                                quota_any_before_i,
    input  logic                                quota_any_after_i,
    output logic                                scan_quota_start_o,
    output logic                                scan_quota_run_o,
    output logic                                scan_quota_pause_o,
    output logic                                scan_quota_drop_o,
    output logic                                scan_quota_level_o,
    input  logic                                scan_quota_quiet_i,
    input  logic                                scan_quota_done_i,
    input  logic                                scan_quota_parity_i,
    output logic                                cmd_above_load_o,
    output logic                                scan_above_load_o,
    output logic                                map_copy_o,
    output logic                                map_copy_level_o,
    output logic                                bucket_start_o,
    output logic         [                 2:0] bucket_mode_o,
    input  logic                                bucket_done_i,
    input  logic                                bucket_perr_i,
    input  logic         [                 1:0] above_any_i,
    output logic                                region_valid_o,
    output logic         [                 1:0] region_op_o,
    output logic                                region_bucket_use_o,
    output logic         [  BucketPtrWidth-1:0] region_bucket_base_o,
    output logic         [    BucketPtrWidth:0] region_bucket_length_o,
    output logic                                region_member_use_o,
    input  logic                                region_done_i,
    input  logic                                region_overlap_i,
    output gbl_down_wr_t                        down_wr_o,
    output gbl_perr_t                           perr_o,
    output logic         [                31:0] unbalanced_o
);

  localparam int unsigned GroupWidth = $bits(gbl_group_t);
  localparam int unsigned GroupIdxWidth = 12;
  localparam int unsigned FieldWidth = 20;


  // Sub-job codes shared with the quota and bucket units
  localparam logic [1:0] SubstNone = 2'd0;
  localparam logic [1:0] SubstAdd = 2'd1;
  localparam logic [1:0] SubstRemove = 2'd2;
  localparam logic [1:0] SubstWeight = 2'd3;
  localparam logic [2:0] ModeFill = 3'd0;
  localparam logic [2:0] ModeSwap = 3'd1;
  localparam logic [2:0] ModeAdd = 3'd2;
  localparam logic [2:0] ModeRemove = 3'd3;
  localparam logic [2:0] ModeScan = 3'd4;
  localparam logic [1:0] RegionCheck = 2'd0;
  localparam logic [1:0] RegionSet = 2'd1;
  localparam logic [1:0] RegionClear = 2'd2;

  typedef enum logic [4:0] {
    CIdle,
    CGroupRead,
    CGroupWait,
    CCheck,
    CRegionCheck,
    CFreeWait,
    CQuota,
    CBucket,
    CMembers,
    CGroupWrite,
    CRegionClear,
    CRegionSet,
    CComplete,
    SGroupRead,
    SGroupWait,
    SQuota,
    SBucket,
    SEnd
  } control_state_e;

  control_state_e state_q;
  logic           alive_q;

  // Ready only from the clock after reset ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Command fields
  // ---------------------------------------------------------------------------

  gbl_eng_cmd_t cmd_q;
  logic         cmd_take;

  assign cmd_take = cmd_valid_i && cmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (cmd_take) begin
      cmd_q <= cmd_i;
    end
  end

  logic                              is_create;
  logic                              is_delete;
  logic                              is_add;
  logic                              is_remove;
  logic                              is_weight;
  logic                              is_swap;
  logic                              is_member;
  logic       [   GroupIdxWidth-1:0] cmd_group;
  logic       [  BucketPtrWidth-1:0] pay_bucket_base;
  logic       [  BucketPtrWidth-1:0] pay_member_base;
  logic       [MemberLimitWidth-1:0] pay_member_limit;
  logic       [   Log2SizeWidth-1:0] pay_log2_size;
  logic       [                15:0] pay_target;
  logic       [     WeightWidth-1:0] pay_weight;
  logic       [  MemberIdxWidth-1:0] pay_slot;
  logic                              group_in_range;
  logic                              create_in_range;
  logic                              swap_in_range;
  logic                              member_in_range;
  gbl_group_t                        entry_q;
  gbl_group_t                        entry_new;

  gbl_group_decode #(
      .GroupIdxWidth(GroupIdxWidth),
      .FieldWidth   (FieldWidth)
  ) u_decode (
      .cmd_i            (cmd_q),
      .entry_i          (entry_q),
      .is_create_o      (is_create),
      .is_delete_o      (is_delete),
      .is_add_o         (is_add),
      .is_remove_o      (is_remove),
      .is_weight_o      (is_weight),
      .is_swap_o        (is_swap),
      .is_member_o      (is_member),
      .group_o          (cmd_group),
      .bucket_base_o    (pay_bucket_base),
      .member_base_o    (pay_member_base),
      .member_limit_o   (pay_member_limit),
      .log2_size_o      (pay_log2_size),
      .target_o         (pay_target),
      .weight_o         (pay_weight),
      .slot_o           (pay_slot),
      .group_in_range_o (group_in_range),
      .create_in_range_o(create_in_range),
      .swap_in_range_o  (swap_in_range),
      .member_in_range_o(member_in_range),
      .entry_new_o      (entry_new)
  );

  // ---------------------------------------------------------------------------
  // Group entry
  // ---------------------------------------------------------------------------

  logic                             entry_bad;
  gbl_group_t                       rsp_entry;
  gbl_mnt_req_t                     grp_req_q;
  logic         [              1:0] grp_rd_pipe_q;
  logic                             grp_back;
  logic                             job_overlay_q;
  logic         [GroupIdxWidth-1:0] job_group_q;

  assign rsp_entry = gbl_group_t'(grp_rsp_i.rdata[GroupWidth-1:0]);
  assign entry_bad = ^grp_rsp_i.rdata[GroupWidth:0];
  assign grp_back  = grp_rd_pipe_q[1];

  // ---------------------------------------------------------------------------
  // Aging scan state, one per level (index 1 is the overlay)
  // ---------------------------------------------------------------------------

  logic       [1:0]                     tick_pending;
  logic       [1:0]                     level_ready;
  logic       [1:0][ GroupIdxWidth-1:0] scan_group;
  logic       [1:0][GroupSizeWidth-1:0] scan_offset;
  logic       [1:0]                     scan_open;
  logic       [1:0]                     scan_beyond;
  gbl_group_t [1:0]                     scan_entry;
  logic                                 scan_level_q;
  logic                                 prefer_scan_q;
  logic                                 scan_take;
  logic                                 scan_level_next;
  logic                                 scan_yield;

  // Opening held by the scan's quota unit, which may span several steps
  logic                                 opening_busy;
  logic                                 opening_level;
  logic                                 opening_end;

  gbl_group_aging_tick u_tick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .interval_i  (aging_interval_i),
      .take_i      (scan_take),
      .take_level_i(scan_level_next),
      .pending_o   (tick_pending),
      .opening_i   (state_q == SQuota),
      .cmd_wait_i  (cmd_valid_i),
      .yield_o     (scan_yield)
  );

  // A level whose group is not open waits while the other level holds an
  // opening, because there is one quota unit for the scan
  for (genvar level = 0; level < 2; level++) begin : g_ready
    assign level_ready[level] = tick_pending[level] &&
        (scan_open[level] || !opening_busy || (opening_level == 1'(level)));
  end

  // Levels take turns, and commands and scan steps alternate when both wait
  assign scan_level_next = (level_ready == 2'b11) ? !scan_level_q : level_ready[1];
  assign scan_take = (state_q == CIdle) && !cpl_valid_o && (level_ready != '0) &&
      (!cmd_valid_i || prefer_scan_q);
  assign cmd_ready_o = alive_q && (state_q == CIdle) && !scan_take;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  gbl_status_e                        status_q;
  logic                               mark_valid_q;
  logic         [DrainCountWidth-1:0] mark_q;
  logic                               free_pending_q;
  logic         [DrainCountWidth-1:0] free_mark_q;
  logic                               free_clear;
  logic                               quota_ok;
  logic                               step_scan;
  logic                               group_write_done;
  gbl_down_wr_t                       down_q;
  logic                               members_changed_q;
  gbl_perr_t                          perr_q;

  assign step_scan = (state_q == SGroupRead) || (state_q == SGroupWait) ||
      (state_q == SQuota) || (state_q == SBucket) || (state_q == SEnd);
  assign quota_ok = !quota_parity_i &&
      !(is_add && quota_slot_valid_i) && !((is_remove || is_weight) && !quota_slot_valid_i);
  assign group_write_done = grp_req_q.valid && grp_req_q.we && grp_gnt_i;
  assign free_clear = free_pending_q && gbl_mark_passed(retire_count_i, free_mark_q);

  // Group table request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_req_q     <= '0;
      grp_rd_pipe_q <= '0;
    end else begin
      grp_rd_pipe_q <= {grp_rd_pipe_q[0], grp_req_q.valid && !grp_req_q.we && grp_gnt_i};
      if (grp_gnt_i) begin
        grp_req_q.valid <= 1'b0;
      end else if (!grp_req_q.valid) begin
        if ((state_q == CGroupRead && group_in_range) || state_q == SGroupRead) begin
          grp_req_q.valid <= 1'b1;
          grp_req_q.we <= 1'b0;
          grp_req_q.addr  <= MntAddrWidth'(state_q == SGroupRead ? scan_group[scan_level_q] :
                                                                   cmd_group);
          grp_req_q.wdata <= '0;
        end else if (state_q == CGroupWrite) begin
          grp_req_q.valid <= 1'b1;
          grp_req_q.we    <= 1'b1;
          grp_req_q.addr  <= MntAddrWidth'(cmd_group);
          grp_req_q.wdata <= MntDataWidth'({^entry_new, entry_new});
        end
      end
    end
  end

  assign grp_req_o     = grp_req_q;
  assign grp_overlay_o = job_overlay_q;

  // Next state

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= CIdle;
      status_q      <= StOk;
      job_overlay_q <= 1'b0;
      job_group_q   <= '0;
      entry_q       <= '0;
      scan_level_q  <= 1'b0;
      prefer_scan_q <= 1'b0;
    end else begin
      case (state_q)
        CIdle: begin
          if (cmd_take) begin
            state_q       <= CGroupRead;
            status_q      <= StOk;
            job_overlay_q <= cmd_i.hdr.arg[16];
            job_group_q   <= cmd_i.hdr.arg[GroupIdxWidth-1:0];
            prefer_scan_q <= 1'b1;
          end else if (scan_take) begin
            scan_level_q  <= scan_level_next;
            job_overlay_q <= scan_level_next;
            job_group_q   <= scan_group[scan_level_next];
            prefer_scan_q <= 1'b0;
            entry_q       <= scan_entry[scan_level_next];
            if (scan_open[scan_level_next]) begin
              state_q <= scan_beyond[scan_level_next] ? SEnd : SBucket;
            end else if (opening_busy) begin
              state_q <= SQuota;
            end else begin
              state_q <= SGroupRead;
            end
          end
        end
        CGroupRead: begin
          if (!group_in_range) begin
            status_q <= StRange;
            state_q  <= CComplete;
          end else if (grp_req_q.valid && grp_gnt_i) begin
            state_q <= CGroupWait;
          end
        end
        CGroupWait: begin
          if (grp_back) begin
            entry_q <= rsp_entry;
            if (entry_bad) begin
              status_q <= StParity;
              state_q  <= CComplete;
            end else begin
              state_q <= CCheck;
            end
          end
        end
        CCheck: begin
          state_q <= CComplete;
          if (is_create) begin
            if (entry_q.valid) begin
              status_q <= StExists;
            end else if (!create_in_range) begin
              status_q <= StRange;
            end else begin
              state_q <= CRegionCheck;
            end
          end else if (!entry_q.valid) begin
            status_q <= StNotFound;
          end else if (is_delete) begin
            state_q <= CFreeWait;
          end else if (is_swap) begin
            if (!swap_in_range) begin
              status_q <= StRange;
            end else begin
              state_q <= CRegionCheck;
            end
          end else if (!member_in_range) begin
            status_q <= StRange;
          end else begin
            state_q <= CQuota;
          end
        end
        CRegionCheck: begin
          if (region_done_i) begin
            if (region_overlap_i) begin
              status_q <= StRange;
              state_q  <= CComplete;
            end else begin
              state_q <= is_swap ? CQuota : CFreeWait;
            end
          end
        end
        CQuota: begin
          if (quota_done_i) begin
            if (!quota_ok) begin
              status_q <= quota_parity_i ? StParity : (is_add ? StExists : StNotFound);
              state_q  <= CComplete;
            end else begin
              state_q <= CFreeWait;
            end
          end
        end
        CFreeWait: begin
          if (!free_pending_q || free_clear) begin
            state_q <= is_delete ? CGroupWrite : CBucket;
          end
        end
        CBucket: begin
          if (bucket_perr_i) begin
            status_q <= StParity;
          end
          if (bucket_done_i) begin
            state_q <= is_create ? CMembers : (is_swap ? CGroupWrite : CComplete);
          end
        end
        CMembers: begin
          if (quota_done_i) begin
            state_q <= CGroupWrite;
          end
        end
        CGroupWrite: begin
          if (group_write_done) begin
            state_q <= is_create ? CRegionSet : CRegionClear;
          end
        end
        CRegionClear: begin
          if (region_done_i) begin
            state_q <= is_swap ? CRegionSet : CComplete;
          end
        end
        CRegionSet: begin
          if (region_done_i) begin
            state_q <= CComplete;
          end
        end
        CComplete: begin
          if (cpl_valid_o && cpl_ready_i) begin
            state_q <= CIdle;
          end
        end
        SGroupRead: begin
          if (grp_req_q.valid && grp_gnt_i) begin
            state_q <= SGroupWait;
          end
        end
        SGroupWait: begin
          if (grp_back) begin
            entry_q <= rsp_entry;
            state_q <= (!entry_bad && rsp_entry.valid && rsp_entry.resilient &&
                        (rsp_entry.member_limit != '0)) ? SQuota : CIdle;
          end
        end
        SQuota: begin
          if (opening_end || (scan_yield && scan_quota_quiet_i)) begin
            state_q <= CIdle;
          end
        end
        SBucket: begin
          if (bucket_done_i) begin
            state_q <= CIdle;
          end
        end
        SEnd: begin
          state_q <= CIdle;
        end
        default: begin
          state_q <= CIdle;
        end
      endcase
    end
  end

  // Sub-job starts, one clock after entering the state
  logic enter_q;
  control_state_e state_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_prev_q <= CIdle;
    end else begin
      state_prev_q <= state_q;
    end
  end

  assign enter_q = state_q != state_prev_q;

  assign quota_start_o = enter_q && ((state_q == CQuota) || (state_q == CMembers));
  assign quota_clear_o = state_q == CMembers;
  assign quota_subst_o = (state_q != CQuota) ? SubstNone :
      (is_add ? SubstAdd : (is_remove ? SubstRemove : (is_weight ? SubstWeight : SubstNone)));
  assign quota_ports_o = 1'b1;
  assign quota_reset_counts_o = (state_q == CQuota) && is_swap;

  assign bucket_start_o = enter_q && ((state_q == CBucket) || (state_q == SBucket));

  always_comb begin
    bucket_mode_o = ModeScan;
    if (state_q == CBucket) begin
      if (is_create) bucket_mode_o = ModeFill;
      else if (is_swap) bucket_mode_o = ModeSwap;
      else if (is_add || is_weight) bucket_mode_o = ModeAdd;
      else bucket_mode_o = ModeRemove;
    end
  end

  // Job geometry: a new region for create and swap, else the entry's
  always_comb begin
    job_overlay_o      = job_overlay_q;
    job_member_base_o  = entry_q.member_base;
    job_member_limit_o = entry_q.member_limit;
    job_log2_size_o    = entry_q.log2_size;
    job_bucket_base_o  = entry_q.bucket_base;
    job_slot_o         = pay_slot;
    job_target_o       = pay_target;
    job_weight_o       = pay_weight;
    if (is_create && !step_scan) begin
      job_member_base_o  = pay_member_base;
      job_member_limit_o = pay_member_limit;
    end
    if ((is_create || is_swap) && !step_scan) begin
      job_log2_size_o   = pay_log2_size;
      job_bucket_base_o = pay_bucket_base;
    end
    if (state_q == SBucket) begin
      job_bucket_base_o = entry_q.bucket_base + BucketPtrWidth'(scan_offset[scan_level_q]);
    end
  end

  assign cmd_above_load_o = quota_done_i && (state_q == CQuota) && quota_ok;

  // Occupancy record
  assign region_valid_o = enter_q &&
      ((state_q == CRegionCheck) || (state_q == CRegionClear) || (state_q == CRegionSet));
  always_comb begin
    region_op_o            = RegionCheck;
    region_bucket_use_o    = 1'b1;
    // A zero member limit covers no row, and a length of zero has no last row
    region_member_use_o    = (is_create || is_delete) && (job_member_limit_o != '0);
    region_bucket_base_o   = job_bucket_base_o;
    region_bucket_length_o = (BucketPtrWidth + 1)'(1) << job_log2_size_o;
    if (state_q == CRegionSet) region_op_o = RegionSet;
    if (state_q == CRegionClear) begin
      region_op_o            = RegionClear;
      region_bucket_base_o   = entry_q.bucket_base;
      region_bucket_length_o = (BucketPtrWidth + 1)'(1) << entry_q.log2_size;
    end
    if (state_q == CRegionSet && is_swap) region_member_use_o = 1'b0;
  end

  // Marks of table writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q   <= 1'b0;
      mark_q         <= '0;
      free_pending_q <= 1'b0;
      free_mark_q    <= '0;
    end else begin
      if (cmd_take) begin
        mark_valid_q <= 1'b0;
      end else if (write_granted_i && !step_scan) begin
        mark_valid_q <= 1'b1;
        mark_q       <= admit_count_i;
      end
      if ((state_q == CComplete) && cpl_ready_i && (is_delete || is_swap) &&
          (status_q == StOk)) begin
        free_pending_q <= 1'b1;
        free_mark_q    <= mark_q;
      end else if (free_clear) begin
        free_pending_q <= 1'b0;
      end
    end
  end

  // Completion
  assign cpl_valid_o      = state_q == CComplete;
  assign cpl_o.status     = status_q;
  assign cpl_o.info       = '0;
  assign cpl_o.mark_valid = mark_valid_q;
  assign cpl_o.mark       = mark_q;

  // ---------------------------------------------------------------------------
  // Scan walk
  // ---------------------------------------------------------------------------

  // A member command that read a bucket with bad parity has still rewritten
  // its group, so it counts as a change of the scan's group like one that
  // completed ok.
  logic cmd_done_ok;
  logic cmd_applied;

  assign cmd_done_ok = (state_q == CComplete) && cpl_ready_i;
  assign cmd_applied = cmd_done_ok && ((status_q == StOk) || members_changed_q);

  gbl_group_scan_walk #(
      .GroupIdxWidth(GroupIdxWidth)
  ) u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .level_i        (scan_level_q),
      .entry_back_i   ((state_q == SGroupWait) && grp_back),
      .entry_i        (rsp_entry),
      .entry_bad_i    (entry_bad),
      .opening_i      (state_q == SQuota),
      .opening_start_i(scan_quota_start_o),
      .quota_done_i   (scan_quota_done_i),
      .quota_quiet_i  (scan_quota_quiet_i),
      .quota_parity_i (scan_quota_parity_i),
      .visit_i        (state_q == SBucket),
      .visit_done_i   (bucket_done_i),
      .end_i          (state_q == SEnd),
      .above_any_i    (above_any_i),
      .cmd_done_i     (cmd_applied),
      .cmd_level_i    (job_overlay_q),
      .cmd_group_i    (job_group_q),
      .cmd_keep_i     (is_member || is_swap),
      .cmd_delete_i   (is_delete),
      .cmd_entry_i    (is_swap ? entry_new : entry_q),
      .group_o        (scan_group),
      .offset_o       (scan_offset),
      .open_o         (scan_open),
      .beyond_o       (scan_beyond),
      .entry_o        (scan_entry),
      .opening_busy_o (opening_busy),
      .opening_level_o(opening_level),
      .opening_end_o  (opening_end),
      .quota_drop_o   (scan_quota_drop_o),
      .above_load_o   (scan_above_load_o),
      .map_copy_o     (map_copy_o),
      .unbalanced_o   (unbalanced_o)
  );

  assign map_copy_level_o   = job_overlay_q;

  // The scan's quota unit reaches the tables only in the SQuota state. On a
  // yield it makes no new request and leaves once the ones it made are
  // granted, because a port arbiter takes no withdrawn read.
  assign scan_quota_start_o = (state_q == SQuota) && (state_prev_q == SGroupWait);
  assign scan_quota_run_o   = state_q == SQuota;
  assign scan_quota_pause_o = (state_q != SQuota) || scan_yield;
  assign scan_quota_level_o = opening_level;

  // ---------------------------------------------------------------------------
  // Down bits and parity reports
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      members_changed_q <= 1'b0;
    end else if (cmd_take) begin
      members_changed_q <= 1'b0;
    end else if ((state_q == CQuota) && quota_done_i && quota_ok) begin
      members_changed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= '0;
      perr_q <= '0;
    end else begin
      down_q.valid <= 1'b0;
      if (!job_overlay_q && (state_q == CQuota) && quota_done_i && quota_ok && is_remove &&
          !quota_any_after_i) begin
        down_q.valid <= 1'b1;
        down_q.group <= UnderlayIdxWidth'(job_group_q);
        down_q.down  <= 1'b1;
      end else if (!job_overlay_q && (state_q == CBucket) && bucket_done_i && members_changed_q &&
                   is_add && !quota_any_before_i) begin
        down_q.valid <= 1'b1;
        down_q.group <= UnderlayIdxWidth'(job_group_q);
        down_q.down  <= 1'b0;
      end
      perr_q.valid <= 1'b0;
      if (grp_back && entry_bad) begin
        perr_q.valid    <= 1'b1;
        perr_q.table_id <= job_overlay_q ? TblOvlGroup : TblUndGroup;
        perr_q.addr     <= MntAddrWidth'(job_group_q);
      end
    end
  end

  assign down_wr_o = down_q;
  assign perr_o    = perr_q;

endmodule
