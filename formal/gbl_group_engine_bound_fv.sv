// Formal harness of gbl_group_engine: every group command completes in time
//
// The engine runs with its sequencer, scan walk, aging timer and occupancy
// record as built. Its two quota units and its bucket unit are cut out by the
// script, so their outputs are free, and each is held only to what its own
// proof shows: the command's quota unit is done within the bound that
// gbl_group_quota_bound proves for the member limit it started with, the
// scan's quota unit is quiet once paused for NexthopWait + 1 clocks, and the
// bucket unit is done within the bound that gbl_group_bound proves for the
// mode and size it started with. A unit reports done only in a job it has
// started, as its state machine does. The group tables grant a held request
// within 48 clocks and return a read's word two clocks after the grant, and
// every word is free. A delete or swap's drain mark passes within DrainClocks of the
// clock its completion was taken, as the lookup pipeline's result write
// bounds every mark. The aging interval, the lookups' counts and hits and the
// completion's ready are free.
//
// A command is presented only while no other command runs, and stays valid
// until it is taken. Every command is of the one kind that Opcode sets. We
// assert that it offers its completion within command_bound clocks of the
// first clock it was presented, for the size and member limit of its group,
// or for the new region's of a create and the new size of a swap, with any
// one aging step in the way. The group entry may hold any member limit, zero
// included.
module gbl_group_engine_bound_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned       GrantWait   = 48,
    parameter int unsigned       EarlyWait   = GrantWait + 1,
    parameter int unsigned       NexthopWait = 98,
    parameter int unsigned       DrainClocks = ClkFifoWrite + 1,
    // Unit bounds as their proofs state them
    parameter int unsigned       PerBucket   = 3 * GrantWait + 3 * EarlyWait + 10,
    parameter int unsigned       DrainMax    = 2 * GrantWait + 3 * EarlyWait + 8,
    parameter int unsigned       ScanBound   = 3 * GrantWait + 6 * EarlyWait + 30,
    parameter int unsigned       ReadRow     = EarlyWait + NexthopWait + 7,
    parameter int unsigned       WriteRow    = 3 * EarlyWait + NexthopWait + GroupSizeWidth + 12,
    parameter int unsigned       TailMax     = 3 * EarlyWait + 6,
    parameter int unsigned       YieldClocks = 256,
    // Member remove, add or weight change
    parameter logic        [7:0] Opcode      = OpMemberRemove
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 cmd_valid_i,
    input gbl_eng_cmd_t                                         cmd_i,
    input logic                                                 cpl_ready_i,
    input logic         [DrainCountWidth-1:0]                   admit_count_i,
    input logic         [DrainCountWidth-1:0]                   retire_count_i,
    input logic         [   ActTimeWidth-1:0]                   act_time_i,
    input logic         [   ActTimeWidth-1:0]                   idle_period_i,
    input logic         [               31:0]                   aging_interval_i,
    input gbl_hit_t                                             ovl_hit_i,
    input gbl_hit_t                                             und_hit_i,
    input logic         [    GroupTables-1:0]                   mnt_gnt_i,
    input logic         [    GroupTables-1:0][MntDataWidth-1:0] mnt_rdata_i,
    input gbl_mnt_req_t [                1:0][     MntReqs-1:0] member_mnt_req_i
);

  localparam int unsigned CountWidth = 14;
  localparam int unsigned WaitWidth = 8;
  localparam logic [2:0] ModeScan = 3'd4;

  // Start in reset, then stay out of it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Unit under proof
  logic                                        cmd_ready;
  logic                                        cpl_valid;
  gbl_eng_cpl_t                                cpl;
  gbl_mnt_req_t [GroupTables-1:0]              mnt_req;
  gbl_mnt_rsp_t [GroupTables-1:0]              mnt_rsp;
  logic         [            1:0][MntReqs-1:0] member_mnt_gnt;
  gbl_mnt_rsp_t [            1:0][MntReqs-1:0] member_mnt_rsp;
  gbl_down_wr_t                                down_wr;
  gbl_perr_t                                   perr;
  logic         [           31:0]              unbalanced;

  gbl_group_engine u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_ready_o     (cmd_ready),
      .cmd_i           (cmd_i),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_o           (cpl),
      .admit_count_i   (admit_count_i),
      .retire_count_i  (retire_count_i),
      .act_time_i      (act_time_i),
      .idle_period_i   (idle_period_i),
      .aging_interval_i(aging_interval_i),
      .ovl_hit_i       (ovl_hit_i),
      .und_hit_i       (und_hit_i),
      .mnt_req_o       (mnt_req),
      .mnt_gnt_i       (mnt_gnt_i),
      .mnt_rsp_i       (mnt_rsp),
      .member_mnt_req_i(member_mnt_req_i),
      .member_mnt_gnt_o(member_mnt_gnt),
      .member_mnt_rsp_o(member_mnt_rsp),
      .down_wr_o       (down_wr),
      .perr_o          (perr),
      .unbalanced_o    (unbalanced)
  );

  logic unused_outputs;
  assign unused_outputs = ^{cpl, member_mnt_gnt, member_mnt_rsp, down_wr, perr, unbalanced};

  // Table ports: free words, two clocks after the grant
  logic [GroupTables-1:0] read_c1_q;
  logic [GroupTables-1:0] read_c2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_c1_q <= '0;
      read_c2_q <= '0;
    end else begin
      for (int tbl = 0; tbl < GroupTables; tbl++) begin
        read_c1_q[tbl] <= mnt_gnt_i[tbl] && mnt_req[tbl].valid && !mnt_req[tbl].we;
      end
      read_c2_q <= read_c1_q;
    end
  end

  always_comb begin
    for (int tbl = 0; tbl < GroupTables; tbl++) begin
      mnt_rsp[tbl]        = '0;
      mnt_rsp[tbl].rvalid = read_c2_q[tbl];
      mnt_rsp[tbl].rdata  = mnt_rdata_i[tbl];
    end
  end

  // The group table port: a grant only for the held request, within the wait
  gbl_mnt_req_t                 grp_req;
  logic                         grp_gnt;
  logic         [WaitWidth-1:0] grp_wait_q;
  logic                         grp_waiting;

  assign grp_req     = u_engine.grp_req;
  assign grp_gnt     = u_engine.grp_gnt;
  assign grp_waiting = grp_req.valid && !grp_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_wait_q <= '0;
    end else begin
      grp_wait_q <= grp_waiting ? grp_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    for (int tbl = 0; tbl < GroupTables; tbl++) begin
      assume (!mnt_gnt_i[tbl] || mnt_req[tbl].valid);
    end
    assume (!grp_waiting || (32'(grp_wait_q) < GrantWait - 1));
  end

  // Commands: presented while no other command runs, held until taken, and
  // here member removes only
  logic cmd_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_wait_q <= 1'b0;
    end else begin
      cmd_wait_q <= cmd_valid_i && !cmd_ready;
    end
  end

  logic [4:0] state;
  logic       step_scan;

  assign state     = u_engine.u_control.state_q;
  assign step_scan = u_engine.u_control.step_scan;

  always_comb begin
    if (cmd_wait_q) begin
      assume (cmd_valid_i);
    end
    if (cmd_valid_i) begin
      assume ((state == 5'd0) || step_scan);
      assume (cmd_i.hdr.opcode == Opcode);
    end
  end

  // Cut units, held to their proved bounds
  logic                  bkt_busy_q;
  logic [CountWidth-1:0] bkt_elapsed_q;
  logic [          31:0] bkt_bound_q;
  logic                  quota_busy_q;
  logic [CountWidth-1:0] quota_elapsed_q;
  logic [          31:0] quota_bound_q;
  logic                  quota_bounded_q;
  logic [ WaitWidth-1:0] scan_paused_q;
  logic [CountWidth-1:0] free_age_q;
  logic                  bucket_start;
  logic                  quota_start;
  logic [          31:0] bucket_bound_now;
  logic [          31:0] quota_bound_now;

  assign bucket_start = u_engine.bucket_start;
  assign quota_start  = u_engine.quota_start;
  // The bucket unit keeps the size in GroupSizeWidth bits
  logic [GroupSizeWidth-1:0] job_size;

  assign job_size = GroupSizeWidth'(1) << u_engine.job_log2_size;
  assign bucket_bound_now = (u_engine.bucket_mode == ModeScan) ? ScanBound :
      PerBucket * 32'(job_size) + DrainMax;
  assign quota_bound_now = u_engine.quota_clear ?
      TailMax + (EarlyWait + 2) * 32'(u_engine.job_member_limit) :
      (ReadRow + WriteRow) * 32'(u_engine.job_member_limit) + TailMax;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkt_busy_q      <= 1'b0;
      bkt_elapsed_q   <= '0;
      bkt_bound_q     <= '0;
      quota_busy_q    <= 1'b0;
      quota_elapsed_q <= '0;
      quota_bound_q   <= '0;
      quota_bounded_q <= 1'b0;
    end else begin
      if (bucket_start) begin
        bkt_busy_q    <= 1'b1;
        bkt_elapsed_q <= CountWidth'(1);
        bkt_bound_q   <= bucket_bound_now;
      end else if (u_engine.bucket_done) begin
        bkt_busy_q <= 1'b0;
      end else if (bkt_busy_q && (bkt_elapsed_q != '1)) begin
        bkt_elapsed_q <= bkt_elapsed_q + 1'b1;
      end
      if (quota_start) begin
        quota_busy_q    <= 1'b1;
        quota_elapsed_q <= CountWidth'(1);
        quota_bound_q   <= quota_bound_now;
        // A member pass with a member limit of zero never ends
        quota_bounded_q <= u_engine.quota_clear || (u_engine.job_member_limit != '0);
      end else if (u_engine.quota_done) begin
        quota_busy_q <= 1'b0;
      end else if (quota_busy_q && (quota_elapsed_q != '1)) begin
        quota_elapsed_q <= quota_elapsed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_paused_q <= '0;
      free_age_q    <= '0;
    end else begin
      if (!u_engine.scan_quota_pause) begin
        scan_paused_q <= '0;
      end else if (scan_paused_q != '1) begin
        scan_paused_q <= scan_paused_q + 1'b1;
      end
      if (!u_engine.u_control.free_pending_q) begin
        free_age_q <= '0;
      end else if (free_age_q != '1) begin
        free_age_q <= free_age_q + 1'b1;
      end
    end
  end

  // A unit reports done only in a job it has started, never in the start's clock
  always_comb begin
    assume (!u_engine.bucket_done || bkt_busy_q);
    assume (!u_engine.quota_done || quota_busy_q);
    if (bkt_busy_q && (32'(bkt_elapsed_q) >= bkt_bound_q)) begin
      assume (u_engine.bucket_done);
    end
    if (quota_busy_q && quota_bounded_q && (32'(quota_elapsed_q) >= quota_bound_q)) begin
      assume (u_engine.quota_done);
    end
    if (32'(scan_paused_q) > NexthopWait) begin
      assume (u_engine.scan_quota_quiet);
    end
    if (u_engine.u_control.free_pending_q && (32'(free_age_q) >= DrainClocks)) begin
      assume (gbl_mark_passed(retire_count_i, u_engine.u_control.free_mark_q));
    end
  end

  // Longest aging step, from the clock that takes it: a visit, or a group
  // read and one turn of an opening, which a command's wait cuts short
  localparam int unsigned TurnMax = YieldClocks + NexthopWait + 3;
  localparam int unsigned OpenMax = GrantWait + 3 + TurnMax;
  localparam int unsigned StepFirst = 1 + ((ScanBound + 1 > OpenMax) ? ScanBound + 1 : OpenMax);
  // One operation of the occupancy record, from the clock that asks for it
  localparam int unsigned RegionMax = 13;
  // Fixed clocks from the group check to the completion, by command
  localparam bit IsMember = (Opcode == OpMemberRemove) || (Opcode == OpMemberAdd) ||
      (Opcode == OpMemberWeight);
  localparam int unsigned CheckFixed = IsMember ? DrainClocks + 4 :
      (Opcode == OpGroupCreate) ? 2 * RegionMax + DrainClocks + GrantWait + 7 :
      (Opcode == OpGroupDelete) ? RegionMax + DrainClocks + GrantWait + 4 :
      3 * RegionMax + DrainClocks + GrantWait + 8;
  // Fixed clocks from the first presentation to the group check
  localparam int unsigned PreBound = StepFirst + GrantWait + 4 + CheckFixed;
  localparam int unsigned AcceptFixed = GrantWait + 4 + CheckFixed;

  // Clocks from the first clock a command is presented to its completion
  logic                      tracked_q;
  logic [    CountWidth-1:0] elapsed_q;
  logic [              31:0] group_size;
  logic [              31:0] member_limit;
  logic [              31:0] new_size;
  logic [              31:0] new_limit;
  logic [              31:0] quota_full;
  logic [              31:0] bucket_full;
  logic [              31:0] command_bound;
  logic [GroupSizeWidth-1:0] entry_size;
  logic [GroupSizeWidth-1:0] pay_size;

  // Sizes as the bucket unit keeps them, in GroupSizeWidth bits
  assign entry_size = GroupSizeWidth'(1) << u_engine.u_control.entry_q.log2_size;
  assign pay_size = GroupSizeWidth'(1) << u_engine.u_control.pay_log2_size;
  assign group_size = 32'(entry_size);
  assign member_limit = 32'(u_engine.u_control.entry_q.member_limit);
  assign new_size = 32'(pay_size);
  assign new_limit = 32'(u_engine.u_control.pay_member_limit);

  // The units' bounds for this command: the member pass over the group's
  // rows, or a clear of the new region's rows, and the bucket pass over the
  // group's buckets, or over the new region's
  assign quota_full = (Opcode == OpGroupCreate) ? TailMax + (EarlyWait + 2) * new_limit :
      (Opcode == OpGroupDelete) ? 0 : (ReadRow + WriteRow) * member_limit + TailMax;
  assign bucket_full = (Opcode == OpGroupDelete) ? 0 :
      PerBucket * (IsMember ? group_size : new_size) + DrainMax;
  assign command_bound = PreBound + quota_full + bucket_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      elapsed_q <= '0;
    end else if (!tracked_q && cmd_valid_i) begin
      tracked_q <= 1'b1;
      elapsed_q <= CountWidth'(1);
    end else if (tracked_q && cpl_valid) begin
      tracked_q <= 1'b0;
    end else if (tracked_q && (elapsed_q != '1)) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && tracked_q && cpl_valid) begin
      a_bound : assert (32'(elapsed_q) <= command_bound);
    end
  end

  // A command that completes with status ok, and one that waited for an aging visit
  logic saw_visit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saw_visit_q <= 1'b0;
    end else if (!tracked_q) begin
      saw_visit_q <= 1'b0;
    end else if (state == 5'd16) begin
      saw_visit_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_command_ok : cover (tracked_q && cpl_valid && (cpl.status == StOk));
      if (Opcode == OpMemberRemove) begin
        c_command_visit : cover (tracked_q && cpl_valid && (cpl.status == StOk) && saw_visit_q);
      end
    end
  end

  // Induction helpers
  //
  // Rest is an upper bound on the clocks left until the tracked command's
  // completion, taken from the state: an aging step that runs or is about to
  // be taken, the group read's grant wait, each unit's bound less the clocks
  // it has run, and the drain wait. It falls by at least one in every clock.
  // Before the group entry is read, the two units' bounds are left out on
  // both sides, because the group's size and member limit are not yet known.
  localparam logic [4:0] CIdle = 5'd0;
  localparam logic [4:0] CGroupRead = 5'd1;
  localparam logic [4:0] CGroupWait = 5'd2;
  localparam logic [4:0] CCheck = 5'd3;
  localparam logic [4:0] CRegionCheck = 5'd4;
  localparam logic [4:0] CFreeWait = 5'd5;
  localparam logic [4:0] CQuota = 5'd6;
  localparam logic [4:0] CBucket = 5'd7;
  localparam logic [4:0] CMembers = 5'd8;
  localparam logic [4:0] CGroupWrite = 5'd9;
  localparam logic [4:0] CRegionClear = 5'd10;
  localparam logic [4:0] CRegionSet = 5'd11;
  localparam logic [4:0] CComplete = 5'd12;
  localparam logic [4:0] SGroupRead = 5'd13;
  localparam logic [4:0] SGroupWait = 5'd14;
  localparam logic [4:0] SQuota = 5'd15;
  localparam logic [4:0] SBucket = 5'd16;
  localparam logic [4:0] SEnd = 5'd17;
  localparam logic [2:0] RegionInit = 3'd0;
  localparam logic [2:0] RegionIdle = 3'd1;
  localparam logic [2:0] RegionBucket = 3'd2;
  localparam logic [2:0] RegionMember = 3'd3;
  localparam logic [2:0] RegionDrain = 3'd4;
  localparam logic [2:0] RegionDone = 3'd5;
  localparam int unsigned RecordWords = 4;

  logic [ 4:0] state_prev;
  logic [ 1:0] grp_pipe;
  logic [31:0] grp_free;
  logic [31:0] back_at;
  logic [31:0] write_at;
  logic [31:0] quota_var;
  logic [31:0] bucket_var;
  logic [31:0] free_rest;
  logic [31:0] yield_count;
  logic        yield;
  logic [31:0] turn_rest;
  logic [31:0] step_rest;
  logic        scan_first;
  logic        known;
  logic [31:0] rest;
  logic [31:0] bound_now;
  logic        command_state;
  logic        region_state;
  logic [ 2:0] rgn;
  logic [ 1:0] rgn_pipe;
  logic        rgn_merge;
  logic        rgn_check;
  logic [31:0] rgn_word;
  logic [31:0] rgn_member;
  logic [31:0] rgn_rest;
  // Each phase's longest stay from its first clock, with every later phase
  logic [31:0] after_set;
  logic [31:0] after_clear;
  logic [31:0] after_write;
  logic [31:0] after_members;
  logic [31:0] after_bucket;
  logic [31:0] after_free;
  logic [31:0] after_quota;
  logic [31:0] after_check_region;

  assign state_prev = u_engine.u_control.state_prev_q;
  assign grp_pipe = u_engine.u_control.grp_rd_pipe_q;
  assign yield_count = 32'(u_engine.u_control.u_tick.yield_count_q);
  assign yield = u_engine.u_control.u_tick.yield_q;
  assign command_state = state inside {CGroupRead, CGroupWait, CCheck, CRegionCheck, CFreeWait,
                                       CQuota, CBucket, CMembers, CGroupWrite, CRegionClear,
                                       CRegionSet, CComplete};
  assign region_state = state inside {CRegionCheck, CRegionClear, CRegionSet};
  assign scan_first = u_engine.u_control.prefer_scan_q && (u_engine.u_control.level_ready != '0);
  assign known = command_state && !(state inside {CGroupRead, CGroupWait});
  assign rgn = u_engine.u_region.state_q;
  assign rgn_pipe = u_engine.u_region.rd_pipe_q;
  assign rgn_merge = u_engine.u_region.merge_q;
  assign rgn_check = u_engine.u_region.is_check;

  always_comb begin
    grp_free = grp_req.valid ? GrantWait - 1 - 32'(grp_wait_q) : 0;
    // Group entry back
    if (grp_pipe[1]) back_at = 0;
    else if (grp_pipe[0]) back_at = 1;
    else if (grp_req.valid) back_at = grp_free + 2;
    else back_at = GrantWait + 2;
    // Group entry written
    write_at = grp_req.valid ? grp_free : GrantWait;

    // The units: a start in this clock, or the bound less the clocks run
    quota_var = quota_start ? quota_bound_now : quota_bound_q - 32'(quota_elapsed_q);
    bucket_var = bucket_start ? bucket_bound_now : bkt_bound_q - 32'(bkt_elapsed_q);
    free_rest = (!u_engine.u_control.free_pending_q || (32'(free_age_q) >= DrainClocks)) ? 0 :
        DrainClocks - 32'(free_age_q);

    // Occupancy record: clocks until done. A word's step, then the member
    // region's word, then the drain of the reads.
    if (rgn_check) rgn_word = 0;
    else if (rgn_merge) rgn_word = rgn_pipe[1] ? 0 : 1;
    else rgn_word = u_engine.u_region.mask_full ? 0 : 2;
    rgn_member = rgn_word + 1 + (rgn_check ? 3 : 1);
    case (rgn)
      RegionDone: rgn_rest = 0;
      RegionDrain: rgn_rest = (rgn_pipe[0] ? 2 : (rgn_pipe[1] ? 1 : 0)) + 1;
      RegionMember: rgn_rest = rgn_member;
      RegionBucket: rgn_rest = rgn_word + 1 + (u_engine.u_region.member_use_q ? 4 : 3);
      RegionIdle: rgn_rest = 8;
      default: rgn_rest = RecordWords - 32'(u_engine.u_region.init_word_q) + 8;
    endcase
    if (u_engine.region_valid) begin
      rgn_rest = RegionMax - 1;
    end

    // A turn of an opening ends once the command has waited for the yield and
    // the paused quota unit is quiet
    if (yield)
      turn_rest = ((32'(scan_paused_q) > NexthopWait) ? 0 : NexthopWait + 1 - 32'(scan_paused_q)) + 1;
    else turn_rest = YieldClocks - yield_count + NexthopWait + 3;

    step_rest = 0;
    case (state)
      SGroupRead, SGroupWait: step_rest = back_at + 1 + TurnMax;
      SQuota: step_rest = turn_rest;
      SBucket: step_rest = bucket_var + 1;
      SEnd: step_rest = 1;
      default: ;
    endcase

    // Later phases of this command
    after_set = 0;
    after_clear = (Opcode == OpGroupSwap) ? RegionMax + 1 : 0;
    after_write = (Opcode == OpGroupCreate) ? RegionMax + 1 : RegionMax + 1 + after_clear;
    after_members = GrantWait + 1 + after_write;
    after_bucket = (Opcode == OpGroupCreate) ? quota_full + 1 + after_members :
        (Opcode == OpGroupSwap) ? GrantWait + 1 + after_write : 0;
    after_free = (Opcode == OpGroupDelete) ? GrantWait + 1 + after_write :
        bucket_full + 1 + after_bucket;
    after_quota = DrainClocks + 1 + after_free;
    after_check_region = (Opcode == OpGroupSwap) ? quota_full + 1 + after_quota :
        DrainClocks + 1 + after_free;

    rest = 0;
    case (state)
      CIdle:
      rest = (scan_first ? StepFirst : 0) + (u_engine.u_control.alive_q ? 0 : 1) + AcceptFixed;
      SGroupRead, SGroupWait, SQuota, SBucket, SEnd: rest = step_rest + AcceptFixed;
      CGroupRead, CGroupWait: rest = back_at + 1 + CheckFixed;
      CCheck: begin
        if (IsMember) rest = 1 + quota_full + 1 + after_quota;
        else if (Opcode == OpGroupDelete) rest = 1 + DrainClocks + 1 + after_free;
        else rest = 1 + RegionMax + 1 + after_check_region;
      end
      CRegionCheck: rest = rgn_rest + 1 + after_check_region;
      CQuota: rest = quota_var + 1 + after_quota;
      CFreeWait: rest = free_rest + 1 + after_free;
      CBucket: rest = bucket_var + 1 + after_bucket;
      CMembers: rest = quota_var + 1 + after_members;
      CGroupWrite: rest = write_at + 1 + after_write;
      CRegionClear: rest = rgn_rest + 1 + after_clear;
      CRegionSet: rest = rgn_rest + 1 + after_set;
      default: ;
    endcase
    bound_now = known ? command_bound : PreBound;
  end

  always_comb begin
    if (rst_ni) begin
      h_rest : assert (!tracked_q || (32'(elapsed_q) + rest <= bound_now));
      h_pending :
      assert (!(state inside {CIdle, SGroupRead, SGroupWait, SQuota, SBucket, SEnd}) ||
          (rest <= PreBound));
      h_tracked :
      assert (!command_state || ((state == CComplete) && (state_prev == CComplete)) || tracked_q);
      h_tracked_done : assert (!((state == CComplete) && (state_prev == CComplete)) || !tracked_q);
      h_tracked_wait : assert (command_state || !tracked_q || cmd_valid_i);
      h_untracked_state :
      assert (command_state || (state inside {CIdle, SGroupRead, SGroupWait, SQuota, SBucket,
          SEnd}));
      h_opcode : assert (!command_state || (u_engine.u_control.cmd_q.hdr.opcode == Opcode));
      h_prefer : assert (!step_scan || !u_engine.u_control.prefer_scan_q);
      h_alive : assert (u_engine.u_control.alive_q || (state == CIdle));

      // Group entry read
      h_grp_wait : assert (32'(grp_wait_q) <= GrantWait - 1);
      h_grp_wait_idle : assert (grp_req.valid || (grp_wait_q == '0));
      h_grp_read :
      assert (!grp_req.valid || (!grp_req.we && (state inside {CGroupRead, SGroupRead})) ||
          (grp_req.we && (state == CGroupWrite)));
      h_grp_pipe :
      assert ((grp_pipe == '0) || ((state inside {CGroupWait, SGroupWait}) && !grp_req.valid &&
          (grp_pipe != 2'b11)));
      h_grp_waiting : assert (!(state inside {CGroupWait, SGroupWait}) || (grp_pipe != '0));
      h_grp_level : assert (u_engine.grp_overlay == u_engine.u_control.job_overlay_q);

      // Units
      h_quota_busy :
      assert (!quota_busy_q || ((state inside {CQuota, CMembers}) && (state_prev == state) &&
          (quota_bound_q == quota_bound_now) && (32'(quota_elapsed_q) <= quota_bound_q) &&
          (quota_elapsed_q != '0)));
      h_quota_bounded : assert (!quota_busy_q || quota_bounded_q);
      h_member_limit :
      assert (!(IsMember || (Opcode == OpGroupSwap)) || !(state inside {CRegionCheck, CQuota,
          CFreeWait, CBucket}) || (u_engine.u_control.entry_q.member_limit != '0));
      h_quota_run :
      assert (!((state inside {CQuota, CMembers}) && (state_prev == state)) || quota_busy_q);
      h_quota_enter :
      assert ((state != CQuota) || (state_prev inside {CQuota, CCheck, CRegionCheck}));
      h_members_enter : assert ((state != CMembers) || (state_prev inside {CMembers, CBucket}));
      h_bucket_busy :
      assert (!bkt_busy_q || ((state inside {CBucket, SBucket}) && (state_prev == state) &&
          (bkt_bound_q == bucket_bound_now) && (32'(bkt_elapsed_q) <= bkt_bound_q) &&
          (bkt_elapsed_q != '0)));
      h_bucket_run :
      assert (!((state inside {CBucket, SBucket}) && (state_prev == state)) || bkt_busy_q);
      h_bucket_enter : assert ((state != CBucket) || (state_prev inside {CBucket, CFreeWait}));
      h_visit_enter : assert ((state != SBucket) || (state_prev inside {SBucket, CIdle}));
      h_free_age : assert (!u_engine.u_control.free_pending_q || (32'(free_age_q) <= DrainClocks));
      h_free_after :
      assert (!(state inside {CBucket, CMembers, CGroupWrite, CRegionClear, CRegionSet}) ||
          !u_engine.u_control.free_pending_q);
      h_free_done :
      assert (!((state == CComplete) && (u_engine.u_control.status_q == StOk) &&
          (u_engine.u_control.is_delete || u_engine.u_control.is_swap)) ||
          !u_engine.u_control.free_pending_q);
      h_yield_count : assert (yield_count <= YieldClocks);
      h_yield_state : assert (!yield || (state inside {SQuota, CIdle}));

      // Occupancy record
      h_region_state :
      assert (rgn inside {RegionInit, RegionIdle, RegionBucket, RegionMember, RegionDrain,
          RegionDone});
      h_region_idle :
      assert (region_state || ((rgn inside {RegionInit, RegionIdle}) &&
          !u_engine.u_region.pending_q && !rgn_merge && (rgn_pipe == '0)));
      h_region_first :
      assert (!(region_state && (state_prev != state)) || ((rgn inside {RegionInit, RegionIdle}) &&
          !u_engine.u_region.pending_q && !rgn_merge && (rgn_pipe == '0)));
      h_region_busy :
      assert (!(region_state && (state_prev == state)) || u_engine.u_region.pending_q ||
          (rgn inside {RegionBucket, RegionMember, RegionDrain, RegionDone}));
      h_region_pending :
      assert (!u_engine.u_region.pending_q || (rgn inside {RegionInit, RegionIdle}));
      h_region_merge :
      assert (!rgn_merge || ((rgn inside {RegionBucket, RegionMember}) && !rgn_check &&
          ((rgn_pipe == 2'b01) || (rgn_pipe == 2'b10))));
      h_region_walk_pipe :
      assert (!(rgn inside {RegionIdle, RegionInit, RegionDone}) || (rgn_pipe == '0));
    end
  end

endmodule
