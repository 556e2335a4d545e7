// Formal harness of the route engine: every write before a commit goes to a block handed out since the last one
//
// The route engine of the formal build runs with a model allocator, which
// hands out any block that is neither in use nor waiting for its drain mark,
// and with each table's port arbiter and RAM wrapper as built. Every RAM
// wrapper's read data is free, so the engine walks and copies any table
// contents, and lookups take any table's port in any clock. Route adds,
// deletes, modifies and prunes of any VRF, key, length and forwarding index
// come in any clocks.
//
// A unit is fresh from the allocator's answer until the next commit. An engine
// write of a node row both of whose units are fresh, or of a fresh result
// word, is a build. Any other engine write is a commit, and it ends the
// freshness of every unit handed out before it. We assert that a node row's
// write is fresh in both halves or in neither, and that a commit is written
// only once every lookup admitted before the previous commit has retired.
// So every walk meets at most one commit write, and before it only writes to
// blocks that no walk reached when they were handed out.
module gbl_engine_commit_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned Reach = 0
) (
    input logic                         clk_i,
    input logic                         cmd_valid_i,
    input logic     [              1:0] cmd_op_i,
    input logic     [              1:0] cmd_vrf_i,
    input logic                         cmd_family_i,
    input logic     [              4:0] cmd_len_i,
    input logic     [  V4AddrWidth-1:0] cmd_addr_i,
    input gbl_fwd_t                     cmd_fwd_i,
    input logic     [         Levels:0] lk_req_i,
    input logic                         admit_i,
    input logic                         retire_i,
    input logic                         any_done_i,
    input logic     [PoolAddrWidth-1:0] any_base_i
);

  localparam int unsigned Tables = Levels + 1;
  localparam int unsigned TableResult = Levels;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned PoolUnits = 1 << PoolAddrWidth;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  logic first_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_ni = !first_q;

  // ---------------------------------------------------------------------------
  // Lookups as counts, one retired only after it was admitted
  // ---------------------------------------------------------------------------

  logic [DrainCountWidth-1:0] admit_count_q;
  logic [DrainCountWidth-1:0] retire_count_q;
  logic                       retire;

  assign retire = retire_i && (retire_count_q != admit_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_count_q  <= '0;
      retire_count_q <= '0;
    end else begin
      if (admit_i) admit_count_q <= admit_count_q + 1'b1;
      if (retire) retire_count_q <= retire_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Route engine and model allocator
  // ---------------------------------------------------------------------------

  logic                                                         cmd_valid;
  logic                                                         cmd_ready;
  gbl_eng_cmd_t                                                 cmd;
  logic                                                         cpl_valid;
  gbl_eng_cpl_t                                                 cpl;
  gbl_perr_t                                                    route_perr;
  logic           [                  31:0]                      leak_count;

  logic                                                         engine_alloc_valid;
  gbl_alloc_req_t                                               engine_alloc_req;
  logic                                                         alloc_done;
  gbl_alloc_rsp_t                                               alloc_rsp;
  logic                                                         engine_free_valid;
  gbl_free_t                                                    engine_free;
  gbl_mnt_req_t   [              Levels:0]                      engine_mnt_req;
  logic           [              Levels:0]                      engine_mnt_lock;
  logic           [              Levels:0]                      engine_mnt_gnt;
  gbl_mnt_rsp_t   [              Levels:0]                      engine_mnt_rsp;
  gbl_mnt_req_t   [              Levels:0]                      table_mnt_req;
  logic           [              Levels:0]                      table_mnt_gnt;
  gbl_mnt_rsp_t   [              Levels:0]                      table_mnt_rsp;
  logic           [         PoolCount-1:0]                      share_alloc_gnt;
  gbl_mnt_rsp_t   [         PoolCount-1:0]                      share_alloc_rsp;

  gbl_alloc_req_t [          ReqDepth-1:0]                      req_q;
  logic           [$clog2(ReqDepth+1)-1:0]                      req_count_q;
  logic           [         PoolCount-1:0][      PoolUnits-1:0] used_q;
  logic           [         PoolCount-1:0][      PoolUnits-1:0] limbo_q;
  logic           [         PoolCount-1:0]                      limbo_wait_q;
  logic           [         PoolCount-1:0][DrainCountWidth-1:0] limbo_mark_q;
  logic           [         PoolUnits-1:0]                      take_mask;
  logic           [         PoolUnits-1:0]                      free_mask;
  logic           [          UnitsWidth:0]                      take_units;
  logic           [          UnitsWidth:0]                      free_units;
  logic                                                         take_pair;
  gbl_result_row_t                                              engine_row_wdata;
  gbl_result_row_t                                              engine_row_rdata;
  gbl_node_line_t [                Levels-1:0]                  engine_line_wdata;
  gbl_node_line_t [                Levels-1:0]                  engine_line_rdata;

  gbl_route_engine u_engine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .cpl_valid_o   (cpl_valid),
      .cpl_ready_i   (1'b1),
      .cpl_o         (cpl),
      .admit_count_i (admit_count_q),
      .retire_count_i(retire_count_q),
      .alloc_valid_o (engine_alloc_valid),
      .alloc_ready_i (32'(req_count_q) < ReqDepth),
      .alloc_req_o   (engine_alloc_req),
      .alloc_done_i  (alloc_done),
      .alloc_rsp_i   (alloc_rsp),
      .free_valid_o  (engine_free_valid),
      .free_ready_i  (1'b1),
      .free_o        (engine_free),
      .mnt_req_o     (engine_mnt_req),
      .mnt_lock_o    (engine_mnt_lock),
      .mnt_gnt_i     (engine_mnt_gnt),
      .mnt_rsp_i      (engine_mnt_rsp),
      .res_row_wdata_o(engine_row_wdata),
      .res_row_rdata_i(engine_row_rdata),
      .node_line_wdata_o(engine_line_wdata),
      .node_line_rdata_i(engine_line_rdata),
      .perr_o         (route_perr),
      .leak_count_o   (leak_count)
  );

  assign table_mnt_req[0]  = engine_mnt_req[0];
  assign engine_mnt_gnt[0] = table_mnt_gnt[0];
  assign engine_mnt_rsp[0] = table_mnt_rsp[0];

  for (genvar pool = 0; pool < PoolCount; pool++) begin : g_share
    gbl_mnt_share u_share (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i ({gbl_mnt_req_t'('0), engine_mnt_req[pool+1]}),
        .lock_i({1'b0, engine_mnt_lock[pool+1]}),
        .gnt_o ({share_alloc_gnt[pool], engine_mnt_gnt[pool+1]}),
        .rsp_o ({share_alloc_rsp[pool], engine_mnt_rsp[pool+1]}),
        .req_o (table_mnt_req[pool+1]),
        .gnt_i (table_mnt_gnt[pool+1]),
        .rsp_i (table_mnt_rsp[pool+1])
    );
  end

  // Oldest request answered when the solver says so, with any block whose
  // units are neither in use nor in limbo. Node blocks are whole rows below
  // the pool's last row, as the allocator gives them.
  assign take_pair = req_q[0].pool != PoolIdWidth'(PoolResult);
  assign take_units = gbl_node_alloc_pkg::gbl_alloc_round(
      take_pair, (UnitsWidth + 1)'(req_q[0].unit_count)
  );
  assign free_units = gbl_node_alloc_pkg::gbl_alloc_round(
      engine_free.pool != PoolIdWidth'(PoolResult), (UnitsWidth + 1)'(engine_free.unit_count)
  );
  assign alloc_done = any_done_i && (req_count_q != '0);
  assign alloc_rsp = '{ok: 1'b1, whole: 1'b0, base: any_base_i};

  always_comb begin
    take_mask = '0;
    free_mask = '0;
    for (int unit_idx = 0; unit_idx < PoolUnits; unit_idx++) begin
      if (unit_idx >= 32'(any_base_i) && unit_idx < 32'(any_base_i) + 32'(take_units)) begin
        take_mask[unit_idx] = 1'b1;
      end
      if (unit_idx >= 32'(engine_free.base)
          && unit_idx < 32'(engine_free.base) + 32'(free_units)) begin
        free_mask[unit_idx] = 1'b1;
      end
    end
  end

  always_comb begin
    if (alloc_done) begin
      assume ((take_mask & (used_q[req_q[0].pool] | limbo_q[req_q[0].pool])) == '0);
      assume (32'(any_base_i) + 32'(take_units) <= gbl_pool_units(
          32'(req_q[0].pool)
      ) - (take_pair ? 2 : 0));
      if (take_pair) assume (!any_base_i[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q        <= '0;
      req_count_q  <= '0;
      used_q       <= '0;
      limbo_q      <= '0;
      limbo_wait_q <= '0;
      limbo_mark_q <= '0;
    end else begin
      if (alloc_done) begin
        used_q[req_q[0].pool] <= used_q[req_q[0].pool] | take_mask;
      end
      for (int pool = 0; pool < PoolCount; pool++) begin
        if (limbo_wait_q[pool] && gbl_mark_passed(retire_count_q, limbo_mark_q[pool])) begin
          limbo_q[pool]      <= '0;
          limbo_wait_q[pool] <= 1'b0;
        end
      end
      if (engine_free_valid) begin
        if (engine_free.now) begin
          used_q[engine_free.pool] <= used_q[engine_free.pool] & ~free_mask;
        end else begin
          used_q[engine_free.pool]       <= used_q[engine_free.pool] & ~free_mask;
          limbo_q[engine_free.pool]      <= limbo_q[engine_free.pool] | free_mask;
          limbo_wait_q[engine_free.pool] <= 1'b1;
          limbo_mark_q[engine_free.pool] <= engine_free.mark;
        end
      end
      unique case ({
        engine_alloc_valid && (32'(req_count_q) < ReqDepth), alloc_done
      })
        2'b10: begin
          req_q[req_count_q] <= engine_alloc_req;
          req_count_q        <= req_count_q + 1'b1;
        end
        2'b01: begin
          for (int idx = 0; idx + 1 < ReqDepth; idx++) req_q[idx] <= req_q[idx+1];
          req_count_q <= req_count_q - 1'b1;
        end
        2'b11: begin
          for (int idx = 0; idx + 1 < ReqDepth; idx++) req_q[idx] <= req_q[idx+1];
          req_q[req_count_q-1'b1] <= engine_alloc_req;
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Table ports, with lookups in any clock and free read data
  // ---------------------------------------------------------------------------

  for (genvar table_idx = 0; table_idx < Tables; table_idx++) begin : g_table
    localparam bit RequestEarly = (table_idx > 0) && (table_idx < Levels);
    localparam int unsigned Rows = (table_idx == TableResult) ? ResultWords : NodeRows[table_idx];
    localparam int unsigned Width = (table_idx == TableResult) ? ResultWordWidth : RowWidth;
    localparam int unsigned AddrBits = $clog2(Rows);

    gbl_mnt_req_t [ MntReqs-1:0] mnt_req;
    logic         [ MntReqs-1:0] mnt_gnt;
    gbl_mnt_rsp_t [ MntReqs-1:0] mnt_rsp;
    logic                        sram_req;
    logic                        sram_we;
    logic                        sram_fill;
    logic         [AddrBits-1:0] sram_addr;
    logic         [   Width-1:0] sram_wdata;
    logic         [   Width-1:0] sram_rdata;
    logic                        sram_lanes;
    logic         [   Width-1:0] row_wdata;
    logic         [   Width-1:0] row_rdata;

    always_comb begin
      mnt_req            = '0;
      mnt_req[MntEngine] = table_mnt_req[table_idx];
    end

    // The engine's row bus reaches the result memory, and each node bank
    // has its own line bus, of one row in this build
    if (table_idx == TableResult) begin : g_row
      assign row_wdata        = Width'(engine_row_wdata);
      assign engine_row_rdata = gbl_result_row_t'(row_rdata);
    end else begin : g_line
      assign row_wdata                    = Width'(engine_line_wdata[table_idx]);
      assign engine_line_rdata[table_idx] = NodeLineWidth'(row_rdata);
    end
    assign table_mnt_gnt[table_idx] = mnt_gnt[MntEngine];
    assign table_mnt_rsp[table_idx] = mnt_rsp[MntEngine];

    gbl_port_arbiter #(
        .Depth       (Rows),
        .Width       (Width),
        .RequestEarly(RequestEarly)
    ) u_arbiter (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .lk_req_i    (lk_req_i[table_idx]),
        .lk_we_i     (1'b0),
        .lk_addr_i   ('0),
        .lk_wdata_i  ('0),
        .mnt_req_i   (mnt_req),
        .mnt_gnt_o   (mnt_gnt),
        .mnt_rsp_o      (mnt_rsp),
        .mnt_row_wdata_i(row_wdata),
        .mnt_row_rdata_o(row_rdata),
        .sram_req_o     (sram_req),
        .sram_we_o   (sram_we),
        .sram_fill_o (sram_fill),
        .sram_addr_o    (sram_addr),
        .sram_lanes_o   (sram_lanes),
        .sram_wdata_o   (sram_wdata),
        .sram_rdata_i(sram_rdata)
    );

    gbl_sram_sp #(
        .Depth       (Rows),
        .Width       (Width),
        .RequestEarly(RequestEarly)
    ) u_sram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (sram_req),
        .we_i   (sram_we),
        .fill_i (sram_fill),
        .addr_i (sram_addr),
        .lanes_i(sram_lanes),
        .wdata_i(sram_wdata),
        .rdata_o(sram_rdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Route commands
  // ---------------------------------------------------------------------------

  gbl_opcode_e cmd_op;
  logic        cmd_held_q;

  always_comb begin
    unique case (cmd_op_i)
      2'd0: cmd_op = OpRouteAdd;
      2'd1: cmd_op = OpRouteDelete;
      2'd2: cmd_op = OpRouteModify;
      default: cmd_op = OpRoutePrune;
    endcase
  end

  always_comb begin
    cmd                                   = '0;
    cmd.hdr.opcode                        = cmd_op;
    cmd.hdr.arg[RouteArgVrfLsb+:2]        = cmd_vrf_i;
    cmd.hdr.arg[RouteArgFamilyBit]        = cmd_family_i;
    cmd.hdr.arg[RouteArgLenLsb+:LenWidth] = LenWidth'(cmd_len_i);
    if (cmd_family_i) cmd.payload[0][31-:V6AddrWidth] = cmd_addr_i;
    else cmd.payload[1][31-:V4AddrWidth] = cmd_addr_i;
    cmd.payload[2][FwdWidth-1:0] = cmd_fwd_i;
  end

  assign cmd_valid = cmd_valid_i && rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmd_held_q <= 1'b0;
    else cmd_held_q <= cmd_valid && !cmd_ready;
  end

  // A well-formed command in range, held until taken
  logic [$bits(cmd)-1:0] cmd_last_q;
  always_ff @(posedge clk_i) cmd_last_q <= cmd;

  always_comb begin
    if (!first_q) begin
      assume (32'(cmd_len_i) <= V4AddrWidth);
      assume (cmd_fwd_i.type_sel != FwdSpecial);
    end
    if (cmd_held_q) begin
      assume (cmd_valid_i);
      assume (cmd == cmd_last_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Builds and commits
  // ---------------------------------------------------------------------------

  logic [      PoolCount-1:0][PoolUnits-1:0] fresh_q;
  logic [         Tables-1:0]                table_write;
  logic [         Tables-1:0]                table_fresh;
  logic [         Tables-1:0]                table_half_fresh;
  logic                                      commit_write;
  logic                                      build_write;
  logic                                      mark_live_q;
  logic [DrainCountWidth-1:0]                mark_q;
  logic                                      built_q;

  always_comb begin
    for (int table_idx = 0; table_idx < Tables; table_idx++) begin
      logic [MntAddrWidth-1:0] addr;
      addr = engine_mnt_req[table_idx].addr;
      table_write[table_idx] = engine_mnt_req[table_idx].valid && engine_mnt_req[table_idx].we
          && engine_mnt_gnt[table_idx];
      table_fresh[table_idx] = 1'b0;
      table_half_fresh[table_idx] = 1'b0;
      if (table_idx == TableResult) begin
        table_fresh[table_idx] = 32'(addr) < PoolUnits && fresh_q[PoolResult][addr];
      end else if (table_idx > 0) begin
        table_fresh[table_idx] = 32'(addr) < PoolUnits / 2
            && fresh_q[table_idx-1][2*addr] && fresh_q[table_idx-1][2*addr+1];
        table_half_fresh[table_idx] = 32'(addr) < PoolUnits / 2
            && (fresh_q[table_idx-1][2*addr] != fresh_q[table_idx-1][2*addr+1]);
      end
    end
  end

  assign commit_write = (table_write & ~table_fresh) != '0;
  assign build_write  = (table_write & table_fresh) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q     <= '0;
      mark_live_q <= 1'b0;
      mark_q      <= '0;
      built_q     <= 1'b0;
    end else begin
      if (commit_write) begin
        fresh_q     <= '0;
        mark_live_q <= 1'b1;
        mark_q      <= admit_count_q;
      end
      if (alloc_done) begin
        fresh_q[req_q[0].pool] <= (commit_write ? '0 : fresh_q[req_q[0].pool]) | take_mask;
      end
      if (build_write) built_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_build_first : assert (!(commit_write && build_write));
      a_half : assert ((table_write & table_half_fresh) == '0);
      if (commit_write && mark_live_q) begin
        a_commit_drained : assert (gbl_mark_passed(retire_count_q, mark_q));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------

  // Reach 1 asserts that no build is followed by a commit, and Reach 2 that
  // no commit follows another, which is the first clock a_commit_drained
  // checks. A bounded engine then finds the earliest step that reaches each.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_build_commit : cover (commit_write && built_q);
      c_second_commit : cover (commit_write && mark_live_q && built_q);
      if (Reach == 1) a_reach_build_commit : assert (!(commit_write && built_q));
      if (Reach == 2) a_reach_second_commit : assert (!(commit_write && mark_live_q));
    end
  end

endmodule
