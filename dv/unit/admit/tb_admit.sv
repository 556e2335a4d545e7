// Unit testbench for gbl_admit, tests selected by +TEST=<name>
module tb_admit;
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

  localparam int unsigned Latency = ClkFifoWrite + 1;
  localparam int unsigned SlotReserved = 15;
  localparam int unsigned FailoverLimit = 16;
  localparam int unsigned HotPorts = (PortCount < 8) ? PortCount : 8;
  localparam int unsigned KeyIdCount = 2 ** KeyIdWidth;
  localparam int unsigned PortSelWidth = (PortCount > 1) ? $clog2(PortCount) : 1;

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

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                  clk;
  logic                                  rst_n;
  logic                                  init_done;
  logic                                  key_valid;
  logic                                  key_ready;
  gbl_key_t                              key_data;
  logic                                  lk_valid;
  gbl_key_t                              lk_key;
  logic                                  fifo_valid;
  gbl_fifo_entry_t                       fifo_entry;
  logic            [      PortCount-1:0] port_live;
  logic                                  res_valid;
  logic                                  res_ready;
  gbl_result_t                           res_data;
  logic            [DrainCountWidth-1:0] admit_count;
  logic            [DrainCountWidth-1:0] retire_count;

  gbl_admit u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .init_done_i   (init_done),
      .key_valid_i   (key_valid),
      .key_ready_o   (key_ready),
      .key_data_i    (key_data),
      .lk_valid_o    (lk_valid),
      .lk_key_o      (lk_key),
      .fifo_valid_i  (fifo_valid),
      .fifo_entry_i  (fifo_entry),
      .port_live_i   (port_live),
      .res_valid_o   (res_valid),
      .res_ready_i   (res_ready),
      .res_data_o    (res_data),
      .admit_count_o (admit_count),
      .retire_count_o(retire_count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus knobs, set by the tests
  // ---------------------------------------------------------------------------

  int unsigned key_percent = 0;
  int unsigned ready_percent = 100;
  int unsigned stall_permille = 0;  // chance per clock that a stall burst starts
  int unsigned stall_length = 0;
  int unsigned live_flip_permille = 0;
  int unsigned direct_percent = 10;
  int unsigned backup_percent = 60;
  int unsigned special_percent = 20;
  int unsigned odd_port_percent = 10;
  bit          valid_in_reset = 1'b0;
  int unsigned watchdog_limit = 200_000;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [PortIdWidth-1:0] random_port();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < odd_port_percent && PortCount < 2 ** PortIdWidth) begin
      return PortIdWidth'($urandom_range(2 ** PortIdWidth - 1, PortCount));
    end
    if (pick < 2 * odd_port_percent) begin
      return PortIdWidth'($urandom_range(PortCount - 1, 0));
    end
    return PortIdWidth'($urandom_range(HotPorts - 1, 0));
  endfunction

  function automatic gbl_nexthop_t random_hop();
    gbl_nexthop_t hop;
    hop.port        = random_port();
    hop.rewrite_ptr = RewriteWidth'($urandom);
    hop.mtu_class   = MtuClassWidth'($urandom);
    return hop;
  endfunction

  function automatic gbl_fifo_entry_t random_entry(logic [KeyIdWidth-1:0] key_id);
    gbl_fifo_entry_t entry;
    entry.key_id       = key_id;
    entry.code         = CodeWidth'($urandom);
    entry.match_src    = gbl_match_src_e'(2'($urandom_range(3, 0)));
    entry.match_len    = LenWidth'($urandom_range(128, 0));
    entry.direct       = 1'b0;
    entry.backup_valid = 1'b0;
    entry.nh_primary   = NexthopIdWidth'($urandom);
    entry.nh_backup    = NexthopIdWidth'($urandom);
    entry.hop_primary  = random_hop();
    entry.hop_backup   = random_hop();
    if (chance(special_percent)) begin
      entry.action       = chance(50) ? ActDrop : ActTrap;
      entry.reason       = gbl_reason_e'(4'($urandom_range(7, 1)));
      // Leftover next-hop fields must not reach the result
      entry.direct       = 1'(chance(50));
      entry.backup_valid = 1'(chance(50));
    end else begin
      entry.action = ActForward;
      entry.reason = RsnNone;
      if (chance(direct_percent)) begin
        entry.direct = 1'b1;
      end else begin
        entry.backup_valid = 1'(chance(backup_percent));
      end
    end
    return entry;
  endfunction

  function automatic gbl_key_t random_key(logic [KeyIdWidth-1:0] key_id);
    gbl_key_t key;
    key              = '0;
    key.key_id       = key_id;
    key.vrf          = VrfWidth'($urandom);
    key.family       = 1'($urandom);
    key.src_addr     = {$urandom, $urandom, $urandom, $urandom};
    key.dst_addr     = {$urandom, $urandom, $urandom, $urandom};
    key.protocol     = 8'($urandom);
    key.src_port     = 16'($urandom);
    key.dst_port     = 16'($urandom);
    key.flow_label   = 20'($urandom);
    key.ingress_port = PortIdWidth'($urandom);
    return key;
  endfunction

  // Reference for the liveness choice, written from the rules
  function automatic bit port_up(logic [PortIdWidth-1:0] port, logic [PortCount-1:0] live);
    if (int'(port) >= PortCount) return 1'b0;
    return live[PortSelWidth'(port)];
  endfunction

  function automatic gbl_result_t expected_result(gbl_fifo_entry_t entry,
                                                  logic [PortCount-1:0] live);
    gbl_result_t result;
    result           = '0;
    result.key_id    = entry.key_id;
    result.code      = entry.code;
    result.match_src = entry.match_src;
    result.match_len = entry.match_len;
    result.action    = entry.action;
    result.reason    = entry.reason;
    if (entry.action != ActForward) return result;
    result.reason = RsnNone;
    if (entry.direct || port_up(entry.hop_primary.port, live)) begin
      result.nexthop = entry.nh_primary;
      result.hop     = entry.hop_primary;
    end else if (entry.backup_valid && port_up(entry.hop_backup.port, live)) begin
      result.backup  = 1'b1;
      result.nexthop = entry.nh_backup;
      result.hop     = entry.hop_backup;
    end else begin
      result.action = ActTrap;
      result.reason = RsnNoMember;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Key source and fixed-latency pipeline model
  // ---------------------------------------------------------------------------

  longint unsigned                    cycle;
  logic            [  KeyIdWidth-1:0] next_key_id;
  gbl_fifo_entry_t                    key_entry;
  gbl_fifo_entry_t                    entry_of_key       [  KeyIdCount];
  longint unsigned                    accept_cycle_of_key[  KeyIdCount];
  logic            [ClkFifoWrite-1:0] pipe_valid;
  gbl_fifo_entry_t                    pipe_entry         [ClkFifoWrite];
  logic                               key_accept;

  assign key_accept = key_valid && key_ready;
  assign fifo_valid = pipe_valid[ClkFifoWrite-1];
  assign fifo_entry = pipe_entry[ClkFifoWrite-1];

  always @(posedge clk) cycle <= cycle + 1;

  // A key stays offered until it is accepted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (!valid_in_reset) key_valid <= 1'b0;
      else key_valid <= chance(key_percent);
    end else begin
      if (key_accept) begin
        next_key_id <= next_key_id + 1'b1;
        key_data    <= random_key(next_key_id + 1'b1);
        key_entry   <= random_entry(next_key_id + 1'b1);
      end
      if (key_accept || !key_valid) begin
        key_valid <= chance(key_percent);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid[0] <= key_accept;
      pipe_entry[0] <= key_entry;
      for (int stage = 1; stage < ClkFifoWrite; stage++) begin
        pipe_valid[stage] <= pipe_valid[stage-1];
        pipe_entry[stage] <= pipe_entry[stage-1];
      end
      if (key_accept) begin
        entry_of_key[key_data.key_id]        <= key_entry;
        accept_cycle_of_key[key_data.key_id] <= cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Consumer and liveness drivers
  // ---------------------------------------------------------------------------

  int unsigned stall_left;

  always @(posedge clk) begin
    if (stall_left != 0) begin
      stall_left <= stall_left - 1;
      res_ready  <= 1'b0;
    end else if (stall_permille != 0 && $urandom_range(999, 0) < stall_permille) begin
      stall_left <= $urandom_range(stall_length, 1);
      res_ready  <= 1'b0;
    end else begin
      res_ready <= chance(ready_percent);
    end
  end

  always @(posedge clk) begin
    logic [PortSelWidth-1:0] port;
    if (live_flip_permille != 0 && $urandom_range(999, 0) < live_flip_permille) begin
      port = PortSelWidth'($urandom_range(HotPorts - 1, 0));
      port_live[port] <= !port_live[port];
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model and checks
  // ---------------------------------------------------------------------------

  int unsigned                           ref_slot;
  int unsigned                           ref_credits;
  gbl_fifo_entry_t                       ref_queue          [        $];
  bit                                    ref_out_valid;
  gbl_result_t                           ref_out;
  logic            [     KeyIdWidth-1:0] order_queue        [        $];
  bit                                    prev_accept;
  gbl_key_t                              prev_key;
  bit                                    prev_hold;
  gbl_result_t                           prev_data;
  longint                                down_since         [PortCount];
  bit                                    first_after_init;
  bit                                    stale_counted;
  logic            [DrainCountWidth-1:0] ref_admit_count;
  logic            [DrainCountWidth-1:0] ref_retire_count;

  // Results and statistics
  longint unsigned                       accepted_total;
  longint unsigned                       results_total;
  longint unsigned                       retired_total;
  int unsigned                           max_outstanding;
  int unsigned                           min_latency;
  int unsigned                           max_latency;
  int unsigned                           count_primary;
  int unsigned                           count_backup;
  int unsigned                           count_no_member;
  int unsigned                           count_direct_down;
  int unsigned                           count_special;
  int unsigned                           count_odd_port;
  int unsigned                           count_held_stale;
  int unsigned                           count_stall_clocks;
  int                                    worst_failover_lag;
  int unsigned                           resets_seen;
  int unsigned                           count_first_cycle;

  task automatic clear_reference();
    ref_slot    = 0;
    ref_credits = ResultFifoDepth;
    ref_queue.delete();
    order_queue.delete();
    ref_out_valid    = 1'b0;
    prev_accept      = 1'b0;
    prev_hold        = 1'b0;
    first_after_init = 1'b1;
    ref_admit_count  = '0;
    ref_retire_count = '0;
    accepted_total   = 0;
    results_total    = 0;
    retired_total    = 0;
  endtask

  task automatic clear_statistics();
    max_outstanding    = 0;
    min_latency        = '1;
    max_latency        = 0;
    count_primary      = 0;
    count_backup       = 0;
    count_no_member    = 0;
    count_direct_down  = 0;
    count_special      = 0;
    count_odd_port     = 0;
    count_held_stale   = 0;
    count_stall_clocks = 0;
    worst_failover_lag = -1;
  endtask

  initial begin
    clear_reference();
    clear_statistics();
    resets_seen       = 0;
    count_first_cycle = 0;
    for (int port = 0; port < PortCount; port++) down_since[port] = -1;
  end

  // Asynchronous reset must clear every valid and ready at once
  always @(negedge clk) begin
    if (!rst_n && (key_ready || res_valid || lk_valid)) begin
      $fatal(1, "valid or ready high during reset at cycle %0d", cycle);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reference();
      if (key_ready || res_valid || lk_valid) begin
        $fatal(1, "valid or ready high during reset at cycle %0d", cycle);
      end
    end else begin
      check_cycle();
    end
  end

  task automatic check_cycle();
    bit              exp_ready;
    bit              res_fire;
    bit              first_offer;
    int unsigned     outstanding;
    gbl_fifo_entry_t entry;

    track_liveness();

    // Admission rule
    exp_ready = init_done && (ref_slot != SlotReserved) && (ref_credits != 0);
    if (key_ready !== exp_ready) begin
      $fatal(1, "key_ready %0b, expected %0b (slot %0d, credits %0d) at cycle %0d", key_ready,
             exp_ready, ref_slot, ref_credits, cycle);
    end
    if (init_done && first_after_init) begin
      if (key_valid && ref_slot != SlotReserved) begin
        if (!key_accept) $fatal(1, "key refused in the first cycle after reset and init_done");
        count_first_cycle++;
      end
      first_after_init = 1'b0;
    end

    // Key register towards the pipeline
    if (lk_valid !== prev_accept || (lk_valid && lk_key !== prev_key)) begin
      $fatal(1, "lk_valid/lk_key wrong at cycle %0d", cycle);
    end
    prev_accept = key_accept;
    prev_key    = key_data;

    // Output against the cycle model
    if (res_valid !== ref_out_valid) begin
      $fatal(1, "res_valid %0b, expected %0b at cycle %0d", res_valid, ref_out_valid, cycle);
    end
    if (res_valid && res_data !== ref_out) begin
      $fatal(1, "result mismatch at cycle %0d\n  got      %p\n  expected %p", cycle, res_data,
             ref_out);
    end
    if (prev_hold && (!res_valid || res_data !== prev_data)) begin
      $fatal(1, "held result changed at cycle %0d", cycle);
    end
    first_offer = res_valid && !prev_hold;
    res_fire    = res_valid && res_ready;

    if (first_offer) begin
      entry         = entry_of_key[res_data.key_id];
      stale_counted = 1'b0;
      check_first_offer(entry);
    end

    // Held results whose port fell while they waited
    if (res_valid && !res_ready) begin
      count_stall_clocks++;
      entry = entry_of_key[res_data.key_id];
      if (res_data.action == ActForward && !entry.direct && !stale_counted && !port_up(
              res_data.hop.port, port_live
          )) begin
        count_held_stale++;
        stale_counted = 1'b1;
      end
    end

    // Order, loss and duplication
    if (res_fire) begin
      if (order_queue.size() == 0) begin
        $fatal(1, "result %0d with no key outstanding at cycle %0d", res_data.key_id, cycle);
      end
      if (order_queue[0] !== res_data.key_id) begin
        $fatal(1, "result key %0d, expected %0d at cycle %0d", res_data.key_id, order_queue[0],
               cycle);
      end
      void'(order_queue.pop_front());
      results_total++;
    end
    if (key_accept) begin
      order_queue.push_back(key_data.key_id);
      accepted_total++;
    end
    if (fifo_valid) retired_total++;

    // Credits
    if (key_accept) ref_credits--;
    if (res_fire) ref_credits++;
    outstanding = order_queue.size();
    if (outstanding > max_outstanding) max_outstanding = outstanding;

    // Next cycle of the model: arrival, then load of a free output register
    if (fifo_valid) ref_queue.push_back(fifo_entry);
    if (!ref_out_valid || res_ready) begin
      if (ref_queue.size() != 0) begin
        ref_out       = expected_result(ref_queue.pop_front(), port_live);
        ref_out_valid = 1'b1;
      end else begin
        ref_out_valid = 1'b0;
      end
    end
    if (ref_queue.size() + 32'(ref_out_valid) > ResultFifoDepth) begin
      $fatal(1, "more than %0d results waiting at cycle %0d", ResultFifoDepth, cycle);
    end

    // Drain counts
    if (admit_count !== ref_admit_count || retire_count !== ref_retire_count) begin
      $fatal(1, "admit_count %0d retire_count %0d, expected %0d and %0d at cycle %0d", admit_count,
             retire_count, ref_admit_count, ref_retire_count, cycle);
    end
    if (key_accept) ref_admit_count++;
    if (fifo_valid) ref_retire_count++;

    prev_hold = res_valid && !res_ready;
    prev_data = res_data;
    ref_slot  = (ref_slot + 1) % 16;
  endtask

  task automatic check_first_offer(gbl_fifo_entry_t entry);
    int unsigned                   latency;
    int                            lag;
    logic        [PortIdWidth-1:0] port;

    latency = int'(cycle - accept_cycle_of_key[res_data.key_id]);
    if (latency < Latency) begin
      $fatal(1, "result %0d offered after %0d clocks, below %0d", res_data.key_id, latency,
             Latency);
    end
    if (latency < min_latency) min_latency = latency;
    if (latency > max_latency) max_latency = latency;

    if (entry.action != ActForward) begin
      count_special++;
      return;
    end
    if (int'(entry.hop_primary.port) >= PortCount || int'(entry.hop_backup.port) >= PortCount) begin
      count_odd_port++;
    end
    if (res_data.action == ActTrap) begin
      count_no_member++;
      return;
    end
    if (res_data.backup) count_backup++;
    else count_primary++;
    if (entry.direct) begin
      if (!port_up(entry.hop_primary.port, port_live)) count_direct_down++;
      return;
    end

    // Failover bound, independent of the cycle model
    port = res_data.hop.port;
    if (int'(port) < PortCount && down_since[PortSelWidth'(port)] >= 0) begin
      lag = int'(longint'(cycle) - down_since[PortSelWidth'(port)]);
      if (lag > worst_failover_lag) worst_failover_lag = lag;
      if (lag >= FailoverLimit) begin
        $fatal(1, "result %0d uses port %0d, down for %0d clocks", res_data.key_id, port, lag);
      end
    end
  endtask

  task automatic track_liveness();
    for (int port = 0; port < PortCount; port++) begin
      if (port_live[port]) down_since[port] = -1;
      else if (down_since[port] < 0) down_since[port] = longint'(cycle);
    end
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > longint'(watchdog_limit)) begin
      $fatal(1, "watchdog: test still running after %0d clocks", watchdog_limit);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  task automatic wait_clocks(int unsigned clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Reset asserted between edges, released between edges
  task automatic apply_reset(int unsigned clocks, int unsigned init_delay);
    @(posedge clk);
    #3;
    rst_n     = 1'b0;
    init_done = 1'b0;
    resets_seen++;
    wait_clocks(clocks);
    #3;
    rst_n = 1'b1;
    if (init_delay == 0) begin
      init_done = 1'b1;
    end else begin
      wait_clocks(init_delay);
      init_done <= 1'b1;
    end
  endtask

  // New entry for the waiting key once a test has set its knobs
  task automatic refresh_key();
    key_entry <= random_entry(key_data.key_id);
    @(posedge clk);
  endtask

  task automatic drain();
    key_percent        = 0;
    ready_percent      = 100;
    stall_permille     = 0;
    live_flip_permille = 0;
    wait (!key_valid);
    while (order_queue.size() != 0 || pipe_valid != '0 || res_valid) @(posedge clk);
    wait_clocks(20);
    if (accepted_total != results_total) begin
      $fatal(1, "%0d keys accepted, %0d results", accepted_total, results_total);
    end
    if (accepted_total != retired_total) begin
      $fatal(1, "%0d keys accepted, %0d FIFO writes", accepted_total, retired_total);
    end
    if (retire_count !== admit_count) begin
      $fatal(1, "drain counts differ after drain: admit %0d retire %0d", admit_count, retire_count);
    end
  endtask

  task automatic report(string name);
    $display("%s: %0d keys, %0d results, latency %0d to %0d, most outstanding %0d", name,
             accepted_total, results_total, min_latency, max_latency, max_outstanding);
    $display(
        "%s: primary %0d, backup %0d, no member %0d, direct on a down port %0d, drop or trap %0d, odd port %0d, held on a dead port %0d, stalled clocks %0d, worst failover lag %0d",
        name, count_primary, count_backup, count_no_member, count_direct_down, count_special,
        count_odd_port, count_held_stale, count_stall_clocks, worst_failover_lag);
  endtask

  task automatic require(bit condition, string what);
    if (!condition) $fatal(1, "not exercised: %s", what);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_full_rate();
    longint unsigned start_keys;
    longint unsigned start_results;
    longint unsigned window;
    real             keys_per_clock;
    real             results_per_clock;

    special_percent = 10;
    key_percent     = 100;
    ready_percent   = 100;
    wait_clocks(200);
    start_keys    = accepted_total;
    start_results = results_total;
    window        = 16 * 1000;
    wait_clocks(32'(window));
    keys_per_clock    = real'(accepted_total - start_keys) / real'(window);
    results_per_clock = real'(results_total - start_results) / real'(window);
    $display(
        "full_rate: %0d keys and %0d results in %0d clocks, %f keys per clock, %f results per clock",
        accepted_total - start_keys, results_total - start_results, window, keys_per_clock,
        results_per_clock);
    if (accepted_total - start_keys != 64'(window / 16 * 15)) begin
      $fatal(1, "full rate missed: %0d keys in %0d clocks", accepted_total - start_keys, window);
    end
    if (results_total - start_results != 64'(window / 16 * 15)) begin
      $fatal(1, "result rate missed: %0d results in %0d clocks", results_total - start_results,
             window);
    end
    drain();
  endtask

  task automatic test_latency();
    special_percent = 20;
    // Lone keys
    for (int key = 0; key < 20; key++) begin
      key_percent = 100;
      @(posedge clk iff key_accept);
      key_percent = 0;
      wait_clocks($urandom_range(Latency + 20, 1));
    end
    // Bursts with the output always ready
    key_percent = 100;
    wait_clocks(500);
    drain();
    if (min_latency != Latency || max_latency != Latency) begin
      $fatal(1, "latency %0d to %0d, expected %0d", min_latency, max_latency, Latency);
    end
    $display("latency: %0d clocks from key to result", min_latency);
  endtask

  task automatic test_backpressure();
    key_percent    = 90;
    ready_percent  = 60;
    stall_permille = 20;
    stall_length   = 120;
    wait_clocks(30_000);
    drain();
    require(max_outstanding == ResultFifoDepth, "all credits taken");
    require(max_latency > Latency, "queued results");
  endtask

  task automatic test_credits();
    longint unsigned accepted_before;
    key_percent   = 100;
    ready_percent = 0;
    wait_clocks(300);
    if (accepted_total != 64'(ResultFifoDepth)) begin
      $fatal(1, "%0d keys accepted with the output stalled, expected %0d", accepted_total,
             ResultFifoDepth);
    end
    wait_clocks(300);
    if (accepted_total != 64'(ResultFifoDepth)) begin
      $fatal(1, "admission continued without credits");
    end
    // Trickle of returns at full offered load
    accepted_before = accepted_total;
    ready_percent   = 5;
    wait_clocks(3000);
    require(accepted_total > accepted_before, "admission resumed on returned credits");
    ready_percent = 100;
    wait_clocks(500);
    drain();
  endtask

  task automatic test_liveness();
    key_percent        = 85;
    ready_percent      = 70;
    stall_permille     = 10;
    stall_length       = 80;
    live_flip_permille = 150;
    backup_percent     = 70;
    wait_clocks(40_000);
    drain();
    require(count_backup > 0, "backup chosen");
    require(count_no_member > 0, "both members down");
    require(count_held_stale > 0, "held result whose port fell");
  endtask

  task automatic test_failover();
    int unsigned fall_cycle;
    special_percent  = 0;
    direct_percent   = 0;
    backup_percent   = 50;
    odd_port_percent = 0;
    refresh_key();
    // Fill the FIFO with the output stalled
    key_percent   = 100;
    ready_percent = 0;
    wait_clocks(200);
    require(ref_queue.size() == ResultFifoDepth - 1, "full FIFO");
    // Half of the hot ports fall, always including the one the held result uses
    for (int port = 0; port < HotPorts; port += 2) port_live[port] <= 1'b0;
    port_live[PortSelWidth'(ref_out.hop.port)] <= 1'b0;
    @(posedge clk);
    fall_cycle = int'(cycle);
    wait_clocks(30);
    ready_percent = 100;
    wait_clocks(200);
    // Same again with traffic flowing and a stall across the fall
    port_live <= '1;
    ready_percent = 80;
    wait_clocks(300);
    for (int round = 0; round < 40; round++) begin
      if (round % 2 == 0) stall_left <= 40;
      wait_clocks(10);
      port_live[$urandom_range(HotPorts-1, 0)] <= 1'b0;
      wait_clocks(100);
      port_live <= '1;
      wait_clocks(50);
    end
    drain();
    require(count_held_stale > 0, "stalled result keeps its choice");
    $display("failover: first fall at cycle %0d, worst lag %0d clocks (limit %0d)", fall_cycle,
             worst_failover_lag, FailoverLimit);
  endtask

  task automatic test_direct();
    direct_percent  = 60;
    special_percent = 10;
    key_percent     = 90;
    ready_percent   = 80;
    stall_permille  = 5;
    stall_length    = 50;
    for (int port = 0; port < HotPorts; port += 2) port_live[port] <= 1'b0;
    wait_clocks(10_000);
    drain();
    require(count_direct_down > 0, "direct route on a down port");
  endtask

  task automatic test_trap();
    special_percent  = 40;
    backup_percent   = 50;
    odd_port_percent = 25;
    key_percent      = 90;
    ready_percent    = 80;
    for (int port = 0; port < HotPorts; port++) port_live[port] <= (port % 3 == 0);
    wait_clocks(10_000);
    drain();
    require(count_no_member > 0, "trap with both members down");
    require(count_special > 0, "drop and trap entries");
    require(count_odd_port > 0 || PortCount == 2 ** PortIdWidth, "port beyond the port count");
  endtask

  task automatic test_reset();
    key_percent        = 90;
    ready_percent      = 60;
    stall_permille     = 10;
    stall_length       = 60;
    live_flip_permille = 50;
    valid_in_reset     = 1'b1;
    for (int round = 0; round < 24; round++) begin
      wait_clocks($urandom_range(400, 20));
      // Alternate between init_done at release and init_done some clocks later
      apply_reset($urandom_range(5, 1), (round % 2 == 0) ? 0 : $urandom_range(40, 1));
    end
    key_percent = 100;
    apply_reset(3, 0);
    wait_clocks(2);
    require(count_first_cycle > 0, "key accepted in the first cycle after reset");
    key_percent = 90;
    wait_clocks(2000);
    drain();
  endtask

  task automatic test_random();
    for (int phase = 0; phase < 12; phase++) begin
      key_percent        = $urandom_range(100, 40);
      ready_percent      = $urandom_range(100, 20);
      stall_permille     = $urandom_range(20, 0);
      stall_length       = $urandom_range(200, 1);
      live_flip_permille = $urandom_range(200, 0);
      direct_percent     = $urandom_range(40, 0);
      backup_percent     = $urandom_range(100, 0);
      special_percent    = $urandom_range(40, 0);
      wait_clocks(5000);
    end
    drain();
  endtask

  `GBL_TB_TEST(full_rate)
  `GBL_TB_TEST(latency)
  `GBL_TB_TEST(backpressure)
  `GBL_TB_TEST(credits)
  `GBL_TB_TEST(liveness)
  `GBL_TB_TEST(failover)
  `GBL_TB_TEST(direct)
  `GBL_TB_TEST(trap)
  `GBL_TB_TEST(reset)
  `GBL_TB_TEST(random)
`ifdef GBL_TB_ONLY
  `include "tb_only.svh"
`endif

  initial begin
    int seed;

    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name> given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));

    cycle       = 0;
    next_key_id = '0;
    stall_left  = 0;
    rst_n       = 1'b0;
    init_done   = 1'b0;
    res_ready   = 1'b1;
    port_live   = '1;
    key_data    = random_key('0);
    key_entry   = random_entry('0);
    wait_clocks(4);
    #3;
    rst_n = 1'b1;
    wait_clocks(10);
    init_done <= 1'b1;
    wait_clocks(2);

    $display("%s: seed %0d, latency %0d, %0d ports", test_name, seed, Latency, PortCount);
    test_go = 1'b1;
    #1;
    if (!test_claimed) $fatal(1, "unknown test %s", test_name);
    wait (test_done);
    report(test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule
