// Formal harness of gbl_long_prefix_engine: every command completes in time
//
// The command, the completion ready, the drain count and every word the
// tables return are free inputs, so the proof holds for any table contents,
// parity errors included. The table ports grant a held request within the
// waits that gbl_port_grant proves: at most EarlyWait - 1 clocks without a
// grant on a host table way, whose port is chosen a clock early (task
// prove_early), and at most GrantWait - 1 on the ternary table (task prove).
// A read returns three clocks after its grant on a host way and two on the
// ternary table, as gbl_port_arbiter and the host table's response register
// make it. No proof covers that latency here either. We assert that the
// engine offers its completion within Bound clocks of the clock that accepted
// the command, within BoundUnmoved when it moved no resident, and that a
// table request stays up, unchanged, until its grant.
// With GrantNow set, as in the cover task, every request is granted at once.
//
// The helper assertions below are the induction's invariant. Each engine
// state has a latest clock of entry, counted from the accept, and a longest
// stay, and each stay is bounded by the grant waits of the reads or the write
// it holds.
module gbl_long_prefix_bound_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned GrantWait = 48,
    parameter int unsigned EarlyWait = GrantWait + 1,
    parameter bit          GrantNow  = 1'b0
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 cmd_valid_i,
    input gbl_eng_cmd_t                                         cmd_i,
    input logic                                                 cpl_ready_i,
    input logic         [DrainCountWidth-1:0]                   admit_count_i,
    input logic         [     HostTables-1:0]                   host_gnt_i,
    input logic         [     HostTables-1:0][MntDataWidth-1:0] host_rdata_i,
    input logic                                                 ternary_gnt_i,
    input logic         [   MntDataWidth-1:0]                   ternary_rdata_i
);

  localparam int unsigned Ways = HostTables / 2;
  localparam int unsigned MaxMoves = 8;
  localparam int unsigned CountWidth = 12;
  localparam int unsigned WaitWidth = 8;
  localparam int unsigned TableIdx = $clog2(HostTables + 1);
  localparam logic [TableIdx-1:0] TernaryTable = TableIdx'(HostTables);

  // Stays and entries, in clocks from the accept
  localparam int unsigned HostReadStay = EarlyWait + 3;
  localparam int unsigned ScanStay = GrantWait * TernaryEntries + 2;
  localparam int unsigned ReadStay = (HostReadStay > ScanStay) ? HostReadStay : ScanStay;
  localparam int unsigned ProbeReadFirst = HostTables;
  localparam int unsigned ProbeStay = ProbeReadFirst + Ways * EarlyWait + 4;
  localparam int unsigned WalkStep = EarlyWait + 6;
  localparam int unsigned WriteStep = EarlyWait + 1;
  localparam int unsigned DecideEntry = 3 + ReadStay;
  localparam int unsigned PickBase = DecideEntry + 1 + ProbeStay;
  localparam int unsigned BoundUnmoved = DecideEntry + 1 + EarlyWait;
  localparam int unsigned Bound = PickBase + WalkStep * MaxMoves + WriteStep * (MaxMoves + 1) + 1;

  // Engine states
  localparam logic [3:0] EngIdle = 4'd0;
  localparam logic [3:0] EngHash = 4'd1;
  localparam logic [3:0] EngRead = 4'd2;
  localparam logic [3:0] EngDecide = 4'd3;
  localparam logic [3:0] EngProbe = 4'd4;
  localparam logic [3:0] EngWalkHash = 4'd5;
  localparam logic [3:0] EngWalkRead = 4'd6;
  localparam logic [3:0] EngWalkPick = 4'd7;
  localparam logic [3:0] EngMoveLoad = 4'd8;
  localparam logic [3:0] EngWrite = 4'd9;
  localparam logic [3:0] EngDone = 4'd10;

  // Probe states
  localparam logic [1:0] ProbeIdle = 2'd0;
  localparam logic [1:0] ProbeHash = 2'd1;
  localparam logic [1:0] ProbeRead = 2'd2;
  localparam logic [1:0] ProbeDone = 2'd3;

  // Start in reset, then stay out of it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Unit under proof
  logic                          cmd_ready;
  logic                          cpl_valid;
  gbl_eng_cpl_t                  cpl;
  gbl_mnt_req_t [HostTables-1:0] host_req;
  gbl_mnt_rsp_t [HostTables-1:0] host_rsp;
  gbl_mnt_req_t                  ternary_req;
  gbl_mnt_rsp_t                  ternary_rsp;
  gbl_perr_t                     perr;

  gbl_long_prefix_engine u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready),
      .cmd_i        (cmd_i),
      .cpl_valid_o  (cpl_valid),
      .cpl_ready_i  (cpl_ready_i),
      .cpl_o        (cpl),
      .admit_count_i(admit_count_i),
      .host_req_o   (host_req),
      .host_gnt_i   (host_gnt_i),
      .host_rsp_i   (host_rsp),
      .ternary_req_o(ternary_req),
      .ternary_gnt_i(ternary_gnt_i),
      .ternary_rsp_i(ternary_rsp),
      .perr_o       (perr)
  );

  logic unused_outputs;
  assign unused_outputs = ^{cpl, perr};

  // Table ports
  logic [HostTables-1:0] host_valid;
  logic [HostTables-1:0] host_read;
  logic [HostTables-1:0] host_c1_q;
  logic [HostTables-1:0] host_c2_q;
  logic [HostTables-1:0] host_c3_q;
  logic                  ternary_c1_q;
  logic                  ternary_c2_q;

  for (genvar way = 0; way < HostTables; way++) begin : g_host
    assign host_valid[way]      = host_req[way].valid;
    assign host_read[way]       = host_req[way].valid && !host_req[way].we;
    assign host_rsp[way].rvalid = host_c3_q[way];
    assign host_rsp[way].rdata  = host_rdata_i[way];
  end

  assign ternary_rsp.rvalid = ternary_c2_q;
  assign ternary_rsp.rdata  = ternary_rdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_c1_q    <= '0;
      host_c2_q    <= '0;
      host_c3_q    <= '0;
      ternary_c1_q <= 1'b0;
      ternary_c2_q <= 1'b0;
    end else begin
      host_c1_q    <= host_gnt_i & host_read;
      host_c2_q    <= host_c1_q;
      host_c3_q    <= host_c2_q;
      ternary_c1_q <= ternary_gnt_i && ternary_req.valid && !ternary_req.we;
      ternary_c2_q <= ternary_c1_q;
    end
  end

  // A grant only for a held request, and a held request waits less than its limit
  logic [HostTables-1:0][WaitWidth-1:0] host_wait_q;
  logic [ WaitWidth-1:0]                ternary_wait_q;
  logic [HostTables-1:0]                host_waiting;
  logic                                 ternary_waiting;

  assign host_waiting    = host_valid & ~host_gnt_i;
  assign ternary_waiting = ternary_req.valid && !ternary_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_wait_q    <= '0;
      ternary_wait_q <= '0;
    end else begin
      for (int way = 0; way < HostTables; way++) begin
        host_wait_q[way] <= host_waiting[way] ? host_wait_q[way] + 1'b1 : '0;
      end
      ternary_wait_q <= ternary_waiting ? ternary_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    assume ((host_gnt_i & ~host_valid) == '0);
    assume (!ternary_gnt_i || ternary_req.valid);
    for (int way = 0; way < HostTables; way++) begin
      assume (!host_waiting[way] || (32'(host_wait_q[way]) < EarlyWait - 1));
    end
    assume (!ternary_waiting || (32'(ternary_wait_q) < GrantWait - 1));
    // The cover task grants every request at once to reach long walks sooner
    if (GrantNow) begin
      assume ((host_waiting == '0) && !ternary_waiting);
    end
  end

  // A request stays up and unchanged until its grant
  gbl_mnt_req_t [HostTables-1:0] host_req_q;
  gbl_mnt_req_t                  ternary_req_q;
  logic         [HostTables-1:0] host_held_q;
  logic                          ternary_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_held_q    <= '0;
      ternary_held_q <= 1'b0;
    end else begin
      host_held_q    <= host_waiting;
      ternary_held_q <= ternary_waiting;
    end
  end

  always_ff @(posedge clk_i) begin
    host_req_q    <= host_req;
    ternary_req_q <= ternary_req;
  end

  always_comb begin
    if (rst_ni) begin
      a_ternary_hold : assert (!ternary_held_q || (ternary_req == ternary_req_q));
    end
  end

  for (genvar way = 0; way < HostTables; way++) begin : g_hold
    always_comb begin
      if (rst_ni) begin
        a_host_hold : assert (!host_held_q[way] || (host_req[way] == host_req_q[way]));
      end
    end
  end

  // Clocks since the accept, frozen once the completion is offered, and
  // clocks in the current engine state
  logic [           3:0] state;
  logic [           3:0] state_next;
  logic [CountWidth-1:0] elapsed_q;
  logic [CountWidth-1:0] dwell_q;

  assign state      = u_engine.state_q;
  assign state_next = u_engine.state_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
    end else if (u_engine.cmd_accept) begin
      elapsed_q <= CountWidth'(1);
    end else if ((state != EngIdle) && (state != EngDone)) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dwell_q <= '0;
    end else if (state_next != state) begin
      dwell_q <= '0;
    end else if (state != EngIdle) begin
      dwell_q <= dwell_q + 1'b1;
    end
  end

  // Induction helpers
  logic [                         3:0] path_len;
  logic [                         3:0] move_idx;
  logic [                         3:0] write_number;
  logic [                TableIdx-1:0] write_table;
  logic [              HostTables-1:0] read_pend;
  logic [              HostTables-1:0] read_wait;
  logic [$clog2(TernaryEntries+1)-1:0] scan_issue;
  logic [$clog2(TernaryEntries+1)-1:0] scan_done;
  logic [                         1:0] probe_state;
  logic [              HostTables-1:0] host_pipe;
  logic [                        31:0] pick_entry;
  logic [                        31:0] write_wait;

  assign path_len = 4'(u_engine.u_walk.path_len_q);
  assign move_idx = 4'(u_engine.u_walk.move_idx_q);
  assign write_number = path_len - move_idx;
  assign write_table = u_engine.write_table_q;
  assign read_pend = u_engine.u_reader.read_pend_o;
  assign read_wait = u_engine.u_reader.read_wait_q;
  assign scan_issue = u_engine.u_reader.scan_issue_q;
  assign scan_done = u_engine.u_reader.scan_done_q;
  assign probe_state = u_engine.u_probe.state_q;
  assign host_pipe = host_c1_q | host_c2_q | host_c3_q;
  assign pick_entry = PickBase + WalkStep * 32'(path_len);
  assign write_wait   = (write_table == TernaryTable) ? 32'(ternary_wait_q) :
      32'(host_wait_q[write_table[TableIdx-2:0]]);

  // Completion bounds
  always_comb begin
    if (rst_ni && (state == EngDone)) begin
      a_bound : assert (32'(elapsed_q) <= Bound);
    end
    // A command that moves no resident ends with an empty path
    if (rst_ni && (state == EngDone) && (path_len == '0)) begin
      a_bound_unmoved : assert (32'(elapsed_q) <= BoundUnmoved);
    end
  end

  // The new route's write after one move and after a walk of two
  always_comb begin
    if (rst_ni) begin
      c_one_move :
      cover ((state == EngWrite) && (path_len == 4'd1) && (move_idx == '0) &&
          (write_table != TernaryTable) && u_engine.u_probe.found_o);
      c_walk_two :
      cover ((state == EngWrite) && (path_len == 4'd2) && (move_idx == '0) &&
          (write_table != TernaryTable));
      c_walk_done : cover ((state == EngDone) && (path_len == 4'd2) && (cpl.status == StOk));
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Reads in flight
      h_ternary_pipe : assert (!(ternary_c1_q && ternary_c2_q) || (state == EngRead));
      h_ternary_idle : assert ((state == EngRead) || (!ternary_c1_q && !ternary_c2_q));
      h_host_idle : assert ((state inside {EngRead, EngWalkRead, EngProbe}) || (host_pipe == '0));
      h_reader_idle :
      assert ((state inside {EngRead, EngWalkRead}) || ((read_pend == '0) && (read_wait == '0)));
      h_probe_idle : assert ((state == EngProbe) == (probe_state != ProbeIdle));
      h_path_len : assert (32'(path_len) <= MaxMoves);
      h_move_idx :
      assert (!((state == EngMoveLoad) || ((state == EngWrite) && (write_table != TernaryTable))) ||
          (path_len == '0) || (move_idx <= path_len));

      case (state)
        EngHash: begin
          h_hash_elapsed : assert (elapsed_q == CountWidth'(1));
          h_hash_dwell : assert (dwell_q == '0);
        end
        EngRead: begin
          h_read_elapsed : assert (32'(elapsed_q) == 2 + 32'(dwell_q));
          h_read_stay : assert (32'(dwell_q) <= ReadStay);
          h_read_path : assert (path_len == '0);
          h_scan_count : assert ((scan_done <= scan_issue) && (32'(scan_issue) <= TernaryEntries));
          h_scan_flight :
          assert (32'(scan_issue - scan_done) == 32'(ternary_c1_q) + 32'(ternary_c2_q));
          h_scan_issue :
          assert ((32'(scan_issue) == TernaryEntries) ||
              (32'(dwell_q) <= GrantWait * 32'(scan_issue) + 32'(ternary_wait_q)));
          h_scan_tail :
          assert ((32'(scan_issue) < TernaryEntries) ||
              (32'(dwell_q) <= GrantWait * TernaryEntries + 2 -
              (ternary_c1_q ? 2 : (ternary_c2_q ? 1 : 0))));
          h_scan_wait : assert ((32'(scan_issue) < TernaryEntries) || (ternary_wait_q == '0));
        end
        EngDecide: begin
          h_decide_elapsed : assert (32'(elapsed_q) <= DecideEntry);
          h_decide_path : assert (path_len == '0);
        end
        EngProbe: begin
          h_probe_elapsed : assert (32'(elapsed_q) <= DecideEntry + 1 + 32'(dwell_q));
          h_probe_path : assert (path_len == '0);
          h_probe_stay : assert (32'(dwell_q) <= ProbeStay);
          if (probe_state == ProbeHash) begin
            h_probe_hash : assert (dwell_q == CountWidth'(u_engine.u_probe.hash_idx_q));
          end
          if (probe_state == ProbeRead) begin
            h_probe_read_start : assert (32'(dwell_q) >= ProbeReadFirst);
            h_probe_read_stay :
            assert (u_engine.u_probe.reads_done || (32'(dwell_q) < ProbeStay - 1));
            h_probe_read_done : assert (32'(dwell_q) < ProbeStay);
          end
          if (probe_state == ProbeDone) begin
            h_probe_done : assert (u_engine.u_probe.reads_done);
          end
        end
        EngWalkHash: begin
          h_walk_hash_path : assert ((path_len != '0) && (32'(path_len) <= MaxMoves));
          h_walk_hash_elapsed : assert (32'(elapsed_q) <= pick_entry - WalkStep + 1);
        end
        EngWalkRead: begin
          h_walk_read_path : assert ((path_len != '0) && (32'(path_len) <= MaxMoves));
          h_walk_read_elapsed : assert (32'(elapsed_q) <= pick_entry - WalkStep + 2 + 32'(dwell_q));
          h_walk_read_stay : assert (32'(dwell_q) <= HostReadStay);
        end
        EngWalkPick: begin
          h_walk_pick_path : assert ((path_len != '0) && (32'(path_len) <= MaxMoves));
          h_walk_pick_elapsed : assert (32'(elapsed_q) <= pick_entry);
        end
        EngMoveLoad: begin
          h_move_path : assert (path_len != '0);
          h_move_elapsed :
          assert (32'(elapsed_q) <= pick_entry + 1 + WriteStep * 32'(write_number));
        end
        EngWrite: begin
          h_write_wait : assert (32'(dwell_q) == write_wait);
          h_write_last :
          assert ((path_len == '0) || (write_table == TernaryTable) ||
              (u_engine.write_last_q == (move_idx == '0)));
          if (path_len == '0) begin
            h_write_direct : assert (32'(elapsed_q) <= DecideEntry + 1 + 32'(dwell_q));
            h_write_direct_last : assert (u_engine.write_last_q);
          end else if (write_table == TernaryTable) begin
            h_write_ternary : assert (32'(elapsed_q) <= pick_entry + 1 + 32'(dwell_q));
            h_write_ternary_last : assert (u_engine.write_last_q);
          end else begin
            h_write_move :
            assert (32'(elapsed_q) <= pick_entry + 2 + WriteStep * 32'(write_number) +
                32'(dwell_q));
          end
        end
        default: ;
      endcase

      if (state == EngWrite) begin
        h_write_ternary_port : assert (!ternary_req.valid || (write_table == TernaryTable));
      end

    end
  end

  for (genvar way = 0; way < HostTables; way++) begin : g_way
    always_comb begin
      if (rst_ni) begin
        // Host reads of the route's sets or of a walk step
        if (state inside {EngRead, EngWalkRead}) begin
          h_read_pend_wait : assert (!read_pend[way] || read_wait[way]);
          h_read_pend_time : assert (!read_pend[way] || (dwell_q == CountWidth'(host_wait_q[way])));
          h_read_pend_pipe : assert (!read_pend[way] || !host_pipe[way]);
          h_read_flight :
          assert (!read_wait[way] || read_pend[way] ||
              (32'(host_c1_q[way]) + 32'(host_c2_q[way]) + 32'(host_c3_q[way]) == 1));
          h_read_none : assert (read_wait[way] || !host_pipe[way]);
          h_read_c1 : assert (!host_c1_q[way] || (32'(dwell_q) <= EarlyWait));
          h_read_c2 : assert (!host_c2_q[way] || (32'(dwell_q) <= EarlyWait + 1));
          h_read_c3 : assert (!host_c3_q[way] || (32'(dwell_q) <= EarlyWait + 2));
          h_read_busy : assert (!read_wait[way] || (32'(dwell_q) <= EarlyWait + 2));
        end
        if (state == EngWalkRead) begin
          h_walk_bank : assert (!read_wait[way] || ((way >= Ways) == u_engine.u_walk.walk_bank_q));
        end
        if (state == EngWrite) begin
          h_write_port :
          assert (!host_valid[way] || ((write_table != TernaryTable) && (32'(write_table) == way)));
        end
        // Reads of the one-move search, four on every host way
        if ((state == EngProbe) && (probe_state == ProbeHash)) begin
          h_probe_fresh :
          assert ((u_engine.u_probe.issue_q[way] == '0) && (u_engine.u_probe.return_q[way] == '0) &&
              !host_pipe[way] && (host_wait_q[way] == '0));
        end
        if ((state == EngProbe) && (probe_state == ProbeRead)) begin
          h_probe_count :
          assert ((u_engine.u_probe.return_q[way] <= u_engine.u_probe.issue_q[way]) &&
              (32'(u_engine.u_probe.issue_q[way]) <= Ways));
          h_probe_flight :
          assert (32'(u_engine.u_probe.issue_q[way] - u_engine.u_probe.return_q[way]) ==
              32'(host_c1_q[way]) + 32'(host_c2_q[way]) + 32'(host_c3_q[way]));
          h_probe_issue :
          assert ((32'(u_engine.u_probe.issue_q[way]) == Ways) ||
              (32'(dwell_q) <= ProbeReadFirst + EarlyWait * 32'(u_engine.u_probe.issue_q[way]) +
              32'(host_wait_q[way])));
          h_probe_tail :
          assert ((32'(u_engine.u_probe.issue_q[way]) < Ways) ||
              (32'(u_engine.u_probe.return_q[way]) == Ways) ||
              (32'(dwell_q) <= ProbeReadFirst + EarlyWait * Ways + 2 -
              (host_c1_q[way] ? 2 : (host_c2_q[way] ? 1 : 0))));
          h_probe_wait :
          assert ((32'(u_engine.u_probe.issue_q[way]) < Ways) || (host_wait_q[way] == '0));
        end
        if ((state == EngProbe) && (probe_state == ProbeDone)) begin
          h_probe_quiet : assert (!host_pipe[way]);
        end
      end
    end
  end

endmodule
