// Unit testbench for gbl_node_alloc, tests selected by +TEST=<name>
module tb_node_alloc;
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_node_alloc_pkg::*;

  localparam int unsigned LimboDepth = 32;
  localparam int unsigned RetireDelay = 54;

  // Pool 1 takes seven eighths of its bank, pool 2 just over half of its
  // bank and the result pool one unit less, so the bench runs pools of even
  // and odd unit counts that are not powers of two
  function automatic logic [PoolCount-1:0][31:0] bench_units();
    logic [PoolCount-1:0][31:0] unit_count;
    for (int unsigned pool = 0; pool < PoolCount; pool++) begin
      unit_count[pool] = gbl_pool_units(pool);
      if (pool == 1) unit_count[pool] = unit_count[pool] - unit_count[pool] / 8;
      if (pool == 2) unit_count[pool] = unit_count[pool] / 2 + unit_count[pool] / 16;
      if (pool == PoolResult) unit_count[pool] = unit_count[pool] - unit_count[pool] / 8 - 1;
    end
    return unit_count;
  endfunction

  localparam logic [PoolCount-1:0][31:0] BenchUnits = bench_units();

  typedef logic [MntDataWidth-1:0] word_t;

  typedef enum byte {
    UnitFree,
    UnitLive,
    UnitLimbo,
    UnitReserved,
    UnitLeaked
  } unit_state_e;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                 clk;
  logic                                 rst_n;
  logic                                 init_done;
  logic                                 ready;
  logic                                 alloc_valid;
  logic                                 alloc_ready;
  gbl_alloc_req_t                       alloc_req;
  logic                                 alloc_done;
  gbl_alloc_rsp_t                       alloc_rsp;
  logic                                 free_valid;
  logic                                 free_ready;
  gbl_free_t                            free_data;
  logic           [DrainCountWidth-1:0] retire_count;
  gbl_mnt_req_t   [      PoolCount-1:0] dut_req;
  logic           [      PoolCount-1:0] dut_lock;
  logic           [      PoolCount-1:0] dut_gnt;
  gbl_mnt_rsp_t   [      PoolCount-1:0] dut_rsp;
  gbl_perr_t                            perr;
  gbl_pool_stat_t [      PoolCount-1:0] pool_stat;

  gbl_node_alloc #(
      .LimboDepth(LimboDepth),
      .PoolUnits (BenchUnits)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .init_done_i   (init_done),
      .ready_o       (ready),
      .alloc_valid_i (alloc_valid),
      .alloc_ready_o (alloc_ready),
      .alloc_req_i   (alloc_req),
      .alloc_done_o  (alloc_done),
      .alloc_rsp_o   (alloc_rsp),
      .free_valid_i  (free_valid),
      .free_ready_o  (free_ready),
      .free_i        (free_data),
      .retire_count_i(retire_count),
      .mnt_req_o     (dut_req),
      .mnt_lock_o    (dut_lock),
      .mnt_gnt_i     (dut_gnt),
      .mnt_rsp_i     (dut_rsp),
      .perr_o        (perr),
      .pool_stat_o   (pool_stat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------

  string           test_name;
  bit              seed_given = 1'b0;
  int unsigned     seed;
  int unsigned     mix_ops;
  bit              mix_result_only;
  bit              debug = 1'b0;
  bit              started = 1'b0;
  int unsigned     busy_mode = 1;  // 0 idle, 1 one free cycle in 16, 2 random
  bit              retire_hold = 1'b0;
  int unsigned     errors = 0;
  longint unsigned cycle = 0;

  // Each test runs in a process of its own, started when its name is given,
  // because the simulator inlines every task into its calling process and one
  // dispatching process would compile all tests as one function. The test's
  // process is seeded from +SEED, so its random stream depends on that alone.
  bit              test_go = 1'b0;
  bit              test_claimed = 1'b0;
  bit              test_done = 1'b0;

  `define GBL_TB_RUN(NAME) \
  initial begin \
    wait (test_go); \
    if (test_name == `"NAME`") begin \
      if (seed_given) process::self().srandom(seed); \
      test_claimed = 1'b1; \
      test_``NAME(); \
      test_done = 1'b1; \
    end \
  end

  // A build for a few tests only names them in tb_only.svh, and leaves the rest out
`ifdef GBL_TB_ONLY
  `define GBL_TB_TEST(NAME)
