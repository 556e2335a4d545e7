// Next-hop read for the primary and backup members
//
// The next-hop table is held in two copies so that a forward lookup can read
// the primary's entry from copy A and the backup's from copy B in the same
// clock. Both entries go into the result FIFO entry, and the liveness choice
// between them is made as the result leaves. The reads are asked for in the
// clock the lookup enters and reach the macros a clock later from the RAM
// wrapper's group registers, so every lookup reaches the FIFO
// SramReadLatency + 2 clocks after it enters.
module gbl_nexthop
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               ctx_valid_i,
    input  gbl_lk_ctx_t                        ctx_i,
    input  gbl_mnt_req_t    [1:0][MntReqs-1:0] nh_mnt_req_i,
    output logic            [1:0][MntReqs-1:0] nh_mnt_gnt_o,
    output gbl_mnt_rsp_t    [1:0][MntReqs-1:0] nh_mnt_rsp_o,
    output gbl_perr_t                          perr_o,
    output logic                               fifo_valid_o,
    output gbl_fifo_entry_t                    fifo_entry_o
);

  localparam int unsigned Copies = 2;
  localparam int unsigned CopyA = 0;
  localparam int unsigned CopyB = 1;

  localparam int unsigned NexthopWidth = $bits(gbl_nexthop_t) + 1;
  localparam int unsigned NexthopAddrWidth = (NexthopCount > 1) ? $clog2(NexthopCount) : 1;
  localparam logic [TableIdWidth-1:0] CopyTable[Copies] = '{TblNexthopA, TblNexthopB};

  // Context fields that reach the FIFO entry
  typedef struct packed {
    logic [KeyIdWidth-1:0]     key_id;
    gbl_action_e               action;
    gbl_reason_e               reason;
    logic [CodeWidth-1:0]      code;
    gbl_match_src_e            match_src;
    logic [LenWidth-1:0]       match_len;
    logic                      direct;
    logic                      backup_valid;
    logic [NexthopIdWidth-1:0] nh_primary;
    logic [NexthopIdWidth-1:0] nh_backup;
  } nh_ctx_t;

  localparam int unsigned CtxWidth = $bits(nh_ctx_t);
  localparam int unsigned FrontWidth = Copies + CtxWidth;

  // ---------------------------------------------------------------------------
  // Clock 0: index check and early reads
  // ---------------------------------------------------------------------------

  logic                                       lk_act_c0;
  logic                                       primary_in_range_c0;
  logic                                       backup_in_range_c0;
  logic                                       index_ok_c0;
  logic    [Copies-1:0]                       lk_nh_req_c0;
  logic    [Copies-1:0][NexthopAddrWidth-1:0] lk_nh_addr_c0;
  nh_ctx_t                                    ctx_c0;

  assign lk_act_c0 = ctx_valid_i && (ctx_i.action == ActForward);
  assign primary_in_range_c0 = 32'(ctx_i.nh_primary) < NexthopCount;
  assign backup_in_range_c0 = !ctx_i.backup_valid || (32'(ctx_i.nh_backup) < NexthopCount);
  assign index_ok_c0 = primary_in_range_c0 && backup_in_range_c0;

  assign lk_nh_req_c0[CopyA] = lk_act_c0 && index_ok_c0;
  assign lk_nh_req_c0[CopyB] = lk_act_c0 && index_ok_c0 && ctx_i.backup_valid;
  assign lk_nh_addr_c0[CopyA] = ctx_i.nh_primary[NexthopAddrWidth-1:0];
  assign lk_nh_addr_c0[CopyB] = ctx_i.nh_backup[NexthopAddrWidth-1:0];

  always_comb begin
    ctx_c0.key_id       = ctx_i.key_id;
    ctx_c0.action       = ctx_i.action;
    ctx_c0.reason       = ctx_i.reason;
    ctx_c0.code         = ctx_i.code;
    ctx_c0.match_src    = ctx_i.match_src;
    ctx_c0.match_len    = ctx_i.match_len;
    ctx_c0.direct       = ctx_i.direct;
    ctx_c0.backup_valid = ctx_i.backup_valid;
    ctx_c0.nh_primary   = ctx_i.nh_primary;
    ctx_c0.nh_backup    = ctx_i.nh_backup;
    if (lk_act_c0 && !index_ok_c0) begin
      ctx_c0.action = ActTrap;
      ctx_c0.reason = RsnBadIndex;
    end
  end

  // The hash and the forwarding index end at this stage
  logic [$bits(gbl_hash_t)+FwdWidth-1:0] unused_ctx_fields;

  assign unused_ctx_fields = {ctx_i.hash, ctx_i.fwd};

  // Next-hop copies
  logic [Copies-1:0]                       nh_arb_ram_req;
  logic [Copies-1:0]                       nh_arb_ram_we;
  logic [Copies-1:0]                       nh_arb_ram_fill;
  logic [Copies-1:0][NexthopAddrWidth-1:0] nh_arb_ram_addr;
  logic [Copies-1:0][    NexthopWidth-1:0] nh_arb_ram_wdata;
  logic [Copies-1:0][    NexthopWidth-1:0] nh_ram_rdata;
  logic [Copies-1:0]                       nh_arb_ram_lanes;
  logic [Copies-1:0]                       nh_arb_ram_lane;
  logic [Copies-1:0][    NexthopWidth-1:0] unused_nh_row_rdata;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    gbl_port_arbiter #(
        .Depth       (NexthopCount),
        .Width       (NexthopWidth),
        .RequestEarly(1'b1)
    ) u_arbiter (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .lk_req_i       (lk_nh_req_c0[copy]),
        .lk_we_i        (1'b0),
        .lk_addr_i      (lk_nh_addr_c0[copy]),
        .lk_wdata_i     ('0),
        .mnt_req_i      (nh_mnt_req_i[copy]),
        .mnt_gnt_o      (nh_mnt_gnt_o[copy]),
        .mnt_rsp_o      (nh_mnt_rsp_o[copy]),
        .mnt_row_rdata_o(unused_nh_row_rdata[copy]),
        .sram_req_o     (nh_arb_ram_req[copy]),
        .sram_we_o      (nh_arb_ram_we[copy]),
        .sram_fill_o    (nh_arb_ram_fill[copy]),
        .sram_addr_o    (nh_arb_ram_addr[copy]),
        .sram_lanes_o   (nh_arb_ram_lanes[copy]),
        .sram_lane_o    (nh_arb_ram_lane[copy]),
        .sram_wdata_o   (nh_arb_ram_wdata[copy]),
        .sram_rdata_i   (nh_ram_rdata[copy])
    );

    gbl_sram_sp #(
        .Depth       (NexthopCount),
        .Width       (NexthopWidth),
        .RequestEarly(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (nh_arb_ram_req[copy]),
        .we_i   (nh_arb_ram_we[copy]),
        .fill_i (nh_arb_ram_fill[copy]),
        .addr_i (nh_arb_ram_addr[copy]),
        .lanes_i(nh_arb_ram_lanes[copy]),
        .lane_i (nh_arb_ram_lane[copy]),
        .wdata_i(nh_arb_ram_wdata[copy]),
        .rdata_o(nh_ram_rdata[copy])
    );
  end

  // ---------------------------------------------------------------------------
  // Clocks 1 to 3: access, parity check and FIFO entry
  // ---------------------------------------------------------------------------

  logic                     valid_c1;
  logic    [FrontWidth-1:0] front_c1;
  logic                     valid_c3;
  logic    [FrontWidth-1:0] front_c3;
  logic    [    Copies-1:0] lk_nh_rd_c3;
  nh_ctx_t                  ctx_c3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c1 <= 1'b0;
    end else begin
      valid_c1 <= ctx_valid_i;
    end
  end

  // The first context register loads in every clock. An enable on ctx_valid_i
  // would hang every context bit on the input valid, which already carries the
  // next-hop requests and the arbiter grants in this clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_c1 <= '0;
    end else begin
      front_c1 <= {lk_nh_req_c0, ctx_c0};
    end
  end

  gbl_delay #(
      .Width (FrontWidth),
      .Stages(SramReadLatency)
  ) u_front_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_c1),
      .data_i (front_c1),
      .valid_o(valid_c3),
      .data_o (front_c3)
  );

  assign lk_nh_rd_c3 = valid_c3 ? front_c3[CtxWidth+:Copies] : '0;
  assign ctx_c3 = nh_ctx_t'(front_c3[CtxWidth-1:0]);

  logic            [Copies-1:0] nh_parity_bad_c3;
  logic            [Copies-1:0] nh_perr_c3;
  gbl_nexthop_t    [Copies-1:0] hop_c3;
  gbl_fifo_entry_t              entry_next_c3;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_check
    assign nh_parity_bad_c3[copy] = ^nh_ram_rdata[copy];
    assign nh_perr_c3[copy]       = lk_nh_rd_c3[copy] && nh_parity_bad_c3[copy];
    assign hop_c3[copy]           = gbl_nexthop_t'(nh_ram_rdata[copy][NexthopWidth-2:0]);
  end

  always_comb begin
    entry_next_c3           = '0;
    entry_next_c3.key_id    = ctx_c3.key_id;
    entry_next_c3.action    = ctx_c3.action;
    entry_next_c3.reason    = ctx_c3.reason;
    entry_next_c3.code      = ctx_c3.code;
    entry_next_c3.match_src = ctx_c3.match_src;
    entry_next_c3.match_len = ctx_c3.match_len;
    if (nh_perr_c3 != '0) begin
      entry_next_c3.action = ActTrap;
      entry_next_c3.reason = RsnParity;
    end else if (ctx_c3.action == ActForward) begin
      entry_next_c3.direct       = ctx_c3.direct;
      entry_next_c3.backup_valid = ctx_c3.backup_valid;
      entry_next_c3.nh_primary   = ctx_c3.nh_primary;
      entry_next_c3.nh_backup    = ctx_c3.nh_backup;
      entry_next_c3.hop_primary  = hop_c3[CopyA];
      if (lk_nh_rd_c3[CopyB]) begin
        entry_next_c3.hop_backup = hop_c3[CopyB];
      end
    end
  end

  // Copy A is reported when both words are bad
  gbl_perr_t perr_next;

  always_comb begin
    perr_next = '0;
    if (nh_perr_c3[CopyA]) begin
      perr_next.valid    = 1'b1;
      perr_next.table_id = CopyTable[CopyA];
      perr_next.addr     = MntAddrWidth'(ctx_c3.nh_primary);
    end else if (nh_perr_c3[CopyB]) begin
      perr_next.valid    = 1'b1;
      perr_next.table_id = CopyTable[CopyB];
      perr_next.addr     = MntAddrWidth'(ctx_c3.nh_backup);
    end
  end

  // ---------------------------------------------------------------------------
  // Clock 4: FIFO write and parity report
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_valid_o <= 1'b0;
    end else begin
      fifo_valid_o <= valid_c3;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_entry_o <= '0;
    end else if (valid_c3) begin
      fifo_entry_o <= entry_next_c3;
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
