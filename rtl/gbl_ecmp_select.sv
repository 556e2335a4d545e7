// Resilient ECMP selection for one level of group indirection
//
// A forward lookup of this level's type reads its group entry, adds the masked
// flow hash to the group's bucket base and reads that bucket, stamping the
// bucket's activity entry in the same clock. The overlay instance turns the
// bucket into an underlay group, taking the backup when the primary group is
// marked down, and the underlay instance hands both member next hops on. Every
// lookup leaves six clocks after it enters, and other kinds pass unchanged.
module gbl_ecmp_select
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter bit                             Overlay     = 1'b0,
    parameter int unsigned                    GroupCount  = UnderlayGroups,
    parameter int unsigned                    BucketCount = UnderlayBuckets,
    parameter logic        [TableIdWidth-1:0] TblGroup    = TblUndGroup,
    parameter logic        [TableIdWidth-1:0] TblBucket   = TblUndBucket,
    // Lookups only write the activity memory, so its id is never reported
    /* verilator lint_off UNUSEDPARAM */
    parameter logic        [TableIdWidth-1:0] TblActivity = TblUndActivity
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            ctx_valid_i,
    input  gbl_lk_ctx_t                     ctx_i,
    input  logic         [ActTimeWidth-1:0] act_time_i,
    input  gbl_down_wr_t                    down_wr_i,
    input  gbl_down_wr_t                    eng_down_wr_i,
    input  gbl_mnt_req_t [     MntReqs-1:0] group_mnt_req_i,
    output logic         [     MntReqs-1:0] group_mnt_gnt_o,
    output gbl_mnt_rsp_t [     MntReqs-1:0] group_mnt_rsp_o,
    input  gbl_mnt_req_t [     MntReqs-1:0] bucket_mnt_req_i,
    output logic         [     MntReqs-1:0] bucket_mnt_gnt_o,
    output gbl_mnt_rsp_t [     MntReqs-1:0] bucket_mnt_rsp_o,
    input  gbl_mnt_req_t [     MntReqs-1:0] activity_mnt_req_i,
    output logic         [     MntReqs-1:0] activity_mnt_gnt_o,
    output gbl_mnt_rsp_t [     MntReqs-1:0] activity_mnt_rsp_o,
    output gbl_hit_t                        hit_o,
    output gbl_perr_t                       perr_o,
    output logic                            ctx_valid_o,
    output gbl_lk_ctx_t                     ctx_o
);

  localparam gbl_fwd_type_e LevelType = Overlay ? FwdOverlay : FwdUnderlay;

  localparam int unsigned GroupWidth = $bits(gbl_group_t) + 1;
  localparam int unsigned BucketWidth = $bits(gbl_bucket_t) + 1;
  localparam int unsigned ActivityWidth = $bits(gbl_activity_t) + 1;
  localparam int unsigned GroupAddrWidth = (GroupCount > 1) ? $clog2(GroupCount) : 1;
  localparam int unsigned BucketAddrWidth = (BucketCount > 1) ? $clog2(BucketCount) : 1;

  // Hash bits above the largest group size never reach the sum
  localparam int unsigned MaskWidth = GroupLog2Max;
  localparam int unsigned SumWidth = ((BucketPtrWidth > MaskWidth) ? BucketPtrWidth : MaskWidth) + 1;

  localparam int unsigned CtxWidth = $bits(gbl_lk_ctx_t);
  localparam int unsigned FrontWidth = 1 + CtxWidth;
  localparam int unsigned BackWidth = 2 + BucketPtrWidth + CtxWidth;

  // ---------------------------------------------------------------------------
  // Clock 0: decode and group read
  // ---------------------------------------------------------------------------

  logic                             lk_act_c0;
  logic                             lk_group_in_range_c0;
  logic                             lk_group_req_c0;
  logic        [GroupAddrWidth-1:0] lk_group_addr_c0;
  gbl_lk_ctx_t                      ctx_c0;

  assign lk_act_c0 = ctx_valid_i && (ctx_i.action == ActForward) &&
      (ctx_i.fwd.type_sel == LevelType);
  assign lk_group_in_range_c0 = 32'(ctx_i.fwd.index) < GroupCount;
  assign lk_group_req_c0 = lk_act_c0 && lk_group_in_range_c0;
  assign lk_group_addr_c0 = ctx_i.fwd.index[GroupAddrWidth-1:0];

  always_comb begin
    ctx_c0 = ctx_i;
    if (lk_act_c0 && !lk_group_in_range_c0) begin
      ctx_c0.action = ActTrap;
      ctx_c0.reason = RsnBadIndex;
    end
  end

  // Group table
  logic                      group_arb_ram_req;
  logic                      group_arb_ram_we;
  logic                      group_arb_ram_fill;
  logic [GroupAddrWidth-1:0] group_arb_ram_addr;
  logic [    GroupWidth-1:0] group_arb_ram_wdata;
  logic [    GroupWidth-1:0] group_ram_rdata;
  logic                      group_arb_ram_lanes;
  logic                      group_arb_ram_lane;
  logic [    GroupWidth-1:0] unused_group_row_rdata;

  gbl_port_arbiter #(
      .Depth(GroupCount),
      .Width(GroupWidth)
  ) u_group_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_req_i       (lk_group_req_c0),
      .lk_we_i        (1'b0),
      .lk_addr_i      (lk_group_addr_c0),
      .lk_wdata_i     ('0),
      .mnt_req_i      (group_mnt_req_i),
      .mnt_gnt_o      (group_mnt_gnt_o),
      .mnt_rsp_o      (group_mnt_rsp_o),
      .mnt_row_rdata_o(unused_group_row_rdata),
      .sram_req_o     (group_arb_ram_req),
      .sram_we_o      (group_arb_ram_we),
      .sram_fill_o    (group_arb_ram_fill),
      .sram_addr_o    (group_arb_ram_addr),
      .sram_lanes_o   (group_arb_ram_lanes),
      .sram_lane_o    (group_arb_ram_lane),
      .sram_wdata_o   (group_arb_ram_wdata),
      .sram_rdata_i   (group_ram_rdata)
  );

  gbl_sram_sp #(
      .Depth(GroupCount),
      .Width(GroupWidth)
  ) u_group_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (group_arb_ram_req),
      .we_i   (group_arb_ram_we),
      .fill_i (group_arb_ram_fill),
      .addr_i (group_arb_ram_addr),
      .lanes_i(group_arb_ram_lanes),
      .lane_i (group_arb_ram_lane),
      .wdata_i(group_arb_ram_wdata),
      .rdata_o(group_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Clocks 1 and 2: group check and bucket index
  // ---------------------------------------------------------------------------

  logic                         valid_c1;
  logic        [FrontWidth-1:0] front_c1;
  logic                         valid_c2;
  logic        [FrontWidth-1:0] front_c2;
  logic                         lk_group_rd_c2;
  gbl_lk_ctx_t                  ctx_c2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c1 <= 1'b0;
    end else begin
      valid_c1 <= ctx_valid_i;
    end
  end

  // The first context register loads in every clock. An enable on ctx_valid_i
  // would hang every context bit on the input valid, which already carries the
  // group request and the arbiter grant in this clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_c1 <= '0;
    end else begin
      front_c1 <= {lk_group_req_c0, ctx_c0};
    end
  end

  gbl_delay #(
      .Width (FrontWidth),
      .Stages(SramReadLatency - 1)
  ) u_front_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_c1),
      .data_i (front_c1),
      .valid_o(valid_c2),
      .data_o (front_c2)
  );

  assign lk_group_rd_c2 = valid_c2 && front_c2[FrontWidth-1];
  assign ctx_c2 = gbl_lk_ctx_t'(front_c2[CtxWidth-1:0]);

  // The engine's fields of the group entry (resilient, member region) are not
  // needed by lookups.
  /* verilator lint_off UNUSEDSIGNAL */
  gbl_group_t                  group_c2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        group_parity_bad_c2;
  logic                        group_usable_c2;
  logic        [MaskWidth-1:0] flow_hash_c2;
  logic        [MaskWidth-1:0] hash_mask_c2;
  logic        [ SumWidth-1:0] bucket_sum_c2;
  logic                        bucket_in_range_c2;
  logic                        group_perr_c2;
  logic                        bucket_rd_next_c2;
  gbl_lk_ctx_t                 ctx_next_c2;

  assign group_c2 = gbl_group_t'(group_ram_rdata[GroupWidth-2:0]);
  assign group_parity_bad_c2 = ^group_ram_rdata;
  assign group_usable_c2 = group_c2.valid &&
      (32'(group_c2.log2_size) >= GroupLog2Min) &&
      (32'(group_c2.log2_size) <= GroupLog2Max);

  // Hash select
  always_comb begin
    case (group_c2.hash_sel)
      HashCrc32Low: flow_hash_c2 = ctx_c2.hash.crc32[MaskWidth-1:0];
      HashCrc32High: flow_hash_c2 = ctx_c2.hash.crc32[16+:MaskWidth];
      HashCrc16: flow_hash_c2 = ctx_c2.hash.crc16[MaskWidth-1:0];
      default: flow_hash_c2 = ctx_c2.hash.crc32[MaskWidth-1:0] ^ ctx_c2.hash.crc16[MaskWidth-1:0];
    endcase
  end

  for (genvar bit_idx = 0; bit_idx < MaskWidth; bit_idx++) begin : g_mask
    assign hash_mask_c2[bit_idx] = bit_idx < 32'(group_c2.log2_size);
  end

  // Bucket index
  // The base and masked hash meet in a single carry-propagate add, so that the
  // range check and the trap decision still fit in this clock.
  assign bucket_sum_c2 = SumWidth'(group_c2.bucket_base) + SumWidth'(flow_hash_c2 & hash_mask_c2);
  assign bucket_in_range_c2 = 32'(bucket_sum_c2) < BucketCount;

  always_comb begin
    ctx_next_c2       = ctx_c2;
    bucket_rd_next_c2 = 1'b0;
    if (lk_group_rd_c2) begin
      if (group_parity_bad_c2) begin
        ctx_next_c2.action = ActTrap;
        ctx_next_c2.reason = RsnParity;
      end else if (!group_usable_c2) begin
        ctx_next_c2.action = ActTrap;
        ctx_next_c2.reason = RsnGroupInval;
      end else if (!bucket_in_range_c2) begin
        ctx_next_c2.action = ActTrap;
        ctx_next_c2.reason = RsnBadIndex;
      end else begin
        bucket_rd_next_c2 = 1'b1;
      end
    end
  end

  assign group_perr_c2 = lk_group_rd_c2 && group_parity_bad_c2;

  // ---------------------------------------------------------------------------
  // Clock 3: bucket read and activity write
  // ---------------------------------------------------------------------------

  logic                             valid_c3;
  logic                             lk_bucket_req_c3;
  logic                             group_perr_c3;
  logic        [BucketPtrWidth-1:0] bucket_c3;
  gbl_lk_ctx_t                      ctx_c3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c3         <= 1'b0;
      lk_bucket_req_c3 <= 1'b0;
      group_perr_c3    <= 1'b0;
    end else begin
      valid_c3         <= valid_c2;
      lk_bucket_req_c3 <= bucket_rd_next_c2;
      group_perr_c3    <= group_perr_c2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_c3 <= '0;
    end else if (valid_c2) begin
      ctx_c3 <= ctx_next_c2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_c3 <= '0;
    end else if (lk_group_rd_c2) begin
      bucket_c3 <= bucket_sum_c2[BucketPtrWidth-1:0];
    end
  end

  logic          [BucketAddrWidth-1:0] lk_bucket_addr_c3;
  gbl_activity_t                       activity_c3;
  logic          [  ActivityWidth-1:0] lk_activity_wdata_c3;

  assign lk_bucket_addr_c3     = bucket_c3[BucketAddrWidth-1:0];
  assign activity_c3.idle_mark = 1'b0;
  assign activity_c3.stamp     = act_time_i;
  assign lk_activity_wdata_c3  = {^activity_c3, activity_c3};

  assign hit_o.valid           = lk_bucket_req_c3;
  assign hit_o.bucket          = bucket_c3;

  // Bucket memory
  logic                       bucket_arb_ram_req;
  logic                       bucket_arb_ram_we;
  logic                       bucket_arb_ram_fill;
  logic [BucketAddrWidth-1:0] bucket_arb_ram_addr;
  logic [    BucketWidth-1:0] bucket_arb_ram_wdata;
  logic [    BucketWidth-1:0] bucket_ram_rdata;
  logic                       bucket_arb_ram_lanes;
  logic                       bucket_arb_ram_lane;
  logic [    BucketWidth-1:0] unused_bucket_row_rdata;

  gbl_port_arbiter #(
      .Depth(BucketCount),
      .Width(BucketWidth)
  ) u_bucket_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_req_i       (lk_bucket_req_c3),
      .lk_we_i        (1'b0),
      .lk_addr_i      (lk_bucket_addr_c3),
      .lk_wdata_i     ('0),
      .mnt_req_i      (bucket_mnt_req_i),
      .mnt_gnt_o      (bucket_mnt_gnt_o),
      .mnt_rsp_o      (bucket_mnt_rsp_o),
      .mnt_row_rdata_o(unused_bucket_row_rdata),
      .sram_req_o     (bucket_arb_ram_req),
      .sram_we_o      (bucket_arb_ram_we),
      .sram_fill_o    (bucket_arb_ram_fill),
      .sram_addr_o    (bucket_arb_ram_addr),
      .sram_lanes_o   (bucket_arb_ram_lanes),
      .sram_lane_o    (bucket_arb_ram_lane),
      .sram_wdata_o   (bucket_arb_ram_wdata),
      .sram_rdata_i   (bucket_ram_rdata)
  );

  gbl_sram_sp #(
      .Depth(BucketCount),
      .Width(BucketWidth)
  ) u_bucket_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bucket_arb_ram_req),
      .we_i   (bucket_arb_ram_we),
      .fill_i (bucket_arb_ram_fill),
      .addr_i (bucket_arb_ram_addr),
      .lanes_i(bucket_arb_ram_lanes),
      .lane_i (bucket_arb_ram_lane),
      .wdata_i(bucket_arb_ram_wdata),
      .rdata_o(bucket_ram_rdata)
  );

  // Activity memory
  logic                       activity_arb_ram_req;
  logic                       activity_arb_ram_we;
  logic                       activity_arb_ram_fill;
  logic [BucketAddrWidth-1:0] activity_arb_ram_addr;
  logic [  ActivityWidth-1:0] activity_arb_ram_wdata;
  logic [  ActivityWidth-1:0] activity_ram_rdata;
  logic                       activity_arb_ram_lanes;
  logic                       activity_arb_ram_lane;
  logic [  ActivityWidth-1:0] unused_activity_row_rdata;

  gbl_port_arbiter #(
      .Depth(BucketCount),
      .Width(ActivityWidth)
  ) u_activity_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_req_i       (lk_bucket_req_c3),
      .lk_we_i        (1'b1),
      .lk_addr_i      (lk_bucket_addr_c3),
      .lk_wdata_i     (lk_activity_wdata_c3),
      .mnt_req_i      (activity_mnt_req_i),
      .mnt_gnt_o      (activity_mnt_gnt_o),
      .mnt_rsp_o      (activity_mnt_rsp_o),
      .mnt_row_rdata_o(unused_activity_row_rdata),
      .sram_req_o     (activity_arb_ram_req),
      .sram_we_o      (activity_arb_ram_we),
      .sram_fill_o    (activity_arb_ram_fill),
      .sram_addr_o    (activity_arb_ram_addr),
      .sram_lanes_o   (activity_arb_ram_lanes),
      .sram_lane_o    (activity_arb_ram_lane),
      .sram_wdata_o   (activity_arb_ram_wdata),
      .sram_rdata_i   (activity_ram_rdata)
  );

  gbl_sram_sp #(
      .Depth(BucketCount),
      .Width(ActivityWidth)
  ) u_activity_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (activity_arb_ram_req),
      .we_i   (activity_arb_ram_we),
      .fill_i (activity_arb_ram_fill),
      .addr_i (activity_arb_ram_addr),
      .lanes_i(activity_arb_ram_lanes),
      .lane_i (activity_arb_ram_lane),
      .wdata_i(activity_arb_ram_wdata),
      .rdata_o(activity_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Clock 5: bucket check and member choice
  // ---------------------------------------------------------------------------

  logic                             valid_c5;
  logic        [     BackWidth-1:0] back_c5;
  logic                             lk_bucket_rd_c5;
  logic                             group_perr_c5;
  logic        [BucketPtrWidth-1:0] bucket_c5;
  gbl_lk_ctx_t                      ctx_c5;

  gbl_delay #(
      .Width (BackWidth),
      .Stages(SramReadLatency)
  ) u_back_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_c3),
      .data_i ({lk_bucket_req_c3, group_perr_c3, bucket_c3, ctx_c3}),
      .valid_o(valid_c5),
      .data_o (back_c5)
  );

  assign lk_bucket_rd_c5 = valid_c5 && back_c5[BackWidth-1];
  assign group_perr_c5 = valid_c5 && back_c5[BackWidth-2];
  assign bucket_c5 = back_c5[CtxWidth+:BucketPtrWidth];
  assign ctx_c5 = gbl_lk_ctx_t'(back_c5[CtxWidth-1:0]);

  // Member slots are the engine's business
  /* verilator lint_off UNUSEDSIGNAL */
  gbl_bucket_t bucket_word_c5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        bucket_parity_bad_c5;
  logic        primary_down_c5;
  logic        bucket_perr_c5;
  gbl_lk_ctx_t ctx_next_c5;

  assign bucket_word_c5 = gbl_bucket_t'(bucket_ram_rdata[BucketWidth-2:0]);
  assign bucket_parity_bad_c5 = ^bucket_ram_rdata;
  assign bucket_perr_c5 = lk_bucket_rd_c5 && bucket_parity_bad_c5;

  // Down bits
  // A write lands at the clock edge, so a lookup reading the same bit in that
  // clock still sees the old value. The command's write is registered here
  // first, because its valid comes from the executor's go logic and reaches
  // every down bit. Its completion leaves the queue a clock after the write is
  // issued at the earliest, and lookups read the bits many clocks after
  // admission, so the extra clock is never seen. The command's write wins over
  // the group engine's when both name one group in the same clock.
  if (Overlay) begin : g_down
    logic         [UnderlayGroups-1:0] down_q;
    logic         [UnderlayGroups-1:0] down_d;
    gbl_down_wr_t                      cmd_down_wr_c1;
    logic                              primary_in_range_c5;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_down_wr_c1.valid <= 1'b0;
      end else begin
        cmd_down_wr_c1.valid <= down_wr_i.valid;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_down_wr_c1.group <= '0;
        cmd_down_wr_c1.down  <= 1'b0;
      end else if (down_wr_i.valid) begin
        cmd_down_wr_c1.group <= down_wr_i.group;
        cmd_down_wr_c1.down  <= down_wr_i.down;
      end
    end

    always_comb begin
      down_d = down_q;
      if (eng_down_wr_i.valid) begin
        down_d[eng_down_wr_i.group] = eng_down_wr_i.down;
      end
      if (cmd_down_wr_c1.valid) begin
        down_d[cmd_down_wr_c1.group] = cmd_down_wr_c1.down;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        down_q <= '0;
      end else if (eng_down_wr_i.valid || cmd_down_wr_c1.valid) begin
        down_q <= down_d;
      end
    end

    assign primary_in_range_c5 = 32'(bucket_word_c5.primary.target) < UnderlayGroups;
    assign primary_down_c5 = primary_in_range_c5 &&
        down_q[bucket_word_c5.primary.target[UnderlayIdxWidth-1:0]];
  end else begin : g_no_down
    // The underlay level has no down bits
    gbl_down_wr_t unused_down_wr;

    assign unused_down_wr  = down_wr_i ^ eng_down_wr_i;
    assign primary_down_c5 = 1'b0;
  end

  always_comb begin
    ctx_next_c5 = ctx_c5;
    if (lk_bucket_rd_c5) begin
      if (bucket_parity_bad_c5) begin
        ctx_next_c5.action = ActTrap;
        ctx_next_c5.reason = RsnParity;
      end else if (!bucket_word_c5.primary.valid) begin
        ctx_next_c5.action = ActTrap;
        ctx_next_c5.reason = RsnNoMember;
      end else if (Overlay) begin
        ctx_next_c5.fwd.type_sel = FwdUnderlay;
        if (primary_down_c5 && bucket_word_c5.backup.valid) begin
          ctx_next_c5.fwd.index = bucket_word_c5.backup.target;
        end else begin
          ctx_next_c5.fwd.index = bucket_word_c5.primary.target;
        end
      end else begin
        ctx_next_c5.direct       = 1'b0;
        ctx_next_c5.nh_primary   = bucket_word_c5.primary.target;
        ctx_next_c5.backup_valid = bucket_word_c5.backup.valid;
        ctx_next_c5.nh_backup    = bucket_word_c5.backup.target;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clock 6: output and parity report
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_o <= 1'b0;
    end else begin
      ctx_valid_o <= valid_c5;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_o <= '0;
    end else if (valid_c5) begin
      ctx_o <= ctx_next_c5;
    end
  end

  // A group error is held back to this stage, so that the group error of one
  // lookup and the bucket error of another never meet in the same clock.
  gbl_perr_t perr_next;

  always_comb begin
    perr_next = '0;
    if (group_perr_c5) begin
      perr_next.valid    = 1'b1;
      perr_next.table_id = TblGroup;
      perr_next.addr     = MntAddrWidth'(ctx_c5.fwd.index);
    end else if (bucket_perr_c5) begin
      perr_next.valid    = 1'b1;
      perr_next.table_id = TblBucket;
      perr_next.addr     = MntAddrWidth'(bucket_c5);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_o.valid <= 1'b0;
    end else begin
      perr_o.valid <= perr_next.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_o.table_id <= '0;
      perr_o.addr     <= '0;
    end else if (perr_next.valid) begin
      perr_o.table_id <= perr_next.table_id;
      perr_o.addr     <= perr_next.addr;
    end
  end

endmodule