`else
  `define GBL_TB_TEST(NAME) `GBL_TB_RUN(NAME)
`endif

  function automatic int unsigned pool_units(int unsigned pool);
    return BenchUnits[pool];
  endfunction

  function automatic int unsigned pool_bits(int unsigned pool);
    return $clog2(BenchUnits[pool]);
  endfunction

  // A node record holds the order and two links as wide as the pool's unit
  // address in a leaf's internal bitmap, or else takes the block's whole first
  // row, and then every block is a whole number of rows
  function automatic int unsigned granule(int unsigned pool);
    if (pool == PoolResult) return 1;
    return (InternalBits >= OrderWidth + 2 * pool_bits(pool)) ? 1 : 2;
  endfunction

  // The last unit, or the last row for a two-unit record, is never handed out
  function automatic int unsigned usable_units(int unsigned pool);
    return pool_units(pool) - granule(pool);
  endfunction

  function automatic int unsigned order_of(int unsigned unit_count);
    int unsigned order = 0;
    while ((1 << order) < unit_count) order++;
    return order;
  endfunction

  function automatic int unsigned top_bit(int unsigned value);
    int unsigned position = 0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if ((value >> bit_index) & 1) position = bit_index;
    end
    return position;
  endfunction

  // The largest array is 2 x ChildBits half rows or ChildBits result words,
  // less in a pool too small for it. The result pool keeps a reserve of one
  // block of that order; node pools keep none.
  function automatic int unsigned largest_order(int unsigned pool);
    int unsigned wanted = (pool == PoolResult) ? Stride : Stride + 1;
    return (wanted < top_bit(usable_units(pool))) ? wanted : top_bit(usable_units(pool));
  endfunction

  function automatic bit has_reserve(int unsigned pool);
    return pool == PoolResult;
  endfunction

  function automatic int unsigned max_request(int unsigned pool);
    return 1 << largest_order(pool);
  endfunction

  // A request above 32 units holds its whole power-of-two block, and a smaller
  // one its exact size in whole granules
  localparam int unsigned ExactLimit = 32;

  function automatic int unsigned held_units(int unsigned pool, int unsigned unit_count);
    if (unit_count > ExactLimit) return 1 << order_of(unit_count);
    return (unit_count + granule(pool) - 1) / granule(pool) * granule(pool);
  endfunction

  // A node pool has four zones, each a quarter of its usable units rounded
  // to the nearest block of its largest request, or one zone where a quarter is
  // smaller than that block. The result pool is one zone.
  function automatic int unsigned zone_count(int unsigned pool);
    if (pool == PoolResult) return 1;
    return ((usable_units(pool) / 4) >= (1 << largest_order(pool))) ? 4 : 1;
  endfunction

  function automatic int unsigned zone_bound(int unsigned pool, int unsigned zone);
    longint unsigned share;
    if (zone >= zone_count(pool)) return usable_units(pool);
    share = longint'(usable_units(pool)) * zone / zone_count(pool);
    share += (1 << largest_order(pool)) / 2;
    return int'(share / (1 << largest_order(pool)) * (1 << largest_order(pool)));
  endfunction

  // Zone bounds of every pool, worked out once
  int unsigned zone_starts[PoolCount][5];

  initial begin
    for (int unsigned pool = 0; pool < PoolCount; pool++) begin
      for (int unsigned zone = 0; zone < 5; zone++) zone_starts[pool][zone] = zone_bound(pool, zone);
    end
  end

  function automatic int unsigned zone_start(int unsigned pool, int unsigned zone);
    return zone_starts[pool][(zone < 4) ? zone : 4];
  endfunction

  function automatic int unsigned zone_of(int unsigned pool, int unsigned unit);
    return int'(unit >= zone_starts[pool][1]) + int'(unit >= zone_starts[pool][2])
        + int'(unit >= zone_starts[pool][3]);
  endfunction

  function automatic bit in_one_zone(int unsigned pool, int unsigned base, int unsigned order);
    return zone_of(pool, base) == zone_of(pool, base + (1 << order) - 1);
  endfunction

  // Initial free blocks: each zone's units as its maximal aligned blocks
  typedef struct {
    int unsigned base;
    int unsigned order;
  } initial_block_t;

  function automatic void initial_blocks(int unsigned pool, ref initial_block_t blocks[$]);
    blocks.delete();
    for (int unsigned zone = 0; zone < zone_count(pool); zone++) begin
      int unsigned unit = zone_start(pool, zone);
      int unsigned last = zone_start(pool, zone + 1);
      while (unit < last) begin
        int unsigned order = 0;
        while (((unit >> (order + 1)) << (order + 1)) == unit && unit + (2 << order) <= last)
          order++;
        blocks.push_back('{base: unit, order: order});
        unit += 1 << order;
      end
    end
  endfunction

  // Base of the block of an order that a pool fresh from its build holds at
  // the head of a zone's list, the last one built, or -1 when there is none
  function automatic int initial_block(int unsigned pool, int unsigned order,
                                       int unsigned zone = 0);
    initial_block_t blocks[$];
    int base = -1;
    initial_blocks(pool, blocks);
    foreach (blocks[index]) begin
      if (blocks[index].order == order && zone_of(pool, blocks[index].base) == zone) begin
        base = blocks[index].base;
      end
    end
    return base;
  endfunction

  function automatic logic [TableIdWidth-1:0] pool_table(int unsigned pool);
    if (pool == PoolResult) return TblResult;
    return TblNode0 + TableIdWidth'(pool + 1);
  endfunction

  function automatic bit pool_is_result(int unsigned pool);
    return pool == PoolResult;
  endfunction

  function automatic bit pool_usable(int unsigned pool);
    return 1'b1;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $time, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Drain marks: admitted lookups retire a fixed delay later
  // ---------------------------------------------------------------------------

  // The model counts in 64 bits, so it never wraps; the DUT sees the low 16 bits
  longint unsigned                       admit_total;
  longint unsigned                       retire_total;
  longint unsigned                       admit_history[RetireDelay];
  logic            [DrainCountWidth-1:0] admit_count;

  assign admit_count  = DrainCountWidth'(admit_total);
  assign retire_count = DrainCountWidth'(retire_total);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_total  <= 0;
      retire_total <= 0;
      for (int idx = 0; idx < RetireDelay; idx++) admit_history[idx] <= 0;
    end else begin
      admit_total <= admit_total + ((busy_mode != 0) ? 1 : 0);
      admit_history[0] <= admit_total;
      for (int idx = 1; idx < RetireDelay; idx++) admit_history[idx] <= admit_history[idx-1];
      if (!retire_hold) begin
        retire_total <= (busy_mode != 0) ? admit_history[RetireDelay-1] : admit_total;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Tables: per pool a lock-keeping share, the port arbiter and the RAM
  // ---------------------------------------------------------------------------

  gbl_mnt_req_t                 eng_req           [PoolCount];
  logic                         eng_lock          [PoolCount];
  logic         [PoolCount-1:0] eng_gnt;
  gbl_mnt_rsp_t [PoolCount-1:0] eng_rsp;
  gbl_mnt_req_t                 raw_req           [PoolCount];
  logic         [PoolCount-1:0] raw_gnt;
  gbl_mnt_rsp_t [PoolCount-1:0] raw_rsp;
  logic                         init_run;
  logic         [PoolCount-1:0] init_finished;
  logic         [PoolCount-1:0] lock_overlap_seen;

  for (genvar pool = 0; pool < PoolCount; pool++) begin : g_table
    localparam logic [TableIdWidth-1:0] TableId = (pool == PoolResult) ? TblResult :
        TblNode0 + TableIdWidth'(pool + 1);
    localparam int unsigned Rows = gbl_table_rows(TableId);
    localparam int unsigned Width = gbl_table_width(TableId);
    localparam int unsigned AddrBits = $clog2(Rows);

    gbl_mnt_req_t [ MntReqs-1:0] arb_req;
    logic         [ MntReqs-1:0] arb_gnt;
    gbl_mnt_rsp_t [ MntReqs-1:0] arb_rsp;
    logic                        lk_req;
    logic         [AddrBits-1:0] lk_addr;
    logic                        sram_req;
    logic                        sram_we;
    logic         [AddrBits-1:0] sram_addr;
    logic         [   Width-1:0] sram_wdata;
    logic         [   Width-1:0] sram_rdata;
    logic         [  AddrBits:0] init_row;
    logic         [         3:0] slot;

    // Lookup load
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot    <= 4'(pool);
        lk_req  <= 1'b0;
        lk_addr <= '0;
      end else begin
        slot    <= slot + 4'd1;
        lk_addr <= AddrBits'($urandom);
        unique case (busy_mode)
          1: lk_req <= (slot + 4'd1) != 4'd15;
          2: lk_req <= ((slot + 4'd1) != 4'd15) && ($urandom_range(99, 0) < 70);
          default: lk_req <= 1'b0;
        endcase
      end
    end

    // Initialization: every row to zero
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        init_row <= '0;
      end else if (init_run && arb_gnt[MntInit]) begin
        init_row <= init_row + 1'b1;
      end
    end

    assign init_finished[pool] = 32'(init_row) >= Rows;
    assign arb_req[MntInit] = '{
            valid: init_run && !init_finished[pool],
            we: 1'b1,
            fill: 1'b0,
            lanes: '0,
            addr: MntAddrWidth'(init_row),
            wdata: '0
        };

    // Two-to-one share: a locked read keeps the port for its owner
    logic share_owner_valid_q;
    logic share_owner_dut_q;
    logic share_last_dut_q;
    logic share_wait_valid_q;
    logic share_wait_dut_q;
    logic pick_dut;
    logic pick_eng;
    logic dut_owns;
    logic eng_owns;
    logic [1:0] share_rd_dut_q;
    logic [1:0] share_rd_eng_q;

    assign dut_owns = share_owner_valid_q && share_owner_dut_q && dut_lock[pool];
    assign eng_owns = share_owner_valid_q && !share_owner_dut_q && eng_lock[pool];

    always_comb begin
      pick_dut = 1'b0;
      pick_eng = 1'b0;
      if (dut_owns) pick_dut = dut_req[pool].valid;
      else if (eng_owns) pick_eng = eng_req[pool].valid;
      else if (share_wait_valid_q) begin
        // A request shown to the arbiter stays until granted
        pick_dut = share_wait_dut_q;
        pick_eng = !share_wait_dut_q;
      end else if (dut_req[pool].valid && eng_req[pool].valid) begin
        pick_dut = !share_last_dut_q;
        pick_eng = share_last_dut_q;
      end else begin
        pick_dut = dut_req[pool].valid;
        pick_eng = eng_req[pool].valid;
      end
    end

    assign arb_req[MntEngine] = pick_dut ? dut_req[pool] : (pick_eng ? eng_req[pool] : '0);
    assign dut_gnt[pool]      = pick_dut && arb_gnt[MntEngine];
    assign eng_gnt[pool]      = pick_eng && arb_gnt[MntEngine];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        share_owner_valid_q <= 1'b0;
        share_owner_dut_q   <= 1'b0;
        share_last_dut_q    <= 1'b0;
        share_rd_dut_q      <= '0;
        share_rd_eng_q      <= '0;
        share_wait_valid_q  <= 1'b0;
        share_wait_dut_q    <= 1'b0;
      end else begin
        share_wait_valid_q <= (pick_dut || pick_eng) && !arb_gnt[MntEngine];
        share_wait_dut_q   <= pick_dut;
        if (arb_gnt[MntEngine]) share_last_dut_q <= pick_dut;
        if (share_owner_valid_q && !(share_owner_dut_q ? dut_lock[pool] : eng_lock[pool])) begin
          share_owner_valid_q <= 1'b0;
        end
        if (dut_gnt[pool] && !dut_req[pool].we && dut_lock[pool]) begin
          share_owner_valid_q <= 1'b1;
          share_owner_dut_q   <= 1'b1;
        end
        if (eng_gnt[pool] && !eng_req[pool].we && eng_lock[pool]) begin
          share_owner_valid_q <= 1'b1;
          share_owner_dut_q   <= 1'b0;
        end
        share_rd_dut_q <= {share_rd_dut_q[0], dut_gnt[pool] && !dut_req[pool].we};
        share_rd_eng_q <= {share_rd_eng_q[0], eng_gnt[pool] && !eng_req[pool].we};
      end
    end

    assign dut_rsp[pool]           = '{rvalid: share_rd_dut_q[1], rdata: arb_rsp[MntEngine].rdata};
    assign eng_rsp[pool]           = '{rvalid: share_rd_eng_q[1], rdata: arb_rsp[MntEngine].rdata};
    assign lock_overlap_seen[pool] = dut_lock[pool] && eng_lock[pool] && share_owner_valid_q;

    // A read-modify-write is open from its locked read's grant until its lock
    // drops, and no two are open on the table at once
    logic dut_rmw_open_q;
    logic eng_rmw_open_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dut_rmw_open_q <= 1'b0;
        eng_rmw_open_q <= 1'b0;
      end else begin
        dut_rmw_open_q <= dut_lock[pool]
            && (dut_rmw_open_q || (dut_gnt[pool] && !dut_req[pool].we));
        eng_rmw_open_q <= eng_lock[pool]
            && (eng_rmw_open_q || (eng_gnt[pool] && !eng_req[pool].we));
        if (dut_rmw_open_q && eng_rmw_open_q) begin
          fail($sformatf("pool %0d: two read-modify-writes open", pool));
        end
      end
    end

    assign arb_req[MntRaw]         = raw_req[pool];
    assign raw_gnt[pool]           = arb_gnt[MntRaw];
    assign raw_rsp[pool]           = arb_rsp[MntRaw];
    assign arb_req[MntScrub]       = '0;

    gbl_port_arbiter #(
        .Depth(Rows),
        .Width(Width)
    ) u_arbiter (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .lk_req_i    (lk_req),
        .lk_we_i     (1'b0),
        .lk_addr_i   (lk_addr),
        .lk_wdata_i  ('0),
        .mnt_req_i   (arb_req),
        .mnt_gnt_o   (arb_gnt),
        .mnt_rsp_o   (arb_rsp),
        .sram_req_o  (sram_req),
        .sram_we_o   (sram_we),
        .sram_addr_o (sram_addr),
        .sram_wdata_o(sram_wdata),
        .sram_rdata_i(sram_rdata)
    );

    gbl_sram_sp #(
        .Depth(Rows),
        .Width(Width)
    ) u_sram (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (sram_req),
        .we_i   (sram_we),
        .addr_i (sram_addr),
        .wdata_i(sram_wdata),
        .rdata_o(sram_rdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Requesters: engine model and raw access, driven between clock edges
  // ---------------------------------------------------------------------------

  bit              eng_busy       [PoolCount];
  bit              free_port_busy;

  // ---------------------------------------------------------------------------
  // Reference model of the pools, written from the specification
  // ---------------------------------------------------------------------------

  unit_state_e     unit_state     [PoolCount] [];
  longint unsigned unit_mark      [PoolCount] [];
  int unsigned     last_free_cycle[PoolCount];

  typedef struct {
    int unsigned base;
    int unsigned unit_count;
    word_t       pattern;
    word_t       last_pattern;
    bit          filled;
    bit          freeing;
  } live_block_t;

  live_block_t live[PoolCount][$];

  typedef struct {
    int unsigned     pool;
    int unsigned     base;
    int unsigned     unit_count;
    longint unsigned mark;
  } limbo_block_t;

  limbo_block_t model_limbo[$];

  // Base of the block a pool handed out whole from its reserve, or -1. The
  // whole block is live in the model until a free of that base, which frees
  // it whole whatever size it names.
  int reserve_out_base[PoolCount];

  typedef struct {
    int unsigned     pool;
    int unsigned     unit_count;
    bit              reserve;
    longint unsigned accepted;
    bit              strict;
  } pending_alloc_t;

  pending_alloc_t pending           [$];
  int unsigned    perr_count;
  gbl_perr_t      perr_seen         [$];
  int unsigned    done_count;
  int unsigned    fail_count;
  int unsigned    whole_count;
  bit             strict_all = 1'b0;
  int unsigned    last_base;
  bit             last_ok;

  function automatic int unsigned count_units(int unsigned pool, unit_state_e state);
    int unsigned total = 0;
    foreach (unit_state[pool][unit]) if (unit_state[pool][unit] == state) total++;
    return total;
  endfunction

  // Free units before each unit, rebuilt for each check that needs it
  int unsigned free_prefix[];

  function automatic void build_prefix(int unsigned pool);
    free_prefix = new[pool_units(pool) + 1];
    free_prefix[0] = 0;
    for (int unsigned unit = 0; unit < pool_units(pool); unit++) begin
      free_prefix[unit+1] = free_prefix[unit] + ((unit_state[pool][unit] == UnitFree) ? 1 : 0);
    end
  endfunction

  function automatic bit range_free(int unsigned base, int unsigned order);
    return free_prefix[base+(1<<order)] - free_prefix[base] == (1 << order);
  endfunction

  // A buddy system's free blocks are the maximal free aligned blocks that lie
  // in one zone. A block whose parent reaches past the pool's end or into
  // another zone is maximal.
  function automatic bit block_maximal(int unsigned pool, int unsigned base, int unsigned order);
    int unsigned parent;
    if (base + (1 << order) > pool_units(pool) || !range_free(base, order)) return 1'b0;
    if (!in_one_zone(pool, base, order)) return 1'b0;
    parent = base & ~((2 << order) - 1);
    if (parent + (2 << order) > pool_units(pool)) return 1'b1;
    if (!in_one_zone(pool, parent, order + 1)) return 1'b1;
    return !range_free(parent, order + 1);
  endfunction

  // Smallest order at or above the request that has a free block
  function automatic int expected_order(int unsigned pool, int unsigned order);
    build_prefix(pool);
    for (int unsigned k = order; k < pool_bits(pool); k++) begin
      for (int unsigned base = 0; base < pool_units(pool); base += (1 << k)) begin
        if (block_maximal(pool, base, k)) return k;
      end
    end
    return -1;
  endfunction

  // A request held at its exact size takes the lowest zone with a free block
  // of its order or above, a larger one the highest, and the zone's smallest
  // such block. Returns that order and sets the zone, or -1.
  function automatic int expected_pick(int unsigned pool, int unsigned order, bit held_whole,
                                       output int unsigned zone);
    build_prefix(pool);
    for (int unsigned step = 0; step < zone_count(pool); step++) begin
      zone = held_whole ? zone_count(pool) - 1 - step : step;
      for (int unsigned k = order; k < pool_bits(pool); k++) begin
        for (int unsigned base = 0; base < pool_units(pool); base += (1 << k)) begin
          if (zone_of(pool, base) == zone && block_maximal(pool, base, k)) return k;
        end
      end
    end
    return -1;
  endfunction

  // Base of the block that a pool fresh from reset hands out first for a
  // request of the order, and the order of the initial block it comes from
  function automatic int unsigned initial_pick(int unsigned pool, int unsigned order,
                                               output int unsigned block_order);
    int unsigned zone;
    block_order = expected_pick(pool, order, (1 << order) > ExactLimit, zone);
    return initial_block(pool, block_order, zone);
  endfunction

  function automatic int unsigned blocks_from(int unsigned pool, int unsigned order);
    int unsigned total = 0;
    build_prefix(pool);
    for (int unsigned k = order; k < pool_bits(pool); k++) begin
      for (int unsigned base = 0; base < pool_units(pool); base += (1 << k)) begin
        if (block_maximal(pool, base, k)) total++;
      end
    end
    return total;
  endfunction

  // A request is granted when a block holds it, unless the pool keeps a
  // reserve, the request has no reserve bit and the block it would take or
  // split is the last free one of the reserve order or above and is itself of
  // the reserve order (a larger one leaves a block of that order when split)
  function automatic bit grantable(int unsigned pool, int unsigned order, bit reserve);
    int found = expected_order(pool, order);
    if (found < 0) return 1'b0;
    if (reserve || !has_reserve(pool) || found != int'(largest_order(pool))) return 1'b1;
    return blocks_from(pool, largest_order(pool)) > 1;
  endfunction

  function automatic int unsigned limbo_units(int unsigned pool);
    return count_units(pool, UnitLimbo);
  endfunction

  // Pattern for a live block's first unit, never a free record
  function automatic word_t live_pattern(int unsigned pool);
    word_t word;
    word = '0;
    if (pool_is_result(pool)) begin
      word[0+:FwdWidth] = FwdWidth'($urandom);
      word[ResultEntryWidth+:FwdWidth] = FwdWidth'($urandom);
      word[ResultWordWidth-1] = ^word[ResultWordWidth-2:0];
    end else begin
      for (int half = 0; half < 2; half++) begin
        logic [HalfWidth-1:0] leaf;
        leaf = {$urandom, $urandom, $urandom};
        leaf[0] = 1'b0;
        leaf[HalfWidth-1] = 1'b0;
        leaf[HalfWidth-1] = ^leaf;
        word[half*HalfWidth+:HalfWidth] = leaf;
      end
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Allocation and free drivers
  // ---------------------------------------------------------------------------

  // Responses, checked against the model in request order
  always @(negedge clk) begin
    if (started && rst_n && alloc_done) begin
      pending_alloc_t request;
      done_count++;
      if (pending.size() == 0) begin
        fail("alloc_done without a request");
      end else begin
        request = pending.pop_front();
        if (debug)
          $display(
              "%0t: alloc pool %0d units %0d reserve %0d -> ok %0d base %0d",
              $time,
              request.pool,
              request.unit_count,
              request.reserve,
              alloc_rsp.ok,
              alloc_rsp.base
          );
        last_ok   = alloc_rsp.ok;
        last_base = alloc_rsp.base;
        check_response(request, alloc_rsp);
      end
    end
    if (started && rst_n && perr.valid) begin
      perr_count++;
      perr_seen.push_back(perr);
      $display("%0t: parity report table %0d row %0d", $time, perr.table_id, perr.addr);
    end
  end

  function automatic void check_response(pending_alloc_t request, gbl_alloc_rsp_t rsp);
    int unsigned pool = request.pool;
    int unsigned unit_count;
    int unsigned order;
    int unsigned base = rsp.base;
    bit settled;
    if (pool >= PoolCount) begin
      if (rsp.ok) fail("allocation from a missing pool succeeded");
      return;
    end
    unit_count = held_units(pool, request.unit_count);
    order = order_of(unit_count);
    settled = last_free_cycle[pool] < request.accepted;
    if (request.unit_count == 0 || order > largest_order(pool)) begin
      if (rsp.ok) fail($sformatf("pool %0d granted %0d units", pool, request.unit_count));
      else fail_count++;
      return;
    end
    if (!rsp.ok) begin
      fail_count++;
      if (settled) begin
        if (limbo_units(pool) != 0)
          fail($sformatf("pool %0d failed %0d units with blocks in limbo", pool, unit_count));
        if (grantable(pool, order, request.reserve))
          fail($sformatf("pool %0d failed %0d units with space", pool, unit_count));
      end
      return;
    end
    if ((base & ((1 << order) - 1)) != 0 || base + unit_count > usable_units(pool)) begin
      fail($sformatf(
           "pool %0d units %0d base %0d misaligned or out of range", pool, unit_count, base));
      return;
    end
    if (settled && !grantable(pool, order, request.reserve)) begin
      fail($sformatf("pool %0d granted %0d units past its reserve", pool, unit_count));
    end
    if ((request.strict || strict_all) && settled) begin
      int unsigned expect_zone;
      int expect_order = expected_pick(pool, order, unit_count > ExactLimit, expect_zone);
      if (expect_order < 0 || (base & ((1 << expect_order) - 1)) != 0 || !block_maximal(
              pool, base, expect_order
          ) || zone_of(
              pool, base
          ) != expect_zone) begin
        fail($sformatf(
             "pool %0d units %0d: block %0d is not the base of a free block of order %0d in zone %0d",
             pool,
             unit_count,
             base,
             expect_order,
             expect_zone
             ));
      end
    end
    // Reserve block taken whole
    if (rsp.whole) begin
      if (!has_reserve(pool) || !request.reserve || order >= largest_order(pool)) begin
        fail($sformatf(
             "pool %0d units %0d reserve %0d taken whole", pool, request.unit_count, request.reserve
             ));
      end
      if (reserve_out_base[pool] >= 0) begin
        fail($sformatf(
             "pool %0d reserve taken whole at %0d while %0d is out",
             pool,
             base,
             reserve_out_base[pool]
             ));
      end
      unit_count = max_request(pool);
      if ((base & (unit_count - 1)) != 0 || base + unit_count > usable_units(pool)) begin
        fail($sformatf("pool %0d whole block %0d misaligned or out of range", pool, base));
      end
      reserve_out_base[pool] = base;
      whole_count++;
    end
    for (int unsigned unit = base; unit < base + unit_count; unit++) begin
      unique case (unit_state[pool][unit])
        UnitFree: ;
        UnitLimbo: begin
          if (retire_total < unit_mark[pool][unit]) begin
            fail($sformatf("pool %0d unit %0d reused before its mark passed", pool, unit));
          end
        end
        UnitLive: fail($sformatf("pool %0d unit %0d handed out while live", pool, unit));
        UnitReserved: fail($sformatf("pool %0d reserved unit handed out", pool));
        UnitLeaked: fail($sformatf("pool %0d leaked unit %0d handed out", pool, unit));
        default: ;
      endcase
      unit_state[pool][unit] = UnitLive;
    end
    live[pool].push_back('{base: base, unit_count: request.unit_count, pattern: '0,
                         last_pattern: '0, filled: 1'b0, freeing: 1'b0});
  endfunction

  // Engine model: fill a live block's first unit, check it before the free
  function automatic int unsigned unit_row(int unsigned pool, int unsigned unit);
    return pool_is_result(pool) ? unit : unit >> 1;
  endfunction

  function automatic int find_live(int unsigned pool, int unsigned base);
    foreach (live[pool][idx]) if (live[pool][idx].base == base) return idx;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencing helpers
  // ---------------------------------------------------------------------------

  task automatic wait_clocks(int unsigned clocks);
    repeat (clocks) @(negedge clk);
  endtask

  // Blocks whose mark has passed leave limbo, in free order
  function automatic void model_release();
    while (model_limbo.size() != 0 && retire_total >= model_limbo[0].mark) begin
      limbo_block_t block = model_limbo.pop_front();
      for (
          int unsigned unit = block.base;
          unit < block.base + held_units(block.pool, block.unit_count);
          unit++
      ) begin
        if (unit_state[block.pool][unit] == UnitLimbo) unit_state[block.pool][unit] = UnitFree;
      end
    end
  endfunction

  always @(negedge clk) if (started && rst_n) model_release();

  // Mostly small arrays, as the route engine asks for them
  function automatic int unsigned random_units(int unsigned pool);
    int unsigned limit = max_request(pool);
    int unsigned unit_count = $urandom_range(limit, 1);
    if ($urandom_range(3, 0) != 0) unit_count = (unit_count + 7) / 8;
    return unit_count;
  endfunction

  function automatic int unsigned random_pool(bit result_only);
    int unsigned pool;
    if (result_only) return PoolResult;
    do pool = $urandom_range(PoolCount - 1, 0); while (!pool_usable(pool));
    return pool;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Split every pool down to order 0, then free and check the lists merge back
  task automatic test_split_coalesce();
    strict_all = 1'b1;
    for (int pool = 0; pool < PoolCount; pool++) begin
      if (!pool_usable(pool)) continue;
      for (int round = 0; round < 6; round++) begin
        alloc_send(pool, random_units(pool));
        wait_done();
      end
      alloc_send(pool, 1);
      wait_done();
    end
    for (int pool = 0; pool < PoolCount; pool++) begin
      foreach (live[pool][idx]) engine_fill(pool, live[pool][idx].base);
    end
    wait_quiet();
    check_stats("after splits");
    for (int pool = 0; pool < PoolCount; pool++) begin
      live[pool].shuffle();
    end
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    for (int pool = 0; pool < PoolCount; pool++) begin
      if (pool_usable(pool)) check_initial_lists(pool);
    end
  endtask

  // Frees wait in limbo until their mark passes
  task automatic test_limbo_release();
    int unsigned pool = random_pool(!pool_usable(0));
    int unsigned bases[$];
    for (int idx = 0; idx < 8; idx++) begin
      alloc_send(pool, 1);
      wait_done();
      bases.push_back(last_base);
    end
    retire_hold = 1'b1;
    foreach (bases[idx]) engine_free(pool, bases[idx], 1'b0);
    wait_clocks(300);
    check_stats("limbo held");
    if (u_dut.limbo_count_q != 8) fail("limbo does not hold the eight frees");
    // Allocations meanwhile must not get the blocks in limbo
    for (int idx = 0; idx < 4; idx++) begin
      alloc_send(pool, 1);
      wait_done();
    end
    retire_hold = 1'b0;
    wait_quiet();
    check_stats("limbo released");
    free_all(1'b0);
    wait_quiet();
    check_stats("all free");
    check_initial_lists(pool);
  endtask

  // An exhausted pool waits for a block in limbo, fails once limbo is empty,
  // and recovers when blocks come back.
  task automatic test_exhaust();
    int unsigned pool = random_pool(!pool_usable(0));
    int unsigned order = largest_order(pool);
    int unsigned got = 0;
    int unsigned victim;
    do begin
      alloc_send(pool, 1 << order);
      wait_done();
      if (last_ok) got++;
    end while (last_ok);
    if (got != usable_units(pool) >> order) begin
      fail($sformatf("pool %0d gave %0d blocks of order %0d", pool, got, order));
    end
    // Small blocks still fill the tail
    do begin
      alloc_send(pool, 1);
      wait_done();
    end while (last_ok);
    check_stats("exhausted");
    retire_hold = 1'b1;
    victim = live[pool][$].base;
    foreach (live[pool][idx]) if (live[pool][idx].unit_count == 1) victim = live[pool][idx].base;
    if (live[pool][find_live(pool, victim)].unit_count != 1) fail("no one-unit block to free");
    engine_free(pool, victim, 1'b0);
    wait_clocks(20);
    alloc_send(pool, 1);
    wait_clocks(400);
    if (pending.size() != 1) fail("allocation did not wait for the block in limbo");
    retire_hold = 1'b0;
    wait_done();
    if (!last_ok || last_base != victim) fail("waiting allocation did not get the released block");
    alloc_send(pool, 1);
    wait_done();
    if (last_ok) fail("exhausted pool gave a block");
    free_all(1'b1);
    wait_quiet();
    check_stats("recovered");
    check_initial_lists(pool);
  endtask

  // A full limbo stalls frees bound for it, not frees of unpublished blocks
  task automatic test_limbo_full();
    int unsigned pool;
    int unsigned stalled = 0;
    int unsigned last_base;
    // A pool that holds a block for every limbo entry and a few more
    do pool = random_pool(1'b0); while (usable_units(pool) / granule(pool) < LimboDepth + 3);
    for (int idx = 0; idx < LimboDepth + 3; idx++) begin
      alloc_send(pool, 1);
      wait_done();
    end
    for (int idx = 0; idx < live[pool].size(); idx++) engine_fill(pool, live[pool][idx].base);
    retire_hold = 1'b1;
    for (int idx = 0; idx < LimboDepth; idx++) engine_free(pool, live[pool][0].base, 1'b0);
    wait_clocks(50);
    if (u_dut.limbo_count_q != LimboDepth) fail("limbo not full");
    // A free of an unpublished block still goes through
    engine_free(pool, live[pool][0].base, 1'b1);
    // One more limbo free waits on the port until the marks pass
    last_base = live[pool][0].base;
    fork
      engine_free(pool, last_base, 1'b0);
    join_none
    repeat (300) begin
      @(negedge clk);
      #1;
      if (free_valid && free_ready) stalled++;
    end
    if (stalled != 0) fail("free_ready high with a full limbo");
    if (!free_valid) fail("the limbo free was not offered");
    if (u_dut.limbo_count_q != LimboDepth) fail("limbo changed while the marks were held");
    retire_hold = 1'b0;
    wait fork;
    free_all(1'b0);
    wait_quiet();
    check_stats("limbo drained");
    check_initial_lists(pool);
  endtask

  // A flipped bit in a listed record abandons that list
  task automatic test_bad_link();
    int unsigned pool = random_pool(!pool_usable(0));
    int unsigned order = (pool_bits(pool) > 3) ? 2 : 0;
    int unsigned victim_order;
    int unsigned victim = initial_pick(pool, order, victim_order);
    int unsigned row = unit_row(pool, victim);
    int unsigned bit_index;
    word_t rdata;
    raw_access(pool, 1'b0, row, '0, rdata);
    if (pool_is_result(pool)) bit_index = $urandom_range(2 * ResultEntryWidth - 1, 0);
    else bit_index = (victim % 2) * HalfWidth + $urandom_range(HalfWidth - 2, 0);
    rdata[bit_index] = !rdata[bit_index];
    raw_access(pool, 1'b1, row, rdata, rdata);
    alloc_send(pool, 1 << order);
    wait_done();
    wait_clocks(10);
    if (perr_count != 1) fail($sformatf("%0d parity reports, expected one", perr_count));
    else if (perr_seen[0].table_id != pool_table(pool) || perr_seen[0].addr != row) begin
      fail($sformatf(
           "parity report table %0d row %0d, expected %0d row %0d",
           perr_seen[0].table_id,
           perr_seen[0].addr,
           pool_table(
               pool
           ),
           row
           ));
    end
    for (int unsigned unit = victim; unit < victim + (1 << victim_order); unit++) begin
      if (unit_state[pool][unit] == UnitLive) fail("the block with the bad record was handed out");
      unit_state[pool][unit] = UnitLeaked;
    end
    if (!last_ok) fail("allocation after the bad record failed although a larger block is free");
    // Work on and check that the leaked block never comes back
    repeat (40) begin
      alloc_send(pool, random_units(pool));
      wait_done();
    end
    free_all(1'b1);
    wait_quiet();
    check_stats("after bad link");
    if (perr_count != 1) fail("parity reported again");
  endtask

  // Free record fields, as the allocator lays them out
  localparam int unsigned NodeNextLsb = ResultPtrWidth + OrderWidth + PoolAddrWidth;

  function automatic void check_buddies(int unsigned order, int unsigned lower, int unsigned upper);
    if ((lower ^ upper) != (1 << order))
      fail($sformatf("setup: %0d and %0d are not buddies", lower, upper));
  endfunction

  function automatic void mark_leaked(int unsigned pool, int unsigned base, int unsigned order);
    for (int unsigned unit = base; unit < base + (1 << order); unit++) begin
      unit_state[pool][unit] = UnitLeaked;
    end
  endfunction

  function automatic void check_reports(int unsigned count, int unsigned pool, int unsigned row);
    if (perr_count != count) fail($sformatf("%0d parity reports, expected %0d", perr_count, count));
    foreach (perr_seen[idx]) begin
      if (perr_seen[idx].table_id != pool_table(pool) || perr_seen[idx].addr != row) begin
        fail($sformatf(
             "parity report table %0d row %0d, expected %0d row %0d",
             perr_seen[idx].table_id,
             perr_seen[idx].addr,
             pool_table(
                 pool
             ),
             row
             ));
      end
    end
  endfunction

  // Frees that build a list of the initial block and three upper buddies, head first
  localparam int unsigned UpperFirst[4] = '{6, 4, 2, 0};

  // A free whose buddy heads its list with a bad link drops that list, which
  // holds only the buddy, and starts a new one with the freed block.
  task automatic test_bad_head_link();
    int unsigned pool = random_pool(!pool_usable(0));
    int unsigned order = (pool_bits(pool) > 4) ? 1 : 0;
    int unsigned bases[$];
    alloc_bases(pool, 1 << order, 3, bases);
    check_buddies(order, bases[1], bases[2]);
    engine_free(pool, bases[2], 1'b1);
    wait_quiet();
    // An odd unit is never the base of a block of order one or more. The
    // reserved last unit is no block either, but in a pool of 2^n units it
    // reads as the null link, which is right for the only block on a list.
    record_change(pool, bases[2], 1'b0, (order > 0) ? bases[2] + 1 : pool_units(pool) - 1);
    engine_free(pool, bases[1], 1'b1);
    wait_quiet();
    mark_leaked(pool, bases[2], order);
    check_reports(1, pool, unit_row(pool, bases[2]));
    check_stats("after bad head link");
    expect_alloc(pool, 1 << order, bases[1]);
    repeat (3) begin
      alloc_send(pool, 1 << order, 1'b1);
      wait_done();
    end
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    check_reports(1, pool, unit_row(pool, bases[2]));
  endtask

  // An unlink that meets a bad neighbour of the buddy frees the block alone
  // and keeps the list in service.
  // A block whose buddy stays live, then buddy pairs, each lower block first.
  // A pool fresh from reset gives the lone block first where its first small
  // block is an initial one, and otherwise pairs from the split of a larger
  // block, whose last lower block is then taken as the lone one.
  task automatic alloc_lone_pairs(int unsigned pool, int unsigned order, int unsigned pairs,
                                  ref int unsigned bases[$]);
    int unsigned spare[$];
    alloc_bases(pool, 1 << order, 2 * pairs + 1, bases);
    if ((bases[0] ^ bases[1]) == (1 << order)) begin
      // The lone block's buddy stays live to the end of the test, so no free
      // reads the lone block's record, which the tests corrupt
      alloc_bases(pool, 1 << order, 1, spare);
      live[pool].delete(find_live(pool, spare[0]));
      bases.push_front(bases.pop_back());
    end
  endtask

  task automatic test_bad_neighbour();
    int unsigned pool = random_pool(!pool_usable(0));
    int unsigned order = (pool_bits(pool) > 5) ? 1 : 0;
    int unsigned bases[$];
    int unsigned victim;
    // A lone block of the order, then three buddy pairs
    alloc_lone_pairs(pool, order, 3, bases);
    check_buddies(order, bases[1], bases[2]);
    check_buddies(order, bases[3], bases[4]);
    check_buddies(order, bases[5], bases[6]);
    // List: initial block, upper 1, upper 2, upper 3
    foreach (UpperFirst[idx]) engine_free(pool, bases[UpperFirst[idx]], 1'b1);
    wait_quiet();
    victim = $urandom_range(1, 0) ? bases[2] : bases[6];
    record_change(pool, victim, 1'b1, 0);
    engine_free(pool, bases[3], 1'b1);
    wait_quiet();
    check_reports(1, pool, unit_row(pool, victim));
    check_stats("after bad neighbour");
    expect_alloc(pool, 1 << order, bases[3]);
    expect_alloc(pool, 1 << order, bases[0]);
    check_stats("list in service");
    check_reports(1, pool, unit_row(pool, victim));
  endtask

  // The initial block of the order and four buddy pairs, the uppers freed
  // behind a bad head, then an allocation that drops the list and splits a
  // larger block, leaving one block listed
  task automatic drop_list_with_leftovers(input int unsigned pool, input int unsigned order,
                                          ref int unsigned bases[$]);
    alloc_lone_pairs(pool, order, 4, bases);
    for (int pair = 0; pair < 4; pair++) check_buddies(order, bases[2*pair+1], bases[2*pair+2]);
    foreach (UpperFirst[idx]) engine_free(pool, bases[UpperFirst[idx]], 1'b1);
    wait_quiet();
    record_change(pool, bases[0], 1'b1, 0);
    foreach (UpperFirst[idx]) mark_leaked(pool, bases[UpperFirst[idx]], order);
    alloc_send(pool, 1 << order);
    wait_done();
    check_reports(1, pool, unit_row(pool, bases[0]));
  endtask

  // A bad head abandons its list, and the blocks behind it keep their records.
  // A later free next to one of them must leave the refilled list alone, and
  // reads nothing around the left-behind block, so the bad head is reported once.
  task automatic test_bad_leftover();
    int unsigned pool = random_pool(!pool_usable(0));
    int unsigned order = (pool_bits(pool) > 6) ? 1 : 0;
    int unsigned bases[$];
    drop_list_with_leftovers(pool, order, bases);
    // Two blocks listed, then the free next to a left-behind block
    engine_free(pool, bases[8], 1'b1);
    wait_quiet();
    engine_free(pool, bases[1], 1'b1);
    wait_quiet();
    check_reports(1, pool, unit_row(pool, bases[0]));
    check_stats("after the free next to a left-behind block");
    expect_alloc(pool, 1 << order, bases[1]);
    expect_alloc(pool, 1 << order, bases[8]);
    check_stats("list in service");
  endtask

  // A left-behind block whose neighbours still link back to it is not merged
  // with either: its units stay leaked and the refilled list keeps its count.
  task automatic test_bad_leftover_merge();
    int unsigned pool = random_pool(!pool_usable(0));
    int unsigned order = (pool_bits(pool) > 6) ? 1 : 0;
    int unsigned bases[$];
    drop_list_with_leftovers(pool, order, bases);
    engine_free(pool, bases[8], 1'b1);
    wait_quiet();
    // The buddy of this block sits between two good left-behind blocks
    engine_free(pool, bases[3], 1'b1);
    wait_quiet();
    check_reports(1, pool, unit_row(pool, bases[0]));
    check_stats("after the free next to a left-behind block with good neighbours");
    expect_alloc(pool, 1 << order, bases[3]);
    expect_alloc(pool, 1 << order, bases[8]);
    check_stats("list in service");
    // Larger blocks never take in the leaked units
    repeat (6) begin
      alloc_send(pool, 2 << order);
      wait_done();
    end
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    // Where the lone block lies inside a larger free block, a later merge
    // reads it as a buddy and reports its row again
    if (perr_count > 1) begin
      perr_count = 1;
      foreach (perr_seen[idx]) begin
        if (perr_seen[idx].addr != unit_row(pool, bases[0])) perr_count++;
      end
    end
    check_reports(1, pool, unit_row(pool, bases[0]));
  endtask

  // An entry held in limbo while more than 32,768 lookups are admitted still
  // leaves once its pool can take it, with no further admissions.
  task automatic test_limbo_wrap();
    int unsigned pool = random_pool(!pool_usable(0));
    int unsigned bases[$];
    word_t rdata;
    alloc_bases(pool, 1, 3, bases);
    foreach (bases[idx]) engine_fill(pool, bases[idx]);
    // The engine's lock keeps the pool off its table, so its free slot stays full
    while (eng_busy[pool]) @(negedge clk);
    eng_busy[pool] = 1'b1;
    eng_access(pool, 1'b0, 0, '0, 1'b1, 1'b1, rdata);
    foreach (bases[idx]) begin
      live[pool].delete(find_live(pool, bases[idx]));
      free_send(pool, bases[idx], 1, idx == 0);
    end
    wait_clocks(200);
    if (u_dut.limbo_count_q != 1) fail("limbo does not hold the last free");
    wait_clocks(40000);
    if (u_dut.limbo_count_q != 1) fail("limbo head left while its pool was blocked");
    // Admissions stop, so a mark that looks ahead again would never pass
    busy_mode = 0;
    eng_lock[pool] = 1'b0;
    eng_busy[pool] = 1'b0;
    wait_quiet(5000);
    check_stats("after the wrap");
    free_all(1'b1);
    wait_quiet();
    check_stats("all free");
    check_initial_lists(pool);
  endtask

  // Random traffic, then a reset while frees, limbo and an allocation are in
  // flight, and requests held across the reset
  task automatic test_reset();
    int unsigned pool = random_pool(!pool_usable(0));
    int unsigned first_order;
    int unsigned first_base;
    random_mix(300, !pool_usable(0));
    retire_hold = 1'b1;
    for (int idx = 0; idx < 4 && live[pool].size() > 2; idx++) begin
      engine_free(pool, live[pool][0].base, idx[0]);
    end
    @(negedge clk);
    alloc_valid = 1'b1;
    alloc_req = '{
        pool: PoolIdWidth'(pool),
        unit_count: UnitsWidth'(random_units(pool)),
        reserve: 1'b1,
        held: 1'b0
    };
    free_valid = 1'b1;
    free_data = '{
        pool: PoolIdWidth'(pool),
        base: PoolAddrWidth'(live[pool][0].base),
        unit_count: UnitsWidth'(live[pool][0].unit_count),
        now: 1'b1,
        keep: 1'b0,
        mark: admit_count
    };
    repeat ($urandom_range(
        3, 1
    )) begin
      bit alloc_taken;
      bit free_taken;
      #1;
      alloc_taken = alloc_valid && alloc_ready;
      free_taken  = free_valid && free_ready;
      if (alloc_taken) begin
        pending.push_back('{pool: pool, unit_count: alloc_req.unit_count, reserve: 1'b1,
                          accepted: cycle, strict: 1'b0});
      end
      @(negedge clk);
      if (alloc_taken) alloc_valid = 1'b0;
      if (free_taken) free_valid = 1'b0;
    end
    // The allocation stays offered across the reset; the free goes with it
    alloc_valid = 1'b1;
    free_valid  = 1'b0;
    rst_n       = 1'b0;
    init_done   = 1'b0;
    retire_hold = 1'b0;
    alloc_req   = '{pool: PoolIdWidth'(pool), unit_count: UnitsWidth'(1), reserve: 1'b1,
                   held: 1'b0};
    wait_clocks(3);
    rst_n = 1'b1;
    model_reset();
    @(negedge clk);
    if (alloc_ready || free_ready || ready) fail("ready in the first cycle after reset");
    free_valid = 1'b0;
    init_run   = 1'b1;
    while (!(&init_finished)) begin
      @(negedge clk);
      if (alloc_ready) fail("alloc_ready before the lists are built");
    end
    init_run  = 1'b0;
    init_done = 1'b1;
    #1;
    while (!alloc_ready) begin
      @(negedge clk);
      #1;
    end
    first_base = initial_pick(pool, 0, first_order);
    pending.push_back('{pool: pool, unit_count: 1, reserve: 1'b1, accepted: cycle, strict: 1'b1
                      });
    @(negedge clk);
    alloc_valid = 1'b0;
    wait_done();
    if (!last_ok || last_base != first_base) begin
      fail("first allocation after reset");
    end
    random_mix(300, !pool_usable(0));
    free_all(1'b1);
    wait_quiet();
    check_stats("after reset");
    for (int pool = 0; pool < PoolCount; pool++) begin
      if (pool_usable(pool)) check_initial_lists(pool);
    end
  endtask

  // Blocks of up to 32 units come out at their exact size, and the tail of the
  // block that held them goes back as aligned pieces, each at the head of its
  // own list, so an allocation of a piece's size right after gets that piece.
  // A larger request takes its whole power-of-two block, which the pool's
  // allocated count shows. Then everything is freed and must merge back into
  // the initial lists.
  task automatic test_exact_size();
    int unsigned sizes[$] = '{5, 3, 1, 7, 6, 9, 40, 33, 127, 65, 64, 128, 2, 11, 100, 24, 31, 32};
    strict_all = 1'b1;
    for (int pool = 0; pool < PoolCount; pool++) begin
      foreach (sizes[idx]) begin
        int unsigned unit_count = held_units(pool, sizes[idx]);
        int unsigned order = order_of(unit_count);
        int unsigned piece;
        int unsigned allocated_before;
        if (sizes[idx] > max_request(pool)) continue;
        wait_quiet();
        allocated_before = 32'(pool_stat[pool].allocated);
        alloc_send(pool, sizes[idx], 1'b1);
        wait_done();
        if (!last_ok) begin
          fail($sformatf("pool %0d refused %0d units", pool, sizes[idx]));
          continue;
        end
        if (sizes[idx] > ExactLimit) begin
          int unsigned block_units = 1 << order_of(sizes[idx]);
          int unsigned held;
          wait_quiet();
          held = 32'(pool_stat[pool].allocated) - allocated_before;
          if (held != block_units) begin
            fail($sformatf(
                 "pool %0d request of %0d units holds %0d, expected a block of %0d",
                 pool,
                 sizes[idx],
                 held,
                 block_units
                 ));
          end
        end
        piece = last_base + unit_count;
        for (int unsigned tail = 0; tail < order; tail++) begin
          if ((((1 << order) - unit_count) >> tail) & 1) begin
            expect_alloc(pool, 1 << tail, piece);
            piece += 1 << tail;
          end
        end
      end
    end
    for (int pool = 0; pool < PoolCount; pool++) begin
      foreach (live[pool][idx]) engine_fill(pool, live[pool][idx].base);
    end
    wait_quiet();
    check_stats("after exact allocations");
    for (int pool = 0; pool < PoolCount; pool++) live[pool].shuffle();
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    for (int pool = 0; pool < PoolCount; pool++) check_initial_lists(pool);
  endtask

  // Blocks of odd sizes with their tails taken too, freed through limbo in
  // random order: the pieces of each free merge with each other and with the
  // pieces of the tails into the initial lists
  task automatic test_piece_coalesce();
    int unsigned pool = random_pool(1'b0);
    for (int round = 0; round < 24; round++) begin
      int unsigned unit_count = held_units(pool, $urandom_range(max_request(pool) - 1, 1) | 1);
      alloc_send(pool, unit_count);
      wait_done();
      repeat ($urandom_range(
          3, 0
      )) begin
        alloc_send(pool, $urandom_range(4, 1));
        wait_done();
      end
    end
    foreach (live[pool][idx]) engine_fill(pool, live[pool][idx].base);
    live[pool].shuffle();
    retire_hold = 1'b1;
    for (int idx = 0; idx < LimboDepth && live[pool].size() > 0; idx++) begin
      engine_free(pool, live[pool][0].base, 1'b0);
    end
    free_all(1'b1);
    retire_hold = 1'b0;
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // A pool whose unit count is not a power of two hands out every unit but
  // its last, never merges a block past its end, and is whole again after
  // everything is freed
  task automatic test_odd_pool();
    int unsigned pools[$] = '{1, PoolResult};
    foreach (pools[idx]) begin
      int unsigned pool = pools[idx];
      if ((pool_units(pool) & (pool_units(pool) - 1)) == 0) fail("bench pool is a power of two");
      do begin
        alloc_send(pool, max_request(pool));
        wait_done();
      end while (last_ok);
      do begin
        alloc_send(pool, random_units(pool));
        wait_done();
      end while (last_ok);
      do begin
        alloc_send(pool, 1);
        wait_done();
      end while (last_ok);
      check_stats("filled");
      if (pool_stat[pool].free != 0 || count_units(pool, UnitFree) != 0) begin
        fail($sformatf("pool %0d full with %0d units free", pool, pool_stat[pool].free));
      end
      free_all($urandom_range(1, 0));
      wait_quiet();
      check_stats("after frees");
      check_initial_lists(pool);
    end
  endtask

  // Without the reserve bit a request may not take the pool's last free block
  // of the reserve order or above, with it it may, and frees that rebuild such
  // a block let requests without the bit through again
  task automatic reserve_try(int unsigned pool, int unsigned unit_count, bit reserve, bit expected);
    alloc_send(pool, unit_count, 1'b1, reserve);
    wait_done();
    if (last_ok != expected) begin
      fail($sformatf(
           "pool %0d, %0d units, reserve %0d: ok %0d, expected %0d",
           pool,
           unit_count,
           reserve,
           last_ok,
           expected
           ));
    end
  endtask

  task automatic test_reserve();
    int unsigned pool = PoolResult;
    int unsigned top = largest_order(pool);
    int unsigned reserve_base;
    int unsigned add_base;
    strict_all = 1'b1;
    do begin
      alloc_send(pool, 1 << top, 1'b1, 1'b0);
      wait_done();
    end while (last_ok);
    add_base = live[pool][$].base;
    if (blocks_from(pool, top) != 1) begin
      fail($sformatf(
           "adds stopped with %0d blocks of the reserve order left", blocks_from(pool, top)));
    end
    // Small adds may take what does not split the reserve. Deletes take the
    // reserve, and the blocks of its order that its split leaves.
    reserve_try(pool, 1, 1'b0, grantable(pool, 0, 1'b0));
    reserve_try(pool, 1 << top, 1'b1, 1'b1);
    reserve_base = last_base;
    while (blocks_from(pool, top) != 0) reserve_try(pool, 1 << top, 1'b1, 1'b1);
    // With no block of the reserve order left, adds use smaller blocks
    reserve_try(pool, 1 << top, 1'b0, 1'b0);
    reserve_try(pool, 1, 1'b0, grantable(pool, 0, 1'b0));
    reserve_try(pool, 3, 1'b0, grantable(pool, 2, 1'b0));
    reserve_try(pool, 1, 1'b1, grantable(pool, 0, 1'b1));
    // Frees until an add may take a block of the reserve order again
    engine_free(pool, reserve_base, 1'b1);
    engine_free(pool, add_base, 1'b0);
    wait_quiet();
    while (!grantable(
        pool, top, 1'b0
    )) begin
      int victim = -1;
      foreach (live[pool][idx]) if (live[pool][idx].unit_count == (1 << top)) victim = idx;
      if (victim < 0) break;
      engine_free(pool, live[pool][victim].base, 1'b1);
      wait_quiet();
    end
    reserve_try(pool, 1 << top, 1'b0, 1'b1);
    reserve_try(pool, 1 << top, 1'b0, grantable(pool, top, 1'b0));
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // An add that the reserve refuses waits while blocks are in limbo: with two
  // free blocks of the reserve order, one add takes the first while the array
  // it replaces goes into limbo, and the next add, which would take the last,
  // waits until that array is back and then takes it or the other
  task automatic test_reserve_wait();
    int unsigned pool = PoolResult;
    int unsigned top = largest_order(pool);
    int unsigned bases[$];
    int unsigned replaced;
    strict_all = 1'b1;
    while (blocks_from(
        pool, top
    ) != 0) begin
      alloc_send(pool, 1 << top, 1'b1, 1'b1);
      wait_done();
      bases.push_back(last_base);
    end
    // Two free blocks that are not buddies, and the array to be replaced
    engine_free(pool, bases[0], 1'b1);
    engine_free(pool, bases[2], 1'b1);
    replaced = bases[4];
    wait_quiet();
    if (blocks_from(pool, top) != 2) fail("setup: two blocks of the reserve order expected");
    retire_hold = 1'b1;
    reserve_try(pool, 1 << top, 1'b0, 1'b1);
    engine_free(pool, replaced, 1'b0);
    alloc_send(pool, 1 << top, 1'b1, 1'b0);
    wait_clocks(400);
    if (pending.size() != 1) fail("the add that would take the last block did not wait");
    retire_hold = 1'b0;
    wait_done();
    if (!last_ok) fail("the add that waited for limbo failed");
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // A block of four units holds two full nodes, whose rows carry one parity
  // bit each, so each half on its own has bad parity. After the block is freed
  // and three units of it are handed out again, the unit after them goes onto
  // the order-0 list. Its record must not share a row with the old node's low
  // half, or the next read of that list head sees bad parity and drops the
  // list.
  task automatic test_stale_last_row();
    int unsigned pool = 0;
    int unsigned block_order;
    int unsigned base = initial_pick(pool, 2, block_order);
    word_t row;
    word_t rdata;
    strict_all = 1'b1;
    expect_alloc(pool, 4, base);
    for (int unsigned index = 0; index < 2; index++) begin
      row = '0;
      row[RowWidth-2:0] = {$urandom, $urandom, $urandom, $urandom, $urandom};
      row[0] = 1'b0;
      if (!(^row[HalfWidth-1:0])) row[1] = !row[1];
      row[RowWidth-1] = ^row[RowWidth-2:0];
      eng_access(pool, 1'b1, unit_row(pool, base) + index, row, 1'b0, 1'b0, rdata);
    end
    live[pool][find_live(pool, base)].filled  = 1'b1;
    live[pool][find_live(pool, base)].pattern = row;
    live[pool].delete(find_live(pool, base));
    free_send(pool, base, 4, 1'b1);
    wait_quiet();
    expect_alloc(pool, 3, base);
    expect_alloc(pool, 1, base + 3);
    wait_quiet();
    check_stats("after the tail piece was taken");
    check_reports(0, pool, 0);
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // A block of full nodes is freed and taken whole again for an odd leaf
  // array. The engine writes the leaves, the last one by a read-modify-write,
  // and a scrub of every row of the block then finds good parity. An old full
  // node's upper half has no parity of its own, so the allocator must clear
  // the row of the last leaf when it hands out such a block.
  task automatic test_odd_whole_block();
    int unsigned pool = 0;
    int unsigned sizes[$] = '{33, 63, 35};
    strict_all = 1'b1;
    foreach (sizes[size_idx]) begin
      int unsigned leaves = sizes[size_idx];
      int unsigned block_units = 1 << order_of(leaves);
      int unsigned base;
      int unsigned perr_before;
      word_t row;
      word_t rdata;
      alloc_send(pool, block_units, 1'b1);
      wait_done();
      if (!last_ok) begin
        fail($sformatf("pool %0d refused %0d units", pool, block_units));
        continue;
      end
      base = last_base;
      // Full nodes: parity over the whole row, upper half of odd parity alone
      for (int unsigned index = 0; index < block_units / 2; index++) begin
        row = '0;
        row[RowWidth-2:0] = {$urandom, $urandom, $urandom, $urandom, $urandom};
        if (!(^row[HalfWidth+:HalfWidth])) row[HalfWidth] = !row[HalfWidth];
        row[RowWidth-1] = ^row[RowWidth-2:0];
        eng_access(pool, 1'b1, unit_row(pool, base) + index, row, 1'b0, 1'b0, rdata);
      end
      live[pool].delete(find_live(pool, base));
      free_send(pool, base, block_units, 1'b1);
      wait_quiet();
      expect_alloc(pool, leaves, base);
      wait_quiet();
      // Leaves: whole rows, then the last leaf alone
      for (int unsigned index = 0; index < leaves / 2; index++) begin
        eng_access(pool, 1'b1, unit_row(pool, base) + index, live_pattern(pool), 1'b0, 1'b0, rdata);
      end
      helpers::write_half(pool, base + leaves - 1, live_pattern(pool));
      live[pool][find_live(pool, base)].filled = 1'b0;
      // Scrub of the block
      perr_before = perr_count;
      for (int unsigned index = 0; index < block_units / 2; index++) begin
        raw_access(pool, 1'b0, unit_row(pool, base) + index, '0, rdata);
        if (^rdata[RowWidth-1:0]) begin
          fail($sformatf(
               "pool %0d: %0d leaves in a block of %0d, row %0d of the block has bad parity",
               pool,
               leaves,
               block_units,
               index
               ));
        end
      end
      if (perr_count != perr_before) fail("parity report while the block was reused");
      live[pool].delete(find_live(pool, base));
      free_send(pool, base, leaves, 1'b1);
      wait_quiet();
    end
    check_stats("after the reuses");
    check_reports(0, pool, 0);
    check_initial_lists(pool);
  endtask

  // A request for five units when the smallest block that holds them is of
  // order four: the split puts the upper eight units on their list, the five
  // units come from the lower eight, and the tail given back is three units,
  // not eleven. Two requests for eight units then get disjoint blocks.
  task automatic test_tail_after_split();
    int unsigned pool = 0;
    int unsigned first_order;
    int unsigned first;
    int unsigned lower;
    strict_all = 1'b1;
    // Sixteen units from the front of the low zone's first block leave its
    // next sixteen as the smallest block there that holds five
    first = initial_pick(pool, 4, first_order);
    expect_alloc(pool, 16, first);
    lower = first + 16;
    expect_alloc(pool, 5, lower);
    expect_alloc(pool, 8, lower + 8);
    expect_alloc(pool, 8, first + 32);
    expect_alloc(pool, 1, lower + 5);
    expect_alloc(pool, 2, lower + 6);
    check_stats("after the split");
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // Fields of a one-unit node record
  function automatic int unsigned record_link(int unsigned pool, word_t row, int unsigned unit,
                                              bit next);
    logic [HalfWidth-1:0] half = row[(unit%2)*HalfWidth+:HalfWidth];
    int unsigned link = 0;
    int unsigned lsb = ResultPtrWidth + OrderWidth + (next ? pool_bits(pool) : 0);
    for (int unsigned bit_index = 0; bit_index < pool_bits(pool); bit_index++) begin
      link |= int'(half[lsb+bit_index]) << bit_index;
    end
    return link;
  endfunction

  // A lone unit leaves limbo and goes onto the order-0 list, whose head is the
  // tail unit of an odd array, in the row of the array's last leaf. Once the
  // allocator has read that head for its read-modify-write, the engine starts
  // its own on the same row, as a commit into the last leaf would. The
  // allocator's lock must hold the engine off until the head's new prev link
  // is written, or the engine writes the old link back.
  task automatic test_rmw_race();
    int unsigned pool = 0;
    int unsigned three;
    int unsigned lone;
    int unsigned array;
    int unsigned tail;
    int unsigned waited = 0;
    word_t leaf;
    word_t rdata;
    word_t unused;
    strict_all = 1'b1;
    // A lone unit whose buddy stays live, then an array of five
    alloc_send(pool, 3, 1'b1);
    wait_done();
    three = last_base;
    alloc_send(pool, 1, 1'b1);
    wait_done();
    lone = last_base;
    if (lone != three + 3) fail($sformatf("lone unit at %0d, not after %0d", lone, three));
    alloc_send(pool, 5, 1'b1);
    wait_done();
    array = last_base;
    tail  = array + 5;
    engine_fill(pool, three);
    engine_fill(pool, array);
    engine_free(pool, lone, 1'b0);
    while (eng_busy[pool]) @(negedge clk);
    eng_busy[pool] = 1'b1;
    while (!(u_dut.g_pool[0].u_pool.state_q == SeqInsertCheck
             && u_dut.g_pool[0].u_pool.op_base_q == lone) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 20000) fail("the lone unit never reached the order-0 list");
    leaf = live_pattern(pool);
    eng_access(pool, 1'b0, unit_row(pool, array + 4), '0, 1'b1, 1'b1, rdata);
    rdata[((array+4)%2)*HalfWidth+:HalfWidth] = leaf[((array+4)%2)*HalfWidth+:HalfWidth];
    eng_access(pool, 1'b1, unit_row(pool, array + 4), rdata, 1'b0, 1'b0, unused);
    eng_busy[pool] = 1'b0;
    live[pool][find_live(pool, array)].last_pattern = leaf;
    wait_quiet();
    check_stats("after the race");
    raw_access(pool, 1'b0, unit_row(pool, tail), '0, rdata);
    if (rdata[HalfWidth-1:0] != leaf[HalfWidth-1:0]) fail("the engine's leaf write was lost");
    if (record_link(pool, rdata, tail, 1'b0) != lone) begin
      fail($sformatf("tail record %0d links back to %0d, not to %0d", tail,
                     record_link(pool, rdata, tail, 1'b0), lone));
    end
    check_block(pool, live[pool][find_live(pool, array)]);
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // A pool just over half of a power of two keeps four zones of a quarter
  // each. Large arrays lie in the top zone until it is full, and small ones
  // in the bottom zone.
  task automatic test_zone_fill();
    int unsigned pool = 2;
    int unsigned zone;
    int unsigned large_ops = 0;
    strict_all = 1'b1;
    for (int unsigned index = 1; index < 4; index++) begin
      if (zone_start(pool, index) <= zone_start(pool, index - 1)
          || (usable_units(pool) - zone_start(pool, 3)) < usable_units(pool) / 8) begin
        fail($sformatf("pool %0d of %0d units: zone %0d starts at %0d", pool, pool_units(pool),
                       index, zone_start(pool, index)));
      end
    end
    repeat (400) begin
      bit large_array = $urandom_range(2, 0) == 0;
      int unsigned unit_count = large_array ? $urandom_range(128, 33) : $urandom_range(32, 1);
      int unsigned order = order_of(held_units(pool, unit_count));
      int found = expected_pick(pool, order, large_array, zone);
      alloc_send(pool, unit_count, 1'b1);
      wait_done();
      if (!last_ok) break;
      if (found >= 0 && zone_of(pool, last_base) != zone) begin
        fail($sformatf("pool %0d: %0d units in zone %0d with room in zone %0d", pool,
                       unit_count, zone_of(pool, last_base), zone));
      end
      if (large_array && zone_of(pool, last_base) == 3) large_ops++;
      // A free settles before the next request, so that the model knows
      // every block the request may take
      if ($urandom_range(3, 0) == 0 && live[pool].size() > 1) begin
        engine_free(pool, live[pool][$urandom_range(live[pool].size() - 1, 0)].base, 1'b0);
        wait_quiet();
      end
    end
    if (large_ops == 0) fail("no large_array array in the top zone");
    free_all(1'b0);
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // Two adjacent zones freed whole stay two zones of free blocks: a large
  // request then takes the upper of the two, and a small one the lower.
  task automatic test_zone_merge();
    int unsigned pool = 2;
    int unsigned bases[$];
    strict_all = 1'b1;
    forever begin
      alloc_send(pool, 128, 1'b1);
      wait_done();
      if (!last_ok) break;
      bases.push_back(last_base);
    end
    foreach (bases[index]) begin
      if (zone_of(pool, bases[index]) < 2) engine_free(pool, bases[index], 1'b1);
    end
    wait_quiet();
    check_stats("after two zones freed");
    alloc_send(pool, 128, 1'b1);
    wait_done();
    if (!last_ok || zone_of(pool, last_base) != 1) fail("a large request left zone 1");
    alloc_send(pool, 1, 1'b1);
    wait_done();
    if (!last_ok || zone_of(pool, last_base) != 0) fail("a small request left zone 0");
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // After an order's list is abandoned, a free that starts one order lower
  // and merges into that order must not unlink a block left behind by it
  task automatic test_bad_leftover_cascade();
    int unsigned pool = random_pool(!pool_usable(0));
    int unsigned order = 1;
    int unsigned bases[$];
    drop_list_with_leftovers(pool, order, bases);
    engine_free(pool, bases[8], 1'b1);
    wait_quiet();
    // The two halves of the block whose buddy sits between two good
    // left-behind blocks, upper first, so that the lower one merges into the
    // abandoned order
    live[pool].delete(find_live(pool, bases[3]));
    free_send(pool, bases[3] + 1, 1, 1'b1);
    wait_quiet();
    free_send(pool, bases[3], 1, 1'b1);
    wait_quiet();
    check_reports(1, pool, unit_row(pool, bases[0]));
    check_stats("after the cascade next to a left-behind block");
    expect_alloc(pool, 1 << order, bases[3]);
    expect_alloc(pool, 1 << order, bases[8]);
    check_stats("list in service");
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
  endtask

  // Old full nodes leave halves of odd parity in rows that later hold small
  // blocks. A one-unit array made by a split and the order-0 block next to
  // the pool's never-used last unit are handed out with good parity, and keep
  // it through the engine's read-modify-write.
  task automatic test_stale_split();
    int unsigned pool = 0;
    int unsigned bases[$];
    int unsigned last = usable_units(pool) - 1;
    word_t row;
    word_t rdata;
    strict_all = 1'b1;
    raw_access(pool, 1'b0, unit_row(pool, last), '0, rdata);
    if ((^rdata[RowWidth-1:0]) || (last % 2 == 0 && rdata[HalfWidth+:HalfWidth] != '0)) begin
      fail("the last row after the build has bad parity or a written last unit");
    end
    // Every whole block of 128 units written as full nodes
    forever begin
      alloc_send(pool, 128, 1'b1);
      wait_done();
      if (!last_ok) break;
      bases.push_back(last_base);
      row = '0;
      row[RowWidth-2:0] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      if (!(^row[HalfWidth+:HalfWidth])) row[HalfWidth] = !row[HalfWidth];
      row[RowWidth-1] = ^row[RowWidth-2:0];
      for (int unsigned index = 0; index < 64; index++) begin
        eng_access(pool, 1'b1, unit_row(pool, last_base) + index, row, 1'b0, 1'b0, rdata);
      end
      live[pool][find_live(pool, last_base)].filled  = 1'b1;
      live[pool][find_live(pool, last_base)].pattern = row;
    end
    // The smaller blocks left, the last unit's block last
    for (int order = int'(largest_order(pool)) - 1; order >= 0; order--) begin
      forever begin
        if (expected_order(pool, order) != order) break;
        alloc_send(pool, 1 << order, 1'b1);
        wait_done();
        if (!last_ok) break;
      end
    end
    if (find_live(pool, last) < 0) fail("the unit beside the last one was not handed out");
    // One full-node block back, and a one-unit array split from it
    live[pool].delete(find_live(pool, bases[0]));
    free_send(pool, bases[0], 128, 1'b1);
    wait_quiet();
    alloc_send(pool, 1, 1'b1);
    wait_done();
    if (!last_ok || last_base != bases[0]) fail("the one-unit array did not split the freed block");
    foreach (live[pool][idx]) begin
      if (live[pool][idx].unit_count != 1) continue;
      raw_access(pool, 1'b0, unit_row(pool, live[pool][idx].base), '0, rdata);
      if (^rdata[(live[pool][idx].base%2)*HalfWidth+:HalfWidth] || ^rdata[RowWidth-1:0]) begin
        fail($sformatf("pool %0d one-unit array %0d handed out with bad parity", pool,
                       live[pool][idx].base));
      end
      helpers::write_half(pool, live[pool][idx].base, live_pattern(pool));
      raw_access(pool, 1'b0, unit_row(pool, live[pool][idx].base), '0, rdata);
      if (^rdata[RowWidth-1:0]) begin
        fail($sformatf("pool %0d row of one-unit array %0d has bad parity after its write", pool,
                       live[pool][idx].base));
      end
      live[pool][idx].filled = 1'b0;
    end
    check_reports(0, pool, 0);
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // Engine model fills live blocks in the background while the mix runs
  bit auto_fill = 1'b0;

  initial begin
    forever begin
      @(negedge clk);
      if (auto_fill && rst_n) begin
        for (int pool = 0; pool < PoolCount; pool++) begin
          foreach (live[pool][idx]) begin
            if (!live[pool][idx].filled && !live[pool][idx].freeing && !eng_busy[pool]) begin
              automatic int unsigned fill_pool = pool;
              automatic int unsigned fill_base = live[pool][idx].base;
              fork
                engine_fill(fill_pool, fill_base);
              join_none
              break;
            end
          end
        end
      end
    end
  end

  // The engine gives a reserve block taken whole back before its command
  // completes, whatever else waits. A reserve request that finds nothing
  // waits for that block, so the mix cannot leave its return to a random pick.
  int unsigned reserve_returns = 0;

  initial begin
    forever begin
      @(negedge clk);
      if (auto_fill && rst_n) begin
        for (int pool = 0; pool < PoolCount; pool++) begin
          int idx;
          if (reserve_out_base[pool] < 0) continue;
          idx = find_live(pool, reserve_out_base[pool]);
          if (idx >= 0 && !live[pool][idx].freeing) begin
            automatic int unsigned return_pool = pool;
            automatic int unsigned return_base = live[pool][idx].base;
            live[pool][idx].freeing = 1'b1;
            reserve_returns++;
            fork
              begin
                engine_free(return_pool, return_base, 1'b0);
                reserve_returns--;
              end
            join_none
          end
        end
      end
    end
  end

  task automatic test_random();
    random_mix(mix_ops, mix_result_only);
    free_all($urandom_range(1, 0));
    wait_quiet();
    check_stats("after random mix");
    for (int pool = 0; pool < PoolCount; pool++) begin
      if (pool_usable(pool) && (!mix_result_only || pool == PoolResult)) check_initial_lists(pool);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reserve taken whole, kept frees and held requests
  // ---------------------------------------------------------------------------

  bit last_whole;

  always @(negedge clk) if (started && rst_n && alloc_done) last_whole = alloc_rsp.whole;

  // A free as the engine sends it, with the model's units given apart: a
  // kept block stays allocated in the model as limbo units that never leave,
  // so the held request that takes it back is checked against its mark
  task automatic reserve_free(int unsigned pool, int unsigned base, int unsigned unit_count,
                              int unsigned model_units, bit now, bit keep);
    longint unsigned mark;
    int idx = find_live(pool, base);
    if (idx < 0) fail($sformatf("reserve free of unknown block %0d", base));
    else live[pool].delete(idx);
    while (free_port_busy) @(negedge clk);
    free_port_busy = 1'b1;
    @(negedge clk);
    mark = admit_total;
    free_valid = 1'b1;
    free_data = '{
        pool: PoolIdWidth'(pool),
        base: PoolAddrWidth'(base),
        unit_count: UnitsWidth'(unit_count),
        now: now,
        keep: keep,
        mark: admit_count
    };
    #1;
    while (!free_ready) begin
      @(negedge clk);
      #1;
    end
    for (int unsigned unit = base; unit < base + model_units; unit++) begin
      if (unit_state[pool][unit] != UnitLive) fail("reserve free of a unit that is not live");
      unit_state[pool][unit] = (now && !keep) ? UnitFree : UnitLimbo;
      unit_mark[pool][unit]  = mark;
    end
    if (!now && !keep)
      model_limbo.push_back('{pool: pool, base: base, unit_count: model_units, mark: mark});
    if (!keep && int'(base) == reserve_out_base[pool]) reserve_out_base[pool] = -1;
    last_free_cycle[pool] = cycle + 1;
    @(negedge clk);
    free_valid     = 1'b0;
    free_port_busy = 1'b0;
  endtask

  task automatic held_send(int unsigned pool, int unsigned unit_count);
    @(negedge clk);
    alloc_valid = 1'b1;
    alloc_req = '{
        pool: PoolIdWidth'(pool),
        unit_count: UnitsWidth'(unit_count),
        reserve: 1'b1,
        held: 1'b1
    };
    #1;
    while (!alloc_ready) begin
      @(negedge clk);
      #1;
    end
    pending.push_back('{pool: pool, unit_count: unit_count, reserve: 1'b1, accepted: cycle,
                      strict: 1'b0});
    // The answer comes from the hold, not the lists, so the model's free
    // space does not decide it. Its units are checked against their mark.
    last_free_cycle[pool] = cycle + 1;
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  // Fill the result pool with adds until only the reserve block is free
  task automatic reserve_fill(int unsigned pool);
    int unsigned top = largest_order(pool);
    do begin
      alloc_send(pool, 1 << top, 1'b0, 1'b0);
      wait_done();
    end while (last_ok);
    do begin
      alloc_send(pool, 1, 1'b0, 1'b0);
      wait_done();
    end while (last_ok);
    if (count_units(pool, UnitFree) != (1 << top) || blocks_from(pool, top) != 1) begin
      fail($sformatf("fill left %0d free units", count_units(pool, UnitFree)));
    end
  endtask

  // One delete through the whole-take path: the array at old_base of
  // old_units shrinks to new_units, and stays at old_base.
  task automatic reserve_delete(int unsigned pool, int unsigned old_base, int unsigned old_units,
                                int unsigned new_units, bit hold_wait);
    int unsigned top = largest_order(pool);
    int unsigned reserve_base;
    int unsigned new_held = held_units(pool, new_units);
    int unsigned old_held = held_units(pool, old_units);
    alloc_send(pool, new_units, 1'b0, 1'b1);
    wait_done();
    if (!last_ok || !last_whole) fail($sformatf("delete to %0d units: ok %0d whole %0d",
                                                new_units, last_ok, last_whole));
    reserve_base = last_base;
    check_stats("after the whole take");
    // The old array's free fills the hold after its mark
    if (hold_wait) retire_hold = 1'b1;
    reserve_free(pool, old_base, old_units, old_held, 1'b0, 1'b1);
    held_send(pool, new_units);
    if (hold_wait) begin
      wait_clocks(400);
      if (pending.size() != 1) fail("held request answered before its block drained");
      retire_hold = 1'b0;
    end
    wait_done();
    if (!last_ok || last_whole || last_base != old_base) begin
      fail($sformatf("held request: ok %0d whole %0d base %0d, expected %0d", last_ok, last_whole,
                     last_base, old_base));
    end
    for (int unsigned unit = old_base + new_held; unit < old_base + old_held; unit++) begin
      unit_state[pool][unit] = UnitFree;
    end
    // The engine frees the reserve block with the new array's size, and the
    // pool frees it whole
    reserve_free(pool, reserve_base, new_units, 1 << top, 1'b0, 1'b0);
    wait_quiet();
    check_stats($sformatf("after the delete from %0d to %0d units", old_units, new_units));
    if (blocks_from(pool, top) != 1) fail("reserve block not back after the delete");
    if (u_dut.g_pool[PoolResult].u_pool.reserve_out_q) fail("reserve still out after its free");
  endtask

  // The surplus of a shrunk held block is on the lists again
  task automatic surplus_take(int unsigned pool, int unsigned base, int unsigned old_units,
                              int unsigned new_units);
    int unsigned new_held = held_units(pool, new_units);
    int unsigned old_held = held_units(pool, old_units);
    if (old_held == new_held) begin
      alloc_send(pool, 1, 1'b0, 1'b0);
      wait_done();
      if (last_ok) fail("an add took a block with only the reserve free");
      return;
    end
    alloc_send(pool, old_held - new_held, 1'b0, 1'b0);
    wait_done();
    if (!last_ok || last_base != base + new_held) begin
      fail($sformatf("surplus of %0d units: ok %0d base %0d, expected %0d", old_held - new_held,
                     last_ok, last_base, base + new_held));
    end
  endtask

  // Deletes from five words to four, 33 to 32 and four to four on a full
  // result memory, each taking the reserve whole, with the surplus added
  // back between them
  task automatic test_reserve_whole();
    int unsigned pool = PoolResult;
    int unsigned old_units[3] = '{5, 33, 4};
    int unsigned new_units[3] = '{4, 32, 4};
    int unsigned bases[3];
    foreach (old_units[idx]) begin
      alloc_send(pool, old_units[idx], 1'b0, 1'b0);
      wait_done();
      bases[idx] = last_base;
    end
    reserve_fill(pool);
    check_stats("full");
    foreach (old_units[idx]) begin
      reserve_delete(pool, bases[idx], old_units[idx], new_units[idx], idx == 1);
      if (32'(pool_stat[pool].allocated + pool_stat[pool].free + pool_stat[pool].leaked)
          != usable_units(pool)) begin
        fail("usage counters do not add up to the pool");
      end
      surplus_take(pool, bases[idx], old_units[idx], new_units[idx]);
      check_stats("after the surplus add");
    end
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // While the reserve block is out, a reserve request that finds nothing
  // waits for it instead of failing, and an add still fails
  task automatic test_reserve_out_wait();
    int unsigned pool = PoolResult;
    int unsigned top = largest_order(pool);
    int unsigned old_base;
    int unsigned reserve_base;
    alloc_send(pool, 3, 1'b0, 1'b0);
    wait_done();
    old_base = last_base;
    reserve_fill(pool);
    alloc_send(pool, 2, 1'b0, 1'b1);
    wait_done();
    if (!last_whole) fail("reserve not taken whole");
    reserve_base = last_base;
    alloc_send(pool, 1, 1'b0, 1'b0);
    wait_done();
    if (last_ok) fail("an add took a block with nothing free");
    alloc_send(pool, 1, 1'b0, 1'b1);
    wait_clocks(400);
    if (pending.size() != 1) fail("reserve request did not wait for the reserve block");
    // An aborted delete frees the reserve block at once, and whole
    reserve_free(pool, reserve_base, 2, 1 << top, 1'b1, 1'b0);
    wait_done();
    if (!last_ok || !last_whole || last_base != reserve_base) fail("waiting reserve request");
    reserve_free(pool, reserve_base, 1, 1 << top, 1'b0, 1'b0);
    wait_quiet();
    check_stats("after the reserve came back");
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // Reset with the hold full and the reserve block out clears both
  task automatic test_reserve_hold_reset();
    int unsigned pool = PoolResult;
    int unsigned old_base;
    alloc_send(pool, 5, 1'b0, 1'b0);
    wait_done();
    old_base = last_base;
    reserve_fill(pool);
    alloc_send(pool, 4, 1'b0, 1'b1);
    wait_done();
    if (!last_whole) fail("reserve not taken whole");
    reserve_free(pool, old_base, 5, 5, 1'b1, 1'b1);
    wait_clocks(20);
    if (!u_dut.g_pool[PoolResult].u_pool.hold_valid_q) fail("kept free did not fill the hold");
    apply_reset();
    wait_ready();
    if (u_dut.g_pool[PoolResult].u_pool.hold_valid_q) fail("reset left the hold full");
    if (u_dut.g_pool[PoolResult].u_pool.reserve_out_q) fail("reset left the reserve out");
    check_stats("after reset");
    check_initial_lists(pool);
  endtask

  // In mixed traffic a reserve request takes the last reserve block whole,
  // and the next reserve request, of the reserve order, finds nothing and
  // waits for that block. The engine model gives the block back on its own,
  // so the waiting request gets it, at the same base.
  task automatic test_reserve_mix();
    int unsigned pool = PoolResult;
    int unsigned top = largest_order(pool);
    int unsigned waits_before;
    int free_base = -1;
    reserve_fill(pool);
    foreach (unit_state[pool][unit]) begin
      if (free_base < 0 && unit_state[pool][unit] == UnitFree) free_base = unit;
    end
    auto_fill = 1'b1;
    alloc_send(pool, 1, 1'b0, 1'b1);
    wait_done(2000);
    if (!last_ok || !last_whole || int'(last_base) != free_base) begin
      fail($sformatf(
           "reserve request of one unit: ok %0d whole %0d base %0d, expected %0d",
           last_ok,
           last_whole,
           last_base,
           free_base
           ));
    end
    check_stats("after the whole take");
    waits_before = seen_reserve_wait;
    alloc_send(pool, (1 << top) - 1, 1'b0, 1'b1);
    wait_done(2000);
    if (!last_ok || last_whole || int'(last_base) != free_base) begin
      fail($sformatf(
           "waiting reserve request: ok %0d whole %0d base %0d, expected %0d",
           last_ok,
           last_whole,
           last_base,
           free_base
           ));
    end
    if (seen_reserve_wait == waits_before)
      fail("reserve request did not wait for the reserve block");
    auto_fill = 1'b0;
    while (reserve_returns != 0) @(negedge clk);
    wait_quiet();
    check_stats("after the reserve came back");
    free_all(1'b1);
    wait_quiet();
    check_stats("after frees");
    check_initial_lists(pool);
  endtask

  // ---------------------------------------------------------------------------
  // Test processes
  // ---------------------------------------------------------------------------

  `GBL_TB_TEST(split_coalesce)
  `GBL_TB_TEST(limbo_release)
  `GBL_TB_TEST(exhaust)
  `GBL_TB_TEST(limbo_full)
  `GBL_TB_TEST(bad_link)
  `GBL_TB_TEST(reset)
  `GBL_TB_TEST(bad_head_link)
  `GBL_TB_TEST(bad_neighbour)
  `GBL_TB_TEST(bad_leftover)
  `GBL_TB_TEST(bad_leftover_merge)
  `GBL_TB_TEST(limbo_wrap)
  `GBL_TB_TEST(random)
  `GBL_TB_TEST(exact_size)
  `GBL_TB_TEST(piece_coalesce)
  `GBL_TB_TEST(odd_pool)
  `GBL_TB_TEST(reserve)
  `GBL_TB_TEST(tail_after_split)
  `GBL_TB_TEST(reserve_wait)
  `GBL_TB_TEST(stale_last_row)
  `GBL_TB_TEST(odd_whole_block)
  `GBL_TB_TEST(rmw_race)
  `GBL_TB_TEST(zone_fill)
  `GBL_TB_TEST(zone_merge)
  `GBL_TB_TEST(bad_leftover_cascade)
  `GBL_TB_TEST(stale_split)
  `GBL_TB_TEST(reserve_whole)
  `GBL_TB_TEST(reserve_out_wait)
  `GBL_TB_TEST(reserve_hold_reset)
  `GBL_TB_TEST(reserve_mix)
`ifdef GBL_TB_ONLY
  `include "tb_only.svh"
`endif

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "split_coalesce";
    seed_given = $value$plusargs("SEED=%d", seed);
    if (!$value$plusargs("BUSY=%d", busy_mode)) busy_mode = 1;
    if (!$value$plusargs("OPS=%d", mix_ops)) mix_ops = 2000;
    if (!$value$plusargs("DEBUG=%d", debug)) debug = 1'b0;
    if (!$value$plusargs("TIMEOUT=%d", watchdog_limit)) begin
      watchdog_limit = WatchdogMargin * test_clocks(test_name);
    end
    watchdog_armed = 1'b1;
    mix_result_only = !pool_usable(0);
    alloc_valid = 1'b0;
    alloc_req   = '0;
    free_valid  = 1'b0;
    free_data   = '0;
    init_run    = 1'b0;
    free_port_busy = 1'b0;
    for (int pool = 0; pool < PoolCount; pool++) begin
      eng_req[pool]  = '0;
      eng_lock[pool] = 1'b0;
      raw_req[pool]  = '0;
      eng_busy[pool] = 1'b0;
    end
    rst_n     = 1'b1;
    init_done = 1'b0;
    #1;
    rst_n = 1'b0;
    apply_reset();
    wait_ready();
    check_stats("after build");

    test_go = 1'b1;
    #1;
    if (test_claimed) wait (test_done);
    else fail($sformatf("unknown test %s", test_name));

    if (!(test_name inside {"bad_link", "bad_head_link", "bad_neighbour", "bad_leftover",
                            "bad_leftover_merge", "bad_leftover_cascade"})
        && perr_count != 0)
      fail($sformatf("%0d parity reports", perr_count));
    $display(
        "paths: %0d unlinks, %0d head merges, %0d locked writes, %0d split writes, %0d wait cycles",
        seen_unlink, seen_head_merge, seen_locked_write, seen_split, seen_wait);
    $display("reserve: %0d taken whole, %0d cycles of reserve requests waiting for it",
             whole_count, seen_reserve_wait);
    $display("TEST LENGTH %0d clocks, watchdog at %0d", cycle, watchdog_limit);
    if (errors == 0)
      $display("TEST PASSED %s (%0d allocations, %0d failed)", test_name, done_count, fail_count);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

  // Paths taken inside the pools, printed at the end of a test
  int unsigned seen_unlink;
  int unsigned seen_head_merge;
  int unsigned seen_locked_write;
  int unsigned seen_split;
  int unsigned seen_wait;
  int unsigned seen_reserve_wait;

  for (genvar pool = 0; pool < PoolCount; pool++) begin : g_seen
    always @(posedge clk) begin
      if (rst_n && u_dut.g_pool[pool].u_pool.state_q == SeqUnlinkWrite
          && u_dut.g_pool[pool].u_pool.req_grant && u_dut.g_pool[pool].u_pool.req_last) begin
        seen_unlink++;
      end
      if (rst_n && u_dut.g_pool[pool].u_pool.state_q == SeqBuddyCheck
          && u_dut.g_pool[pool].u_pool.state_d == SeqUnlinkWrite) begin
        seen_head_merge++;
      end
      if (rst_n && dut_lock[pool] && dut_gnt[pool] && dut_req[pool].we) seen_locked_write++;
      if (rst_n && u_dut.g_pool[pool].u_pool.state_q == SeqSplit
          && !u_dut.g_pool[pool].u_pool.split_clear_q && dut_gnt[pool]) begin
        seen_split++;
      end
      if (rst_n && u_dut.g_pool[pool].u_pool.state_q == SeqIdle
          && u_dut.g_pool[pool].u_pool.alloc_live && !u_dut.g_pool[pool].u_pool.search_found
          && u_dut.g_pool[pool].u_pool.limbo_pending_i) begin
        seen_wait++;
      end
      if (rst_n && u_dut.g_pool[pool].u_pool.state_q == SeqIdle
          && u_dut.g_pool[pool].u_pool.alloc_live && u_dut.g_pool[pool].u_pool.alloc_reserve
          && u_dut.g_pool[pool].u_pool.reserve_out_q && (!u_dut.g_pool[pool].u_pool.search_found
          || u_dut.g_pool[pool].u_pool.whole_take)) begin
        seen_reserve_wait++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  // Clocks from time zero to the end of each test, reset and table
  // initialization included, as measured at the seeds of tests.list (the
  // longest line of a test, rounded up to a thousand). A test without a
  // figure for this build gets the longest figure of the build.
  localparam bit FormalBuild = VrfCount < 64;
  localparam bit LargeBuild = VrfCount > 64;

  function automatic longint unsigned test_clocks(string name);
    if (FormalBuild) begin
      case (name)
        "bad_link": return 5_000;
        "exhaust": return 6_000;
        "limbo_full": return 9_000;
        "limbo_release": return 4_000;
        "random": return 200_000;
        "reserve_mix": return 6_000;
        "reset": return 45_000;
        "split_coalesce": return 12_000;
        default: return 200_000;
      endcase
    end
    if (LargeBuild) begin
      case (name)
        "bad_head_link": return 4_250_000;
        "bad_leftover": return 4_250_000;
        "bad_leftover_merge": return 4_250_000;
        "bad_link": return 4_250_000;
        "bad_neighbour": return 4_250_000;
        "exhaust": return 4_885_000;
        "limbo_full": return 4_202_000;
        "limbo_release": return 4_198_000;
        "limbo_wrap": return 4_250_000;
        "reset": return 8_450_000;
        "split_coalesce": return 4_209_000;
        default: return 8_450_000;
      endcase
    end
    case (name)
      "bad_head_link": return 526_000;
      "bad_leftover": return 526_000;
      "bad_leftover_merge": return 528_000;
      "bad_link": return 532_000;
      "bad_neighbour": return 526_000;
      "exhaust": return 699_000;
      "limbo_full": return 532_000;
      "limbo_release": return 528_000;
      "limbo_wrap": return 566_000;
      "random": return 611_000;
      "reset": return 1_066_000;
      "split_coalesce": return 538_000;
      default: return 1_066_000;
    endcase
  endfunction

  // A test fails at three times its normal length, whatever it waits for
  localparam int unsigned WatchdogMargin = 3;

  longint unsigned watchdog_limit;
  bit              watchdog_armed = 1'b0;

  initial begin
    wait (watchdog_armed);
    #(watchdog_limit * 10);
    $error("watchdog: %s still running after %0d clocks", test_name, watchdog_limit);
    $display("TEST FAILED watchdog");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Shared helper bodies
  // ---------------------------------------------------------------------------

  // The simulator inlines every module task into each place that calls it, but
  // builds a class task once, so the bodies of the helpers that tests call many
  // times sit in this class. Each call still runs in the caller's process.
  class helpers;

    static task automatic eng_access(int unsigned pool, bit we, int unsigned addr, word_t wdata,
                                     bit lock, bit keep_lock, output word_t rdata);
      eng_req[pool] = '{
          valid: 1'b1,
          we: we,
          fill: 1'b0,
          lanes: '0,
          addr: MntAddrWidth'(addr),
          wdata: wdata
      };
      if (lock) eng_lock[pool] = 1'b1;
      #1;
      while (!eng_gnt[pool]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      eng_req[pool] = '0;
      if (!keep_lock) eng_lock[pool] = 1'b0;
      rdata = '0;
      if (!we) begin
        @(negedge clk);
        if (!eng_rsp[pool].rvalid) fail($sformatf("pool %0d engine read without rvalid", pool));
        rdata = eng_rsp[pool].rdata;
      end
    endtask

    static task automatic raw_access(int unsigned pool, bit we, int unsigned addr, word_t wdata,
                                     output word_t rdata);
      raw_req[pool] = '{
          valid: 1'b1,
          we: we,
          fill: 1'b0,
          lanes: '0,
          addr: MntAddrWidth'(addr),
          wdata: wdata
      };
      #1;
      while (!raw_gnt[pool]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      raw_req[pool] = '0;
      rdata = '0;
      if (!we) begin
        @(negedge clk);
        rdata = raw_rsp[pool].rdata;
      end
    endtask

    static task automatic model_reset();
      for (int pool = 0; pool < PoolCount; pool++) begin
        unit_state[pool] = new[pool_units(pool)];
        unit_mark[pool]  = new[pool_units(pool)];
        foreach (unit_state[pool][unit]) unit_state[pool][unit] = UnitFree;
        for (int unit = usable_units(pool); unit < pool_units(pool); unit++) begin
          unit_state[pool][unit] = UnitReserved;
        end
        live[pool].delete();
        last_free_cycle[pool]  = 0;
        reserve_out_base[pool] = -1;
      end
      pending.delete();
      model_limbo.delete();
      perr_seen.delete();
      perr_count = 0;
    endtask

    static task automatic alloc_send(int unsigned pool, int unsigned unit_count, bit strict = 1'b0,
                                     bit reserve = 1'b1);
      @(negedge clk);
      alloc_valid = 1'b1;
      alloc_req = '{
          pool: PoolIdWidth'(pool),
          unit_count: UnitsWidth'(unit_count),
          reserve: reserve,
          held: 1'b0
      };
      #1;
      while (!alloc_ready) begin
        @(negedge clk);
        #1;
      end
      pending.push_back('{pool: pool, unit_count: unit_count, reserve: reserve, accepted: cycle,
                        strict: strict});
      @(negedge clk);
      alloc_valid = 1'b0;
    endtask

    static task automatic free_send(int unsigned pool, int unsigned base, int unsigned unit_count,
                                    bit now);
      longint unsigned mark;
      int unsigned model_units;
      while (free_port_busy) @(negedge clk);
      free_port_busy = 1'b1;
      @(negedge clk);
      mark = admit_total;
      free_valid = 1'b1;
      free_data = '{
          pool: PoolIdWidth'(pool),
          base: PoolAddrWidth'(base),
          unit_count: UnitsWidth'(unit_count),
          now: now,
          keep: 1'b0,
          mark: admit_count
      };
      #1;
      while (!free_ready) begin
        @(negedge clk);
        #1;
      end
      // Accepted at the next edge
      if (debug)
        $display(
            "%0t: free pool %0d base %0d units %0d now %0d", $time, pool, base, unit_count, now
        );
      // Reserve block freed whole
      model_units = held_units(pool, unit_count);
      if (int'(base) == reserve_out_base[pool]) begin
        model_units = max_request(pool);
        reserve_out_base[pool] = -1;
      end
      for (int unsigned unit = base; unit < base + model_units; unit++) begin
        if (unit_state[pool][unit] != UnitLive) fail($sformatf("tb frees a unit that is not live"));
        unit_state[pool][unit] = now ? UnitFree : UnitLimbo;
        unit_mark[pool][unit]  = mark;
      end
      if (!now)
        model_limbo.push_back('{pool: pool, base: base, unit_count: model_units, mark: mark});
      last_free_cycle[pool] = cycle + 1;
      @(negedge clk);
      free_valid     = 1'b0;
      free_port_busy = 1'b0;
    endtask

    // A node unit that shares its row with another owner is written by a
    // read-modify-write under the lock: a lone leaf, and the last leaf of an
    // odd array, whose row's upper half may hold a free record.
    static task automatic write_half(int unsigned pool, int unsigned unit, word_t pattern);
      word_t rdata;
      eng_access(pool, 1'b0, unit_row(pool, unit), '0, 1'b1, 1'b1, rdata);
      rdata[(unit%2)*HalfWidth+:HalfWidth] = pattern[(unit%2)*HalfWidth+:HalfWidth];
      eng_access(pool, 1'b1, unit_row(pool, unit), rdata, 1'b0, 1'b0, rdata);
    endtask

    static function automatic bit shares_last_row(int unsigned pool, int unsigned unit_count);
      return !pool_is_result(pool) && granule(pool) == 1 && unit_count % 2 == 1;
    endfunction

    static task automatic fill_block(int unsigned pool, int unsigned idx);
      word_t rdata;
      word_t pattern;
      word_t last_pattern;
      int unsigned base = live[pool][idx].base;
      int unsigned unit_count = live[pool][idx].unit_count;
      pattern = live_pattern(pool);
      last_pattern = live_pattern(pool);
      if (shares_last_row(pool, unit_count) && unit_count == 1) begin
        write_half(pool, base, pattern);
      end else begin
        eng_access(pool, 1'b1, unit_row(pool, base), pattern, 1'b0, 1'b0, rdata);
        if (shares_last_row(pool, unit_count))
          write_half(pool, base + unit_count - 1, last_pattern);
      end
      idx = find_live(pool, base);
      live[pool][idx].pattern = pattern;
      live[pool][idx].last_pattern = last_pattern;
      live[pool][idx].filled = 1'b1;
    endtask

    static task automatic check_block(int unsigned pool, live_block_t block);
      word_t rdata;
      int unsigned last = block.base + block.unit_count - 1;
      eng_access(pool, 1'b0, unit_row(pool, block.base), '0, 1'b0, 1'b0, rdata);
      if (shares_last_row(pool, block.unit_count) && block.unit_count == 1) begin
        if (rdata[(block.base%2)*HalfWidth+:HalfWidth] !=
            block.pattern[(block.base%2)*HalfWidth+:HalfWidth]) begin
          fail($sformatf("pool %0d live half row %0d overwritten", pool, block.base));
        end
        return;
      end
      if (rdata != block.pattern) begin
        fail($sformatf("pool %0d live block %0d first row overwritten", pool, block.base));
      end
      if (shares_last_row(pool, block.unit_count)) begin
        eng_access(pool, 1'b0, unit_row(pool, last), '0, 1'b0, 1'b0, rdata);
        if (rdata[HalfWidth-1:0] != block.last_pattern[HalfWidth-1:0]) begin
          fail($sformatf("pool %0d live block %0d last half row overwritten", pool, block.base));
        end
      end
    endtask

    // Fill, check and free one live block
    static task automatic engine_free(int unsigned pool, int unsigned base, bit now);
      int idx = find_live(pool, base);
      live_block_t block;
      if (idx < 0) begin
        fail("engine_free of an unknown block");
        return;
      end
      while (eng_busy[pool]) @(negedge clk);
      eng_busy[pool] = 1'b1;
      idx = find_live(pool, base);
      if (!live[pool][idx].filled) fill_block(pool, idx);
      idx   = find_live(pool, base);
      block = live[pool][idx];
      check_block(pool, block);
      live[pool].delete(find_live(pool, base));
      eng_busy[pool] = 1'b0;
      free_send(pool, block.base, block.unit_count, now);
    endtask

    static task automatic engine_fill(int unsigned pool, int unsigned base);
      int idx;
      while (eng_busy[pool]) @(negedge clk);
      eng_busy[pool] = 1'b1;
      idx = find_live(pool, base);
      if (idx >= 0 && !live[pool][idx].filled && !live[pool][idx].freeing) fill_block(pool, idx);
      eng_busy[pool] = 1'b0;
    endtask

    static task automatic wait_done(int unsigned limit = 200000);
      int unsigned waited = 0;
      while (pending.size() != 0 && waited < limit) begin
        @(negedge clk);
        waited++;
      end
      if (pending.size() != 0) fail("allocation did not complete");
    endtask

    // Reset raised first so that its fall is an edge, then tables zeroed through the init port
    static task automatic apply_reset();
      @(negedge clk);
      rst_n     = 1'b0;
      init_done = 1'b0;
      init_run  = 1'b0;
      wait_clocks(4);
      rst_n = 1'b1;
      model_reset();
      started = 1'b1;
      @(negedge clk);
      init_run = 1'b1;
      while (!(&init_finished)) @(negedge clk);
      init_run  = 1'b0;
      init_done = 1'b1;
    endtask

    static task automatic wait_ready();
      int unsigned waited = 0;
      while (!ready && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      if (!ready) fail("ready_o did not rise");
    endtask

    // All frees processed and limbo empty. The pool counters follow a clock
    // late, so a free taken in the last clock shows only on the next one.
    static task automatic wait_quiet(int unsigned limit = 400000);
      int unsigned waited = 0;
      int unsigned quiet_clocks = 0;
      bit quiet = 1'b0;
      while (quiet_clocks < 2 && waited < limit) begin
        @(negedge clk);
        waited++;
        quiet = (u_dut.limbo_count_q == '0) && (pending.size() == 0);
        for (int pool = 0; pool < PoolCount; pool++) begin
          if (32'(pool_stat[pool].allocated + pool_stat[pool].free + pool_stat[pool].leaked)
              != usable_units(
                  pool
              ))
            quiet = 1'b0;
        end
        quiet_clocks = quiet ? quiet_clocks + 1 : 0;
      end
      if (quiet_clocks < 2) begin
        for (int pool = 0; pool < PoolCount; pool++) begin
          $display("pool %0d stats %0d/%0d/%0d units %0d", pool, pool_stat[pool].allocated,
                   pool_stat[pool].free, pool_stat[pool].leaked, pool_units(pool));
        end
        fail($sformatf(
             "allocator did not go quiet, limbo %0d, %0d pending",
             u_dut.limbo_count_q,
             pending.size()
             ));
      end
      wait_clocks(4);
    endtask

    // The pool counters lag the responses by a clock
    static task automatic check_stats(string where);
      @(negedge clk);
      model_release();
      for (int pool = 0; pool < PoolCount; pool++) begin
        int unsigned allocated = count_units(pool, UnitLive) + count_units(pool, UnitLimbo);
        int unsigned free_units = count_units(pool, UnitFree);
        int unsigned leaked = count_units(pool, UnitLeaked);
        if (32'(pool_stat[pool].allocated) != allocated || 32'(pool_stat[pool].free) != free_units
            || 32'(pool_stat[pool].leaked) != leaked) begin
          fail($sformatf(
               "%s: pool %0d stats %0d/%0d/%0d, model %0d/%0d/%0d",
               where,
               pool,
               pool_stat[pool].allocated,
               pool_stat[pool].free,
               pool_stat[pool].leaked,
               allocated,
               free_units,
               leaked
               ));
        end
      end
    endtask

    // Free every live block at once
    static task automatic free_all(bit now);
      for (int pool = 0; pool < PoolCount; pool++) begin
        while (live[pool].size() != 0) engine_free(pool, live[pool][0].base, now);
      end
    endtask

    // After everything is freed the lists are the initial ones again, each
    // zone's units as its aligned blocks. Blocks of the largest request's
    // order come out of the blocks at or above it, and then each smaller
    // initial block comes out whole, where the model expects it.
    static task automatic check_initial_lists(int unsigned pool);
      initial_block_t blocks[$];
      int unsigned top = largest_order(pool);
      initial_blocks(pool, blocks);
      // Blocks of the largest request's order first, then the smaller
      // initial blocks largest first, each a whole block
      foreach (blocks[index]) begin
        if (blocks[index].order < top) continue;
        repeat (1 << (blocks[index].order - top)) begin
          alloc_send(pool, 1 << top, 1'b1);
          wait_done();
          if (!last_ok) fail($sformatf("pool %0d after full free: order %0d refused", pool, top));
        end
      end
      for (int order = int'(top) - 1; order >= 0; order--) begin
        foreach (blocks[index]) begin
          if (blocks[index].order != order) continue;
          alloc_send(pool, 1 << order, 1'b1);
          wait_done();
          if (!last_ok) fail($sformatf("pool %0d after full free: order %0d refused", pool, order));
        end
      end
      alloc_send(pool, 1);
      wait_done();
      if (last_ok) fail($sformatf("pool %0d gave a block beyond its initial lists", pool));
    endtask

    // Flip one bit of a unit's free record, or rewrite its next link with good parity
    static task automatic record_change(int unsigned pool, int unsigned unit, bit flip,
                                        int unsigned link);
      word_t rdata;
      logic [HalfWidth-1:0] half;
      int unsigned row = unit_row(pool, unit);
      raw_access(pool, 1'b0, row, '0, rdata);
      if (pool_is_result(pool)) begin
        if (flip) begin
          rdata[$urandom_range(ResultWordWidth-2, 0)] ^= 1'b1;
        end else begin
          rdata[ResultEntryWidth+:FwdWidth] = FwdWidth'(link);
          rdata[ResultWordWidth-1] = ^rdata[ResultWordWidth-2:0];
        end
      end else begin
        half = rdata[(unit%2)*HalfWidth+:HalfWidth];
        if (flip) begin
          half[$urandom_range(HalfWidth-2, 0)] ^= 1'b1;
        end else begin
          // One-unit record: order, prev and next above the result base bits
          for (int unsigned bit_index = 0; bit_index < pool_bits(pool); bit_index++) begin
            half[ResultPtrWidth+OrderWidth+pool_bits(pool)+bit_index] = (link >> bit_index) & 1;
          end
          half[HalfWidth-1] = ^half[HalfWidth-2:0];
        end
        rdata[(unit%2)*HalfWidth+:HalfWidth] = half;
      end
      raw_access(pool, 1'b1, row, rdata, rdata);
    endtask

    static task automatic alloc_bases(int unsigned pool, int unsigned unit_count,
                                      int unsigned count, ref int unsigned bases[$]);
      bases.delete();
      repeat (count) begin
        alloc_send(pool, unit_count);
        wait_done();
        if (!last_ok) fail("setup allocation failed");
        bases.push_back(last_base);
      end
    endtask

    static task automatic expect_alloc(int unsigned pool, int unsigned unit_count,
                                       int unsigned base, bit reserve = 1'b1);
      alloc_send(pool, unit_count, 1'b0, reserve);
      wait_done();
      if (!last_ok || last_base != base) begin
        fail($sformatf(
             "pool %0d allocation of %0d units: ok %0d base %0d, expected %0d",
             pool,
             unit_count,
             last_ok,
             last_base,
             base
             ));
      end
    endtask

    // Allocations and frees in random order across the pools
    static task automatic random_mix(int unsigned ops, bit result_only);
      int unsigned since_check = 0;
      auto_fill = 1'b1;
      for (int unsigned op = 0; op < ops; op++) begin
        int unsigned pool = random_pool(result_only);
        int unsigned choice = $urandom_range(99, 0);
        if (choice < 55 || live[pool].size() == 0) begin
          alloc_send(pool, random_units(pool), 1'b0, $urandom_range(3, 0) != 0);
          if ($urandom_range(3, 0) == 0) wait_done();
        end else begin
          int unsigned idx = $urandom_range(live[pool].size() - 1, 0);
          if (!live[pool][idx].freeing) begin
            live[pool][idx].freeing = 1'b1;
            fork
              automatic int unsigned fork_pool = pool;
              automatic int unsigned fork_base = live[pool][idx].base;
              automatic bit fork_now = ($urandom_range(9, 0) == 0);
              engine_free(fork_pool, fork_base, fork_now);
            join_none
          end
        end
        if ($urandom_range(9, 0) == 0) wait_clocks($urandom_range(60, 1));
        if (++since_check == 100) begin
          since_check = 0;
          wait_done();
          wait fork;
        end
      end
      wait_done();
      wait fork;
      auto_fill = 1'b0;
      while (reserve_returns != 0) @(negedge clk);
      wait_clocks(100);
    endtask
  endclass

  task automatic eng_access(int unsigned pool, bit we, int unsigned addr, word_t wdata, bit lock,
                            bit keep_lock, output word_t rdata);
    helpers::eng_access(pool, we, addr, wdata, lock, keep_lock, rdata);
  endtask

  task automatic raw_access(int unsigned pool, bit we, int unsigned addr, word_t wdata,
                            output word_t rdata);
    helpers::raw_access(pool, we, addr, wdata, rdata);
  endtask

  task automatic model_reset();
    helpers::model_reset();
  endtask

  task automatic alloc_send(int unsigned pool, int unsigned unit_count, bit strict = 1'b0,
                            bit reserve = 1'b1);
    helpers::alloc_send(pool, unit_count, strict, reserve);
  endtask

  task automatic free_send(int unsigned pool, int unsigned base, int unsigned unit_count, bit now);
    helpers::free_send(pool, base, unit_count, now);
  endtask

  task automatic fill_block(int unsigned pool, int unsigned idx);
    helpers::fill_block(pool, idx);
  endtask

  task automatic check_block(int unsigned pool, live_block_t block);
    helpers::check_block(pool, block);
  endtask

  task automatic engine_free(int unsigned pool, int unsigned base, bit now);
    helpers::engine_free(pool, base, now);
  endtask

  task automatic engine_fill(int unsigned pool, int unsigned base);
    helpers::engine_fill(pool, base);
  endtask

  task automatic wait_done(int unsigned limit = 200000);
    helpers::wait_done(limit);
  endtask

  task automatic apply_reset();
    helpers::apply_reset();
  endtask

  task automatic wait_ready();
    helpers::wait_ready();
  endtask

  task automatic wait_quiet(int unsigned limit = 400000);
    helpers::wait_quiet(limit);
  endtask

  task automatic check_stats(string where);
    helpers::check_stats(where);
  endtask

  task automatic free_all(bit now);
    helpers::free_all(now);
  endtask

  task automatic check_initial_lists(int unsigned pool);
    helpers::check_initial_lists(pool);
  endtask

  task automatic record_change(int unsigned pool, int unsigned unit, bit flip, int unsigned link);
    helpers::record_change(pool, unit, flip, link);
  endtask

  task automatic alloc_bases(int unsigned pool, int unsigned unit_count, int unsigned count,
                             ref int unsigned bases[$]);
    helpers::alloc_bases(pool, unit_count, count, bases);
  endtask

  task automatic expect_alloc(int unsigned pool, int unsigned unit_count, int unsigned base,
                              bit reserve = 1'b1);
    helpers::expect_alloc(pool, unit_count, base, reserve);
  endtask

  task automatic random_mix(int unsigned ops, bit result_only);
    helpers::random_mix(ops, result_only);
  endtask

endmodule
