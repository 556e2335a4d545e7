// Gable-ECMP top-level testbench

`include "dv/top/gbl_tb_pkg.svh"

module tb_top;

  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_tb_pkg::*;

  // Delays carry no unit, so the design needs no time scale; one unit is a picosecond in Verilator
  localparam int ClkPeriod = 3000;

  // Clock and cycle count
  logic   clk_i;
  logic   rst_ni = 1'b1;  // raised first, so the first reset is an edge
  longint cycle;

  initial begin
    clk_i = 1'b0;
    forever #(ClkPeriod / 2) clk_i = ~clk_i;
  end

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // Device ports
  logic                            key_valid_i;
  logic                            key_ready_o;
  gbl_key_t                        key_data_i;
  logic                            res_valid_o;
  logic                            res_ready_i;
  gbl_result_t                     res_data_o;
  logic        [    PortCount-1:0] port_live_i;
  logic                            s_axil_awvalid_i;
  logic                            s_axil_awready_o;
  logic        [AxilAddrWidth-1:0] s_axil_awaddr_i;
  logic        [              2:0] s_axil_awprot_i;
  logic                            s_axil_wvalid_i;
  logic                            s_axil_wready_o;
  logic        [AxilDataWidth-1:0] s_axil_wdata_i;
  logic        [              3:0] s_axil_wstrb_i;
  logic                            s_axil_bvalid_o;
  logic                            s_axil_bready_i;
  logic        [              1:0] s_axil_bresp_o;
  logic                            s_axil_arvalid_i;
  logic                            s_axil_arready_o;
  logic        [AxilAddrWidth-1:0] s_axil_araddr_i;
  logic        [              2:0] s_axil_arprot_i;
  logic                            s_axil_rvalid_o;
  logic                            s_axil_rready_i;
  logic        [AxilDataWidth-1:0] s_axil_rdata_o;
  logic        [              1:0] s_axil_rresp_o;
  logic                            cmd_tvalid_i;
  logic                            cmd_tready_o;
  logic        [ CmdDataWidth-1:0] cmd_tdata_i;
  logic                            cmd_tlast_i;
  logic                            cmd_tuser_i;
  logic                            cpl_tvalid_o;
  logic                            cpl_tready_i;
  logic        [ CmdDataWidth-1:0] cpl_tdata_o;
  logic                            cpl_tlast_o;
  logic                            cpl_tuser_o;
  logic                            irq_o;

  gbl_top u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .key_valid_i     (key_valid_i),
      .key_ready_o     (key_ready_o),
      .key_data_i      (key_data_i),
      .res_valid_o     (res_valid_o),
      .res_ready_i     (res_ready_i),
      .res_data_o      (res_data_o),
      .port_live_i     (port_live_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .cmd_tvalid_i    (cmd_tvalid_i),
      .cmd_tready_o    (cmd_tready_o),
      .cmd_tdata_i     (cmd_tdata_i),
      .cmd_tlast_i     (cmd_tlast_i),
      .cmd_tuser_i     (cmd_tuser_i),
      .cpl_tvalid_o    (cpl_tvalid_o),
      .cpl_tready_i    (cpl_tready_i),
      .cpl_tdata_o     (cpl_tdata_o),
      .cpl_tlast_o     (cpl_tlast_o),
      .cpl_tuser_o     (cpl_tuser_o),
      .irq_o           (irq_o)
  );

  // Run control
  string       test_name;
  int unsigned seed;
  longint      timeout_cycles;
  int          tb_errors = 0;
  int          max_errors;
  bit          verbose;

  function automatic void tb_error(string message);
    tb_errors++;
    $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  function automatic void tb_info(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic void tb_check(bit condition, string message);
    if (!condition) tb_error(message);
  endfunction

  // Every test runs in a process of its own, started when its name is given. Verilator inlines
  // every task into the calling process, so one dispatching process would hold all tests at once.
  // A test seeds its process as seed_process(100) would, from the seed read at start, so that no
  // test holds a copy of that function.
  bit test_go = 1'b0;
  bit test_claimed = 1'b0;
  bit test_done = 1'b0;

  `define GBL_TB_RUN(NAME) \
  initial begin \
    wait (test_go); \
    if (test_name == `"NAME`") begin \
      process::self().srandom(seed * 7919 + 100); \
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

  `include "dv/top/tb_bfm.svh"
  `include "dv/top/tb_checks.svh"
  `include "dv/top/tests_proto.svh"
  `include "dv/top/tb_cmds.svh"
  `include "dv/top/tests_lookup.svh"
  `include "dv/top/tests_route.svh"
  `include "dv/top/tests_inline.svh"
  `include "dv/top/tests_group.svh"
  `include "dv/top/tests_long.svh"
  `include "dv/top/tests_measure.svh"
  `include "dv/top/tests_churn.svh"
  `include "dv/top/tests_delete.svh"
  `include "dv/top/tests_rate.svh"
  `include "dv/top/tests_node_rate.svh"
  `include "dv/top/tests_lines.svh"
`ifdef GBL_TB_ONLY
  `include "tb_only.svh"
`endif

  task automatic tb_finish();
    tb_report();
    if (tb_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", tb_errors);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // Error limit and watchdog
  always @(posedge clk_i) begin
    if (tb_errors >= max_errors) begin
      $display("[%0d] too many errors, stopping", cycle);
      tb_report();
      $display("TEST FAILED: %0d errors", tb_errors);
      $fatal(1, "test %s failed", test_name);
    end
    if (cycle >= timeout_cycles) begin
      tb_errors++;
      $display("[%0d] ERROR: watchdog, test ran past %0d clocks", cycle, timeout_cycles);
      tb_report();
      $display("TEST FAILED: %0d errors", tb_errors);
      $fatal(1, "watchdog");
    end
  end

  // Test sequence
  initial begin : main
    tb_errors = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TIMEOUT_CYCLES=%d", timeout_cycles)) timeout_cycles = 4_000_000;
    if (!$value$plusargs("MAX_ERRORS=%d", max_errors)) max_errors = 20;
    verbose = $test$plusargs("VERBOSE");
    seed_process(0);
    bfm_configure();
    tb_info($sformatf("test %s seed %0d", test_name, seed));

    #1 rst_ni = 1'b0;
    repeat (4) @(posedge clk_i);

    // A few tests check the first clocks after reset themselves
    if (!proto_test_owns_reset(test_name)) begin
      reset_release();
      wait_init();
    end
    test_go = 1'b1;
    #1;
    if (test_claimed) wait (test_done);
    else tb_error($sformatf("unknown test %s", test_name));

    tb_finish();
  end

endmodule
