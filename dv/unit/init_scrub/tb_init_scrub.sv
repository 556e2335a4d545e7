// Directed test of gbl_mem_init and gbl_scrubber on real arbiters and RAMs
module tb_init_scrub;
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

  logic clk;
  logic rst_n;
  logic init_done;
  logic [15:0] scrub_interval;
  gbl_mnt_req_t [TableCount-1:0] init_req;
  logic [TableCount-1:0] init_gnt;
  gbl_mnt_req_t [TableCount-1:0] scrub_req;
  logic [TableCount-1:0] scrub_gnt;
  gbl_mnt_rsp_t [TableCount-1:0] scrub_rsp;
  gbl_mnt_req_t [TableCount-1:0] raw_req;
  logic [TableCount-1:0] raw_gnt;
  gbl_perr_t perr;
  int unsigned lookup_percent = 0;
  longint unsigned cycle = 0;

  // Test selection
  string test_name;
  bit test_go = 1'b0;
  bit test_claimed = 1'b0;
  bit test_done = 1'b0;

  // Each test runs in its own process, because the simulator inlines every
  // task into the process that calls it
  `define GBL_TB_RUN(NAME) \
  initial begin \
    wait (test_go); \
    if (test_name == `"NAME`") begin \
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

  initial clk = 0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  gbl_mem_init u_mem_init (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .init_mnt_req_o(init_req),
      .init_mnt_gnt_i(init_gnt),
      .init_done_o   (init_done)
  );

  gbl_scrubber u_scrubber (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .scrub_interval_i(scrub_interval),
      .scrub_mnt_req_o (scrub_req),
      .scrub_mnt_gnt_i (scrub_gnt),
      .scrub_mnt_rsp_i (scrub_rsp),
      .perr_o          (perr)
  );

  event check_zero;
  int unsigned nonzero_rows = 0;

  for (genvar tbl = 0; tbl < TableCount; tbl++) begin : g_table
    localparam int unsigned Rows = gbl_table_rows(TableIdWidth'(tbl));
    if (Rows == 0) begin : g_absent
      assign init_gnt[tbl]  = 1'b0;
      assign scrub_gnt[tbl] = 1'b0;
      assign scrub_rsp[tbl] = '0;
      assign raw_gnt[tbl]   = 1'b0;
    end else begin : g_present
      localparam int unsigned Width = gbl_table_width(TableIdWidth'(tbl));
      localparam int unsigned AddrBits = (Rows > 1) ? $clog2(Rows) : 1;
      // The tables that gbl_top asks a clock early
      localparam bit Early = gbl_request_early(TableIdWidth'(tbl));
      gbl_mnt_req_t [MntReqs-1:0] req;
      logic [MntReqs-1:0] gnt;
      gbl_mnt_rsp_t [MntReqs-1:0] rsp;
      logic lk_req;
      logic [AddrBits-1:0] lk_addr;
      logic sram_req, sram_we, sram_fill;
      logic [AddrBits-1:0] sram_addr;
      logic [Width-1:0] sram_wdata, sram_rdata;

      assign req[MntInit] = init_req[tbl];
      assign req[MntEngine] = '0;
      assign req[MntRaw] = raw_req[tbl];
      assign req[MntScrub] = scrub_req[tbl];
      assign init_gnt[tbl] = gnt[MntInit];
      assign raw_gnt[tbl] = gnt[MntRaw];
      assign scrub_gnt[tbl] = gnt[MntScrub];
      assign scrub_rsp[tbl] = rsp[MntScrub];

      always @(posedge clk) begin
        lk_req  <= ($urandom_range(99, 0) < lookup_percent);
        lk_addr <= AddrBits'($urandom_range(Rows - 1, 0));
      end

      gbl_port_arbiter #(
          .Depth           (Rows),
          .Width           (Width),
          .RequestEarly    (Early),
          .ResponseRegister(gbl_response_latency(TableIdWidth'(tbl)) > SramReadLatency)
      ) u_arbiter (
          .clk_i       (clk),
          .rst_ni      (rst_n),
          .lk_req_i    (lk_req),
          .lk_we_i     (1'b0),
          .lk_addr_i   (lk_addr),
          .lk_wdata_i  ('0),
          .mnt_req_i   (req),
          .mnt_gnt_o   (gnt),
          .mnt_rsp_o   (rsp),
          .sram_req_o  (sram_req),
          .sram_we_o   (sram_we),
          .sram_fill_o (sram_fill),
          .sram_addr_o (sram_addr),
          .sram_wdata_o(sram_wdata),
          .sram_rdata_i(sram_rdata)
      );

      gbl_sram_sp #(
          .Depth       (Rows),
          .Width       (Width),
          .RequestEarly(Early)
      ) u_sram (
          .clk_i  (clk),
          .rst_ni (rst_n),
          .req_i  (sram_req),
          .we_i   (sram_we),
          .fill_i (sram_fill),
          .addr_i (sram_addr),
          .wdata_i(sram_wdata),
          .rdata_o(sram_rdata)
      );

      always @(check_zero) begin
        for (int row = 0; row < Rows; row++) begin
          if (u_sram.g_flop.mem[row] != '0) nonzero_rows++;
        end
      end
    end
  end

  // Reference walk order
  int unsigned walk_table[$];
  int unsigned walk_row[$];
  int unsigned walk_pos;
  int unsigned total_rows;
  longint unsigned last_grant_cycle;
  int unsigned min_gap;
  bit interval_changed;
  int unsigned grants;
  int unsigned perr_count;
  bit bad_set[string];
  int unsigned bad_seen[string];

  initial begin
    total_rows = 0;
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      for (int row = 0; row < gbl_table_rows(TableIdWidth'(tbl)); row++) begin
        walk_table.push_back(tbl);
        walk_row.push_back(row);
      end
      total_rows += gbl_table_rows(TableIdWidth'(tbl));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_pos = 0;
      last_grant_cycle = 0;
      grants = 0;
      perr_count = 0;
    end else begin
      for (int tbl = 0; tbl < TableCount; tbl++) begin
        if (scrub_gnt[tbl]) begin
          if (tbl != walk_table[walk_pos] || int'(scrub_req[tbl].addr) != walk_row[walk_pos] ||
              scrub_req[tbl].we) begin
            $fatal(1, "scrub read %0d:%0d, expected %0d:%0d", tbl, scrub_req[tbl].addr,
                   walk_table[walk_pos], walk_row[walk_pos]);
          end
          if (grants != 0 && !interval_changed && int'(cycle - last_grant_cycle) < min_gap) begin
            $fatal(1, "scrub reads %0d clocks apart, interval %0d", cycle - last_grant_cycle,
                   scrub_interval);
          end
          interval_changed = 0;
          walk_pos = (walk_pos + 1) % walk_table.size();
          last_grant_cycle = cycle;
          grants++;
        end
      end
      if (perr.valid) begin
        string name;
        name = $sformatf("%0d:%0d", perr.table_id, perr.addr);
        if (!bad_set.exists(name)) $fatal(1, "parity error reported on good word %s", name);
        if (!bad_seen.exists(name)) bad_seen[name] = 0;
        bad_seen[name]++;
        perr_count++;
      end
    end
  end

  task automatic raw_write(int unsigned tbl, int unsigned row, logic [MntDataWidth-1:0] data);
    raw_req[tbl].valid <= 1'b1;
    raw_req[tbl].we    <= 1'b1;
    raw_req[tbl].addr  <= MntAddrWidth'(row);
    raw_req[tbl].wdata <= data;
    do @(posedge clk); while (!raw_gnt[tbl]);
    raw_req[tbl] <= '0;
  endtask

  task automatic run_passes(int unsigned passes);
    int unsigned target;
    target = grants + passes * total_rows;
    while (grants < target) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic test_all();
    longint unsigned start;
    int unsigned deepest;
    int unsigned grants_before;

    // Initialization with lookups stealing cycles, then a reset in the middle
    lookup_percent = 30;
    repeat (500) @(posedge clk);
    #3 rst_n = 0;
    repeat (2) @(posedge clk);
    #3 rst_n = 1;
    lookup_percent = 0;
    start = cycle;
    deepest = 0;
    // Loops, not a copy of the steps for every table
    /*verilator unroll_disable*/
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      if (gbl_init_rows(TableIdWidth'(tbl)) > deepest)
        deepest = gbl_init_rows(TableIdWidth'(tbl));
    end
    wait (init_done);
    // One row, or one fill, per clock on every table, those chosen early too
    $display("init: %0d clocks for %0d writes in the longest table, %0d rows in all",
             cycle - start, deepest, total_rows);
    if (cycle - start > deepest + 4) $fatal(1, "initialization too slow");
    ->check_zero;
    @(posedge clk);
    if (nonzero_rows != 0) $fatal(1, "%0d rows not zero after initialization", nonzero_rows);

    // One clean pass at interval 5 with busy lookups
    scrub_interval = 5;
    min_gap = 5;
    lookup_percent = 60;
    run_passes(1);
    if (perr_count != 0) $fatal(1, "parity errors on a clean table");
    $display("scrub: clean pass of %0d reads, no parity error", total_rows);

    // Plant bad words and a good non-zero word
    scrub_interval = 0;
    repeat (10) @(posedge clk);
    /*verilator unroll_disable*/
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      int unsigned rows;
      rows = gbl_table_rows(TableIdWidth'(tbl));
      if (rows == 0) continue;
      if (tbl % 3 == 0) begin
        raw_write(tbl, rows - 1, 1);
        bad_set[$sformatf("%0d:%0d", tbl, rows-1)] = 1;
      end
      if (tbl % 4 == 1) begin
        raw_write(tbl, 0, 3);
      end
      if (tbl % 5 == 2) begin
        raw_write(tbl, rows / 2, {1'b0, 191'(1) << (gbl_table_width(TableIdWidth'(tbl)) - 1)});
        bad_set[$sformatf("%0d:%0d", tbl, rows/2)] = 1;
      end
    end

    // Fastest rate, then paused, then a slower rate
    scrub_interval = 1;
    min_gap = 1;
    lookup_percent = 20;
    run_passes(2);
    foreach (bad_set[name]) begin
      if (!bad_seen.exists(name) || bad_seen[name] != 2) begin
        $fatal(1, "bad word %s reported %0d times in two passes", name, bad_seen.exists(name
               ) ? bad_seen[name] : 0);
      end
    end
    $display("scrub: %0d bad words each reported once a pass, %0d reports", bad_set.num(),
             perr_count);

    scrub_interval = 0;
    repeat (10) @(posedge clk);
    grants_before = grants;
    repeat (500) @(posedge clk);
    if (grants != grants_before) $fatal(1, "scrubber read with interval 0");
    scrub_interval = 9;
    min_gap = 9;
    grants_before = grants;
    repeat (300) @(posedge clk);
    if (grants < grants_before + 20 || grants > grants_before + 34)
      $fatal(1, "%0d reads in 300 clocks at interval 9", grants - grants_before);
    $display("scrub: %0d reads in 300 clocks at interval 9", grants - grants_before);

    // Exact rates on idle ports
    lookup_percent = 0;
    for (int interval = 1; interval <= 7; interval += 3) begin
      scrub_interval = interval;
      min_gap = interval;
      interval_changed = 1;
      repeat (20) @(posedge clk);
      grants_before = grants;
      repeat (420) @(posedge clk);
      // An early-choice table grants a lone requester every other clock, so at
      // interval 1 the rate there is one read in two clocks
      if (grants - grants_before < ((interval == 1) ? 420 / 2 : 420 / interval) - 1 ||
          grants - grants_before > 420 / interval + 1)
        $fatal(1, "%0d reads in 420 idle clocks at interval %0d", grants - grants_before, interval);
      $display("scrub: %0d reads in 420 idle clocks at interval %0d", grants - grants_before,
               interval);
    end
  endtask

  `GBL_TB_TEST(all)
`ifdef GBL_TB_ONLY
  `include "tb_only.svh"
`endif

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    raw_req = '0;
    scrub_interval = 0;
    rst_n = 0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1;

    test_go = 1'b1;
    #1;
    if (!test_claimed) $fatal(1, "unknown test %s", test_name);
    wait (test_done);
    $display("test ended at %0t after %0d clocks", $time, cycle);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog; tests.list sets each test's limit from its length
  longint unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 10_000_000;
  end

  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: test still running after %0d clocks", cycle);
  end

endmodule
