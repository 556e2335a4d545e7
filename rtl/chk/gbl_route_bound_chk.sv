// Completion bounds of gbl_route_engine
// A command that the engine accepts while it holds no other, with the back end
// idle and no reclaim walk, must be completed within the bound of its class
// after its accept, plus every clock
// in which the engine waits for the allocator, every clock in which a free
// waits, and every clock in which a table request waits longer than the waits
// the formal harness takes (48 clocks on the root table and 147 through the
// route unit's share elsewhere), as during initialization. The formal harness
// formal/gbl_route_bound_fv.sv states the same bounds with a bounded allocator.

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
// verilator lint_off UNUSEDSIGNAL
module gbl_route_bound_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
#(
    parameter int unsigned GrantWait = 48,
    parameter int unsigned EarlyWait = GrantWait + 1,
    parameter int unsigned ShareWait = 3 * EarlyWait,
    parameter int unsigned DrainWait = ClkFifoWrite,
    // Walk, jobs, commits and the reconversion, in table accesses
    localparam int unsigned Access = ShareWait + 4,
    localparam int unsigned JobPart = (2 * ChildBits + 4) * Access + 4,
    localparam int unsigned WalkPart = 2 + Levels * (Access + 2),
    localparam int unsigned CommitPart = DrainWait + 2 * Access + 4,
    // Walk passes of the next command, which read ahead of the copies
    localparam int unsigned FollowPart = 4 * Levels * Access,
    // Surveys of a removal, one array a level up to the root's, one read a node
    localparam int unsigned SurveyPart = (Levels - 1) * (ChildBits * Access + 8),
    localparam int unsigned BoundModify = WalkPart + 4 + CommitPart + JobPart + 4 + FollowPart,
    localparam int unsigned BoundAdd = WalkPart + 8 + JobPart + CommitPart + 4 + FollowPart,
    localparam int unsigned BoundDelete = BoundAdd + 8 + ChildBits * Access + JobPart +
        2 * DrainWait + 2 * Access + JobPart + CommitPart + 2 + SurveyPart
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    cmd_valid_i,
    input logic                    cmd_ready_o,
    input gbl_eng_cmd_t            cmd_i,
    input logic                    cpl_valid_o,
    input logic                    cpl_ready_i,
    input logic                    alloc_valid_o,
    input logic                    alloc_ready_i,
    input logic                    alloc_done_i,
    input logic                    free_valid_o,
    input logic                    free_ready_i,
    input gbl_mnt_req_t [Levels:0] mnt_req_o,
    input logic         [Levels:0] mnt_gnt_i,
    input logic                    engine_idle
);

  localparam int unsigned CountWidth = 32;
  localparam int unsigned WaitWidth = 16;

  logic                                 busy_q;
  logic [CountWidth-1:0]                elapsed_q;
  logic [CountWidth-1:0]                excess_q;
  logic [CountWidth-1:0]                bound_q;
  logic [CountWidth-1:0]                alloc_open_q;
  logic [      Levels:0][WaitWidth-1:0] wait_q;
  logic                                 over_limit;
  logic                                 alloc_waiting;
  logic                                 accept;

  assign accept = cmd_valid_i && cmd_ready_o;

  // Waits of every table request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int port = 0; port <= Levels; port++) begin
        wait_q[port] <= (mnt_req_o[port].valid && !mnt_gnt_i[port]) ? wait_q[port] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    over_limit = 1'b0;
    for (int port = 0; port <= Levels; port++) begin
      if (mnt_req_o[port].valid && !mnt_gnt_i[port] &&
          (32'(wait_q[port]) >= ((port == 0) ? GrantWait : ShareWait) - 1)) begin
        over_limit = 1'b1;
      end
    end
  end

  // Allocations asked and not yet answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_open_q <= '0;
    end else begin
      alloc_open_q <= alloc_open_q + CountWidth'(alloc_valid_o && alloc_ready_i)
          - CountWidth'(alloc_done_i);
    end
  end

  assign alloc_waiting = alloc_valid_o || (alloc_open_q != '0);

  // Clocks from the accept to the completion. Only a command accepted with
  // nothing else in the engine is tracked, so the completion that follows is
  // its own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      elapsed_q <= '0;
      excess_q  <= '0;
      bound_q   <= '0;
    end else if (accept && engine_idle && !busy_q) begin
      busy_q    <= 1'b1;
      elapsed_q <= CountWidth'(1);
      excess_q  <= '0;
      unique case (cmd_i.hdr.opcode)
        OpRouteAdd:    bound_q <= CountWidth'(BoundAdd);
        OpRouteModify: bound_q <= CountWidth'(BoundModify);
        default:       bound_q <= CountWidth'(BoundDelete);
      endcase
    end else if (busy_q && cpl_valid_o && cpl_ready_i) begin
      busy_q <= 1'b0;
    end else if (busy_q && !cpl_valid_o) begin
      elapsed_q <= elapsed_q + 1'b1;
      if (over_limit || alloc_waiting || (free_valid_o && !free_ready_i)) begin
        excess_q <= excess_q + 1'b1;
      end
    end
  end

  a_cpl_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && cpl_valid_o |-> elapsed_q <= bound_q + excess_q)
  else $error("route command completed after %0d clocks, over its bound", elapsed_q);

endmodule

bind gbl_route_engine gbl_route_bound_chk u_bound_chk (
    .*,
    .engine_idle(u_update.state_q == u_update.UpdIdle && !u_reclaim.busy_o && !u_reconvert.busy_o)
);
