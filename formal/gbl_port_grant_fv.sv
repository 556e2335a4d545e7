// Formal harness of gbl_port_arbiter: maintenance grant waits under full lookup load
//
// Two arbiters of the formal build's next-hop shape are proved side by side.
// The first has a free requester on its engine slot, as every table but
// next-hop copy A has. The second has gbl_mnt_share in front of its engine
// slot with both lock bits low, as gbl_top connects next-hop copy A for the
// dispatcher and the group engine. Lookup requests are free except that they
// never take more than 15 clocks in a row, which the reserved slot gives every
// table (gbl_lookup_order proves that of the lookup path). Initialization does
// not request, as after init_done. Every other requester is free and may drop
// or change its request at any clock.
//
// A request's wait counts the clocks in which it is held and not granted, and
// starts again when it is dropped. We assert that an engine, raw or scrubber
// request is chosen by the third free clock, so it waits at most 47 clocks,
// and that a request through the share waits at most 95 clocks: the request
// that the share has already passed on goes first, then ours. With
// RequestEarly the lookup asks a clock ahead and the grant leaves a register a
// clock after the choice, so each wait is one clock longer: 48 and 97.
module gbl_port_grant_fv
  import gbl_pkg::*;
#(
    parameter bit RequestEarly = 1'b0,
    localparam int unsigned Ports = 2,
    localparam int unsigned Depth = 16,
    localparam int unsigned Width = 8,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic         [Ports-1:0]             lk_req_i,
    input gbl_mnt_req_t [Ports-1:0][MntReqs-1:0] mnt_req_i,
    input gbl_mnt_req_t [      1:0]             share_req_i,
    input logic         [Ports-1:0][ Width-1:0] rdata_i
);

  localparam int unsigned BusyLimit = 15;
  localparam int unsigned FreeClocks = 3;
  localparam int unsigned GrantWait = FreeClocks * (BusyLimit + 1) + (RequestEarly ? 1 : 0);
  localparam int unsigned ShareWait = 2 * GrantWait;
  localparam int unsigned WaitWidth = 8;

  // Start in reset, then stay out of it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Requesters of each arbiter; the second's engine slot is the share
  gbl_mnt_req_t [Ports-1:0][MntReqs-1:0] arb_req;
  logic         [Ports-1:0][MntReqs-1:0] arb_gnt;
  gbl_mnt_rsp_t [Ports-1:0][MntReqs-1:0] arb_rsp;
  gbl_mnt_req_t                          share_arb_req;
  logic         [      1:0]              share_gnt;
  gbl_mnt_rsp_t [      1:0]              share_rsp;

  always_comb begin
    arb_req               = mnt_req_i;
    arb_req[1][MntEngine] = share_arb_req;
    for (int port = 0; port < Ports; port++) begin
      assume (!mnt_req_i[port][MntInit].valid);
    end
  end

  gbl_mnt_share u_share (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (share_req_i),
      .lock_i(2'b00),
      .gnt_o (share_gnt),
      .rsp_o (share_rsp),
      .req_o (share_arb_req),
      .gnt_i (arb_gnt[1][MntEngine]),
      .rsp_i (arb_rsp[1][MntEngine])
  );

  for (genvar port = 0; port < Ports; port++) begin : g_port
    logic                 sram_req;
    logic                 sram_we;
    logic                 sram_fill;
    logic [AddrBits-1:0]  sram_addr;
    logic [   Width-1:0]  sram_wdata;
    logic [WaitWidth-1:0] busy_q;

    gbl_port_arbiter #(
        .Depth       (Depth),
        .Width       (Width),
        .RequestEarly(RequestEarly)
    ) u_arbiter (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .lk_req_i    (lk_req_i[port]),
        .lk_we_i     (1'b0),
        .lk_addr_i   ('0),
        .lk_wdata_i  ('0),
        .mnt_req_i   (arb_req[port]),
        .mnt_gnt_o   (arb_gnt[port]),
        .mnt_rsp_o   (arb_rsp[port]),
        .sram_req_o  (sram_req),
        .sram_we_o   (sram_we),
        .sram_fill_o (sram_fill),
        .sram_addr_o (sram_addr),
        .sram_wdata_o(sram_wdata),
        .sram_rdata_i(rdata_i[port])
    );

    // Lookups leave one clock in 16 free
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q <= '0;
      end else begin
        busy_q <= lk_req_i[port] ? busy_q + 1'b1 : '0;
      end
    end

    always_comb begin
      assume (!lk_req_i[port] || (32'(busy_q) < BusyLimit));
    end

    // Engine, raw and scrubber waits
    for (genvar req = MntEngine; req < MntReqs; req++) begin : g_req
      logic [WaitWidth-1:0] wait_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_q <= '0;
        end else begin
          wait_q <= (arb_req[port][req].valid && !arb_gnt[port][req]) ? wait_q + 1'b1 : '0;
        end
      end

      always_comb begin
        if (rst_ni) begin
          a_grant_wait : assert (32'(wait_q) < GrantWait);
          a_grant_only_request : assert (!arb_gnt[port][req] || arb_req[port][req].valid);
        end
      end
    end
  end

  // Waits through the share
  for (genvar side = 0; side < 2; side++) begin : g_share
    logic [WaitWidth-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else begin
        wait_q <= (share_req_i[side].valid && !share_gnt[side]) ? wait_q + 1'b1 : '0;
      end
    end

    always_comb begin
      if (rst_ni) begin
        a_share_wait : assert (32'(wait_q) < ShareWait);
        a_share_grant_only_request : assert (!share_gnt[side] || share_req_i[side].valid);
      end
    end
  end

  // With RequestEarly a request chosen in one clock is granted in the next, so
  // every requester keeps asking until the grant, as a_request_held of the
  // arbiter's checker asserts of the requesters in gbl_top
  if (RequestEarly) begin : g_held
    logic [Ports-1:0][MntReqs-1:0] waiting_q;
    logic [      1:0]              share_waiting_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q       <= '0;
        share_waiting_q <= '0;
      end else begin
        for (int port = 0; port < Ports; port++) begin
          for (int req = 0; req < MntReqs; req++) begin
            waiting_q[port][req] <= mnt_req_i[port][req].valid && !arb_gnt[port][req];
          end
        end
        for (int side = 0; side < 2; side++) begin
          share_waiting_q[side] <= share_req_i[side].valid && !share_gnt[side];
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        for (int port = 0; port < Ports; port++) begin
          for (int req = 0; req < MntReqs; req++) begin
            assume (!waiting_q[port][req] || mnt_req_i[port][req].valid);
          end
        end
        for (int side = 0; side < 2; side++) begin
          assume (!share_waiting_q[side] || share_req_i[side].valid);
        end
      end
    end
  end

  // Reachability of the longest waits
  always_comb begin
    c_raw_long : cover (rst_ni && (g_port[0].g_req[MntRaw].wait_q == WaitWidth'(GrantWait - 1)));
    c_share_long : cover (rst_ni && (g_share[0].wait_q == WaitWidth'(ShareWait - 1)));
  end

endmodule
