// Formal harness of gbl_route_engine: every route command completes in time
//
// The route engine runs as built: walk, plan, back end, node and result
// copiers, reconversion and reclaim walk. The commands, the completion ready
// and every word the tables return are free inputs, so the proof holds for any
// table contents, parity errors included. The allocator is a model that
// accepts one request at a time and answers it within alloc_limit_i clocks,
// and takes a free within free_limit_i clocks. Both limits are free inputs
// held from reset, so the assertion covers any allocator answer time up to
// 255 clocks. No proof covers the real allocator's answer time.
//
// The root table grants a held request within GrantWait clocks, the wait that
// gbl_port_grant prove gives, since the engine has that port alone. Every
// other port of the engine reaches its table through the route unit's share
// with the allocator, whose locked read-modify-write can pass two accesses
// ahead, so those grants come within ShareWait, three early-choice waits of
// gbl_port_grant prove_early. Read data returns two clocks after its grant.
// Every admitted lookup retires ClkFifoWrite clocks after its admission, as
// gbl_lookup_order pipe proves, so every drain mark passes within that time.
//
// Commands come at any time. We track one that the engine accepts while it
// holds no other, its back end is idle and no reclaim walk runs. The next
// command may then be accepted and walk while the tracked one builds and
// commits, and its walk reads go ahead of the copies on every bank. We assert
// that the tracked completion is offered within the bound of its class after
// the accept, and that a table request stays up, unchanged, until its grant.
module gbl_route_bound_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
#(
    parameter int unsigned GrantWait = 48,
    parameter int unsigned EarlyWait = GrantWait + 1,
    parameter int unsigned ShareWait = 3 * EarlyWait,
    parameter int unsigned DrainWait = ClkFifoWrite,
    parameter bit          GrantNow  = 1'b0
) (
    input logic                                        clk_i,
    input logic                                        cmd_valid_i,
    input gbl_eng_cmd_t                                cmd_i,
    input logic                                        cpl_ready_i,
    input logic                                        admit_step_i,
    input logic           [Levels:0]                   mnt_gnt_i,
    input logic           [Levels:0][MntDataWidth-1:0] mnt_rdata_i,
    input logic                                        alloc_done_i,
    input gbl_alloc_rsp_t                              alloc_rsp_i,
    input logic                                        free_ready_i,
    input logic           [     7:0]                   alloc_limit_i,
    input logic           [     7:0]                   free_limit_i
);

  localparam int unsigned CountWidth = 16;
  localparam int unsigned WaitWidth = 9;
  localparam int unsigned Ports = Levels + 1;

  // Completion bounds, as in the interface specification. An access is a
  // grant wait, the read latency and the clocks to issue the next one.
  localparam int unsigned Access = ShareWait + 4;
  localparam int unsigned JobAccesses = 2 * ChildBits + 4;
  localparam int unsigned SlotCount = Levels + 2;
  localparam int unsigned WalkPart = 2 + Levels * (Access + 2);
  localparam int unsigned JobPart = JobAccesses * Access + 4;
  localparam int unsigned CommitPart = DrainWait + 2 * Access + 4;
  // The next command walks once, and again after each commit of the tracked
  // one (three at most), one read of each level a pass, and each read can
  // hold back one access of the tracked command
  localparam int unsigned FollowPart = 4 * Levels * Access;
  localparam int unsigned BoundModify = WalkPart + 4 + CommitPart + JobPart + 4 + FollowPart;
  localparam int unsigned BoundAddBase = WalkPart + 8 + JobPart + CommitPart + 4 + FollowPart;
  localparam int unsigned ReconvertBase = 8 + ChildBits * Access + JobPart + 2 * DrainWait +
      2 * Access;
  localparam int unsigned SecondBase = JobPart + CommitPart + 2;
  localparam int unsigned SurveyBase = (Levels - 1) * (ChildBits * Access + 8);
  localparam int unsigned BoundDeleteBase = BoundAddBase + ReconvertBase + SecondBase + SurveyBase;

  // Allocations and frees an add or a delete may wait for, with a plan
  // fallback counted twice
  localparam int unsigned AddAllocs = 2 * SlotCount;
  localparam int unsigned AddFrees = SlotCount;
  localparam int unsigned DeleteAllocs = AddAllocs + 2;
  localparam int unsigned DeleteFrees = AddFrees + 2;

  typedef enum logic [1:0] {
    ClassAdd    = 2'd0,
    ClassDelete = 2'd1,
    ClassModify = 2'd2,
    ClassPrune  = 2'd3
  } class_e;

  // Start in reset, then stay out of it
  logic first_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_ni = !first_q;

  // Allocator limits held from reset
  logic [7:0] alloc_limit_q;
  logic [7:0] free_limit_q;

  always_ff @(posedge clk_i) begin
    alloc_limit_q <= alloc_limit_i;
    free_limit_q  <= free_limit_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (alloc_limit_i == alloc_limit_q);
      assume (free_limit_i == free_limit_q);
    end
    assume (alloc_limit_i != '0);
    assume (free_limit_i != '0);
  end

  // Drain counts: a lookup retires exactly DrainWait clocks after admission
  logic [     CountWidth-1:0] admit_total_q;
  logic [      DrainWait-1:0] admit_shift_q;
  logic [DrainCountWidth-1:0] admit_count;
  logic [DrainCountWidth-1:0] retire_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_total_q <= '0;
      admit_shift_q <= '0;
    end else begin
      admit_total_q <= admit_total_q + CountWidth'(admit_step_i);
      admit_shift_q <= {admit_shift_q[DrainWait-2:0], admit_step_i};
    end
  end

  assign admit_count  = DrainCountWidth'(admit_total_q);
  assign retire_count = admit_count - DrainCountWidth'($countones(admit_shift_q));

  // Unit under proof
  logic                      cmd_ready;
  logic                      cpl_valid;
  gbl_eng_cpl_t              cpl;
  logic                      alloc_valid;
  logic                      alloc_ready;
  gbl_alloc_req_t            alloc_req;
  logic                      free_valid;
  gbl_free_t                 free;
  gbl_mnt_req_t   [Levels:0] mnt_req;
  logic           [Levels:0] mnt_lock;
  gbl_mnt_rsp_t   [Levels:0] mnt_rsp;
  gbl_perr_t                 perr;
  logic           [    31:0] leak_count;
  logic                      cmd_valid;
  gbl_node_line_t [Levels-1:0] node_line_rdata;

  // A node bank's line response is its free read data, one row a line here
  for (genvar level = 0; level < Levels; level++) begin : g_line
    assign node_line_rdata[level] = NodeLineWidth'(mnt_rdata_i[level]);
  end

  gbl_route_engine u_engine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd_i),
      .cpl_valid_o   (cpl_valid),
      .cpl_ready_i   (cpl_ready_i),
      .cpl_o         (cpl),
      .admit_count_i (admit_count),
      .retire_count_i(retire_count),
      .alloc_valid_o (alloc_valid),
      .alloc_ready_i (alloc_ready),
      .alloc_req_o   (alloc_req),
      .alloc_done_i  (alloc_done_i),
      .alloc_rsp_i   (alloc_rsp_i),
      .free_valid_o  (free_valid),
      .free_ready_i  (free_ready_i),
      .free_o        (free),
      .mnt_req_o     (mnt_req),
      .mnt_lock_o    (mnt_lock),
      .mnt_gnt_i     (mnt_gnt_i),
      .mnt_rsp_i     (mnt_rsp),
      .res_row_wdata_o(),
      .res_row_rdata_i(gbl_result_row_t'(mnt_rdata_i[Levels])),
      .node_line_wdata_o(),
      .node_line_rdata_i(node_line_rdata),
      .perr_o        (perr),
      .leak_count_o  (leak_count)
  );

  logic unused_outputs;
  assign unused_outputs = ^{cpl, perr, leak_count, mnt_lock};

  // ---------------------------------------------------------------------------
  // Commands, and the tracked one
  // ---------------------------------------------------------------------------

  logic engine_idle;
  logic busy_q;
  logic accept;

  assign engine_idle = cmd_ready && (4'(u_engine.u_update.state_q) == 4'd0)
      && !u_engine.reclaim_busy && !u_engine.reconvert_busy;
  assign cmd_valid = cmd_valid_i;
  assign accept = cmd_valid && cmd_ready && engine_idle && !busy_q;

  always_comb begin
    assume (cmd_i.hdr.opcode inside {OpRouteAdd, OpRouteDelete, OpRouteModify, OpRoutePrune});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (accept) begin
      busy_q <= 1'b1;
    end else if (cpl_valid && cpl_ready_i) begin
      busy_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Table ports
  // ---------------------------------------------------------------------------

  logic         [Ports-1:0]                req_valid;
  logic         [Ports-1:0]                req_read;
  logic         [Ports-1:0]                read_c1_q;
  logic         [Ports-1:0]                read_c2_q;
  logic         [Ports-1:0]                waiting;
  logic         [Ports-1:0][WaitWidth-1:0] wait_q;
  logic         [Ports-1:0]                held_q;
  gbl_mnt_req_t [Ports-1:0]                req_q;

  for (genvar port = 0; port < Ports; port++) begin : g_port
    localparam int unsigned Limit = (port == 0) ? GrantWait : ShareWait;

    assign req_valid[port]      = mnt_req[port].valid;
    assign req_read[port]       = mnt_req[port].valid && !mnt_req[port].we;
    assign waiting[port]        = req_valid[port] && !mnt_gnt_i[port];
    assign mnt_rsp[port].rvalid = read_c2_q[port];
    assign mnt_rsp[port].rdata  = mnt_rdata_i[port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_c1_q[port] <= 1'b0;
        read_c2_q[port] <= 1'b0;
        wait_q[port]    <= '0;
        held_q[port]    <= 1'b0;
      end else begin
        read_c1_q[port] <= mnt_gnt_i[port] && req_read[port];
        read_c2_q[port] <= read_c1_q[port];
        wait_q[port]    <= waiting[port] ? wait_q[port] + 1'b1 : '0;
        held_q[port]    <= waiting[port];
      end
    end

    always_ff @(posedge clk_i) begin
      req_q[port] <= mnt_req[port];
    end

    // A grant only for a held request, and a held request waits less than its limit
    always_comb begin
      assume (!mnt_gnt_i[port] || req_valid[port]);
      assume (!waiting[port] || (32'(wait_q[port]) < Limit - 1));
      if (GrantNow) begin
        assume (!waiting[port]);
      end
    end

    // The engine never sets the fill bit, whose flop the synthesis script
    // leaves free in the model, so the check leaves it out
    always_comb begin
      if (rst_ni) begin
        a_hold :
        assert (!held_q[port] || ({mnt_req[port].valid, mnt_req[port].we, mnt_req[port].addr, mnt_req[port].wdata} ==
            {req_q[port].valid, req_q[port].we, req_q[port].addr, req_q[port].wdata}));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocator model
  // ---------------------------------------------------------------------------

  logic                 alloc_open_q;
  gbl_alloc_req_t       alloc_open_req_q;
  logic           [7:0] alloc_wait_q;
  logic                 free_waiting;
  logic           [7:0] free_wait_q;

  assign alloc_ready = !alloc_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_open_q <= 1'b0;
      alloc_wait_q <= '0;
    end else if (alloc_valid && alloc_ready) begin
      alloc_open_q <= 1'b1;
      alloc_wait_q <= 8'd1;
    end else if (alloc_done_i) begin
      alloc_open_q <= 1'b0;
      alloc_wait_q <= '0;
    end else if (alloc_open_q) begin
      alloc_wait_q <= alloc_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid && alloc_ready) begin
      alloc_open_req_q <= alloc_req;
    end
  end

  // An answer only to an open request, within the limit, and the reserve
  // block whole only for a result request that may take the reserve
  always_comb begin
    assume (!alloc_done_i || alloc_open_q);
    assume (!alloc_open_q || alloc_done_i || (alloc_wait_q < alloc_limit_q));
    assume (!alloc_done_i || !alloc_rsp_i.whole ||
        (alloc_open_req_q.reserve && !alloc_open_req_q.held &&
        (alloc_open_req_q.pool == PoolIdWidth'(PoolResult))));
  end

  assign free_waiting = free_valid && !free_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_wait_q <= '0;
    end else begin
      free_wait_q <= free_waiting ? free_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (!free_waiting || (free_wait_q + 8'd1 < free_limit_q));
  end

  // ---------------------------------------------------------------------------
  // Completion bounds
  // ---------------------------------------------------------------------------

  class_e                  class_q;
  logic   [CountWidth-1:0] elapsed_q;
  logic   [          31:0] bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
    end else if (accept) begin
      elapsed_q <= CountWidth'(1);
    end else if (busy_q && !cpl_valid && (elapsed_q != '1)) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      unique case (cmd_i.hdr.opcode)
        OpRouteAdd:    class_q <= ClassAdd;
        OpRouteDelete: class_q <= ClassDelete;
        OpRouteModify: class_q <= ClassModify;
        default:       class_q <= ClassPrune;
      endcase
    end
  end

  always_comb begin
    unique case (class_q)
      ClassModify: bound = BoundModify;
      ClassAdd:
      bound = BoundAddBase + AddAllocs * 32'(alloc_limit_q) + AddFrees * 32'(free_limit_q);
      default:
      bound = BoundDeleteBase + DeleteAllocs * 32'(alloc_limit_q) + DeleteFrees * 32'(free_limit_q);
    endcase
  end

  // The count stops once the completion is offered, so this holds the
  // offer within the bound
  always_comb begin
    if (rst_ni && busy_q) begin
      a_bound : assert (32'(elapsed_q) <= bound);
    end
  end

  // Each class reaches its completion
  always_comb begin
    if (rst_ni) begin
      c_add : cover (busy_q && cpl_valid && (class_q == ClassAdd) && (cpl.status == StOk));
      c_delete : cover (busy_q && cpl_valid && (class_q == ClassDelete) && (cpl.status == StOk));
      c_modify : cover (busy_q && cpl_valid && (class_q == ClassModify) && (cpl.status == StOk));
      c_prune : cover (busy_q && cpl_valid && (class_q == ClassPrune) && (cpl.status == StOk));
    end
  end

endmodule
