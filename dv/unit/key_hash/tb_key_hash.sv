// Unit testbench of gbl_key_hash against the vectors of crc_vectors.py
module tb_key_hash;
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

  localparam int unsigned SeedWidth = $bits(gbl_seed_t);
  localparam int unsigned SeedWordWidth = SeedWidth + 1;
  localparam int unsigned MntPort = MntEngine;
  localparam int unsigned ClockHalf = 5;
  localparam int unsigned SlotCount = 16;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned DrainCycles = 3 * HashLatency;
  localparam longint unsigned WatchdogCycles = 200_000;

  // Clocks from a key to its hash, and the window of its parity report, which may
  // come from clock 3, when the seed word is back, up to the hash
  localparam longint unsigned HashClocks = 64'(HashLatency);
  localparam longint unsigned PerrEarliest = 2;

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

  typedef logic [SeedWordWidth-1:0] seed_word_t;

  typedef struct {
    gbl_key_t  key;
    gbl_hash_t hash;
  } vector_t;

  typedef struct {
    longint unsigned due;
    logic            check_hash;
    logic            perr;
    gbl_hash_t       hash;
    logic [15:0]     key_id;
  } hash_expect_t;

  typedef struct {
    longint unsigned     sent;
    logic [VrfWidth-1:0] vrf;
  } perr_expect_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                       clk;
  logic                       rst_n;
  bit                         in_reset = 1'b1;
  bit                         reset_applied;
  logic                       lk_valid;
  gbl_key_t                   lk_key;
  gbl_mnt_req_t [MntReqs-1:0] mnt_req;
  logic         [MntReqs-1:0] mnt_gnt;
  gbl_mnt_rsp_t [MntReqs-1:0] mnt_rsp;
  gbl_perr_t                  perr;
  logic                       hash_valid;
  gbl_hash_t                  hash;
  logic                       hash_perr;

  gbl_key_hash u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lk_valid_i    (lk_valid),
      .lk_key_i      (lk_key),
      .seed_mnt_req_i(mnt_req),
      .seed_mnt_gnt_o(mnt_gnt),
      .seed_mnt_rsp_o(mnt_rsp),
      .perr_o        (perr),
      .hash_valid_o  (hash_valid),
      .hash_o        (hash),
      .hash_perr_o   (hash_perr)
  );

  // ---------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // ---------------------------------------------------------------------------

  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle == WatchdogCycles);
    $fatal(1, "watchdog: test still running after %0d cycles", WatchdogCycles);
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  hash_expect_t hash_queue      [       $];
  perr_expect_t perr_queue      [       $];
  vector_t      vectors         [       $];
  seed_word_t   seed_rows       [VrfCount];
  bit           seed_bad        [VrfCount];
  bit           seed_loaded     [VrfCount];
  int unsigned  keys_sent;
  int unsigned  hashes_checked;
  int unsigned  hashes_compared;
  int unsigned  perrs_seen;
  int unsigned  perrs_expected;
  int unsigned  mnt_reads;
  bit           mnt_busy;

  initial begin
    keys_sent       = 0;
    hashes_checked  = 0;
    hashes_compared = 0;
    perrs_seen      = 0;
    perrs_expected  = 0;
    mnt_reads       = 0;
  end

  // Outputs are registered, so they are sampled on the falling edge
  // in_reset follows rst_n, so the reset net itself is only read by the device
  always @(negedge clk) begin
    if (in_reset) begin
      if (reset_applied && (hash_valid || perr.valid)) begin
        $fatal(1, "cycle %0d: output valid during reset", cycle);
      end
    end else begin
      check_hash_output();
      check_perr_output();
    end
  end

  task automatic check_hash_output();
    hash_expect_t expected;
    if (hash_valid) begin
      if (hash_queue.size() == 0) begin
        $fatal(1, "cycle %0d: hash_valid_o with no lookup outstanding", cycle);
      end
      expected = hash_queue.pop_front();
      if (expected.due != cycle) begin
        $fatal(1, "cycle %0d: hash of key %0d due at cycle %0d", cycle, expected.key_id,
               expected.due);
      end
      if (hash_perr !== expected.perr) begin
        $fatal(1, "cycle %0d: key %0d hash_perr_o %b, expected %b", cycle, expected.key_id,
               hash_perr, expected.perr);
      end
      if (expected.check_hash) begin
        if (hash !== expected.hash) begin
          $fatal(1, "cycle %0d: key %0d crc32 %08h crc16 %04h, expected %08h %04h", cycle,
                 expected.key_id, hash.crc32, hash.crc16, expected.hash.crc32, expected.hash.crc16);
        end
        hashes_compared++;
      end
      hashes_checked++;
    end else if (hash_queue.size() != 0 && hash_queue[0].due <= cycle) begin
      $fatal(1, "cycle %0d: hash of key %0d missing, due at cycle %0d", cycle,
             hash_queue[0].key_id, hash_queue[0].due);
    end
  endtask

  task automatic check_perr_output();
    perr_expect_t expected;
    if (perr.valid) begin
      if (perr_queue.size() == 0) begin
        $fatal(1, "cycle %0d: perr_o with no bad seed read outstanding", cycle);
      end
      expected = perr_queue.pop_front();
      if (cycle < expected.sent + PerrEarliest || cycle > expected.sent + HashClocks) begin
        $fatal(1, "cycle %0d: perr_o for a key sent at cycle %0d", cycle, expected.sent);
      end
      if (perr.table_id !== TblSeed || perr.addr !== MntAddrWidth'(expected.vrf)) begin
        $fatal(1, "cycle %0d: perr_o table %0d row %0d, expected table %0d row %0d", cycle,
               perr.table_id, perr.addr, TblSeed, expected.vrf);
      end
      perrs_seen++;
    end else if (perr_queue.size() != 0 && cycle > perr_queue[0].sent + HashClocks) begin
      $fatal(1, "cycle %0d: perr_o missing for the key sent at cycle %0d", cycle,
             perr_queue[0].sent);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  function automatic seed_word_t seed_word(input gbl_seed_t seed);
    return {^seed, seed};
  endfunction

  // Drives one key in the next clock; the hash is checked only for a good seed row
  task automatic send_key(input gbl_key_t key, input gbl_hash_t expected_hash);
    hash_expect_t expected;
    logic         in_table;
    logic         bad_row;
    @(negedge clk);
    lk_valid            = 1'b1;
    lk_key              = key;
    in_table            = 32'(key.vrf) < VrfCount;
    bad_row             = in_table && seed_bad[32'(key.vrf)];
    expected.due        = cycle + HashClocks;
    expected.check_hash = in_table && !bad_row;
    expected.perr       = bad_row;
    expected.hash       = expected_hash;
    expected.key_id     = key.key_id;
    hash_queue.push_back(expected);
    if (bad_row) begin
      perr_queue.push_back('{sent: cycle, vrf: key.vrf});
      perrs_expected++;
    end
    keys_sent++;
  endtask

  task automatic idle_clock();
    @(negedge clk);
    lk_valid = 1'b0;
    lk_key   = '0;
  endtask

  // One maintenance access, returning the read word two clocks after the grant
  task automatic mnt_access(input logic write, input int unsigned row, input seed_word_t wdata,
                            output seed_word_t rdata);
    if (row >= VrfCount) begin
      $fatal(1, "seed row %0d is outside the table", row);
    end
    @(negedge clk);
    mnt_req[MntPort].valid = 1'b1;
    mnt_req[MntPort].we    = write;
    mnt_req[MntPort].addr  = MntAddrWidth'(row);
    mnt_req[MntPort].wdata = MntDataWidth'(wdata);
    #1;
    while (!mnt_gnt[MntPort]) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    mnt_req[MntPort] = '0;
    rdata = '0;
    if (!write) begin
      @(negedge clk);
      if (!mnt_rsp[MntPort].rvalid) begin
        $fatal(1, "cycle %0d: no read response two clocks after the grant", cycle);
      end
      rdata = mnt_rsp[MntPort].rdata[SeedWordWidth-1:0];
      mnt_reads++;
    end
  endtask

  task automatic write_row(input int unsigned row, input seed_word_t word);
    seed_word_t unused_rdata;
    mnt_access(1'b1, row, word, unused_rdata);
    seed_rows[row] = word;
    seed_bad[row]  = ^word;
  endtask

  task automatic check_row(input int unsigned row);
    seed_word_t rdata;
    mnt_access(1'b0, row, '0, rdata);
    if (rdata !== seed_rows[row]) begin
      $fatal(1, "seed row %0d read %h, expected %h", row, rdata, seed_rows[row]);
    end
  endtask

  // The reset net is raised first so that its fall is an edge even when the
  // simulator starts it at a random 0
  task automatic reset_dut();
    rst_n = 1'b1;
    #1;
    rst_n    = 1'b0;
    reset_applied = 1'b1;
    in_reset = 1'b1;
    lk_valid = 1'b0;
    lk_key   = '0;
    mnt_req  = '0;
    repeat (ResetCycles) @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Vectors file
  // ---------------------------------------------------------------------------

  task automatic load_vectors();
    string                       path;
    string                       tag;
    int                          fd;
    int                          fields;
    logic        [ VrfWidth-1:0] vrf;
    logic                        flag;
    logic        [         15:0] crc16_value;
    logic        [         31:0] crc32_value;
    logic        [AddrWidth-1:0] src_addr;
    logic        [AddrWidth-1:0] dst_addr;
    logic        [          7:0] protocol;
    logic        [         15:0] src_port;
    logic        [         15:0] dst_port;
    logic        [         19:0] flow_label;
    gbl_seed_t                   seed;
    vector_t                     vector;
    int unsigned                 rows;

    if (!$value$plusargs("VECTORS=%s", path)) begin
      $fatal(1, "+VECTORS=<file> is required");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    rows = 0;
    while ($fscanf(
        fd, "%s", tag
    ) == 1) begin
      if (tag == "seed") begin
        // Scan into plain variables, struct fields are not accepted as targets
        fields = $fscanf(fd, "%h %h %h %h", vrf, flag, crc16_value, crc32_value);
        if (fields != 4 || 32'(vrf) >= VrfCount) begin
          $fatal(1, "%s: bad seed line for VRF %0d (build has %0d VRFs)", path, vrf, VrfCount);
        end
        seed.symmetric = flag;
        seed.crc16_seed = crc16_value;
        seed.crc32_seed = crc32_value;
        seed_rows[32'(vrf)] = seed_word(seed);
        seed_loaded[32'(vrf)] = 1'b1;
        rows++;
      end else if (tag == "key") begin
        fields = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h",
            vrf,
            flag,
            src_addr,
            dst_addr,
            protocol,
            src_port,
            dst_port,
            flow_label,
            crc32_value,
            crc16_value
        );
        if (fields != 10 || 32'(vrf) >= VrfCount) begin
          $fatal(1, "%s: bad key line %0d", path, vectors.size());
        end
        vector.key              = '0;
        vector.key.vrf          = vrf;
        vector.key.family       = flag;
        vector.key.src_addr     = src_addr;
        vector.key.dst_addr     = dst_addr;
        vector.key.protocol     = protocol;
        vector.key.src_port     = src_port;
        vector.key.dst_port     = dst_port;
        vector.key.flow_label   = flow_label;
        vector.hash.crc32       = crc32_value;
        vector.hash.crc16       = crc16_value;
        vector.key.key_id       = 16'(vectors.size());
        vector.key.ingress_port = PortIdWidth'($urandom);
        vectors.push_back(vector);
      end else begin
        $fatal(1, "%s: unknown line tag '%s'", path, tag);
      end
    end
    $fclose(fd);
    if (rows == 0 || vectors.size() == 0) begin
      $fatal(1, "%s: no seed rows or no keys", path);
    end
    $display("loaded %0d seed rows and %0d keys from %s", rows, vectors.size(), path);
  endtask

  // Every row written through the maintenance port; rows the file lacks get a zero seed
  task automatic write_all_seeds();
    for (int unsigned row = 0; row < VrfCount; row++) begin
      if (!seed_loaded[row]) begin
        seed_rows[row] = '0;
      end
      write_row(row, seed_rows[row]);
    end
  endtask

  task automatic drain();
    idle_clock();
    repeat (DrainCycles) @(negedge clk);
    if (hash_queue.size() != 0 || perr_queue.size() != 0) begin
      $fatal(1, "%0d hashes and %0d parity reports still outstanding", hash_queue.size(),
             perr_queue.size());
    end
  endtask

  task automatic finish_test(input string name);
    drain();
    if (hashes_checked != keys_sent) begin
      $fatal(1, "%0d keys sent but %0d hashes seen", keys_sent, hashes_checked);
    end
    if (perrs_seen != perrs_expected) begin
      $fatal(1, "%0d parity reports expected but %0d seen", perrs_expected, perrs_seen);
    end
    $display("%s: %0d keys, %0d hashes compared, %0d parity reports, %0d maintenance reads", name,
             keys_sent, hashes_compared, perrs_seen, mnt_reads);
    $display("TEST PASSED");
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Every vector back to back
  task automatic test_vectors();
    foreach (vectors[index]) begin
      send_key(vectors[index].key, vectors[index].hash);
    end
  endtask

  // Idle slots, as the admission leaves them, used by maintenance reads and rewrites
  task automatic test_gaps();
    int unsigned slot;
    slot     = 0;
    mnt_busy = 1'b1;
    fork
      begin
        foreach (vectors[index]) begin
          while (slot == SlotCount - 1 || $urandom_range(
              4
          ) == 0) begin
            idle_clock();
            slot = (slot + 1) % SlotCount;
          end
          send_key(vectors[index].key, vectors[index].hash);
          slot = (slot + 1) % SlotCount;
        end
        idle_clock();
        mnt_busy = 1'b0;
      end
      begin
        while (mnt_busy) begin
          int unsigned row;
          row = $urandom_range(VrfCount - 1);
          if ($urandom_range(1) == 0) begin
            check_row(row);
          end else begin
            write_row(row, seed_rows[row]);
          end
        end
      end
    join
    if (mnt_reads == 0) begin
      $fatal(1, "no maintenance read was granted during traffic");
    end
  endtask

  // Corrupt seed rows: their lookups report parity, and the others hash as usual
  task automatic test_seed_parity();
    int unsigned busy_row;
    int unsigned top_row;
    gbl_key_t    top_key;
    seed_word_t  busy_word;
    seed_word_t  top_word;
    busy_row  = 32'(vectors[0].key.vrf);
    top_row   = VrfCount - 1;
    busy_word = seed_rows[busy_row];
    top_word  = seed_rows[top_row];
    write_row(busy_row, busy_word ^ (SeedWordWidth'(1) << $urandom_range(SeedWordWidth - 1)));
    write_row(top_row, top_word ^ (SeedWordWidth'(1) << SeedWidth));
    check_row(busy_row);
    foreach (vectors[index]) begin
      send_key(vectors[index].key, vectors[index].hash);
      if (index % 7 == 0) begin
        top_key        = vectors[index].key;
        top_key.vrf    = VrfWidth'(top_row);
        top_key.key_id = ~top_key.key_id;
        send_key(top_key, '0);
      end
    end
    drain();
    if (perrs_seen == 0 || perrs_seen != perrs_expected) begin
      $fatal(1, "%0d parity reports expected but %0d seen", perrs_expected, perrs_seen);
    end

    // Repaired rows hash again without a report
    write_row(busy_row, busy_word);
    write_row(top_row, top_word);
    test_vectors();
  endtask

  // VRFs above the table read nothing, so a maintenance request in that clock wins
  task automatic test_bad_vrf();
    gbl_key_t key;
    seed_word_t rdata;
    int unsigned bad_keys;
    if (VrfCount >= (1 << VrfWidth)) begin
      $fatal(1, "every VRF has a seed row in this build, so no key can be out of range");
    end

    // Leave a bad word on the table's read port before the first bad-VRF key
    write_row(0, seed_rows[0] ^ (SeedWordWidth'(1) << SeedWidth));
    check_row(0);
    @(negedge clk);
    key      = vectors[0].key;
    key.vrf  = VrfWidth'(VrfCount + $urandom_range((1 << VrfWidth) - VrfCount - 1));
    lk_valid = 1'b1;
    lk_key   = key;
    hash_queue.push_back('{due: cycle + HashClocks, check_hash: 1'b0, perr: 1'b0, hash: '0,
                         key_id: key.key_id});
    keys_sent++;
    mnt_req[MntPort].valid = 1'b1;
    mnt_req[MntPort].we    = 1'b0;
    mnt_req[MntPort].addr  = '0;
    #1;
    if (!mnt_gnt[MntPort]) begin
      $fatal(1, "cycle %0d: a bad-VRF key took the seed table's port", cycle);
    end
    @(negedge clk);
    mnt_req[MntPort] = '0;
    lk_valid         = 1'b0;
    @(negedge clk);
    rdata = mnt_rsp[MntPort].rdata[SeedWordWidth-1:0];
    if (!mnt_rsp[MntPort].rvalid || rdata !== seed_rows[0]) begin
      $fatal(1, "maintenance read beside a bad-VRF key returned %h", rdata);
    end

    // Bad VRFs mixed with good keys at full rate, row 0 still bad
    bad_keys = 0;
    foreach (vectors[index]) begin
      if ($urandom_range(2) == 0) begin
        key        = vectors[index].key;
        key.vrf    = VrfWidth'(VrfCount + $urandom_range((1 << VrfWidth) - VrfCount - 1));
        key.key_id = ~key.key_id;
        send_key(key, '0);
        bad_keys++;
      end
      send_key(vectors[index].key, vectors[index].hash);
    end
    if (bad_keys == 0) begin
      $fatal(1, "no bad-VRF key was sent");
    end
  endtask

  // Reset in mid-traffic drops every lookup in flight; a key in the first clock after counts
  task automatic test_reset();
    int unsigned stop;
    stop = 100 + $urandom_range(200);
    for (int unsigned index = 0; index < stop; index++) begin
      send_key(vectors[index].key, vectors[index].hash);
    end
    #(ClockHalf / 2);
    rst_n    = 1'b0;
    in_reset = 1'b1;
    lk_valid = 1'b0;
    hash_queue.delete();
    perr_queue.delete();
    keys_sent       = 0;
    hashes_checked  = 0;
    hashes_compared = 0;
    repeat (ResetCycles) @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    lk_valid = 1'b1;
    for (int unsigned index = stop; index < vectors.size(); index++) begin
      // The first key is driven at the same falling edge as the reset release
      if (index == stop) begin
        lk_key = vectors[index].key;
        hash_queue.push_back('{due: cycle + HashClocks, check_hash: 1'b1, perr: 1'b0,
                             hash: vectors[index].hash, key_id: vectors[index].key.key_id});
        keys_sent++;
      end else begin
        send_key(vectors[index].key, vectors[index].hash);
      end
    end
  endtask

  `GBL_TB_TEST(vectors)
  `GBL_TB_TEST(gaps)
  `GBL_TB_TEST(seed_parity)
  `GBL_TB_TEST(bad_vrf)
  `GBL_TB_TEST(reset)
`ifdef GBL_TB_ONLY
  `include "tb_only.svh"
`endif

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $fatal(1, "+TEST=<name> is required");
    end
    foreach (seed_rows[row]) begin
      seed_rows[row]   = '0;
      seed_bad[row]    = 1'b0;
      seed_loaded[row] = 1'b0;
    end
    mnt_busy = 1'b0;
    load_vectors();
    reset_dut();
    write_all_seeds();
    test_go = 1'b1;
    #1;
    if (!test_claimed) $fatal(1, "unknown test '%s'", test_name);
    wait (test_done);
    finish_test(test_name);
  end

endmodule
