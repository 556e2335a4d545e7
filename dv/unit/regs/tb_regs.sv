// Unit testbench for gbl_regs

// Tests leave task outputs they do not need unread
/* verilator lint_off UNUSEDSIGNAL */

module tb_regs;
  import gbl_pkg::*;

  localparam time ClockPeriod = 3ns;
  localparam int unsigned Words = 2 ** (AxilAddrWidth - 2);
  localparam int unsigned Reasons = 8;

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

  // Register offsets
  localparam logic [11:0] OffId = 12'h000;
  localparam logic [11:0] OffVersion = 12'h004;
  localparam logic [11:0] OffVrfs = 12'h008;
  localparam logic [11:0] OffPorts = 12'h00C;
  localparam logic [11:0] OffNexthops = 12'h010;
  localparam logic [11:0] OffUgroups = 12'h014;
  localparam logic [11:0] OffOgroups = 12'h018;
  localparam logic [11:0] OffCtrl = 12'h020;
  localparam logic [11:0] OffStatus = 12'h024;
  localparam logic [11:0] OffScrubInterval = 12'h028;
  localparam logic [11:0] OffTimeTick = 12'h02C;
  localparam logic [11:0] OffTime = 12'h030;
  localparam logic [11:0] OffIdlePeriod = 12'h034;
  localparam logic [11:0] OffAgingInterval = 12'h038;
  localparam logic [11:0] OffIntStatus = 12'h040;
  localparam logic [11:0] OffIntEnable = 12'h044;
  localparam logic [11:0] OffPerrCount = 12'h050;
  localparam logic [11:0] OffPerrLog = 12'h054;
  localparam logic [11:0] OffPerrAddr = 12'h058;
  localparam logic [11:0] OffLookupCount = 12'h060;
  localparam logic [11:0] OffFwdCount = 12'h064;
  localparam logic [11:0] OffDropCount = 12'h068;
  localparam logic [11:0] OffTrapCount = 12'h06C;
  localparam logic [11:0] OffBackupCount = 12'h070;
  localparam logic [11:0] OffReasonCount = 12'h080;
  localparam logic [11:0] OffCmdCount = 12'h0A0;
  localparam logic [11:0] OffCmdErrCount = 12'h0A4;
  localparam logic [11:0] OffDropBeatCount = 12'h0A8;

  localparam int unsigned CounterCount = 17;
  localparam logic [11:0] CounterOffsets[CounterCount] = '{
      OffPerrCount,
      OffLookupCount,
      OffFwdCount,
      OffDropCount,
      OffTrapCount,
      OffBackupCount,
      OffReasonCount + 12'h00,
      OffReasonCount + 12'h04,
      OffReasonCount + 12'h08,
      OffReasonCount + 12'h0C,
      OffReasonCount + 12'h10,
      OffReasonCount + 12'h14,
      OffReasonCount + 12'h18,
      OffReasonCount + 12'h1C,
      OffCmdCount,
      OffCmdErrCount,
      OffDropBeatCount
  };

  // Writable registers and their implemented bits
  localparam int unsigned RwCount = 6;
  localparam logic [11:0] RwOffsets[RwCount] = '{
      OffCtrl,
      OffScrubInterval,
      OffTimeTick,
      OffIdlePeriod,
      OffAgingInterval,
      OffIntEnable
  };

  typedef enum int {
    KindUnmapped,
    KindConst,
    KindRw,
    KindCtrl,
    KindW1c,
    KindStatus,
    KindTime,
    KindCounter,
    KindPerrLog,
    KindPerrAddr
  } reg_kind_e;

  typedef enum int {
    OrderAwFirst,
    OrderWFirst,
    OrderTogether,
    OrderRandom
  } order_e;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned aw_edge;
    longint unsigned w_edge;
    longint unsigned b_seen;
  } write_result_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
    logic [31:0] expected_old;
    logic [31:0] expected_new;
    logic [1:0]  expected_resp;
    logic [14:0] time_low;
    logic [14:0] time_high;
  } read_result_t;

  typedef int unsigned totals_t[CounterCount];

  // ---------------------------------------------------------------------------
  // Signals and DUT
  // ---------------------------------------------------------------------------

  logic                               clk;
  logic                               rst_n = 1'b1;  // so the first reset is an edge
  logic                               awvalid;
  logic                               awready;
  logic           [AxilAddrWidth-1:0] awaddr;
  logic           [              2:0] awprot;
  logic                               wvalid;
  logic                               wready;
  logic           [AxilDataWidth-1:0] wdata;
  logic           [              3:0] wstrb;
  logic                               bvalid;
  logic                               bready;
  logic           [              1:0] bresp;
  logic                               arvalid;
  logic                               arready;
  logic           [AxilAddrWidth-1:0] araddr;
  logic           [              2:0] arprot;
  logic                               rvalid;
  logic                               rready;
  logic           [AxilDataWidth-1:0] rdata;
  logic           [              1:0] rresp;
  logic                               init_done;
  logic                               lk_admit;
  logic                               res_fire;
  gbl_result_t                        res_data;
  logic                               cpl_fire;
  logic                               cpl_first;
  logic           [ CmdDataWidth-1:0] cpl_data;
  logic                               drop_beat;
  gbl_perr_t      [  PerrSources-1:0] perr;
  logic                               miss_trap;
  logic           [              7:0] miss_code;
  logic           [             15:0] scrub_interval;
  logic           [ ActTimeWidth-1:0] act_time;
  logic                               irq;
  gbl_pool_stat_t [    PoolCount-1:0] pool_stat;
  logic           [AxilDataWidth-1:0] route_leak;
  logic           [AxilDataWidth-1:0] unbalanced;
  logic           [ ActTimeWidth-1:0] idle_period;
  logic           [AxilDataWidth-1:0] aging_interval;

  gbl_regs u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awprot_i (awprot),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_bresp_o  (bresp),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_araddr_i (araddr),
      .s_axil_arprot_i (arprot),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .init_done_i     (init_done),
      .lk_admit_i      (lk_admit),
      .res_fire_i      (res_fire),
      .res_data_i      (res_data),
      .cpl_fire_i      (cpl_fire),
      .cpl_first_i     (cpl_first),
      .cpl_data_i      (cpl_data),
      .drop_beat_i     (drop_beat),
      .perr_i          (perr),
      .pool_stat_i     (pool_stat),
      .route_leak_i    (route_leak),
      .unbalanced_i    (unbalanced),
      .miss_trap_o     (miss_trap),
      .miss_code_o     (miss_code),
      .scrub_interval_o(scrub_interval),
      .act_time_o      (act_time),
      .idle_period_o   (idle_period),
      .aging_interval_o(aging_interval),
      .irq_o           (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  string                  build_name;
  int unsigned            build_vrfs;
  int unsigned            build_ports;
  int unsigned            build_nexthops;
  int unsigned            build_ugroups;
  int unsigned            build_ogroups;

  reg_kind_e              ref_kind         [Words];
  logic            [31:0] ref_value        [Words];
  logic            [31:0] ref_mask         [Words];
  int unsigned            ref_count        [Words];
  gbl_perr_t              ref_log;
  bit                     ref_clear_enable;

  longint unsigned        cycle;
  longint unsigned        watchdog_limit;
  bit                     log_totals;
  totals_t                totals_log       [longint unsigned];

  function automatic int unsigned word(input logic [11:0] offset);
    return int'(offset[11:2]);
  endfunction

  function automatic void select_build();
    if (!$value$plusargs("BUILD=%s", build_name)) begin
      $fatal(1, "+BUILD=<large|small|formal> is required");
    end
    case (build_name)
      "large": begin
        build_vrfs     = 1024;
        build_ports    = 256;
        build_nexthops = 65536;
        build_ugroups  = 4096;
        build_ogroups  = 1024;
      end
      "small": begin
        build_vrfs     = 64;
        build_ports    = 64;
        build_nexthops = 8192;
        build_ugroups  = 512;
        build_ogroups  = 128;
      end
      "formal": begin
        build_vrfs     = 4;
        build_ports    = 4;
        build_nexthops = 16;
        build_ugroups  = 4;
        build_ogroups  = 2;
      end
      default: $fatal(1, "unknown build %s", build_name);
    endcase

    // Status inputs hold random values for the whole run
    for (int p = 0; p < PoolCount; p++) begin
      pool_stat[p].allocated = PoolStatWidth'($urandom);
      pool_stat[p].free      = PoolStatWidth'($urandom);
      pool_stat[p].leaked    = PoolStatWidth'($urandom);
    end
    route_leak = $urandom;
    unbalanced = $urandom;
  endfunction

  function automatic void define_reg(input logic [11:0] offset, input reg_kind_e kind,
                                     input logic [31:0] reset_value, input logic [31:0] mask);
    ref_kind[word(offset)]  = kind;
    ref_value[word(offset)] = reset_value;
    ref_mask[word(offset)]  = mask;
    ref_count[word(offset)] = 0;
  endfunction

  // Register table of the specification, at reset
  function automatic void ref_reset();
    for (int i = 0; i < Words; i++) begin
      ref_kind[i]  = KindUnmapped;
      ref_value[i] = '0;
      ref_mask[i]  = '0;
      ref_count[i] = 0;
    end
    define_reg(OffId, KindConst, 32'h4742_4C45, '0);
    define_reg(OffVersion, KindConst, 32'h0001_0000, '0);
    define_reg(OffVrfs, KindConst, build_vrfs, '0);
    define_reg(OffPorts, KindConst, build_ports, '0);
    define_reg(OffNexthops, KindConst, build_nexthops, '0);
    define_reg(OffUgroups, KindConst, build_ugroups, '0);
    define_reg(OffOgroups, KindConst, build_ogroups, '0);
    define_reg(OffCtrl, KindCtrl, '0, 32'h0000_FF01);
    define_reg(OffStatus, KindStatus, '0, '0);
    define_reg(OffScrubInterval, KindRw, '0, 32'hFFFF_FFFF);
    define_reg(OffTimeTick, KindRw, 32'd333, 32'hFFFF_FFFF);
    define_reg(OffTime, KindTime, '0, '0);
    define_reg(OffIdlePeriod, KindRw, 32'd256, 32'hFFFF_FFFF);
    define_reg(OffAgingInterval, KindRw, '0, 32'hFFFF_FFFF);
    define_reg(OffIntStatus, KindW1c, '0, 32'h0000_0007);
    define_reg(OffIntEnable, KindRw, '0, 32'h0000_0007);
    define_reg(OffPerrLog, KindPerrLog, '0, '0);
    define_reg(OffPerrAddr, KindPerrAddr, '0, '0);
    foreach (CounterOffsets[c]) define_reg(CounterOffsets[c], KindCounter, '0, '0);
    define_reg(12'h0B0, KindConst, unbalanced, '0);
    define_reg(12'h0B4, KindConst, route_leak, '0);
    for (int p = 0; p < PoolCount; p++) begin
      define_reg(12'(12'h100 + 16 * p), KindConst, 32'(pool_stat[p].allocated), '0);
      define_reg(12'(12'h104 + 16 * p), KindConst, 32'(pool_stat[p].free), '0);
      define_reg(12'(12'h108 + 16 * p), KindConst, 32'(pool_stat[p].leaked), '0);
    end
    ref_log = '0;
  endfunction

  function automatic void ref_clear_counters();
    foreach (CounterOffsets[c]) ref_count[word(CounterOffsets[c])] = 0;
    ref_log = '0;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    for (int lane = 0; lane < 4; lane++) strobe_mask[lane*8+:8] = {8{strb[lane]}};
  endfunction

  // Apply a write; returns the expected response
  function automatic logic [1:0] ref_write(input logic [11:0] addr, input logic [31:0] data,
                                           input logic [3:0] strb);
    int unsigned index = word(addr);
    logic [31:0] lanes = strobe_mask(strb);
    case (ref_kind[index])
      KindUnmapped: return AxiRespSlvErr;
      KindRw, KindCtrl: begin
        ref_value[index] = (ref_value[index] & ~(lanes & ref_mask[index]))
                         | (data & lanes & ref_mask[index]);
        if (ref_kind[index] == KindCtrl && strb[3] && data[31] && ref_clear_enable) begin
          ref_clear_counters();
        end
      end
      KindW1c: ref_value[index] &= ~(data & lanes & ref_mask[index]);
      default: ;
    endcase
    return AxiRespOkay;
  endfunction

  function automatic void ref_read(input logic [11:0] addr, output logic [31:0] data,
                                   output logic [1:0] resp);
    int unsigned index = word(addr);
    resp = AxiRespOkay;
    data = '0;
    case (ref_kind[index])
      KindUnmapped: resp = AxiRespSlvErr;
      KindStatus:   data = {31'b0, init_done};
      KindTime:     data = {17'b0, act_time};
      KindCounter:  data = ref_count[index];
      KindPerrLog:  data = {ref_log.valid, 26'b0, ref_log.table_id};
      KindPerrAddr: data = {12'b0, ref_log.addr};
      default:      data = ref_value[index];
    endcase
  endfunction

  function automatic void ref_count_event(input logic [11:0] offset, input int unsigned amount);
    ref_count[word(offset)] += amount;
  endfunction

  function automatic totals_t totals();
    foreach (CounterOffsets[c]) totals[c] = ref_count[word(CounterOffsets[c])];
  endfunction

  // Events as sampled by the block, and the clock count
  int unsigned aw_open;
  int unsigned w_open;
  int unsigned ar_open;
  totals_t     snapshot;

  initial
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
      if (cycle > watchdog_limit) begin
        $fatal(1, "watchdog: %s still running after %0d clocks", test_name, watchdog_limit);
      end

      if (rst_n) begin
        // Independent AXI response rules
        if (bvalid && (aw_open == 0 || w_open == 0)) begin
          $fatal(1, "bvalid before both write address and write data");
        end
        if (rvalid && ar_open != 1) $fatal(1, "rvalid without one read outstanding");
        aw_open = aw_open + int'(awvalid && awready) - int'(bvalid && bready);
        w_open  = w_open + int'(wvalid && wready) - int'(bvalid && bready);
        ar_open = ar_open + int'(arvalid && arready) - int'(rvalid && rready);
        if (aw_open > 2 || w_open > 2 || ar_open > 1) $fatal(1, "too many requests accepted");

        if (lk_admit) ref_count_event(OffLookupCount, 1);
        if (res_fire) begin
          case (res_data.action)
            ActForward: begin
              ref_count_event(OffFwdCount, 1);
              if (res_data.backup) ref_count_event(OffBackupCount, 1);
            end
            ActDrop: ref_count_event(OffDropCount, 1);
            ActTrap: begin
              ref_count_event(OffTrapCount, 1);
              ref_value[word(OffIntStatus)][IrqTrap] = 1'b1;
            end
            default: ;
          endcase
          if (32'(res_data.reason) < Reasons) begin
            ref_count_event(OffReasonCount + 12'(4 * res_data.reason), 1);
          end
        end
        if (cpl_fire && cpl_first) begin
          ref_count_event(OffCmdCount, 1);
          if (cpl_data[47:40] != 8'h00) begin
            ref_count_event(OffCmdErrCount, 1);
            ref_value[word(OffIntStatus)][IrqCmdError] = 1'b1;
          end
        end
        if (drop_beat) ref_count_event(OffDropBeatCount, 1);
        for (int s = 0; s < PerrSources; s++) begin
          if (perr[s].valid) begin
            ref_count_event(OffPerrCount, 1);
            ref_value[word(OffIntStatus)][IrqParity] = 1'b1;
            if (!ref_log.valid) ref_log = perr[s];
          end
        end
        if (log_totals) begin
          snapshot = totals();
          totals_log[cycle] = snapshot;
        end
      end else begin
        aw_open = 0;
        w_open  = 0;
        ar_open = 0;
      end
    end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  function automatic int unsigned random_delay();
    int unsigned pick = $urandom_range(99);
    if (pick < 50) return 0;
    if (pick < 85) return $urandom_range(3, 1);
    return $urandom_range(12, 4);
  endfunction

  task automatic quiet_events();
    lk_admit  = 1'b0;
    res_fire  = 1'b0;
    res_data  = gbl_result_t'($urandom);
    cpl_fire  = 1'b0;
    cpl_first = 1'b0;
    cpl_data  = {$urandom, $urandom};
    drop_beat = 1'b0;
    perr      = '0;
  endtask

  task automatic idle_master();
    awvalid = 1'b0;
    awaddr  = 12'($urandom);
    awprot  = 3'($urandom);
    wvalid  = 1'b0;
    wdata   = $urandom;
    wstrb   = 4'($urandom);
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = 12'($urandom);
    arprot  = 3'($urandom);
    rready  = 1'b0;
  endtask

  task automatic settle();
    repeat (4) @(negedge clk);
  endtask

  task automatic check_quiet_outputs(input string where);
    if (awready || wready || arready || bvalid || rvalid || irq) begin
      $fatal(1, "%s: ready, valid or irq high in reset", where);
    end
  endtask

  // Reset, leaving the caller at a negedge
  task automatic reset_dut();
    rst_n = 1'b0;
    idle_master();
    quiet_events();
    init_done = 1'b0;
    repeat (4) begin
      @(negedge clk);
      check_quiet_outputs("reset");
    end
    reset_reference();
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite master. Every task starts and ends just after a negedge.
  // ---------------------------------------------------------------------------

  task automatic execute_send_aw(input logic [11:0] addr, input int unsigned delay,
                                 output longint unsigned edge_cycle);
    repeat (delay) @(negedge clk);
    awaddr  = addr;
    awprot  = 3'($urandom);
    awvalid = 1'b1;
    while (!awready) @(negedge clk);
    edge_cycle = cycle + 1;
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = 12'($urandom);
  endtask

  task automatic execute_send_w(input logic [31:0] data, input logic [3:0] strb,
                                input int unsigned delay, output longint unsigned edge_cycle);
    repeat (delay) @(negedge clk);
    wdata  = data;
    wstrb  = strb;
    wvalid = 1'b1;
    while (!wready) @(negedge clk);
    edge_cycle = cycle + 1;
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = $urandom;
    wstrb  = 4'($urandom);
  endtask

  // Wait for B; the reference takes the write when B is first seen
  task automatic execute_recv_b(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, inout write_result_t result);
    logic [1:0] expected;
    bit early = ($urandom_range(2) == 0);
    int unsigned delay = random_delay();
    if (early) bready = 1'b1;
    while (!bvalid) @(negedge clk);
    result.b_seen = cycle;
    result.resp   = bresp;
    expected      = ref_write(addr, data, strb);
    if (bresp !== expected) begin
      $fatal(1, "write %h: bresp %b, expected %b", addr, bresp, expected);
    end
    if (!early) begin
      repeat (delay) begin
        @(negedge clk);
        if (!bvalid || bresp !== expected) $fatal(1, "B not held under backpressure");
      end
      bready = 1'b1;
    end
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic execute_axi_write(input logic [11:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb, input order_e order,
                                   output write_result_t result);
    int unsigned aw_delay = random_delay();
    int unsigned w_delay = random_delay();
    longint unsigned aw_edge;
    longint unsigned w_edge;
    case (order)
      OrderAwFirst: begin
        execute_send_aw(addr, aw_delay, aw_edge);
        execute_send_w(data, strb, w_delay, w_edge);
      end
      OrderWFirst: begin
        execute_send_w(data, strb, w_delay, w_edge);
        execute_send_aw(addr, aw_delay, aw_edge);
      end
      OrderTogether: begin
        fork
          execute_send_aw(addr, 0, aw_edge);
          execute_send_w(data, strb, 0, w_edge);
        join
      end
      default: begin
        fork
          execute_send_aw(addr, aw_delay, aw_edge);
          execute_send_w(data, strb, w_delay, w_edge);
        join
      end
    endcase
    result.aw_edge = aw_edge;
    result.w_edge  = w_edge;
    execute_recv_b(addr, data, strb, result);
  endtask

  task automatic execute_write_reg(input logic [11:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb = 4'hF);
    write_result_t result;
    execute_axi_write(addr, data, strb, order_e'($urandom_range(3)), result);
  endtask

  task automatic axi_read(input logic [11:0] addr, output read_result_t result,
                          input int address_delay = -1);
    bit early = ($urandom_range(2) == 0);
    int unsigned delay = random_delay();
    repeat ((address_delay < 0) ? random_delay() : address_delay) @(negedge clk);
    araddr  = addr;
    arprot  = 3'($urandom);
    arvalid = 1'b1;
    while (!arready) @(negedge clk);
    ref_read(addr, result.expected_old, result.expected_resp);
    result.time_low = act_time;
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 12'($urandom);
    if (early) rready = 1'b1;
    while (!rvalid) @(negedge clk);
    result.data = rdata;
    result.resp = rresp;
    ref_read(addr, result.expected_new, result.expected_resp);
    result.time_high = act_time;
    if (!early) begin
      repeat (delay) begin
        @(negedge clk);
        if (!rvalid || rdata !== result.data || rresp !== result.resp) begin
          $fatal(1, "R not held under backpressure");
        end
      end
      rready = 1'b1;
    end
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Read and compare with the reference; a write that overlaps the read may
  // or may not be seen
  task automatic execute_check_read(input logic [11:0] addr, output logic [31:0] data);
    read_result_t result;
    axi_read(addr, result);
    data = result.data;
    if (result.resp !== result.expected_resp) begin
      $fatal(1, "read %h: rresp %b, expected %b", addr, result.resp, result.expected_resp);
    end
    if (ref_kind[word(addr)] == KindTime) begin
      if (15'(result.data[14:0] - result.time_low) > 15'(result.time_high - result.time_low)
          || result.data[31:15] != '0) begin
        $fatal(1, "TIME read %h outside %h..%h", result.data, result.time_low, result.time_high);
      end
    end else if (result.data !== result.expected_old && result.data !== result.expected_new) begin
      $fatal(1, "read %h: %h, expected %h", addr, result.data, result.expected_new);
    end
  endtask

  task automatic execute_check_reg(input logic [11:0] addr);
    logic [31:0] data;
    execute_check_read(addr, data);
  endtask

  task automatic execute_check_outputs();
    logic [31:0] ctrl = ref_value[word(OffCtrl)];
    logic [31:0] status = ref_value[word(OffIntStatus)];
    logic [31:0] enable = ref_value[word(OffIntEnable)];
    if (miss_trap !== ctrl[0] || miss_code !== ctrl[15:8]) begin
      $fatal(1, "miss_trap_o/miss_code_o %b/%h, CTRL %h", miss_trap, miss_code, ctrl);
    end
    // The 16-bit scrubber port saturates
    if (scrub_interval !== ((ref_value[word(
            OffScrubInterval
        )][31:16] != '0) ? 16'hFFFF : ref_value[word(
            OffScrubInterval
        )][15:0])) begin
      $fatal(1, "scrub_interval_o %h, register %h", scrub_interval, ref_value[word(OffScrubInterval
             )]);
    end
    if (irq !== |(status & enable)) begin
      $fatal(1, "irq_o %b, status %h enable %h", irq, status, enable);
    end
    // The idle period saturates at the activity time's range
    if (idle_period !== ((ref_value[word(
            OffIdlePeriod
        )][31:15] != '0) ? 15'h7FFF : ref_value[word(
            OffIdlePeriod
        )][14:0])) begin
      $fatal(1, "idle_period_o %h, register %h", idle_period, ref_value[word(OffIdlePeriod)]);
    end
    if (aging_interval !== ref_value[word(OffAgingInterval)]) begin
      $fatal(1, "aging_interval_o %h, register %h", aging_interval, ref_value[word(OffAgingInterval
             )]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Event stimulus
  // ---------------------------------------------------------------------------

  function automatic gbl_result_t random_result();
    logic [95:0] bits = {$urandom, $urandom, $urandom};
    return bits[$bits(gbl_result_t)-1:0];
  endfunction

  function automatic logic [CmdDataWidth-1:0] random_completion();
    logic [CmdDataWidth-1:0] bits = {$urandom, $urandom};
    if ($urandom_range(1) == 0) bits[47:40] = 8'h00;
    else if ($urandom_range(1) == 0) bits[47:40] = 8'($urandom_range(8, 1));
    return bits;
  endfunction

  function automatic gbl_perr_t random_perr(input bit valid);
    gbl_perr_t entry;
    entry.valid    = valid;
    entry.table_id = 5'($urandom);
    entry.addr     = 20'($urandom);
    return entry;
  endfunction

  // Random events for a number of clocks, each held for one clock
  task automatic execute_drive_events(input int unsigned clocks, input int unsigned percent,
                                      input int unsigned perr_percent);
    repeat (clocks) begin
      lk_admit  = ($urandom_range(99) < percent);
      res_fire  = ($urandom_range(99) < percent);
      res_data  = random_result();
      cpl_fire  = ($urandom_range(99) < percent);
      cpl_first = ($urandom_range(1) == 0);
      cpl_data  = random_completion();
      drop_beat = ($urandom_range(99) < percent);
      for (int s = 0; s < PerrSources; s++)
      perr[s] = random_perr($urandom_range(99) < perr_percent);
      @(negedge clk);
    end
    quiet_events();
  endtask

  task automatic pulse_trap();
    res_fire        = 1'b1;
    res_data        = random_result();
    res_data.action = ActTrap;
    @(negedge clk);
    quiet_events();
  endtask

  task automatic pulse_cmd_error();
    cpl_fire        = 1'b1;
    cpl_first       = 1'b1;
    cpl_data        = random_completion();
    cpl_data[47:40] = 8'($urandom_range(8, 1));
    @(negedge clk);
    quiet_events();
  endtask

  task automatic pulse_perr(input int unsigned source);
    perr[source] = random_perr(1'b1);
    @(negedge clk);
    quiet_events();
  endtask

  // Counter preset through the hierarchy, one constant index per force
  logic [31:0] counter_preset    [CounterCount];
  bit          preset_now = 1'b0;

  for (genvar c = 0; c < CounterCount; c++) begin : g_preset
    initial begin
      forever begin
        @(posedge preset_now);
        force u_dut.g_count[c].count_q = counter_preset[c];
        @(negedge preset_now);
        release u_dut.g_count[c].count_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request server
  // ---------------------------------------------------------------------------

  // The simulator inlines every task into the process that calls it, so the
  // bus transfers and checks that tests call many times run in this one
  // process. A test hands one over and waits for it to finish; the hand-over
  // takes no time. Transfers inside a fork call the execute_ tasks directly,
  // because the server takes one request at a time and because the processes
  // of this bench share one random generator, so the streams of a fork must
  // keep their order of draws within a clock.
  typedef enum int unsigned {
    ReqRead,
    ReqReadRaw,
    ReqOutputs,
    ReqEvents,
    ReqAxiWrite,
    ReqSendAw,
    ReqSendW,
    ReqRecvB,
    ReqRefReset
  } request_e;

  request_e               req_kind;
  logic            [11:0] req_addr;
  logic            [11:0] req_list           [$];
  logic            [31:0] req_data;
  logic            [ 3:0] req_strb;
  order_e                 req_order;
  int unsigned            req_arg            [3];
  longint unsigned        req_edge;
  write_result_t          req_result;
  bit                     req_pending = 1'b0;

  task automatic request(request_e kind);
    req_kind    = kind;
    req_pending = 1'b1;
    wait (!req_pending);
  endtask

  initial begin
    forever begin
      wait (req_pending);
      case (req_kind)
        ReqRead: foreach (req_list[k]) execute_check_read(req_list[k], req_data);
        ReqReadRaw: execute_check_read_raw(req_addr, req_data);
        ReqOutputs: execute_check_outputs();
        ReqRefReset: ref_reset();
        ReqEvents: execute_drive_events(req_arg[0], req_arg[1], req_arg[2]);
        ReqAxiWrite: execute_axi_write(req_addr, req_data, req_strb, req_order, req_result);
        ReqSendAw: execute_send_aw(req_addr, req_arg[0], req_edge);
        ReqSendW: execute_send_w(req_data, req_strb, req_arg[0], req_edge);
        default: execute_recv_b(req_addr, req_data, req_strb, req_result);
      endcase
      req_pending = 1'b0;
    end
  end

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    write_result_t result;
    axi_write(addr, data, strb, order_e'($urandom_range(3)), result);
  endtask

  task automatic check_reg(input logic [11:0] addr);
    req_list = '{addr};
    request(ReqRead);
  endtask

  task automatic check_read(input logic [11:0] addr, output logic [31:0] data);
    req_list = '{addr};
    request(ReqRead);
    data = req_data;
  endtask

  task automatic check_read_raw(input logic [11:0] addr, output logic [31:0] data);
    req_addr = addr;
    request(ReqReadRaw);
    data = req_data;
  endtask

  task automatic check_outputs();
    request(ReqOutputs);
  endtask

  task automatic check_all_mapped();
    req_list.delete();
    for (int i = 0; i < Words; i++) begin
      if (ref_kind[i] != KindUnmapped) req_list.push_back(12'(i * 4));
    end
    request(ReqRead);
  endtask

  task automatic check_counters();
    req_list.delete();
    foreach (CounterOffsets[c]) req_list.push_back(CounterOffsets[c]);
    req_list.push_back(OffPerrLog);
    req_list.push_back(OffPerrAddr);
    req_list.push_back(OffIntStatus);
    request(ReqRead);
  endtask

  task automatic reset_reference();
    request(ReqRefReset);
  endtask

  task automatic drive_events(input int unsigned clocks, input int unsigned percent,
                              input int unsigned perr_percent);
    req_arg = '{clocks, percent, perr_percent};
    request(ReqEvents);
  endtask

  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input order_e order, output write_result_t result);
    req_addr  = addr;
    req_data  = data;
    req_strb  = strb;
    req_order = order;
    request(ReqAxiWrite);
    result = req_result;
  endtask

  task automatic send_aw(input logic [11:0] addr, input int unsigned delay,
                         output longint unsigned edge_cycle);
    req_addr   = addr;
    req_arg[0] = delay;
    request(ReqSendAw);
    edge_cycle = req_edge;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int unsigned delay,
                        output longint unsigned edge_cycle);
    req_data   = data;
    req_strb   = strb;
    req_arg[0] = delay;
    request(ReqSendW);
    edge_cycle = req_edge;
  endtask

  task automatic recv_b(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                        inout write_result_t result);
    req_addr   = addr;
    req_data   = data;
    req_strb   = strb;
    req_result = result;
    request(ReqRecvB);
    result = req_result;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_values();
    logic [31:0] data;
    check_read(OffTime, data);
    if (data != '0) $fatal(1, "TIME %h after reset", data);
    for (int i = 0; i < Words; i++) begin
      if (ref_kind[i] != KindUnmapped) check_reg(12'(i * 4));
    end
    check_outputs();
    init_done = 1'b1;
    @(negedge clk);
    check_read(OffStatus, data);
    if (data != 32'h1) $fatal(1, "STATUS %h with init_done", data);
  endtask

  task automatic test_access();
    int unsigned order[$];
    logic [31:0] scrub_values[] = '{32'h0000_FFFF, 32'h0001_0000, 32'h8000_0001, 32'h0000_1234};
    for (int i = 0; i < Words; i++) if (ref_kind[i] != KindUnmapped) order.push_back(i);
    order.shuffle();
    repeat (3) begin
      foreach (order[k]) begin
        logic [11:0] addr = 12'(order[k] * 4) | 12'($urandom_range(3));
        write_reg(addr, $urandom);
        check_reg(12'(order[k] * 4) | 12'($urandom_range(3)));
        settle();
        check_outputs();
      end
    end
    // SCRUB_INTERVAL on both sides of the port width
    foreach (scrub_values[v]) begin
      write_reg(OffScrubInterval, scrub_values[v]);
      check_reg(OffScrubInterval);
      settle();
      check_outputs();
    end

    // CTRL bit 31 reads back as zero
    write_reg(OffCtrl, 32'hFFFF_FFFF);
    check_reg(OffCtrl);
    check_all_mapped();
  endtask

  task automatic test_strobes();
    foreach (RwOffsets[r]) begin
      for (int strb = 0; strb < 16; strb++) begin
        write_reg(RwOffsets[r], $urandom, 4'(strb));
        check_reg(RwOffsets[r]);
      end
    end
    settle();
    check_outputs();
    check_all_mapped();
  endtask

  task automatic test_unmapped();
    foreach (RwOffsets[r]) write_reg(RwOffsets[r], $urandom);
    for (int i = 0; i < Words; i++) begin
      if (ref_kind[i] == KindUnmapped) begin
        write_reg(12'(i * 4) | 12'($urandom_range(3)), $urandom, 4'($urandom));
        check_reg(12'(i * 4) | 12'($urandom_range(3)));
      end
    end
    check_all_mapped();
    settle();
    check_outputs();
  endtask

  // Holding registers, backpressure and one response at a time
  task automatic test_handshake();
    write_result_t first;
    write_result_t second;
    longint unsigned aw_edge;
    longint unsigned w_edge;
    logic [31:0] data_first;
    logic [31:0] data_second;

    for (int order = 0; order < 4; order++) begin
      repeat (60) begin
        logic [11:0] addr = ($urandom_range(
            3
        ) == 0) ? 12'($urandom) : RwOffsets[$urandom_range(
            RwCount-1
        )];
        write_result_t result;
        axi_write(addr, $urandom, 4'($urandom), order_e'(order), result);
        check_reg(addr);
      end
    end

    // A second address waits while the first has no data
    data_first  = $urandom;
    data_second = $urandom;
    send_aw(OffIdlePeriod, 0, aw_edge);
    awaddr  = OffAgingInterval;
    awvalid = 1'b1;
    repeat (20) begin
      if (awready || bvalid) $fatal(1, "second address taken, or B, without write data");
      @(negedge clk);
    end
    fork
      begin
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        execute_send_w(data_first, 4'hF, 0, w_edge);
        execute_recv_b(OffIdlePeriod, data_first, 4'hF, first);
      end
    join
    send_w(data_second, 4'hF, 0, w_edge);
    recv_b(OffAgingInterval, data_second, 4'hF, second);
    check_reg(OffIdlePeriod);
    check_reg(OffAgingInterval);

    // A second data beat waits while the first has no address
    data_first  = $urandom;
    data_second = $urandom;
    send_w(data_first, 4'hF, 0, w_edge);
    wdata  = data_second;
    wstrb  = 4'hF;
    wvalid = 1'b1;
    repeat (20) begin
      if (wready || bvalid) $fatal(1, "second data taken, or B, without write address");
      @(negedge clk);
    end
    fork
      begin
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
      end
      begin
        execute_send_aw(OffTimeTick, 0, aw_edge);
        execute_recv_b(OffTimeTick, data_first, 4'hF, first);
      end
    join
    send_aw(OffScrubInterval, 0, aw_edge);
    recv_b(OffScrubInterval, data_second, 4'hF, second);
    check_reg(OffTimeTick);
    check_reg(OffScrubInterval);

    // A held B blocks the next response, not the next address and data
    fork
      begin
        execute_send_aw(OffIdlePeriod, 0, aw_edge);
        execute_send_aw(OffAgingInterval, 0, aw_edge);
      end
      begin
        execute_send_w(32'h1111_1111, 4'hF, 0, w_edge);
        execute_send_w(32'h2222_2222, 4'hF, 0, w_edge);
      end
    join
    if (!bvalid) $fatal(1, "no B for the first write");
    repeat (30) begin
      if (!bvalid) $fatal(1, "B dropped while bready low");
      @(negedge clk);
    end
    recv_b(OffIdlePeriod, 32'h1111_1111, 4'hF, first);
    recv_b(OffAgingInterval, 32'h2222_2222, 4'hF, second);
    check_reg(OffIdlePeriod);
    check_reg(OffAgingInterval);

    // A held R blocks the next read address
    araddr  = OffId;
    arvalid = 1'b1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    araddr = OffVersion;
    repeat (30) begin
      if (arready) $fatal(1, "read address taken while R is held");
      @(negedge clk);
    end
    if (!rvalid || rdata !== 32'h4742_4C45) $fatal(1, "held R lost its data");
    rready = 1'b1;
    @(negedge clk);
    rready = 1'b0;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    if (rdata !== 32'h0001_0000) $fatal(1, "second read returned %h", rdata);
    rready = 1'b1;
    @(negedge clk);
    rready = 1'b0;
    check_all_mapped();
  endtask

  task automatic test_counters();
    gbl_perr_t first_error;
    logic [31:0] ctrl_now;

    drive_events(3000, 40, 2);
    settle();
    check_counters();

    // Clear with all strobes
    ctrl_now = ref_value[word(OffCtrl)];
    write_reg(OffCtrl, ctrl_now | 32'h8000_0000);
    settle();
    check_counters();
    check_all_mapped();

    // Clear bit without its strobe does nothing
    drive_events(2000, 60, 1);
    settle();
    check_counters();
    write_reg(OffCtrl, 32'h8000_0000, 4'b0111);
    settle();
    check_counters();
    write_reg(OffCtrl, 32'h8000_0000, 4'b1000);
    settle();
    check_counters();

    // Several parity errors in one clock; the lowest source is logged
    perr[5]     = random_perr(1'b1);
    perr[2]     = random_perr(1'b1);
    perr[7]     = random_perr(1'b1);
    first_error = perr[2];
    @(negedge clk);
    quiet_events();
    perr[0] = random_perr(1'b1);
    @(negedge clk);
    quiet_events();
    settle();
    check_counters();
    if (ref_log != first_error) $fatal(1, "reference log differs from the directed error");

    // Dense traffic on every input
    drive_events(3000, 95, 30);
    settle();
    check_counters();
    check_all_mapped();
  endtask

  // Counters wrap at 32 bits. The counters are preset through the hierarchy,
  // because 2^32 events take too long to simulate.
  task automatic test_counter_wrap();
    foreach (counter_preset[c]) begin
      counter_preset[c] = 32'hFFFF_FFFF - 32'($urandom_range(3));
      ref_count[word(CounterOffsets[c])] = counter_preset[c];
    end
    preset_now = 1'b1;
    @(negedge clk);
    preset_now = 1'b0;
    @(negedge clk);
    check_counters();
    drive_events(400, 80, 5);
    settle();
    foreach (CounterOffsets[c]) begin
      if (ref_count[word(CounterOffsets[c])] >= 32'hFFFF_FFF0) begin
        $fatal(1, "counter %0d did not wrap in the reference", c);
      end
    end
    check_counters();
  endtask

  // A clear while events keep arriving: the counters restart somewhere
  // between the later of AW and W and the response
  task automatic test_clear_race();
    ref_clear_enable = 1'b0;
    log_totals       = 1'b1;
    repeat (20) begin
      write_result_t result;
      totals_t final_totals;
      longint unsigned accepted;
      fork
        execute_drive_events(300, 70, 20);
        begin
          repeat ($urandom_range(150, 20)) @(negedge clk);
          execute_axi_write(OffCtrl, 32'h8000_0000 | 32'($urandom_range(1)), 4'hF,
                            order_e'($urandom_range(3)), result);
        end
      join
      settle();
      final_totals = totals();
      accepted = (result.aw_edge > result.w_edge) ? result.aw_edge : result.w_edge;
      foreach (CounterOffsets[c]) begin
        logic [31:0] data;
        int unsigned low = final_totals[c] - totals_log[result.b_seen][c];
        int unsigned high = final_totals[c] - totals_log[accepted-2][c];
        check_read_raw(CounterOffsets[c], data);
        if (data < low || data > high) begin
          $fatal(1, "counter %h after a racing clear: %0d, expected %0d..%0d", CounterOffsets[c],
                 data, low, high);
        end
      end
      // Start the next round from a known state
      write_reg(OffCtrl, 32'h8000_0000);
      settle();
      totals_log.delete();
      foreach (CounterOffsets[c]) ref_count[word(CounterOffsets[c])] = 0;
    end
    ref_clear_enable = 1'b1;
    log_totals       = 1'b0;
    ref_clear_counters();
    check_counters();
  endtask

  task automatic execute_check_read_raw(input logic [11:0] addr, output logic [31:0] data);
    read_result_t result;
    axi_read(addr, result);
    if (result.resp !== AxiRespOkay) $fatal(1, "read %h: rresp %b", addr, result.resp);
    data = result.data;
  endtask

  task automatic test_irq();
    for (int bit_index = 0; bit_index < IrqCount; bit_index++) begin
      write_reg(OffIntEnable, 32'(1 << bit_index));
      case (bit_index)
        IrqTrap:     pulse_trap();
        IrqCmdError: pulse_cmd_error();
        default:     pulse_perr($urandom_range(PerrSources - 1));
      endcase
      settle();
      check_reg(OffIntStatus);
      check_outputs();
      if (!irq) $fatal(1, "irq_o low with status bit %0d enabled", bit_index);

      write_reg(OffIntEnable, 32'h0);
      settle();
      check_outputs();
      write_reg(OffIntEnable, 32'h7);
      settle();
      check_outputs();

      // W1C needs its strobe and a one
      write_reg(OffIntStatus, 32'h7, 4'b1110);
      write_reg(OffIntStatus, 32'h0);
      settle();
      check_reg(OffIntStatus);
      check_outputs();
      write_reg(OffIntStatus, 32'(1 << bit_index));
      settle();
      check_reg(OffIntStatus);
      check_outputs();
      if (irq) $fatal(1, "irq_o high after clearing bit %0d", bit_index);
    end

    // All three, cleared one at a time
    write_reg(OffIntEnable, 32'h7);
    pulse_trap();
    pulse_cmd_error();
    pulse_perr(0);
    settle();
    check_reg(OffIntStatus);
    check_outputs();
    for (int bit_index = 0; bit_index < IrqCount; bit_index++) begin
      write_reg(OffIntStatus, 32'(1 << bit_index));
      settle();
      check_reg(OffIntStatus);
      check_outputs();
    end

    // A trap near the clearing write: before it the bit clears, after it the
    // bit stays set
    for (int offset = -4; offset <= 4; offset++) begin
      write_result_t result;
      longint unsigned trap_edge;
      logic [31:0] status;
      pulse_trap();
      settle();
      fork
        begin
          repeat (4) @(negedge clk);
          execute_axi_write(OffIntStatus, 32'h1, 4'hF, OrderTogether, result);
        end
        begin
          repeat (offset + 4) @(negedge clk);
          trap_edge = cycle + 1;
          pulse_trap();
        end
      join
      settle();
      check_read_raw(OffIntStatus, status);
      if (trap_edge >= result.b_seen && !status[IrqTrap]) begin
        $fatal(1, "trap at clock %0d after the clear at %0d was lost", trap_edge, result.b_seen);
      end
      if (trap_edge + 2 < result.aw_edge && status[IrqTrap]) begin
        $fatal(1, "trap at clock %0d before the write at %0d not cleared", trap_edge,
               result.aw_edge);
      end
      ref_value[word(OffIntStatus)][IrqTrap] = status[IrqTrap];
      write_reg(OffIntStatus, 32'h7);
      settle();
    end
    check_all_mapped();
    check_outputs();
  endtask

  // Clocks between two changes of act_time_o, starting at a negedge
  task automatic measure_tick(output longint unsigned period);
    logic [14:0] start = act_time;
    longint unsigned first;
    while (act_time == start) @(negedge clk);
    first = cycle;
    start = act_time;
    while (act_time == start) @(negedge clk);
    period = cycle - first;
    if (act_time != 15'(start + 1)) $fatal(1, "act_time_o stepped by more than one");
  endtask

  task automatic test_time_tick();
    longint unsigned period;
    longint unsigned released = cycle;
    logic [14:0] held;
    int unsigned ticks[] = '{1, 2, 3, 7, 20, 333};

    while (act_time == 0) @(negedge clk);
    if (cycle - released > 334) $fatal(1, "first tick after %0d clocks", cycle - released);
    measure_tick(period);
    if (period != 333) $fatal(1, "default tick period %0d", period);
    check_reg(OffTime);

    foreach (ticks[t]) begin
      write_reg(OffTimeTick, ticks[t]);
      measure_tick(period);
      repeat (3) begin
        measure_tick(period);
        if (period != longint'(ticks[t]))
          $fatal(1, "tick period %0d with TIME_TICK %0d", period, ticks[t]);
      end
      check_reg(OffTime);
    end

    // Zero holds the time
    write_reg(OffTimeTick, 0);
    repeat (400) @(negedge clk);
    held = act_time;
    repeat (2000) begin
      @(negedge clk);
      if (act_time != held) $fatal(1, "act_time_o moved with TIME_TICK 0");
    end
    check_reg(OffTime);

    // Wrap at 15 bits
    write_reg(OffTimeTick, 1);
    while (act_time != 15'h7FFF) @(negedge clk);
    @(negedge clk);
    if (act_time != 15'h0000) $fatal(1, "act_time_o did not wrap to zero");
    check_reg(OffTime);
    check_all_mapped();
  endtask

  // Valid in the first clock after reset
  task automatic test_first_cycle();
    write_result_t result;
    read_result_t read_result;
    logic [31:0] data = $urandom;
    longint unsigned released;
    rst_n = 1'b0;
    idle_master();
    repeat (3) @(negedge clk);
    reset_reference();
    @(posedge clk);
    #1;
    released = cycle;
    rst_n    = 1'b1;
    awaddr   = OffScrubInterval;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    araddr  = OffId;
    arvalid = 1'b1;
    @(negedge clk);
    fork
      execute_send_aw(OffScrubInterval, 0, result.aw_edge);
      execute_send_w(data, 4'hF, 0, result.w_edge);
      axi_read(OffId, read_result, 0);
    join
    recv_b(OffScrubInterval, data, 4'hF, result);
    if (read_result.resp !== AxiRespOkay || read_result.data !== 32'h4742_4C45) begin
      $fatal(1, "first read returned %h/%b", read_result.data, read_result.resp);
    end
    if (result.aw_edge > released + 2 || result.w_edge > released + 2) begin
      $fatal(1, "write accepted at clock %0d/%0d, reset released at %0d", result.aw_edge,
             result.w_edge, released);
    end
    check_reg(OffScrubInterval);
    settle();
    check_outputs();
  endtask

  // Reset in the middle of transfers
  task automatic test_reset_mid();
    longint unsigned edge_cycle;
    write_result_t   result;

    repeat (5) begin
      foreach (RwOffsets[r]) write_reg(RwOffsets[r], $urandom);
      write_reg(OffIntEnable, 32'h7);
      drive_events(100, 50, 10);
      settle();
      if (!irq) $fatal(1, "no interrupt before the reset");

      // Write with B held, a second address held, a read with R held
      fork
        execute_send_aw(OffIdlePeriod, 0, edge_cycle);
        execute_send_w(32'h1234_5678, 4'hF, 0, edge_cycle);
      join
      send_aw(OffAgingInterval, 0, edge_cycle);
      araddr  = OffVersion;
      arvalid = 1'b1;
      while (!arready) @(negedge clk);
      @(negedge clk);
      arvalid  = 1'b0;
      lk_admit = 1'b1;
      repeat ($urandom_range(3)) @(negedge clk);

      // Reset lands just after a rising edge, on a falling edge or just after it
      case ($urandom_range(
          2
      ))
        0: begin
          @(posedge clk);
          #1;
        end
        1: ;
        default: #1;
      endcase
      rst_n = 1'b0;
      #1;
      check_quiet_outputs("asynchronous reset");
      idle_master();
      quiet_events();
      repeat (3) begin
        @(negedge clk);
        check_quiet_outputs("reset");
      end
      reset_reference();
      @(posedge clk);
      #1 rst_n = 1'b1;
      @(negedge clk);

      // The held address is gone: data alone gets no response
      send_w(32'hCAFE_0001, 4'hF, 0, edge_cycle);
      repeat (10) begin
        if (bvalid) $fatal(1, "write data paired with an address from before reset");
        @(negedge clk);
      end
      send_aw(OffIdlePeriod, 0, edge_cycle);
      recv_b(OffIdlePeriod, 32'hCAFE_0001, 4'hF, result);
      check_all_mapped();
      settle();
      check_outputs();
    end
  endtask

  // Reads and writes at the same time
  task automatic test_random();
    fork
      repeat (1500) begin
        logic [11:0] addr;
        case ($urandom_range(
            9
        ))
          0:       addr = 12'($urandom);
          1:       addr = OffIntStatus;
          default: addr = RwOffsets[$urandom_range(RwCount-1)];
        endcase
        execute_write_reg(addr | 12'($urandom_range(3)), $urandom, 4'($urandom));
      end
      repeat (1500) begin
        execute_check_reg(12'($urandom) & (($urandom_range(3) == 0) ? 12'hFFF : 12'h0FF));
      end
    join
    settle();
    check_all_mapped();
    check_outputs();
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  // Clocks from time zero to the end of each test, as measured at the seeds
  // of tests.list in every build (the longest run of a test, rounded up to a
  // thousand)
  function automatic longint unsigned test_clocks(string name);
    case (name)
      "reset_values": return 1_000;
      "access": return 5_000;
      "strobes": return 2_000;
      "unmapped": return 14_000;
      "handshake": return 4_000;
      "counters": return 10_000;
      "counter_wrap": return 1_000;
      "clear_race": return 9_000;
      "irq": return 2_000;
      "time_tick": return 40_000;
      "first_cycle": return 1_000;
      "reset_mid": return 4_000;
      "random": return 12_000;
      default: return 40_000;
    endcase
  endfunction

  // A test fails at three times its normal length, whatever it waits for
  localparam int unsigned WatchdogMargin = 3;

  `GBL_TB_TEST(reset_values)
  `GBL_TB_TEST(access)
  `GBL_TB_TEST(strobes)
  `GBL_TB_TEST(unmapped)
  `GBL_TB_TEST(handshake)
  `GBL_TB_TEST(counters)
  `GBL_TB_TEST(counter_wrap)
  `GBL_TB_TEST(clear_race)
  `GBL_TB_TEST(irq)
  `GBL_TB_TEST(time_tick)
  `GBL_TB_TEST(first_cycle)
  `GBL_TB_TEST(reset_mid)
  `GBL_TB_TEST(random)
`ifdef GBL_TB_ONLY
  `include "tb_only.svh"
`endif

  initial begin
    cycle            = 0;
    log_totals       = 1'b0;
    ref_clear_enable = 1'b1;
    aw_open          = 0;
    w_open           = 0;
    ar_open          = 0;
    select_build();
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "+TEST=<name> is required");
    if (!$value$plusargs("TIMEOUT_CYCLES=%d", watchdog_limit)) begin
      watchdog_limit = WatchdogMargin * test_clocks(test_name);
    end
    $display("tb_regs: build %s, test %s", build_name, test_name);

    reset_dut();
    test_go = 1'b1;
    #1;
    if (!test_claimed) $fatal(1, "unknown test %s", test_name);
    wait (test_done);

    repeat (5) @(negedge clk);
    $display("tb_regs: %0d clocks, watchdog at %0d", cycle, watchdog_limit);
    $display("TEST PASSED");
    $finish;
  end

endmodule
