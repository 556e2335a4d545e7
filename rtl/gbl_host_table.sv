// Host table: two banks of four-way sets, one single-port table per way
//
// An IPv6 lookup asks for its set in every way of both banks in clock 1, and
// the RAM wrappers' registers read it in clock 2, so all eight tables are busy
// or free together and no maintenance input reaches a macro without a register
// between. A maintenance read's word leaves a register of its own before the
// ports, a clock after the wrapper gives it. The words return in clock 4, where the eight ways are compared with
// the key in one clock, and in clock 5 we pick the lowest hitting way and the
// first way with bad parity. Clock numbers count from the key handshake.
module gbl_host_table
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    localparam int unsigned SetWidth = (HostSets > 1) ? $clog2(HostSets) : 1,
    localparam int unsigned WayIdxWidth = $clog2(HostTables)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         lk_req_early_i,
    input  logic         [            1:0][SetWidth-1:0] lk_set_early_i,
    input  logic                                         lk_req_i,
    input  logic         [            1:0][SetWidth-1:0] lk_set_i,
    input  logic         [   VrfWidth-1:0]               lk_vrf_i,
    input  logic         [  AddrWidth-1:0]               lk_addr_i,
    input  gbl_mnt_req_t [ HostTables-1:0][ MntReqs-1:0] mnt_req_i,
    output logic         [ HostTables-1:0][ MntReqs-1:0] mnt_gnt_o,
    output gbl_mnt_rsp_t [ HostTables-1:0][ MntReqs-1:0] mnt_rsp_o,
    output logic                                         hit_o,
    output gbl_fwd_t                                     fwd_o,
    output logic                                         perr_o,
    output logic         [WayIdxWidth-1:0]               perr_way_o,
    output logic         [   SetWidth-1:0]               perr_set_o
);

  localparam int unsigned WayWidth = $bits(gbl_host_way_t);
  localparam int unsigned WordWidth = WayWidth + 1;
  localparam int unsigned WaysPerBank = HostTables / 2;

  // ---------------------------------------------------------------------------
  // Clocks 1 and 2: read every way
  // ---------------------------------------------------------------------------

  logic [HostTables-1:0][WordWidth-1:0] ram_rdata;

  for (genvar way = 0; way < HostTables; way++) begin : g_way
    logic                 arb_sram_req;
    logic                 arb_sram_we;
    logic                 arb_sram_fill;
    logic [ SetWidth-1:0] arb_sram_addr;
    logic [WordWidth-1:0] arb_sram_wdata;
    logic                 arb_sram_lanes;
    logic                 arb_sram_lane;
    logic [WordWidth-1:0] unused_arb_row_rdata;

    gbl_port_arbiter #(
        .Depth           (HostSets),
        .Width           (WordWidth),
        .RequestEarly    (1'b1),
        .ResponseRegister(1'b1)
    ) u_arbiter (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .lk_req_i       (lk_req_early_i),
        .lk_we_i        (1'b0),
        .lk_addr_i      (lk_set_early_i[way/WaysPerBank]),
        .lk_wdata_i     ('0),
        .mnt_req_i      (mnt_req_i[way]),
        .mnt_gnt_o      (mnt_gnt_o[way]),
        .mnt_rsp_o      (mnt_rsp_o[way]),
        .mnt_row_rdata_o(unused_arb_row_rdata),
        .sram_req_o     (arb_sram_req),
        .sram_we_o      (arb_sram_we),
        .sram_fill_o    (arb_sram_fill),
        .sram_addr_o    (arb_sram_addr),
        .sram_lanes_o   (arb_sram_lanes),
        .sram_lane_o    (arb_sram_lane),
        .sram_wdata_o   (arb_sram_wdata),
        .sram_rdata_i   (ram_rdata[way])
    );

    gbl_sram_sp #(
        .Depth       (HostSets),
        .Width       (WordWidth),
        .RequestEarly(1'b1)
    ) u_sram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (arb_sram_req),
        .we_i   (arb_sram_we),
        .fill_i (arb_sram_fill),
        .addr_i (arb_sram_addr),
        .lanes_i(arb_sram_lanes),
        .lane_i (arb_sram_lane),
        .wdata_i(arb_sram_wdata),
        .rdata_o(ram_rdata[way])
    );
  end

  // ---------------------------------------------------------------------------
  // Clocks 3 and 4: key beside the read
  // ---------------------------------------------------------------------------

  logic                               read_c3;
  logic                               read_c4;
  logic                               read_c5;
  logic [          1:0][SetWidth-1:0] set_c3;
  logic [          1:0][SetWidth-1:0] set_c4;
  logic [          1:0][SetWidth-1:0] set_c5;
  logic [ VrfWidth-1:0]               vrf_c3;
  logic [ VrfWidth-1:0]               vrf_c4;
  logic [AddrWidth-1:0]               addr_c3;
  logic [AddrWidth-1:0]               addr_c4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_c3 <= 1'b0;
      read_c4 <= 1'b0;
      read_c5 <= 1'b0;
    end else begin
      read_c3 <= lk_req_i;
      read_c4 <= read_c3;
      read_c5 <= read_c4;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_c3  <= '0;
      vrf_c3  <= '0;
      addr_c3 <= '0;
    end else if (lk_req_i) begin
      set_c3  <= lk_set_i;
      vrf_c3  <= lk_vrf_i;
      addr_c3 <= lk_addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_c4  <= '0;
      vrf_c4  <= '0;
      addr_c4 <= '0;
    end else if (read_c3) begin
      set_c4  <= set_c3;
      vrf_c4  <= vrf_c3;
      addr_c4 <= addr_c3;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock 4: compare eight ways
  // ---------------------------------------------------------------------------

  logic     [HostTables-1:0] way_hit_c4;
  logic     [HostTables-1:0] way_bad_c4;
  logic     [HostTables-1:0] way_hit_c5;
  logic     [HostTables-1:0] way_bad_c5;
  gbl_fwd_t [HostTables-1:0] way_fwd_c5;

  // Valid, VRF and address sit above the forwarding index
  for (genvar way = 0; way < HostTables; way++) begin : g_compare
    assign way_hit_c4[way] = ram_rdata[way][WayWidth-1:FwdWidth] == {1'b1, vrf_c4, addr_c4};
    assign way_bad_c4[way] = ^ram_rdata[way];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_hit_c5 <= '0;
      way_bad_c5 <= '0;
    end else begin
      way_hit_c5 <= read_c4 ? way_hit_c4 : '0;
      way_bad_c5 <= read_c4 ? way_bad_c4 : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_fwd_c5 <= '0;
      set_c5     <= '0;
    end else if (read_c4) begin
      for (int way = 0; way < HostTables; way++) begin
        way_fwd_c5[way] <= ram_rdata[way][FwdWidth-1:0];
      end
      set_c5 <= set_c4;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock 5: lowest hit and first bad way
  // ---------------------------------------------------------------------------

  // Only a raw write can put one route in two ways; the lowest way then wins
  logic                       hit_c5;
  gbl_fwd_t                   fwd_c5;
  logic                       bad_c5;
  logic     [WayIdxWidth-1:0] bad_way_c5;

  always_comb begin
    hit_c5     = 1'b0;
    fwd_c5     = '0;
    bad_c5     = 1'b0;
    bad_way_c5 = '0;
    for (int way = HostTables - 1; way >= 0; way--) begin
      if (way_hit_c5[way]) begin
        hit_c5 = 1'b1;
        fwd_c5 = way_fwd_c5[way];
      end
      if (way_bad_c5[way]) begin
        bad_c5     = 1'b1;
        bad_way_c5 = WayIdxWidth'(way);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o  <= 1'b0;
      perr_o <= 1'b0;
    end else begin
      hit_o  <= hit_c5;
      perr_o <= bad_c5;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_o      <= '0;
      perr_way_o <= '0;
      perr_set_o <= '0;
    end else if (read_c5) begin
      fwd_o      <= fwd_c5;
      perr_way_o <= bad_way_c5;
      perr_set_o <= set_c5[bad_way_c5[WayIdxWidth-1]];
    end
  end

  // The stages above are built for the wrapper's read latency
  if (SramReadLatency != 2) begin : g_read_latency
    $error("the read stages are built for a read latency of two clocks");
  end

endmodule
