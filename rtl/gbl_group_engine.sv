// Group update engine
//
// We run the group commands (create, delete, member add, remove and weight,
// swap) and the aging scan of resilient groups for both levels. The sequencer
// runs one job at a time through the member passes, which set quotas and
// backup choices, and the bucket pass, which rewrites buckets by rule A and
// rule B. The scan opens its groups on a quota unit of its own, so an opening
// set aside for a command keeps its place. The two member tables are private
// to the engine and live here behind their own port arbiters, shared only with
// initialization, raw access and the scrubber.
module gbl_group_engine
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            cmd_valid_i,
    output logic                                            cmd_ready_o,
    input  gbl_eng_cmd_t                                    cmd_i,
    output logic                                            cpl_valid_o,
    input  logic                                            cpl_ready_i,
    output gbl_eng_cpl_t                                    cpl_o,
    input  logic         [DrainCountWidth-1:0]              admit_count_i,
    input  logic         [DrainCountWidth-1:0]              retire_count_i,
    input  logic         [   ActTimeWidth-1:0]              act_time_i,
    input  logic         [   ActTimeWidth-1:0]              idle_period_i,
    input  logic         [               31:0]              aging_interval_i,
    input  gbl_hit_t                                        ovl_hit_i,
    input  gbl_hit_t                                        und_hit_i,
    output gbl_mnt_req_t [    GroupTables-1:0]              mnt_req_o,
    input  logic         [    GroupTables-1:0]              mnt_gnt_i,
    input  gbl_mnt_rsp_t [    GroupTables-1:0]              mnt_rsp_i,
    input  gbl_mnt_req_t [                1:0][MntReqs-1:0] member_mnt_req_i,
    output logic         [                1:0][MntReqs-1:0] member_mnt_gnt_o,
    output gbl_mnt_rsp_t [                1:0][MntReqs-1:0] member_mnt_rsp_o,
    output gbl_down_wr_t                                    down_wr_o,
    output gbl_perr_t                                       perr_o,
    output logic         [               31:0]              unbalanced_o
);

  localparam int unsigned MemberWordWidth = $bits(gbl_member_t) + 1;
  localparam int unsigned OvlTable = 0;
  localparam int unsigned UndTable = 1;
  localparam logic [1:0] SubstNone = 2'd0;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  gbl_mnt_req_t                        grp_req;
  logic                                grp_overlay;
  logic                                grp_gnt;
  gbl_mnt_rsp_t                        grp_rsp;
  logic                                quota_start;
  logic                                quota_clear;
  logic         [                 1:0] quota_subst;
  logic                                quota_ports;
  logic                                quota_reset_counts;
  logic                                job_overlay;
  logic         [  BucketPtrWidth-1:0] job_member_base;
  logic         [MemberLimitWidth-1:0] job_member_limit;
  logic         [   Log2SizeWidth-1:0] job_log2_size;
  logic         [  BucketPtrWidth-1:0] job_bucket_base;
  logic         [  MemberIdxWidth-1:0] job_slot;
  logic         [                15:0] job_target;
  logic         [     WeightWidth-1:0] job_weight;
  logic                                quota_done;
  logic                                quota_parity;
  logic                                quota_slot_valid;
  logic                                quota_any_before;
  logic                                quota_any_after;
  logic         [MemberLimitWidth-1:0] quota_above_count;
  logic                                scan_quota_start;
  logic                                scan_quota_run;
  logic                                scan_quota_pause;
  logic                                scan_quota_quiet;
  logic                                scan_quota_drop;
  logic                                scan_quota_level;
  logic                                scan_quota_done;
  logic                                scan_quota_parity;
  logic                                cmd_above_load;
  logic                                scan_above_load;
  logic                                map_copy;
  logic                                map_copy_level;
  logic                                bucket_start;
  logic         [                 2:0] bucket_mode;
  logic                                bucket_done;
  logic         [                 1:0] above_any;
  logic                                region_valid;
  logic         [                 1:0] region_op;
  logic                                region_bucket_use;
  logic         [  BucketPtrWidth-1:0] region_bucket_base;
  logic         [    BucketPtrWidth:0] region_bucket_length;
  logic                                region_member_use;
  logic                                region_done;
  logic                                region_overlap;
  logic                                write_granted;
  gbl_perr_t                           control_perr;
  gbl_perr_t                           quota_perr;
  gbl_perr_t                           scan_quota_perr;
  gbl_perr_t                           bucket_perr;

  gbl_group_control u_control (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_valid_i           (cmd_valid_i),
      .cmd_ready_o           (cmd_ready_o),
      .cmd_i                 (cmd_i),
      .cpl_valid_o           (cpl_valid_o),
      .cpl_ready_i           (cpl_ready_i),
      .cpl_o                 (cpl_o),
      .admit_count_i         (admit_count_i),
      .retire_count_i        (retire_count_i),
      .aging_interval_i      (aging_interval_i),
      .write_granted_i       (write_granted),
      .grp_req_o             (grp_req),
      .grp_overlay_o         (grp_overlay),
      .grp_gnt_i             (grp_gnt),
      .grp_rsp_i             (grp_rsp),
      .quota_start_o         (quota_start),
      .quota_clear_o         (quota_clear),
      .quota_subst_o         (quota_subst),
      .quota_ports_o         (quota_ports),
      .quota_reset_counts_o  (quota_reset_counts),
      .job_overlay_o         (job_overlay),
      .job_member_base_o     (job_member_base),
      .job_member_limit_o    (job_member_limit),
      .job_log2_size_o       (job_log2_size),
      .job_bucket_base_o     (job_bucket_base),
      .job_slot_o            (job_slot),
      .job_target_o          (job_target),
      .job_weight_o          (job_weight),
      .quota_done_i          (quota_done),
      .quota_parity_i        (quota_parity),
      .quota_slot_valid_i    (quota_slot_valid),
      .quota_any_before_i    (quota_any_before),
      .quota_any_after_i     (quota_any_after),
      .scan_quota_start_o    (scan_quota_start),
      .scan_quota_run_o      (scan_quota_run),
      .scan_quota_pause_o    (scan_quota_pause),
      .scan_quota_drop_o     (scan_quota_drop),
      .scan_quota_level_o    (scan_quota_level),
      .scan_quota_quiet_i    (scan_quota_quiet),
      .scan_quota_done_i     (scan_quota_done),
      .scan_quota_parity_i   (scan_quota_parity),
      .cmd_above_load_o      (cmd_above_load),
      .scan_above_load_o     (scan_above_load),
      .map_copy_o            (map_copy),
      .map_copy_level_o      (map_copy_level),
      .bucket_start_o        (bucket_start),
      .bucket_mode_o         (bucket_mode),
      .bucket_done_i         (bucket_done),
      .bucket_perr_i         (bucket_perr.valid),
      .above_any_i           (above_any),
      .region_valid_o        (region_valid),
      .region_op_o           (region_op),
      .region_bucket_use_o   (region_bucket_use),
      .region_bucket_base_o  (region_bucket_base),
      .region_bucket_length_o(region_bucket_length),
      .region_member_use_o   (region_member_use),
      .region_done_i         (region_done),
      .region_overlap_i      (region_overlap),
      .down_wr_o             (down_wr_o),
      .perr_o                (control_perr),
      .unbalanced_o          (unbalanced_o)
  );

  // ---------------------------------------------------------------------------
  // Occupancy record
  // ---------------------------------------------------------------------------

  gbl_group_region u_region (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op_valid_i     (region_valid),
      .op_i           (region_op),
      .overlay_i      (job_overlay),
      .bucket_use_i   (region_bucket_use),
      .bucket_base_i  (region_bucket_base),
      .bucket_length_i(region_bucket_length),
      .member_use_i   (region_member_use),
      .member_base_i  (job_member_base),
      .member_length_i((BucketPtrWidth + 1)'(job_member_limit)),
      .done_o         (region_done),
      .overlap_o      (region_overlap)
  );

  // ---------------------------------------------------------------------------
  // Member passes
  // ---------------------------------------------------------------------------

  gbl_mnt_req_t                        quota_mem_req;
  logic                                quota_mem_gnt;
  gbl_mnt_req_t                        quota_nh_req;
  logic                                quota_nh_gnt;
  logic                                map_clear;
  logic                                map_set;
  logic         [  MemberIdxWidth-1:0] map_slot;
  gbl_mnt_rsp_t                        member_rsp;
  // The command's unit is never paused, so its quiet flag is left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                quota_quiet;
  /* verilator lint_on UNUSEDSIGNAL */
  gbl_mnt_req_t                        scan_mem_req;
  logic                                scan_mem_gnt;
  gbl_mnt_rsp_t                        scan_member_rsp;
  gbl_mnt_req_t                        scan_nh_req;
  logic                                scan_nh_gnt;
  logic                                scan_map_clear;
  logic                                scan_map_set;
  logic         [  MemberIdxWidth-1:0] scan_map_slot;
  logic         [MemberLimitWidth-1:0] scan_above_count;

  gbl_group_quota u_quota (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (quota_start),
      .clear_i       (quota_clear),
      .pause_i       (1'b0),
      .drop_i        (1'b0),
      .subst_i       (quota_subst),
      .ports_i       (quota_ports),
      .reset_counts_i(quota_reset_counts),
      .overlay_i     (job_overlay),
      .member_base_i (job_member_base),
      .member_limit_i(job_member_limit),
      .log2_size_i   (job_log2_size),
      .slot_i        (job_slot),
      .target_i      (job_target),
      .weight_i      (job_weight),
      .mem_req_o     (quota_mem_req),
      .mem_gnt_i     (quota_mem_gnt),
      .mem_rsp_i     (member_rsp),
      .nh_req_o      (quota_nh_req),
      .nh_gnt_i      (quota_nh_gnt),
      .nh_rsp_i      (mnt_rsp_i[GrpNexthop]),
      .map_clear_o   (map_clear),
      .map_set_o     (map_set),
      .map_slot_o    (map_slot),
      .quiet_o       (quota_quiet),
      .done_o        (quota_done),
      .parity_o      (quota_parity),
      .slot_valid_o  (quota_slot_valid),
      .any_before_o  (quota_any_before),
      .any_after_o   (quota_any_after),
      .above_count_o (quota_above_count),
      .perr_o        (quota_perr)
  );

  // The scan's member passes: quotas and backups of the group it opens. Its
  // requests reach the ports only in the sequencer's opening state, and the
  // checks that only a command needs are left open.
  /* verilator lint_off UNUSEDSIGNAL */
  logic scan_slot_valid;
  logic scan_any_before;
  logic scan_any_after;
  /* verilator lint_on UNUSEDSIGNAL */

  gbl_group_quota u_scan_quota (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (scan_quota_start),
      .clear_i       (1'b0),
      .pause_i       (scan_quota_pause),
      .drop_i        (scan_quota_drop),
      .subst_i       (SubstNone),
      .ports_i       (1'b1),
      .reset_counts_i(1'b0),
      .overlay_i     (job_overlay),
      .member_base_i (job_member_base),
      .member_limit_i(job_member_limit),
      .log2_size_i   (job_log2_size),
      .slot_i        ('0),
      .target_i      ('0),
      .weight_i      ('0),
      .mem_req_o     (scan_mem_req),
      .mem_gnt_i     (scan_mem_gnt),
      .mem_rsp_i     (scan_member_rsp),
      .nh_req_o      (scan_nh_req),
      .nh_gnt_i      (scan_nh_gnt),
      .nh_rsp_i      (mnt_rsp_i[GrpNexthop]),
      .map_clear_o   (scan_map_clear),
      .map_set_o     (scan_map_set),
      .map_slot_o    (scan_map_slot),
      .quiet_o       (scan_quota_quiet),
      .done_o        (scan_quota_done),
      .parity_o      (scan_quota_parity),
      .slot_valid_o  (scan_slot_valid),
      .any_before_o  (scan_any_before),
      .any_after_o   (scan_any_after),
      .above_count_o (scan_above_count),
      .perr_o        (scan_quota_perr)
  );

  // ---------------------------------------------------------------------------
  // Bucket pass and aging step
  // ---------------------------------------------------------------------------

  gbl_mnt_req_t bucket_mem_req;
  logic         bucket_mem_gnt;
  gbl_mnt_req_t bucket_bkt_req;
  logic         bucket_bkt_gnt;
  gbl_mnt_rsp_t bucket_bkt_rsp;
  gbl_mnt_req_t bucket_act_req;
  logic         bucket_act_gnt;
  gbl_mnt_rsp_t bucket_act_rsp;

  gbl_group_bucket u_bucket (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (bucket_start),
      .mode_i            (bucket_mode),
      .overlay_i         (job_overlay),
      .bucket_base_i     (job_bucket_base),
      .log2_size_i       (job_log2_size),
      .member_base_i     (job_member_base),
      .slot_i            (job_slot),
      .act_time_i        (act_time_i),
      .idle_period_i     (idle_period_i),
      .ovl_hit_i         (ovl_hit_i),
      .und_hit_i         (und_hit_i),
      .cmd_map_clear_i   (map_clear),
      .cmd_map_set_i     (map_set),
      .cmd_map_slot_i    (map_slot),
      .cmd_above_load_i  (cmd_above_load),
      .cmd_above_count_i (quota_above_count),
      .scan_map_level_i  (scan_quota_level),
      .scan_map_clear_i  (scan_map_clear),
      .scan_map_set_i    (scan_map_set),
      .scan_map_slot_i   (scan_map_slot),
      .scan_above_load_i (scan_above_load),
      .scan_above_count_i(scan_above_count),
      .map_copy_i        (map_copy),
      .map_copy_level_i  (map_copy_level),
      .above_any_o       (above_any),
      .bkt_req_o         (bucket_bkt_req),
      .bkt_gnt_i         (bucket_bkt_gnt),
      .bkt_rsp_i         (bucket_bkt_rsp),
      .act_req_o         (bucket_act_req),
      .act_gnt_i         (bucket_act_gnt),
      .act_rsp_i         (bucket_act_rsp),
      .mem_req_o         (bucket_mem_req),
      .mem_gnt_i         (bucket_mem_gnt),
      .mem_rsp_i         (member_rsp),
      .done_o            (bucket_done),
      .perr_o            (bucket_perr)
  );

  // ---------------------------------------------------------------------------
  // Shared table requesters, routed by the job's level
  // ---------------------------------------------------------------------------

  always_comb begin
    mnt_req_o = '0;
    if (grp_overlay) mnt_req_o[GrpOvlGroup] = grp_req;
    else mnt_req_o[GrpUndGroup] = grp_req;
    if (job_overlay) begin
      mnt_req_o[GrpOvlBucket]   = bucket_bkt_req;
      mnt_req_o[GrpOvlActivity] = bucket_act_req;
    end else begin
      mnt_req_o[GrpUndBucket]   = bucket_bkt_req;
      mnt_req_o[GrpUndActivity] = bucket_act_req;
    end
    mnt_req_o[GrpNexthop] = quota_nh_req;
    if (!quota_nh_req.valid && scan_quota_run) mnt_req_o[GrpNexthop] = scan_nh_req;
  end

  assign grp_gnt        = grp_overlay ? mnt_gnt_i[GrpOvlGroup] : mnt_gnt_i[GrpUndGroup];
  assign grp_rsp        = grp_overlay ? mnt_rsp_i[GrpOvlGroup] : mnt_rsp_i[GrpUndGroup];
  assign bucket_bkt_gnt = job_overlay ? mnt_gnt_i[GrpOvlBucket] : mnt_gnt_i[GrpUndBucket];
  assign bucket_bkt_rsp = job_overlay ? mnt_rsp_i[GrpOvlBucket] : mnt_rsp_i[GrpUndBucket];
  assign bucket_act_gnt = job_overlay ? mnt_gnt_i[GrpOvlActivity] : mnt_gnt_i[GrpUndActivity];
  assign bucket_act_rsp = job_overlay ? mnt_rsp_i[GrpOvlActivity] : mnt_rsp_i[GrpUndActivity];
  assign quota_nh_gnt   = mnt_gnt_i[GrpNexthop] && quota_nh_req.valid;
  assign scan_nh_gnt    = mnt_gnt_i[GrpNexthop] && !quota_nh_req.valid && scan_quota_run;

  // Writes that lookups can see set the command's drain mark
  always_comb begin
    write_granted = 1'b0;
    for (int tbl = 0; tbl < GroupTables; tbl++) begin
      if (mnt_req_o[tbl].valid && mnt_req_o[tbl].we && mnt_gnt_i[tbl]) begin
        write_granted = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Member tables
  // ---------------------------------------------------------------------------

  gbl_mnt_req_t       engine_mem_req;
  logic               engine_mem_gnt;
  logic               scan_mem_pick;
  logic         [1:0] scan_mem_rd_q;

  // The scan's quota unit comes last, and only while it runs
  assign scan_mem_pick = !quota_mem_req.valid && !bucket_mem_req.valid && scan_quota_run;

  always_comb begin
    engine_mem_req = bucket_mem_req;
    if (quota_mem_req.valid) engine_mem_req = quota_mem_req;
    else if (scan_mem_pick) engine_mem_req = scan_mem_req;
  end

  assign quota_mem_gnt  = engine_mem_gnt && quota_mem_req.valid;
  assign bucket_mem_gnt = engine_mem_gnt && !quota_mem_req.valid && bucket_mem_req.valid;
  assign scan_mem_gnt   = engine_mem_gnt && scan_mem_pick;

  logic         [1:0] table_engine_gnt;
  gbl_mnt_rsp_t [1:0] table_engine_rsp;

  assign engine_mem_gnt = job_overlay ? table_engine_gnt[OvlTable] : table_engine_gnt[UndTable];

  // A read of the scan's quota unit may return after the sequencer has moved
  // on to a command, so its data is routed by its own grants and level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_mem_rd_q <= '0;
    end else begin
      scan_mem_rd_q <= {scan_mem_rd_q[0], scan_mem_gnt && !scan_mem_req.we};
    end
  end

  always_comb begin
    member_rsp = job_overlay ? table_engine_rsp[OvlTable] : table_engine_rsp[UndTable];
    member_rsp.rvalid = member_rsp.rvalid && !scan_mem_rd_q[1];
    scan_member_rsp = scan_quota_level ? table_engine_rsp[OvlTable] : table_engine_rsp[UndTable];
    scan_member_rsp.rvalid = scan_mem_rd_q[1];
  end

  for (genvar tbl = 0; tbl < 2; tbl++) begin : g_member
    localparam int unsigned Rows = (tbl == OvlTable) ? OverlayBuckets : UnderlayBuckets;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam bit TableOverlay = (tbl == OvlTable);

    gbl_mnt_req_t [        MntReqs-1:0] table_req;
    logic         [        MntReqs-1:0] table_gnt;
    gbl_mnt_rsp_t [        MntReqs-1:0] table_rsp;
    logic                               ram_req;
    logic                               ram_we;
    logic                               ram_fill;
    logic         [        RowBits-1:0] ram_addr;
    logic         [MemberWordWidth-1:0] ram_wdata;
    logic         [MemberWordWidth-1:0] ram_rdata;
    logic                               ram_lanes;
    logic                               ram_lane;
    logic         [MemberWordWidth-1:0] unused_row_rdata;

    always_comb begin
      table_req            = member_mnt_req_i[tbl];
      table_req[MntEngine] = (job_overlay == TableOverlay) ? engine_mem_req : '0;
    end

    always_comb begin
      member_mnt_gnt_o[tbl]            = table_gnt;
      member_mnt_gnt_o[tbl][MntEngine] = 1'b0;
      member_mnt_rsp_o[tbl]            = table_rsp;
      member_mnt_rsp_o[tbl][MntEngine] = '0;
    end

    assign table_engine_gnt[tbl] = table_gnt[MntEngine];
    assign table_engine_rsp[tbl] = table_rsp[MntEngine];

    // Lookups never read the member tables, but a table spans many tiles, so
    // the engine's request is registered beside each group of tiles before the
    // access, as on the lookup tables
    gbl_port_arbiter #(
        .Depth       (Rows),
        .Width       (MemberWordWidth),
        .RequestEarly(1'b1)
    ) u_arbiter (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .lk_req_i       (1'b0),
        .lk_we_i        (1'b0),
        .lk_addr_i      ('0),
        .lk_wdata_i     ('0),
        .mnt_req_i      (table_req),
        .mnt_gnt_o      (table_gnt),
        .mnt_rsp_o      (table_rsp),
        .mnt_row_rdata_o(unused_row_rdata),
        .sram_req_o     (ram_req),
        .sram_we_o      (ram_we),
        .sram_fill_o    (ram_fill),
        .sram_addr_o    (ram_addr),
        .sram_lanes_o   (ram_lanes),
        .sram_lane_o    (ram_lane),
        .sram_wdata_o   (ram_wdata),
        .sram_rdata_i   (ram_rdata)
    );

    gbl_sram_sp #(
        .Depth       (Rows),
        .Width       (MemberWordWidth),
        .RequestEarly(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .fill_i (ram_fill),
        .addr_i (ram_addr),
        .lanes_i(ram_lanes),
        .lane_i (ram_lane),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Parity reports
  // ---------------------------------------------------------------------------

  always_comb begin
    perr_o = '0;
    if (control_perr.valid) perr_o = control_perr;
    else if (quota_perr.valid) perr_o = quota_perr;
    else if (scan_quota_perr.valid) perr_o = scan_quota_perr;
    else if (bucket_perr.valid) perr_o = bucket_perr;
  end

endmodule
