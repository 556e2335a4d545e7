// Formal harness of the route unit and the trie walk: a lookup in flight across a commit returns the old or the new longest match
//
// The route unit of the formal build runs with the trie walk's node banks and
// their port arbiters as built, and a result memory behind its own arbiter
// that a lookup reads as gbl_result_merge does, two clocks after the walk.
// With AbstractAlloc the route engine runs with a model allocator in place of
// gbl_node_alloc, which hands out any block that is neither in use nor
// draining, and is ready from reset. That is the rule gbl_alloc_pool proves
// for the allocator, and it keeps the solver's work within reach.
// Every table starts all zero, which is the state initialization leaves. The
// solver sends up to CmdLimit route adds, deletes and modifies, and up to
// LookupLimit lookups in any clock but one in 16, which keeps a free cycle on
// every table as admission does. Lookups count as admitted when they enter
// the walk and as retired when their result word has been read.
//
// We keep the route set of one watched key, as the forwarding index of each
// prefix length of its path, and its longest match after each command. The key
// is free, or fixed by FixedKey, which keeps the solver's work within reach.
// With PathOnly every command and lookup is on the key's path. A command's
// effect is known at its acceptance, so the longest match after command j is
// set when command j is accepted. A command counts as done when its completion
// has been taken and its drain mark has passed. A lookup of the key that
// starts after j commands are done and ends after k are accepted must return
// the longest match after one of commands j to k, with the same length and
// forwarding index and no parity trap, and a route command on the key's path
// must complete with the status the route set gives.
module gbl_route_commit_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned        CmdLimit      = 2,
    parameter bit                 PathOnly      = 1'b1,
    parameter int unsigned        LookupLimit   = 4,
    parameter bit                 AddOnly       = 1'b0,
    parameter bit                 FixedKey      = 1'b0,
    parameter logic        [ 1:0] KeyVrf        = 2'd1,
    parameter bit                 KeyFamily     = 1'b0,
    parameter logic        [15:0] KeyAddr       = 16'hA5C3,
    parameter bit                 AbstractAlloc = 1'b0
) (
    input logic                         clk_i,
    input logic                         lk_valid_i,
    input logic     [              1:0] lk_vrf_i,
    input logic                         lk_family_i,
    input logic     [  V4AddrWidth-1:0] lk_addr_i,
    input logic                         cmd_valid_i,
    input logic     [              1:0] cmd_op_i,
    input logic     [              1:0] cmd_vrf_i,
    input logic                         cmd_family_i,
    input logic     [              4:0] cmd_len_i,
    input logic     [  V4AddrWidth-1:0] cmd_addr_i,
    input gbl_fwd_t                     cmd_fwd_i,
    input logic     [              1:0] any_vrf_i,
    input logic                         any_family_i,
    input logic     [  V4AddrWidth-1:0] any_addr_i,
    input logic                         any_done_i,
    input logic     [PoolAddrWidth-1:0] any_base_i
);

  localparam int unsigned KeyBits = V4AddrWidth;
  localparam int unsigned Lens = KeyBits + 1;
  localparam int unsigned WalkClocks = ClkWalkOut - ClkWalkIn;
  localparam int unsigned WordAddrBits = $clog2(ResultWords);
  localparam int unsigned CmdBits = $clog2(CmdLimit + 1);

  typedef logic [CmdBits-1:0] cmd_count_t;

  typedef struct packed {
    logic                hit;
    logic [LenWidth-1:0] len;
    gbl_fwd_t            fwd;
  } match_t;

  // ---------------------------------------------------------------------------
  // Reset and the watched key
  // ---------------------------------------------------------------------------

  logic first_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_ni = !first_q;

  logic [1:0] watch_vrf;
  logic watch_family;
  logic [KeyBits-1:0] watch_addr;

  assign watch_vrf    = FixedKey ? KeyVrf : any_vrf_i;
  assign watch_family = FixedKey ? KeyFamily : any_family_i;
  assign watch_addr   = FixedKey ? KeyAddr : any_addr_i;

  // The watched key holds from the first clock
  logic [KeyBits+2:0] any_key_q;
  always_ff @(posedge clk_i) any_key_q <= {any_vrf_i, any_family_i, any_addr_i};
  always_comb begin
    if (!first_q) assume ({any_vrf_i, any_family_i, any_addr_i} == any_key_q);
  end

  function automatic logic [AddrWidth-1:0] dst_of(input logic family,
                                                  input logic [KeyBits-1:0] addr);
    logic [AddrWidth-1:0] dst;
    dst = '0;
    if (family) dst[AddrWidth-1-:KeyBits] = addr;
    else dst[31-:KeyBits] = addr;
    return dst;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookups, one free cycle in 16
  // ---------------------------------------------------------------------------

  logic [3:0] slot_q;
  logic       lk_valid;
  logic       lk_watch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_q <= '0;
    else slot_q <= slot_q + 4'd1;
  end

  logic [3:0] lk_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lk_count_q <= '0;
    else if (lk_valid) lk_count_q <= lk_count_q + 4'd1;
  end

  assign lk_valid = lk_valid_i && rst_ni && (slot_q != '1)
      && (LookupLimit == 0 || 32'(lk_count_q) < LookupLimit);
  assign lk_watch = lk_valid && (lk_vrf_i == watch_vrf) && (lk_family_i == watch_family)
      && (lk_addr_i == watch_addr);

  // ---------------------------------------------------------------------------
  // Route unit, trie walk and result memory
  // ---------------------------------------------------------------------------

  logic                                              cmd_valid;
  logic                                              cmd_ready;
  gbl_eng_cmd_t                                      cmd;
  logic                                              cpl_valid;
  gbl_eng_cpl_t                                      cpl;
  logic           [DrainCountWidth-1:0]              admit_count_q;
  logic           [DrainCountWidth-1:0]              retire_count_q;
  gbl_mnt_req_t   [           Levels:0]              route_mnt_req;
  logic           [           Levels:0]              route_mnt_gnt;
  gbl_mnt_rsp_t   [           Levels:0]              route_mnt_rsp;
  gbl_result_row_t                                   route_row_wdata;
  gbl_result_row_t                                   route_row_rdata;
  gbl_node_line_t [         Levels-1:0]              route_line_wdata;
  gbl_node_line_t [         Levels-1:0]              route_line_rdata;
  logic                                              route_ready;
  gbl_perr_t                                         route_perr;
  gbl_perr_t                                         alloc_perr;
  gbl_pool_stat_t [      PoolCount-1:0]              pool_stat;
  logic           [               31:0]              leak_count;

  gbl_mnt_req_t   [         Levels-1:0][MntReqs-1:0] node_mnt_req;
  logic           [         Levels-1:0][MntReqs-1:0] node_mnt_gnt;
  gbl_mnt_rsp_t   [         Levels-1:0][MntReqs-1:0] node_mnt_rsp;
  gbl_perr_t                                         walk_perr;
  logic                                              walk_valid;
  gbl_walk_res_t                                     walk_res;

  if (!AbstractAlloc) begin : g_unit
    gbl_route_unit u_route_unit (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .init_done_i   (1'b1),
        .ready_o       (route_ready),
        .cmd_valid_i   (cmd_valid),
        .cmd_ready_o   (cmd_ready),
        .cmd_i         (cmd),
        .cpl_valid_o   (cpl_valid),
        .cpl_ready_i   (1'b1),
        .cpl_o         (cpl),
        .admit_count_i (admit_count_q),
        .retire_count_i(retire_count_q),
        .mnt_req_o     (route_mnt_req),
        .mnt_gnt_i     (route_mnt_gnt),
        .mnt_rsp_i     (route_mnt_rsp),
        .res_row_wdata_o(route_row_wdata),
        .res_row_rdata_i(route_row_rdata),
        .node_line_wdata_o(route_line_wdata),
        .node_line_rdata_i(route_line_rdata),
        .route_perr_o  (route_perr),
        .alloc_perr_o  (alloc_perr),
        .pool_stat_o   (pool_stat),
        .leak_count_o  (leak_count)
    );
  end else begin : g_engine
    // The engine with a model allocator: a block is handed out anywhere the
    // solver likes in its pool, as long as no unit of it is in use or waiting
    // for its drain mark, which is the rule gbl_alloc_pool proves. Node blocks
    // are whole rows below the pool's last row, as the allocator gives them.
    localparam int unsigned ReqDepth = 4;
    localparam int unsigned PoolUnits = 1 << PoolAddrWidth;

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
        .mnt_rsp_i     (engine_mnt_rsp),
        .res_row_wdata_o(route_row_wdata),
        .res_row_rdata_i(route_row_rdata),
        .node_line_wdata_o(route_line_wdata),
        .node_line_rdata_i(route_line_rdata),
        .perr_o        (route_perr),
        .leak_count_o  (leak_count)
    );

    assign route_ready       = 1'b1;
    assign alloc_perr        = '0;
    assign pool_stat         = '0;
    assign route_mnt_req[0]  = engine_mnt_req[0];
    assign engine_mnt_gnt[0] = route_mnt_gnt[0];
    assign engine_mnt_rsp[0] = route_mnt_rsp[0];

    for (genvar pool = 0; pool < PoolCount; pool++) begin : g_share
      gbl_mnt_share u_share (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .req_i ({gbl_mnt_req_t'('0), engine_mnt_req[pool+1]}),
          .lock_i({1'b0, engine_mnt_lock[pool+1]}),
          .gnt_o ({share_alloc_gnt[pool], engine_mnt_gnt[pool+1]}),
          .rsp_o ({share_alloc_rsp[pool], engine_mnt_rsp[pool+1]}),
          .req_o (route_mnt_req[pool+1]),
          .gnt_i (route_mnt_gnt[pool+1]),
          .rsp_i (route_mnt_rsp[pool+1])
      );
    end

    // Oldest request answered when the solver says so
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
  end

  always_comb begin
    node_mnt_req = '0;
    for (int level = 0; level < Levels; level++) begin
      node_mnt_req[level][MntEngine] = route_mnt_req[level];
      route_mnt_gnt[level]           = node_mnt_gnt[level][MntEngine];
      route_mnt_rsp[level]           = node_mnt_rsp[level][MntEngine];
    end
  end

  gbl_trie_walk u_trie_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lk_valid_i    (lk_valid),
      .lk_vrf_i      (VrfWidth'(lk_vrf_i)),
      .lk_family_i   (lk_family_i),
      .lk_dst_i      (dst_of(lk_family_i, lk_addr_i)),
      .node_mnt_req_i(node_mnt_req),
      .node_mnt_gnt_o(node_mnt_gnt),
      .node_mnt_rsp_o(node_mnt_rsp),
      .node_line_wdata_i(route_line_wdata),
      .node_line_rdata_o(route_line_rdata),
      .perr_o        (walk_perr),
      .walk_valid_o  (walk_valid),
      .walk_res_o    (walk_res)
  );

  // Result memory, read for an array hit as the merge does
  gbl_mnt_req_t [        MntReqs-1:0] result_mnt_req;
  logic         [        MntReqs-1:0] result_mnt_gnt;
  gbl_mnt_rsp_t [        MntReqs-1:0] result_mnt_rsp;
  logic                               result_lk_req;
  logic                               result_sram_req;
  logic                               result_sram_we;
  logic                               result_sram_fill;
  logic         [   WordAddrBits-1:0] result_sram_addr;
  logic         [ResultWordWidth-1:0] result_sram_wdata;
  logic         [ResultWordWidth-1:0] result_sram_rdata;
  logic                               result_sram_lanes;

  always_comb begin
    result_mnt_req            = '0;
    result_mnt_req[MntEngine] = route_mnt_req[Levels];
    route_mnt_gnt[Levels]     = result_mnt_gnt[MntEngine];
    route_mnt_rsp[Levels]     = result_mnt_rsp[MntEngine];
  end

  assign result_lk_req = walk_valid && walk_res.hit;

  gbl_port_arbiter #(
      .Depth(ResultWords),
      .Width(ResultWordWidth)
  ) u_result_arbiter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lk_req_i    (result_lk_req),
      .lk_we_i     (1'b0),
      .lk_addr_i   (WordAddrBits'(walk_res.result_ptr >> 1)),
      .lk_wdata_i  ('0),
      .mnt_req_i   (result_mnt_req),
      .mnt_gnt_o   (result_mnt_gnt),
      .mnt_rsp_o      (result_mnt_rsp),
      .mnt_row_wdata_i(route_row_wdata),
      .mnt_row_rdata_o(route_row_rdata),
      .sram_req_o     (result_sram_req),
      .sram_we_o   (result_sram_we),
      .sram_fill_o (result_sram_fill),
      .sram_addr_o    (result_sram_addr),
      .sram_lanes_o   (result_sram_lanes),
      .sram_wdata_o   (result_sram_wdata),
      .sram_rdata_i(result_sram_rdata)
  );

  gbl_sram_sp #(
      .Depth(ResultWords),
      .Width(ResultWordWidth)
  ) u_result_sram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (result_sram_req),
      .we_i   (result_sram_we),
      .fill_i (result_sram_fill),
      .addr_i (result_sram_addr),
      .lanes_i(result_sram_lanes),
      .wdata_i(result_sram_wdata),
      .rdata_o(result_sram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Route commands
  // ---------------------------------------------------------------------------

  gbl_opcode_e               cmd_op;
  logic                      cmd_accept;
  cmd_count_t                accepted_q;
  logic                      cmd_held_q;
  logic                      cmd_watch;
  logic        [KeyBits-1:0] cmd_mask;

  always_comb begin
    unique case (cmd_op_i)
      2'd0: cmd_op = OpRouteAdd;
      2'd1: cmd_op = OpRouteDelete;
      default: cmd_op = OpRouteModify;
    endcase
  end

  always_comb begin
    cmd                                   = '0;
    cmd.hdr.opcode                        = cmd_op;
    cmd.hdr.arg[RouteArgVrfLsb+:2]        = cmd_vrf_i;
    cmd.hdr.arg[RouteArgFamilyBit]        = cmd_family_i;
    cmd.hdr.arg[RouteArgLenLsb+:LenWidth] = LenWidth'(cmd_len_i);
    {cmd.payload[0], cmd.payload[1]}      = dst_of(cmd_family_i, cmd_addr_i);
    cmd.payload[2][FwdWidth-1:0]          = cmd_fwd_i;
  end

  // Commands start once the allocator has built its lists, as at the top
  logic ready_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else if (route_ready) ready_q <= 1'b1;
  end

  assign cmd_valid = cmd_valid_i && ready_q && (32'(accepted_q) < CmdLimit);
  assign cmd_accept = cmd_valid && cmd_ready;
  assign cmd_mask = ~(KeyBits'({KeyBits{1'b1}}) >> cmd_len_i);
  assign cmd_watch  = (cmd_vrf_i == watch_vrf) && (cmd_family_i == watch_family)
      && (((cmd_addr_i ^ watch_addr) & cmd_mask) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      cmd_held_q <= 1'b0;
    end else begin
      if (cmd_accept) accepted_q <= accepted_q + 1'b1;
      cmd_held_q <= cmd_valid && !cmd_ready;
    end
  end

  // A well-formed command in range, held until taken
  always_comb begin
    if (PathOnly) begin
      assume (cmd_vrf_i == watch_vrf);
      assume (cmd_family_i == watch_family);
      assume (cmd_addr_i == watch_addr);
      assume (!lk_valid_i || (lk_vrf_i == watch_vrf && lk_family_i == watch_family
          && lk_addr_i == watch_addr));
    end
    if (!first_q) begin
      assume (32'(cmd_len_i) <= KeyBits);
      assume (cmd_op_i != 2'd3);
      if (AddOnly) assume (cmd_op_i == 2'd0);
      assume (cmd_fwd_i.type_sel != FwdSpecial);
    end
  end

  logic [$bits(cmd)-1:0] cmd_last_q;
  always_ff @(posedge clk_i) cmd_last_q <= cmd;
  always_comb begin
    if (cmd_held_q) begin
      assume (cmd_valid_i);
      assume (cmd == cmd_last_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Route set of the watched key and its longest match after each command
  // ---------------------------------------------------------------------------

  logic        [    Lens-1:0] route_present_q;
  gbl_fwd_t    [    Lens-1:0] route_fwd_q;
  logic        [    Lens-1:0] route_present_next;
  gbl_fwd_t    [    Lens-1:0] route_fwd_next;
  match_t      [  CmdLimit:0] match_after_q;
  gbl_status_e                status_expect;
  gbl_status_e [CmdLimit-1:0] status_q;
  logic        [CmdLimit-1:0] watch_q;

  function automatic match_t longest(input logic [Lens-1:0] present,
                                     input gbl_fwd_t [Lens-1:0] fwd);
    match_t match;
    match = '0;
    for (int len = 0; len < Lens; len++) begin
      if (present[len]) begin
        match.hit = 1'b1;
        match.len = LenWidth'(len);
        match.fwd = fwd[len];
      end
    end
    return match;
  endfunction

  always_comb begin
    route_present_next = route_present_q;
    route_fwd_next     = route_fwd_q;
    status_expect      = StOk;
    unique case (cmd_op)
      OpRouteAdd: begin
        if (route_present_q[cmd_len_i]) begin
          status_expect = StExists;
        end else begin
          route_present_next[cmd_len_i] = 1'b1;
          route_fwd_next[cmd_len_i]     = cmd_fwd_i;
        end
      end
      OpRouteDelete: begin
        if (route_present_q[cmd_len_i]) route_present_next[cmd_len_i] = 1'b0;
        else status_expect = StNotFound;
      end
      default: begin
        if (route_present_q[cmd_len_i]) route_fwd_next[cmd_len_i] = cmd_fwd_i;
        else status_expect = StNotFound;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_present_q <= '0;
      route_fwd_q     <= '0;
      match_after_q   <= '0;
      status_q        <= '{default: StOk};
      watch_q         <= '0;
    end else if (cmd_accept) begin
      status_q[accepted_q] <= status_expect;
      watch_q[accepted_q]  <= cmd_watch;
      if (cmd_watch) begin
        route_present_q                <= route_present_next;
        route_fwd_q                    <= route_fwd_next;
        match_after_q[accepted_q+1'b1] <= longest(route_present_next, route_fwd_next);
      end else begin
        match_after_q[accepted_q+1'b1] <= longest(route_present_q, route_fwd_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completions and their drain marks
  // ---------------------------------------------------------------------------

  cmd_count_t                                     completed_q;
  logic       [CmdLimit-1:0]                      mark_wait_q;
  logic       [CmdLimit-1:0][DrainCountWidth-1:0] mark_q;
  cmd_count_t                                     done_q;
  logic                                           done_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= '0;
      mark_wait_q <= '0;
      mark_q      <= '0;
    end else if (cpl_valid) begin
      completed_q              <= completed_q + 1'b1;
      mark_wait_q[completed_q] <= cpl.mark_valid;
      mark_q[completed_q]      <= cpl.mark;
    end
  end

  assign done_now = (done_q < completed_q) && (!mark_wait_q[done_q] || gbl_mark_passed(
      retire_count_q, mark_q[done_q]
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_q <= '0;
    else if (done_now) done_q <= done_q + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Lookups of the watched key through the walk and the result read
  // ---------------------------------------------------------------------------

  logic       [WalkClocks+1:0] lk_track_q;
  logic       [WalkClocks+1:0] lk_watch_q;
  cmd_count_t [WalkClocks+1:0] lk_done_q;
  logic       [           1:0] walk_hit_q;
  logic       [           1:0] walk_perr_q;
  logic       [  LenWidth-1:0] walk_len_q   [2];
  logic       [           1:0] walk_entry_q;
  match_t                      lk_match;
  logic                        lk_retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_track_q <= '0;
      lk_watch_q <= '0;
      lk_done_q <= '0;
      walk_hit_q <= '0;
      walk_perr_q <= '0;
      walk_len_q <= '{default: '0};
      walk_entry_q <= '0;
    end else begin
      lk_track_q <= {lk_track_q[WalkClocks:0], lk_valid};
      lk_watch_q <= {lk_watch_q[WalkClocks:0], lk_watch};
      lk_done_q <= {lk_done_q[WalkClocks:0], done_q};
      walk_hit_q <= {walk_hit_q[0], walk_res.hit};
      walk_perr_q <= {walk_perr_q[0], walk_res.perr || walk_res.bad_vrf};
      walk_len_q <= '{walk_res.match_len, walk_len_q[0]};
      walk_entry_q <= {walk_entry_q[0], walk_res.result_ptr[0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_count_q  <= '0;
      retire_count_q <= '0;
    end else begin
      if (lk_valid) admit_count_q <= admit_count_q + 1'b1;
      if (lk_retire) retire_count_q <= retire_count_q + 1'b1;
    end
  end

  // Entry 1 sits above entry 0
  assign lk_retire = lk_track_q[WalkClocks+1];
  assign lk_match.hit = walk_hit_q[1];
  assign lk_match.len = walk_hit_q[1] ? walk_len_q[1] : '0;
  assign lk_match.fwd = !walk_hit_q[1] ? '0 : walk_entry_q[1]
      ? gbl_fwd_t'(result_sram_rdata[ResultEntryWidth+:FwdWidth])
      : gbl_fwd_t'(result_sram_rdata[0+:FwdWidth]);

  function automatic logic allowed(input match_t match, input match_t [CmdLimit:0] after,
                                   input cmd_count_t from, input cmd_count_t upto);
    logic ok;
    ok = 1'b0;
    for (int idx = 0; idx <= CmdLimit; idx++) begin
      if (32'(from) <= idx && idx <= 32'(upto) && match == after[idx]) ok = 1'b1;
    end
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_walk_time : assert (walk_valid == lk_track_q[WalkClocks-1]);
      if (lk_retire && lk_watch_q[WalkClocks+1]) begin
        a_old_or_new :
        assert (!walk_perr_q[1] && allowed(
            lk_match, match_after_q, lk_done_q[WalkClocks+1], accepted_q
        ));
      end
      if (cpl_valid && watch_q[completed_q]) begin
        a_status : assert (cpl.status == status_q[completed_q]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_ready : cover (route_ready);
      c_first_done : cover (done_q == 1);
      c_across :
      cover (lk_retire && lk_watch_q[WalkClocks+1] && lk_match.hit
          && lk_done_q[WalkClocks+1] == '0);
    end
  end

endmodule
