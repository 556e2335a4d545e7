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
      // The tables that gbl_top asks a clock early, and the result memory's rows
      localparam bit Early = gbl_request_early(TableIdWidth'(tbl));
      localparam int unsigned Lanes = (tbl == TblResult) ? ResultLanes
          : (tbl > TblNode0 && tbl < TblNode0 + Levels) ? NodeLanes : 1;
      localparam int unsigned RamRows = (Rows + Lanes - 1) / Lanes;
      localparam int unsigned RamAddrBits = (RamRows > 1) ? $clog2(RamRows) : 1;
      gbl_mnt_req_t [MntReqs-1:0] req;
      logic [MntReqs-1:0] gnt;
      gbl_mnt_rsp_t [MntReqs-1:0] rsp;
      logic lk_req;
      logic [AddrBits-1:0] lk_addr;
      logic sram_req, sram_we, sram_fill;
      logic [RamAddrBits-1:0] sram_addr;
      logic [Lanes-1:0] sram_lanes;
      logic [Lanes*Width-1:0] sram_wdata, sram_rdata, row_rdata;
      logic [((Lanes > 1) ? $clog2(Lanes) : 1)-1:0] sram_lane;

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
          .ResponseRegister(gbl_response_latency(TableIdWidth'(tbl)) > SramReadLatency),
          .Lanes           (Lanes)
      ) u_arbiter (
          .clk_i          (clk),
          .rst_ni         (rst_n),
          .lk_req_i       (lk_req),
          .lk_we_i        (1'b0),
          .lk_addr_i      (lk_addr),
          .lk_wdata_i     ('0),
          .mnt_req_i      (req),
          .mnt_gnt_o      (gnt),
          .mnt_rsp_o      (rsp),
          .mnt_row_rdata_o(row_rdata),
          .sram_req_o     (sram_req),
          .sram_we_o      (sram_we),
          .sram_fill_o    (sram_fill),
          .sram_addr_o    (sram_addr),
          .sram_lanes_o   (sram_lanes),
          .sram_lane_o    (sram_lane),
          .sram_wdata_o   (sram_wdata),
          .sram_rdata_i   (sram_rdata)
      );

      gbl_sram_sp #(
          .Depth       (RamRows),
          .Width       (Lanes * Width),
          .RequestEarly(Early),
          .Lanes       (Lanes),
          .MacroRows   ((Lanes > 1 && tbl != TblResult) ? SramLineTileDepth : SramTileDepth)
      ) u_sram (
          .clk_i  (clk),
          .rst_ni (rst_n),
          .req_i  (sram_req),
          .we_i   (sram_we),
          .fill_i (sram_fill),
          .addr_i (sram_addr),
          .lanes_i(sram_lanes),
          .lane_i (sram_lane),
          .wdata_i(sram_wdata),
          .rdata_o(sram_rdata)
      );

      always @(check_zero) begin
        for (int row = 0; row < RamRows; row++) begin
          if (u_sram.g_flop.mem[row] != '0) nonzero_rows++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tables of rows of lanes, driven by the lanes test alone
  // ---------------------------------------------------------------------------

  // The first has five tile rows in two groups and is chosen early, as the
  // large build's result memory. The second has one tile row, chooses in its
  // access clock and answers through the response register.
  localparam int unsigned LaneTables = 2;
  localparam int unsigned LaneWidth = ResultWordWidth;
  localparam int unsigned LaneTableWords[LaneTables] = '{ResultLanes * 8960, ResultLanes * 600};
  localparam bit LaneTableEarly[LaneTables] = '{1'b1, 1'b0};
  localparam bit LaneTableRegister[LaneTables] = '{1'b0, 1'b1};
  localparam int unsigned TileRowCount = 2048;

  typedef logic [LaneWidth-1:0] lane_word_t;
  typedef logic [ResultLanes*LaneWidth-1:0] lane_row_t;

  bit lane_go = 1'b0;
  bit [LaneTables-1:0] lane_done = '0;
  int unsigned lane_ops = 1500;

  function automatic lane_word_t random_word();
    return lane_word_t'({$urandom, $urandom});
  endfunction

  for (genvar inst = 0; inst < LaneTables; inst++) begin : g_lane_table
    localparam int unsigned Words = LaneTableWords[inst];
    localparam bit Early = LaneTableEarly[inst];
    localparam int unsigned Rows = Words / ResultLanes;
    localparam int unsigned AddrBits = $clog2(Words);
    localparam int unsigned RowAddrBits = $clog2(Rows);
    localparam int unsigned FillRows = (Rows < TileRowCount) ? Rows : TileRowCount;

    gbl_mnt_req_t [MntReqs-1:0] req;
    // Each requester's process drives its own element
    gbl_mnt_req_t drive_req[MntReqs];
    logic [MntReqs-1:0] gnt;
    gbl_mnt_rsp_t [MntReqs-1:0] rsp;
    lane_row_t row_wdata;
    lane_row_t row_rdata;
    logic lk_req = 1'b0;
    logic [AddrBits-1:0] lk_addr = '0;
    bit lane_lookups = 1'b0;
    logic sram_req, sram_we, sram_fill;
    logic [RowAddrBits-1:0] sram_addr;
    logic [ResultLanes-1:0] sram_lanes;
    logic [ResultLaneBits-1:0] sram_lane;
    lane_row_t sram_wdata, sram_rdata;

    initial begin
      for (int requester = 0; requester < MntReqs; requester++) drive_req[requester] = '0;
      row_wdata = '0;
    end

    always_comb begin
      for (int requester = 0; requester < MntReqs; requester++) begin
        req[requester] = drive_req[requester];
      end
    end

    gbl_port_arbiter #(
        .Depth           (Words),
        .Width           (LaneWidth),
        .RequestEarly    (Early),
        .ResponseRegister(LaneTableRegister[inst]),
        .Lanes           (ResultLanes)
    ) u_arbiter (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .lk_req_i       (lk_req),
        .lk_we_i        (1'b0),
        .lk_addr_i      (lk_addr),
        .lk_wdata_i     ('0),
        .mnt_req_i      (req),
        .mnt_gnt_o      (gnt),
        .mnt_rsp_o      (rsp),
        .mnt_row_wdata_i(row_wdata),
        .mnt_row_rdata_o(row_rdata),
        .sram_req_o     (sram_req),
        .sram_we_o      (sram_we),
        .sram_fill_o    (sram_fill),
        .sram_addr_o    (sram_addr),
        .sram_lanes_o   (sram_lanes),
        .sram_lane_o    (sram_lane),
        .sram_wdata_o   (sram_wdata),
        .sram_rdata_i   (sram_rdata)
    );

    gbl_sram_sp #(
        .Depth       (Rows),
        .Width       (ResultLanes * LaneWidth),
        .RequestEarly(Early),
        .Lanes       (ResultLanes)
    ) u_sram (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (sram_req),
        .we_i   (sram_we),
        .fill_i (sram_fill),
        .addr_i (sram_addr),
        .lanes_i(sram_lanes),
        .lane_i (sram_lane),
        .wdata_i(sram_wdata),
        .rdata_o(sram_rdata)
    );

    // Model of every word, by word address, kept from the granted requests
    lane_word_t model[Words];
    bit model_known[Words];

    function automatic lane_row_t model_row(int unsigned row);
      for (int lane = 0; lane < ResultLanes; lane++) begin
        model_row[lane*LaneWidth+:LaneWidth] = model[row*ResultLanes+lane];
      end
    endfunction

    function automatic bit row_known(int unsigned row);
      row_known = 1'b1;
      for (int lane = 0; lane < ResultLanes; lane++) row_known &= model_known[row*ResultLanes+lane];
    endfunction

    // Expected maintenance responses in order, and lookup words by clock
    int unsigned rsp_req_q[$];
    bit rsp_row_q[$];
    lane_word_t rsp_word_q[$];
    lane_row_t rsp_rowdata_q[$];
    longint unsigned lk_due_q[$];
    int unsigned lk_lane_q[$];
    lane_word_t lk_word_q[$];
    int unsigned count_word_write, count_row_write, count_fill;
    int unsigned count_word_read, count_row_read, count_lookup;

    gbl_mnt_req_t init_late;
    bit init_late_valid = 1'b0;
    bit lk_req_late = 1'b0;
    logic [AddrBits-1:0] lk_addr_late;

    // One access of the clock before the edge: the model changes with a
    // write, and a read takes its expected word from the model
    task automatic model_access(int unsigned requester, gbl_mnt_req_t access, lane_row_t data);
      int unsigned row;
      if (access.fill) begin
        for (int unsigned tile_row = access.addr; tile_row < Rows; tile_row += TileRowCount) begin
          for (int lane = 0; lane < ResultLanes; lane++) begin
            model[tile_row*ResultLanes+lane] = access.wdata[LaneWidth-1:0];
            model_known[tile_row*ResultLanes+lane] = 1'b1;
          end
        end
        count_fill++;
      end else if (access.lanes != '0) begin
        row = access.addr / ResultLanes;
        if (access.we) begin
          for (int lane = 0; lane < ResultLanes; lane++) begin
            if (access.lanes[lane]) begin
              model[row*ResultLanes+lane] = data[lane*LaneWidth+:LaneWidth];
              model_known[row*ResultLanes+lane] = 1'b1;
            end
          end
          count_row_write++;
        end else begin
          if (!row_known(row)) $fatal(1, "lanes %0d: read of row %0d before its write", inst, row);
          rsp_req_q.push_back(requester);
          rsp_row_q.push_back(1'b1);
          rsp_word_q.push_back(model[access.addr]);
          rsp_rowdata_q.push_back(model_row(row));
          count_row_read++;
        end
      end else if (access.we) begin
        model[access.addr] = access.wdata[LaneWidth-1:0];
        model_known[access.addr] = 1'b1;
        count_word_write++;
      end else begin
        if (!model_known[access.addr]) begin
          $fatal(1, "lanes %0d: read of word %0d before its write", inst, access.addr);
        end
        rsp_req_q.push_back(requester);
        rsp_row_q.push_back(1'b0);
        rsp_word_q.push_back(model[access.addr]);
        rsp_rowdata_q.push_back('0);
        count_word_read++;
      end
    endtask

    // Sampled at the edge, so every value is the one of the clock before it
    always @(posedge clk) begin
      if (!rst_n) begin
        init_late_valid = 1'b0;
        lk_req_late = 1'b0;
      end else if (lane_go) begin
        // Accesses of the clock before the edge
        if (init_late_valid) model_access(MntInit, init_late, '0);
        init_late_valid = 1'b0;
        for (int requester = 0; requester < MntReqs; requester++) begin
          if (!gnt[requester]) continue;
          // Initialization's grant on a table chosen early comes a clock before its access
          if (Early && requester == MntInit) begin
            init_late = req[requester];
            init_late_valid = 1'b1;
          end else begin
            model_access(requester, req[requester], row_wdata);
          end
        end
        if (Early ? lk_req_late : lk_req) begin
          int unsigned word;
          word = Early ? lk_addr_late : lk_addr;
          if (!model_known[word]) begin
            $fatal(1, "lanes %0d: lookup of word %0d before its write", inst, word);
          end
          lk_due_q.push_back(cycle + SramReadLatency);
          lk_lane_q.push_back(word % ResultLanes);
          lk_word_q.push_back(model[word]);
          count_lookup++;
        end
        lk_req_late = lk_req;
        lk_addr_late = lk_addr;

        // Responses of the clock before the edge
        for (int requester = 0; requester < MntReqs; requester++) begin
          if (!rsp[requester].rvalid) continue;
          if (rsp_req_q.size() == 0) begin
            $fatal(1, "lanes %0d: response %0d without a read", inst, requester);
          end
          if (rsp_req_q[0] != requester) begin
            $fatal(1, "lanes %0d: response for requester %0d, expected %0d", inst, requester,
                   rsp_req_q[0]);
          end
          if (rsp[requester].rdata != MntDataWidth'(rsp_word_q[0])) begin
            $fatal(1, "lanes %0d: requester %0d read %h, expected %h", inst, requester,
                   rsp[requester].rdata, rsp_word_q[0]);
          end
          if (rsp_row_q[0] && (row_rdata != rsp_rowdata_q[0])) begin
            $fatal(1, "lanes %0d: row read %h, expected %h", inst, row_rdata, rsp_rowdata_q[0]);
          end
          void'(rsp_req_q.pop_front());
          void'(rsp_row_q.pop_front());
          void'(rsp_word_q.pop_front());
          void'(rsp_rowdata_q.pop_front());
        end
        if (lk_due_q.size() != 0 && lk_due_q[0] == cycle) begin
          if (sram_rdata[lk_lane_q[0]*LaneWidth+:LaneWidth] != lk_word_q[0]) begin
            $fatal(1, "lanes %0d: lookup read %h in lane %0d, expected %h", inst,
                   sram_rdata[lk_lane_q[0]*LaneWidth+:LaneWidth], lk_lane_q[0], lk_word_q[0]);
          end
          void'(lk_due_q.pop_front());
          void'(lk_lane_q.pop_front());
          void'(lk_word_q.pop_front());
        end
      end
    end

    // Lookups of word addresses in the rows that the requesters work on
    int unsigned hot_rows[$];

    function automatic int unsigned hot_word();
      return hot_rows[$urandom_range(hot_rows.size() - 1, 0)] * ResultLanes +
          $urandom_range(ResultLanes - 1, 0);
    endfunction

    always @(posedge clk) begin
      if (lane_lookups && $urandom_range(99, 0) < 40) begin
        lk_req  <= 1'b1;
        lk_addr <= AddrBits'(hot_word());
      end else begin
        lk_req <= 1'b0;
      end
    end

    // One request, held unchanged until its grant
    task automatic request(int unsigned requester, gbl_mnt_req_t access, lane_row_t data);
      drive_req[requester] <= access;
      if (requester == MntEngine) row_wdata <= data;
      do @(posedge clk); while (!gnt[requester]);
      drive_req[requester] <= '0;
    endtask

    task automatic random_requests(int unsigned requester);
      for (int op = 0; op < lane_ops; op++) begin
        gbl_mnt_req_t access;
        lane_row_t data;
        int unsigned kind;
        repeat ($urandom_range(3, 0)) @(posedge clk);
        access = '0;
        access.valid = 1'b1;
        access.addr = MntAddrWidth'(hot_word());
        data = '0;
        // The engine makes row and word accesses, raw access word reads and
        // writes, the scrubber word reads
        kind = (requester == MntScrub) ? 0 : $urandom_range((requester == MntEngine) ? 3 : 1, 0);
        case (kind)
          1: begin
            access.we = 1'b1;
            access.wdata = MntDataWidth'(random_word());
          end
          2: begin
            access.addr  = access.addr - access.addr % ResultLanes;
            access.lanes = '1;
          end
          3: begin
            access.addr = access.addr - access.addr % ResultLanes;
            access.we = 1'b1;
            // A few rows whole, the others with a random mask
            access.lanes = ($urandom_range(3, 0) == 0) ? '1 : ResultLanes'($urandom);
            if (access.lanes == '0) access.lanes = 1;
            for (int lane = 0; lane < ResultLanes; lane++) begin
              data[lane*LaneWidth+:LaneWidth] = random_word();
            end
          end
          default: ;
        endcase
        request(requester, access, data);
      end
    endtask

    task automatic run_lanes();
      gbl_mnt_req_t access;
      // Rows at the ends of every tile row and a few anywhere
      hot_rows = {};
      for (int tile_row = 0; tile_row < Rows; tile_row += TileRowCount) begin
        hot_rows.push_back(tile_row);
        hot_rows.push_back(tile_row + 1);
        if (tile_row + TileRowCount - 1 < Rows) hot_rows.push_back(tile_row + TileRowCount - 1);
      end
      hot_rows.push_back(Rows - 1);
      repeat (6) hot_rows.push_back($urandom_range(Rows - 1, 0));

      // Fills of every row of the first tile, each with its own word
      for (int row = 0; row < FillRows; row++) begin
        access = '0;
        access.valid = 1'b1;
        access.we = 1'b1;
        access.fill = 1'b1;
        access.addr = MntAddrWidth'(row);
        access.wdata = MntDataWidth'(random_word());
        request(MntInit, access, '0);
      end
      // Initialization's word writes while it has the port alone
      repeat (50) begin
        access = '0;
        access.valid = 1'b1;
        access.we = 1'b1;
        access.addr = MntAddrWidth'(hot_word());
        access.wdata = MntDataWidth'(random_word());
        request(MntInit, access, '0);
      end
      repeat (4) @(posedge clk);

      // The three shared requesters at once beside lookups
      lane_lookups = 1'b1;
      fork
        random_requests(MntEngine);
        random_requests(MntRaw);
        random_requests(MntScrub);
      join
      lane_lookups = 1'b0;
      repeat (8) @(posedge clk);
      if (rsp_req_q.size() != 0 || lk_due_q.size() != 0) begin
        $fatal(1, "lanes %0d: %0d reads and %0d lookups not answered", inst, rsp_req_q.size(),
               lk_due_q.size());
      end

      // The whole array against the model
      for (int row = 0; row < Rows; row++) begin
        if (g_lane_table[inst].u_sram.g_flop.mem[row] != model_row(row)) begin
          $fatal(1, "lanes %0d: row %0d holds %h, expected %h", inst, row,
                 g_lane_table[inst].u_sram.g_flop.mem[row],
                 model_row(row));
        end
      end
      $display("lanes %0d: %0d rows, %0d fills, %0d word and %0d row writes", inst, Rows,
               count_fill, count_word_write, count_row_write);
      $display("lanes %0d: %0d word and %0d row reads, %0d lookups, every row as the model",
               inst, count_word_read, count_row_read, count_lookup);
    endtask

    initial begin
      wait (lane_go);
      run_lanes();
      lane_done[inst] = 1'b1;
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

  // Word and row accesses of every requester on tables of lanes, against a
  // model of the words
  task automatic test_lanes();
    lane_go = 1'b1;
    wait (lane_done == '1);
  endtask

  `GBL_TB_TEST(all)
  `GBL_TB_TEST(lanes)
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
