// Unit testbench for gbl_route_engine, tests selected by +TEST=<name>
module tb_route_engine;
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

  localparam int unsigned Tables = Levels + 1;
  localparam int unsigned TblRes = Levels;
  localparam int unsigned RetireDelay = 54;
  localparam int unsigned Budget = 666;

  typedef bit [127:0] addr_t;
  typedef bit [146:0] route_key_t;

  // Test selection
  string test_name;
  int unsigned test_seed;
  bit test_go = 1'b0;
  bit test_claimed = 1'b0;
  bit test_done = 1'b0;

  // Each test runs in its own process, because the simulator inlines every
  // task into the process that calls it. The test seeds its own generator,
  // which would otherwise depend on which other tests the build holds.
  `define GBL_TB_RUN(NAME) \
  initial begin \
    wait (test_go); \
    if (test_name == `"NAME`") begin \
      process::self().srandom(test_seed); \
      test_claimed = 1'b1; \
      test_``NAME(); \
      test_done = 1'b1; \
    end \
  end

  // A build for a few tests names them in tb_only.svh and leaves the rest out
`ifdef GBL_TB_ONLY
  `define GBL_TB_TEST(NAME)
`else
  `define GBL_TB_TEST(NAME) `GBL_TB_RUN(NAME)
`endif

  // ---------------------------------------------------------------------------
  // Device under test and its tables
  // ---------------------------------------------------------------------------

  logic                                                   clk;
  logic                                                   rst_n;
  logic                                                   cmd_valid;
  logic                                                   cmd_ready;
  gbl_eng_cmd_t                                           cmd;
  logic                                                   cpl_valid;
  logic                                                   cpl_ready;
  gbl_eng_cpl_t                                           cpl;
  logic           [DrainCountWidth-1:0]                   admit_count;
  logic           [DrainCountWidth-1:0]                   retire_count;
  logic                                                   alloc_valid;
  logic                                                   alloc_ready;
  gbl_alloc_req_t                                         alloc_req;
  logic                                                   alloc_done;
  gbl_alloc_rsp_t                                         alloc_rsp;
  logic                                                   free_valid;
  logic                                                   free_ready;
  gbl_free_t                                              free_req;
  gbl_mnt_req_t   [           Levels:0]                   eng_req;
  logic           [           Levels:0]                   eng_lock;
  logic           [           Levels:0]                   eng_gnt;
  gbl_mnt_rsp_t   [           Levels:0]                   eng_rsp;
  gbl_perr_t                                              perr;
  logic           [               31:0]                   leak_count;
  gbl_result_row_t                                        res_row_wdata;
  gbl_result_row_t                                        res_row_rdata;
  gbl_node_line_t [           Levels-1:0]                 node_line_wdata;
  gbl_node_line_t [           Levels-1:0]                 node_line_rdata;

  gbl_mnt_req_t   [           Levels:0]                   init_req;
  logic           [           Levels:0]                   init_gnt;
  logic           [           Levels:0]                   busy;
  logic           [           Levels:0]                   sram_write;
  logic           [           Levels:0][MntAddrWidth-1:0] sram_addr;
  logic           [           Levels:0][MntDataWidth-1:0] sram_wdata;
  logic           [      ResultLanes-1:0]                 res_sram_lanes;
  logic           [           Levels-1:0][ NodeLanes-1:0] node_sram_lanes;
  gbl_node_line_t [           Levels-1:0]                 node_sram_wdata;
  gbl_result_row_t                                        res_sram_wdata;

  gbl_route_engine u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .cpl_valid_o    (cpl_valid),
      .cpl_ready_i    (cpl_ready),
      .cpl_o          (cpl),
      .admit_count_i  (admit_count),
      .retire_count_i (retire_count),
      .alloc_valid_o  (alloc_valid),
      .alloc_ready_i  (alloc_ready),
      .alloc_req_o    (alloc_req),
      .alloc_done_i   (alloc_done),
      .alloc_rsp_i    (alloc_rsp),
      .free_valid_o   (free_valid),
      .free_ready_i   (free_ready),
      .free_o         (free_req),
      .mnt_req_o      (eng_req),
      .mnt_lock_o     (eng_lock),
      .mnt_gnt_i      (eng_gnt),
      .mnt_rsp_i      (eng_rsp),
      .res_row_wdata_o(res_row_wdata),
      .res_row_rdata_i(res_row_rdata),
      .node_line_wdata_o(node_line_wdata),
      .node_line_rdata_i(node_line_rdata),
      .perr_o         (perr),
      .leak_count_o   (leak_count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle = 0;
  int unsigned slot = 0;
  bit          busy_on = 1'b1;

  always @(posedge clk) begin
    cycle++;
    slot = (slot + 1) % 16;
  end

  // The result memory is a RAM of rows of ResultLanes words, as in
  // gbl_result_merge, and each node bank below the root one of lines of
  // NodeLanes rows, as in gbl_trie_stage
  for (genvar tbl = 0; tbl < Tables; tbl++) begin : g_tbl
    localparam int unsigned Depth = (tbl < Levels) ? NodeRows[(tbl<Levels)?tbl : 0] : ResultWords;
    localparam int unsigned Width = (tbl < Levels) ? RowWidth : ResultWordWidth;
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;
    localparam int unsigned Lanes = (tbl < Levels) ? gbl_node_lanes(tbl) : ResultLanes;
    localparam int unsigned LaneBits = (Lanes > 1) ? $clog2(Lanes) : 1;
    localparam int unsigned RamRows = (Depth + Lanes - 1) / Lanes;
    localparam int unsigned RamAddrBits = (RamRows > 1) ? $clog2(RamRows) : 1;
    localparam int unsigned Phase = (3 * tbl + 1) % 16;

    gbl_mnt_req_t [    MntReqs-1:0] req;
    logic         [    MntReqs-1:0] gnt;
    gbl_mnt_rsp_t [    MntReqs-1:0] rsp;
    logic                           sram_req;
    logic                           sram_we;
    logic         [RamAddrBits-1:0] addr;
    logic         [      Lanes-1:0] lanes;
    logic         [   LaneBits-1:0] lane;
    logic         [Lanes*Width-1:0] wdata;
    logic         [Lanes*Width-1:0] rdata;
    logic         [Lanes*Width-1:0] row_wdata;
    logic         [Lanes*Width-1:0] row_rdata;
    logic                           lk_req;

    // Lookups take 15 clocks in 16, and the one-in-16 slot differs per table
    assign lk_req = busy_on && ((slot + Phase) % 16 != 0) && rst_n;
    assign busy[tbl] = lk_req;

    // Other requesters wait while the engine holds the table's lock
    always_comb begin
      req = '0;
      req[MntEngine] = eng_req[tbl];
      if (!eng_lock[tbl]) req[MntInit] = init_req[tbl];
    end
    assign eng_gnt[tbl]  = gnt[MntEngine];
    assign eng_rsp[tbl]  = rsp[MntEngine];
    assign init_gnt[tbl] = gnt[MntInit];

    // Row and line accesses come from the engine alone
    if (tbl < Levels) begin : g_node_line
      assign row_wdata = node_line_wdata[(tbl<Levels)?tbl : 0][Lanes*Width-1:0];
      assign node_line_rdata[(tbl<Levels)?tbl : 0] = NodeLineWidth'(row_rdata);
    end else begin : g_result_row
      assign row_wdata = (Lanes * Width)'(res_row_wdata);
    end

    gbl_port_arbiter #(
        .Depth(Depth),
        .Width(Width),
        .Lanes(Lanes)
    ) u_arbiter (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .lk_req_i       (lk_req),
        .lk_we_i        (1'b0),
        .lk_addr_i      (AddrBits'(cycle)),
        .lk_wdata_i     ('0),
        .mnt_req_i      (req),
        .mnt_gnt_o      (gnt),
        .mnt_rsp_o      (rsp),
        .mnt_row_wdata_i(row_wdata),
        .mnt_row_rdata_o(row_rdata),
        .sram_req_o     (sram_req),
        .sram_we_o      (sram_we),
        .sram_addr_o    (addr),
        .sram_lanes_o   (lanes),
        .sram_lane_o    (lane),
        .sram_wdata_o   (wdata),
        .sram_rdata_i   (rdata)
    );

    gbl_sram_sp #(
        .Depth    (RamRows),
        .Width    (Lanes * Width),
        .Lanes    (Lanes),
        .MacroRows((tbl < Levels && Lanes > 1) ? SramLineTileDepth : SramTileDepth)
    ) u_sram (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (sram_req),
        .we_i   (sram_we),
        .addr_i (addr),
        .lanes_i(lanes),
        .lane_i (lane),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    assign sram_write[tbl] = sram_req && sram_we;
    assign sram_addr[tbl]  = MntAddrWidth'(addr);
    assign sram_wdata[tbl] = MntDataWidth'(wdata);

    if (tbl < Levels) begin : g_lines
      assign node_sram_lanes[(tbl<Levels)?tbl : 0] = NodeLanes'(lanes);
      assign node_sram_wdata[(tbl<Levels)?tbl : 0] = NodeLineWidth'(wdata);
    end

    if (tbl == TblRes) begin : g_rows
      assign res_row_rdata  = gbl_result_row_t'(row_rdata);
      assign res_sram_lanes = ResultLanes'(lanes);
      assign res_sram_wdata = gbl_result_row_t'(wdata);
    end

    initial begin
      for (int row = 0; row < RamRows; row++) u_sram.g_flop.mem[row] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory image, kept from the writes the banks see
  // ---------------------------------------------------------------------------

  // The result memory's image is kept by word address: a write of a row puts
  // each lane that its mask marks into that lane's word and leaves the others.
  bit [MntDataWidth-1:0] mirror[longint unsigned];

  function automatic longint unsigned mem_key(int unsigned tbl, int unsigned addr);
    return (longint'(tbl) << 32) | longint'(addr);
  endfunction

  function automatic bit [MntDataWidth-1:0] mem_read(int unsigned tbl, int unsigned addr);
    if (mirror.exists(mem_key(tbl, addr))) return mirror[mem_key(tbl, addr)];
    return '0;
  endfunction

  always @(posedge clk) begin
    if (sram_write[0] === 1'b1) mirror[mem_key(0, sram_addr[0])] = sram_wdata[0];
    for (int tbl = 1; tbl < Levels; tbl++) begin
      if (sram_write[tbl] === 1'b1) begin
        for (int lane = 0; lane < NodeLanes; lane++) begin
          if (node_sram_lanes[tbl][lane] === 1'b1) begin
            mirror[mem_key(tbl, sram_addr[tbl] * NodeLanes + lane)] =
                MntDataWidth'(node_sram_wdata[tbl][lane*RowWidth+:RowWidth]);
          end
        end
      end
    end
    if (sram_write[TblRes] === 1'b1) begin
      for (int lane = 0; lane < ResultLanes; lane++) begin
        if (res_sram_lanes[lane] === 1'b1) begin
          mirror[mem_key(TblRes, sram_addr[TblRes] * ResultLanes + lane)] =
              MntDataWidth'(res_sram_wdata[lane*ResultWordWidth+:ResultWordWidth]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain counts: every busy clock admits a lookup that retires 54 clocks later
  // ---------------------------------------------------------------------------

  logic            [DrainCountWidth-1:0] admit_history      [RetireDelay];

  // The same counts without wrap, to place a mark exactly
  longint unsigned                       admit_total;
  longint unsigned                       admit_total_history[RetireDelay];
  longint unsigned                       retire_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_count <= '0;
      admit_total <= 0;
      for (int idx = 0; idx < RetireDelay; idx++) begin
        admit_history[idx] <= '0;
        admit_total_history[idx] <= 0;
      end
    end else begin
      admit_count <= admit_count + DrainCountWidth'(busy[0]);
      admit_total <= admit_total + longint'(busy[0]);
      admit_history[0] <= admit_count;
      admit_total_history[0] <= admit_total;
      for (int idx = 1; idx < RetireDelay; idx++) begin
        admit_history[idx] <= admit_history[idx-1];
        admit_total_history[idx] <= admit_total_history[idx-1];
      end
    end
  end

  assign retire_count = admit_history[RetireDelay-1];
  assign retire_total = admit_total_history[RetireDelay-1];

  // ---------------------------------------------------------------------------
  // Behavioural allocator, written from the allocator's specification: a binary
  // buddy per pool with blocks of 2^k units aligned to 2^k, merged with their
  // buddy when both are free, and the last unit of every pool never handed out.
  // A request above 32 units holds its whole block. Freed blocks wait in limbo
  // until their mark has passed.
  // ---------------------------------------------------------------------------

  localparam int unsigned Orders = 32;
  localparam int unsigned ExactLimit = 32;

  typedef struct {
    int unsigned pool;
    int unsigned base;
    int unsigned unit_count;
    bit [DrainCountWidth-1:0] mark;
    bit keep;
  } limbo_t;

  bit free_set[PoolCount][Orders][int unsigned];  // free blocks by order
  int unsigned free_units[PoolCount];
  longint unsigned parked[PoolCount][$];  // order << 32 | base, set aside by a test
  limbo_t limbo[$];
  int unsigned allocated[PoolCount][int unsigned];  // base -> units
  // reconversion << 31 | units << 8 | pool, per accepted request
  int unsigned alloc_pending[$];
  int unsigned alloc_percent = 90;
  int unsigned alloc_hold_until = 0;
  int unsigned free_percent = 90;
  int unsigned alloc_count = 0;
  int unsigned free_count = 0;
  int unsigned free_now_count = 0;
  int unsigned refusals = 0;
  int unsigned refusal_cycle = 0;
  int unsigned node_refusals = 0;
  int unsigned reconvert_refusals = 0;

  // With +WHOLE, every result request of a delete or prune smaller than the
  // reserve block takes a whole 64-word block, as the allocator does for the
  // last reserve block of a full memory. A kept free then fills the hold
  // after its mark, and a held request takes it back at the new size, with
  // the rest of the block freed at once.
  localparam int unsigned WholeUnits = 1 << Stride;
  bit          whole_mode = 1'b0;
  bit          whole_out = 1'b0;
  int unsigned whole_base;
  bit          hold_valid = 1'b0;
  int unsigned hold_base;
  int unsigned hold_units;
  int unsigned whole_count = 0;
  int unsigned held_count = 0;

  function automatic int unsigned pool_top_order(int unsigned pool);
    int unsigned order;
    order = 0;
    while ((1 << (order + 1)) <= gbl_pool_units(pool)) order++;
    return order;
  endfunction

  function automatic void buddy_insert(int unsigned pool, int unsigned base, int unsigned order);
    free_set[pool][order][base] = 1'b1;
    free_units[pool] += 1 << order;
  endfunction

  function automatic void buddy_remove(int unsigned pool, int unsigned base, int unsigned order);
    free_set[pool][order].delete(base);
    free_units[pool] -= 1 << order;
  endfunction

  // A free block merges with its buddy for as long as the buddy is free too
  function automatic void release_block(int unsigned pool, int unsigned base, int unsigned order);
    while (order < pool_top_order(
        pool
    ) && free_set[pool][order].exists(
        base ^ (1 << order)
    )) begin
      buddy_remove(pool, base ^ (1 << order), order);
      base  = base & ~(1 << order);
      order = order + 1;
    end
    buddy_insert(pool, base, order);
  endfunction

  function automatic void alloc_reset();
    for (int pool = 0; pool < PoolCount; pool++) begin
      int unsigned base;
      int unsigned usable;
      for (int order = 0; order < Orders; order++) free_set[pool][order].delete();
      free_units[pool] = 0;
      parked[pool].delete();
      allocated[pool].delete();
      // Largest aligned blocks below the reserved last unit
      usable = gbl_pool_units(pool) - 1;
      base   = 0;
      while (base < usable) begin
        int unsigned order;
        order = 0;
        while (base % (1 << (order + 1)) == 0 && base + (1 << (order + 1)) <= usable) order++;
        buddy_insert(pool, base, order);
        base += 1 << order;
      end
    end
    limbo.delete();
    alloc_pending.delete();
    whole_out  = 1'b0;
    hold_valid = 1'b0;
  endfunction

  // Units from first up to end as the largest aligned pieces that fit
  function automatic void release_range(int unsigned pool, int unsigned first, int unsigned last);
    while (first < last) begin
      int unsigned order;
      order = 0;
      while (first % (1 << (order + 1)) == 0 && first + (1 << (order + 1)) <= last) order++;
      release_block(pool, first, order);
      first += 1 << order;
    end
  endfunction

  function automatic int unsigned held_units(int unsigned unit_count);
    return (unit_count > ExactLimit) ? 1 << order_of(unit_count) : unit_count;
  endfunction

  // Returns 1 with a base, 0 when no free block is large enough. The lowest
  // block of the smallest order that fits is split down to the order that
  // holds the units, and the tail beyond those held goes back as aligned pieces.
  function automatic bit alloc_take(int unsigned pool, int unsigned unit_count,
                                    output int unsigned base);
    int unsigned held = held_units(unit_count);
    int unsigned order = order_of(held);
    for (int unsigned from = order; from < Orders; from ++) begin
      if (free_set[pool][from].num() != 0) begin
        int unsigned piece;
        void'(free_set[pool][from].first(base));
        buddy_remove(pool, base, from);
        for (int unsigned split = from; split > order; split--) begin
          buddy_insert(pool, base + (1 << (split - 1)), split - 1);
        end
        piece = base + held;
        for (int unsigned tail = 0; tail < order; tail++) begin
          if ((((1 << order) - held) >> tail) & 1) begin
            buddy_insert(pool, piece, tail);
            piece += 1 << tail;
          end
        end
        allocated[pool][base] = unit_count;
        return 1'b1;
      end
    end
    base = 0;
    return 1'b0;
  endfunction

  // A free of n units releases the aligned pieces of the units held, largest first
  function automatic void release_units(int unsigned pool, int unsigned base,
                                        int unsigned unit_count);
    int unsigned held = held_units(unit_count);
    for (int order = Orders - 1; order >= 0; order--) begin
      if ((held >> order) & 1) begin
        release_block(pool, base, order);
        base += 1 << order;
      end
    end
  endfunction

  // A test empties a pool by setting its free blocks aside, and returns them
  function automatic void pool_park(int unsigned pool);
    for (int unsigned order = 0; order < Orders; order++) begin
      foreach (free_set[pool][order][base]) parked[pool].push_back((longint'(order) << 32) | base);
      free_set[pool][order].delete();
    end
    free_units[pool] = 0;
  endfunction

  function automatic void pool_unpark(int unsigned pool);
    foreach (parked[pool][idx]) begin
      release_block(pool, 32'(parked[pool][idx]), 32'(parked[pool][idx] >> 32));
    end
    parked[pool].delete();
  endfunction

  function automatic bit limbo_has(int unsigned pool);
    foreach (limbo[idx]) if (limbo[idx].pool == pool) return 1'b1;
    return 1'b0;
  endfunction

  // Fewest free units in any pool, limbo not counted
  function automatic int unsigned free_units_min();
    int unsigned least;
    least = free_units[0];
    for (int pool = 1; pool < PoolCount; pool++)
    if (free_units[pool] < least) least = free_units[pool];
    return least;
  endfunction

  initial begin
    alloc_reset();
    alloc_ready = 1'b0;
    free_ready  = 1'b0;
    alloc_done  = 1'b0;
    alloc_rsp   = '0;
  end

  // Requests are answered in order; one that finds nothing waits for limbo
  always @(posedge clk) begin
    alloc_done <= 1'b0;
    if (rst_n) begin
      if (alloc_valid && alloc_ready) begin
        alloc_pending.push_back((32'(u_dut.reconvert_alloc_valid) << 31)
                                | (32'(alloc_req.held) << 25) | (32'(alloc_req.reserve) << 24)
                                | (32'(alloc_req.unit_count) << 8) | 32'(alloc_req.pool));
      end
      if (free_valid && free_ready) begin
        int unsigned pool;
        int unsigned base;
        int unsigned unit_count;
        pool = free_req.pool;
        base = free_req.base;
        unit_count = free_req.unit_count;
        if (!allocated[pool].exists(base) || allocated[pool][base] != unit_count) begin
          $fatal(1, "cycle %0d: free of pool %0d base %0d units %0d that is not allocated", cycle,
                 pool, base, unit_count);
        end
        allocated[pool].delete(base);
        free_count++;
        if (free_req.keep && (!whole_out || pool != PoolResult)) begin
          $fatal(1, "cycle %0d: kept free without a whole reserve block", cycle);
        end
        if (whole_out && pool == PoolResult && base == whole_base) begin
          whole_out  = 1'b0;
          unit_count = WholeUnits;
        end
        if (free_req.now && free_req.keep) begin
          limbo.push_back('{pool, base, unit_count, retire_count, 1'b1});
        end else if (free_req.now) begin
          free_now_count++;
          release_units(pool, base, unit_count);
        end else begin
          limbo.push_back('{pool, base, unit_count, free_req.mark, free_req.keep});
        end
      end
      for (int idx = limbo.size() - 1; idx >= 0; idx--) begin
        if (gbl_mark_passed(retire_count, limbo[idx].mark)) begin
          if (limbo[idx].keep) begin
            if (hold_valid) $fatal(1, "cycle %0d: kept free found the hold full", cycle);
            hold_valid = 1'b1;
            hold_base  = limbo[idx].base;
            hold_units = held_units(limbo[idx].unit_count);
          end else begin
            release_units(limbo[idx].pool, limbo[idx].base, limbo[idx].unit_count);
          end
          limbo.delete(idx);
        end
      end
      if (alloc_pending.size() != 0 && cycle >= alloc_hold_until
          && $urandom_range(99, 0) < alloc_percent) begin
        int unsigned pool;
        int unsigned unit_count;
        int unsigned base;
        pool = alloc_pending[0] & 8'hff;
        unit_count = (alloc_pending[0] >> 8) & 16'hffff;
        alloc_rsp.whole <= 1'b0;
        if (alloc_pending[0][25]) begin
          // Held: waits for the hold, then frees the block beyond the new size
          if (pool != PoolResult || !whole_mode) $fatal(1, "cycle %0d: held request", cycle);
          if (hold_valid) begin
            if (held_units(unit_count) > hold_units) begin
              $fatal(1, "cycle %0d: held request of %0d units for a hold of %0d", cycle,
                     unit_count, hold_units);
            end
            allocated[pool][hold_base] = unit_count;
            release_range(pool, hold_base + held_units(unit_count), hold_base + hold_units);
            hold_valid = 1'b0;
            held_count++;
            alloc_done     <= 1'b1;
            alloc_rsp.ok   <= 1'b1;
            alloc_rsp.base <= PoolAddrWidth'(hold_base);
            void'(alloc_pending.pop_front());
            alloc_count++;
          end
        end else if (whole_mode && pool == PoolResult && alloc_pending[0][24]
            && held_units(unit_count) < WholeUnits && !whole_out
            && alloc_take(pool, WholeUnits, base)) begin
          allocated[pool][base] = unit_count;
          whole_out      = 1'b1;
          whole_base     = base;
          whole_count++;
          alloc_done     <= 1'b1;
          alloc_rsp.ok   <= 1'b1;
          alloc_rsp.whole <= 1'b1;
          alloc_rsp.base <= PoolAddrWidth'(base);
          void'(alloc_pending.pop_front());
          alloc_count++;
        end else if (alloc_take(pool, unit_count, base)) begin
          alloc_done     <= 1'b1;
          alloc_rsp.ok   <= 1'b1;
          alloc_rsp.base <= PoolAddrWidth'(base);
          void'(alloc_pending.pop_front());
          alloc_count++;
        end else if (!limbo_has(pool)) begin
          // A reconversion refused is skipped inside its command, which
          // completes as it would have without it
          if (alloc_pending[0][31]) reconvert_refusals++;
          else refusals++;
          refusal_cycle = cycle;
          if (pool != PoolResult && !alloc_pending[0][31]) node_refusals++;
          $display("ALLOC cycle %0d: pool %0d units %0d refused, %0d units free", cycle, pool,
                   unit_count, free_units[pool]);
          alloc_done     <= 1'b1;
          alloc_rsp.ok   <= 1'b0;
          alloc_rsp.base <= '0;
          void'(alloc_pending.pop_front());
        end
      end
    end
    alloc_ready <= rst_n && $urandom_range(99, 0) < alloc_percent;
    free_ready  <= rst_n && $urandom_range(99, 0) < free_percent;
  end

  // ---------------------------------------------------------------------------
  // Reference routes, with an undo log for lookups that span commands
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned seq;
    bit          present;
    gbl_fwd_t    fwd;
  } undo_t;

  gbl_fwd_t    routes         [route_key_t];
  undo_t       undo_log       [route_key_t] [$];
  int unsigned issued_seq = 0;
  int unsigned done_seq = 0;

  function automatic int unsigned family_width(bit family);
    return family ? V6AddrWidth : V4AddrWidth;
  endfunction

  function automatic int unsigned family_levels(bit family);
    return family ? V6Levels : V4Levels;
  endfunction

  function automatic int unsigned family_pad(bit family);
    return family ? V6Pad : V4Pad;
  endfunction

  function automatic addr_t prefix_mask(int unsigned len);
    addr_t ones;
    ones = '1;
    if (len == 0) return '0;
    return ~(ones >> len);
  endfunction

  function automatic route_key_t route_key(int unsigned vrf, bit family, int unsigned len,
                                           addr_t addr);
    return {10'(vrf), family, 8'(len), addr & prefix_mask(len)};
  endfunction

  function automatic void ref_set(route_key_t key, bit present, gbl_fwd_t fwd);
    undo_t entry;
    entry.seq     = issued_seq;
    entry.present = routes.exists(key);
    entry.fwd     = entry.present ? routes[key] : '0;
    undo_log[key].push_back(entry);
    if (present) routes[key] = fwd;
    else if (routes.exists(key)) routes.delete(key);
  endfunction

  // Route value as it stood before command seq
  function automatic bit ref_at(route_key_t key, int unsigned seq, output gbl_fwd_t fwd);
    if (undo_log.exists(key)) begin
      foreach (undo_log[key][idx]) begin
        if (undo_log[key][idx].seq >= seq) begin
          fwd = undo_log[key][idx].fwd;
          return undo_log[key][idx].present;
        end
      end
    end
    if (routes.exists(key)) begin
      fwd = routes[key];
      return 1'b1;
    end
    fwd = '0;
    return 1'b0;
  endfunction

  function automatic void ref_lpm(int unsigned vrf, bit family, addr_t addr, int unsigned seq,
                                  output bit hit, output int unsigned len, output gbl_fwd_t fwd);
    hit = 1'b0;
    len = 0;
    fwd = '0;
    for (int cand = family_width(family); cand >= 0; cand--) begin
      if (ref_at(route_key(vrf, family, cand, addr), seq, fwd)) begin
        hit = 1'b1;
        len = cand;
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tree-bitmap lookup over the memory image, as the interface specification gives it
  // ---------------------------------------------------------------------------

  typedef struct {
    bit          perr;
    bit          hit;
    bit          direct;
    int unsigned len;
    gbl_fwd_t    fwd;
  } look_t;

  // Inline leaf of a half row, as the trie layout gives it: bit 0 set, bit 1
  // clear, a count and up to three entries of a position and a forwarding index
  function automatic bit half_inline(bit [HalfWidth-1:0] half_word);
    return InlineLeaves && half_word[0];
  endfunction

  function automatic gbl_leaf_inline_t inline_of(bit [HalfWidth-1:0] half_word);
    return gbl_leaf_inline_t'(LeafInlineWidth'(half_word[LeafWidth-1:0]));
  endfunction

  // Length inside the node of an internal position
  function automatic int unsigned position_len(int unsigned pos);
    int unsigned len;
    len = 0;
    while ((1 << (len + 1)) - 1 <= pos) len++;
    return len;
  endfunction

  function automatic int unsigned key_chunk(bit family, addr_t addr, int unsigned level);
    int unsigned value;
    int unsigned pad;
    pad   = family_pad(family);
    value = 0;
    for (int unsigned idx = 0; idx < Stride; idx++) begin
      int unsigned position;
      position = level * Stride + idx;
      value    = (value << 1) | ((position < pad) ? 0 : 32'(addr[127-(position-pad)]));
    end
    return value;
  endfunction

  function automatic int unsigned count_below(bit [255:0] bits, int unsigned pos);
    int unsigned count;
    count = 0;
    for (int unsigned idx = 0; idx < pos; idx++) count += bits[idx];
    return count;
  endfunction

  // One level of the walk; returns 1 to go on to the child at (row, half, leaf)
  function automatic bit look_level(bit family, addr_t addr, int unsigned level,
                                    inout int unsigned row, inout bit half, inout bit leaf,
                                    inout look_t res, inout bit [255:0] best_bits,
                                    inout int unsigned best_base, inout int unsigned best_pos);
    bit          [MntDataWidth-1:0] word;
    bit          [   HalfWidth-1:0] half_word;
    gbl_node_t                      node;
    gbl_leaf_t                      leaf_word;
    bit                             last;
    int unsigned                    chunk;
    int unsigned                    internal_bits;
    bit          [           255:0] bits;
    word  = mem_read(level, row);
    last  = level == family_levels(family) - 1;
    chunk = key_chunk(family, addr, level);
    if (leaf) begin
      half_word = half ? word[2*HalfWidth-1:HalfWidth] : word[HalfWidth-1:0];
      if (^half_word) begin
        res.perr = 1'b1;
        return 1'b0;
      end
      node = '0;
      {node.internal_bitmap, node.result_base} = half_word[LeafWidth-1:0];
    end else begin
      if (^word[RowWidth-1:0]) begin
        res.perr = 1'b1;
        return 1'b0;
      end
      node = gbl_node_t'(word[NodeWidth-1:0]);
    end
    // An inline prefix part gives its forwarding index at once
    if (half_inline({1'b0, node.internal_bitmap, node.result_base})) begin
      gbl_leaf_inline_t leaf_inline;
      leaf_inline = inline_of({1'b0, node.internal_bitmap, node.result_base});
      for (int unsigned slot = 0; slot < InlineSlots && slot < leaf_inline.count; slot++) begin
        int unsigned pos;
        int unsigned len;
        bit          match;
        pos = leaf_inline.entry[slot].pos;
        if (pos < InternalBits) begin
          len   = position_len(pos);
          match = pos - ((1 << len) - 1) == (chunk >> (Stride - len));
          len   = level * Stride + len - family_pad(family);
        end else begin
          match = last && pos - InternalBits == chunk;
          len   = family_width(family);
        end
        if (match) begin
          res.hit    = 1'b1;
          res.direct = 1'b1;
          res.len    = len;
          res.fwd    = leaf_inline.entry[slot].fwd;
        end
      end
      node.internal_bitmap = '0;
      if (last) node.child_bitmap = '0;
    end
    bits = '0;
    bits[InternalBits-1:0] = node.internal_bitmap;
    if (last && !leaf) bits[InternalBits+:ChildBits] = node.child_bitmap;
    for (int unsigned len = 0; len < Stride; len++) begin
      int unsigned pos;
      pos = (1 << len) - 1 + (chunk >> (Stride - len));
      if (node.internal_bitmap[pos]) begin
        res.hit   = 1'b1;
        res.direct = 1'b0;
        res.len   = level * Stride + len - family_pad(family);
        best_bits = bits;
        best_base = node.result_base;
        best_pos  = pos;
      end
    end
    if (last && !leaf && node.child_bitmap[chunk]) begin
      res.hit   = 1'b1;
      res.direct = 1'b0;
      res.len   = family_width(family);
      best_bits = bits;
      best_base = node.result_base;
      best_pos  = InternalBits + chunk;
    end
    if (leaf || last || !node.child_bitmap[chunk]) return 1'b0;
    internal_bits = count_below(256'(node.child_bitmap), chunk);
    if (node.child_leaf) begin
      row  = (node.child_base + internal_bits) >> 1;
      half = (node.child_base + internal_bits) & 1;
      leaf = 1'b1;
    end else begin
      row  = (node.child_base >> 1) + internal_bits;
      half = 1'b0;
      leaf = 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void look_result(inout look_t res, bit [255:0] best_bits,
                                      int unsigned best_base, int unsigned best_pos);
    int unsigned                          entry;
    bit                [MntDataWidth-1:0] word;
    gbl_result_entry_t                    value;
    if (!res.hit || res.perr || res.direct) return;
    entry = best_base + count_below(best_bits, best_pos);
    word  = mem_read(TblRes, entry >> 1);
    if (^word[ResultWordWidth-1:0]) begin
      res.perr = 1'b1;
      return;
    end
    value   = gbl_result_entry_t'(word[(entry&1)*ResultEntryWidth+:ResultEntryWidth]);
    res.fwd = value.fwd;
  endfunction

  function automatic look_t look(int unsigned vrf, bit family, addr_t addr);
    look_t               res;
    int unsigned         row;
    bit                  half;
    bit                  leaf;
    bit          [255:0] best_bits;
    int unsigned         best_base;
    int unsigned         best_pos;
    res       = '{default: 0};
    row       = (family ? VrfCount : 0) + vrf;
    half      = 1'b0;
    leaf      = 1'b0;
    best_bits = '0;
    best_base = 0;
    best_pos  = 0;
    for (int unsigned level = 0; level < family_levels(family); level++) begin
      if (!look_level(family, addr, level, row, half, leaf, res, best_bits, best_base, best_pos))
        break;
    end
    if (res.perr) return res;
    look_result(res, best_bits, best_base, best_pos);
    return res;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int unsigned compares = 0;
  int unsigned perr_looks = 0;
  bit          allow_perr = 1'b0;

  function automatic void compare_look(int unsigned vrf, bit family, addr_t addr, look_t got);
    bit          hit;
    int unsigned len;
    gbl_fwd_t    fwd;
    ref_lpm(vrf, family, addr, issued_seq, hit, len, fwd);
    compares++;
    if (got.perr) begin
      perr_looks++;
      if (!allow_perr)
        $fatal(1, "vrf %0d family %0d addr %032h: lookup reads bad parity", vrf, family, addr);
      return;
    end
    if (got.hit != hit || (hit && (got.len != len || got.fwd != fwd))) begin
      $fatal(1, "vrf %0d family %0d %032h: got hit %0d len %0d fwd %05h, expected %0d %0d %05h",
             vrf, family, addr, got.hit, got.len, got.fwd, hit, len, fwd);
    end
  endfunction

  function automatic void compare_addr(int unsigned vrf, bit family, addr_t addr);
    compare_look(vrf, family, addr, look(vrf, family, addr));
  endfunction

  function automatic addr_t random_addr();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Addresses inside, beside and beyond one prefix
  function automatic void check_around(int unsigned vrf, bit family, int unsigned len, addr_t addr);
    addr_t       base;
    addr_t       noise;
    int unsigned width;
    addr_t       probes[$];
    width = family_width(family);
    base  = addr & prefix_mask(len);
    noise = random_addr() & ~prefix_mask(len);
    probes.push_back(base);
    probes.push_back(base | noise);
    probes.push_back(base | (~prefix_mask(len) & prefix_mask(width)));
    if (len > 0) begin
      addr_t flip;
      flip = base;
      flip[128-len] = !flip[128-len];
      probes.push_back(flip);
      probes.push_back(flip | noise);
    end
    probes.push_back(random_addr());

    // One call site, because the simulator copies the whole lookup model into
    // every call
    foreach (probes[idx]) compare_addr(vrf, family, probes[idx]);
  endfunction

  // Every route of a table, plus random addresses
  function automatic void check_all(int unsigned samples);
    route_key_t keys[$];
    foreach (routes[key]) keys.push_back(key);
    keys.shuffle();
    foreach (keys[idx]) begin
      if (idx >= samples) break;
      check_around(keys[idx][146:137], keys[idx][136], keys[idx][135:128], keys[idx][127:0]);
    end
  endfunction

  // Reachable blocks must be exactly the allocated ones, apart from leaked subtrees
  int unsigned reach[PoolCount][int unsigned];
  int unsigned leaked[PoolCount][int unsigned];
  int unsigned nodes_seen = 0;

  function automatic int unsigned order_of(int unsigned unit_count);
    int unsigned order;
    order = 0;
    while ((1 << order) < unit_count) order++;
    return order;
  endfunction

  function automatic void mark_block(int unsigned pool, int unsigned base, int unsigned unit_count,
                                     string what);
    int unsigned order;
    order = order_of(unit_count);
    if (base % (1 << order) != 0)
      $fatal(1, "%s: block %0d of pool %0d not aligned", what, base, pool);
    if (!allocated[pool].exists(base) || allocated[pool][base] != unit_count) begin
      $fatal(1, "%s: live block pool %0d base %0d of %0d units is not allocated", what, pool, base,
             unit_count);
    end
    if (reach[pool].exists(base))
      $fatal(1, "%s: block pool %0d base %0d reached twice", what, pool, base);
    reach[pool][base] = unit_count;
  endfunction

  int unsigned inline_leaves_seen = 0;

  // An inline prefix part holds up to three prefixes in ascending position,
  // each a prefix inside the node or a full-length one on the last level, with
  // bit 1 and every unused entry zero. A node whose last prefix was deleted
  // keeps an inline part that holds none.
  function automatic void check_inline(gbl_leaf_inline_t leaf, bit last, bit bad, string where);
    inline_leaves_seen++;
    if (bad) return;
    if (leaf.zero) $fatal(1, "%s: inline leaf with bit 1 set", where);
    if (leaf.count > InlineSlots) begin
      $fatal(1, "%s: inline leaf holds %0d prefixes", where, leaf.count);
    end
    for (int unsigned slot = 0; slot < InlineSlots; slot++) begin
      if (slot >= leaf.count) begin
        if (leaf.entry[slot] != '0) $fatal(1, "%s: unused inline entry %0d not zero", where, slot);
      end else begin
        if (leaf.entry[slot].pos >= (last ? InternalBits + ChildBits : InternalBits)) begin
          $fatal(1, "%s: inline position %0d", where, leaf.entry[slot].pos);
        end
        if (slot > 0 && leaf.entry[slot].pos <= leaf.entry[slot-1].pos) begin
          $fatal(1, "%s: inline positions out of order", where);
        end
      end
    end
  endfunction

  function automatic void walk_node(bit family, int unsigned level, int unsigned row, bit half,
                                    bit leaf, bit into_leak, string where);
    bit          [MntDataWidth-1:0] word;
    gbl_node_t                      node;
    int unsigned                    entries;
    int unsigned                    children;
    bit                             last;
    bit                             bad;
    word = mem_read(level, row);
    last = level == family_levels(family) - 1;
    nodes_seen++;
    if (leaf) begin
      bit [HalfWidth-1:0] half_word;
      half_word = half ? word[2*HalfWidth-1:HalfWidth] : word[HalfWidth-1:0];
      if (^half_word && !allow_perr) $fatal(1, "%s: leaf with bad parity", where);
      bad  = ^half_word;
      node = '0;
      {node.internal_bitmap, node.result_base} = half_word[LeafWidth-1:0];
    end else begin
      if (^word[RowWidth-1:0] && !allow_perr) $fatal(1, "%s: node with bad parity", where);
      bad  = ^word[RowWidth-1:0];
      node = gbl_node_t'(word[NodeWidth-1:0]);
    end
    children = (last || leaf) ? 0 : $countones(node.child_bitmap);
    if (children == 0 && node.child_base != 0) $fatal(1, "%s: child base without children", where);
    // The prefix part, inline or an array in the result memory
    if (half_inline({1'b0, node.internal_bitmap, node.result_base})) begin
      check_inline(inline_of({1'b0, node.internal_bitmap, node.result_base}), last, bad, where);
      if (last && node.child_bitmap != '0 && !bad) begin
        $fatal(1, "%s: last-level node with an inline part and a child bitmap", where);
      end
      entries = 0;
    end else begin
      entries = $countones(node.internal_bitmap) +
          ((last && !leaf) ? $countones(node.child_bitmap) : 0);
      if (node.result_base[0]) $fatal(1, "%s: odd result base %0d", where, node.result_base);
      if (entries == 0 && node.result_base != 0) begin
        $fatal(1, "%s: result base without results", where);
      end
    end
    if (entries != 0) begin
      if (into_leak) leaked[PoolResult][node.result_base>>1] = order_of((entries + 1) / 2);
      else mark_block(PoolResult, node.result_base >> 1, (entries + 1) / 2, where);
    end
    if (children != 0) begin
      int unsigned idx;
      if (into_leak) begin
        leaked[level][node.child_base] = order_of(children * (node.child_leaf ? 1 : 2));
      end else begin
        mark_block(level, node.child_base, children * (node.child_leaf ? 1 : 2), where);
      end
      if (!node.child_leaf && node.child_base[0]) $fatal(1, "%s: odd full-node array", where);
      idx = 0;
      for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
        if (node.child_bitmap[chunk]) begin
          if (node.child_leaf) begin
            walk_node(family, level + 1, (node.child_base + idx) >> 1, (node.child_base + idx) & 1,
                      1'b1, into_leak, $sformatf("%s/%0d", where, chunk));
          end else begin
            walk_node(family, level + 1, (node.child_base >> 1) + idx, 1'b0, 1'b0, into_leak,
                      $sformatf("%s/%0d", where, chunk));
          end
          idx++;
        end
      end
    end
  endfunction

  function automatic void check_structure();
    for (int pool = 0; pool < PoolCount; pool++) reach[pool].delete();
    nodes_seen = 0;
    inline_leaves_seen = 0;
    for (int unsigned family = 0; family < 2; family++) begin
      for (int unsigned vrf = 0; vrf < VrfCount; vrf++) begin
        walk_node(family, 0, family * VrfCount + vrf, 1'b0, 1'b0, 1'b0, $sformatf(
                  "vrf %0d family %0d", vrf, family));
      end
    end
    for (int pool = 0; pool < PoolCount; pool++) begin
      foreach (allocated[pool][base]) begin
        if (!reach[pool].exists(base) && !leaked[pool].exists(base)) begin
          $fatal(1, "pool %0d block %0d of %0d units is allocated but neither live nor leaked",
                 pool, base, allocated[pool][base]);
        end
      end
    end
  endfunction

  // Nothing left behind under a VRF's root entries: every node below a root
  // holds a prefix or a child, and every array of full nodes has a node with
  // a child (or, on the last level, a full-length prefix in its child
  // bitmap). Words with bad parity are left out.
  int unsigned tidy_faults = 0;

  function automatic void tidy_node(bit family, int unsigned level, int unsigned row, bit half,
                                    bit leaf, string where, output bit has_child);
    bit        [MntDataWidth-1:0] word;
    gbl_node_t                    node;
    bit                           bad;
    bit                           last;
    bit                           any_child;
    bit                           child_has;
    int unsigned                  entries;
    int unsigned                  idx;
    word = mem_read(level, row);
    last = level == family_levels(family) - 1;
    if (leaf) begin
      bit [HalfWidth-1:0] half_word;
      half_word = half ? word[2*HalfWidth-1:HalfWidth] : word[HalfWidth-1:0];
      bad  = ^half_word;
      node = '0;
      {node.internal_bitmap, node.result_base} = half_word[LeafWidth-1:0];
    end else begin
      bad  = ^word[RowWidth-1:0];
      node = gbl_node_t'(word[NodeWidth-1:0]);
    end
    has_child = bad || (!leaf && node.child_bitmap != '0);
    if (bad) return;
    if (half_inline({1'b0, node.internal_bitmap, node.result_base})) begin
      entries = inline_of({1'b0, node.internal_bitmap, node.result_base}).count;
    end else begin
      entries = $countones(node.internal_bitmap);
    end
    if (!leaf) entries += last ? $countones(node.child_bitmap) : 0;
    if (level != 0 && entries == 0 && (leaf || node.child_bitmap == '0)) begin
      tidy_faults++;
      $display("TIDY %s: empty %s on level %0d, row %0d half %0d", where,
               leaf ? "leaf" : "full node", level, row, half);
    end
    if (leaf || last || node.child_bitmap == '0) return;
    idx = 0;
    any_child = 1'b0;
    for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
      if (node.child_bitmap[chunk]) begin
        if (node.child_leaf) begin
          tidy_node(family, level + 1, (node.child_base + idx) >> 1, (node.child_base + idx) & 1,
                    1'b1, $sformatf("%s/%0d", where, chunk), child_has);
        end else begin
          tidy_node(family, level + 1, (node.child_base >> 1) + idx, 1'b0, 1'b0,
                    $sformatf("%s/%0d", where, chunk), child_has);
        end
        any_child |= child_has;
        idx++;
      end
    end
    if (!node.child_leaf && !any_child) begin
      tidy_faults++;
      $display("TIDY %s: array of %0d full nodes on level %0d with no child", where, idx,
               level + 1);
    end
  endfunction

  function automatic void check_tidy(int unsigned vrf, string what);
    bit unused_child;
    tidy_faults = 0;
    for (int unsigned family = 0; family < 2; family++) begin
      tidy_node(family, 0, family * VrfCount + vrf, 1'b0, 1'b0,
                $sformatf("%s: vrf %0d family %0d", what, vrf, family), unused_child);
    end
    if (tidy_faults != 0) $fatal(1, "%s: %0d empty nodes or childless full arrays", what,
                                 tidy_faults);
  endfunction

  // Units of each pool held by live blocks, leaked subtrees left out
  typedef int unsigned pool_units_t[PoolCount];

  function automatic pool_units_t usage();
    pool_units_t units;
    for (int pool = 0; pool < PoolCount; pool++) begin
      units[pool] = 0;
      foreach (allocated[pool][base]) begin
        if (!leaked[pool].exists(base)) units[pool] += held_units(allocated[pool][base]);
      end
    end
    return units;
  endfunction

  function automatic void expect_usage(pool_units_t prior, string what);
    pool_units_t now;
    now = usage();
    for (int pool = 0; pool < PoolCount; pool++) begin
      if (now[pool] != prior[pool]) begin
        $fatal(1, "%s: pool %0d holds %0d units, %0d before the adds", what, pool, now[pool],
               prior[pool]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  typedef struct {
    gbl_opcode_e     op;
    int unsigned     vrf;
    bit              family;
    int unsigned     len;
    addr_t           addr;
    gbl_fwd_t        fwd;
    gbl_status_e     expect_status;
    int unsigned     seq;
    int unsigned     start;
    longint unsigned admit_at;
    int unsigned     detached;
    int unsigned     leak;
    bit              removal;
  } cmd_t;

  cmd_t        pending              [$];
  int unsigned completions = 0;
  int unsigned fallbacks = 0;
  int unsigned cmd_cycles_total = 0;
  int unsigned leak_expect = 0;
  int unsigned cpl_percent = 100;
  bit          check_status = 1'b1;
  gbl_status_e last_status;
  bit          last_mark_valid;

  function automatic bit route_present(int unsigned vrf, bit family, int unsigned len, addr_t addr);
    return routes.exists(route_key(vrf, family, len, addr));
  endfunction

  // Expected status and reference update, applied in issue order
  function automatic gbl_status_e expect_cmd(ref cmd_t c);
    route_key_t key;
    bit         under;
    if (c.vrf >= VrfCount || c.len > family_width(c.family)) return StRange;
    if ((c.op == OpRouteAdd || c.op == OpRouteModify) && c.fwd.type_sel == FwdSpecial
        && c.fwd.index[14:8] != 0)
      return StRange;
    key = route_key(c.vrf, c.family, c.len, c.addr);
    case (c.op)
      OpRouteAdd: begin
        if (routes.exists(key)) return StExists;
        ref_set(key, 1'b1, c.fwd);
      end
      OpRouteDelete: begin
        if (!routes.exists(key)) return StNotFound;
        ref_set(key, 1'b0, '0);
      end
      OpRouteModify: begin
        if (!routes.exists(key)) return StNotFound;
        ref_set(key, 1'b1, c.fwd);
      end
      default: begin
        route_key_t doomed[$];
        foreach (routes[other]) begin
          if (other[146:137] == c.vrf && other[136] == c.family && other[135:128] >= c.len
              && ((other[127:0] ^ c.addr) & prefix_mask(
                  c.len
              )) == '0) begin
            doomed.push_back(other);
          end
        end
        // Nodes left empty, by deletes for want of a node block, are detached
        // like any other, so a prune that finds no route but detaches a child
        // completes ok
        if (doomed.size() == 0 && c.detached == 0) return StNotFound;
        foreach (doomed[idx]) ref_set(doomed[idx], 1'b0, '0);
      end
    endcase
    return StOk;
  endfunction

  function automatic gbl_eng_cmd_t pack_cmd(cmd_t c);
    gbl_eng_cmd_t packed_cmd;
    addr_t        wire_addr;
    addr_t        noise;
    packed_cmd = '0;
    noise = random_addr() & ~prefix_mask(c.len);
    wire_addr = (c.addr & prefix_mask(c.len)) | noise;
    if (!c.family) wire_addr = {noise[127:32], wire_addr[127:96]};
    packed_cmd.hdr.opcode = c.op;
    packed_cmd.hdr.tag = 8'(c.seq);
    packed_cmd.hdr.arg[RouteArgVrfLsb+:VrfWidth] = VrfWidth'(c.vrf);
    packed_cmd.hdr.arg[RouteArgFamilyBit] = c.family;
    packed_cmd.hdr.arg[RouteArgLenLsb+:8] = 8'(c.len);
    packed_cmd.payload[0] = wire_addr[127:64];
    packed_cmd.payload[1] = wire_addr[63:0];
    packed_cmd.payload[2] = {$urandom(), 14'($urandom()), 18'(c.fwd)};
    if ($urandom_range(1, 0)) packed_cmd.payload[2][63:18] = '0;
    return packed_cmd;
  endfunction

  // A prune's reclaim walk frees the subtrees under the children it detaches.
  // A word with bad parity or a free record is not trusted: the blocks named
  // under it stay allocated and count in the leak, in the units they hold,
  // and the word is reported. A free record names nothing.
  int unsigned detach_count = 0;
  int unsigned detach_words = 0;
  gbl_perr_t   perr_expect       [$];

  int unsigned leak_pool_units[PoolCount];

  function automatic void note_leak(int unsigned pool, int unsigned base, int unsigned unit_count);
    leaked[pool][base] = order_of(unit_count);
    leak_expect += held_units(unit_count);
    leak_pool_units[pool] += held_units(unit_count);
  endfunction

  function automatic void reclaim_node(bit family, int unsigned level, int unsigned row, bit half,
                                       bit leaf, bit under_bad);
    bit          [MntDataWidth-1:0] word;
    gbl_node_t                      node;
    bit                             last;
    bit                             bad;
    bit                             record;
    bit                             untrusted;
    int unsigned                    entries;
    int unsigned                    children;
    word = mem_read(level, row);
    last = level == family_levels(family) - 1;
    detach_words++;
    if (leaf) begin
      bit [HalfWidth-1:0] half_word;
      half_word = half ? word[2*HalfWidth-1:HalfWidth] : word[HalfWidth-1:0];
      bad  = ^half_word;
      node = '0;
      {node.internal_bitmap, node.result_base} = half_word[LeafWidth-1:0];
    end else begin
      bad  = ^word[RowWidth-1:0];
      node = gbl_node_t'(word[NodeWidth-1:0]);
    end
    record = &node.result_base;
    untrusted = under_bad || bad || record;
    if (bad || record) perr_expect.push_back('{1'b1, TblNode0 + TableIdWidth'(level), MntAddrWidth'(row)});
    if (record) return;
    entries = half_inline({1'b0, node.internal_bitmap, node.result_base}) ? 0 :
        $countones(node.internal_bitmap) + ((last && !leaf) ? $countones(node.child_bitmap) : 0);
    children = (last || leaf) ? 0 : $countones(node.child_bitmap);
    if (entries != 0 && untrusted) note_leak(PoolResult, node.result_base >> 1, (entries + 1) / 2);
    if (children != 0) begin
      int unsigned idx;
      if (untrusted) note_leak(level, node.child_base, children * (node.child_leaf ? 1 : 2));
      idx = 0;
      for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
        if (node.child_bitmap[chunk]) begin
          if (node.child_leaf) begin
            reclaim_node(family, level + 1, (node.child_base + idx) >> 1,
                         (node.child_base + idx) & 1, 1'b1, untrusted);
          end else begin
            reclaim_node(family, level + 1, (node.child_base >> 1) + idx, 1'b0, 1'b0, untrusted);
          end
          idx++;
        end
      end
    end
  endfunction

  function automatic void note_prune_detach(cmd_t c);
    int unsigned key_len;
    int unsigned target;
    int unsigned inner;
    int unsigned at;
    int unsigned row;
    bit          half;
    bit          leaf;
    int unsigned levels;
    levels  = family_levels(c.family);
    key_len = c.len + family_pad(c.family);
    if (key_len == levels * Stride) return;
    target = key_len / Stride;
    inner  = key_len % Stride;
    at     = (inner == 0 && target > 0) ? target - 1 : target;
    if (inner == 0 && target > 0) inner = Stride;
    row  = (c.family ? VrfCount : 0) + c.vrf;
    half = 1'b0;
    leaf = 1'b0;
    for (int unsigned level = 0; level <= at; level++) begin
      bit [MntDataWidth-1:0] word;
      gbl_node_t node;
      int unsigned chunk;
      int unsigned idx;
      if (leaf) return;
      word  = mem_read(level, row);
      node  = gbl_node_t'(word[NodeWidth-1:0]);
      chunk = key_chunk(c.family, c.addr, level);
      if (level == at) begin
        if (level == levels - 1) return;
        idx = 0;
        for (int unsigned child = 0; child < ChildBits; child++) begin
          if (node.child_bitmap[child]) begin
            if (((child ^ chunk) >> (Stride - inner)) == 0) begin
              detach_count++;
              if (node.child_leaf) begin
                reclaim_node(c.family, level + 1, (node.child_base + idx) >> 1,
                             (node.child_base + idx) & 1, 1'b1, 1'b0);
              end else begin
                reclaim_node(c.family, level + 1, (node.child_base >> 1) + idx, 1'b0, 1'b0, 1'b0);
              end
            end
            idx++;
          end
        end
        return;
      end
      if (level == levels - 1 || !node.child_bitmap[chunk]) return;
      idx = count_below(256'(node.child_bitmap), chunk);
      if (node.child_leaf) begin
        half = (node.child_base + idx) & 1;
        row  = (node.child_base + idx) >> 1;
        leaf = 1'b1;
      end else begin
        row = (node.child_base >> 1) + idx;
      end
    end
  endfunction

  // Whether a delete or prune leaves its node with no prefix and no child, so
  // that the node is removed, read from the tables as they stand. The root
  // entry is never removed.
  function automatic bit empties_node(cmd_t c);
    int unsigned levels;
    int unsigned key_len;
    int unsigned target;
    int unsigned inner;
    int unsigned at;
    int unsigned row;
    int unsigned chunk;
    bit          half;
    bit          leaf;
    bit          last;
    bit          [MntDataWidth-1:0] word;
    gbl_node_t   node;
    bit          [255:0] entries;
    bit          [255:0] covered;
    bit          [ChildBits-1:0] children;
    bit          [ChildBits-1:0] covered_children;
    levels  = family_levels(c.family);
    key_len = c.len + family_pad(c.family);
    if (key_len == levels * Stride) begin
      target = levels - 1;
      inner  = Stride;
    end else begin
      target = key_len / Stride;
      inner  = key_len % Stride;
    end
    at = target;
    if (c.op == OpRoutePrune && inner == 0 && target > 0) begin
      at    = target - 1;
      inner = Stride;
    end
    if (at == 0 || !locate(c.vrf, c.family, c.addr, at, row, half, leaf)) return 1'b0;
    last  = at == levels - 1;
    chunk = key_chunk(c.family, c.addr, at);
    word  = mem_read(at, row);
    if (leaf) begin
      bit [HalfWidth-1:0] half_word;
      half_word = half ? word[2*HalfWidth-1:HalfWidth] : word[HalfWidth-1:0];
      node = '0;
      {node.internal_bitmap, node.result_base} = half_word[LeafWidth-1:0];
    end else begin
      node = gbl_node_t'(word[NodeWidth-1:0]);
    end
    entries  = '0;
    children = (last || leaf) ? '0 : node.child_bitmap;
    if (half_inline({1'b0, node.internal_bitmap, node.result_base})) begin
      gbl_leaf_inline_t part;
      part = inline_of({1'b0, node.internal_bitmap, node.result_base});
      for (int unsigned slot = 0; slot < InlineSlots && slot < part.count; slot++) begin
        entries[part.entry[slot].pos] = 1'b1;
      end
    end else begin
      entries[InternalBits-1:0] = node.internal_bitmap;
      if (last && !leaf) entries[InternalBits+:ChildBits] = node.child_bitmap;
    end
    covered = '0;
    covered_children = '0;
    if (c.op == OpRoutePrune) begin
      for (int unsigned len = inner; len < Stride; len++) begin
        for (int unsigned value = 0; value < (1 << len); value++) begin
          if ((value >> (len - inner)) == (chunk >> (Stride - inner))) begin
            covered[(1 << len) - 1 + value] = 1'b1;
          end
        end
      end
      for (int unsigned child = 0; child < ChildBits; child++) begin
        if ((child >> (Stride - inner)) == (chunk >> (Stride - inner))) begin
          covered_children[child] = !last;
          if (last) covered[InternalBits+child] = 1'b1;
        end
      end
    end else if (key_len == levels * Stride) begin
      covered[InternalBits+chunk] = 1'b1;
    end else begin
      covered[(1 << inner) - 1 + (chunk >> (Stride - inner))] = 1'b1;
    end
    if ((entries & covered) == '0 && (children & covered_children) == '0) return 1'b0;
    return (entries & ~covered) == '0 && (children & ~covered_children) == '0;
  endfunction

  // Whether a prune covers a whole node whose word is good. Such a prune
  // ends at the parent, and when the copy of the parent's array is refused
  // its block the node is emptied in place instead.
  function automatic bit prunes_whole_node(cmd_t c);
    int unsigned           key_len;
    int unsigned           target;
    int unsigned           row;
    bit                    half;
    bit                    leaf;
    bit                    bad;
    bit [MntDataWidth-1:0] word;
    gbl_node_t             node;
    if (c.op != OpRoutePrune || c.vrf >= VrfCount || c.len > family_width(c.family)) return 1'b0;
    key_len = c.len + family_pad(c.family);
    target  = key_len / Stride;
    if (key_len % Stride != 0 || target == 0 || target >= family_levels(c.family)) return 1'b0;
    if (!locate(c.vrf, c.family, c.addr, target, row, half, leaf)) return 1'b0;
    word = mem_read(target, row);
    if (leaf) begin
      bit [HalfWidth-1:0] half_word;
      half_word = half ? word[2*HalfWidth-1:HalfWidth] : word[HalfWidth-1:0];
      bad  = ^half_word;
      node = '0;
      {node.internal_bitmap, node.result_base} = half_word[LeafWidth-1:0];
    end else begin
      bad  = ^word[RowWidth-1:0];
      node = gbl_node_t'(word[NodeWidth-1:0]);
    end
    return !bad && !(&node.result_base);
  endfunction

  cmd_t cmd_queue[$];

  // Reference update and expected status in issue order; the driver sends it
  function automatic void issue(cmd_t c);
    c.seq      = issued_seq;
    c.leak     = leak_expect;
    c.detached = detach_count;
    if (c.op == OpRoutePrune) note_prune_detach(c);
    c.removal  = (c.op == OpRouteDelete || c.op == OpRoutePrune)
        && (empties_node(c) || prunes_whole_node(c));
    c.leak     = leak_expect - c.leak;
    c.detached = detach_count - c.detached;
    c.expect_status = expect_cmd(c);
    issued_seq++;
    c.start = cycle;
    c.admit_at = admit_total;
    pending.push_back(c);
    cmd_queue.push_back(c);
  endfunction


  // ---------------------------------------------------------------------------
  // Model calls from the tests run here, so that the simulator builds them once
  // ---------------------------------------------------------------------------

  typedef enum int {
    SrvIssue,
    SrvAround,
    SrvAll,
    SrvStructure
  } srv_e;

  srv_e        srv_kind;
  cmd_t        srv_cmd;
  addr_t       srv_addr;
  int unsigned srv_count;
  bit          srv_busy = 1'b0;

  always @(posedge clk) begin
    if (srv_busy) begin
      case (srv_kind)
        SrvIssue: issue(srv_cmd);
        SrvAround: check_around(srv_cmd.vrf, srv_cmd.family, srv_cmd.len, srv_addr);
        SrvAll: check_all(srv_count);
        default: check_structure();
      endcase
      srv_busy = 1'b0;
    end
  end

  task automatic serve(srv_e kind, cmd_t c, addr_t addr, int unsigned count);
    srv_kind  = kind;
    srv_cmd   = c;
    srv_addr  = addr;
    srv_count = count;
    srv_busy  = 1'b1;
    while (srv_busy) @(posedge clk);
  endtask

  task automatic model_issue(cmd_t c);
    serve(SrvIssue, c, '0, 0);
  endtask

  task automatic model_around(int unsigned vrf, bit family, int unsigned len, addr_t addr);
    cmd_t c;
    c.vrf    = vrf;
    c.family = family;
    c.len    = len;
    serve(SrvAround, c, addr, 0);
  endtask

  task automatic model_all(int unsigned count);
    cmd_t c;
    serve(SrvAll, c, '0, count);
  endtask

  task automatic model_structure();
    cmd_t c;
    serve(SrvStructure, c, '0, 0);
  endtask

  task automatic execute_send(cmd_t c);
    model_issue(c);
    while (cmd_queue.size() > 1) @(posedge clk);
  endtask

  // A test sets this to hold its next command back until a copier takes a
  // scan job, so that the command arrives during the scan
  bit cmd_hold_for_scan = 1'b0;

  initial begin
    forever begin
      @(posedge clk);
      if (cmd_valid && cmd_ready) begin
        cmd_valid <= 1'b0;
        void'(cmd_queue.pop_front());
      end else if (!cmd_valid && cmd_queue.size() != 0 && rst_n && !cmd_hold_for_scan) begin
        cmd_valid <= 1'b1;
        cmd       <= pack_cmd(cmd_queue[0]);
      end
    end
  end

  int unsigned refusals_seen = 0;
  int unsigned node_refusals_seen = 0;

  // Takes back the reference changes of the last command issued
  function automatic void ref_undo(int unsigned seq);
    foreach (undo_log[key]) begin
      int unsigned last;
      last = undo_log[key].size() - 1;
      if (undo_log[key].size() != 0 && undo_log[key][last].seq == seq) begin
        if (undo_log[key][last].present) routes[key] = undo_log[key][last].fwd;
        else if (routes.exists(key)) routes.delete(key);
        void'(undo_log[key].pop_back());
      end
    end
  endfunction

  // The mark of a command that commits is the admission count at its commit,
  // which lies between the command's issue and now. It must be valid until
  // retirements reach it and dropped after, with one clock of lag either way.
  function automatic void check_mark(cmd_t c, logic mark_valid, logic [DrainCountWidth-1:0] mark);
    longint unsigned mark_total;
    mark_total = admit_total - longint'(DrainCountWidth'(admit_count - mark));
    if (admit_total - c.admit_at >= (64'd1 << DrainCountWidth)) return;
    if (mark_total < c.admit_at) begin
      $fatal(1, "cycle %0d: command %0d mark %0d lies before the command was issued", cycle, c.seq,
             mark);
    end
    if (mark_valid !== 1'b0 && retire_total > mark_total + 1) begin
      $fatal(1, "cycle %0d: command %0d mark %0d is still valid %0d retirements after it passed",
             cycle, c.seq, mark, retire_total - mark_total);
    end
    if (mark_valid !== 1'b1 && retire_total + 1 < mark_total) begin
      $fatal(1, "cycle %0d: command %0d mark %0d dropped %0d retirements before it passed", cycle,
             c.seq, mark, mark_total - retire_total);
    end
  endfunction

  // Completions, in command order
  always @(posedge clk) begin
    if (rst_n && cpl_valid && cpl_ready) begin
      cmd_t c;
      if (pending.size() == 0) $fatal(1, "cycle %0d: completion without a command", cycle);
      c = pending.pop_front();
      completions++;
      done_seq = c.seq + 1;
      cmd_cycles_total += cycle - c.start;
      last_status = cpl.status;
      last_mark_valid = cpl.mark_valid;
      // A command whose allocation the allocator refused must fail with no
      // space and change nothing, so the reference forgets it. A delete or
      // prune refused a node block empties its node in place instead.
      if (refusals != refusals_seen) begin
        bit fallback;
        fallback = c.removal && refusals - refusals_seen == node_refusals - node_refusals_seen;
        refusals_seen = refusals;
        node_refusals_seen = node_refusals;
        if (fallback) fallbacks++;
        if (c.expect_status == StOk && !fallback) begin
          if (pending.size() != 0) begin
            $fatal(1, "cycle %0d: command %0d ran out of space with later commands issued", cycle,
                   c.seq);
          end
          c.expect_status = StNoSpace;
          ref_undo(c.seq);
          leak_expect -= c.leak;
        end
      end
      if (check_status && cpl.status != c.expect_status) begin
        $fatal(
            1,
            "cycle %0d: command %0d (op %s vrf %0d family %0d /%0d %032h) status %s, expected %s",
            cycle, c.seq, c.op.name(), c.vrf, c.family, c.len, c.addr, cpl.status.name(),
            c.expect_status.name());
      end
      if (cpl.mark_valid !== 1'b0 && cpl.status != StOk) begin
        $fatal(1, "cycle %0d: command %0d mark_valid %b with status %s", cycle, c.seq,
               cpl.mark_valid, cpl.status.name());
      end
      if (cpl.status == StOk) check_mark(c, cpl.mark_valid, cpl.mark);
    end
    cpl_ready <= $urandom_range(99, 0) < cpl_percent;
  end

  // A prune's reclaim walk runs after its completion, and the back end is
  // idle only once it is done
  task automatic execute_wait_idle();
    int unsigned limit;
    limit = cycle + 200000;
    while (pending.size() != 0 || u_dut.u_reclaim.busy_o) begin
      @(posedge clk);
      if (cycle > limit)
        $fatal(1, "cycle %0d: %0d commands never completed", cycle, pending.size());
    end
    @(posedge clk);
  endtask

  function automatic cmd_t make_cmd(gbl_opcode_e op, int unsigned vrf, bit family, int unsigned len,
                                    addr_t addr, gbl_fwd_t fwd);
    cmd_t c;
    c.op = op;
    c.vrf = vrf;
    c.family = family;
    c.len = len;
    c.addr = addr & prefix_mask(len);
    c.fwd = fwd;
    return c;
  endfunction

  task automatic execute_run(gbl_opcode_e op, int unsigned vrf, bit family, int unsigned len,
                             addr_t addr, gbl_fwd_t fwd);
    model_issue(make_cmd(op, vrf, family, len, addr, fwd));
    execute_wait_idle();
    model_around(vrf, family, len, addr);
  endtask

  function automatic gbl_fwd_t random_fwd();
    gbl_fwd_t fwd;
    fwd = gbl_fwd_t'($urandom());
    if (fwd.type_sel == FwdSpecial) fwd.index[14:8] = '0;
    return fwd;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookups across commits: one word per level at the clocks a lookup reads
  // ---------------------------------------------------------------------------

  int unsigned walkers = 0;
  int unsigned walker_checks = 0;
  bit          walkers_on = 1'b0;
  int unsigned walker_vrf = 0;
  bit          walker_family = 1'b0;

  task automatic walker(int unsigned vrf, bit family, addr_t addr);
    look_t               res;
    int unsigned         row;
    bit                  half;
    bit                  leaf;
    bit          [255:0] best_bits;
    int unsigned         best_base;
    int unsigned         best_pos;
    int unsigned         first;
    int unsigned         last;
    bit                  matched;
    first = done_seq;
    res = '{default: 0};
    row = (family ? VrfCount : 0) + vrf;
    half = 1'b0;
    leaf = 1'b0;
    best_bits = '0;
    best_base = 0;
    best_pos = 0;
    for (int unsigned level = 0; level < Levels; level++) begin
      if (level < family_levels(family) && !res.perr) begin
        if (!look_level(
                family, addr, level, row, half, leaf, res, best_bits, best_base, best_pos
            )) begin
          level = family_levels(family);
        end
      end
      repeat (LevelClocks) @(posedge clk);
    end
    repeat (2) @(posedge clk);
    look_result(res, best_bits, best_base, best_pos);
    last = issued_seq;
    if (res.perr) return;
    matched = 1'b0;
    for (int unsigned seq = first; seq <= last && !matched; seq++) begin
      bit          hit;
      int unsigned len;
      gbl_fwd_t    fwd;
      ref_lpm(vrf, family, addr, seq, hit, len, fwd);
      if (hit == res.hit && (!hit || (len == res.len && fwd == res.fwd))) matched = 1'b1;
    end
    walker_checks++;
    if (!matched) begin
      $fatal(1, "cycle %0d: vrf %0d %032h across commands %0d..%0d: hit %0d len %0d fwd %05h",
             cycle, vrf, addr, first, last, res.hit, res.len, res.fwd);
    end
  endtask

  addr_t walker_addrs[$];

  initial begin
    forever begin
      @(posedge clk);
      if (walkers_on && rst_n && walker_addrs.size() != 0 && cycle % 3 == 0) begin
        addr_t addr;
        addr = walker_addrs[$urandom_range(walker_addrs.size()-1, 0)];
        if ($urandom_range(1, 0)) addr = addr ^ (random_addr() >> $urandom_range(64, 8));
        walkers++;
        fork
          walker(walker_vrf, walker_family, addr);
        join_none
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Overlap of the next walk with the back end, read from the engine's nets
  // ---------------------------------------------------------------------------

  int unsigned walk_reads = 0;
  int unsigned walk_reads_held = 0;
  int unsigned walk_reads_copying = 0;
  int unsigned walks_ready_held = 0;
  int unsigned walk_repeats = 0;
  int unsigned walk_bad_reads = 0;
  int unsigned node_allocs = 0;
  int unsigned reconversions = 0;
  int unsigned walks_rewritten = 0;
  int unsigned commits_seen = 0;
  int unsigned commits_mid_walk = 0;
  int unsigned commits_on_request = 0;
  bit          back_held = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      back_held = 1'b0;
    end else begin
      if ((u_dut.walk_req & u_dut.walk_gnt) != '0) begin
        walk_reads++;
        if (back_held) walk_reads_held++;
        if (u_dut.node_busy != '0 || u_dut.result_busy) walk_reads_copying++;
      end
      if (back_held && u_dut.walk_ready && !u_dut.u_walk.stale_q
          && u_dut.u_walk.state_q == u_dut.u_walk.WalkReady
          && $past(
              u_dut.u_walk.state_q
          ) != u_dut.u_walk.WalkReady) begin
        walks_ready_held++;
      end
      if (u_dut.u_walk.stale_q && !$past(u_dut.u_walk.stale_q)) walk_repeats++;
      if (alloc_valid && alloc_ready && alloc_req.pool != PoolIdWidth'(PoolResult)) node_allocs++;
      if (u_dut.u_walk.state_q == u_dut.u_walk.WalkStep && u_dut.u_walk.step_bad_q) begin
        walk_bad_reads++;
      end
      // The checker's record of rows rewritten after the current walk read them
      if (u_dut.u_route_engine_chk.read_dirty_q != '0 && $past(
              u_dut.u_route_engine_chk.read_dirty_q
          ) == '0 && u_dut.u_walk.state_q != u_dut.u_walk.WalkIdle) begin
        walks_rewritten++;
      end
      if (u_dut.reconvert_commit_valid) reconversions++;
      if (u_dut.commit_valid) begin
        commits_seen++;
        if (u_dut.u_walk.state_q != u_dut.u_walk.WalkIdle
            && u_dut.u_walk.state_q != u_dut.u_walk.WalkReady) begin
          commits_mid_walk++;
        end
        if (u_dut.walk_req[u_dut.commit_level[$clog2(
                Levels
            )-1:0]] && u_dut.walk_row == u_dut.commit_row) begin
          commits_on_request++;
        end
      end
      // The back end holds a command from taking its walk to its completion
      if (u_dut.walk_take) back_held = 1'b1;
      else if (cpl_valid && cpl_ready) back_held = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Scan jobs of the copiers, checked against the memory image
  // ---------------------------------------------------------------------------

  // Every node that a scan streams must be the word of the memory image at
  // the row, or the half row of a leaf, of its place in the old array, in
  // child-bit order, and the scan must stream every old node that its job
  // names and read no line outside its old array. Each finished scan is
  // logged for the tests.
  typedef struct {
    int unsigned level;
    int unsigned nodes;
    int unsigned first_row;
    int unsigned last_row;
    int unsigned line_reads;
    int unsigned walk_reads;
    int unsigned cmd_waits;
  } scan_record_t;

  typedef struct {
    int unsigned pos;
    int unsigned index;
  } scan_node_t;

  bit           scan_on = 1'b0;
  bit           scan_first = 1'b0;
  int unsigned  scan_base;
  bit           scan_leaf;
  scan_node_t   scan_want  [$];
  scan_record_t scan_now;
  scan_record_t scan_log   [$];
  int unsigned  scan_jobs = 0;

  function automatic bit [RowWidth-1:0] scan_expect(int unsigned index);
    bit          [RowWidth-1:0] row;
    int unsigned                half_addr;
    if (scan_leaf) begin
      half_addr = scan_base + index;
      row = RowWidth'(mem_read(scan_now.level, half_addr / 2));
      if (half_addr % 2 == 1) return RowWidth'(row[2*HalfWidth-1:HalfWidth]);
      return RowWidth'(row[HalfWidth-1:0]);
    end
    return RowWidth'(mem_read(scan_now.level, scan_base / 2 + index));
  endfunction

  function automatic void scan_take(int unsigned level, gbl_route_pkg::gbl_route_node_job_t job);
    int unsigned index;
    int unsigned count;
    if (scan_on) $fatal(1, "cycle %0d: a scan job on level %0d while another runs", cycle, level);
    scan_on    = 1'b1;
    scan_first = 1'b1;
    scan_jobs++;
    scan_base  = job.old_base;
    scan_leaf  = job.old_leaf;
    scan_want.delete();
    index = 0;
    for (int unsigned pos = 0; pos < ChildBits; pos++) begin
      if (job.old_bits[pos]) begin
        if (job.new_bits[pos]) scan_want.push_back('{pos: pos, index: index});
        index++;
      end
    end
    count = index;
    scan_now = '{level: level, nodes: 0, first_row: 0, last_row: 0, line_reads: 0,
                 walk_reads: 0, cmd_waits: 0};
    if (count != 0) begin
      scan_now.first_row = scan_base / 2;
      scan_now.last_row  = scan_leaf ? (scan_base + count - 1) / 2 : scan_base / 2 + count - 1;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_on = 1'b0;
      scan_want.delete();
    end else begin
      if (scan_on) begin
        int unsigned level;
        level = scan_now.level;
        if (u_dut.scan_valid[level]) begin
          bit [RowWidth-1:0] want;
          if (scan_want.size() == 0) begin
            $fatal(1, "cycle %0d: level %0d scan streamed position %0d past its last node", cycle,
                   level, u_dut.scan_pos[level]);
          end
          want = scan_expect(scan_want[0].index);
          if (32'(u_dut.scan_pos[level]) != scan_want[0].pos
              || u_dut.scan_word[level] != want) begin
            $fatal(1, "cycle %0d: level %0d scan streamed position %0d word %h, expected %0d %h",
                   cycle, level, u_dut.scan_pos[level], u_dut.scan_word[level], scan_want[0].pos,
                   want);
          end
          void'(scan_want.pop_front());
          scan_now.nodes++;
        end
        if (eng_req[level].valid && eng_gnt[level] && !eng_req[level].we
            && eng_req[level].lanes != '0) begin
          if (eng_req[level].addr / NodeLanes < scan_now.first_row / NodeLanes
              || eng_req[level].addr / NodeLanes > scan_now.last_row / NodeLanes) begin
            $fatal(1, "cycle %0d: level %0d scan read line %0d outside rows %0d to %0d", cycle,
                   level, eng_req[level].addr / NodeLanes, scan_now.first_row,
                   scan_now.last_row);
          end
          scan_now.line_reads++;
        end
        if ((u_dut.walk_req & u_dut.walk_gnt) != '0) scan_now.walk_reads++;
        if (cmd_valid && !cmd_ready) scan_now.cmd_waits++;
        if (!scan_first && !u_dut.node_busy[level]) begin
          if (scan_want.size() != 0) begin
            $fatal(1, "cycle %0d: level %0d scan ended with %0d nodes not streamed", cycle, level,
                   scan_want.size());
          end
          if (scan_now.line_reads > scan_now.last_row / NodeLanes - scan_now.first_row / NodeLanes
              + 1) begin
            $fatal(1, "cycle %0d: level %0d scan of rows %0d to %0d read %0d lines", cycle, level,
                   scan_now.first_row, scan_now.last_row, scan_now.line_reads);
          end
          scan_log.push_back(scan_now);
          scan_on = 1'b0;
        end
        scan_first = 1'b0;
      end
      for (int unsigned level = 1; level < Levels; level++) begin
        if (u_dut.node_job_valid[level] && !u_dut.node_busy[level] && u_dut.node_job[level].scan)
        begin
          scan_take(level, u_dut.node_job[level]);
          cmd_hold_for_scan = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Parity reports and pokes
  // ---------------------------------------------------------------------------

  gbl_perr_t perr_seen[$];

  always @(posedge clk) begin
    if (rst_n && perr.valid) perr_seen.push_back(perr);
  end

  task automatic execute_poke(int unsigned tbl, int unsigned addr, bit [MntDataWidth-1:0] data);
    init_req[tbl].valid <= 1'b1;
    init_req[tbl].we    <= 1'b1;
    init_req[tbl].addr  <= MntAddrWidth'(addr);
    init_req[tbl].wdata <= data;
    do @(posedge clk); while (!init_gnt[tbl]);
    init_req[tbl] <= '0;
    @(posedge clk);
  endtask

  // Location of the node that holds a prefix, or 0 if the path ends first
  function automatic bit locate(int unsigned vrf, bit family, addr_t addr, int unsigned level_want,
                                output int unsigned row, output bit half, output bit leaf);
    row  = (family ? VrfCount : 0) + vrf;
    half = 1'b0;
    leaf = 1'b0;
    for (int unsigned level = 0; level < level_want; level++) begin
      bit [MntDataWidth-1:0] word;
      gbl_node_t node;
      int unsigned chunk;
      int unsigned idx;
      if (leaf) return 1'b0;
      word  = mem_read(level, row);
      node  = gbl_node_t'(word[NodeWidth-1:0]);
      chunk = key_chunk(family, addr, level);
      if (!node.child_bitmap[chunk]) return 1'b0;
      idx = count_below(256'(node.child_bitmap), chunk);
      if (node.child_leaf) begin
        half = (node.child_base + idx) & 1;
        row  = (node.child_base + idx) >> 1;
        leaf = 1'b1;
      end else begin
        row = (node.child_base >> 1) + idx;
      end
    end
    return 1'b1;
  endfunction

  // Flips the parity of a node or leaf in place
  task automatic execute_corrupt(int unsigned level, int unsigned row, bit half, bit leaf);
    bit [MntDataWidth-1:0] word;
    word = mem_read(level, row);
    if (leaf) word[(half+1)*HalfWidth-1] = !word[(half+1)*HalfWidth-1];
    else word[RowWidth-1] = !word[RowWidth-1];
    execute_poke(level, row, word);
  endtask

  function automatic int unsigned level_of(bit family, int unsigned len);
    int unsigned key_len;
    key_len = len + family_pad(family);
    if (key_len == family_levels(family) * Stride) return family_levels(family) - 1;
    return key_len / Stride;
  endfunction

  // ---------------------------------------------------------------------------
  // Request server
  // ---------------------------------------------------------------------------

  // The simulator inlines every task into the process that calls it, so the
  // commands, checks and model steps that tests call many times run in this
  // one process. A test hands one over and waits for it to finish. The hand-over
  // takes no time, so every command and check keeps its clock.
  typedef enum int unsigned {
    ReqRun,
    ReqSend,
    ReqIssue,
    ReqWaitIdle,
    ReqAround,
    ReqAll,
    ReqStructure,
    ReqAddrCheck,
    ReqLook,
    ReqLocate,
    ReqForm,
    ReqPoke,
    ReqCorrupt,
    ReqTidy,
    ReqRandom
  } request_e;

  request_e                       req_kind;
  cmd_t                           req_cmd;
  addr_t                          req_addr;
  int unsigned                    req_arg            [3];
  bit          [MntDataWidth-1:0] req_data;
  string                          req_text;
  look_t                          req_look;
  bit                             req_found;
  bit                             req_half;
  bit                             req_leaf;
  int unsigned                    req_row;
  string                          req_state;
  bit                             req_pending = 1'b0;

  task automatic request(request_e kind);
    req_kind    = kind;
    req_pending = 1'b1;
    wait (!req_pending);
  endtask

  initial begin
    process server;
    server = process::self();
    forever begin
      wait (req_pending);
      case (req_kind)
        ReqRun: begin
          execute_run(req_cmd.op, req_cmd.vrf, req_cmd.family, req_cmd.len, req_addr, req_cmd.fwd);
        end
        ReqSend: execute_send(req_cmd);
        ReqIssue: model_issue(req_cmd);
        ReqWaitIdle: execute_wait_idle();
        ReqAround: model_around(req_cmd.vrf, req_cmd.family, req_cmd.len, req_addr);
        ReqAll: model_all(req_arg[0]);
        ReqStructure: model_structure();
        ReqLook, ReqAddrCheck: begin
          req_look = look(req_cmd.vrf, req_cmd.family, req_addr);
          if (req_kind == ReqAddrCheck)
            compare_look(req_cmd.vrf, req_cmd.family, req_addr, req_look);
        end
        ReqLocate, ReqForm: begin
          req_found = locate(req_cmd.vrf, req_cmd.family, req_addr, req_arg[0], req_row, req_half,
                             req_leaf);
          if (req_kind == ReqForm)
            check_form(req_found, req_leaf, req_arg[0], req_arg[1] != 0, req_text);
        end
        ReqPoke: execute_poke(req_arg[0], req_arg[1], req_data);
        ReqCorrupt: execute_corrupt(req_arg[0], req_arg[1], req_arg[2][0], req_arg[2][1]);
        ReqTidy: check_tidy(req_cmd.vrf, req_text);
        default: begin
          server.set_randstate(req_state);
          execute_random(req_arg[0], req_arg[1], req_arg[2] != 0);
          req_state = server.get_randstate();
        end
      endcase
      req_pending = 1'b0;
    end
  end

  task automatic run(gbl_opcode_e op, int unsigned vrf, bit family, int unsigned len, addr_t addr,
                     gbl_fwd_t fwd = '0);
    req_cmd.op     = op;
    req_cmd.vrf    = vrf;
    req_cmd.family = family;
    req_cmd.len    = len;
    req_cmd.fwd    = fwd;
    req_addr       = addr;
    request(ReqRun);
  endtask

  task automatic send(cmd_t c);
    req_cmd = c;
    request(ReqSend);
  endtask

  task automatic srv_issue(cmd_t c);
    req_cmd = c;
    request(ReqIssue);
  endtask

  task automatic wait_idle();
    request(ReqWaitIdle);
  endtask

  task automatic chk_around(int unsigned vrf, bit family, int unsigned len, addr_t addr);
    req_cmd.vrf    = vrf;
    req_cmd.family = family;
    req_cmd.len    = len;
    req_addr       = addr;
    request(ReqAround);
  endtask

  task automatic chk_all(int unsigned count);
    req_arg[0] = count;
    request(ReqAll);
  endtask

  task automatic chk_structure();
    request(ReqStructure);
  endtask

  task automatic check_addr(int unsigned vrf, bit family, addr_t addr);
    req_cmd.vrf    = vrf;
    req_cmd.family = family;
    req_addr       = addr;
    request(ReqAddrCheck);
  endtask

  task automatic lookup(int unsigned vrf, bit family, addr_t addr, output look_t res);
    req_cmd.vrf    = vrf;
    req_cmd.family = family;
    req_addr       = addr;
    request(ReqLook);
    res = req_look;
  endtask

  task automatic find_node(int unsigned vrf, bit family, addr_t addr, int unsigned level,
                           output bit found, output int unsigned row, output bit half,
                           output bit leaf);
    req_cmd.vrf    = vrf;
    req_cmd.family = family;
    req_addr       = addr;
    req_arg[0]     = level;
    request(ReqLocate);
    found = req_found;
    row   = req_row;
    half  = req_half;
    leaf  = req_leaf;
  endtask

  task automatic expect_form(int unsigned vrf, bit family, addr_t addr, int unsigned level,
                             bit leaf_want, string what);
    req_cmd.vrf    = vrf;
    req_cmd.family = family;
    req_addr       = addr;
    req_arg[0]     = level;
    req_arg[1]     = leaf_want;
    req_text       = what;
    request(ReqForm);
  endtask

  task automatic poke(int unsigned tbl, int unsigned addr, bit [MntDataWidth-1:0] data);
    req_arg[0] = tbl;
    req_arg[1] = addr;
    req_data   = data;
    request(ReqPoke);
  endtask

  task automatic corrupt(int unsigned level, int unsigned row, bit half, bit leaf);
    req_arg = '{level, row, {leaf, half}};
    request(ReqCorrupt);
  endtask

  task automatic chk_tidy(int unsigned vrf, string what);
    req_cmd.vrf = vrf;
    req_text    = what;
    request(ReqTidy);
  endtask

  // Every process draws from its own generator. The random mix is the one
  // request that draws random numbers in the server, and it draws them from
  // the caller's generator, which it hands back after.
  task automatic random_commands(int unsigned count, int unsigned vrfs, bit measure);
    process caller;
    caller    = process::self();
    req_arg   = '{count, vrfs, measure};
    req_state = caller.get_randstate();
    request(ReqRandom);
    caller.set_randstate(req_state);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  function automatic addr_t family_addr(bit family, addr_t addr);
    return addr & prefix_mask(family_width(family));
  endfunction

  task automatic finish_checks();
    wait_idle();
    repeat (80) @(posedge clk);
    chk_all(400);
    chk_structure();
    if (leak_count != leak_expect) begin
      $fatal(1, "leak count %0d, expected %0d", leak_count, leak_expect);
    end
  endtask

  task automatic test_default_route();
    gbl_fwd_t fwd;
    for (int family = 0; family < 2; family++) begin
      fwd = random_fwd();
      run(OpRouteAdd, 3, family, 0, random_addr(), fwd);
      chk_all(10);
      run(OpRouteAdd, 3, family, 0, random_addr(), fwd);
      run(OpRouteModify, 3, family, 0, random_addr(), random_fwd());
      run(OpRouteDelete, 3, family, 0, random_addr());
      run(OpRouteDelete, 3, family, 0, random_addr());
      chk_structure();
      run(OpRouteAdd, 3, family, 0, random_addr(), fwd);
    end
  endtask

  // Add and delete of one prefix on consecutive commands, without waiting between them
  task automatic test_add_delete();
    for (int round = 0; round < 40; round++) begin
      cmd_t  c;
      bit    family;
      addr_t addr;
      family = $urandom_range(1, 0);
      addr = random_addr();
      c.vrf = $urandom_range(VrfCount - 1, 0);
      c.family = family;
      c.len = $urandom_range(family_width(family), 0);
      c.addr = addr & prefix_mask(c.len);
      c.fwd = random_fwd();
      c.op = OpRouteAdd;
      send(c);
      c.op = OpRouteDelete;
      send(c);
      if (round % 3 == 0) begin
        c.op = OpRouteAdd;
        send(c);
      end
      wait_idle();
      chk_around(c.vrf, family, c.len, addr);
    end
    chk_structure();
  endtask

  // Every length, nested on one address, then removed in random order
  task automatic test_lengths();
    for (int family = 0; family < 2; family++) begin
      addr_t       addr;
      int unsigned order[$];
      addr = random_addr();
      for (int len = 0; len <= family_width(family); len++) begin
        run(OpRouteAdd, 1, family, len, addr, random_fwd());
        order.push_back(len);
      end
      chk_all(200);
      chk_structure();
      order.shuffle();
      foreach (order[idx]) begin
        if (idx % 2 == 0) run(OpRouteModify, 1, family, order[idx], addr, random_fwd());
        run(OpRouteDelete, 1, family, order[idx], addr);
      end
      chk_structure();
    end
  endtask

  // Node boundaries of the right-aligned layout and stride multiples, with siblings
  task automatic test_boundaries();
    int unsigned rounds;
    for (int family = 0; family < 2; family++) begin
      int unsigned lens[$];
      for (int unsigned level = 0; level <= family_levels(family); level++) begin
        int signed len;
        len = level * Stride - family_pad(family);
        if (len >= 0 && len <= family_width(family)) lens.push_back(len);
        if (len - 1 >= 0 && len - 1 <= family_width(family)) lens.push_back(len - 1);
        if (len + 1 >= 0 && len + 1 <= family_width(family)) lens.push_back(len + 1);
      end
      for (int unsigned mult = 0; mult <= family_width(family); mult += Stride)
      lens.push_back(mult);
      if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
      for (int round = 0; round < rounds; round++) begin
        addr_t addr;
        addr = random_addr();
        foreach (lens[idx]) begin
          addr_t sibling;
          sibling = addr;
          if (lens[idx] > 0) sibling[128-lens[idx]] = !sibling[128-lens[idx]];
          if (!route_present(2, family, lens[idx], addr)) begin
            run(OpRouteAdd, 2, family, lens[idx], addr, random_fwd());
          end
          if (!route_present(2, family, lens[idx], sibling)) begin
            run(OpRouteAdd, 2, family, lens[idx], sibling, random_fwd());
          end
        end
      end
      chk_all(300);
      chk_structure();
      begin
        route_key_t keys[$];
        foreach (routes[key]) if (key[136] == family) keys.push_back(key);
        keys.shuffle();
        foreach (keys[idx])
        run(OpRouteDelete, keys[idx][146:137], family, keys[idx][135:128], keys[idx][127:0]);
      end
      chk_structure();
    end
  endtask

  // Leaves that gain children, on an inner level and on the last level
  task automatic test_leaf_convert();
    addr_t addr;
    int unsigned width;
    for (int family = 0; family < 2; family++) begin
      width = family_width(family);
      addr  = random_addr();
      for (int sib = 0; sib < 5; sib++) begin
        addr_t other;
        other = addr;
        other[127-(width-10)-:3] = 3'(sib);
        run(OpRouteAdd, 4, family, width - 8, other, random_fwd());
      end
      chk_structure();
      run(OpRouteAdd, 4, family, width - 3, addr, random_fwd());
      chk_structure();
      run(OpRouteAdd, 4, family, width - 5, addr ^ (128'd1 << (127 - (width - 6))), random_fwd());
      run(OpRouteAdd, 4, family, width, addr, random_fwd());
      run(OpRouteAdd, 4, family, width, addr ^ (128'd1 << (128 - width)), random_fwd());
      chk_all(100);
      chk_structure();
      run(OpRouteDelete, 4, family, width - 3, addr);
      run(OpRouteDelete, 4, family, width, addr);
      chk_structure();
    end
  endtask

  // Length of a prefix that ends at inner length j of a node on the given level
  function automatic int unsigned length_at(bit family, int unsigned level, int unsigned inner);
    return level * Stride + inner - family_pad(family);
  endfunction

  // Fails unless the node that holds a prefix's path on a level is stored as
  // the given form
  function automatic void check_form(bit found, bit leaf, int unsigned level, bit leaf_want,
                                     string what);
    if (!found) $fatal(1, "%s: no node on level %0d", what, level);
    if (leaf != leaf_want)
      $fatal(1, "%s: node on level %0d is a %s", what, level, leaf ? "leaf" : "full node");
  endfunction

  // Prefixes at inner lengths 0 and up, so that with one more at inner length
  // stride-2 a node holds as many as an inline part
  task automatic fill_inline(int unsigned vrf, bit family, int unsigned level, addr_t addr);
    for (int unsigned inner = 0; inner + 1 < InlineSlots; inner++) begin
      run(OpRouteAdd, vrf, family, length_at(family, level, inner), addr, random_fwd());
    end
  endtask

  // A delete that leaves its node a prefix or a child rewrites the node's
  // prefix part in place and takes no node block: an array part left with
  // three prefixes or fewer becomes inline, and a last-level node whose
  // full-length prefix goes keeps its place. A prune that leaves its node a
  // prefix and no child turns the node's lone-node array back into a leaf. A
  // delete whose gather reads a bad result word changes nothing.
  task automatic test_delete_in_place();
    for (int family = 0; family < 2; family++) begin
      int unsigned last;
      int unsigned node_allocs_before;
      addr_t       addr;
      last = family_levels(family) - 1;

      // Five prefixes in a node with a child, deleted one by one
      addr = random_addr();
      run(OpRouteAdd, 13, family, length_at(family, last, 1), addr, random_fwd());
      for (int inner = 0; inner < 5; inner++) begin
        run(OpRouteAdd, 13, family, length_at(family, last - 1, inner), addr, random_fwd());
      end
      node_allocs_before = node_allocs;
      for (int inner = 4; inner >= 0; inner--) begin
        run(OpRouteDelete, 13, family, length_at(family, last - 1, inner), addr);
        expect_form(13, family, addr, last - 1, 1'b0, "node with a child after a delete");
        expect_inline(13, family, addr, last - 1, inner <= InlineSlots, "node shrinking");
        chk_around(13, family, length_at(family, last - 1, inner), addr);
      end
      if (node_allocs != node_allocs_before) $fatal(1, "a delete took a node block");
      chk_structure();

      // A last-level node whose full-length prefix goes keeps its place, and
      // its three other prefixes go inline
      addr = random_addr();
      run(OpRouteAdd, 14, family, length_at(family, last, Stride - 2), addr, random_fwd());
      fill_inline(14, family, last, addr);
      run(OpRouteAdd, 14, family, family_width(family), addr, random_fwd());
      expect_form(14, family, addr, last, 1'b0, "last-level node with a full-length route");
      node_allocs_before = node_allocs;
      run(OpRouteDelete, 14, family, family_width(family), addr);
      expect_form(14, family, addr, last, 1'b0, "last-level node after the delete");
      expect_inline(14, family, addr, last, InlineSlots > 0, "last-level node after the delete");
      if (node_allocs != node_allocs_before) $fatal(1, "a last-level delete took a node block");
      chk_around(14, family, family_width(family), addr);
      chk_structure();

      // A prune detaches every child of a node, which has no sibling with a
      // child, so its array is copied back as a leaf
      addr = random_addr();
      run(OpRouteAdd, 15, family, length_at(family, last - 1, 1), addr, random_fwd());
      run(OpRouteAdd, 15, family, length_at(family, last, Stride - 2), addr, random_fwd());
      run(OpRoutePrune, 15, family, length_at(family, last - 1, Stride - 1), addr);
      expect_form(15, family, addr, last - 1, 1'b1, "node after its children are pruned");
      chk_around(15, family, length_at(family, last - 1, 1), addr);
      chk_structure();

      // A gather that reads a bad result word writes nothing
      if (InlineSlots > 0) begin
        bit                           found;
        int unsigned                  row;
        bit                           half;
        bit                           leaf;
        int unsigned                  entry_row;
        int unsigned                  allocs_before;
        int unsigned                  frees_before;
        bit          [MntDataWidth-1:0] word;
        cmd_t                         c;
        gbl_fwd_t                     saved;
        addr = random_addr();
        for (int inner = 0; inner < 4; inner++) begin
          run(OpRouteAdd, 16, family, length_at(family, last - 1, inner), addr, random_fwd());
        end
        find_node(16, family, addr, last - 1, found, row, half, leaf);
        if (!found) $fatal(1, "node to corrupt not found");
        word = mem_read(last - 1, row);
        if (leaf) word = word >> (half * HalfWidth);
        begin
          gbl_leaf_t part;
          // The prefix part is the low bits of a leaf or a full node alike
          part = gbl_leaf_t'(word[LeafWidth-1:0]);
          entry_row = part.result_base >> 1;
        end
        word = mem_read(TblRes, entry_row + 1);
        word[ResultWordWidth-1] = !word[ResultWordWidth-1];
        poke(TblRes, entry_row + 1, word);
        perr_seen.delete();
        allocs_before = alloc_count;
        frees_before = free_count;
        c = make_cmd(OpRouteDelete, 16, family, length_at(family, last - 1, 0), addr, '0);
        saved = routes[route_key(16, family, c.len, addr)];
        check_status = 1'b0;
        send(c);
        wait_idle();
        check_status = 1'b1;
        routes[route_key(16, family, c.len, addr)] = saved;
        if (last_status != StParity) begin
          $fatal(1, "a gather of a bad result word gave %s", last_status.name());
        end
        if (perr_seen.size() != 1 || perr_seen[0].table_id != TblResult
            || perr_seen[0].addr != entry_row + 1) begin
          $fatal(1, "gather parity report wrong: %0d reports", perr_seen.size());
        end
        if (alloc_count != allocs_before || free_count != frees_before) begin
          $fatal(1, "a failed gather took or freed blocks");
        end
        expect_inline(16, family, addr, last - 1, 1'b0, "node after the failed gather");
        allow_perr = 1'b1;
        run(OpRoutePrune, 16, family, length_at(family, last - 1, 0), addr);
        allow_perr = 1'b0;
        chk_structure();
      end
    end
  endtask

  // A lone deep route and a shorter one, deleted: the first delete removes the
  // path below the shorter route's node, the second the rest of it, and the
  // root entry is left with no child. A prune of /0 then finds nothing.
  task automatic test_collapse();
    for (int family = 0; family < 2; family++) begin
      addr_t       addr;
      pool_units_t prior;
      bit          [MntDataWidth-1:0] root;
      prior = usage();
      addr   = random_addr();
      run(OpRouteAdd, 5, family, family_width(family), addr, random_fwd());
      run(OpRouteAdd, 5, family, 9, addr, random_fwd());
      chk_structure();
      run(OpRouteDelete, 5, family, family_width(family), addr);
      expect_gone(5, family, addr, level_of(family, 9) + 1, "path below the shorter route");
      chk_structure();
      run(OpRouteDelete, 5, family, 9, addr);
      expect_usage(prior, "collapsed path");
      root = mem_read(0, (family ? VrfCount : 0) + 5);
      if (root != '0) $fatal(1, "root entry %0h not empty", root);
      run(OpRoutePrune, 5, family, 0, addr);
      if (last_status != StNotFound) $fatal(1, "prune of an empty VRF gave %s", last_status.name());
      chk_structure();
    end
  endtask

  task automatic test_modify();
    addr_t addrs[$];
    for (int idx = 0; idx < 30; idx++) begin
      addr_t addr;
      int unsigned len;
      addr = random_addr();
      len  = $urandom_range(32, 0);
      addrs.push_back(addr);
      run(OpRouteAdd, 6, 0, len, addr, random_fwd());
      run(OpRouteModify, 6, 0, len, addr, random_fwd());
      run(OpRouteModify, 6, 0, len, addr, random_fwd());
      run(OpRouteModify, 6, 0, (len + 1) % 33, addr, random_fwd());
    end
    chk_all(200);
    chk_structure();
  endtask

  // A pool that runs dry fails the add and changes nothing
  task automatic test_exhaust();
    int unsigned failures;
    failures = 0;
    for (int idx = 0; idx < 40; idx++) run(OpRouteAdd, 7, 0, 24, random_addr(), random_fwd());
    for (int round = 0; round < 3; round++) begin
      int unsigned pool;
      pool = (round == 0) ? PoolResult : (round == 1) ? 3 : 4;
      pool_park(pool);
      for (int idx = 0; idx < 20; idx++) begin
        addr_t addr;
        int unsigned len;
        addr = random_addr();
        len  = $urandom_range(32, 17);
        begin
          cmd_t c;
          int unsigned prior_seq;
          c.op = OpRouteAdd;
          c.vrf = 7;
          c.family = 0;
          c.len = len;
          c.addr = addr & prefix_mask(len);
          c.fwd = random_fwd();
          check_status = 1'b0;
          prior_seq = issued_seq;
          send(c);
          wait_idle();
          check_status = 1'b1;
          if (last_status == StNoSpace) begin
            failures++;
          end else if (last_status != StOk) begin
            $fatal(1, "add under exhaustion gave %s", last_status.name());
          end
          chk_around(7, 0, len, addr);
        end
      end
      chk_structure();
      pool_unpark(pool);
    end
    if (failures == 0) $fatal(1, "no add ran out of space");
    $display("EXHAUST %0d adds failed with no space, %0d blocks freed at once", failures,
             free_now_count);
    if (free_now_count == 0) $fatal(1, "no block was returned by a failed add");
  endtask

  // Bad parity in the node being changed aborts; in a copied sibling it is kept
  task automatic test_parity();
    addr_t                          addr;
    bit                             found;
    int unsigned                    row;
    bit                             half;
    bit                             leaf;
    int unsigned                    level;
    bit          [MntDataWidth-1:0] prior_word;
    gbl_fwd_t                       saved;
    addr = random_addr();
    for (int sib = 0; sib < 6; sib++) begin
      addr_t other;
      other = addr;
      other[127-14-:3] = 3'(sib);
      run(OpRouteAdd, 8, 0, 24, other, random_fwd());
    end
    run(OpRouteAdd, 8, 0, 22, addr, random_fwd());

    // Node being replaced
    level = level_of(0, 24);
    find_node(8, 0, addr, level, found, row, half, leaf);
    if (!found) $fatal(1, "route node not found");
    corrupt(level, row, half, leaf);
    prior_word = mem_read(level, row);
    perr_seen.delete();
    begin
      cmd_t c;
      c.op = OpRouteDelete;
      c.vrf = 8;
      c.family = 0;
      c.len = 24;
      c.addr = addr & prefix_mask(24);
      saved = routes[route_key(8, 0, 24, addr)];
      check_status = 1'b0;
      send(c);
      wait_idle();
      check_status = 1'b1;
      routes[route_key(8, 0, 24, addr)] = saved;
    end
    if (last_status != StParity) $fatal(1, "delete through a bad node gave %s", last_status.name());
    if (perr_seen.size() != 1 || perr_seen[0].table_id != TblNode0 + level
        || perr_seen[0].addr != row) begin
      $fatal(1, "parity report %0d reports, first table %0d row %0d, expected table %0d row %0d",
             perr_seen.size(), perr_seen.size() ? perr_seen[0].table_id : 0,
             perr_seen.size() ? perr_seen[0].addr : 0, TblNode0 + level, row);
    end
    if (mem_read(level, row) != prior_word) $fatal(1, "failed delete changed the bad row");
    allow_perr = 1'b1;
    begin
      look_t got;
      lookup(8, 0, addr, got);
      if (!got.perr) $fatal(1, "lookup through the bad node did not trap");
    end

    // Copied sibling: a new sibling is added beside the bad one
    begin
      addr_t other;
      look_t got;
      other = addr;
      other[127-14-:3] = 3'd7;
      run(OpRouteAdd, 8, 0, 24, other, random_fwd());
      if (last_status != StOk) $fatal(1, "add beside a bad sibling gave %s", last_status.name());
      lookup(8, 0, addr, got);
      if (!got.perr) $fatal(1, "copied bad sibling lost its bad parity");
      other[127-14-:3] = 3'd3;
      check_addr(8, 0, other);
    end

    // Modify of an entry in a bad result word
    begin
      addr_t other;
      int unsigned entry_row;
      bit [MntDataWidth-1:0] word;
      other = random_addr();
      run(OpRouteAdd, 9, 0, 16, other, random_fwd());
      // Enough longer prefixes in the node that they sit in a result array
      // behind the /16's entry
      for (int len = 17; len < 20; len++) run(OpRouteAdd, 9, 0, len, other, random_fwd());
      find_node(9, 0, other, level_of(0, 16), found, row, half, leaf);
      if (!found) $fatal(1, "node not found");
      word = mem_read(level_of(0, 16), row);
      if (leaf) word = word >> (half * HalfWidth);
      begin
        gbl_leaf_t leaf_word;
        gbl_node_t node_word;
        leaf_word = gbl_leaf_t'(word[LeafWidth-1:0]);
        node_word = gbl_node_t'(word[NodeWidth-1:0]);
        entry_row = (leaf ? leaf_word.result_base : node_word.result_base) >> 1;
      end
      word = mem_read(TblRes, entry_row);
      word[ResultWordWidth-1] = !word[ResultWordWidth-1];
      poke(TblRes, entry_row, word);
      perr_seen.delete();
      check_status = 1'b0;
      begin
        cmd_t c;
        c.op = OpRouteModify;
        c.vrf = 9;
        c.family = 0;
        c.len = 16;
        c.addr = other & prefix_mask(16);
        c.fwd = random_fwd();
        saved = routes[route_key(9, 0, 16, other)];
        send(c);
      end
      wait_idle();
      check_status = 1'b1;
      routes[route_key(9, 0, 16, other)] = saved;
      if (last_status != StParity)
        $fatal(1, "modify of a bad result word gave %s", last_status.name());
      if (perr_seen.size() != 1 || perr_seen[0].table_id != TblResult
          || perr_seen[0].addr != entry_row) begin
        $fatal(1, "modify parity report wrong");
      end
      if (mem_read(TblRes, entry_row) != word) $fatal(1, "failed modify wrote the word");
    end
  endtask

  // Prune detaches the subtree under a prefix
  task automatic test_prune();
    for (int family = 0; family < 2; family++) begin
      addr_t addr;
      int unsigned width;
      width = family_width(family);
      addr  = random_addr();
      for (int idx = 0; idx < 30; idx++) begin
        addr_t other;
        int unsigned len;
        other = addr ^ (random_addr() >> 12);
        len   = $urandom_range(width, 10);
        if (!route_present(10, family, len, other))
          run(OpRouteAdd, 10, family, len, other, random_fwd());
      end
      run(OpRouteAdd, 10, family, 8, addr ^ (128'd1 << 120), random_fwd());
      run(OpRoutePrune, 10, family, 16, addr);
      run(OpRoutePrune, 10, family, 14 - family_pad(family) + Stride, addr);
      run(OpRoutePrune, 10, family, 12, addr);
      run(OpRoutePrune, 10, family, 12, addr);
      run(OpRoutePrune, 10, family, width, random_addr());
      chk_all(100);
      chk_structure();
      run(OpRoutePrune, 10, family, 0, addr);
      chk_structure();
    end
    $display("PRUNE leak count %0d", leak_count);
  endtask

  // Commands on a VRF with no routes, and out-of-range fields
  task automatic test_empty_vrf();
    gbl_fwd_t bad;
    run(OpRouteDelete, 11, 0, 24, random_addr());
    run(OpRouteModify, 11, 1, 48, random_addr(), random_fwd());
    run(OpRoutePrune, 11, 0, 8, random_addr());
    run(OpRouteAdd, VrfCount, 0, 24, random_addr(), random_fwd());
    run(OpRouteAdd, 11, 0, 33, random_addr(), random_fwd());
    if (V6AddrWidth < 64) run(OpRouteAdd, 11, 1, V6AddrWidth + 1, random_addr(), random_fwd());
    bad = random_fwd();
    bad.type_sel = FwdSpecial;
    bad.index[10] = 1'b1;
    run(OpRouteAdd, 11, 0, 24, random_addr(), bad);
    run(OpRouteAdd, 11, 1, 20, random_addr(), random_fwd());
    run(OpRouteDelete, 12, 1, 0, random_addr());
    chk_structure();
  endtask

  localparam int unsigned LowUnits = 1024;

  // Random add, delete, modify and prune mixes, commands sent back to back
  task automatic execute_random(int unsigned count, int unsigned vrfs, bit measure);
    addr_t       anchors       [$];
    route_key_t  live          [$];
    int unsigned start;
    int unsigned updates;
    real         per_update;
    int unsigned prune_percent;
    int unsigned check_every;
    if (!$value$plusargs("PRUNE=%d", prune_percent)) prune_percent = 1;
    if (!$value$plusargs("CHECK=%d", check_every)) check_every = 200;
    for (int idx = 0; idx < 24; idx++) anchors.push_back(random_addr());
    walker_vrf = 0;
    walker_family = 0;
    walkers_on = 1'b1;
    start = cycle;
    updates = 0;
    for (int idx = 0; idx < count; idx++) begin
      cmd_t c;
      int unsigned pick;
      c.vrf = ($urandom_range(99, 0) < 70) ? 0 : $urandom_range(vrfs - 1, 0);
      c.family = ($urandom_range(99, 0) < 75) ? 1'b0 : 1'b1;
      pick = $urandom_range(99, 0);
      if (pick < 55 || routes.num() == 0) begin
        c.op = OpRouteAdd;
        c.addr = anchors[$urandom_range(anchors.size()-1, 0)] ^
            (random_addr() >> $urandom_range(40, 4));
        case ($urandom_range(
            9, 0
        ))
          0: c.len = $urandom_range(family_width(c.family), 0);
          1, 2: c.len = $urandom_range(family_width(c.family), family_width(c.family) - 8);
          default:
          c.len = $urandom_range(family_width(c.family) * 7 / 8, family_width(c.family) / 2);
        endcase
        c.fwd = random_fwd();
      end else begin
        route_key_t  keys  [$];
        route_key_t  key;
        int unsigned guard;
        guard = 0;
        foreach (routes[each]) begin
          keys.push_back(each);
          guard++;
          if (guard > 64 && $urandom_range(3, 0) == 0) break;
        end
        key = keys[$urandom_range(keys.size()-1, 0)];
        c.vrf = key[146:137];
        c.family = key[136];
        c.len = key[135:128];
        c.addr = key[127:0];
        c.fwd = random_fwd();
        if (pick < 80) c.op = OpRouteDelete;
        else if (pick < 100 - prune_percent) c.op = OpRouteModify;
        else begin
          c.op  = OpRoutePrune;
          c.len = (c.len > 4) ? c.len - 4 : c.len;
        end
      end
      c.addr = c.addr & prefix_mask(c.len);
      if (c.vrf == 0 && c.family == 0) walker_addrs.push_back(c.addr);
      if (walker_addrs.size() > 64) void'(walker_addrs.pop_front());
      // The leak a prune leaves is read from the tables, so they must be current.
      // Near exhaustion commands go one at a time, so that one that runs out of
      // space is the last one issued and the reference can take it back.
      if (c.op == OpRoutePrune || free_units_min() < LowUnits) execute_wait_idle();
      execute_send(c);
      updates++;
      if (idx % check_every == check_every - 1 && !measure) begin
        execute_wait_idle();
        model_all(60);
        model_structure();
      end
    end
    execute_wait_idle();
    per_update = real'(cycle - start) / real'(updates);
    walkers_on = 1'b0;
    repeat (60) @(posedge clk);
    $display(
        "ROUTE_UPDATES %0d commands, %0d routes, %0.1f clocks per update (budget %0d), busy %0d/16",
        updates, routes.num(), per_update, Budget, busy_on ? 15 : 0);
    $display("WALKERS %0d lookups across commits checked", walker_checks);
    $display("NO_SPACE %0d allocations refused, %0d removals emptied their node in place instead",
             refusals, fallbacks);
    if (measure && per_update > real'(Budget)) begin
      $fatal(1, "%0.1f clocks per update is over the %0d-clock budget", per_update, Budget);
    end
  endtask

  // Reset in mid-command, then a command in the first cycle after reset
  task automatic test_reset_mid();
    for (int idx = 0; idx < 20; idx++)
      run(OpRouteAdd, 13, 0, $urandom_range(32, 8), random_addr(), random_fwd());
    for (int round = 0; round < 4; round++) begin
      cmd_t c;
      c.op = OpRouteAdd;
      c.vrf = 13;
      c.family = 0;
      c.len = 28;
      c.addr = random_addr() & prefix_mask(28);
      c.fwd = random_fwd();
      srv_issue(c);
      repeat ($urandom_range(120, 2)) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      cmd_queue.delete();
      pending.delete();
      cmd_valid <= 1'b0;
      repeat (3) @(posedge clk);
      // A command waits at the port as reset ends
      srv_issue(make_cmd(OpRouteDelete, 14, 0, 24, random_addr(), '0));
      rst_n <= 1'b1;
      wait_idle();
      // The block starts over from empty tables after a reset
      busy_on = 1'b0;
      foreach (mirror[key]) begin
        if (mirror[key] != '0) poke(key >> 32, key & 32'hffff_ffff, '0);
      end
      alloc_reset();
      routes.delete();
      undo_log.delete();
      pending.delete();
      for (int pool = 0; pool < PoolCount; pool++) leaked[pool].delete();
      leak_expect = leak_count;
      busy_on = 1'b1;
      run(OpRouteAdd, 13, 0, 20, random_addr(), random_fwd());
      chk_structure();
    end
  endtask

  // Lookups at full rate for more than half the count range of admissions
  // while a commit's drain mark is held: first with the engine idle, then with
  // the commit's completion held back. The lookups stop before the next step,
  // so a mark that reads as ahead again would never pass.
  task automatic test_mark_wrap();
    localparam longint unsigned Stretch = (64'd1 << (DrainCountWidth - 1)) + 64'd1200;
    addr_t           addr_first;
    addr_t           addr_second;
    addr_t           addr_third;
    longint unsigned from;
    int unsigned     limit;
    addr_first  = random_addr();
    addr_second = addr_first ^ (128'd1 << 110);
    addr_third  = addr_first ^ (128'd1 << 104);
    run(OpRouteAdd, 3, 0, 24, addr_first, random_fwd());
    from = admit_total;
    while (admit_total - from < Stretch) @(posedge clk);
    busy_on = 1'b0;
    repeat (RetireDelay + 8) @(posedge clk);
    $display("MARK_WRAP %0d admissions after the first commit, then idle", admit_total - from);
    srv_issue(make_cmd(OpRouteAdd, 3, 0, 20, addr_second, random_fwd()));
    limit = cycle + 20000;
    while (pending.size() != 0) begin
      @(posedge clk);
      if (cycle > limit) $fatal(1, "cycle %0d: add after the idle stretch never completed", cycle);
    end
    chk_around(3, 0, 20, addr_second);

    // The next commit's completion waits through the same stretch
    busy_on = 1'b1;
    cpl_percent = 0;
    srv_issue(make_cmd(OpRouteAdd, 3, 0, 28, addr_third, random_fwd()));
    while (cpl_valid !== 1'b1) @(posedge clk);
    from = admit_total;
    while (admit_total - from < Stretch) @(posedge clk);
    busy_on = 1'b0;
    repeat (RetireDelay + 8) @(posedge clk);
    cpl_percent = 100;
    limit = cycle + 20000;
    while (pending.size() != 0) begin
      @(posedge clk);
      if (cycle > limit) $fatal(1, "cycle %0d: held completion never went out", cycle);
    end
    chk_around(3, 0, 28, addr_third);

    // Commands go on with lookups off and then on again
    run(OpRouteDelete, 3, 0, 24, addr_first);
    busy_on = 1'b1;
    run(OpRouteDelete, 3, 0, 20, addr_second);
    run(OpRouteModify, 3, 0, 28, addr_third, random_fwd());
    chk_structure();
  endtask

  // ---------------------------------------------------------------------------
  // Overlapped walks
  // ---------------------------------------------------------------------------

  // Back to back: each add on VRF 1 copies a child array of forty leaves, and
  // the add on VRF 2 behind it is offered while that copy runs. Its walk must
  // read and finish while the back end still holds the first add.
  task automatic test_overlap();
    addr_t       addr;
    int unsigned reads_held;
    int unsigned reads_copying;
    int unsigned ready_held;
    addr_t       second        [$];
    addr = random_addr();
    for (int child = 0; child < 40; child++) begin
      addr_t other;
      other = addr;
      other[127-length_at(0, 2, 0)-:Stride] = Stride'(child);
      run(OpRouteAdd, 1, 0, length_at(0, 3, 0), other, random_fwd());
    end
    reads_held    = walk_reads_held;
    reads_copying = walk_reads_copying;
    ready_held    = walks_ready_held;
    for (int pair = 0; pair < 8; pair++) begin
      addr_t other;
      other = addr;
      other[127-length_at(0, 2, 0)-:Stride] = Stride'(40 + pair);
      second.push_back(random_addr());
      srv_issue(make_cmd(OpRouteAdd, 1, 0, length_at(0, 3, 0), other, random_fwd()));
      srv_issue(make_cmd(OpRouteAdd, 2, 1, length_at(1, Levels - 2, 2), second[pair], random_fwd()
                ));
    end
    wait_idle();
    $display(
        "OVERLAP_PAIRS %0d walk reads beside a held command, %0d beside builds, %0d walks ready",
        walk_reads_held - reads_held, walk_reads_copying - reads_copying,
        walks_ready_held - ready_held);
    if (walk_reads_copying == reads_copying) $fatal(1, "no walk read ran beside a copy");
    if (walks_ready_held - ready_held < 8) begin
      $fatal(1, "%0d of 8 walks finished while the back end held the add before them",
             walks_ready_held - ready_held);
    end
    foreach (second[idx]) chk_around(2, 1, length_at(1, Levels - 2, 2), second[idx]);
    chk_all(100);
    chk_structure();
  endtask

  localparam int unsigned HazardKinds = 5;

  // One case of a commit on the next walk's path: routes to set up and the
  // pair of commands, the second offered some clocks after the first is taken.
  //   0 both add into one node of four or more prefixes, whose word the
  //     first rewrites
  //   1 the first turns a leaf into a node, so the leaf array that holds the
  //     second's node is copied
  //   2 the first adds a child beside the second's node, so the array that
  //     holds it is copied
  //   3 the first deletes one of five prefixes of a deep leaf, rebuilding its
  //     result array, and the second adds into that leaf
  //   4 the first prunes the subtree in which the second modifies a route,
  //     copying the node's array of three other children
  // The levels are those of IPv4 in both families, so that the second walk
  // reaches the rewritten row before a short first command commits.
  function automatic void hazard_case(int unsigned kind, bit family, addr_t addr,
                                      ref cmd_t setup[$], ref cmd_t pair[2]);
    int unsigned last;
    int unsigned mid;
    int unsigned low;
    addr_t       beside;
    addr_t       third;
    last = V4Levels - 1;
    mid  = last - 1;
    low  = last - 3;
    setup.delete();
    case (kind)
      0: begin
        beside = addr ^ (128'd1 << (128 - length_at(family, low, 4)));
        // The node's prefixes sit in a result array, which each add rebuilds
        for (int unsigned inner = 1; inner < Stride; inner += 2) begin
          setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, low, inner), addr, '0));
        end
        setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, low, 2), addr, '0));
        pair[0] = make_cmd(OpRouteAdd, 2, family, length_at(family, low, 4), addr, '0);
        pair[1] = make_cmd(OpRouteAdd, 2, family, length_at(family, low, 4), beside, '0);
      end
      1: begin
        beside = addr ^ (128'd1 << (128 - length_at(family, mid, 0)));
        setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, mid, 2), addr, '0));
        setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, mid, 2), beside, '0));
        pair[0] = make_cmd(OpRouteAdd, 2, family, length_at(family, last, 2), addr, '0);
        pair[1] = make_cmd(OpRouteAdd, 2, family, length_at(family, mid, 4), beside, '0);
      end
      2: begin
        beside = addr ^ (128'd1 << (128 - length_at(family, low + 1, 0)));
        third  = addr ^ (128'd1 << (129 - length_at(family, low + 1, 0)));
        setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, last, 2), addr, '0));
        setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, last, 2), beside, '0));
        pair[0] = make_cmd(OpRouteAdd, 2, family, length_at(family, last, 2), third, '0);
        pair[1] = make_cmd(OpRouteAdd, 2, family, length_at(family, low + 1, 2), addr, '0);
      end
      3: begin
        setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, low, 2), addr, '0));
        for (int unsigned inner = 0; inner < 5; inner++) begin
          setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, last, inner), addr, '0));
        end
        pair[0] = make_cmd(OpRouteDelete, 2, family, length_at(family, last, 2), addr, '0);
        pair[1] = make_cmd(OpRouteAdd, 2, family, length_at(family, last, 5), addr, '0);
      end
      default: begin
        setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, low, 2), addr, '0));
        setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, low + 1, 3), addr, '0));
        setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, last, 2), addr, '0));
        // Children outside the pruned range, whose copy holds the commit back
        for (int unsigned sib = 0; sib < 3; sib++) begin
          beside = addr;
          beside[127-length_at(family, low, 0)] = !addr[127-length_at(family, low, 0)];
          beside[127-length_at(family, low, 1)-:2] = 2'(sib);
          setup.push_back(make_cmd(OpRouteAdd, 2, family, length_at(family, low + 1, 2), beside,
                                   '0));
        end
        pair[0] = make_cmd(OpRoutePrune, 2, family, length_at(family, low, 4), addr, '0);
        pair[1] = make_cmd(OpRouteModify, 2, family, length_at(family, low + 1, 3), addr, '0);
      end
    endcase
    foreach (setup[idx]) setup[idx].fwd = random_fwd();
    pair[0].fwd = random_fwd();
    pair[1].fwd = random_fwd();
  endfunction

  // Every case runs with the second command offered every delay from 0 to 47
  // clocks after the first is taken, then every eighth up to 143, so the
  // first's commit falls before, during and after the second walk's read of
  // the row it rewrites. Some of these delays must see that row rewritten
  // after the second walk read it, and some must not repeat the walk at all.
  // The reference model checks every pair,
  // and the checker's a_walk_fresh every walk the back end takes. +FAMILY
  // picks one family. At least one commit must fall in a clock in which the
  // walk requests the row being rewritten. The rebuild of case 3 takes one
  // row read and one row write, so its commit would come before the second
  // walk reaches the node at every delay. The allocator model holds its answer
  // to that case's first command for HazardHold clocks after the walk is
  // taken, so that the sweep still spans the read.
  localparam int unsigned HazardHold = 96;

  task automatic test_walk_hazard();
    int unsigned on_request;
    int unsigned family_only;
    on_request = commits_on_request;
    if (!$value$plusargs("FAMILY=%d", family_only)) family_only = 2;
    for (int family = 0; family < 2; family++) begin
      if (family_only < 2 && family != family_only) continue;
      for (int unsigned kind = 0; kind < HazardKinds; kind++) begin
        int unsigned repeated;
        int unsigned fresh;
        int unsigned rewritten;
        repeated  = 0;
        fresh     = 0;
        rewritten = 0;
        for (
            int unsigned delay = 0;
            delay < 144;
            delay += (delay < 48) ? 1 : 8
        ) begin
          cmd_t        setup            [$];
          cmd_t        pair             [2];
          int unsigned repeats_before;
          int unsigned rewritten_before;
          route_key_t  keys             [$];
          hazard_case(kind, family, random_addr(), setup, pair);
          foreach (setup[idx]) begin
            run(setup[idx].op, 2, family, setup[idx].len, setup[idx].addr, setup[idx].fwd);
          end
          repeats_before   = walk_repeats;
          rewritten_before = walks_rewritten;
          srv_issue(pair[0]);
          @(posedge clk iff u_dut.walk_take);
          if (kind == 3) alloc_hold_until = cycle + HazardHold;
          repeat (delay) @(posedge clk);
          srv_issue(pair[1]);
          wait_idle();
          if (walk_repeats != repeats_before) repeated++;
          else fresh++;
          if (walks_rewritten != rewritten_before) rewritten++;
          foreach (pair[idx]) chk_around(2, family, pair[idx].len, pair[idx].addr);
          foreach (routes[key]) if (key[146:137] == 2 && key[136] == family) keys.push_back(key);
          foreach (keys[idx]) run(OpRouteDelete, 2, family, keys[idx][135:128], keys[idx][127:0]);
        end
        $display(
            "HAZARD family %0d case %0d: %0d walks rewritten after a read, %0d repeated, %0d not",
            family, kind, rewritten, repeated, fresh);
        if (rewritten == 0 || fresh == 0) begin
          $fatal(1, "family %0d case %0d: the commit never fell %s the second walk's read", family,
                 kind, (rewritten == 0) ? "after" : "before");
        end
        chk_structure();
      end
    end
    $display("HAZARD %0d commits on the row the walk requested in that clock",
             commits_on_request - on_request);
    if (commits_on_request == on_request) begin
      $fatal(1, "no commit fell on the row the walk was requesting in that clock");
    end
  endtask

  // A prune detaches a subtree that holds a leaf with bad parity, and the add
  // behind it walks into that leaf while the prune copies the thirty-two
  // children it keeps. The prune's commit makes that walk stale, and the
  // repeated walk no longer reaches the leaf, so the add completes ok and
  // nothing is reported.
  task automatic test_stale_parity();
    addr_t       addr;
    bit          found;
    int unsigned row;
    bit          half;
    bit          leaf;
    int unsigned repeats_before;
    int unsigned bad_before;
    addr = random_addr();
    addr[127-length_at(0, 3, 0)-:Stride] = '0;
    run(OpRouteAdd, 9, 0, length_at(0, 4, 2), addr, random_fwd());
    run(OpRouteAdd, 9, 0, length_at(0, 5, 4), addr, random_fwd());
    for (int child = 32; child < 64; child++) begin
      addr_t other;
      other = addr;
      other[127-length_at(0, 3, 0)-:Stride] = Stride'(child);
      run(OpRouteAdd, 9, 0, length_at(0, 4, 2), other, random_fwd());
    end
    find_node(9, 0, addr, 5, found, row, half, leaf);
    if (!found || !leaf) $fatal(1, "leaf to corrupt not found");
    corrupt(5, row, half, leaf);
    allow_perr = 1'b1;
    perr_seen.delete();
    perr_expect.delete();
    repeats_before = walk_repeats;
    bad_before = walk_bad_reads;
    srv_issue(make_cmd(OpRoutePrune, 9, 0, length_at(0, 3, 1), addr, '0));
    srv_issue(make_cmd(OpRouteAdd, 9, 0, length_at(0, 5, 2), addr, random_fwd()));
    wait_idle();
    $display("STALE_PARITY %0d bad words read by walks, %0d walks repeated, %0d reports",
             walk_bad_reads - bad_before, walk_repeats - repeats_before, perr_seen.size());
    if (walk_bad_reads == bad_before) $fatal(1, "no walk read the bad leaf before the commit");
    if (walk_repeats == repeats_before) $fatal(1, "the walk through the bad leaf was not repeated");
    // The one report is the reclaim walk's, of the bad leaf it reads once
    if (perr_seen.size() != perr_expect.size() || perr_expect.size() != 1
        || perr_seen[0] != perr_expect[0]) begin
      $fatal(1, "%0d parity reports, the first of table %0d row %0d", perr_seen.size(),
             perr_seen[0].table_id, perr_seen[0].addr);
    end
    if (last_status != StOk) $fatal(1, "add behind the prune gave %s", last_status.name());
    allow_perr = 1'b0;
    chk_around(9, 0, length_at(0, 5, 2), addr);
  endtask

  // Fails unless the prefix part of the node that holds a prefix's path on a
  // level is inline, or is not, as the test expects
  task automatic expect_inline(int unsigned vrf, bit family, addr_t addr, int unsigned level,
                               bit inline_want, string what);
    bit                           found;
    int unsigned                  row;
    bit                           half;
    bit                           leaf;
    bit                           is_inline;
    bit          [MntDataWidth-1:0] word;
    find_node(vrf, family, addr, level, found, row, half, leaf);
    if (!found) $fatal(1, "%s: no node on level %0d", what, level);
    word = mem_read(level, row);
    is_inline = half_inline((leaf && half) ? word[2*HalfWidth-1:HalfWidth] : word[HalfWidth-1:0]);
    if (is_inline != inline_want) begin
      $fatal(1, "%s: node on level %0d has %s prefix part", what, level,
             is_inline ? "an inline" : "an array");
    end
  endtask

  task automatic inline_run(gbl_opcode_e op, bit family, int unsigned len, addr_t addr);
    if (family == 0 && walker_addrs.size() < 64) walker_addrs.push_back(addr & prefix_mask(len));
    run(op, 22, family, len, addr, random_fwd());
  endtask

  // Inline leaves through every change, with lookups across each commit
  task automatic test_inline();
    walker_vrf = 22;
    walker_family = 0;
    walkers_on = 1'b1;
    for (int family = 0; family < 2; family++) begin
      int unsigned last;
      int unsigned mid;
      addr_t       addr;
      addr_t       sibling  [3];
      last = family_levels(family) - 1;
      mid  = last - 1;

      // One to five prefixes in one leaf, and back: inline up to three
      addr = random_addr();
      for (int inner = 0; inner < 5; inner++) begin
        inline_run(OpRouteAdd, family, length_at(family, mid, inner), addr);
        expect_inline(22, family, addr, mid, inner < InlineSlots, "leaf growing");
        chk_around(22, family, length_at(family, mid, inner), addr);
      end
      chk_structure();
      for (int inner = 4; inner > 0; inner--) begin
        inline_run(OpRouteDelete, family, length_at(family, mid, inner), addr);
        expect_inline(22, family, addr, mid, inner <= InlineSlots, "leaf shrinking");
        chk_around(22, family, length_at(family, mid, inner), addr);
      end
      inline_run(OpRouteDelete, family, length_at(family, mid, 0), addr);
      chk_structure();

      // A leaf gains a child beside inline siblings, which become full nodes
      // keeping their inline parts, and loses it again, which turns the array
      // back into leaves
      addr = random_addr();
      foreach (sibling[idx]) begin
        sibling[idx] = addr;
        sibling[idx][127-length_at(family, mid - 1, 0)-:Stride] = Stride'(3 * idx + 1);
        inline_run(OpRouteAdd, family, length_at(family, mid, 2), sibling[idx]);
        inline_run(OpRouteAdd, family, length_at(family, mid, 4), sibling[idx]);
        expect_inline(22, family, sibling[idx], mid, InlineSlots > 0, "sibling");
      end
      inline_run(OpRouteAdd, family, length_at(family, last, 3), sibling[0]);
      foreach (sibling[idx]) begin
        expect_form(22, family, sibling[idx], mid, 1'b0, "sibling after one gained a child");
        chk_around(22, family, length_at(family, mid, 4), sibling[idx]);
      end
      chk_structure();
      inline_run(OpRouteDelete, family, length_at(family, last, 3), sibling[0]);
      foreach (sibling[idx]) begin
        expect_form(22, family, sibling[idx], mid, 1'b1, "sibling after the child's prefix went");
        expect_inline(22, family, sibling[idx], mid, InlineSlots > 0, "sibling's prefix part");
        chk_around(22, family, length_at(family, mid, 2), sibling[idx]);
      end
      chk_structure();

      // Full-length prefixes sit in inline leaves on the last level
      addr = random_addr();
      inline_run(OpRouteAdd, family, family_width(family), addr);
      expect_inline(22, family, addr, last, InlineSlots > 0, "lone full-length prefix");
      inline_run(OpRouteAdd, family, length_at(family, last, 3), addr);
      inline_run(OpRouteAdd, family, length_at(family, last, 5), addr);
      expect_inline(22, family, addr, last, InlineSlots > 0, "full-length prefix and two more");
      chk_around(22, family, family_width(family), addr);
      inline_run(OpRouteAdd, family, length_at(family, last, 1), addr);
      expect_form(22, family, addr, last, 1'b0, "full-length prefix and three more");
      inline_run(OpRouteDelete, family, family_width(family), addr);
      expect_form(22, family, addr, last, 1'b0, "three prefixes after the full-length one");
      expect_inline(22, family, addr, last, InlineSlots > 0, "three prefixes gathered inline");
      inline_run(OpRouteDelete, family, length_at(family, last, 1), addr);
      expect_inline(22, family, addr, last, InlineSlots > 0, "two prefixes of a full node");
      chk_structure();

      // Modify of an inline prefix rewrites its leaf
      inline_run(OpRouteModify, family, length_at(family, last, 3), addr);
      expect_inline(22, family, addr, last, InlineSlots > 0, "leaf after a modify");
      chk_around(22, family, length_at(family, last, 3), addr);

      // Prune inside an inline leaf, then of the leaf
      inline_run(OpRouteAdd, family, length_at(family, last, 1), addr);
      inline_run(OpRoutePrune, family, length_at(family, last, 2), addr);
      expect_inline(22, family, addr, last, InlineSlots > 0, "leaf after a prune inside it");
      chk_around(22, family, length_at(family, last, 2), addr);
      inline_run(OpRoutePrune, family, length_at(family, last, 0), addr);
      chk_around(22, family, length_at(family, last, 0), addr);
      chk_structure();

      // A bad inline leaf is not changed, and a prune recovers its range
      addr = random_addr();
      inline_run(OpRouteAdd, family, length_at(family, mid, 1), addr);
      inline_run(OpRouteAdd, family, length_at(family, mid, 3), addr);
      begin
        bit          found;
        int unsigned row;
        bit          half;
        bit          leaf;
        cmd_t        c;
        gbl_fwd_t    saved;
        bit [MntDataWidth-1:0] prior_word;
        find_node(22, family, addr, mid, found, row, half, leaf);
        if (!found || !leaf) $fatal(1, "inline leaf to corrupt not found");
        corrupt(mid, row, half, leaf);
        prior_word = mem_read(mid, row);
        allow_perr = 1'b1;
        perr_seen.delete();
        c = make_cmd(OpRouteDelete, 22, family, length_at(family, mid, 3), addr, '0);
        saved = routes[route_key(22, family, c.len, addr)];
        check_status = 1'b0;
        send(c);
        wait_idle();
        check_status = 1'b1;
        routes[route_key(22, family, c.len, addr)] = saved;
        if (last_status != StParity) begin
          $fatal(1, "delete in a bad inline leaf gave %s", last_status.name());
        end
        if (perr_seen.size() != 1 || perr_seen[0].table_id != TblNode0 + mid
            || perr_seen[0].addr != row) begin
          $fatal(1, "bad inline leaf: %0d parity reports", perr_seen.size());
        end
        if (mem_read(mid, row) != prior_word) $fatal(1, "failed delete changed the bad leaf");
        // An add into the bad leaf fails the same way
        c = make_cmd(OpRouteAdd, 22, family, length_at(family, mid, 2), addr, random_fwd());
        check_status = 1'b0;
        send(c);
        wait_idle();
        check_status = 1'b1;
        routes.delete(route_key(22, family, c.len, addr));
        if (last_status != StParity) begin
          $fatal(1, "add into a bad inline leaf gave %s", last_status.name());
        end
        if (mem_read(mid, row) != prior_word) $fatal(1, "failed add changed the bad leaf");
        inline_run(OpRoutePrune, family, length_at(family, mid, 0), addr);
        allow_perr = 1'b0;
        inline_run(OpRouteAdd, family, length_at(family, mid, 3), addr);
        expect_inline(22, family, addr, mid, InlineSlots > 0, "leaf added after the prune");
        chk_around(22, family, length_at(family, mid, 3), addr);
      end
      chk_structure();
    end
    walkers_on = 1'b0;
    repeat (60) @(posedge clk);
    $display("INLINE_TEST %0d lookups across commits checked", walker_checks);
    if (walker_checks < 200) $fatal(1, "only %0d lookups were checked across commits", walker_checks);
  endtask

  task automatic expect_gone(int unsigned vrf, bit family, addr_t addr, int unsigned level,
                             string what);
    bit          found;
    int unsigned row;
    bit          half;
    bit          leaf;
    find_node(vrf, family, addr, level, found, row, half, leaf);
    if (found) $fatal(1, "%s: node on level %0d is still in the trie", what, level);
  endtask

  // Address whose chunk on a level differs from the given one in its top bit,
  // so that its node there is a sibling
  function automatic addr_t sibling_at(bit family, int unsigned level, addr_t addr);
    addr_t other;
    int unsigned bit_pos;
    other   = addr;
    bit_pos = (level == 0) ? 0 : length_at(family, level, 0);
    other[127-bit_pos] = !other[127-bit_pos];
    return other;
  endfunction

  // Node blocks the commands since a count took, and the figure expected
  task automatic expect_node_allocs(int unsigned from, int unsigned want, string what);
    if (node_allocs - from != want) begin
      $fatal(1, "%s took %0d node blocks, expected %0d", what, node_allocs - from, want);
    end
  endtask

  // Deletes and prunes remove the nodes they empty, with every ancestor left
  // with no prefix and only the path's child, up to the keeper. The keeper's
  // array is copied without the path's child, or dropped when that was its
  // last child. Every case ends with the pools as they stood before its adds.
  task automatic test_remove_nodes();
    for (int family = 0; family < 2; family++) begin
      int unsigned last;
      int unsigned allocs_before;
      int unsigned fallbacks_before;
      addr_t       addr;
      addr_t       other;
      pool_units_t prior;
      gbl_node_t   root;
      last = family_levels(family) - 1;

      // A leaf beside a sibling: the parent keeps the sibling
      addr  = random_addr();
      other = sibling_at(family, last - 1, addr);
      run(OpRouteAdd, 23, family, length_at(family, last, 2), other, random_fwd());
      prior = usage();
      run(OpRouteAdd, 23, family, length_at(family, last, 2), addr, random_fwd());
      allocs_before = node_allocs;
      run(OpRouteDelete, 23, family, length_at(family, last, 2), addr);
      expect_node_allocs(allocs_before, 1, "removal of a leaf beside a sibling");
      expect_gone(23, family, addr, last, "leaf after its last prefix");
      expect_form(23, family, other, last, 1'b1, "sibling of the removed leaf");
      expect_usage(prior, "leaf removal");
      chk_around(23, family, length_at(family, last, 2), other);
      chk_structure();

      // A chain under a keeper that holds a prefix: the keeper loses its last
      // child, and as no sibling has one, its array on level 2 is copied back
      // as a leaf, which takes one node block
      addr = random_addr();
      run(OpRouteAdd, 24, family, length_at(family, 2, 3), addr, random_fwd());
      prior = usage();
      run(OpRouteAdd, 24, family, family_width(family), addr, random_fwd());
      expect_form(24, family, addr, 2, 1'b0, "keeper with a child");
      allocs_before = node_allocs;
      run(OpRouteDelete, 24, family, family_width(family), addr);
      expect_node_allocs(allocs_before, 1, "a keeper losing its last child");
      expect_gone(24, family, addr, 3, "chain below a keeper with a prefix");
      expect_form(24, family, addr, 2, 1'b1, "keeper after its last child went");
      expect_usage(prior, "chain removal up to a keeper with a prefix");
      chk_around(24, family, length_at(family, 2, 3), addr);
      chk_around(24, family, family_width(family), addr);
      chk_structure();

      // A chain under a keeper with another child
      addr  = random_addr();
      other = sibling_at(family, 1, addr);
      run(OpRouteAdd, 25, family, family_width(family), other, random_fwd());
      prior = usage();
      run(OpRouteAdd, 25, family, family_width(family), addr, random_fwd());
      allocs_before = node_allocs;
      run(OpRouteDelete, 25, family, family_width(family), addr);
      expect_node_allocs(allocs_before, 1, "removal of a chain under a keeper with a child");
      expect_gone(25, family, addr, 2, "chain below a keeper with another child");
      expect_usage(prior, "chain removal up to a keeper with a child");
      chk_around(25, family, family_width(family), other);
      chk_structure();

      // Up to the root entry, first with another child there, then alone
      addr  = random_addr();
      other = sibling_at(family, 0, addr);
      prior = usage();
      run(OpRouteAdd, 26, family, family_width(family), other, random_fwd());
      run(OpRouteAdd, 26, family, family_width(family), addr, random_fwd());
      run(OpRouteAdd, 26, family, length_at(family, last, 1), addr, random_fwd());
      run(OpRouteDelete, 26, family, family_width(family), addr);
      expect_form(26, family, addr, last, InlineSlots > 0, "node that keeps a prefix");
      allocs_before = node_allocs;
      run(OpRouteDelete, 26, family, length_at(family, last, 1), addr);
      expect_node_allocs(allocs_before, 1, "removal up to a root entry with another child");
      expect_gone(26, family, addr, 1, "chain below the root entry");
      allocs_before = node_allocs;
      run(OpRouteDelete, 26, family, family_width(family), other);
      expect_node_allocs(allocs_before, 0, "removal of the root entry's last child");
      root = gbl_node_t'(mem_read(0, (family ? VrfCount : 0) + 26));
      if (root.child_bitmap != '0 || root.child_base != '0) begin
        $fatal(1, "root entry keeps child bitmap %0h base %0d", root.child_bitmap,
               root.child_base);
      end
      expect_usage(prior, "removal up to the root entry");
      chk_structure();

      // Last level: a full-length prefix is a prefix of its node, alone in an
      // inline leaf or in the child bitmap of a full node
      addr = random_addr();
      other = sibling_at(family, last - 1, addr);
      run(OpRouteAdd, 27, family, length_at(family, last, 2), other, random_fwd());
      prior = usage();
      run(OpRouteAdd, 27, family, family_width(family), addr, random_fwd());
      run(OpRouteAdd, 27, family, length_at(family, last, 2), addr, random_fwd());
      run(OpRouteDelete, 27, family, length_at(family, last, 2), addr);
      expect_form(27, family, addr, last, InlineSlots > 0, "node left its full-length prefix");
      chk_around(27, family, family_width(family), addr);
      run(OpRouteDelete, 27, family, family_width(family), addr);
      expect_gone(27, family, addr, last, "node after its full-length prefix");
      expect_usage(prior, "last-level removal of a lone full-length prefix");
      run(OpRouteAdd, 27, family, family_width(family), addr, random_fwd());
      for (int inner = 1; inner < Stride; inner += 2) begin
        run(OpRouteAdd, 27, family, length_at(family, last, inner), addr, random_fwd());
      end
      expect_form(27, family, addr, last, 1'b0, "full-length prefix and three more");
      for (int inner = 1; inner < Stride; inner += 2) begin
        run(OpRouteDelete, 27, family, length_at(family, last, inner), addr);
        expect_form(27, family, addr, last, 1'b0, "full node losing its shorter prefixes");
        chk_around(27, family, family_width(family), addr);
      end
      allocs_before = node_allocs;
      run(OpRouteDelete, 27, family, family_width(family), addr);
      expect_node_allocs(allocs_before, 1, "removal of a last-level full node");
      expect_gone(27, family, addr, last, "full node after its full-length prefix");
      // The sibling became a full node with it, and the copy that removes the
      // full node takes it back to a leaf
      expect_form(27, family, other, last, 1'b1, "sibling of the removed full node");
      expect_usage(prior, "last-level removal of a full node");
      chk_tidy(27, "last-level removal of a full node");
      chk_around(27, family, length_at(family, last, 2), other);
      chk_structure();

      // No node block for the copy: the leaf is emptied in place and the
      // delete completes ok. It goes with its next delete once it has a prefix.
      addr  = random_addr();
      other = sibling_at(family, last - 1, addr);
      run(OpRouteAdd, 28, family, length_at(family, last, 2), other, random_fwd());
      prior = usage();
      run(OpRouteAdd, 28, family, length_at(family, last, 2), addr, random_fwd());
      // Limbo drains first, so that the parked pool has nothing to wait for
      repeat (2 * RetireDelay) @(posedge clk);
      begin
        pool_units_t full;
        pool_units_t after;
        full = usage();
        fallbacks_before = fallbacks;
        pool_park(last - 1);
        run(OpRouteDelete, 28, family, length_at(family, last, 2), addr);
        pool_unpark(last - 1);
        if (fallbacks != fallbacks_before + 1) $fatal(1, "the delete met no refusal");
        if (last_status != StOk) $fatal(1, "delete on a full node pool gave %s", last_status.name());
        expect_form(28, family, addr, last, 1'b1, "leaf emptied in place");
        expect_inline(28, family, addr, last, InlineSlots > 0, "leaf emptied in place");
        after = usage();
        for (int pool = 0; pool < PoolResult; pool++) begin
          if (after[pool] != full[pool]) $fatal(1, "fallback changed node pool %0d", pool);
        end
      end
      chk_around(28, family, length_at(family, last, 2), addr);
      chk_structure();
      run(OpRouteAdd, 28, family, length_at(family, last, 3), addr, random_fwd());
      run(OpRouteDelete, 28, family, length_at(family, last, 3), addr);
      expect_gone(28, family, addr, last, "emptied leaf after its next delete");
      expect_usage(prior, "removal after a fallback");
      chk_structure();

      // A prune that empties a leaf, and one that empties a node and detaches
      // its child. What the detached child holds is leaked and left out.
      addr  = random_addr();
      other = sibling_at(family, last - 2, addr);
      run(OpRouteAdd, 29, family, length_at(family, last, 2), other, random_fwd());
      prior = usage();
      run(OpRouteAdd, 29, family, length_at(family, last, 2), addr, random_fwd());
      run(OpRouteAdd, 29, family, length_at(family, last, 4), addr, random_fwd());
      run(OpRoutePrune, 29, family, length_at(family, last, 1), addr);
      expect_gone(29, family, addr, last, "leaf after a prune of all its prefixes");
      expect_usage(prior, "prune that empties a leaf");
      run(OpRouteAdd, 29, family, length_at(family, last - 1, 1), addr, random_fwd());
      run(OpRouteAdd, 29, family, length_at(family, last, 2), addr, random_fwd());
      run(OpRoutePrune, 29, family, length_at(family, last - 1, 1), addr);
      expect_gone(29, family, addr, last - 1, "node after a prune of its prefix and child");
      expect_usage(prior, "prune that empties a node");
      chk_around(29, family, length_at(family, last, 2), other);
      chk_structure();
    end
  endtask

  // Address that differs from the given one in the second bit of a level's
  // chunk, for a third node beside the two that sibling_at gives
  function automatic addr_t cousin_at(bit family, int unsigned level, addr_t addr);
    addr_t other;
    int unsigned bit_pos;
    other   = addr;
    bit_pos = length_at(family, level, 1);
    other[127-bit_pos] = !other[127-bit_pos];
    return other;
  endfunction

  // A leaf emptied in place by a delete on a parked node pool, the way the
  // fallback leaves it
  task automatic empty_in_place(int unsigned vrf, bit family, int unsigned len, addr_t addr,
                                int unsigned pool);
    int unsigned fallbacks_before;
    repeat (2 * RetireDelay) @(posedge clk);
    fallbacks_before = fallbacks;
    pool_park(pool);
    run(OpRouteDelete, vrf, family, len, addr);
    pool_unpark(pool);
    if (fallbacks != fallbacks_before + 1) $fatal(1, "the delete met no refusal");
    if (last_status != StOk) $fatal(1, "delete on a full node pool gave %s", last_status.name());
  endtask

  // A removal's copy leaves nothing behind: empty siblings go with the removed
  // node, a keeper with no prefix whose other children were all empty goes
  // too, and an array of full nodes of which none that stays has a child is
  // copied as leaves. Every case ends with the pools as they stood before its
  // adds and with no empty node or childless full array under its VRF.
  task automatic test_remove_siblings();
    for (int family = 0; family < 2; family++) begin
      int unsigned last;
      int unsigned leaf_len;
      int unsigned allocs_before;
      addr_t       addr;
      addr_t       empty;
      addr_t       other;
      pool_units_t prior;
      last     = family_levels(family) - 1;
      leaf_len = length_at(family, last, 2);

      // An empty sibling beside the removed leaf, and a third that stays
      addr  = random_addr();
      empty = sibling_at(family, last - 1, addr);
      other = cousin_at(family, last - 1, addr);
      run(OpRouteAdd, 30, family, leaf_len, other, random_fwd());
      prior = usage();
      run(OpRouteAdd, 30, family, leaf_len, empty, random_fwd());
      run(OpRouteAdd, 30, family, leaf_len, addr, random_fwd());
      empty_in_place(30, family, leaf_len, empty, last - 1);
      expect_form(30, family, empty, last, 1'b1, "sibling emptied in place");
      allocs_before = node_allocs;
      run(OpRouteDelete, 30, family, leaf_len, addr);
      expect_node_allocs(allocs_before, 1, "removal beside an empty sibling");
      expect_gone(30, family, addr, last, "removed leaf");
      expect_gone(30, family, empty, last, "empty sibling of the removed leaf");
      expect_form(30, family, other, last, 1'b1, "sibling that keeps a prefix");
      expect_usage(prior, "removal beside an empty sibling");
      chk_around(30, family, leaf_len, other);
      chk_structure();
      chk_tidy(30, "removal beside an empty sibling");

      // The keeper's other child is empty and the keeper holds no prefix, so
      // it goes as well, and its parent, which has another child, keeps
      addr  = random_addr();
      empty = sibling_at(family, last - 1, addr);
      other = sibling_at(family, last - 2, addr);
      run(OpRouteAdd, 31, family, leaf_len, other, random_fwd());
      prior = usage();
      run(OpRouteAdd, 31, family, leaf_len, empty, random_fwd());
      run(OpRouteAdd, 31, family, leaf_len, addr, random_fwd());
      empty_in_place(31, family, leaf_len, empty, last - 1);
      allocs_before = node_allocs;
      run(OpRouteDelete, 31, family, leaf_len, addr);
      expect_node_allocs(allocs_before, 1, "removal that empties its keeper");
      expect_gone(31, family, addr, last - 1, "keeper left with an empty child only");
      expect_form(31, family, other, last, 1'b1, "leaf beside the removed keeper");
      expect_usage(prior, "removal that empties its keeper");
      chk_around(31, family, leaf_len, other);
      chk_structure();
      chk_tidy(31, "removal that empties its keeper");

      // The keeper holds a prefix, so it stays without children, and its own
      // array goes back to a leaf
      addr  = random_addr();
      empty = sibling_at(family, last - 1, addr);
      run(OpRouteAdd, 32, family, length_at(family, last - 1, 2), addr, random_fwd());
      prior = usage();
      run(OpRouteAdd, 32, family, leaf_len, empty, random_fwd());
      run(OpRouteAdd, 32, family, leaf_len, addr, random_fwd());
      empty_in_place(32, family, leaf_len, empty, last - 1);
      run(OpRouteDelete, 32, family, leaf_len, addr);
      expect_gone(32, family, addr, last, "removed leaf under a keeper with a prefix");
      expect_gone(32, family, empty, last, "empty sibling under a keeper with a prefix");
      expect_form(32, family, addr, last - 1, 1'b1, "keeper left with its prefix alone");
      expect_usage(prior, "removal that takes the keeper's last children");
      chk_around(32, family, length_at(family, last - 1, 2), addr);
      chk_structure();
      chk_tidy(32, "removal that takes the keeper's last children");

      // A full node emptied by the removal of its chain leaves an array whose
      // only other node has no child, so the copy makes it a leaf again
      addr  = random_addr();
      other = sibling_at(family, 2, addr);
      run(OpRouteAdd, 33, family, length_at(family, 3, 2), other, random_fwd());
      expect_form(33, family, other, 3, 1'b1, "leaf before its sibling's chain");
      prior = usage();
      run(OpRouteAdd, 33, family, family_width(family), addr, random_fwd());
      expect_form(33, family, other, 3, 1'b0, "full node beside a chain");
      allocs_before = node_allocs;
      run(OpRouteDelete, 33, family, family_width(family), addr);
      expect_node_allocs(allocs_before, 1, "removal of a full node beside a childless one");
      expect_gone(33, family, addr, 3, "full node of the removed chain");
      expect_form(33, family, other, 3, 1'b1, "sibling copied back as a leaf");
      expect_usage(prior, "removal of a full node beside a childless one");
      chk_around(33, family, length_at(family, 3, 2), other);
      chk_structure();
      chk_tidy(33, "removal of a full node beside a childless one");

      // The same with an empty sibling in the full array: it goes, and the
      // node that stays becomes a leaf
      addr  = random_addr();
      other = sibling_at(family, 2, addr);
      empty = cousin_at(family, 2, addr);
      run(OpRouteAdd, 34, family, length_at(family, 3, 2), other, random_fwd());
      prior = usage();
      run(OpRouteAdd, 34, family, length_at(family, 3, 2), empty, random_fwd());
      run(OpRouteAdd, 34, family, family_width(family), addr, random_fwd());
      empty_in_place(34, family, length_at(family, 3, 2), empty, 2);
      expect_form(34, family, empty, 3, 1'b0, "full node emptied in place");
      run(OpRouteDelete, 34, family, family_width(family), addr);
      expect_gone(34, family, addr, 3, "full node of the removed chain");
      expect_gone(34, family, empty, 3, "empty full node beside the chain");
      expect_form(34, family, other, 3, 1'b1, "node left alone, copied as a leaf");
      expect_usage(prior, "removal beside an empty full node");
      chk_around(34, family, length_at(family, 3, 2), other);
      chk_structure();
      chk_tidy(34, "removal beside an empty full node");
    end
  endtask

  // Address with the child index below a node on a level set to the given
  // value
  function automatic addr_t chunk_set(bit family, int unsigned level, addr_t addr,
                                      int unsigned value);
    addr_t other;
    int unsigned first;
    other = addr;
    first = (level == 0) ? 0 : length_at(family, level, 0);
    for (int unsigned bit_index = 0; bit_index < Stride; bit_index++) begin
      other[127-first-bit_index] = value[Stride-1-bit_index];
    end
    return other;
  endfunction

  // A last-level node whose child bitmap holds full-length prefixes keeps its
  // array full when a sibling is removed, and a keeper that the survey removes
  // gives back its whole array, of two leaves or of a full array of full nodes
  // emptied in place.
  task automatic test_survey_review();
    for (int family = 0; family < 2; family++) begin
      int unsigned last;
      int unsigned full_len;
      int unsigned allocs_before;
      addr_t       addr;
      addr_t       other;
      addr_t       keep;
      pool_units_t prior;
      last     = family_levels(family) - 1;
      full_len = family_width(family);

      // Full-length prefixes and inner ones in one last-level node, enough
      // for an array part, so that the node and its array are full nodes
      addr = random_addr() & prefix_mask(full_len);
      addr[127-full_len+1] = 1'b0;
      addr[127-full_len+2] = 1'b0;
      other = sibling_at(family, last - 1, addr);
      keep  = sibling_at(family, last - 2, addr);
      run(OpRouteAdd, 40, family, length_at(family, last - 1, 1), keep, random_fwd());
      for (int unsigned inner = 1; inner <= InlineSlots; inner++) begin
        run(OpRouteAdd, 40, family, length_at(family, last, inner), addr, random_fwd());
      end
      run(OpRouteAdd, 40, family, full_len, addr | (128'd1 << (128 - full_len)), random_fwd());
      run(OpRouteAdd, 40, family, full_len, addr | (128'd2 << (128 - full_len)), random_fwd());
      expect_form(40, family, addr, last, 1'b0, "last-level node with full-length prefixes");
      prior = usage();
      run(OpRouteAdd, 40, family, length_at(family, last, 1), other, random_fwd());
      expect_form(40, family, other, last, 1'b0, "sibling added to a full array");
      run(OpRouteDelete, 40, family, length_at(family, last, 1), other);
      expect_gone(40, family, other, last, "removed sibling of a full last-level node");
      expect_form(40, family, addr, last, 1'b0, "last-level node kept as a full node");
      expect_usage(prior, "removal beside a last-level node with full-length prefixes");
      for (int unsigned low = 0; low < 8; low++) begin
        check_addr(40, family, addr | (128'(low) << (128 - full_len)));
      end
      chk_around(40, family, full_len, addr | (128'd1 << (128 - full_len)));
      chk_structure();

      // Only full-length prefixes, more than an inline part holds, so the
      // node's prefix part is empty and its child bitmap is not
      addr = random_addr() & prefix_mask(full_len);
      addr[127-full_len+1] = 1'b0;
      addr[127-full_len+2] = 1'b0;
      addr[127-full_len+3] = 1'b0;
      other = sibling_at(family, last - 1, addr);
      keep  = sibling_at(family, last - 2, addr);
      run(OpRouteAdd, 41, family, length_at(family, last - 1, 1), keep, random_fwd());
      for (int unsigned low = 0; low <= InlineSlots; low++) begin
        run(OpRouteAdd, 41, family, full_len, addr | (128'(low) << (128 - full_len)),
            random_fwd());
      end
      expect_form(41, family, addr, last, 1'b0, "last-level node of full-length prefixes");
      prior = usage();
      run(OpRouteAdd, 41, family, length_at(family, last, 1), other, random_fwd());
      run(OpRouteDelete, 41, family, length_at(family, last, 1), other);
      expect_gone(41, family, other, last, "removed sibling of a node of full-length prefixes");
      expect_form(41, family, addr, last, 1'b0, "node of full-length prefixes kept full");
      expect_usage(prior, "removal beside a node of full-length prefixes");
      for (int unsigned low = 0; low < 8; low++) begin
        check_addr(41, family, addr | (128'(low) << (128 - full_len)));
      end
      chk_structure();

      // A keeper with no prefix over an array of every child, full nodes
      // because one of them has a child, all but that one emptied in place.
      // The removal of the last child's prefix removes the keeper and frees
      // its whole array.
      addr  = random_addr();
      other = sibling_at(family, last - 3, addr);
      run(OpRouteAdd, 42, family, length_at(family, last - 1, 1), other, random_fwd());
      prior = usage();
      run(OpRouteAdd, 42, family, length_at(family, last, 1), addr, random_fwd());
      for (int unsigned index = 0; index < ChildBits; index++) begin
        keep = chunk_set(family, last - 2, addr, index);
        if (keep != addr) run(OpRouteAdd, 42, family, length_at(family, last - 1, 1), keep,
                              random_fwd());
      end
      keep = chunk_set(family, last - 2, addr, 0);
      if (keep == addr) keep = chunk_set(family, last - 2, addr, 1);
      expect_form(42, family, keep, last - 1, 1'b0, "sibling in an array of full nodes");
      for (int unsigned index = 0; index < ChildBits; index++) begin
        keep = chunk_set(family, last - 2, addr, index);
        if (keep != addr) empty_in_place(42, family, length_at(family, last - 1, 1), keep, last - 2);
      end
      allocs_before = node_allocs;
      run(OpRouteDelete, 42, family, length_at(family, last, 1), addr);
      expect_node_allocs(allocs_before, 1, "removal of a keeper over a full array");
      expect_gone(42, family, addr, last - 2, "keeper over an array of emptied full nodes");
      expect_usage(prior, "removal of a keeper over an array of emptied full nodes");
      chk_around(42, family, length_at(family, last - 1, 1), other);
      chk_structure();
      chk_tidy(42, "removal of a keeper over an array of emptied full nodes");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scans of the survey and the reconversion's check
  // ---------------------------------------------------------------------------

  // The next block of a node pool is placed at an offset, in units, into a
  // free stretch of at least a line: the pool is set aside and only a block
  // of 2^order units there comes back
  task automatic place_node(int unsigned pool, int unsigned order, int unsigned offset,
                            output int unsigned base);
    int unsigned line_order;
    bit          placed;
    line_order = $clog2(2 * NodeLanes);
    wait_idle();
    while (limbo_has(pool)) @(posedge clk);
    pool_park(pool);
    placed = 1'b0;
    base   = 0;
    foreach (parked[pool][idx]) begin
      if (!placed && 32'(parked[pool][idx] >> 32) >= line_order) begin
        base   = 32'(parked[pool][idx]) + offset;
        placed = 1'b1;
      end
    end
    if (!placed) $fatal(1, "pool %0d has no free line", pool);
    unpark_at(pool, base, order);
  endtask

  // The nodes, given in child order, sit one after the other in the array at
  // the half row base, and the array starts and ends inside a line
  task automatic expect_placed(int unsigned vrf, bit family, addr_t nodes[$], int unsigned level,
                               bit leaf_want, int unsigned base, string what);
    bit          found;
    int unsigned row;
    bit          half;
    bit          leaf;
    int unsigned units;
    int unsigned first_row;
    int unsigned last_row;
    units = leaf_want ? 1 : 2;
    foreach (nodes[idx]) begin
      find_node(vrf, family, nodes[idx], level, found, row, half, leaf);
      if (!found || leaf != leaf_want) begin
        $fatal(1, "%s: node %0d on level %0d missing or not a %s", what, idx, level,
               leaf_want ? "leaf" : "full node");
      end
      if (2 * row + (leaf ? 32'(half) : 0) != base + units * idx) begin
        $fatal(1, "%s: node %0d at half row %0d, expected %0d", what, idx,
               2 * row + (leaf ? 32'(half) : 0), base + units * idx);
      end
    end
    first_row = base / 2;
    last_row  = (base + units * nodes.size() - 1) / 2;
    if (first_row % NodeLanes == 0 || last_row % NodeLanes == NodeLanes - 1) begin
      $fatal(1, "%s: rows %0d to %0d do not start and end inside a line", what, first_row,
             last_row);
    end
  endtask

  // The first command is sent, and once the walk has taken it the next one
  // is held back until a copier takes a scan job, so that it arrives during
  // the scan. Both are waited for, and the scans are logged from the first.
  task automatic send_over_scan(cmd_t first, cmd_t next);
    int unsigned limit;
    scan_log.delete();
    send(first);
    limit = cycle + 20000;
    while (cmd_queue.size() != 0) begin
      @(posedge clk);
      if (cycle > limit) $fatal(1, "the first command was never taken");
    end
    cmd_hold_for_scan = 1'b1;
    send(next);
    wait_idle();
    if (cmd_hold_for_scan || scan_log.size() == 0) $fatal(1, "no scan job was taken");
  endtask

  // The first scan of a send_over_scan, against its level, node count and
  // line reads
  function automatic scan_record_t expect_scan(int unsigned level, int unsigned nodes,
                                               int unsigned line_reads, string what);
    scan_record_t rec;
    rec = scan_log[0];
    $display("SCAN %s: level %0d, %0d nodes, %0d line reads, %0d walk reads, %0d command waits",
             what, rec.level, rec.nodes, rec.line_reads, rec.walk_reads, rec.cmd_waits);
    if (rec.level != level || rec.nodes != nodes || rec.line_reads > line_reads) begin
      $fatal(1, "%s: scan on level %0d streamed %0d nodes in %0d line reads, %s", what, rec.level,
             rec.nodes, rec.line_reads, $sformatf(
             "expected level %0d, %0d nodes and at most %0d reads", level, nodes, line_reads));
    end
    return rec;
  endfunction

  // Surveys of keeper arrays that start and end inside a line, of full nodes
  // and of leaves, and of arrays of 64 full nodes and 64 leaves. The next
  // command arrives during each survey's scan and waits, because the walk is
  // held until the plan is counted, so no walk reads during the scan.
  task automatic test_scan_survey();
    scan_record_t rec;
    for (int family = 0; family < 2; family++) begin
      int unsigned vrf;
      int unsigned base;
      int unsigned first;
      addr_t       a;
      addr_t       x;
      addr_t       y;
      addr_t       z;
      addr_t       trio[$];
      vrf = 56 + family;

      // Three full nodes in rows 4 to 6 of a line. The removed node is the
      // first, the third was emptied in place and goes as well, and the
      // second is copied back as a leaf.
      a     = random_addr();
      first = key_chunk(family, a, 2) & ~32'd3;
      x     = with_chunk(family, 2, a, first);
      y     = with_chunk(family, 2, a, first + 1);
      z     = with_chunk(family, 2, a, first + 2);
      run(OpRouteAdd, vrf, family, length_at(family, 3, 2), y, random_fwd());
      run(OpRouteAdd, vrf, family, length_at(family, 3, 2), z, random_fwd());
      place_node(2, 3, NodeLanes, base);
      run(OpRouteAdd, vrf, family, length_at(family, 4, 1), x, random_fwd());
      pool_unpark(2);
      trio = '{x, y, z};
      expect_placed(vrf, family, trio, 3, 1'b0, base, "full nodes inside a line");
      empty_in_place(vrf, family, length_at(family, 3, 2), z, 2);
      send_over_scan(make_cmd(OpRouteDelete, vrf, family, length_at(family, 4, 1), x, '0),
                     make_cmd(OpRouteAdd, vrf, family, length_at(family, 3, 4), y, random_fwd()));
      rec = expect_scan(3, 2, 1, "survey of full nodes inside a line");
      if (rec.cmd_waits == 0) $fatal(1, "the next command did not arrive during the survey");
      if (rec.walk_reads != 0) $fatal(1, "%0d walk reads during the survey", rec.walk_reads);
      expect_gone(vrf, family, x, 3, "removed full node inside a line");
      expect_gone(vrf, family, z, 3, "empty full node inside a line");
      expect_form(vrf, family, y, 3, 1'b1, "full node inside a line copied as a leaf");
      chk_around(vrf, family, length_at(family, 3, 4), y);
      chk_around(vrf, family, length_at(family, 4, 1), x);
      chk_structure();
      chk_tidy(vrf, "survey of full nodes inside a line");

      // Three leaves in half rows 4 to 6. The removed leaf is the first, so
      // the survey starts on the upper half of row 2.
      a     = random_addr();
      first = key_chunk(family, a, 3) & ~32'd3;
      x     = with_chunk(family, 3, a, first);
      y     = with_chunk(family, 3, a, first + 1);
      z     = with_chunk(family, 3, a, first + 2);
      run(OpRouteAdd, vrf, family, length_at(family, 4, 2), x, random_fwd());
      run(OpRouteAdd, vrf, family, length_at(family, 4, 2), y, random_fwd());
      place_node(3, 2, 4, base);
      run(OpRouteAdd, vrf, family, length_at(family, 4, 2), z, random_fwd());
      pool_unpark(3);
      trio = '{x, y, z};
      expect_placed(vrf, family, trio, 4, 1'b1, base, "leaves inside a line");
      send_over_scan(make_cmd(OpRouteDelete, vrf, family, length_at(family, 4, 2), x, '0),
                     make_cmd(OpRouteAdd, vrf, family, length_at(family, 4, 3), y, random_fwd()));
      rec = expect_scan(4, 2, 1, "survey of leaves inside a line");
      if (rec.cmd_waits == 0) $fatal(1, "the next command did not arrive during the survey");
      if (rec.walk_reads != 0) $fatal(1, "%0d walk reads during the survey", rec.walk_reads);
      expect_gone(vrf, family, x, 4, "removed leaf inside a line");
      expect_form(vrf, family, y, 4, 1'b1, "leaf kept by the survey");
      expect_form(vrf, family, z, 4, 1'b1, "leaf kept by the survey");
      chk_around(vrf, family, length_at(family, 4, 3), y);
      chk_around(vrf, family, length_at(family, 4, 2), z);
      chk_structure();
      chk_tidy(vrf, "survey of leaves inside a line");
    end

    // 64 full nodes, of which the one with a child is removed and two were
    // emptied in place, so the other 61 are copied as leaves
    begin
      int unsigned removed;
      addr_t       a;
      addr_t       nodes[$];
      a       = random_addr();
      removed = $urandom_range(ChildBits - 1, 0);
      nodes.delete();
      for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
        nodes.push_back(with_chunk(0, 2, a, chunk));
        if (chunk != removed) begin
          run(OpRouteAdd, 58, 0, length_at(0, 3, 2), nodes[chunk], random_fwd());
        end
      end
      run(OpRouteAdd, 58, 0, length_at(0, 4, 1), nodes[removed], random_fwd());
      expect_form(58, 0, nodes[(removed + 1) % ChildBits], 3, 1'b0, "node of 64 full nodes");
      empty_in_place(58, 0, length_at(0, 3, 2), nodes[(removed + 5) % ChildBits], 2);
      empty_in_place(58, 0, length_at(0, 3, 2), nodes[(removed + 40) % ChildBits], 2);
      send_over_scan(make_cmd(OpRouteDelete, 58, 0, length_at(0, 4, 1), nodes[removed], '0),
                     make_cmd(OpRouteAdd, 58, 0, length_at(0, 3, 4),
                              nodes[(removed + 1) % ChildBits], random_fwd()));
      rec = expect_scan(3, ChildBits - 1, ChildBits * 2 / (2 * NodeLanes),
                        "survey of 64 full nodes");
      if (rec.cmd_waits == 0) $fatal(1, "the next command did not arrive during the survey");
      if (rec.walk_reads != 0) $fatal(1, "%0d walk reads during the survey", rec.walk_reads);
      expect_gone(58, 0, nodes[removed], 3, "removed node of 64");
      expect_gone(58, 0, nodes[(removed + 5) % ChildBits], 3, "empty node of 64");
      expect_gone(58, 0, nodes[(removed + 40) % ChildBits], 3, "empty node of 64");
      foreach (nodes[idx]) begin
        if (idx != removed && idx != (removed + 5) % ChildBits
            && idx != (removed + 40) % ChildBits) begin
          expect_form(58, 0, nodes[idx], 3, 1'b1, "node of 64 copied as a leaf");
        end
      end
      chk_all(200);
      chk_structure();
      chk_tidy(58, "survey of 64 full nodes");
    end

    // 64 leaves, one of which is removed
    begin
      int unsigned removed;
      addr_t       a;
      addr_t       nodes[$];
      a       = random_addr();
      removed = $urandom_range(ChildBits - 1, 0);
      nodes.delete();
      for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
        nodes.push_back(with_chunk(1, 3, a, chunk));
        run(OpRouteAdd, 59, 1, length_at(1, 4, 2), nodes[chunk], random_fwd());
      end
      send_over_scan(make_cmd(OpRouteDelete, 59, 1, length_at(1, 4, 2), nodes[removed], '0),
                     make_cmd(OpRouteAdd, 59, 1, length_at(1, 4, 3),
                              nodes[(removed + 1) % ChildBits], random_fwd()));
      rec = expect_scan(4, ChildBits - 1, ChildBits / (2 * NodeLanes), "survey of 64 leaves");
      if (rec.cmd_waits == 0) $fatal(1, "the next command did not arrive during the survey");
      if (rec.walk_reads != 0) $fatal(1, "%0d walk reads during the survey", rec.walk_reads);
      expect_gone(59, 1, nodes[removed], 4, "removed leaf of 64");
      foreach (nodes[idx]) begin
        if (idx != removed) expect_form(59, 1, nodes[idx], 4, 1'b1, "leaf of 64 kept");
      end
      chk_all(200);
      chk_structure();
      chk_tidy(59, "survey of 64 leaves");
    end
  endtask

  // Reconversion checks of parent arrays that start and end inside a line
  // and of an array of 64 full nodes. The walk of the next command reads
  // during the check's scan, and it is repeated after the second commit.
  task automatic test_scan_reconvert();
    scan_record_t rec;
    int unsigned  converted;
    int unsigned  repeats;
    for (int family = 0; family < 2; family++) begin
      int unsigned vrf;
      int unsigned base;
      int unsigned first;
      addr_t       p;
      addr_t       q;
      addr_t       r;
      addr_t       trio[$];
      vrf = 60 + family;

      // Three full nodes in rows 4 to 6 of a line. The first loses its
      // child, and the array goes back to leaves.
      p     = random_addr();
      first = key_chunk(family, p, 1) & ~32'd3;
      q     = with_chunk(family, 1, p, first + 1);
      r     = with_chunk(family, 1, p, first + 2);
      p     = with_chunk(family, 1, p, first);
      run(OpRouteAdd, vrf, family, length_at(family, 2, 3), p, random_fwd());
      run(OpRouteAdd, vrf, family, length_at(family, 2, 3), q, random_fwd());
      run(OpRouteAdd, vrf, family, length_at(family, 2, 3), r, random_fwd());
      place_node(1, 3, NodeLanes, base);
      run(OpRouteAdd, vrf, family, length_at(family, 3, 1), p, random_fwd());
      pool_unpark(1);
      trio = '{p, q, r};
      expect_placed(vrf, family, trio, 2, 1'b0, base, "parent array inside a line");
      converted = reconversions;
      repeats   = walk_repeats;
      send_over_scan(make_cmd(OpRouteDelete, vrf, family, length_at(family, 3, 1), p, '0),
                     make_cmd(OpRouteAdd, vrf, family, length_at(family, 2, 4), q, random_fwd()));
      rec = expect_scan(2, 3, 1, "check of a parent array inside a line");
      if (rec.walk_reads == 0) $fatal(1, "no walk read during the check's scan");
      expect_reconversions(converted, 1, "parent array inside a line");
      if (walk_repeats == repeats) $fatal(1, "no walk was repeated after the reconversion");
      expect_form(vrf, family, p, 2, 1'b1, "keeper after the reconversion");
      expect_form(vrf, family, q, 2, 1'b1, "node that gained a prefix during the check");
      expect_form(vrf, family, r, 2, 1'b1, "third node after the reconversion");
      chk_around(vrf, family, length_at(family, 2, 4), q);
      chk_around(vrf, family, length_at(family, 3, 1), p);
      chk_structure();
      chk_tidy(vrf, "check of a parent array inside a line");
    end

    // 64 full nodes, one of which loses its child
    begin
      int unsigned keeper;
      pool_units_t prior;
      addr_t       a;
      addr_t       nodes[$];
      a      = random_addr();
      keeper = $urandom_range(ChildBits - 1, 0);
      nodes.delete();
      for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
        nodes.push_back(with_chunk(0, 1, a, chunk));
        run(OpRouteAdd, 62, 0, length_at(0, 2, 3), nodes[chunk], random_fwd());
      end
      wait_idle();
      repeat (2 * RetireDelay) @(posedge clk);
      prior = usage();
      run(OpRouteAdd, 62, 0, length_at(0, 3, 1), nodes[keeper], random_fwd());
      expect_form(62, 0, nodes[keeper], 2, 1'b0, "node of 64 with a child");
      converted = reconversions;
      repeats   = walk_repeats;
      send_over_scan(make_cmd(OpRouteDelete, 62, 0, length_at(0, 3, 1), nodes[keeper], '0),
                     make_cmd(OpRouteAdd, 62, 0, length_at(0, 2, 4),
                              nodes[(keeper + 1) % ChildBits], random_fwd()));
      rec = expect_scan(2, ChildBits, ChildBits * 2 / (2 * NodeLanes), "check of 64 full nodes");
      if (rec.walk_reads == 0) $fatal(1, "no walk read during the check's scan");
      expect_reconversions(converted, 1, "array of 64 full nodes");
      if (walk_repeats == repeats) $fatal(1, "no walk was repeated after the reconversion");
      foreach (nodes[idx]) expect_form(62, 0, nodes[idx], 2, 1'b1, "node of 64 after the check");
      wait_idle();
      repeat (2 * RetireDelay) @(posedge clk);
      expect_usage(prior, "array of 64 back to leaves");
      chk_all(200);
      chk_structure();
      chk_tidy(62, "check of 64 full nodes");
    end
  endtask

  // Every lookup across back-to-back commits sees the old or the new match
  task automatic test_atomic();
    random_commands(600, 2, 1'b0);
    if (walker_checks < 1000)
      $fatal(1, "only %0d lookups were checked across commits", walker_checks);
  endtask

  int unsigned random_count;
  int unsigned random_vrfs;

  task automatic test_random();
    random_commands(random_count, random_vrfs, 1'b0);
  endtask

  task automatic test_rate();
    random_commands(random_count, random_vrfs, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Reclaim of pruned subtrees
  // ---------------------------------------------------------------------------

  // Clocks from the reclaim walk's start to its last free, and its reads
  int unsigned reclaim_clocks = 0;
  int unsigned reclaim_reads = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_reclaim.state_q == u_dut.u_reclaim.RecRun) reclaim_clocks++;
    if (rst_n && (u_dut.reclaim_mnt_gnt & ~Levels'(1)) != '0) reclaim_reads++;
  end

  // Units the engine holds in each pool, as the allocator model counts them
  function automatic void pool_usage(output int unsigned usage[PoolCount]);
    foreach (usage[pool]) begin
      usage[pool] = 0;
      foreach (allocated[pool][base]) usage[pool] += held_units(allocated[pool][base]);
    end
  endfunction

  function automatic void usage_compare(int unsigned want[PoolCount], string what);
    int unsigned got[PoolCount];
    pool_usage(got);
    foreach (got[pool]) begin
      if (got[pool] != want[pool]) begin
        $fatal(1, "%s: pool %0d holds %0d units, expected %0d", what, pool, got[pool], want[pool]);
      end
    end
  endfunction

  function automatic addr_t v4(bit [31:0] addr);
    return {addr, 96'd0};
  endfunction

  task automatic add_v4(int unsigned vrf, bit [31:0] addr, int unsigned len);
    cmd_t c;
    c = make_cmd(OpRouteAdd, vrf, 1'b0, len, v4(addr), random_fwd());
    if (!route_present(vrf, 1'b0, len, c.addr)) send(c);
  endtask

  task automatic add_v6(int unsigned vrf, addr_t addr, int unsigned len);
    cmd_t c;
    c = make_cmd(OpRouteAdd, vrf, 1'b1, len, addr, random_fwd());
    if (!route_present(vrf, 1'b1, len, c.addr)) send(c);
  endtask

  // Routes of every level under 10.0.0.0/8: an array prefix part in the /8
  // node, inline leaves, a full-node array of 20 /14 nodes (40 units, held as
  // 64), a leaf array of 40 /20 leaves, full nodes down to the last level and
  // a last-level node of 70 prefixes, whose 35 result words are held as 64
  task automatic build_v4_subtree(int unsigned vrf, int unsigned size);
    add_v4(vrf, 32'h0a00_0000, 8);
    for (int len = 9; len <= 13; len++) add_v4(vrf, 32'h0a00_0000 | (32'h1 << (32 - len)), len);
    for (int idx = 0; idx < 20; idx++) begin
      bit [31:0] slash14;
      slash14 = 32'h0a00_0000 | (32'(idx) << 18);
      add_v4(vrf, slash14, 14);
      if (idx < 8) begin
        add_v4(vrf, slash14 | 32'h0001_0000, 16);
        add_v4(vrf, slash14 | 32'h0000_2400, 22);
        add_v4(vrf, slash14 | 32'h0000_2500, 24);
      end
    end
    for (int idx = 0; idx < size; idx++) add_v4(vrf, 32'h0a04_0000 | (32'(idx) << 12), 20);
    for (int idx = 0; idx < 3; idx++) add_v4(vrf, 32'h0a05_1000 | (32'(idx) << 8), 24);
    for (int idx = 0; idx < 5; idx++) add_v4(vrf, 32'h0a05_2000 | (32'(idx) << 9), 23);
    add_v4(vrf, 32'h0a06_0700, 30);
    for (int idx = 0; idx < 64 && idx < size + 24; idx++) add_v4(vrf, 32'h0a07_0840 | 32'(idx), 32);
    for (int len = 26; len <= 31; len++) add_v4(vrf, 32'h0a07_0840, len);
    wait_idle();
  endtask

  // Routes under 2001:db8::/32 down to /64 on the last level
  task automatic build_v6_subtree(int unsigned vrf);
    addr_t base;
    base = 128'h2001_0db8_0000_0000_0000_0000_0000_0000;
    add_v6(vrf, base, 32);
    for (int idx = 0; idx < 6; idx++) add_v6(vrf, base | (128'(idx) << 80), 48);
    for (int len = 49; len <= 53; len++) add_v6(vrf, base | (128'd1 << 80) | (128'd1 << (128 - len)), len);
    for (int idx = 0; idx < 12; idx++) add_v6(vrf, base | (128'd2 << 80) | (128'(idx) << 64), 64);
    for (int idx = 0; idx < 3; idx++) add_v6(vrf, base | (128'd3 << 80) | (128'(idx) << 72), 56);
    add_v6(vrf, base | (128'd4 << 80) | (128'h5a << 64), 62);
    wait_idle();
  endtask

  // A prune gives back every block of the subtrees it detaches, and the pools
  // hold what they held before those routes were added
  task automatic test_reclaim();
    int unsigned held_before[PoolCount];
    int unsigned leak_before;
    int unsigned frees_before;
    // Siblings that keep the pruned nodes' own arrays in the same form
    add_v4(20, 32'h0b00_0000, 8);
    add_v4(20, 32'h0b01_0000, 16);
    add_v6(20, 128'h2001_0db9_0000_0000_0000_0000_0000_0000, 32);
    add_v6(20, 128'h2001_0db9_0001_0000_0000_0000_0000_0000, 48);
    wait_idle();
    pool_usage(held_before);
    leak_before = leak_count;
    for (int round = 0; round < 2; round++) begin
      build_v4_subtree(20, (round == 0) ? 40 : 6);
      build_v6_subtree(20);
      chk_all(200);
      chk_structure();
      perr_seen.delete();
      frees_before = free_count;
      detach_words = 0;
      reclaim_clocks = 0;
      reclaim_reads = 0;
      run(OpRoutePrune, 20, 0, 8, v4(32'h0a00_0000));
      run(OpRoutePrune, 20, 1, 32, 128'h2001_0db8_0000_0000_0000_0000_0000_0000);
      wait_idle();
      $display("RECLAIM round %0d: %0d detached words, %0d reads, %0d frees, %0d clocks", round,
               detach_words, reclaim_reads, free_count - frees_before, reclaim_clocks);
      if (reclaim_reads != detach_words) $fatal(1, "the walk read %0d words", reclaim_reads);
      usage_compare(held_before, "after the prunes");
      if (leak_count != leak_before) $fatal(1, "leak count moved to %0d", leak_count);
      if (perr_seen.size() != 0) $fatal(1, "parity reported on a healthy subtree");
      chk_all(100);
      chk_structure();
    end
  endtask

  // A bad word in a detached subtree: everything else comes back, and the
  // blocks under the word stay allocated and count in the leak
  // A free record with good parity in place of a node's prefix part. The node
  // must name no block, so that nothing is lost with it.
  task automatic plant_record(int unsigned level, int unsigned row, bit half, bit leaf);
    bit [MntDataWidth-1:0] word;
    bit [   HalfWidth-1:0] record;
    gbl_node_t             node;
    word = mem_read(level, row);
    node = gbl_node_t'(word[NodeWidth-1:0]);
    record = '0;
    record[ResultPtrWidth-1:0] = '1;
    record[HalfWidth-1] = ^record[LeafWidth-1:0];
    if (leaf) begin
      if (!half_inline(word[half*HalfWidth+:HalfWidth])) $fatal(1, "record: leaf not inline");
      word[half*HalfWidth+:HalfWidth] = record;
    end else begin
      if (!half_inline(word[HalfWidth-1:0]) || node.child_bitmap != '0) begin
        $fatal(1, "record: node names a block");
      end
      word[LeafWidth-1:0] = record[LeafWidth-1:0];
      word[RowWidth-1] = 1'b0;
      word[RowWidth-1] = ^word[RowWidth-1:0];
    end
    poke(level, row, word);
  endtask

  task automatic test_reclaim_parity();
    int unsigned held_before[PoolCount];
    int unsigned leak_before;
    bit          found;
    int unsigned row;
    bit          half;
    bit          leaf;
    add_v4(21, 32'h0b00_0000, 8);
    add_v4(21, 32'h0b01_0000, 16);
    wait_idle();
    for (int round = 0; round < 4; round++) begin
      bit [31:0] at;
      int unsigned level;
      pool_usage(held_before);
      build_v4_subtree(21, 12);
      // A full node with children, a node of the leaf array, a last-level
      // node with a large result array, and a free record in place of a node
      // that names no block
      case (round)
        0: begin
          at    = 32'h0a04_0000;
          level = 3;
        end
        1: begin
          at    = 32'h0a05_1000;
          level = 4;
        end
        2: begin
          at    = 32'h0a07_0840;
          level = 5;
        end
        default: begin
          at    = 32'h0a04_5000;
          level = 4;
        end
      endcase
      find_node(21, 0, v4(at), level, found, row, half, leaf);
      if (!found) $fatal(1, "round %0d: node not found", round);
      if (round < 3) corrupt(level, row, half, leaf);
      else plant_record(level, row, half, leaf);
      perr_seen.delete();
      perr_expect.delete();
      leak_before = leak_expect;
      foreach (leak_pool_units[pool]) leak_pool_units[pool] = 0;
      run(OpRoutePrune, 21, 0, 8, v4(32'h0a00_0000));
      wait_idle();
      repeat (4) @(posedge clk);
      $display("RECLAIM_PARITY round %0d: level %0d row %0d, %0d units leaked", round, level, row,
               leak_expect - leak_before);
      if (leak_expect == leak_before && round != 1 && round != 3) begin
        $fatal(1, "round %0d: nothing leaked", round);
      end
      if (leak_count != leak_expect) begin
        $fatal(1, "round %0d: leak count %0d, expected %0d", round, leak_count, leak_expect);
      end
      if (perr_seen.size() != 1 || perr_expect.size() != 1 || perr_seen[0] != perr_expect[0]) begin
        $fatal(1, "round %0d: %0d parity reports, expected table %0d row %0d", round,
               perr_seen.size(), TblNode0 + level, row);
      end
      // Only the blocks under the bad word are still held
      foreach (held_before[pool]) held_before[pool] += leak_pool_units[pool];
      usage_compare(held_before, "after a prune over a bad word");
      chk_structure();
      chk_all(100);
    end
  endtask

  // Reset in the middle of a reclaim walk leaves the engine idle and ready
  task automatic test_reclaim_reset();
    for (int round = 0; round < 3; round++) begin
      int unsigned limit;
      build_v4_subtree(22, 24);
      srv_issue(make_cmd(OpRoutePrune, 22, 0, 8, v4(32'h0a00_0000), '0));
      limit = cycle + 20000;
      while (u_dut.u_reclaim.state_q != u_dut.u_reclaim.RecRun) begin
        @(posedge clk);
        if (cycle > limit) $fatal(1, "round %0d: the reclaim walk never started", round);
      end
      repeat ($urandom_range(400 * (round + 1), 1)) @(posedge clk);
      if (!u_dut.u_reclaim.busy_o) $fatal(1, "round %0d: the walk ended before the reset", round);
      rst_n <= 1'b0;
      @(posedge clk);
      cmd_queue.delete();
      pending.delete();
      cmd_valid <= 1'b0;
      repeat (3) @(posedge clk);
      if (u_dut.u_reclaim.busy_o || free_valid || eng_req != '0) begin
        $fatal(1, "round %0d: the walk still runs in reset", round);
      end
      rst_n <= 1'b1;
      // The block starts over from empty tables after a reset
      busy_on = 1'b0;
      foreach (mirror[key]) begin
        if (mirror[key] != '0) poke(key >> 32, key & 32'hffff_ffff, '0);
      end
      alloc_reset();
      routes.delete();
      undo_log.delete();
      pending.delete();
      for (int pool = 0; pool < PoolCount; pool++) leaked[pool].delete();
      leak_expect = leak_count;
      busy_on = 1'b1;
      if (leak_count != 0) $fatal(1, "round %0d: leak count %0d after reset", round, leak_count);
      begin
        int unsigned held_before[PoolCount];
        add_v4(22, 32'h0b00_0000, 8);
        add_v4(22, 32'h0b01_0000, 16);
        wait_idle();
        pool_usage(held_before);
        build_v4_subtree(22, 4);
        run(OpRoutePrune, 22, 0, 8, v4(32'h0a00_0000));
        wait_idle();
        usage_compare(held_before, "after a prune following reset");
      end
      chk_structure();
    end
  endtask

  // Address with the given chunk on a level, so that its node on the next
  // level is that child of its parent
  function automatic addr_t with_chunk(bit family, int unsigned level, addr_t addr,
                                       int unsigned chunk);
    addr_t other;
    int unsigned first;
    other = addr;
    first = length_at(family, level, 0);
    for (int unsigned idx = 0; idx < Stride; idx++) begin
      other[127-first-idx] = (chunk >> (Stride - 1 - idx)) & 1;
    end
    return other;
  endfunction

  // Reconversions seen since a count, and the figure expected
  task automatic expect_reconversions(int unsigned from, int unsigned want, string what);
    if (reconversions - from != want) begin
      $fatal(1, "%s: %0d reconversions, expected %0d", what, reconversions - from, want);
    end
  endtask

  // An array of full nodes on a level whose children go one by one. The
  // array is copied back as leaves by the delete that leaves none of its
  // nodes a child, and the pools return to their figure with leaves. A bad
  // sibling word or a full node bank skips the copy, and the command still
  // completes ok.
  task automatic test_reconvert();
    pool_units_t prior;
    int unsigned converted;
    int unsigned allocs_before;
    addr_t       base;
    addr_t       nodes[$];
    bit          found;
    int unsigned row;
    bit          half;
    bit          leaf;

    // An array of two under a root entry and one of three, an odd count of
    // leaves, under a level-1 node, both families
    for (int family = 0; family < 2; family++) begin
      for (int unsigned level = 1; level <= 2; level++) begin
        int unsigned vrf;
        addr_t a;
        addr_t b;
        addr_t c;
        vrf = 40 + 2 * family + level;
        a = random_addr();
        b = sibling_at(family, level - 1, a);
        c = with_chunk(family, 1, a, key_chunk(family, a, 1) ^ 1);
        run(OpRouteAdd, vrf, family, length_at(family, level, 3), a, random_fwd());
        run(OpRouteAdd, vrf, family, length_at(family, level, 3), b, random_fwd());
        if (level == 2) run(OpRouteAdd, vrf, family, length_at(family, level, 3), c, random_fwd());
        expect_form(vrf, family, a, level, 1'b1, "node of a new array of two");
        prior = usage();
        run(OpRouteAdd, vrf, family, length_at(family, level + 1, 1), a, random_fwd());
        run(OpRouteAdd, vrf, family, length_at(family, level + 1, 1), b, random_fwd());
        expect_form(vrf, family, b, level, 1'b0, "node with a child");
        // The sibling still has a child, so the array stays
        converted = reconversions;
        run(OpRouteDelete, vrf, family, length_at(family, level + 1, 1), a);
        expect_reconversions(converted, 0, "keeper beside a sibling with a child");
        expect_form(vrf, family, a, level, 1'b0, "keeper beside a sibling with a child");
        chk_around(vrf, family, length_at(family, level, 3), a);
        chk_structure();
        // The last child goes and the array is copied back as leaves
        allocs_before = node_allocs;
        run(OpRouteDelete, vrf, family, length_at(family, level + 1, 1), b);
        expect_reconversions(converted, 1, "last child of an array of two or three");
        expect_node_allocs(allocs_before, 1, "reconversion of an array of two or three");
        expect_form(vrf, family, a, level, 1'b1, "sibling after the reconversion");
        expect_form(vrf, family, b, level, 1'b1, "keeper after the reconversion");
        if (level == 2) expect_form(vrf, family, c, level, 1'b1, "third node of the array");
        wait_idle();
        repeat (2 * RetireDelay) @(posedge clk);
        expect_usage(prior, "array of two or three back to leaves");
        chk_around(vrf, family, length_at(family, level, 3), a);
        chk_around(vrf, family, length_at(family, level, 3), b);
        chk_around(vrf, family, length_at(family, level + 1, 1), b);
        chk_structure();
      end
    end

    // An array of 64 full nodes on level 2, whose children go in random order
    base = random_addr();
    nodes.delete();
    for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
      nodes.push_back(with_chunk(0, 1, base, chunk));
      run(OpRouteAdd, 50, 0, length_at(0, 2, 3), nodes[chunk], random_fwd());
    end
    prior = usage();
    nodes.shuffle();
    foreach (nodes[idx]) run(OpRouteAdd, 50, 0, length_at(0, 3, 1), nodes[idx], random_fwd());
    expect_form(50, 0, nodes[0], 2, 1'b0, "node of an array of 64 with children");
    nodes.shuffle();
    converted = reconversions;
    foreach (nodes[idx]) begin
      run(OpRouteDelete, 50, 0, length_at(0, 3, 1), nodes[idx]);
      if (idx + 1 < nodes.size()) begin
        expect_reconversions(converted, 0, "array of 64 with a child left");
      end
    end
    expect_reconversions(converted, 1, "last child of an array of 64");
    foreach (nodes[idx]) expect_form(50, 0, nodes[idx], 2, 1'b1, "node of an array of 64");
    wait_idle();
    repeat (2 * RetireDelay) @(posedge clk);
    expect_usage(prior, "array of 64 back to leaves");
    chk_all(200);
    chk_structure();

    // A bad sibling word: the row is reported, the array stays, and the
    // delete completes ok
    for (int unsigned round = 0; round < 2; round++) begin
      addr_t a;
      addr_t b;
      a = random_addr();
      b = sibling_at(0, 1, a);
      run(OpRouteAdd, 51, 0, length_at(0, 2, 3), a, random_fwd());
      run(OpRouteAdd, 51, 0, length_at(0, 2, 3), b, random_fwd());
      prior = usage();
      run(OpRouteAdd, 51, 0, length_at(0, 3, 1), a, random_fwd());
      wait_idle();
      find_node(51, 0, b, 2, found, row, half, leaf);
      if (!found || leaf) $fatal(1, "round %0d: sibling is no full node", round);
      corrupt(2, row, half, leaf);
      allow_perr = 1'b1;
      perr_seen.delete();
      converted = reconversions;
      run(OpRouteDelete, 51, 0, length_at(0, 3, 1), a);
      wait_idle();
      repeat (4) @(posedge clk);
      if (last_status != StOk) $fatal(1, "delete beside a bad sibling gave %s", last_status.name());
      expect_reconversions(converted, 0, "array with a bad sibling");
      if (perr_seen.size() != 1 || perr_seen[0].table_id != TblNode0 + 2
          || perr_seen[0].addr != row) begin
        $fatal(1, "round %0d: %0d parity reports, expected level 2 row %0d", round,
               perr_seen.size(), row);
      end
      expect_form(51, 0, a, 2, 1'b0, "keeper beside a bad sibling");
      chk_structure();
      allow_perr = 1'b0;
      // With the word repaired, the next keeper to lose its last child
      // converts the array
      corrupt(2, row, half, leaf);
      run(OpRouteAdd, 51, 0, length_at(0, 3, 1), b, random_fwd());
      run(OpRouteDelete, 51, 0, length_at(0, 3, 1), b);
      expect_reconversions(converted, 1, "array after its bad word was repaired");
      wait_idle();
      repeat (2 * RetireDelay) @(posedge clk);
      expect_usage(prior, "array back to leaves after a repair");
      run(OpRouteDelete, 51, 0, length_at(0, 2, 3), a);
      run(OpRouteDelete, 51, 0, length_at(0, 2, 3), b);
      chk_structure();
    end

    // The next command's walk reads the parent's row while the reconversion
    // runs, and is repeated after the second commit
    begin
      addr_t a;
      addr_t b;
      int unsigned repeats;
      cmd_t c;
      a = random_addr();
      b = sibling_at(0, 1, a);
      run(OpRouteAdd, 54, 0, length_at(0, 2, 3), a, random_fwd());
      run(OpRouteAdd, 54, 0, length_at(0, 2, 3), b, random_fwd());
      run(OpRouteAdd, 54, 0, length_at(0, 3, 1), a, random_fwd());
      wait_idle();
      converted = reconversions;
      repeats = walk_repeats;
      send(make_cmd(OpRouteDelete, 54, 0, length_at(0, 3, 1), a, '0));
      c = make_cmd(OpRouteAdd, 54, 0, length_at(0, 3, 1), b, random_fwd());
      send(c);
      wait_idle();
      expect_reconversions(converted, 1, "reconversion under the next walk");
      if (walk_repeats == repeats) $fatal(1, "no walk was repeated after the reconversion");
      expect_form(54, 0, b, 2, 1'b0, "node that gained a child after the reconversion");
      expect_form(54, 0, a, 2, 1'b0, "sibling of a node that gained a child");
      chk_around(54, 0, length_at(0, 3, 1), b);
      chk_around(54, 0, length_at(0, 2, 3), a);
      chk_structure();
    end

    // A full node bank: the copy finds no block and is skipped
    begin
      addr_t a;
      addr_t b;
      int unsigned refused;
      a = random_addr();
      b = sibling_at(0, 1, a);
      run(OpRouteAdd, 52, 0, length_at(0, 2, 3), a, random_fwd());
      run(OpRouteAdd, 52, 0, length_at(0, 2, 3), b, random_fwd());
      run(OpRouteAdd, 52, 0, length_at(0, 3, 1), a, random_fwd());
      wait_idle();
      repeat (2 * RetireDelay) @(posedge clk);
      prior = usage();
      refused = reconvert_refusals;
      converted = reconversions;
      pool_park(1);
      run(OpRouteDelete, 52, 0, length_at(0, 3, 1), a);
      wait_idle();
      pool_unpark(1);
      if (last_status != StOk) $fatal(1, "delete on a full node bank gave %s", last_status.name());
      if (reconvert_refusals != refused + 1) $fatal(1, "the reconversion met no refusal");
      expect_reconversions(converted, 0, "array on a full node bank");
      expect_form(52, 0, a, 2, 1'b0, "keeper on a full node bank");
      expect_form(52, 0, b, 2, 1'b0, "sibling on a full node bank");
      chk_around(52, 0, length_at(0, 2, 3), a);
      chk_structure();
    end
  endtask

  // Reset in the middle of a reconversion leaves the engine idle and ready
  task automatic test_reconvert_reset();
    for (int round = 0; round < 3; round++) begin
      int unsigned limit;
      addr_t a;
      addr_t b;
      a = random_addr();
      b = sibling_at(0, 1, a);
      run(OpRouteAdd, 53, 0, length_at(0, 2, 3), a, random_fwd());
      run(OpRouteAdd, 53, 0, length_at(0, 2, 3), b, random_fwd());
      run(OpRouteAdd, 53, 0, length_at(0, 3, 1), a, random_fwd());
      wait_idle();
      srv_issue(make_cmd(OpRouteDelete, 53, 0, length_at(0, 3, 1), a, '0));
      limit = cycle + 20000;
      while (!u_dut.reconvert_busy) begin
        @(posedge clk);
        if (cycle > limit) $fatal(1, "round %0d: the reconversion never started", round);
      end
      repeat ($urandom_range(20 * (round + 1), 1)) @(posedge clk);
      if (!u_dut.reconvert_busy) $fatal(1, "round %0d: the job ended before the reset", round);
      rst_n <= 1'b0;
      @(posedge clk);
      cmd_queue.delete();
      pending.delete();
      cmd_valid <= 1'b0;
      repeat (3) @(posedge clk);
      if (u_dut.reconvert_busy || free_valid || alloc_valid || eng_req != '0) begin
        $fatal(1, "round %0d: the reconversion still runs in reset", round);
      end
      rst_n <= 1'b1;
      // The block starts over from empty tables after a reset
      busy_on = 1'b0;
      foreach (mirror[key]) begin
        if (mirror[key] != '0) poke(key >> 32, key & 32'hffff_ffff, '0);
      end
      alloc_reset();
      routes.delete();
      undo_log.delete();
      pending.delete();
      for (int pool = 0; pool < PoolCount; pool++) leaked[pool].delete();
      busy_on = 1'b1;
      begin
        pool_units_t prior;
        int unsigned converted;
        run(OpRouteAdd, 53, 0, length_at(0, 2, 3), a, random_fwd());
        run(OpRouteAdd, 53, 0, length_at(0, 2, 3), b, random_fwd());
        wait_idle();
        prior = usage();
        converted = reconversions;
        run(OpRouteAdd, 53, 0, length_at(0, 3, 1), b, random_fwd());
        run(OpRouteDelete, 53, 0, length_at(0, 3, 1), b);
        expect_reconversions(converted, 1, "reconversion after a reset");
        wait_idle();
        repeat (2 * RetireDelay) @(posedge clk);
        expect_usage(prior, "array back to leaves after a reset");
        run(OpRouteDelete, 53, 0, length_at(0, 2, 3), a);
        run(OpRouteDelete, 53, 0, length_at(0, 2, 3), b);
      end
      chk_structure();
    end
  endtask

  // Prunes of a whole node on a full node pool. A delete in the full pool
  // leaves its leaf linked and empty, and a prune of that leaf's range then
  // completes ok and writes the leaf empty again. A node that holds prefixes
  // and a child is emptied in place by its prune the same way, and the reclaim
  // walk frees what it held. Once the pool has blocks again, a prune of an
  // emptied node removes it.
  task automatic test_prune_emptied();
    for (int family = 0; family < 2; family++) begin
      int unsigned last;
      int unsigned fallbacks_before;
      addr_t       addr;
      addr_t       other;
      pool_units_t prior;
      pool_units_t full;
      pool_units_t after;
      last = family_levels(family) - 1;

      // A leaf emptied by a delete, then its prune
      addr  = random_addr();
      other = sibling_at(family, last - 1, addr);
      run(OpRouteAdd, 30, family, length_at(family, last, 2), other, random_fwd());
      prior = usage();
      run(OpRouteAdd, 30, family, length_at(family, last, 2), addr, random_fwd());
      repeat (2 * RetireDelay) @(posedge clk);
      full = usage();
      fallbacks_before = fallbacks;
      pool_park(last - 1);
      run(OpRouteDelete, 30, family, length_at(family, last, 2), addr);
      if (fallbacks != fallbacks_before + 1) $fatal(1, "the delete met no refusal");
      if (last_status != StOk) $fatal(1, "delete on a full node pool gave %s", last_status.name());
      expect_form(30, family, addr, last, 1'b1, "leaf emptied by its delete");
      run(OpRoutePrune, 30, family, length_at(family, last, 0), addr);
      if (fallbacks != fallbacks_before + 2) $fatal(1, "the prune met no refusal");
      if (last_status != StOk) $fatal(1, "prune of an emptied leaf gave %s", last_status.name());
      pool_unpark(last - 1);
      expect_form(30, family, addr, last, 1'b1, "emptied leaf after its prune");
      expect_inline(30, family, addr, last, InlineSlots > 0, "emptied leaf after its prune");
      after = usage();
      for (int pool = 0; pool < PoolResult; pool++) begin
        if (after[pool] != full[pool]) $fatal(1, "prune of an emptied leaf changed pool %0d", pool);
      end
      chk_around(30, family, length_at(family, last, 2), other);
      chk_structure();
      run(OpRoutePrune, 30, family, length_at(family, last, 0), addr);
      if (last_status != StOk) $fatal(1, "second prune of an emptied leaf gave %s",
                                      last_status.name());
      expect_gone(30, family, addr, last, "emptied leaf after a prune with a free block");
      expect_usage(prior, "removal of an emptied leaf by its prune");
      chk_structure();

      // A node with prefixes and a child, emptied in place by its prune
      addr  = random_addr();
      other = sibling_at(family, last - 2, addr);
      run(OpRouteAdd, 31, family, length_at(family, last - 1, 2), other, random_fwd());
      prior = usage();
      run(OpRouteAdd, 31, family, length_at(family, last - 1, 0), addr, random_fwd());
      run(OpRouteAdd, 31, family, length_at(family, last - 1, 3), addr, random_fwd());
      run(OpRouteAdd, 31, family, length_at(family, last, 2), addr, random_fwd());
      run(OpRouteAdd, 31, family, family_width(family), addr, random_fwd());
      expect_form(31, family, addr, last - 1, 1'b0, "node with prefixes and a child");
      repeat (2 * RetireDelay) @(posedge clk);
      fallbacks_before = fallbacks;
      pool_park(last - 2);
      run(OpRoutePrune, 31, family, length_at(family, last - 1, 0), addr);
      pool_unpark(last - 2);
      if (fallbacks != fallbacks_before + 1) $fatal(1, "the prune met no refusal");
      if (last_status != StOk) $fatal(1, "prune of a whole node gave %s", last_status.name());
      expect_form(31, family, addr, last - 1, 1'b0, "node emptied by its prune");
      expect_gone(31, family, addr, last, "child of a node emptied by its prune");
      after = usage();
      for (int pool = int'(last) - 1; pool <= PoolResult; pool++) begin
        if (after[pool] != prior[pool]) begin
          $fatal(1, "prune of a whole node left pool %0d at %0d units, %0d before the adds", pool,
                 after[pool], prior[pool]);
        end
      end
      chk_around(31, family, length_at(family, last - 1, 2), other);
      chk_around(31, family, family_width(family), addr);
      chk_structure();
      run(OpRoutePrune, 31, family, length_at(family, last - 1, 0), addr);
      if (last_status != StOk) $fatal(1, "second prune of an emptied node gave %s",
                                      last_status.name());
      expect_gone(31, family, addr, last - 1, "emptied node after a prune with a free block");
      chk_around(31, family, length_at(family, last - 1, 2), other);
      chk_structure();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Result memory rows
  // ---------------------------------------------------------------------------

  // The row tests build IPv4 last-level nodes, whose entries sit in position
  // order: the internal prefixes by length and value, then the /32s by chunk
  localparam int unsigned RowLevel = V4Levels - 1;
  localparam int unsigned NodeEntries = InternalBits + ChildBits;

  // Accesses of each rebuild or gather, counted at the result memory's grants
  bit          row_count_on = 1'b0;
  int unsigned row_job_reads = 0;
  int unsigned row_job_writes = 0;
  int unsigned row_job_clocks = 0;
  int unsigned row_jobs = 0;
  int unsigned row_reads_total = 0;
  int unsigned row_writes_total = 0;
  int unsigned row_clocks_total = 0;
  int unsigned row_access_most = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_result.active_q && !u_dut.u_result.job_q.modify) begin
      row_job_clocks++;
      if (eng_req[TblRes].valid && eng_gnt[TblRes]) begin
        if (eng_req[TblRes].we) row_job_writes++;
        else row_job_reads++;
      end
    end else if (row_job_clocks != 0) begin
      if (row_count_on) begin
        row_jobs++;
        row_reads_total += row_job_reads;
        row_writes_total += row_job_writes;
        row_clocks_total += row_job_clocks;
        if (row_job_reads + row_job_writes > row_access_most) begin
          row_access_most = row_job_reads + row_job_writes;
        end
      end
      row_job_reads  = 0;
      row_job_writes = 0;
      row_job_clocks = 0;
    end
  end

  function automatic int unsigned entry_pos(int unsigned len, addr_t addr);
    int unsigned chunk;
    int unsigned inner;
    chunk = key_chunk(1'b0, addr, RowLevel);
    inner = len - length_at(1'b0, RowLevel, 0);
    if (inner == Stride) return InternalBits + chunk;
    return (1 << inner) - 1 + (chunk >> (Stride - inner));
  endfunction

  function automatic addr_t row_full(addr_t node, int unsigned chunk);
    return with_chunk(1'b0, RowLevel, node, chunk);
  endfunction

  // Prefixes of the node under node in the reference, in entry order
  function automatic void node_entries(int unsigned vrf, addr_t node, output int unsigned pos[$],
                                       output gbl_fwd_t fwd[$]);
    int unsigned first;
    pos.delete();
    fwd.delete();
    first = length_at(1'b0, RowLevel, 0);
    for (int unsigned at = 0; at < NodeEntries; at++) begin
      foreach (routes[key]) begin
        if (key[146:137] == vrf && !key[136] && key[135:128] >= first
            && (key[127:0] & prefix_mask(first)) == (node & prefix_mask(first))
            && entry_pos(key[135:128], key[127:0]) == at) begin
          pos.push_back(at);
          fwd.push_back(routes[key]);
        end
      end
    end
  endfunction

  // Word address of the node's result array, from the memory image
  task automatic row_array_of(int unsigned vrf, addr_t node, output int unsigned base);
    bit                           found;
    int unsigned                  row;
    bit                           half;
    bit                           leaf;
    bit          [MntDataWidth-1:0] word;
    gbl_leaf_t                    part;
    find_node(vrf, 1'b0, node, RowLevel, found, row, half, leaf);
    if (!found) $fatal(1, "no node at %032h", node);
    word = mem_read(RowLevel, row);
    if (leaf && half) word = word >> HalfWidth;
    if (half_inline(word[HalfWidth-1:0])) $fatal(1, "node at %032h has an inline part", node);
    part = gbl_leaf_t'(word[LeafWidth-1:0]);
    base = part.result_base >> 1;
  endtask

  // Every word of the node's array as the reference packs it: two entries a
  // word in position order and the parity bit on top, inverted in the words
  // that bad lists
  task automatic expect_array(int unsigned vrf, addr_t node, int unsigned bad[$], string what);
    int unsigned                       pos    [$];
    gbl_fwd_t                          fwd    [$];
    int unsigned                       base;
    bit          [ResultWordWidth-1:0] want;
    bit          [ResultWordWidth-1:0] got;
    gbl_result_entry_t                 low;
    gbl_result_entry_t                 high;
    node_entries(vrf, node, pos, fwd);
    row_array_of(vrf, node, base);
    for (int unsigned word_idx = 0; 2 * word_idx < pos.size(); word_idx++) begin
      low  = '{rsvd: 1'b0, fwd: fwd[2*word_idx]};
      high = '0;
      if (2 * word_idx + 1 < pos.size()) high.fwd = fwd[2*word_idx+1];
      want = {^{high, low}, high, low};
      foreach (bad[idx]) begin
        if (bad[idx] == word_idx) want[ResultWordWidth-1] = !want[ResultWordWidth-1];
      end
      got = ResultWordWidth'(mem_read(TblRes, base + word_idx));
      if (got != want) begin
        $fatal(1, "%s: word %0d of the array at %0d holds %h, expected %h", what, word_idx, base,
               got, want);
      end
    end
  endtask

  // The next result array is built in the block at base, of 2^order words: the
  // pool is set aside, and the parked block that holds the wanted one is split
  // so that only the wanted block comes back
  function automatic void unpark_at(int unsigned pool, int unsigned base, int unsigned order);
    if (base % (1 << order) != 0) $fatal(1, "block %0d is not aligned to %0d", base, 1 << order);
    foreach (parked[pool][idx]) begin
      int unsigned from_order;
      int unsigned from_base;
      from_order = 32'(parked[pool][idx] >> 32);
      from_base  = 32'(parked[pool][idx]);
      if (from_order >= order && base >= from_base
          && base + (1 << order) <= from_base + (1 << from_order)) begin
        parked[pool].delete(idx);
        while (from_order > order) begin
          from_order--;
          if (base >= from_base + (1 << from_order)) begin
            parked[pool].push_back((longint'(from_order) << 32) | from_base);
            from_base += 1 << from_order;
          end else begin
            parked[pool].push_back((longint'(from_order) << 32) | (from_base + (1 << from_order)));
          end
        end
        buddy_insert(pool, base, order);
        return;
      end
    end
    $fatal(1, "result words %0d to %0d are not free", base, base + (1 << order) - 1);
  endfunction

  task automatic place_result(int unsigned base, int unsigned order);
    wait_idle();
    while (limbo_has(PoolResult)) @(posedge clk);
    pool_park(PoolResult);
    unpark_at(PoolResult, base, order);
  endtask

  // One command whose new result array is placed at base, checked there
  task automatic run_placed(gbl_opcode_e op, int unsigned vrf, int unsigned len, addr_t addr,
                            addr_t node, int unsigned base, int unsigned order);
    int unsigned got;
    place_result(base, order);
    run(op, vrf, 1'b0, len, addr, random_fwd());
    pool_unpark(PoolResult);
    if (last_status != StOk) $fatal(1, "placed command gave %s", last_status.name());
    row_array_of(vrf, node, got);
    if (got != base) $fatal(1, "array built at word %0d, placed at %0d", got, base);
  endtask

  function automatic void words_save(int unsigned base, int unsigned count,
                                     output bit [MntDataWidth-1:0] words[$]);
    words.delete();
    for (int unsigned idx = 0; idx < count; idx++) words.push_back(mem_read(TblRes, base + idx));
  endfunction

  function automatic void words_kept(int unsigned base, bit [MntDataWidth-1:0] words[$],
                                     string what);
    foreach (words[idx]) begin
      if (mem_read(TblRes, base + idx) != words[idx]) begin
        $fatal(1, "%s: word %0d of a live array in a shared row changed", what, base + idx);
      end
    end
  endfunction

  task automatic check_fulls(int unsigned vrf, addr_t node, int unsigned chunks[$]);
    foreach (chunks[idx]) check_addr(vrf, 1'b0, row_full(node, chunks[idx]));
  endtask

  // A rebuild of an array of nine or ten words elsewhere, which fills every
  // lane of the copy's row register with its own words. Without it the lanes
  // of a write outside its mask would hold the words of the array built just
  // before, which is often the neighbour that a test checks.
  task automatic rows_refill(int unsigned vrf, addr_t node);
    if (route_present(vrf, 1'b0, 32, row_full(node, 63))) begin
      run(OpRouteDelete, vrf, 1'b0, 32, row_full(node, 63));
    end else begin
      run(OpRouteAdd, vrf, 1'b0, 32, row_full(node, 63), random_fwd());
    end
  endtask

  // Arrays that start and end inside a row, and rows that two live arrays share
  task automatic test_rows_share();
    localparam int unsigned Vrf = 41;
    int unsigned                    share_row;
    int unsigned                    span_row;
    addr_t                          node_x;
    addr_t                          node_y;
    addr_t                          node_z;
    addr_t                          node_w;
    addr_t                          node_f;
    int unsigned                    chunks_x[$];
    int unsigned                    chunks_y[$];
    int unsigned                    chunks_z[$];
    int unsigned                    chunks_w[$];
    int unsigned                    no_bad  [$];
    int unsigned                    base;
    bit          [MntDataWidth-1:0] saved   [$];
    share_row = 1024;
    span_row  = 1536;
    node_x    = v4(32'h0a2a_0000);
    node_y    = v4(32'h0a2a_0040);
    node_z    = v4(32'h0a2a_0080);
    node_w    = v4(32'h0a2a_00c0);
    node_f    = v4(32'h0a2a_0100);
    for (int unsigned chunk = 0; chunk < 18; chunk++) begin
      run(OpRouteAdd, Vrf, 1'b0, 32, row_full(node_f, chunk), random_fwd());
    end

    // X in lanes 4 to 6, Y in lanes 0 and 1 of the same row
    chunks_x = '{1, 5, 9, 13};
    foreach (chunks_x[idx]) begin
      run(OpRouteAdd, Vrf, 1'b0, 32, row_full(node_x, chunks_x[idx]), random_fwd());
    end
    chunks_x.push_back(17);
    run_placed(OpRouteAdd, Vrf, 32, row_full(node_x, 17), node_x, share_row + 4, 2);
    expect_array(Vrf, node_x, no_bad, "X in lanes 4 to 6");
    row_array_of(Vrf, node_x, base);
    words_save(base, 3, saved);
    chunks_y = '{2, 6, 10};
    foreach (chunks_y[idx]) begin
      run(OpRouteAdd, Vrf, 1'b0, 32, row_full(node_y, chunks_y[idx]), random_fwd());
    end
    chunks_y.push_back(14);
    rows_refill(Vrf, node_f);
    run_placed(OpRouteAdd, Vrf, 32, row_full(node_y, 14), node_y, share_row, 1);
    words_kept(share_row + 4, saved, "Y built beside X");
    expect_array(Vrf, node_y, no_bad, "Y in lanes 0 and 1");
    check_fulls(Vrf, node_x, chunks_x);
    check_fulls(Vrf, node_y, chunks_y);

    // X rebuilt from lanes 4 to 6 into lanes 2 and 3, between Y and the old X
    words_save(share_row, 2, saved);
    chunks_x.delete(chunks_x.size() - 1);
    rows_refill(Vrf, node_f);
    run_placed(OpRouteDelete, Vrf, 32, row_full(node_x, 17), node_x, share_row + 2, 1);
    words_kept(share_row, saved, "X rebuilt beside Y");
    expect_array(Vrf, node_x, no_bad, "X in lanes 2 and 3");
    check_fulls(Vrf, node_x, '{1, 5, 9, 13, 17});

    // Y rebuilt from lanes 0 and 1 into lanes 4 to 6, beside the new X
    words_save(share_row + 2, 2, saved);
    chunks_y.push_back(18);
    rows_refill(Vrf, node_f);
    run_placed(OpRouteAdd, Vrf, 32, row_full(node_y, 18), node_y, share_row + 4, 2);
    words_kept(share_row + 2, saved, "Y rebuilt beside X");
    expect_array(Vrf, node_y, no_bad, "Y in lanes 4 to 6");
    check_fulls(Vrf, node_y, chunks_y);
    check_fulls(Vrf, node_x, chunks_x);

    // Z over a whole row and lane 0 of the next, W in lanes 2 and 3 of that row
    for (int unsigned chunk = 0; chunk < 51; chunk += 3) begin
      run(OpRouteAdd, Vrf, 1'b0, 32, row_full(node_z, chunk), random_fwd());
      chunks_z.push_back(chunk);
    end
    chunks_z.push_back(51);
    run_placed(OpRouteAdd, Vrf, 32, row_full(node_z, 51), node_z, span_row, 4);
    expect_array(Vrf, node_z, no_bad, "Z over two rows");
    words_save(span_row, 9, saved);
    chunks_w = '{4, 8, 12};
    foreach (chunks_w[idx]) begin
      run(OpRouteAdd, Vrf, 1'b0, 32, row_full(node_w, chunks_w[idx]), random_fwd());
    end
    chunks_w.push_back(16);
    rows_refill(Vrf, node_f);
    run_placed(OpRouteAdd, Vrf, 32, row_full(node_w, 16), node_w, span_row + 10, 1);
    words_kept(span_row, saved, "W built after the end of Z");
    expect_array(Vrf, node_w, no_bad, "W in lanes 2 and 3");

    // W rebuilt into lanes 4 to 6 of Z's last row, then Z rebuilt elsewhere
    // from rows that hold W
    chunks_w.push_back(20);
    rows_refill(Vrf, node_f);
    run_placed(OpRouteAdd, Vrf, 32, row_full(node_w, 20), node_w, span_row + 12, 2);
    words_kept(span_row, saved, "W rebuilt after the end of Z");
    expect_array(Vrf, node_w, no_bad, "W in lanes 4 to 6");
    words_save(span_row + 12, 3, saved);
    chunks_z.push_back(60);
    rows_refill(Vrf, node_f);
    run(OpRouteAdd, Vrf, 1'b0, 32, row_full(node_z, 60), random_fwd());
    words_kept(span_row + 12, saved, "Z rebuilt from W's row");
    expect_array(Vrf, node_z, no_bad, "Z after its rebuild");
    check_fulls(Vrf, node_z, chunks_z);
    check_fulls(Vrf, node_w, chunks_w);
    check_fulls(Vrf, node_x, chunks_x);
    check_fulls(Vrf, node_y, chunks_y);
    check_fulls(Vrf, node_f, '{0, 9, 17, 63});
    chk_structure();
  endtask

  // A node of 18 /32s whose array spans two rows: chunk 20 in word 0, chunks
  // 32 to 47 under one /28, and chunk 50 in word 8, the first of the second row
  task automatic rows_gather_node(int unsigned vrf, addr_t node, int unsigned base);
    run(OpRouteAdd, vrf, 1'b0, 32, row_full(node, 20), random_fwd());
    for (int unsigned chunk = 32; chunk < 48; chunk++) begin
      run(OpRouteAdd, vrf, 1'b0, 32, row_full(node, chunk), random_fwd());
    end
    run_placed(OpRouteAdd, vrf, 32, row_full(node, 50), node, base, 4);
  endtask

  // A bad word in the rows a gather reads fails the prune and writes nothing
  task automatic rows_gather_bad(int unsigned vrf, addr_t node, int unsigned base,
                                 int unsigned word_idx);
    bit          [MntDataWidth-1:0] word;
    int unsigned                    allocs_before;
    int unsigned                    frees_before;
    int unsigned                    no_bad        [$];
    cmd_t                           c;
    gbl_fwd_t                       saved         [route_key_t];
    word = mem_read(TblRes, base + word_idx);
    word[ResultWordWidth-1] = !word[ResultWordWidth-1];
    poke(TblRes, base + word_idx, word);
    perr_seen.delete();
    allocs_before = alloc_count;
    frees_before  = free_count;
    foreach (routes[key]) saved[key] = routes[key];
    c = make_cmd(OpRoutePrune, vrf, 1'b0, 28, row_full(node, 32), '0);
    check_status = 1'b0;
    send(c);
    wait_idle();
    check_status = 1'b1;
    foreach (saved[key]) routes[key] = saved[key];
    if (last_status != StParity) $fatal(1, "a gather of a bad word gave %s", last_status.name());
    if (perr_seen.size() != 1 || perr_seen[0].table_id != TblResult
        || perr_seen[0].addr != base + word_idx) begin
      $fatal(1, "gather parity report wrong: %0d reports, first at %0d, bad word %0d",
             perr_seen.size(), perr_seen.size() ? perr_seen[0].addr : 0, base + word_idx);
    end
    if (alloc_count != allocs_before || free_count != frees_before) begin
      $fatal(1, "a failed gather took or freed blocks");
    end
    if (mem_read(TblRes, base + word_idx) != word) begin
      $fatal(1, "the failed gather wrote the bad word");
    end
    word[ResultWordWidth-1] = !word[ResultWordWidth-1];
    poke(TblRes, base + word_idx, word);
    expect_array(vrf, node, no_bad, "array after the failed gather");
  endtask

  // Gathers from an array that spans two rows, good and with a bad word in
  // either row
  task automatic test_rows_gather();
    localparam int unsigned Vrf = 42;
    addr_t node;
    int unsigned base;
    int unsigned no_bad[$];
    node = v4(32'h0a2b_0000);
    base = 2048;
    rows_gather_node(Vrf, node, base);
    expect_array(Vrf, node, no_bad, "array over two rows");

    // The survivor in the second row, then a word of two removed entries
    rows_gather_bad(Vrf, node, base, 8);
    rows_gather_bad(Vrf, node, base, 3);
    rows_gather_bad(Vrf, node, base, 0);

    run(OpRoutePrune, Vrf, 1'b0, 28, row_full(node, 32));
    if (last_status != StOk) $fatal(1, "gather over two rows gave %s", last_status.name());
    expect_inline(Vrf, 1'b0, node, RowLevel, 1'b1, "node after the gather");
    check_fulls(Vrf, node, '{20, 32, 40, 47, 50});
    chk_around(Vrf, 1'b0, 28, row_full(node, 32));

    // The same from an array placed in the next two rows
    node = v4(32'h0a2b_0040);
    rows_gather_node(Vrf, node, base + 16);
    run(OpRoutePrune, Vrf, 1'b0, 28, row_full(node, 32));
    if (last_status != StOk) $fatal(1, "second gather gave %s", last_status.name());
    expect_inline(Vrf, 1'b0, node, RowLevel, 1'b1, "second node after the gather");
    check_fulls(Vrf, node, '{20, 33, 50});
    chk_structure();
  endtask

  // Words of a rebuilt array that hold a survivor of a bad old word, by the
  // reference: its entries in order before and after, and the old bad words
  function automatic void bad_after(int unsigned old_pos[$], int unsigned new_pos[$],
                                    int unsigned old_bad[$], output int unsigned new_bad[$]);
    new_bad.delete();
    foreach (old_bad[idx]) begin
      for (int unsigned half = 0; half < 2; half++) begin
        if (2 * old_bad[idx] + half < old_pos.size()) begin
          foreach (new_pos[at]) begin
            if (new_pos[at] == old_pos[2*old_bad[idx]+half]) begin
              bit seen;
              seen = 1'b0;
              foreach (new_bad[known]) if (new_bad[known] == at / 2) seen = 1'b1;
              if (!seen) new_bad.push_back(at / 2);
            end
          end
        end
      end
    end
  endfunction

  // Lookups of every /32 of the node: those in a bad word trap, the others match
  task automatic check_bad_fulls(int unsigned vrf, addr_t node, int unsigned bad[$]);
    int unsigned pos[$];
    gbl_fwd_t    fwd[$];
    node_entries(vrf, node, pos, fwd);
    foreach (pos[at]) begin
      bit    trap;
      addr_t addr;
      look_t got;
      if (pos[at] < InternalBits) continue;
      addr = row_full(node, pos[at] - InternalBits);
      trap = 1'b0;
      foreach (bad[idx]) if (bad[idx] == at / 2) trap = 1'b1;
      if (trap) begin
        lookup(vrf, 1'b0, addr, got);
        if (!got.perr) $fatal(1, "entry %0d of a bad word did not trap", at);
      end else begin
        check_addr(vrf, 1'b0, addr);
      end
    end
  endtask

  // Rebuilds that read a bad word from a row: every survivor of the word goes
  // into a new word with inverted parity, which then traps both its entries
  task automatic test_rows_parity();
    localparam int unsigned Vrf = 43;
    addr_t                          node;
    int unsigned                    base;
    int unsigned                    old_pos  [$];
    int unsigned                    new_pos  [$];
    gbl_fwd_t                       fwd      [$];
    int unsigned                    old_bad  [$];
    int unsigned                    new_bad  [$];
    bit          [MntDataWidth-1:0] word;
    node = v4(32'h0a2c_0000);

    // Twelve /32s in lanes 0 to 5 of one row, the third word bad
    for (int unsigned chunk = 2; chunk < 24; chunk += 2) begin
      run(OpRouteAdd, Vrf, 1'b0, 32, row_full(node, chunk), random_fwd());
    end
    run_placed(OpRouteAdd, Vrf, 32, row_full(node, 24), node, 3072, 3);
    row_array_of(Vrf, node, base);
    word = mem_read(TblRes, base + 2);
    word[ResultWordWidth-1] = !word[ResultWordWidth-1];
    poke(TblRes, base + 2, word);
    old_bad = '{2};
    node_entries(Vrf, node, old_pos, fwd);
    perr_seen.delete();

    // A new first entry moves the bad word's two survivors into two new words
    run_placed(OpRouteAdd, Vrf, 32, row_full(node, 1), node, 3080, 3);
    node_entries(Vrf, node, new_pos, fwd);
    bad_after(old_pos, new_pos, old_bad, new_bad);
    if (new_bad.size() != 2) begin
      $fatal(1, "reference placed the survivors in %0d words", new_bad.size());
    end
    expect_array(Vrf, node, new_bad, "rebuild of a bad word");
    check_bad_fulls(Vrf, node, new_bad);

    // A delete from a bad word, with the single entry of the last word bad too
    row_array_of(Vrf, node, base);
    old_bad = new_bad;
    old_pos = new_pos;
    word = mem_read(TblRes, base + (old_pos.size() - 1) / 2);
    word[ResultWordWidth-1] = !word[ResultWordWidth-1];
    poke(TblRes, base + (old_pos.size() - 1) / 2, word);
    old_bad.push_back((old_pos.size() - 1) / 2);
    run(OpRouteDelete, Vrf, 1'b0, 32, row_full(node, 10));
    node_entries(Vrf, node, new_pos, fwd);
    bad_after(old_pos, new_pos, old_bad, new_bad);
    expect_array(Vrf, node, new_bad, "delete beside bad words");
    check_bad_fulls(Vrf, node, new_bad);

    // Deletes of the entries of a bad word, one at a time
    old_bad = new_bad;
    old_pos = new_pos;
    for (int unsigned half = 0; half < 2; half++) begin
      run(OpRouteDelete, Vrf, 1'b0, 32, row_full(node, old_pos[2*old_bad[0]] - InternalBits));
      node_entries(Vrf, node, new_pos, fwd);
      bad_after(old_pos, new_pos, old_bad, new_bad);
      old_bad = new_bad;
      old_pos = new_pos;
    end
    expect_array(Vrf, node, new_bad, "deletes of a bad word's entries");
    check_bad_fulls(Vrf, node, new_bad);
    if (perr_seen.size() != 0) $fatal(1, "a rebuild reported %0d parity errors", perr_seen.size());

    // The node goes with a prune of its /26, which reads no result word
    run(OpRoutePrune, Vrf, 1'b0, length_at(1'b0, RowLevel, 0), node);
    if (last_status != StOk) $fatal(1, "prune of the node gave %s", last_status.name());
    check_fulls(Vrf, node, '{1, 2, 4, 24});
  endtask

  // Every prefix of one last-level node: 63 internal and 64 /32s, 127 entries
  // in an array of 64 words, the largest there is
  task automatic rows_full_node(int unsigned vrf, addr_t node);
    int unsigned first;
    first = length_at(1'b0, RowLevel, 0);
    for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
      send(make_cmd(OpRouteAdd, vrf, 1'b0, 32, row_full(node, chunk), random_fwd()));
    end
    for (int unsigned inner = 0; inner < Stride; inner++) begin
      for (int unsigned value = 0; value < (1 << inner); value++) begin
        send(make_cmd(OpRouteAdd, vrf, 1'b0, first + inner,
                      row_full(node, value << (Stride - inner)), random_fwd()));
      end
    end
    wait_idle();
  endtask

  // A prefix of the full node, by its entry position
  function automatic cmd_t rows_entry_cmd(gbl_opcode_e op, int unsigned vrf, addr_t node,
                                          int unsigned pos);
    int unsigned inner;
    if (pos >= InternalBits) begin
      return make_cmd(op, vrf, 1'b0, 32, row_full(node, pos - InternalBits), random_fwd());
    end
    inner = position_len(pos);
    return make_cmd(op, vrf, 1'b0, length_at(1'b0, RowLevel, inner),
                    row_full(node, (pos - ((1 << inner) - 1)) << (Stride - inner)), random_fwd());
  endfunction

  // The largest array rebuilt both ways, a modify in it, and the same with
  // the first and the last entry
  task automatic test_rows_largest();
    localparam int unsigned Vrf = 44;
    addr_t       node;
    int unsigned no_bad[$];
    int unsigned picks [$];
    int unsigned pos   [$];
    gbl_fwd_t    fwd   [$];
    node = v4(32'h0a2d_0000);
    rows_full_node(Vrf, node);
    node_entries(Vrf, node, pos, fwd);
    if (pos.size() != NodeEntries) $fatal(1, "full node holds %0d prefixes", pos.size());
    expect_array(Vrf, node, no_bad, "array of 64 words");
    picks = '{0, NodeEntries - 1, 40, InternalBits + 9};
    foreach (picks[idx]) begin
      cmd_t c;
      c = rows_entry_cmd(OpRouteDelete, Vrf, node, picks[idx]);
      send(c);
      wait_idle();
      if (last_status != StOk) $fatal(1, "delete from the full node gave %s", last_status.name());
      expect_array(Vrf, node, no_bad, "array of 63 words after a delete");
      c = rows_entry_cmd(OpRouteAdd, Vrf, node, picks[idx]);
      send(c);
      wait_idle();
      if (last_status != StOk) $fatal(1, "add into the full node gave %s", last_status.name());
      expect_array(Vrf, node, no_bad, "array of 64 words after an add");
      c = rows_entry_cmd(OpRouteModify, Vrf, node, picks[idx]);
      send(c);
      wait_idle();
      expect_array(Vrf, node, no_bad, "array of 64 words after a modify");
    end
    for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
      check_addr(Vrf, 1'b0, row_full(node, chunk));
    end
    chk_structure();
  endtask

  // Updates of the largest array back to back under the bench's lookup load,
  // with the accesses of each result-array job. An aligned array of 64 words
  // takes eight row reads and eight row writes.
  localparam int unsigned RowsRateUpdates = 64;

  task automatic test_rows_rate();
    localparam int unsigned Vrf = 45;
    addr_t       node;
    int unsigned start;
    real         per_update;
    int unsigned no_bad[$];
    node = v4(32'h0a2e_0000);
    rows_full_node(Vrf, node);
    row_count_on = 1'b1;
    start = cycle;
    for (int unsigned idx = 0; idx < RowsRateUpdates / 2; idx++) begin
      int unsigned pick;
      pick = $urandom_range(NodeEntries - 1, 0);
      send(rows_entry_cmd(OpRouteDelete, Vrf, node, pick));
      send(rows_entry_cmd(OpRouteAdd, Vrf, node, pick));
    end
    wait_idle();
    per_update = real'(cycle - start) / real'(RowsRateUpdates);
    row_count_on = 1'b0;
    expect_array(Vrf, node, no_bad, "array of 64 words after the updates");
    $display("ROWS_RATE %0d updates of a 64-word array, %0.1f clocks per update (budget %0d), %s",
             RowsRateUpdates, per_update, Budget, busy_on ? "busy 15/16" : "idle");
    $display("ROWS_RATE %0d result-array jobs, %0.1f row reads and %0.1f row writes each",
             row_jobs, real'(row_reads_total) / real'(row_jobs),
             real'(row_writes_total) / real'(row_jobs));
    $display("ROWS_RATE %0d accesses at most in one job, %0.1f clocks a job", row_access_most,
             real'(row_clocks_total) / real'(row_jobs));
    if (row_jobs != RowsRateUpdates) begin
      $fatal(1, "%0d result-array jobs for %0d updates", row_jobs, RowsRateUpdates);
    end
    if (row_access_most > 2 * (ChildBits / ResultLanes + 1)) begin
      $fatal(1, "a result-array job of the largest array took %0d accesses", row_access_most);
    end
    if (per_update > real'(Budget)) begin
      $fatal(1, "%0.1f clocks per update is over the %0d-clock budget", per_update, Budget);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Node bank lines
  // ---------------------------------------------------------------------------

  // The line tests build IPv4 arrays on level 4: the children of the level-3
  // node of a /14 are the level-4 nodes of its 64 /20s. A /24 in a /20 makes
  // that child a leaf, and a /28 gives it a level-5 child, which makes the
  // array one of full nodes.
  localparam int unsigned LineParent = 3;
  localparam int unsigned LineLevel = LineParent + 1;
  localparam int unsigned LinePool = LineLevel - 1;
  localparam int unsigned LineUnits = 2 * NodeLanes;

  function automatic bit [31:0] line_slash14(int unsigned idx);
    return 32'h0b00_0000 | (32'(idx) << 18);
  endfunction

  function automatic addr_t line_leaf(bit [31:0] slash14, int unsigned chunk);
    return v4(slash14 | (32'(chunk) << 12));
  endfunction

  function automatic addr_t line_below(bit [31:0] slash14, int unsigned chunk);
    return v4(slash14 | (32'(chunk) << 12) | 32'h40);
  endfunction

  // Line accesses and read-modify-writes of the copiers below the root,
  // counted at the grants of each job
  bit          copy_count_on = 1'b0;
  int unsigned copy_jobs = 0;
  int unsigned copy_reads_total = 0;
  int unsigned copy_writes_total = 0;
  int unsigned copy_rmws_total = 0;
  int unsigned copy_access_most = 0;
  int unsigned copy_clocks_total = 0;
  int unsigned line_writes_inside = 0;
  int unsigned line_writes_one = 0;
  int unsigned line_rmws = 0;

  for (genvar level = 1; level < Levels; level++) begin : g_copy_count
    int unsigned reads = 0;
    int unsigned writes = 0;
    int unsigned rmws = 0;
    bit          busy_seen = 1'b0;

    always @(posedge clk) begin
      if (rst_n && u_dut.g_node[level].u_copy.active_q) begin
        busy_seen = 1'b1;
        if (copy_count_on) copy_clocks_total++;
        if (eng_req[level].valid && eng_gnt[level]) begin
          if (eng_req[level].lanes != '0 && eng_req[level].we) begin
            writes++;
            if (eng_req[level].lanes[NodeLanes-1:0] != '1 && !$onehot(eng_req[level].lanes)) begin
              line_writes_inside++;
            end
            if ($onehot(eng_req[level].lanes)) line_writes_one++;
          end else if (eng_req[level].lanes != '0) begin
            reads++;
          end else if (!eng_req[level].we && eng_lock[level]) begin
            rmws++;
            line_rmws++;
          end
        end
      end else if (busy_seen) begin
        if (copy_count_on) begin
          copy_jobs++;
          copy_reads_total += reads;
          copy_writes_total += writes;
          copy_rmws_total += rmws;
          if (reads + writes + rmws > copy_access_most) copy_access_most = reads + writes + rmws;
        end
        reads     = 0;
        writes    = 0;
        rmws      = 0;
        busy_seen = 1'b0;
      end
    end
  end

  // Clocks in which the survey or the reconversion runs, during a rate run
  int unsigned survey_clocks = 0;
  int unsigned reconvert_clocks = 0;

  always @(posedge clk) begin
    if (rst_n && copy_count_on) begin
      if (u_dut.survey_busy) survey_clocks++;
      if (u_dut.reconvert_busy) reconvert_clocks++;
    end
  end

  // The level-4 array under the level-3 node of a /14, from the memory image
  task automatic line_array(int unsigned vrf, bit [31:0] slash14, output int unsigned base,
                            output bit leaf, output int unsigned count);
    bit                           found;
    int unsigned                  row;
    bit                           half;
    bit                           node_leaf;
    bit          [MntDataWidth-1:0] word;
    gbl_node_t                    node;
    find_node(vrf, 1'b0, v4(slash14), LineParent, found, row, half, node_leaf);
    if (!found) $fatal(1, "no level-%0d node for %h", LineParent, slash14);
    base  = 0;
    leaf  = 1'b0;
    count = 0;
    if (node_leaf) return;
    word  = mem_read(LineParent, row);
    node  = gbl_node_t'(word[NodeWidth-1:0]);
    base  = node.child_base;
    leaf  = node.child_leaf;
    count = $countones(node.child_bitmap);
  endtask

  task automatic line_expect(int unsigned vrf, bit [31:0] slash14, int unsigned count_want,
                             bit leaf_want, string what);
    int unsigned base;
    bit          leaf;
    int unsigned count;
    line_array(vrf, slash14, base, leaf, count);
    if (count != count_want || (count != 0 && leaf != leaf_want)) begin
      $fatal(1, "%s: array of %0d %s, expected %0d %s", what, count, leaf ? "leaves" : "full nodes",
             count_want, leaf_want ? "leaves" : "full nodes");
    end
  endtask

  // Image of one bank before a command, and the halves that a command may
  // change: every other half of the bank must read as it did
  bit          [MntDataWidth-1:0] bank_saved [int unsigned];
  int unsigned                    bank_level;
  int unsigned                    bank_skip_first[$];
  int unsigned                    bank_skip_count[$];

  function automatic void bank_save(int unsigned level);
    bank_saved.delete();
    bank_skip_first.delete();
    bank_skip_count.delete();
    bank_level = level;
    foreach (mirror[key]) if (32'(key >> 32) == level) bank_saved[32'(key)] = mirror[key];
  endfunction

  function automatic void bank_skip(int unsigned first_half, int unsigned halves);
    bank_skip_first.push_back(first_half);
    bank_skip_count.push_back(halves);
  endfunction

  function automatic void bank_kept(string what);
    int unsigned rows[int unsigned];
    foreach (bank_saved[row]) rows[row] = 1;
    foreach (mirror[key]) if (32'(key >> 32) == bank_level) rows[32'(key)] = 1;
    foreach (rows[row]) begin
      bit [MntDataWidth-1:0] prior_word;
      bit [MntDataWidth-1:0] later_word;
      prior_word = bank_saved.exists(row) ? bank_saved[row] : '0;
      later_word = mem_read(bank_level, row);
      for (int unsigned half = 0; half < 2; half++) begin
        bit skip;
        skip = 1'b0;
        foreach (bank_skip_first[idx]) begin
          if (2 * row + half >= bank_skip_first[idx]
              && 2 * row + half < bank_skip_first[idx] + bank_skip_count[idx]) begin
            skip = 1'b1;
          end
        end
        if (!skip
            && prior_word[half*HalfWidth+:HalfWidth] != later_word[half*HalfWidth+:HalfWidth]) begin
          $fatal(1, "%s: half %0d of row %0d (lane %0d) on level %0d changed outside the new array",
                 what, half, row, row % NodeLanes, bank_level);
        end
      end
    end
  endfunction

  // Halves of the level-4 array under a /14 as it stands
  task automatic line_skip_array(int unsigned vrf, bit [31:0] slash14);
    int unsigned base;
    bit          leaf;
    int unsigned count;
    line_array(vrf, slash14, base, leaf, count);
    if (count != 0) bank_skip(base, leaf ? count : 2 * count);
  endtask

  // One command on the level-4 bank: the halves outside its new array and the
  // rows it commits stay as they were
  task automatic line_run(gbl_opcode_e op, int unsigned vrf, bit [31:0] slash14, int unsigned len,
                          addr_t addr, string what);
    bank_save(LineLevel);
    run(op, vrf, 1'b0, len, addr, random_fwd());
    if (last_status != StOk) $fatal(1, "%s gave %s", what, last_status.name());
    line_skip_array(vrf, slash14);
    bank_kept(what);
  endtask

  // The next level-4 block is the one at base, of 2^order units
  task automatic line_place(int unsigned base, int unsigned order);
    wait_idle();
    while (limbo_has(LinePool)) @(posedge clk);
    pool_park(LinePool);
    unpark_at(LinePool, base, order);
  endtask

  task automatic line_unplace();
    pool_unpark(LinePool);
  endtask

  // Insertion orders of 64 children: the new child last, first, or between
  // the two runs that the earlier ones formed
  function automatic int unsigned line_chunk(int unsigned order, int unsigned step);
    if (order == 0) return step;
    if (order == 1) return ChildBits - 1 - step;
    return (step % 2 == 0) ? step / 2 : ChildBits - 1 - step / 2;
  endfunction

  // Arrays of every size from 1 to 64, as leaves and as full nodes, built one
  // child at a time with the new child last, first and in the middle. Each
  // add copies the array with the new child, and no half of the bank outside
  // the new array changes.
  task automatic test_lines_sizes();
    for (int unsigned full = 0; full < 2; full++) begin
      for (int unsigned order = 0; order < 3; order++) begin
        int unsigned vrf;
        bit [31:0] slash14;
        vrf     = 50 + 3 * full + order;
        slash14 = line_slash14(3 * full + order);
        for (int unsigned step = 0; step < ChildBits; step++) begin
          int unsigned chunk;
          string what;
          chunk = line_chunk(order, step);
          what  = $sformatf("%s array of %0d, order %0d", full ? "full" : "leaf", step + 1, order);
          if (full) line_run(OpRouteAdd, vrf, slash14, 28, line_below(slash14, chunk), what);
          else line_run(OpRouteAdd, vrf, slash14, 24, line_leaf(slash14, chunk), what);
          line_expect(vrf, slash14, step + 1, !full, what);
          check_addr(vrf, 1'b0, full ? line_below(slash14, chunk) : line_leaf(slash14, chunk));
          check_addr(vrf, 1'b0, line_leaf(slash14, line_chunk(order, $urandom_range(step, 0))));
        end
        chk_structure();
      end
    end
    $display("LINES %0d line writes inside a line, %0d of one lane, %0d read-modify-writes",
             line_writes_inside, line_writes_one, line_rmws);
    if (line_writes_inside == 0 || line_rmws == 0) begin
      $fatal(1, "no array started and ended inside a line, or no lone leaf was merged");
    end
  endtask

  // Arrays of every size from 1 to 64 leaves that a /28 below the first, a
  // middle or the last child turns into full nodes, and its delete, which
  // reconverts the array to leaves
  task automatic test_lines_convert();
    localparam int unsigned Vrf = 56;
    bit [31:0] slash14;
    int unsigned converted;
    slash14 = line_slash14(8);
    for (int unsigned size = 1; size <= ChildBits; size++) begin
      int unsigned picks[3];
      line_run(OpRouteAdd, Vrf, slash14, 24, line_leaf(slash14, size - 1), "leaf growth");
      picks = '{0, size / 2, size - 1};
      for (int unsigned idx = 0; idx < 3; idx++) begin
        string       what;
        bit          found;
        int unsigned row;
        bit          half;
        bit          leaf;
        if (idx > 0 && picks[idx] == picks[idx-1]) continue;
        what = $sformatf("%0d leaves, child below %0d", size, picks[idx]);
        line_run(OpRouteAdd, Vrf, slash14, 28, line_below(slash14, picks[idx]),
                 {what, " to full nodes"});
        line_expect(Vrf, slash14, size, 1'b0, {what, " to full nodes"});
        check_addr(Vrf, 1'b0, line_below(slash14, picks[idx]));
        // The delete's first commit rewrites the keeper's row in the full array
        find_node(Vrf, 1'b0, line_leaf(slash14, picks[idx]), LineLevel, found, row, half, leaf);
        converted = reconversions;
        bank_save(LineLevel);
        bank_skip(2 * row, 2);
        run(OpRouteDelete, Vrf, 1'b0, 28, line_below(slash14, picks[idx]));
        if (last_status != StOk) $fatal(1, "%s back to leaves gave %s", what, last_status.name());
        line_skip_array(Vrf, slash14);
        bank_kept({what, " back to leaves"});
        expect_reconversions(converted, 1, {what, " back to leaves"});
        line_expect(Vrf, slash14, size, 1'b1, {what, " back to leaves"});
        check_addr(Vrf, 1'b0, line_leaf(slash14, picks[idx]));
        check_addr(Vrf, 1'b0, line_below(slash14, picks[idx]));
      end
      if (size % 16 == 0) chk_structure();
    end
    chk_structure();
  endtask

  // Arrays placed inside lines beside live neighbours, lone leaves merged
  // into rows whose other half or own old half has bad parity, and a lone
  // first leaf at an odd half
  task automatic test_lines_place();
    localparam int unsigned Vrf = 57;
    int unsigned       line_a;
    int unsigned       line_b;
    int unsigned       base;
    bit                leaf;
    int unsigned       count;
    bit [31:0]         nbr;
    bit [31:0]         arr;
    bit [31:0]         one;
    bit [31:0]         two;
    bit [31:0]         one_more;
    bit [HalfWidth-1:0] junk;
    bit [MntDataWidth-1:0] word;
    line_a = 900;
    line_b = 901;
    nbr = line_slash14(10);
    arr = line_slash14(11);
    one = line_slash14(12);
    two = line_slash14(13);
    one_more = line_slash14(14);

    // Every array grows to one child short of its placed copy first, so that
    // no later growth takes a block in the lines the test places into
    for (int unsigned chunk = 0; chunk < 7; chunk++) begin
      line_run(OpRouteAdd, Vrf, nbr, 24, line_leaf(nbr, chunk), "neighbour growth");
    end
    for (int unsigned chunk = 0; chunk < 4; chunk++) begin
      line_run(OpRouteAdd, Vrf, arr, 24, line_leaf(arr, 2 * chunk), "array growth");
    end
    for (int unsigned chunk = 0; chunk < 3; chunk++) begin
      line_run(OpRouteAdd, Vrf, one_more, 24, line_leaf(one_more, chunk), "three leaves");
    end

    // Neighbour of eight leaves in lanes 0 to 3 of line A
    line_place(line_a * LineUnits, 3);
    line_run(OpRouteAdd, Vrf, nbr, 24, line_leaf(nbr, 7), "neighbour in lanes 0 to 3");
    line_unplace();
    line_array(Vrf, nbr, base, leaf, count);
    if (base != line_a * LineUnits) $fatal(1, "neighbour placed at %0d", base);

    // Five leaves in lanes 4 to 6, the last alone in the low half of lane 6.
    // Its row holds junk with bad parity in the half it takes, so the row
    // read has bad parity, and the junk goes.
    junk = HalfWidth'({$urandom(), $urandom(), $urandom()});
    if (!(^junk)) junk[0] = !junk[0];
    word = mem_read(LineLevel, line_a * NodeLanes + 6);
    word[HalfWidth-1:0] = junk;
    poke(LineLevel, line_a * NodeLanes + 6, word);
    line_place(line_a * LineUnits + 8, 3);
    line_run(OpRouteAdd, Vrf, arr, 24, line_leaf(arr, 8), "five leaves in lanes 4 to 6");
    line_unplace();
    line_array(Vrf, arr, base, leaf, count);
    if (base != line_a * LineUnits + 8 || count != 5) $fatal(1, "array placed at %0d", base);
    word = mem_read(LineLevel, line_a * NodeLanes + 6);
    if (^word[HalfWidth-1:0]) begin
      $fatal(1, "the lone leaf kept the bad parity of the junk it replaced");
    end
    for (int unsigned chunk = 0; chunk <= 8; chunk += 2) begin
      check_addr(Vrf, 1'b0, line_leaf(arr, chunk));
    end

    // Six leaves in lanes 4 to 6 of line B, the old array read from line A,
    // with junk of bad parity in the high half of lane 7 of line B
    junk = HalfWidth'({$urandom(), $urandom(), $urandom()});
    if (!(^junk)) junk[0] = !junk[0];
    word = mem_read(LineLevel, line_b * NodeLanes + 7);
    word[2*HalfWidth-1:HalfWidth] = junk;
    poke(LineLevel, line_b * NodeLanes + 7, word);
    line_place(line_b * LineUnits + 8, 3);
    line_run(OpRouteAdd, Vrf, arr, 24, line_leaf(arr, 1), "six leaves in lanes 4 to 6");
    line_unplace();
    line_array(Vrf, arr, base, leaf, count);
    if (base != line_b * LineUnits + 8 || count != 6) $fatal(1, "array placed at %0d", base);

    // Seven leaves into lanes 4 to 7 of line B's neighbour line, whose lane 7
    // has junk of bad parity in its high half beside the lone last leaf
    junk = HalfWidth'({$urandom(), $urandom(), $urandom()});
    if (!(^junk)) junk[0] = !junk[0];
    word = mem_read(LineLevel, (line_b + 1) * NodeLanes + 7);
    word[2*HalfWidth-1:HalfWidth] = junk;
    poke(LineLevel, (line_b + 1) * NodeLanes + 7, word);
    line_place((line_b + 1) * LineUnits + 8, 3);
    line_run(OpRouteAdd, Vrf, arr, 24, line_leaf(arr, 3), "seven leaves beside bad junk");
    line_unplace();
    word = mem_read(LineLevel, (line_b + 1) * NodeLanes + 7);
    if (word[2*HalfWidth-1:HalfWidth] != junk) $fatal(1, "the merge changed the other half");
    if (^word[HalfWidth-1:0]) $fatal(1, "the merged leaf has bad parity");
    if (!(^word[RowWidth-1:0])) $fatal(1, "the merged row hides the other half's bad parity");
    for (int unsigned chunk = 0; chunk <= 8; chunk++) begin
      if (chunk % 2 == 0 || chunk == 1 || chunk == 3) check_addr(Vrf, 1'b0, line_leaf(arr, chunk));
    end

    // A lone first leaf at an odd half whose even half is a live leaf with
    // bad parity: the live leaf keeps its bits and still traps
    line_place(line_a * LineUnits + 14, 0);
    line_run(OpRouteAdd, Vrf, one, 24, line_leaf(one, 5), "a leaf at an even half");
    line_unplace();
    corrupt(LineLevel, line_a * NodeLanes + 7, 1'b0, 1'b1);
    line_place(line_a * LineUnits + 15, 0);
    allow_perr = 1'b1;
    line_run(OpRouteAdd, Vrf, two, 24, line_leaf(two, 9), "a leaf at an odd half");
    line_unplace();
    line_array(Vrf, two, base, leaf, count);
    if (base != line_a * LineUnits + 15) $fatal(1, "odd leaf placed at %0d", base);
    word = mem_read(LineLevel, line_a * NodeLanes + 7);
    if (!(^word[HalfWidth-1:0]) || ^word[2*HalfWidth-1:HalfWidth] || !(^word[RowWidth-1:0])) begin
      $fatal(1, "the odd leaf's merge hid or spread the bad parity of its neighbour");
    end
    begin
      look_t got;
      lookup(Vrf, 1'b0, line_leaf(one, 5), got);
      if (!got.perr) $fatal(1, "the bad neighbour leaf no longer traps");
    end
    check_addr(Vrf, 1'b0, line_leaf(two, 9));
    corrupt(LineLevel, line_a * NodeLanes + 7, 1'b0, 1'b1);
    allow_perr = 1'b0;
    check_addr(Vrf, 1'b0, line_leaf(one, 5));

    // Three full nodes in lanes 0 to 2 of the line whose lanes 4 to 7 hold
    // the array of seven leaves, then back to three leaves in lanes 4 and 5
    // of line A, the last alone in the low half of lane 5
    line_place((line_b + 1) * LineUnits, 3);
    line_run(OpRouteAdd, Vrf, one_more, 28, line_below(one_more, 1), "three full nodes");
    line_unplace();
    line_array(Vrf, one_more, base, leaf, count);
    if (base != (line_b + 1) * LineUnits || leaf) $fatal(1, "full array placed at %0d", base);
    check_addr(Vrf, 1'b0, line_below(one_more, 1));
    line_place(line_a * LineUnits + 8, 2);
    begin
      bit          found;
      int unsigned row;
      bit          half;
      bit          node_leaf;
      find_node(Vrf, 1'b0, line_leaf(one_more, 1), LineLevel, found, row, half, node_leaf);
      bank_save(LineLevel);
      bank_skip(2 * row, 2);
    end
    run(OpRouteDelete, Vrf, 1'b0, 28, line_below(one_more, 1));
    line_unplace();
    line_skip_array(Vrf, one_more);
    bank_kept("three full nodes back to leaves");
    line_array(Vrf, one_more, base, leaf, count);
    if (base != line_a * LineUnits + 8 || !leaf || count != 3) begin
      $fatal(1, "reconverted array at %0d, %0d %s", base, count, leaf ? "leaves" : "full nodes");
    end
    for (int unsigned chunk = 0; chunk < 3; chunk++) begin
      check_addr(Vrf, 1'b0, line_leaf(one_more, chunk));
    end
    check_addr(Vrf, 1'b0, line_leaf(nbr, 3));
    chk_structure();
  endtask

  // Updates that copy or survey a 64-node child array back to back under the
  // bench's lookup load, with the line accesses of each copier job. An add
  // below one of 64 leaves copies the array as full nodes, and its delete
  // reconverts it. A delete of one of 64 full nodes' only prefix surveys the
  // array and copies it without that node, and its add copies it back.
  localparam int unsigned LinesRatePairs = 12;

  task automatic lines_rate_report(string test, int unsigned start);
    real per_update;
    per_update = real'(cycle - start) / real'(2 * LinesRatePairs);
    copy_count_on = 1'b0;
    $display("LINES_RATE %s: %0d updates, %0.1f clocks per update (budget %0d), %s", test,
             2 * LinesRatePairs, per_update, Budget, busy_on ? "busy 15/16" : "idle");
    $display("LINES_RATE %s: %0d copier jobs below the root, %0.1f line reads, %0.1f line writes and %0.2f read-modify-writes each, %0d accesses at most in one job",
             test, copy_jobs, real'(copy_reads_total) / real'(copy_jobs),
             real'(copy_writes_total) / real'(copy_jobs), real'(copy_rmws_total) / real'(copy_jobs),
             copy_access_most);
    $display("LINES_RATE %s: copiers busy %0.1f clocks per update, survey %0.1f and reconversion %0.1f clocks per update",
             test, real'(copy_clocks_total) / real'(2 * LinesRatePairs),
             real'(survey_clocks) / real'(2 * LinesRatePairs),
             real'(reconvert_clocks) / real'(2 * LinesRatePairs));
    if (copy_access_most > 2 * (ChildBits / NodeLanes + 1) + 2) begin
      $fatal(1, "a copier job took %0d accesses", copy_access_most);
    end
    if (per_update > real'(Budget)) begin
      $fatal(1, "%0.1f clocks per update is over the %0d-clock budget", per_update, Budget);
    end
  endtask

  task automatic test_lines_rate_copy();
    localparam int unsigned Vrf = 58;
    bit [31:0]   slash14;
    int unsigned start;
    int unsigned pick;
    slash14 = line_slash14(20);
    send(make_cmd(OpRouteAdd, Vrf, 1'b0, 14, v4(slash14), random_fwd()));
    for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
      send(make_cmd(OpRouteAdd, Vrf, 1'b0, 24, line_leaf(slash14, chunk), random_fwd()));
    end
    wait_idle();
    line_expect(Vrf, slash14, ChildBits, 1'b1, "64 leaves");
    pick = $urandom_range(ChildBits - 1, 0);
    run(OpRouteAdd, Vrf, 1'b0, 28, line_below(slash14, pick), random_fwd());
    line_expect(Vrf, slash14, ChildBits, 1'b0, "64 leaves with a child below one");
    run(OpRouteDelete, Vrf, 1'b0, 28, line_below(slash14, pick));
    line_expect(Vrf, slash14, ChildBits, 1'b1, "64 leaves after the delete");
    copy_count_on = 1'b1;
    start = cycle;
    for (int unsigned idx = 0; idx < LinesRatePairs; idx++) begin
      pick = $urandom_range(ChildBits - 1, 0);
      send(make_cmd(OpRouteAdd, Vrf, 1'b0, 28, line_below(slash14, pick), random_fwd()));
      send(make_cmd(OpRouteDelete, Vrf, 1'b0, 28, line_below(slash14, pick), '0));
    end
    wait_idle();
    line_expect(Vrf, slash14, ChildBits, 1'b1, "64 leaves after the updates");
    for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
      check_addr(Vrf, 1'b0, line_below(slash14, chunk));
    end
    lines_rate_report("copy", start);
  endtask

  task automatic test_lines_rate_survey();
    localparam int unsigned Vrf = 59;
    bit [31:0]   slash14;
    int unsigned start;
    int unsigned pick;
    slash14 = line_slash14(21);
    send(make_cmd(OpRouteAdd, Vrf, 1'b0, 14, v4(slash14), random_fwd()));
    for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
      send(make_cmd(OpRouteAdd, Vrf, 1'b0, 24, line_leaf(slash14, chunk), random_fwd()));
    end
    send(make_cmd(OpRouteAdd, Vrf, 1'b0, 28, line_below(slash14, 0), random_fwd()));
    wait_idle();
    line_expect(Vrf, slash14, ChildBits, 1'b0, "64 full nodes");
    pick = $urandom_range(ChildBits - 1, 1);
    run(OpRouteDelete, Vrf, 1'b0, 24, line_leaf(slash14, pick));
    line_expect(Vrf, slash14, ChildBits - 1, 1'b0, "63 full nodes");
    run(OpRouteAdd, Vrf, 1'b0, 24, line_leaf(slash14, pick), random_fwd());
    line_expect(Vrf, slash14, ChildBits, 1'b0, "64 full nodes again");
    copy_count_on = 1'b1;
    start = cycle;
    for (int unsigned idx = 0; idx < LinesRatePairs; idx++) begin
      pick = $urandom_range(ChildBits - 1, 1);
      send(make_cmd(OpRouteDelete, Vrf, 1'b0, 24, line_leaf(slash14, pick), '0));
      send(make_cmd(OpRouteAdd, Vrf, 1'b0, 24, line_leaf(slash14, pick), random_fwd()));
    end
    wait_idle();
    line_expect(Vrf, slash14, ChildBits, 1'b0, "64 full nodes after the updates");
    for (int unsigned chunk = 0; chunk < ChildBits; chunk++) begin
      check_addr(Vrf, 1'b0, line_leaf(slash14, chunk));
    end
    lines_rate_report("survey", start);
  endtask

  // Scan jobs handed to the level-4 copier while the engine is idle, as the
  // survey and the reconversion's check will hand them. The stream must give
  // every old child that the job names, in child order, each as the memory
  // image holds it, and the job must end after its last node and write nothing.
  bit                    scan_watch = 1'b0;
  gbl_route_pkg::gbl_route_node_job_t   scan_job;
  int unsigned           scan_got_pos[$];
  bit [RowWidth-1:0]     scan_got_word[$];
  int unsigned           scan_after_end = 0;
  bit                    scan_seen_busy = 1'b0;

  always @(posedge clk) begin
    if (scan_watch) begin
      if (u_dut.g_node[LineLevel].u_copy.scan_valid_o) begin
        if (!u_dut.g_node[LineLevel].u_copy.job_busy_o) scan_after_end++;
        scan_got_pos.push_back(32'(u_dut.g_node[LineLevel].u_copy.scan_pos_o));
        scan_got_word.push_back(u_dut.g_node[LineLevel].u_copy.scan_word_o);
      end
      if (u_dut.g_node[LineLevel].u_copy.job_busy_o) scan_seen_busy = 1'b1;
    end
  end

  task automatic line_scan(gbl_route_pkg::gbl_route_node_job_t job, string what);
    int unsigned       idx;
    int unsigned       want_pos [$];
    bit [RowWidth-1:0] want_word[$];
    int unsigned       limit;
    wait_idle();
    while (u_dut.node_busy != '0) @(posedge clk);
    idx = 0;
    for (int unsigned pos = 0; pos < ChildBits; pos++) begin
      if (job.old_bits[pos]) begin
        if (job.new_bits[pos]) begin
          bit [MntDataWidth-1:0] word;
          int unsigned half_addr;
          half_addr = job.old_leaf ? job.old_base + idx : job.old_base + 2 * idx;
          word = mem_read(LineLevel, half_addr / 2);
          want_pos.push_back(pos);
          if (job.old_leaf) begin
            want_word.push_back(RowWidth'(word[(half_addr%2)*HalfWidth+:HalfWidth]));
          end else begin
            want_word.push_back(word[RowWidth-1:0]);
          end
        end
        idx++;
      end
    end
    bank_save(LineLevel);
    scan_got_pos.delete();
    scan_got_word.delete();
    scan_after_end = 0;
    scan_seen_busy = 1'b0;
    @(negedge clk);
    scan_watch = 1'b1;
    scan_job = job;
    force u_dut.g_node[LineLevel].u_copy.job_i = scan_job;
    force u_dut.g_node[LineLevel].u_copy.job_valid_i = 1'b1;
    @(negedge clk);
    release u_dut.g_node[LineLevel].u_copy.job_valid_i;
    release u_dut.g_node[LineLevel].u_copy.job_i;
    limit = cycle + 20000;
    while (u_dut.g_node[LineLevel].u_copy.job_busy_o) begin
      @(posedge clk);
      if (cycle > limit) $fatal(1, "%s: scan did not end", what);
    end
    repeat (4) @(posedge clk);
    scan_watch = 1'b0;
    if (!scan_seen_busy) $fatal(1, "%s: the copier did not take the scan", what);
    if (scan_after_end != 0) $fatal(1, "%s: %0d nodes came after the job ended", what,
                                    scan_after_end);
    if (scan_got_pos.size() != want_pos.size()) begin
      $fatal(1, "%s: %0d nodes on the stream, expected %0d", what, scan_got_pos.size(),
             want_pos.size());
    end
    foreach (want_pos[at]) begin
      if (scan_got_pos[at] != want_pos[at] || scan_got_word[at] != want_word[at]) begin
        $fatal(1, "%s: node %0d at position %0d holds %h, expected position %0d with %h", what,
               at, scan_got_pos[at], scan_got_word[at], want_pos[at], want_word[at]);
      end
    end
    bank_kept({what, ": nothing written"});
  endtask

  task automatic test_lines_scan();
    localparam int unsigned Vrf = 60;
    int unsigned sizes[4];
    sizes = '{64, 13, 5, 1};
    for (int unsigned full = 0; full < 2; full++) begin
      foreach (sizes[kind]) begin
        bit [31:0]           slash14;
        int unsigned         chunks[$];
        gbl_route_pkg::gbl_route_node_job_t job;
        int unsigned         base;
        bit                  leaf;
        int unsigned         count;
        bit                  found;
        int unsigned         row;
        bit                  half;
        bit                  node_leaf;
        bit [MntDataWidth-1:0] word;
        gbl_node_t           node;
        slash14 = line_slash14(30 + 4 * full + kind);
        for (int unsigned chunk = 0; chunk < ChildBits; chunk++) chunks.push_back(chunk);
        chunks.shuffle();
        for (int unsigned idx = 0; idx < sizes[kind]; idx++) begin
          if (full && idx == 0) begin
            send(make_cmd(OpRouteAdd, Vrf, 1'b0, 28, line_below(slash14, chunks[idx]),
                          random_fwd()));
          end
          send(make_cmd(OpRouteAdd, Vrf, 1'b0, 24, line_leaf(slash14, chunks[idx]), random_fwd()));
        end
        wait_idle();
        line_expect(Vrf, slash14, sizes[kind], !full, "array to scan");
        find_node(Vrf, 1'b0, v4(slash14), LineParent, found, row, half, node_leaf);
        word = mem_read(LineParent, row);
        node = gbl_node_t'(word[NodeWidth-1:0]);
        job = '0;
        job.scan = 1'b1;
        job.old_base = node.child_base;
        job.old_leaf = node.child_leaf;
        job.old_bits = node.child_bitmap;
        for (int unsigned round = 0; round < 5; round++) begin
          case (round)
            0: job.new_bits = node.child_bitmap;
            1: job.new_bits = '0;
            2: job.new_bits = ChildBits'(1) << chunks[sizes[kind]-1];
            3: job.new_bits = {$urandom(), $urandom()} & node.child_bitmap;
            default: job.new_bits = {$urandom(), $urandom()};
          endcase
          line_scan(job, $sformatf("scan of %0d %s, round %0d", sizes[kind],
                                   full ? "full nodes" : "leaves", round));
        end
      end
    end
  endtask

  `GBL_TB_TEST(default_route)
  `GBL_TB_TEST(add_delete)
  `GBL_TB_TEST(lengths)
  `GBL_TB_TEST(boundaries)
  `GBL_TB_TEST(leaf_convert)
  `GBL_TB_TEST(collapse)
  `GBL_TB_TEST(delete_in_place)
  `GBL_TB_TEST(remove_nodes)
  `GBL_TB_TEST(remove_siblings)
  `GBL_TB_TEST(survey_review)
  `GBL_TB_TEST(prune_emptied)
  `GBL_TB_TEST(modify)
  `GBL_TB_TEST(exhaust)
  `GBL_TB_TEST(parity)
  `GBL_TB_TEST(stale_parity)
  `GBL_TB_TEST(inline)
  `GBL_TB_TEST(prune)
  `GBL_TB_TEST(empty_vrf)
  `GBL_TB_TEST(reset_mid)
  `GBL_TB_TEST(atomic)
  `GBL_TB_TEST(overlap)
  `GBL_TB_TEST(walk_hazard)
  `GBL_TB_TEST(mark_wrap)
  `GBL_TB_TEST(random)
  `GBL_TB_TEST(rate)
  `GBL_TB_TEST(reclaim)
  `GBL_TB_TEST(reclaim_parity)
  `GBL_TB_TEST(reclaim_reset)
  `GBL_TB_TEST(reconvert)
  `GBL_TB_TEST(reconvert_reset)
  `GBL_TB_TEST(rows_share)
  `GBL_TB_TEST(rows_gather)
  `GBL_TB_TEST(rows_parity)
  `GBL_TB_TEST(rows_largest)
  `GBL_TB_TEST(rows_rate)
  `GBL_TB_TEST(scan_survey)
  `GBL_TB_TEST(scan_reconvert)
  `GBL_TB_TEST(lines_sizes)
  `GBL_TB_TEST(lines_convert)
  `GBL_TB_TEST(lines_place)
  `GBL_TB_TEST(lines_scan)
  `GBL_TB_TEST(lines_rate_copy)
  `GBL_TB_TEST(lines_rate_survey)
`ifdef GBL_TB_ONLY
  `include "tb_only.svh"
`endif

  initial begin
    int unsigned seed;
    cmd_valid = 1'b0;
    cmd       = '0;
    cpl_ready = 1'b1;
    init_req  = '0;
    if (!$value$plusargs("SEED=%d", test_seed)) test_seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("COUNT=%d", random_count)) random_count = 2000;
    if (!$value$plusargs("VRFS=%d", random_vrfs)) random_vrfs = 4;
    // Every test process takes its generator from the shared one at time
    // zero. Seeding the shared one again here keeps the background draws the
    // same whichever tests the build holds.
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    if ($test$plusargs("IDLE")) busy_on = 1'b0;
    if ($test$plusargs("WHOLE")) whole_mode = 1'b1;
    if ($test$plusargs("STALL")) begin
      alloc_percent = 40;
      free_percent  = 40;
      cpl_percent   = 50;
    end
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    test_go = 1'b1;
    #1;
    if (!test_claimed) $fatal(1, "unknown test %s", test_name);
    wait (test_done);
    finish_checks();
    $display("CHECKS %0d lookups compared, %0d commands completed, %0d allocations, %0d frees",
             compares, completions, alloc_count, free_count);
    $display("OVERLAP %0d walk reads, %0d while the back end held a command, %0d during its builds",
             walk_reads, walk_reads_held, walk_reads_copying);
    $display("OVERLAP %0d walks ready while the back end held a command, %0d walks repeated",
             walks_ready_held, walk_repeats);
    $display("OVERLAP %0d commits, %0d during the next walk, %0d on the row it requested then",
             commits_seen, commits_mid_walk, commits_on_request);
    $display("INLINE %0d inline prefix parts in the last structure check", inline_leaves_seen);
    $display("WHOLE %0d result blocks taken whole, %0d held blocks taken back", whole_count,
             held_count);
    if (whole_mode && (whole_count == 0 || held_count != whole_count || whole_out || hold_valid)) begin
      $fatal(1, "whole-take sequences incomplete: %0d whole, %0d held", whole_count, held_count);
    end
    $display("TEST LENGTH %0d clocks, watchdog at %0d", cycle, watchdog_limit);
    $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  // Clocks from time zero to the end of each test at the seeds and plusargs of
  // tests.list, the longest run of a test in a build rounded up to a thousand.
  // Random and rate give their clocks per command, the longest of any build
  // rounded up to ten. A test without a figure for the large or formal build
  // gets its small figure or the longest figure of the build, whichever is
  // larger.
  localparam int unsigned CommandClocks = 120;

  function automatic int unsigned small_clocks(string name);
    case (name)
      "default_route": return 1_000;
      "add_delete": return 9_000;
      "lengths": return 38_000;
      "boundaries": return 127_000;
      "leaf_convert": return 4_000;
      "collapse": return 1_000;
      "delete_in_place": return 9_000;
      "remove_nodes": return 12_000;
      "remove_siblings": return 9_000;
      "survey_review": return 313_000;
      "prune_emptied": return 5_000;
      "modify": return 13_000;
      "exhaust": return 24_000;
      "parity": return 2_000;
      "stale_parity": return 23_000;
      "inline": return 11_000;
      "prune": return 11_000;
      "empty_vrf": return 1_000;
      "reset_mid": return 5_000;
      "atomic": return 68_000;
      "mark_wrap": return 74_000;
      "overlap": return 33_000;
      "walk_hazard": return 455_000;
      "reclaim": return 400_000;
      "reclaim_parity": return 400_000;
      "reclaim_reset": return 400_000;
      "reconvert": return 400_000;
      "reconvert_reset": return 100_000;
      "rows_share": return 9_000;
      "rows_gather": return 6_000;
      "rows_parity": return 3_000;
      "rows_largest": return 34_000;
      "rows_rate": return 53_000;
      "scan_survey": return 31_000;
      "scan_reconvert": return 14_000;
      "lines_sizes": return 86_000;
      "lines_convert": return 211_000;
      "lines_place": return 4_000;
      "lines_scan": return 33_000;
      "lines_rate_copy": return 34_000;
      "lines_rate_survey": return 35_000;
      default: return 127_000;
    endcase
  endfunction

  function automatic int unsigned test_clocks(string name);
    int unsigned longest;
    if (name == "random" || name == "rate") return CommandClocks * random_count;
    if (VrfCount > 64) begin
      case (name)
        "lengths": return 38_000;
        "boundaries": return 126_000;
        "parity": return 2_000;
        "mark_wrap": return 74_000;
        "delete_in_place": return 9_000;
        "walk_hazard": return 377_000;
        default: longest = 126_000;
      endcase
    end else if (VrfCount < 64) begin
      case (name)
        "lengths": return 10_000;
        "boundaries": return 45_000;
        default: longest = 45_000;
      endcase
    end else begin
      return small_clocks(name);
    end
    return (small_clocks(name) > longest) ? small_clocks(name) : longest;
  endfunction

  // A test fails at three times its normal length, whatever it waits for
  localparam int unsigned WatchdogMargin = 3;

  int unsigned watchdog_limit;

  initial begin
    wait (test_go);
    if (!$value$plusargs("TIMEOUT=%d", watchdog_limit)) begin
      watchdog_limit = WatchdogMargin * test_clocks(test_name);
    end
    while (cycle < watchdog_limit) @(posedge clk);
    $fatal(1, "watchdog: %s still running after %0d clocks", test_name, watchdog_limit);
  end

endmodule
