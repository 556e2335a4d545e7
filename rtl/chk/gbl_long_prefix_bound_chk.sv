// Completion bound of gbl_long_prefix_engine
// A command must be completed within BoundClocks of its accept, plus every
// clock in which one of its table requests waits longer than the grant
// proofs allow (48 clocks on the ternary table and 49 on a host way, whose
// port is chosen a clock early), as during initialization. The formal harness
// formal/gbl_long_prefix_bound_fv.sv proves the bound with those waits.

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
// verilator lint_off UNUSEDSIGNAL
module gbl_long_prefix_bound_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned GrantWait = 48,
    parameter int unsigned EarlyWait = GrantWait + 1,
    // Ternary scan, one-move search, eight walk steps and nine writes
    localparam int unsigned ScanStay = GrantWait * TernaryEntries + 2,
    localparam int unsigned ReadStay = (ScanStay > EarlyWait + 3) ? ScanStay : EarlyWait + 3,
    localparam int unsigned ProbeStay = HostTables + (HostTables / 2) * EarlyWait + 4,
    localparam int unsigned BoundClocks = ReadStay + ProbeStay + 8 * (EarlyWait + 6) +
        9 * (EarlyWait + 1) + 5
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          cmd_valid_i,
    input logic                          cmd_ready_o,
    input logic                          cpl_valid_o,
    input gbl_mnt_req_t [HostTables-1:0] host_req_o,
    input logic         [HostTables-1:0] host_gnt_i,
    input gbl_mnt_req_t                  ternary_req_o,
    input logic                          ternary_gnt_i
);

  localparam int unsigned CountWidth = 16;
  localparam int unsigned WaitWidth = 16;

  logic                                 busy_q;
  logic [CountWidth-1:0]                elapsed_q;
  logic [CountWidth-1:0]                excess_q;
  logic [HostTables-1:0][WaitWidth-1:0] host_wait_q;
  logic [ WaitWidth-1:0]                ternary_wait_q;
  logic                                 over_limit;

  // Waits of every request, and clocks past the proved waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_wait_q    <= '0;
      ternary_wait_q <= '0;
    end else begin
      for (int way = 0; way < HostTables; way++) begin
        host_wait_q[way] <= (host_req_o[way].valid && !host_gnt_i[way]) ?
            host_wait_q[way] + 1'b1 : '0;
      end
      ternary_wait_q <= (ternary_req_o.valid && !ternary_gnt_i) ? ternary_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    over_limit = ternary_req_o.valid && !ternary_gnt_i && (32'(ternary_wait_q) >= GrantWait - 1);
    for (int way = 0; way < HostTables; way++) begin
      if (host_req_o[way].valid && !host_gnt_i[way] &&
          (32'(host_wait_q[way]) >= EarlyWait - 1)) begin
        over_limit = 1'b1;
      end
    end
  end

  // Clocks from the accept to the completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      elapsed_q <= '0;
      excess_q  <= '0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      busy_q    <= 1'b1;
      elapsed_q <= CountWidth'(1);
      excess_q  <= '0;
    end else if (busy_q && !cpl_valid_o) begin
      elapsed_q <= elapsed_q + 1'b1;
      if (over_limit) begin
        excess_q <= excess_q + 1'b1;
      end
    end else if (cpl_valid_o) begin
      busy_q <= 1'b0;
    end
  end

  a_cpl_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && cpl_valid_o |-> 32'(elapsed_q) <= BoundClocks + 32'(excess_q))
  else $error("long-prefix command completed after %0d clocks, over its bound", elapsed_q);

endmodule

bind gbl_long_prefix_engine gbl_long_prefix_bound_chk u_bound_chk (.*);
