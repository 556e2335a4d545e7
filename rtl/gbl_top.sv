// Gable-ECMP forwarding lookup
//
// A key is admitted by gbl_admit, walks the trie and the group stages at a
// fixed latency, and its result waits in the result FIFO until the consumer
// takes it. Every table sits behind a port arbiter that gives lookups the port
// when they need it and shares the other cycles among initialization, the
// owning engine, raw access and the scrubber.
module gbl_top
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Key stream
    input  logic     key_valid_i,
    output logic     key_ready_o,
    input  gbl_key_t key_data_i,

    // Result stream
    output logic        res_valid_o,
    input  logic        res_ready_i,
    output gbl_result_t res_data_o,

    // Port liveness from the MACs
    input logic [PortCount-1:0] port_live_i,

    // AXI4-Lite register port
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [AxilAddrWidth-1:0] s_axil_awaddr_i,
    input  logic [              2:0] s_axil_awprot_i,
    input  logic                     s_axil_wvalid_i,
    output logic                     s_axil_wready_o,
    input  logic [AxilDataWidth-1:0] s_axil_wdata_i,
    input  logic [              3:0] s_axil_wstrb_i,
    output logic                     s_axil_bvalid_o,
    input  logic                     s_axil_bready_i,
    output logic [              1:0] s_axil_bresp_o,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    input  logic [AxilAddrWidth-1:0] s_axil_araddr_i,
    input  logic [              2:0] s_axil_arprot_i,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,
    output logic [AxilDataWidth-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,

    // Command stream
    input  logic                    cmd_tvalid_i,
    output logic                    cmd_tready_o,
    input  logic [CmdDataWidth-1:0] cmd_tdata_i,
    input  logic                    cmd_tlast_i,
    input  logic                    cmd_tuser_i,

    // Completion stream
    output logic                    cpl_tvalid_o,
    input  logic                    cpl_tready_i,
    output logic [CmdDataWidth-1:0] cpl_tdata_o,
    output logic                    cpl_tlast_o,
    output logic                    cpl_tuser_o,

    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Reset and liveness
  // ---------------------------------------------------------------------------

  logic rst_n;
  logic [PortCount-1:0] mac_admit_live;

  gbl_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_n)
  );

  gbl_sync #(
      .Width(PortCount)
  ) u_live_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .async_i(port_live_i),
      .sync_o (mac_admit_live)
  );

  // ---------------------------------------------------------------------------
  // Maintenance fabric, one requester set per table
  // ---------------------------------------------------------------------------

  gbl_mnt_req_t [TableCount-1:0][MntReqs-1:0] mnt_req;
  logic         [TableCount-1:0][MntReqs-1:0] mnt_gnt;
  gbl_mnt_rsp_t [TableCount-1:0][MntReqs-1:0] mnt_rsp;

  gbl_mnt_req_t [TableCount-1:0]              init_tbl_req;
  gbl_mnt_req_t [TableCount-1:0]              scrub_tbl_req;
  gbl_mnt_req_t [TableCount-1:0]              cmd_tbl_raw_req;
  gbl_mnt_req_t [TableCount-1:0]              cmd_tbl_eng_req;
  logic         [TableCount-1:0]              tbl_init_gnt;
  logic         [TableCount-1:0]              tbl_scrub_gnt;
  logic         [TableCount-1:0]              tbl_cmd_raw_gnt;
  logic         [TableCount-1:0]              tbl_cmd_eng_gnt;
  gbl_mnt_rsp_t [TableCount-1:0]              tbl_scrub_rsp;
  gbl_mnt_rsp_t [TableCount-1:0]              tbl_cmd_raw_rsp;
  gbl_mnt_rsp_t [TableCount-1:0]              tbl_cmd_eng_rsp;

  // Engine requester of each table: the dispatcher for the seed and next-hop
  // tables, the route update unit for the node banks and the result memory, the
  // group engine for the group, bucket and activity tables. Next-hop copy A is
  // shared between the dispatcher and the group engine. The long-prefix unit
  // and the group engine drive the engine requesters of their own tables inside.
  gbl_mnt_req_t [TableCount-1:0]              eng_tbl_req;
  logic         [TableCount-1:0]              tbl_eng_gnt;
  gbl_mnt_rsp_t [TableCount-1:0]              tbl_eng_rsp;

  for (genvar tbl = 0; tbl < TableCount; tbl++) begin : g_fabric
    localparam logic [TableIdWidth-1:0] TableId = TableIdWidth'(tbl);

    assign mnt_req[tbl][MntInit]   = init_tbl_req[tbl];
    assign mnt_req[tbl][MntEngine] = eng_tbl_req[tbl];
    assign mnt_req[tbl][MntRaw]    = cmd_tbl_raw_req[tbl];
    assign mnt_req[tbl][MntScrub]  = scrub_tbl_req[tbl];

    assign tbl_init_gnt[tbl]       = mnt_gnt[tbl][MntInit];
    assign tbl_eng_gnt[tbl]        = mnt_gnt[tbl][MntEngine];
    assign tbl_cmd_raw_gnt[tbl]    = mnt_gnt[tbl][MntRaw];
    assign tbl_scrub_gnt[tbl]      = mnt_gnt[tbl][MntScrub];

    assign tbl_eng_rsp[tbl]        = mnt_rsp[tbl][MntEngine];
    assign tbl_cmd_raw_rsp[tbl]    = mnt_rsp[tbl][MntRaw];
    assign tbl_scrub_rsp[tbl]      = mnt_rsp[tbl][MntScrub];

    // Tables that this build does not have answer nothing
    if (!gbl_table_exists(TableId)) begin : g_absent
      assign mnt_gnt[tbl] = '0;
      assign mnt_rsp[tbl] = '0;
    end
  end

  gbl_mnt_req_t [       Levels:0] route_tbl_req;
  logic         [       Levels:0] tbl_route_gnt;
  gbl_mnt_rsp_t [       Levels:0] tbl_route_rsp;
  gbl_mnt_req_t [GroupTables-1:0] group_tbl_req;
  logic         [GroupTables-1:0] tbl_group_gnt;
  gbl_mnt_rsp_t [GroupTables-1:0] tbl_group_rsp;
  gbl_mnt_req_t                   share_tbl_nh_req;
  logic                           tbl_share_nh_gnt;
  gbl_mnt_rsp_t                   tbl_share_nh_rsp;
  logic         [            1:0] share_nh_gnt;
  gbl_mnt_rsp_t [            1:0] share_nh_rsp;

  localparam int unsigned GroupTableIds[GroupTables] = '{
      32'(TblOvlGroup),
      32'(TblOvlBucket),
      32'(TblOvlActivity),
      32'(TblUndGroup),
      32'(TblUndBucket),
      32'(TblUndActivity),
      32'(TblNexthopA)
  };

  always_comb begin
    eng_tbl_req              = '0;
    eng_tbl_req[TblSeed]     = cmd_tbl_eng_req[TblSeed];
    eng_tbl_req[TblNexthopB] = cmd_tbl_eng_req[TblNexthopB];
    eng_tbl_req[TblNexthopA] = share_tbl_nh_req;
    for (int level = 0; level < Levels; level++) begin
      eng_tbl_req[32'(TblNode0)+level] = route_tbl_req[level];
    end
    eng_tbl_req[TblResult] = route_tbl_req[Levels];
    for (int grp = 0; grp < GrpNexthop; grp++) begin
      eng_tbl_req[GroupTableIds[grp]] = group_tbl_req[grp];
    end
  end

  always_comb begin
    tbl_cmd_eng_gnt              = '0;
    tbl_cmd_eng_rsp              = '0;
    tbl_cmd_eng_gnt[TblSeed]     = tbl_eng_gnt[TblSeed];
    tbl_cmd_eng_rsp[TblSeed]     = tbl_eng_rsp[TblSeed];
    tbl_cmd_eng_gnt[TblNexthopB] = tbl_eng_gnt[TblNexthopB];
    tbl_cmd_eng_rsp[TblNexthopB] = tbl_eng_rsp[TblNexthopB];
    tbl_cmd_eng_gnt[TblNexthopA] = share_nh_gnt[0];
    tbl_cmd_eng_rsp[TblNexthopA] = share_nh_rsp[0];
    for (int level = 0; level < Levels; level++) begin
      tbl_route_gnt[level] = tbl_eng_gnt[32'(TblNode0)+level];
      tbl_route_rsp[level] = tbl_eng_rsp[32'(TblNode0)+level];
    end
    tbl_route_gnt[Levels] = tbl_eng_gnt[TblResult];
    tbl_route_rsp[Levels] = tbl_eng_rsp[TblResult];
    for (int grp = 0; grp < GrpNexthop; grp++) begin
      tbl_group_gnt[grp] = tbl_eng_gnt[GroupTableIds[grp]];
      tbl_group_rsp[grp] = tbl_eng_rsp[GroupTableIds[grp]];
    end
    tbl_group_gnt[GrpNexthop] = share_nh_gnt[1];
    tbl_group_rsp[GrpNexthop] = share_nh_rsp[1];
  end

  assign tbl_share_nh_gnt = tbl_eng_gnt[TblNexthopA];
  assign tbl_share_nh_rsp = tbl_eng_rsp[TblNexthopA];

  // Next-hop copy A: dispatcher writes and group engine port reads
  gbl_mnt_share u_nexthop_share (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .req_i ({group_tbl_req[GrpNexthop], cmd_tbl_eng_req[TblNexthopA]}),
      .lock_i(2'b00),
      .gnt_o (share_nh_gnt),
      .rsp_o (share_nh_rsp),
      .req_o (share_tbl_nh_req),
      .gnt_i (tbl_share_nh_gnt),
      .rsp_i (tbl_share_nh_rsp)
  );

  // ---------------------------------------------------------------------------
  // Admission, result FIFO and liveness choice
  // ---------------------------------------------------------------------------

  logic                                  init_done;
  logic                                  admit_lk_valid_c1;
  gbl_key_t                              admit_lk_key_c1;
  logic                                  nh_admit_valid_c54;
  gbl_fifo_entry_t                       nh_admit_entry_c54;
  logic            [DrainCountWidth-1:0] admit_cmd_admit_count;
  logic            [DrainCountWidth-1:0] admit_cmd_retire_count;

  gbl_admit u_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .init_done_i   (init_done),
      .key_valid_i   (key_valid_i),
      .key_ready_o   (key_ready_o),
      .key_data_i    (key_data_i),
      .lk_valid_o    (admit_lk_valid_c1),
      .lk_key_o      (admit_lk_key_c1),
      .fifo_valid_i  (nh_admit_valid_c54),
      .fifo_entry_i  (nh_admit_entry_c54),
      .port_live_i   (mac_admit_live),
      .res_valid_o   (res_valid_o),
      .res_ready_i   (res_ready_i),
      .res_data_o    (res_data_o),
      .admit_count_o (admit_cmd_admit_count),
      .retire_count_o(admit_cmd_retire_count)
  );

  // ---------------------------------------------------------------------------
  // Key and hash
  // ---------------------------------------------------------------------------

  gbl_perr_t [PerrSources-1:0] unit_regs_perr;
  logic                        hash_dly_valid;
  gbl_hash_t                   hash_dly_hash;
  logic                        hash_dly_perr;

  gbl_key_hash u_key_hash (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .lk_valid_i    (admit_lk_valid_c1),
      .lk_key_i      (admit_lk_key_c1),
      .seed_mnt_req_i(mnt_req[TblSeed]),
      .seed_mnt_gnt_o(mnt_gnt[TblSeed]),
      .seed_mnt_rsp_o(mnt_rsp[TblSeed]),
      .perr_o        (unit_regs_perr[PerrSrcHash]),
      .hash_valid_o  (hash_dly_valid),
      .hash_o        (hash_dly_hash),
      .hash_perr_o   (hash_dly_perr)
  );

  // Key identity and hash travel beside the walk
  localparam int unsigned SideWidth = $bits(gbl_hash_t) + 1;

  logic                         key_dly_valid_c35;
  logic        [KeyIdWidth-1:0] key_dly_id_c35;
  logic                         hash_dly_valid_c35;  // aligned with key_dly_valid_c35
  logic        [ SideWidth-1:0] hash_dly_side_c35;
  gbl_lk_ctx_t                  dly_merge_ctx_c35;

  gbl_delay #(
      .Width (KeyIdWidth),
      .Stages(ClkWalkOut - ClkWalkIn)
  ) u_key_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(admit_lk_valid_c1),
      .data_i (admit_lk_key_c1.key_id),
      .valid_o(key_dly_valid_c35),
      .data_o (key_dly_id_c35)
  );

  gbl_delay #(
      .Width (SideWidth),
      .Stages(ClkWalkOut - ClkWalkIn - HashLatency)
  ) u_hash_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(hash_dly_valid),
      .data_i ({hash_dly_hash, hash_dly_perr}),
      .valid_o(hash_dly_valid_c35),
      .data_o (hash_dly_side_c35)
  );

  always_comb begin
    dly_merge_ctx_c35        = '0;
    dly_merge_ctx_c35.key_id = key_dly_id_c35;
    dly_merge_ctx_c35.hash   = hash_dly_side_c35[1+:$bits(gbl_hash_t)];
    dly_merge_ctx_c35.action = ActForward;
    dly_merge_ctx_c35.reason = RsnNone;
    if (hash_dly_side_c35[0]) begin
      dly_merge_ctx_c35.action = ActTrap;
      dly_merge_ctx_c35.reason = RsnParity;
    end
  end

  // ---------------------------------------------------------------------------
  // Trie walk
  // ---------------------------------------------------------------------------

  logic          walk_merge_valid_c35;
  gbl_walk_res_t walk_merge_res_c35;

  // Line-wide data and response of each node bank's engine requester
  gbl_node_line_t [Levels-1:0] route_node_line_wdata;
  gbl_node_line_t [Levels-1:0] node_route_line_rdata;

  gbl_trie_walk u_trie_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .lk_valid_i    (admit_lk_valid_c1),
      .lk_vrf_i      (admit_lk_key_c1.vrf),
      .lk_family_i   (admit_lk_key_c1.family),
      .lk_dst_i      (admit_lk_key_c1.dst_addr),
      .node_mnt_req_i(mnt_req[TblNode0+:Levels]),
      .node_mnt_gnt_o(mnt_gnt[TblNode0+:Levels]),
      .node_mnt_rsp_o(mnt_rsp[TblNode0+:Levels]),
      .node_line_wdata_i(route_node_line_wdata),
      .node_line_rdata_o(node_route_line_rdata),
      .perr_o        (unit_regs_perr[PerrSrcWalk]),
      .walk_valid_o  (walk_merge_valid_c35),
      .walk_res_o    (walk_merge_res_c35)
  );

  // ---------------------------------------------------------------------------
  // Result merge and group indirection
  // ---------------------------------------------------------------------------

  gbl_lp_res_t                              lp_merge_res_c35;
  logic                                     regs_merge_miss_trap;
  logic         [         7:0]              regs_merge_miss_code;
  logic                                     merge_ovl_valid_c39;
  gbl_lk_ctx_t                              merge_ovl_ctx_c39;

  // Long-prefix unit, beside the walk
  logic                                     lp_merge_valid_c35;
  gbl_mnt_req_t [HostTables:0][MntReqs-1:0] lp_mnt_req;
  logic         [HostTables:0][MntReqs-1:0] lp_mnt_gnt;
  gbl_mnt_rsp_t [HostTables:0][MntReqs-1:0] lp_mnt_rsp;
  logic                                     cmd_lp_valid;
  logic                                     lp_cmd_ready;
  logic                                     lp_cpl_valid;
  logic                                     cmd_lp_cpl_ready;
  gbl_eng_cpl_t                             lp_cpl;
  gbl_eng_cmd_t                             cmd_eng_cmd;

  assign lp_mnt_req[HostTables-1:0]    = mnt_req[TblHost0+:HostTables];
  assign lp_mnt_req[HostTables]        = mnt_req[TblTernary];
  assign mnt_gnt[TblHost0+:HostTables] = lp_mnt_gnt[HostTables-1:0];
  assign mnt_rsp[TblHost0+:HostTables] = lp_mnt_rsp[HostTables-1:0];
  assign mnt_gnt[TblTernary]           = lp_mnt_gnt[HostTables];
  assign mnt_rsp[TblTernary]           = lp_mnt_rsp[HostTables];

  gbl_long_prefix u_long_prefix (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .lk_valid_i    (admit_lk_valid_c1),
      .lk_vrf_i      (admit_lk_key_c1.vrf),
      .lk_family_i   (admit_lk_key_c1.family),
      .lk_dst_i      (admit_lk_key_c1.dst_addr),
      .lp_valid_o    (lp_merge_valid_c35),
      .lp_res_o      (lp_merge_res_c35),
      .cmd_valid_i   (cmd_lp_valid),
      .cmd_ready_o   (lp_cmd_ready),
      .cmd_i         (cmd_eng_cmd),
      .cpl_valid_o   (lp_cpl_valid),
      .cpl_ready_i   (cmd_lp_cpl_ready),
      .cpl_o         (lp_cpl),
      .admit_count_i (admit_cmd_admit_count),
      .retire_count_i(admit_cmd_retire_count),
      .mnt_req_i     (lp_mnt_req),
      .mnt_gnt_o     (lp_mnt_gnt),
      .mnt_rsp_o     (lp_mnt_rsp),
      .lk_perr_o     (unit_regs_perr[PerrSrcLong]),
      .eng_perr_o    (unit_regs_perr[PerrSrcLongEng])
  );

  // Aligned with the walk by construction
  logic unused_lp_valid;
  assign unused_lp_valid = lp_merge_valid_c35;

  // Row-wide data and response of the result memory's engine requester
  gbl_result_row_t route_result_row_wdata;
  gbl_result_row_t result_route_row_rdata;

  gbl_result_merge u_result_merge (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .walk_valid_i      (walk_merge_valid_c35),
      .walk_res_i        (walk_merge_res_c35),
      .lp_res_i          (lp_merge_res_c35),
      .ctx_i             (dly_merge_ctx_c35),
      .miss_trap_i       (regs_merge_miss_trap),
      .miss_code_i       (regs_merge_miss_code),
      .result_mnt_req_i  (mnt_req[TblResult]),
      .result_mnt_gnt_o  (mnt_gnt[TblResult]),
      .result_mnt_rsp_o  (mnt_rsp[TblResult]),
      .result_row_wdata_i(route_result_row_wdata),
      .result_row_rdata_o(result_route_row_rdata),
      .perr_o            (unit_regs_perr[PerrSrcMerge]),
      .ctx_valid_o       (merge_ovl_valid_c39),
      .ctx_o             (merge_ovl_ctx_c39)
  );

  logic         [ActTimeWidth-1:0] regs_ecmp_time;
  gbl_down_wr_t                    cmd_ovl_down_wr;
  gbl_down_wr_t                    group_ovl_down_wr;
  gbl_hit_t                        ovl_grp_hit;
  gbl_hit_t                        und_grp_hit;
  logic                            ovl_und_valid_c45;
  gbl_lk_ctx_t                     ovl_und_ctx_c45;
  logic                            und_nh_valid_c51;
  gbl_lk_ctx_t                     und_nh_ctx_c51;

  gbl_ecmp_select #(
      .Overlay    (1'b1),
      .GroupCount (OverlayGroups),
      .BucketCount(OverlayBuckets),
      .TblGroup   (TblOvlGroup),
      .TblBucket  (TblOvlBucket),
      .TblActivity(TblOvlActivity)
  ) u_overlay (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ctx_valid_i       (merge_ovl_valid_c39),
      .ctx_i             (merge_ovl_ctx_c39),
      .act_time_i        (regs_ecmp_time),
      .down_wr_i         (cmd_ovl_down_wr),
      .eng_down_wr_i     (group_ovl_down_wr),
      .group_mnt_req_i   (mnt_req[TblOvlGroup]),
      .group_mnt_gnt_o   (mnt_gnt[TblOvlGroup]),
      .group_mnt_rsp_o   (mnt_rsp[TblOvlGroup]),
      .bucket_mnt_req_i  (mnt_req[TblOvlBucket]),
      .bucket_mnt_gnt_o  (mnt_gnt[TblOvlBucket]),
      .bucket_mnt_rsp_o  (mnt_rsp[TblOvlBucket]),
      .activity_mnt_req_i(mnt_req[TblOvlActivity]),
      .activity_mnt_gnt_o(mnt_gnt[TblOvlActivity]),
      .activity_mnt_rsp_o(mnt_rsp[TblOvlActivity]),
      .hit_o             (ovl_grp_hit),
      .perr_o            (unit_regs_perr[PerrSrcOverlay]),
      .ctx_valid_o       (ovl_und_valid_c45),
      .ctx_o             (ovl_und_ctx_c45)
  );

  gbl_ecmp_select #(
      .Overlay    (1'b0),
      .GroupCount (UnderlayGroups),
      .BucketCount(UnderlayBuckets),
      .TblGroup   (TblUndGroup),
      .TblBucket  (TblUndBucket),
      .TblActivity(TblUndActivity)
  ) u_underlay (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ctx_valid_i       (ovl_und_valid_c45),
      .ctx_i             (ovl_und_ctx_c45),
      .act_time_i        (regs_ecmp_time),
      .down_wr_i         ('0),
      .eng_down_wr_i     ('0),
      .group_mnt_req_i   (mnt_req[TblUndGroup]),
      .group_mnt_gnt_o   (mnt_gnt[TblUndGroup]),
      .group_mnt_rsp_o   (mnt_rsp[TblUndGroup]),
      .bucket_mnt_req_i  (mnt_req[TblUndBucket]),
      .bucket_mnt_gnt_o  (mnt_gnt[TblUndBucket]),
      .bucket_mnt_rsp_o  (mnt_rsp[TblUndBucket]),
      .activity_mnt_req_i(mnt_req[TblUndActivity]),
      .activity_mnt_gnt_o(mnt_gnt[TblUndActivity]),
      .activity_mnt_rsp_o(mnt_rsp[TblUndActivity]),
      .hit_o             (und_grp_hit),
      .perr_o            (unit_regs_perr[PerrSrcUnderlay]),
      .ctx_valid_o       (und_nh_valid_c51),
      .ctx_o             (und_nh_ctx_c51)
  );

  // ---------------------------------------------------------------------------
  // Next hops
  // ---------------------------------------------------------------------------

  gbl_nexthop u_nexthop (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .ctx_valid_i (und_nh_valid_c51),
      .ctx_i       (und_nh_ctx_c51),
      .nh_mnt_req_i(mnt_req[TblNexthopA+:2]),
      .nh_mnt_gnt_o(mnt_gnt[TblNexthopA+:2]),
      .nh_mnt_rsp_o(mnt_rsp[TblNexthopA+:2]),
      .perr_o      (unit_regs_perr[PerrSrcNexthop]),
      .fifo_valid_o(nh_admit_valid_c54),
      .fifo_entry_o(nh_admit_entry_c54)
  );

  // ---------------------------------------------------------------------------
  // Initialization, scrubbing, commands and registers
  // ---------------------------------------------------------------------------

  logic [15:0] regs_scrub_interval;
  logic        cmd_regs_drop_beat;
  logic        mem_init_done;
  logic        route_init_ready;

  gbl_mem_init u_mem_init (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .init_mnt_req_o(init_tbl_req),
      .init_mnt_gnt_i(tbl_init_gnt),
      .init_done_o   (mem_init_done)
  );

  // Ports open once every table is empty and the free lists are built
  assign init_done = mem_init_done && route_init_ready;

  // Route update engine and node allocator
  logic                           cmd_route_valid;
  logic                           route_cmd_ready;
  logic                           route_cpl_valid;
  logic                           cmd_route_cpl_ready;
  gbl_eng_cpl_t                   route_cpl;
  gbl_pool_stat_t [PoolCount-1:0] route_regs_pool_stat;
  logic           [         31:0] route_regs_leak;

  gbl_route_unit u_route_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .init_done_i    (mem_init_done),
      .ready_o        (route_init_ready),
      .cmd_valid_i    (cmd_route_valid),
      .cmd_ready_o    (route_cmd_ready),
      .cmd_i          (cmd_eng_cmd),
      .cpl_valid_o    (route_cpl_valid),
      .cpl_ready_i    (cmd_route_cpl_ready),
      .cpl_o          (route_cpl),
      .admit_count_i  (admit_cmd_admit_count),
      .retire_count_i (admit_cmd_retire_count),
      .mnt_req_o      (route_tbl_req),
      .mnt_gnt_i      (tbl_route_gnt),
      .mnt_rsp_i      (tbl_route_rsp),
      .res_row_wdata_o(route_result_row_wdata),
      .res_row_rdata_i(result_route_row_rdata),
      .node_line_wdata_o(route_node_line_wdata),
      .node_line_rdata_i(node_route_line_rdata),
      .route_perr_o   (unit_regs_perr[PerrSrcRoute]),
      .alloc_perr_o   (unit_regs_perr[PerrSrcAlloc]),
      .pool_stat_o    (route_regs_pool_stat),
      .leak_count_o   (route_regs_leak)
  );

  // Group update engine
  logic                            cmd_group_valid;
  logic                            group_cmd_ready;
  logic                            group_cpl_valid;
  logic                            cmd_group_cpl_ready;
  gbl_eng_cpl_t                    group_cpl;
  logic         [ActTimeWidth-1:0] regs_group_idle_period;
  logic         [            31:0] regs_group_aging_interval;
  logic         [            31:0] group_aging_interval;
  logic         [            31:0] group_regs_unbalanced;

  // The aging scan is held until every table is initialized, since a register
  // write can start it while initialization is still writing the buckets
  assign group_aging_interval = init_done ? regs_group_aging_interval : '0;

  gbl_group_engine u_group_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cmd_valid_i     (cmd_group_valid),
      .cmd_ready_o     (group_cmd_ready),
      .cmd_i           (cmd_eng_cmd),
      .cpl_valid_o     (group_cpl_valid),
      .cpl_ready_i     (cmd_group_cpl_ready),
      .cpl_o           (group_cpl),
      .admit_count_i   (admit_cmd_admit_count),
      .retire_count_i  (admit_cmd_retire_count),
      .act_time_i      (regs_ecmp_time),
      .idle_period_i   (regs_group_idle_period),
      .aging_interval_i(group_aging_interval),
      .ovl_hit_i       (ovl_grp_hit),
      .und_hit_i       (und_grp_hit),
      .mnt_req_o       (group_tbl_req),
      .mnt_gnt_i       (tbl_group_gnt),
      .mnt_rsp_i       (tbl_group_rsp),
      .member_mnt_req_i(mnt_req[TblOvlMember+:2]),
      .member_mnt_gnt_o(mnt_gnt[TblOvlMember+:2]),
      .member_mnt_rsp_o(mnt_rsp[TblOvlMember+:2]),
      .down_wr_o       (group_ovl_down_wr),
      .perr_o          (unit_regs_perr[PerrSrcGroup]),
      .unbalanced_o    (group_regs_unbalanced)
  );

  gbl_scrubber u_scrubber (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .scrub_interval_i(regs_scrub_interval),
      .scrub_mnt_req_o (scrub_tbl_req),
      .scrub_mnt_gnt_i (tbl_scrub_gnt),
      .scrub_mnt_rsp_i (tbl_scrub_rsp),
      .perr_o          (unit_regs_perr[PerrSrcScrub])
  );

  gbl_cmd_dispatch u_cmd_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .init_done_i    (init_done),
      .cmd_tvalid_i   (cmd_tvalid_i),
      .cmd_tready_o   (cmd_tready_o),
      .cmd_tdata_i    (cmd_tdata_i),
      .cmd_tlast_i    (cmd_tlast_i),
      .cmd_tuser_i    (cmd_tuser_i),
      .cpl_tvalid_o   (cpl_tvalid_o),
      .cpl_tready_i   (cpl_tready_i),
      .cpl_tdata_o    (cpl_tdata_o),
      .cpl_tlast_o    (cpl_tlast_o),
      .cpl_tuser_o    (cpl_tuser_o),
      .raw_mnt_req_o  (cmd_tbl_raw_req),
      .raw_mnt_gnt_i  (tbl_cmd_raw_gnt),
      .raw_mnt_rsp_i  (tbl_cmd_raw_rsp),
      .eng_mnt_req_o  (cmd_tbl_eng_req),
      .eng_mnt_gnt_i  (tbl_cmd_eng_gnt),
      .eng_mnt_rsp_i  (tbl_cmd_eng_rsp),
      .eng_cmd_valid_o({cmd_group_valid, cmd_lp_valid, cmd_route_valid}),
      .eng_cmd_ready_i({group_cmd_ready, lp_cmd_ready, route_cmd_ready}),
      .eng_cmd_o      (cmd_eng_cmd),
      .eng_cpl_valid_i({group_cpl_valid, lp_cpl_valid, route_cpl_valid}),
      .eng_cpl_ready_o({cmd_group_cpl_ready, cmd_lp_cpl_ready, cmd_route_cpl_ready}),
      .eng_cpl_i      ({group_cpl, lp_cpl, route_cpl}),
      .admit_count_i  (admit_cmd_admit_count),
      .retire_count_i (admit_cmd_retire_count),
      .down_wr_o      (cmd_ovl_down_wr),
      .drop_beat_o    (cmd_regs_drop_beat),
      .perr_o         (unit_regs_perr[PerrSrcCmd])
  );

  gbl_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .init_done_i     (init_done),
      .lk_admit_i      (key_valid_i && key_ready_o),
      .res_fire_i      (res_valid_o && res_ready_i),
      .res_data_i      (res_data_o),
      .cpl_fire_i      (cpl_tvalid_o && cpl_tready_i),
      .cpl_first_i     (cpl_tuser_o),
      .cpl_data_i      (cpl_tdata_o),
      .drop_beat_i     (cmd_regs_drop_beat),
      .perr_i          (unit_regs_perr),
      .pool_stat_i     (route_regs_pool_stat),
      .route_leak_i    (route_regs_leak),
      .unbalanced_i    (group_regs_unbalanced),
      .miss_trap_o     (regs_merge_miss_trap),
      .miss_code_o     (regs_merge_miss_code),
      .scrub_interval_o(regs_scrub_interval),
      .act_time_o      (regs_ecmp_time),
      .idle_period_o   (regs_group_idle_period),
      .aging_interval_o(regs_group_aging_interval),
      .irq_o           (irq_o)
  );

endmodule
