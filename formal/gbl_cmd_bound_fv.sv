// Formal harness of gbl_cmd_dispatch: a command of the dispatcher's own that finds no command pending completes in time
//
// The command stream, the completion ready and the engines' handshakes are
// free inputs. The table ports grant a held request within the waits that
// gbl_port_grant proves: at most GrantWait - 1 clocks without a grant (task
// prove), EarlyWait - 1 on a table whose port is chosen a clock early (task
// prove_early), or ShareWait - 1 for next-hop copy A, whose engine slot the
// dispatcher shares with the group engine (prove_early, the share side). A
// read returns gbl_response_latency clocks after its grant, three on a host
// table way and two elsewhere. No proof covers that latency. It is taken from
// gbl_port_arbiter and the host table's response register, and is checked in
// simulation by gbl_cmd_dispatch_chk a_raw_read_return. Every lookup admitted
// before the tracked command's drain mark retires within DrainWait clocks of
// it, which gbl_lookup_order pipe proves. The solver picks one well-formed
// no-operation, raw read, raw write, next-hop write, seed write or group down
// command whose header arrives when every earlier command's completion has
// been transferred, and we assert that its completion header is offered
// within the interface specification's bound of its class (command bound
// table, formal build) after its last command beat, and within five clocks
// (six with a table request, seven for a raw read of a host table way) more
// than its grant and drain waits. We also assert that a table request stays
// up, unchanged, until its grant, which the grant proofs take as given.
// Completion ready is left free, because no completion can stand ahead of the
// tracked one.
//
// Engines may complete later commands at any time while the tracked one runs;
// the invariants at the end show that such a completion fills only a pending
// entry behind it, and that no engine holds a command when the tracked header
// arrives.
module gbl_cmd_bound_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned GrantWait = 48,
    parameter int unsigned EarlyWait = GrantWait + 1,
    parameter int unsigned ShareWait = 2 * EarlyWait,
    parameter int unsigned DrainWait = ClkFifoWrite
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            init_done_i,
    input logic                            cmd_tvalid_i,
    input logic         [CmdDataWidth-1:0] cmd_tdata_i,
    input logic                            cmd_tlast_i,
    input logic                            cmd_tuser_i,
    input logic                            cpl_tready_i,
    input logic         [  TableCount-1:0] raw_mnt_gnt_i,
    input logic         [  TableCount-1:0] eng_mnt_gnt_i,
    input logic         [MntDataWidth-1:0] rdata_i,
    input logic                            admit_step_i,
    input logic                            retire_step_i,
    input logic         [ EngineCount-1:0] eng_cmd_ready_i,
    input logic         [ EngineCount-1:0] eng_cpl_valid_i,
    input gbl_eng_cpl_t [ EngineCount-1:0] eng_cpl_i,
    input logic                            track_pick_i
);

  localparam int unsigned WaitWidth = 9;
  localparam int unsigned FlightLimit = ResultFifoDepth;
  localparam int unsigned RawWriteBeats = RawBeats + 1;
  localparam int unsigned ArgTableLsb = 32;

  // Completion bounds of the interface specification
  localparam int unsigned BoundShort = ClkFifoWrite + 5;
  localparam int unsigned BoundAccess = ClkFifoWrite + 55;
  localparam int unsigned BoundNexthop = ClkFifoWrite + 152;

  // Tables chosen a clock early, and tables whose read returns a clock late
  function automatic logic [TableCount-1:0] early_map();
    logic [TableCount-1:0] map;
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      map[tbl] = gbl_request_early(TableIdWidth'(tbl));
    end
    return map;
  endfunction

  function automatic logic [TableCount-1:0] late_map();
    logic [TableCount-1:0] map;
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      map[tbl] = gbl_response_latency(TableIdWidth'(tbl)) > SramReadLatency;
    end
    return map;
  endfunction

  localparam logic [TableCount-1:0] EarlyTables = early_map();
  localparam logic [TableCount-1:0] LateTables = late_map();

  // Start in reset, then stay out of it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Initialization finishes once
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (init_done_i) begin
      init_done_q <= 1'b1;
    end
  end

  always_comb begin
    assume (!init_done_q || init_done_i);
  end

  // Unit under proof
  logic                               cmd_tready;
  logic                               cpl_tvalid;
  logic         [   CmdDataWidth-1:0] cpl_tdata;
  logic                               cpl_tlast;
  logic                               cpl_tuser;
  gbl_mnt_req_t [     TableCount-1:0] raw_mnt_req;
  gbl_mnt_rsp_t [     TableCount-1:0] raw_mnt_rsp;
  gbl_mnt_req_t [     TableCount-1:0] eng_mnt_req;
  gbl_mnt_rsp_t [     TableCount-1:0] eng_mnt_rsp;
  logic         [DrainCountWidth-1:0] admit_count_q;
  logic         [DrainCountWidth-1:0] retire_count_q;
  logic         [    EngineCount-1:0] eng_cmd_valid;
  gbl_eng_cmd_t                       eng_cmd;
  logic         [    EngineCount-1:0] eng_cpl_ready;
  gbl_down_wr_t                       down_wr;
  logic                               drop_beat;
  gbl_perr_t                          perr;

  gbl_cmd_dispatch u_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .cmd_tvalid_i   (cmd_tvalid_i),
      .cmd_tready_o   (cmd_tready),
      .cmd_tdata_i    (cmd_tdata_i),
      .cmd_tlast_i    (cmd_tlast_i),
      .cmd_tuser_i    (cmd_tuser_i),
      .cpl_tvalid_o   (cpl_tvalid),
      .cpl_tready_i   (cpl_tready_i),
      .cpl_tdata_o    (cpl_tdata),
      .cpl_tlast_o    (cpl_tlast),
      .cpl_tuser_o    (cpl_tuser),
      .raw_mnt_req_o  (raw_mnt_req),
      .raw_mnt_gnt_i  (raw_mnt_gnt_i),
      .raw_mnt_rsp_i  (raw_mnt_rsp),
      .eng_mnt_req_o  (eng_mnt_req),
      .eng_mnt_gnt_i  (eng_mnt_gnt_i),
      .eng_mnt_rsp_i  (eng_mnt_rsp),
      .admit_count_i  (admit_count_q),
      .retire_count_i (retire_count_q),
      .eng_cmd_valid_o(eng_cmd_valid),
      .eng_cmd_ready_i(eng_cmd_ready_i),
      .eng_cmd_o      (eng_cmd),
      .eng_cpl_valid_i(eng_cpl_valid_i),
      .eng_cpl_ready_o(eng_cpl_ready),
      .eng_cpl_i      (eng_cpl_i),
      .down_wr_o      (down_wr),
      .drop_beat_o    (drop_beat),
      .perr_o         (perr)
  );

  // Table ports
  logic [TableCount-1:0] raw_req_valid;
  logic [TableCount-1:0] raw_req_read;
  logic [TableCount-1:0] eng_req_valid;
  logic [TableCount-1:0] raw_read_c1_q;
  logic [TableCount-1:0] raw_read_c2_q;
  logic [TableCount-1:0] raw_read_c3_q;
  logic                  port_wait;
  logic                  port_early;
  logic [ WaitWidth-1:0] port_wait_q;
  logic [          31:0] port_limit;

  for (genvar tbl = 0; tbl < TableCount; tbl++) begin : g_port
    assign raw_req_valid[tbl]      = raw_mnt_req[tbl].valid;
    assign raw_req_read[tbl]       = raw_mnt_req[tbl].valid && !raw_mnt_req[tbl].we;
    assign eng_req_valid[tbl]      = eng_mnt_req[tbl].valid;
    assign raw_mnt_rsp[tbl].rvalid = LateTables[tbl] ? raw_read_c3_q[tbl] : raw_read_c2_q[tbl];
    assign raw_mnt_rsp[tbl].rdata  = rdata_i;
    assign eng_mnt_rsp[tbl].rvalid = 1'b0;
    assign eng_mnt_rsp[tbl].rdata  = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_read_c1_q <= '0;
      raw_read_c2_q <= '0;
      raw_read_c3_q <= '0;
    end else begin
      raw_read_c1_q <= raw_mnt_gnt_i & raw_req_read;
      raw_read_c2_q <= raw_read_c1_q;
      raw_read_c3_q <= raw_read_c2_q & LateTables;
    end
  end

  // A grant only for a held request, and a held request waits less than its limit.
  // The dispatcher holds one request at a time, so one count serves every table.
  assign port_wait = ((raw_req_valid & ~raw_mnt_gnt_i) != '0) ||
      ((eng_req_valid & ~eng_mnt_gnt_i) != '0);
  assign port_early = (((raw_req_valid | eng_req_valid) & EarlyTables) != '0);
  assign port_limit = eng_req_valid[TblNexthopA] ? ShareWait : (port_early ? EarlyWait : GrantWait);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_wait_q <= '0;
    end else begin
      port_wait_q <= port_wait ? port_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    assume ((raw_mnt_gnt_i & ~raw_req_valid) == '0);
    assume ((eng_mnt_gnt_i & ~eng_req_valid) == '0);
    assume (!port_wait || (32'(port_wait_q) < port_limit - 1));
  end

  // A request stays up and unchanged until its grant
  gbl_mnt_req_t [TableCount-1:0] raw_req_q;
  gbl_mnt_req_t [TableCount-1:0] eng_req_q;
  logic         [TableCount-1:0] raw_held_q;
  logic         [TableCount-1:0] eng_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_held_q <= '0;
      eng_held_q <= '0;
    end else begin
      raw_held_q <= raw_req_valid & ~raw_mnt_gnt_i;
      eng_held_q <= eng_req_valid & ~eng_mnt_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    raw_req_q <= raw_mnt_req;
    eng_req_q <= eng_mnt_req;
  end

  for (genvar tbl = 0; tbl < TableCount; tbl++) begin : g_hold
    always_comb begin
      if (rst_ni) begin
        a_raw_hold : assert (!raw_held_q[tbl] || (raw_mnt_req[tbl] == raw_req_q[tbl]));
        a_eng_hold : assert (!eng_held_q[tbl] || (eng_mnt_req[tbl] == eng_req_q[tbl]));
      end
    end
  end

  // Lookups admitted and retired, at most FlightLimit in flight
  logic [DrainCountWidth-1:0] flight;
  logic                       admit_step;
  logic                       retire_step;

  assign flight      = admit_count_q - retire_count_q;
  assign retire_step = retire_step_i && (flight != '0);
  assign admit_step  = admit_step_i && (32'(flight) < FlightLimit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_count_q  <= '0;
      retire_count_q <= '0;
    end else begin
      admit_count_q  <= admit_count_q + DrainCountWidth'(admit_step);
      retire_count_q <= retire_count_q + DrainCountWidth'(retire_step);
    end
  end

  // Tracked command
  typedef enum logic [1:0] {
    TrackIdle,
    TrackBeats,
    TrackWait,
    TrackDone
  } track_state_e;

  gbl_cmd_hdr_t                   beat_hdr;
  logic                           beat_accept;
  logic                           track_start;
  logic                           track_own;
  logic         [            2:0] track_beats;
  logic         [            7:0] track_op_q;
  logic                           track_late_q;
  logic         [WaitWidth-1:0]   track_grant;
  track_state_e                   track_state_q;
  logic         [            2:0] track_left_q;
  logic         [  WaitWidth-1:0] track_wait_q;
  logic         [CreditWidth-1:0] owed_q;
  logic                           cpl_last_fire;
  logic                           cpl_offered;

  assign beat_hdr = gbl_cmd_hdr_t'(cmd_tdata_i);
  assign beat_accept = cmd_tvalid_i && cmd_tready;
  assign cpl_last_fire = cpl_tvalid && cpl_tready_i && cpl_tlast;
  assign cpl_offered = cpl_tvalid && cpl_tuser;
  assign track_own = beat_hdr.opcode inside {OpNop, OpRawRead, OpRawWrite, OpNexthopWrite,
      OpSeedWrite, OpGroupDown};
  assign track_beats = 3'(1) + own_payload_beats(beat_hdr.opcode);
  assign track_start    = (track_state_q == TrackIdle) && track_pick_i && beat_accept &&
      cmd_tuser_i && track_own && (owed_q == '0);

  function automatic logic [2:0] own_payload_beats(input logic [7:0] opcode);
    case (opcode)
      OpRawWrite: return 3'(RawBeats);
      OpNexthopWrite, OpSeedWrite: return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  // Clocks without a grant that the tracked command's class can wait
  always_comb begin
    case (track_op_q)
      OpRawRead, OpRawWrite: track_grant = WaitWidth'(EarlyWait - 1);
      OpSeedWrite: track_grant = WaitWidth'(GrantWait - 1);
      OpNexthopWrite: track_grant = WaitWidth'(ShareWait - 1 + EarlyWait - 1);
      default: track_grant = '0;
    endcase
  end

  // Commands whose completion packet has not been transferred
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if ((beat_accept && cmd_tuser_i) != cpl_last_fire) begin
      owed_q <= cpl_last_fire ? owed_q - 1'b1 : owed_q + 1'b1;
    end
  end

  always_comb begin
    assume (owed_q != '1);
  end

  // The tracked packet is well formed: its beats carry no start flag, and
  // only its last beat carries the end flag
  always_comb begin
    if (track_start) begin
      assume (cmd_tlast_i == (track_beats == 3'd1));
    end
    if ((track_state_q == TrackBeats) && beat_accept) begin
      assume (!cmd_tuser_i);
      assume (cmd_tlast_i == (track_left_q == 3'd1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_state_q <= TrackIdle;
      track_left_q  <= '0;
      track_wait_q  <= '0;
      track_op_q    <= '0;
      track_late_q  <= 1'b0;
    end else begin
      case (track_state_q)
        TrackIdle: begin
          if (track_start) begin
            track_state_q <= cmd_tlast_i ? TrackWait : TrackBeats;
            track_left_q  <= track_beats - 1'b1;
            track_op_q    <= beat_hdr.opcode;
            track_late_q  <= (beat_hdr.opcode == OpRawRead) &&
                LateTables[beat_hdr.arg[ArgTableLsb+:TableIdWidth]];
          end
        end
        TrackBeats: begin
          if (beat_accept) begin
            track_left_q <= track_left_q - 1'b1;
            if (cmd_tlast_i) begin
              track_state_q <= TrackWait;
            end
          end
        end
        TrackWait: begin
          if (cpl_offered) begin
            track_state_q <= TrackDone;
          end else begin
            track_wait_q <= track_wait_q + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Engines complete only commands they have taken
  for (genvar eng = 0; eng < EngineCount; eng++) begin : g_engine
    logic hand_held;

    assign hand_held = u_dispatch.hand_valid_q && (u_dispatch.hand_engine_q == gbl_engine_e'(eng));

    always_comb begin
      assume (!eng_cpl_valid_i[eng] || (u_dispatch.cpl_exec_engine_open[eng] &&
          !(hand_held && (u_dispatch.u_cpl.g_pend[eng].open_q == 4'd1))));
    end
  end

  // Where the tracked command is once its last beat has arrived
  typedef enum logic [1:0] {
    PhaseParse,
    PhaseSlot,
    PhaseQueue
  } track_phase_e;

  localparam int unsigned CplPtrWidth = 3;

  track_phase_e                   track_phase_q;
  logic         [CplPtrWidth-1:0] track_slot_q;
  logic                           track_pop;
  logic                           track_push;

  assign track_pop  = (track_state_q == TrackWait) && (track_phase_q == PhaseParse) &&
      u_dispatch.u_exec.head_pop_o;
  assign track_push = (track_state_q == TrackWait) && (track_phase_q == PhaseSlot) &&
      u_dispatch.exec_cpl_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_phase_q <= PhaseParse;
      track_slot_q  <= '0;
    end else if (track_pop) begin
      track_phase_q <= PhaseSlot;
    end else if (track_push) begin
      track_phase_q <= PhaseQueue;
      track_slot_q  <= u_dispatch.u_cpl.wr_ptr_q;
    end
  end

  // Drain: the lookups counted when the tracked command takes its mark retire in time
  logic                       mark_taken_q;
  logic [DrainCountWidth-1:0] mark_q;
  logic [      WaitWidth-1:0] mark_age_q;
  logic                       mark_passed;

  assign mark_passed = gbl_mark_passed(retire_count_q, mark_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_taken_q <= 1'b0;
      mark_q       <= '0;
      mark_age_q   <= '0;
    end else if (track_push) begin
      mark_taken_q <= 1'b1;
      mark_q       <= admit_count_q;
      mark_age_q   <= '0;
    end else if (mark_taken_q && !mark_passed) begin
      mark_age_q <= mark_age_q + 1'b1;
    end
  end

  always_comb begin
    assume (!mark_taken_q || mark_passed || (32'(mark_age_q) < DrainWait));
  end

  // Clocks the tracked command's table request waited for its grant
  logic [WaitWidth-1:0] grant_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_wait_q <= '0;
    end else if ((track_state_q == TrackWait) && (track_phase_q == PhaseSlot) && port_wait) begin
      grant_wait_q <= grant_wait_q + 1'b1;
    end
  end

  // Bound of the class, and the same bound in the clocks the grant and the drain took
  logic [31:0] cpl_bound;
  logic [31:0] cpl_slack;

  always_comb begin
    case (track_op_q)
      OpRawRead, OpRawWrite, OpSeedWrite: cpl_bound = BoundAccess;
      OpNexthopWrite: cpl_bound = BoundNexthop;
      default: cpl_bound = BoundShort;
    endcase
  end

  // A raw read of a host table way returns its word a clock later
  assign cpl_slack = ((track_op_q inside {OpRawRead, OpRawWrite, OpNexthopWrite, OpSeedWrite}) ?
      6 : 5) + (track_late_q ? 1 : 0);

  always_comb begin
    if (rst_ni && (track_state_q == TrackWait)) begin
      a_cpl_bound : assert (32'(track_wait_q) < cpl_bound);
      a_cpl_relative : assert (32'(track_wait_q) <= 32'(grant_wait_q) + 32'(mark_age_q) + cpl_slack);
    end
  end

  // Reachability
  always_comb begin
    c_track_done : cover (track_state_q == TrackDone);
    c_track_drain : cover ((track_state_q == TrackDone) && (mark_age_q == 3));
    c_track_nexthop : cover ((track_state_q == TrackDone) && (track_op_q == OpNexthopWrite));
    c_track_late :
    cover ((track_state_q == TrackWait) && (track_phase_q == PhaseSlot) && (raw_read_c3_q != '0));
  end

  // Helper invariants for k-induction
  localparam int unsigned SumWidth = 8;
  localparam int unsigned CplDepth = 8;
  localparam int unsigned TableSlots = 2 ** TableIdWidth;
  localparam logic [2:0] OpNone = 3'd0;
  localparam logic [2:0] OpRead = 3'd1;
  localparam logic [2:0] OpWrite = 3'd2;
  localparam logic [1:0] StepFirst = 2'd0;
  localparam logic [1:0] StepSecond = 2'd1;
  localparam logic [1:0] StepRead = 2'd2;
  localparam logic [2:0] OpNexthop = 3'd3;
  localparam logic [2:0] OpSeed = 3'd4;
  localparam logic [2:0] OpDown = 3'd5;

  logic                       parse_open;
  logic                       parse_stash;
  logic [                1:0] parse_fill;
  logic                       parse_rd_ptr;
  logic                       parse_wr_ptr;
  logic                       slot_valid;
  logic [                2:0] slot_op;
  logic [                1:0] slot_step;
  logic [   TableIdWidth-1:0] slot_table;
  logic                       slot_req;
  logic [     TableSlots-1:0] slot_raw_req;
  logic [     TableSlots-1:0] slot_eng_req;
  logic [   TableIdWidth-1:0] slot_eng_table;
  logic                       track_access;
  logic [                3:0] cpl_count;
  logic [    CplPtrWidth-1:0] cpl_rd_ptr;
  logic [    CplPtrWidth-1:0] cpl_wr_ptr;
  logic                       cpl_out_valid;
  logic                       cpl_out_last;
  logic                       cpl_beat_zero;
  logic [       CplDepth-1:0] cpl_wait;
  logic [       CplDepth-1:0] cpl_pending;
  logic [DrainCountWidth-1:0] track_entry_mark;
  logic [     TableCount-1:0] read_pipe;
  logic                       slot_late;
  logic [     TableCount-1:0] slot_table_bit;
  logic [       SumWidth-1:0] held_sum;
  logic                       dispatch_idle;
  logic                       track_busy;

  assign parse_open = u_dispatch.u_parser.packet_open_q;
  assign parse_stash = u_dispatch.u_parser.stash_valid_q;
  assign parse_fill = u_dispatch.u_parser.fill_q;
  assign parse_rd_ptr = u_dispatch.u_parser.rd_ptr_q;
  assign parse_wr_ptr = u_dispatch.u_parser.wr_ptr_q;
  assign slot_valid = u_dispatch.u_exec.slot_valid_q;
  assign slot_op = u_dispatch.u_exec.slot_op_q;
  assign slot_step = u_dispatch.u_exec.slot_step_q;
  assign slot_table = u_dispatch.u_exec.slot_table_q;
  assign slot_req = u_dispatch.u_exec.req_on;
  assign slot_raw_req = u_dispatch.u_exec.raw_req_q;
  assign slot_eng_req = u_dispatch.u_exec.eng_req_q;
  assign slot_eng_table = u_dispatch.u_exec.eng_table;
  assign track_access = track_op_q inside {OpRawRead, OpRawWrite, OpNexthopWrite, OpSeedWrite};
  assign cpl_count = u_dispatch.u_cpl.count_q;
  assign cpl_rd_ptr = u_dispatch.u_cpl.rd_ptr_q;
  assign cpl_wr_ptr = u_dispatch.u_cpl.wr_ptr_q;
  assign cpl_out_valid = u_dispatch.u_cpl.out_valid_q;
  assign cpl_out_last = u_dispatch.u_cpl.out_last_q;
  assign cpl_beat_zero = u_dispatch.u_cpl.beat_q == '0;
  assign cpl_wait = u_dispatch.u_cpl.entry_wait_q;
  assign cpl_pending = u_dispatch.u_cpl.entry_pending_q;
  assign track_entry_mark = u_dispatch.u_cpl.entry_mark_q[track_slot_q];

  assign read_pipe = raw_read_c1_q | raw_read_c2_q | raw_read_c3_q;
  assign slot_late = LateTables[slot_table];
  assign slot_table_bit = TableCount'(1) << slot_table;
  assign held_sum = SumWidth'(parse_fill) + SumWidth'(parse_open) + SumWidth'(parse_stash) +
      SumWidth'(slot_valid) + SumWidth'(cpl_count) + SumWidth'(cpl_out_valid && cpl_out_last);
  assign dispatch_idle = (parse_fill == '0) && !parse_open && !parse_stash && !slot_valid &&
      (cpl_count == '0) && !cpl_out_valid && !u_dispatch.hand_valid_q && (read_pipe == '0) &&
      (u_dispatch.cpl_exec_engine_open == '0);
  assign track_busy = track_state_q inside {TrackBeats, TrackWait};

  always_comb begin
    if (rst_ni) begin
      // Queues and pointers
      h_parse_fill : assert (parse_fill <= 2'd2);
      h_parse_ptr : assert (parse_wr_ptr == (parse_rd_ptr ^ parse_fill[0]));
      h_cpl_count : assert (cpl_count <= 4'(CplDepth));
      h_cpl_ptr : assert (cpl_wr_ptr == cpl_rd_ptr + cpl_count[CplPtrWidth-1:0]);
      h_slot_room : assert (!slot_valid || (slot_step == StepFirst) || (32'(cpl_count) < CplDepth));
      h_hand_engine : assert (32'(u_dispatch.hand_engine_q) < EngineCount);
      h_out_partial : assert (!cpl_out_valid || cpl_out_last || (cpl_count != '0));
      h_cpl_beat : assert ((cpl_count != '0) || cpl_beat_zero);
      h_owed : assert (SumWidth'(owed_q) == held_sum);

      // Reads in flight belong to the slot's read
      h_read_table : assert ((read_pipe & ~slot_table_bit) == '0);
      h_read_slot :
      assert ((read_pipe == '0) || (slot_valid && (slot_op == OpRead) && (slot_step == StepRead)));
      h_read_one :
      assert (((raw_read_c1_q & raw_read_c2_q) == '0) && ((raw_read_c1_q & raw_read_c3_q) == '0) &&
          ((raw_read_c2_q & raw_read_c3_q) == '0));
      h_read_step :
      assert (!(slot_valid && (slot_op == OpRead) && (slot_step == StepRead)) || (read_pipe != '0));
      h_slot_step : assert ((slot_step != StepRead) || (slot_op == OpRead));
      h_slot_second : assert ((slot_step != StepSecond) || (slot_op == OpNexthop));
      h_slot_step_range : assert (slot_step != 2'd3);

      // The table request belongs to the slot's access
      h_req_slot :
      assert (!slot_req || (slot_valid && (slot_step != StepRead) &&
          (slot_op inside {OpRead, OpWrite, OpNexthop, OpSeed})));
      h_req_second : assert (!slot_valid || (slot_step != StepSecond) || slot_req);
      h_req_room : assert (!slot_req || (32'(cpl_count) < CplDepth));
      h_req_raw :
      assert ((slot_raw_req == '0) || ((slot_op inside {OpRead, OpWrite}) &&
          (slot_raw_req == (TableSlots'(1) << slot_table))));
      h_req_eng :
      assert ((slot_eng_req == '0) || ((slot_op inside {OpNexthop, OpSeed}) &&
          (slot_eng_req == (TableSlots'(1) << slot_eng_table))));

      // Tracked command
      h_track_idle :
      assert (!track_busy || (track_state_q == TrackWait) ||
          (dispatch_idle || (parse_open && !parse_stash && (parse_fill == '0) && !slot_valid &&
          (cpl_count == '0) && !cpl_out_valid && !u_dispatch.hand_valid_q &&
          (read_pipe == '0) && (u_dispatch.cpl_exec_engine_open == '0))));
      h_track_beats :
      assert ((track_state_q != TrackBeats) ||
          (parse_open && u_dispatch.u_parser.op_known_q &&
          (3'(u_dispatch.u_parser.op_beats_q) == own_payload_beats(track_op_q)) &&
          (3'(u_dispatch.u_parser.beat_idx_q) + track_left_q == own_payload_beats(track_op_q)) &&
          (track_left_q != '0) && (track_left_q <= own_payload_beats(track_op_q)) &&
          (owed_q == 1) && (u_dispatch.u_parser.entry_hdr_q[parse_wr_ptr].opcode == track_op_q)));
      h_track_wait_start :
      assert (track_busy || (track_state_q == TrackDone) || (track_wait_q == '0));
      h_track_wait_beats : assert ((track_state_q != TrackBeats) || (track_wait_q == '0));
      h_track_phase :
      assert ((track_state_q inside {TrackWait, TrackDone}) || (track_phase_q == PhaseParse));
      h_grant_wait_range : assert (grant_wait_q <= track_grant);
      h_track_op :
      assert (!(track_state_q inside {TrackBeats, TrackWait}) || (track_op_q inside {OpNop,
          OpRawRead, OpRawWrite, OpNexthopWrite, OpSeedWrite, OpGroupDown}));
      h_grant_wait_idle : assert ((track_phase_q != PhaseParse) || (grant_wait_q == '0));
      h_mark_age_idle : assert (mark_taken_q || (mark_age_q == '0));
      h_track_late : assert (!track_late_q || (track_op_q == OpRawRead));
      h_track_mark : assert (mark_taken_q == (track_phase_q == PhaseQueue));

      if (track_state_q == TrackWait) begin
        case (track_phase_q)
          PhaseParse: begin
            h_parse_wait : assert (track_wait_q == '0);
            h_parse_head :
            assert ((parse_fill == 2'd1) && !slot_valid && (cpl_count == '0) &&
                !cpl_out_valid && !u_dispatch.hand_valid_q && (read_pipe == '0) &&
                (u_dispatch.cpl_exec_engine_open == '0) && (port_wait_q == '0));
            h_parse_op : assert (u_dispatch.parse_exec_hdr.opcode == track_op_q);
            h_parse_late :
            assert (track_late_q == ((track_op_q == OpRawRead) &&
                LateTables[u_dispatch.parse_exec_hdr.arg[ArgTableLsb+:TableIdWidth]]));
          end
          PhaseSlot: begin
            h_slot_state :
            assert (slot_valid && (cpl_count == '0) && !cpl_out_valid &&
                !u_dispatch.hand_valid_q && (u_dispatch.cpl_exec_engine_open == '0));
            h_slot_op :
            assert ((slot_op == OpNone) ||
                ((slot_op inside {OpRead, OpWrite}) &&
                (track_op_q inside {OpRawRead, OpRawWrite})) ||
                ((slot_op == OpNexthop) && (track_op_q == OpNexthopWrite)) ||
                ((slot_op == OpSeed) && (track_op_q == OpSeedWrite)) ||
                ((slot_op == OpDown) && (track_op_q == OpGroupDown)));
            h_slot_first :
            assert ((slot_step != StepFirst) ||
                ((slot_req ? (SumWidth'(track_wait_q) == SumWidth'(port_wait_q) + 2) :
                ((track_wait_q == 1) && (port_wait_q == '0))) &&
                (grant_wait_q == port_wait_q) &&
                ((slot_op inside {OpRead, OpWrite, OpNexthop, OpSeed}) || (track_wait_q == 1)) &&
                (read_pipe == '0)));
            h_slot_second_wait :
            assert ((slot_step != StepSecond) ||
                ((SumWidth'(track_wait_q) == SumWidth'(grant_wait_q) + 3) &&
                (port_wait_q <= grant_wait_q) &&
                (32'(grant_wait_q - port_wait_q) < ShareWait) && (read_pipe == '0)));
            h_slot_late : assert ((slot_op != OpRead) || (track_late_q == slot_late));
            h_slot_read :
            assert ((slot_step != StepRead) ||
                ((raw_read_c1_q != '0) && (SumWidth'(track_wait_q) <= SumWidth'(grant_wait_q) + 3)) ||
                ((raw_read_c2_q != '0) && (SumWidth'(track_wait_q) <= SumWidth'(grant_wait_q) + 4)) ||
                ((raw_read_c3_q != '0) && slot_late &&
                (SumWidth'(track_wait_q) <= SumWidth'(grant_wait_q) + 5)));
          end
          PhaseQueue: begin
            h_queue_head :
            assert (cpl_offered || ((cpl_count != '0) &&
                (cpl_rd_ptr == track_slot_q) && !cpl_pending[track_slot_q] && !cpl_out_valid &&
                cpl_beat_zero));
            h_queue_mark : assert (!cpl_wait[track_slot_q] || (track_entry_mark == mark_q));
            h_queue_wait :
            assert (32'(track_wait_q) <= 32'(grant_wait_q) + 2 + 32'(mark_age_q) +
                (cpl_wait[track_slot_q] ? 0 : ((track_op_q inside {OpRawRead, OpRawWrite}) ? 2 : 1)) +
                (cpl_offered ? 1 : 0) + (track_access ? 1 : 0) +
                ((track_op_q == OpNexthopWrite) ? 1 : 0) + (track_late_q ? 1 : 0));
            h_queue_age : assert (32'(mark_age_q) <= DrainWait);
          end
          default: h_phase_range : assert (1'b0);
        endcase
      end
    end
  end

  // Engine completions fill only pending entries behind the tracked one
  logic [         3:0] open_count_all[EngineCount];
  logic [CplDepth-1:0] queued_map;
  logic [         4:0] pending_total;
  logic [         4:0] open_total;

  always_comb begin
    pending_total = '0;
    open_total    = '0;
    for (int idx = 0; idx < CplDepth; idx++) begin
      queued_map[idx] = (cpl_count == 4'(CplDepth)) ||
          (CplPtrWidth'(CplPtrWidth'(idx) - cpl_rd_ptr) < cpl_count[CplPtrWidth-1:0]);
      pending_total   = pending_total + 5'(cpl_pending[idx]);
    end
    open_total = 5'(u_dispatch.u_cpl.g_pend[0].open_q) + 5'(u_dispatch.u_cpl.g_pend[1].open_q) +
        5'(u_dispatch.u_cpl.g_pend[2].open_q);
  end

  always_comb begin
    if (rst_ni) begin
      h_pending_queued : assert ((cpl_pending & ~queued_map) == '0);
      h_pending_open : assert (pending_total == open_total);
      h_hand_open :
      assert (!u_dispatch.hand_valid_q || (open_count_all[u_dispatch.hand_engine_q] != '0));
    end
  end

  // No two open commands name the same entry
  for (genvar entry = 0; entry < CplDepth; entry++) begin : g_entry_open
    logic [4:0] names;

    always_comb begin
      names = '0;
      for (int eng = 0; eng < EngineCount; eng++) begin
        for (int ahead = 0; ahead < CplDepth; ahead++) begin
          if ((ahead < int'(open_count_all[eng])) &&
              (u_dispatch.u_cpl.pend_slot_q[eng][u_dispatch.u_cpl.pend_rd_q[eng] +
              CplPtrWidth'(ahead)] == CplPtrWidth'(entry))) begin
            names = names + 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        h_entry_named_once : assert (names == 5'(cpl_pending[entry]));
      end
    end
  end

  for (genvar eng = 0; eng < EngineCount; eng++) begin : g_open
    logic [CplPtrWidth-1:0] pend_rd;
    logic [CplPtrWidth-1:0] pend_wr;
    logic [            3:0] open_count;

    assign pend_rd    = u_dispatch.u_cpl.pend_rd_q[eng];
    assign pend_wr    = u_dispatch.u_cpl.pend_wr_q[eng];
    assign open_count = 4'(u_dispatch.u_cpl.g_pend[eng].open_q);
    assign open_count_all[eng] = open_count;

    always_comb begin
      if (rst_ni) begin
        h_open_ptr : assert (pend_wr == pend_rd + open_count[CplPtrWidth-1:0]);
        h_open_range : assert (open_count <= 4'(CplDepth));
      end
    end

    for (genvar ahead = 0; ahead < CplDepth; ahead++) begin : g_ahead
      logic [CplPtrWidth-1:0] slot;

      assign slot = u_dispatch.u_cpl.pend_slot_q[eng][pend_rd+CplPtrWidth'(ahead)];

      always_comb begin
        if (rst_ni && (32'(ahead) < 32'(open_count))) begin
          h_open_pending : assert (cpl_pending[slot]);
          h_open_queued : assert (CplPtrWidth'(slot - cpl_rd_ptr) < cpl_count[CplPtrWidth-1:0] ||
              (cpl_count == 4'(CplDepth)));
          h_open_behind :
          assert (!((track_state_q == TrackWait) && (track_phase_q == PhaseQueue) &&
              !cpl_offered) || (slot != track_slot_q));
        end
      end
    end
  end

endmodule
