// Assertions for gbl_cmd_dispatch
// The checker reads only the fields it checks, and samples the reset to check
// the outputs while it is low.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module gbl_cmd_dispatch_chk
  import gbl_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               init_done_i,
    input logic                               cmd_tvalid_i,
    input logic                               cmd_tready_o,
    input logic         [   CmdDataWidth-1:0] cmd_tdata_i,
    input logic                               cmd_tlast_i,
    input logic                               cmd_tuser_i,
    input logic                               cpl_tvalid_o,
    input logic                               cpl_tready_i,
    input logic         [   CmdDataWidth-1:0] cpl_tdata_o,
    input logic                               cpl_tlast_o,
    input logic                               cpl_tuser_o,
    input gbl_mnt_req_t [     TableCount-1:0] raw_mnt_req_o,
    input logic         [     TableCount-1:0] raw_mnt_gnt_i,
    input gbl_mnt_rsp_t [     TableCount-1:0] raw_mnt_rsp_i,
    input gbl_mnt_req_t [     TableCount-1:0] eng_mnt_req_o,
    input logic         [     TableCount-1:0] eng_mnt_gnt_i,
    input logic         [DrainCountWidth-1:0] admit_count_i,
    input logic         [DrainCountWidth-1:0] retire_count_i,
    input gbl_down_wr_t                       down_wr_o,
    input gbl_perr_t                          perr_o,
    input logic                               exec_cpl_push,
    input gbl_cpl_hdr_t                       exec_cpl_hdr,
    input logic                               cpl_exec_room,
    input logic                               hand_pop,
    input logic         [    EngineCount-1:0] cpl_exec_engine_open
);

  // Commands that can be inside the unit at once: the open packet, its stashed
  // successor, the parser queue, the execution slot, the completion queue and
  // the output register, with margin
  localparam int unsigned TrackDepth = 16;
  localparam int unsigned TrackPtrWidth = $clog2(TrackDepth);
  localparam int unsigned TrackCountWidth = $clog2(TrackDepth + 1);
  localparam int unsigned TotalWidth = 48;
  localparam int unsigned GrantCountWidth = 4;

  typedef struct packed {
    logic [7:0] opcode;
    logic [7:0] tag;
  } hdr_id_t;

  typedef struct packed {
    logic                  has_write;
    logic [TotalWidth-1:0] target;
  } drain_t;

  logic cmd_first_fire;
  logic cpl_fire;
  logic cpl_first_fire;
  gbl_cpl_hdr_t cpl_hdr;

  assign cmd_first_fire = cmd_tvalid_i && cmd_tready_o && cmd_tuser_i;
  assign cpl_fire       = cpl_tvalid_o && cpl_tready_i;
  assign cpl_first_fire = cpl_fire && cpl_tuser_o;
  assign cpl_hdr        = gbl_cpl_hdr_t'(cpl_tdata_o);

  // ---------------------------------------------------------------------------
  // Reset, initialization and the unused outputs
  // ---------------------------------------------------------------------------

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !cmd_tready_o && !cpl_tvalid_o && !down_wr_o.valid)
  else $error("cmd_tready, cpl_tvalid or down_wr valid high in reset");

  a_ready_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_tready_o |-> init_done_i)
  else $error("command beat accepted before init_done");

  a_perr_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) perr_o == '0)
  else $error("perr_o driven although no parity is checked");

  // ---------------------------------------------------------------------------
  // Stream handshakes
  // ---------------------------------------------------------------------------

  a_cmd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_tvalid_i && !cmd_tready_o |=> cmd_tvalid_i)
  else $error("environment: cmd_tvalid dropped before cmd_tready");

  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_tvalid_i && !cmd_tready_o |=> $stable(
      cmd_tdata_i
  ) && $stable(
      cmd_tlast_i
  ) && $stable(
      cmd_tuser_i
  ))
  else $error("environment: command beat changed while waiting for cmd_tready");

  a_cpl_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_tvalid_o && !cpl_tready_i |=> cpl_tvalid_o)
  else $error("cpl_tvalid dropped before cpl_tready");

  a_cpl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_tvalid_o && !cpl_tready_i |=> $stable(
      cpl_tdata_o
  ) && $stable(
      cpl_tlast_o
  ) && $stable(
      cpl_tuser_o
  ))
  else $error("completion beat changed while waiting for cpl_tready");

  // ---------------------------------------------------------------------------
  // Completion packet shape: a header, then three data beats for a good raw read
  // ---------------------------------------------------------------------------

  logic [1:0] cpl_beats_left_q;
  logic [1:0] cpl_beats_expected;

  assign cpl_beats_expected = ((cpl_hdr.opcode == OpRawRead) && (cpl_hdr.status == StOk)) ?
      2'(RawBeats) : 2'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_beats_left_q <= '0;
    end else if (cpl_fire) begin
      cpl_beats_left_q <= cpl_tuser_o ? cpl_beats_expected : cpl_beats_left_q - 1'b1;
    end
  end

  a_cpl_first_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_tvalid_o |-> cpl_tuser_o == (cpl_beats_left_q == '0))
  else $error("cpl_tuser not exactly on the first beat of a completion");

  a_cpl_last_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_tvalid_o |-> cpl_tlast_o ==
      (cpl_tuser_o ? (cpl_beats_expected == '0) : (cpl_beats_left_q == 2'd1)))
  else $error("cpl_tlast not exactly on the last beat of a completion");

  a_cpl_header_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_tvalid_o && cpl_tuser_o |-> (cpl_hdr.rsvd == '0) && (cpl_hdr.info == '0))
  else $error("completion reserved or info field not zero");

  // ---------------------------------------------------------------------------
  // One completion per accepted header, in order
  // ---------------------------------------------------------------------------

  hdr_id_t                       hdr_track_q  [TrackDepth];
  logic    [  TrackPtrWidth-1:0] hdr_wr_ptr_q;
  logic    [  TrackPtrWidth-1:0] hdr_rd_ptr_q;
  logic    [TrackCountWidth-1:0] hdr_count_q;
  hdr_id_t                       hdr_in;
  hdr_id_t                       hdr_expected;

  assign hdr_in       = hdr_id_t'(cmd_tdata_i[CmdDataWidth-1-:$bits(hdr_id_t)]);
  assign hdr_expected = hdr_track_q[hdr_rd_ptr_q];

  always_ff @(posedge clk_i) begin
    if (cmd_first_fire) begin
      hdr_track_q[hdr_wr_ptr_q] <= hdr_in;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_wr_ptr_q <= '0;
      hdr_rd_ptr_q <= '0;
      hdr_count_q  <= '0;
    end else begin
      if (cmd_first_fire) begin
        hdr_wr_ptr_q <= hdr_wr_ptr_q + 1'b1;
      end
      if (cpl_first_fire) begin
        hdr_rd_ptr_q <= hdr_rd_ptr_q + 1'b1;
      end
      if (cmd_first_fire != cpl_first_fire) begin
        hdr_count_q <= cmd_first_fire ? hdr_count_q + 1'b1 : hdr_count_q - 1'b1;
      end
    end
  end

  a_track_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_first_fire |-> 32'(hdr_count_q) < TrackDepth)
  else $error("checker header tracker overflow");

  a_cpl_has_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_tvalid_o && cpl_tuser_o |-> hdr_count_q != '0)
  else $error("completion without an accepted command header");

  a_cpl_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_tvalid_o && cpl_tuser_o |->
      (cpl_hdr.opcode == hdr_expected.opcode) && (cpl_hdr.tag == hdr_expected.tag))
  else $error("completion opcode or tag differs from the oldest open command");

  // ---------------------------------------------------------------------------
  // Table requests and grants
  // ---------------------------------------------------------------------------

  logic [     TableCount-1:0] raw_req_valid;
  logic [     TableCount-1:0] raw_req_we;
  logic [     TableCount-1:0] eng_req_valid;
  logic [     TableCount-1:0] raw_grant;
  logic [     TableCount-1:0] eng_grant;
  logic                       write_grant;
  logic                       any_grant;
  logic [GrantCountWidth-1:0] grant_count_q;
  logic [GrantCountWidth-1:0] grant_count;
  logic [GrantCountWidth-1:0] grant_expected;

  for (genvar tbl = 0; tbl < TableCount; tbl++) begin : g_table
    assign raw_req_valid[tbl] = raw_mnt_req_o[tbl].valid;
    assign raw_req_we[tbl]    = raw_mnt_req_o[tbl].we;
    assign eng_req_valid[tbl] = eng_mnt_req_o[tbl].valid;
    assign raw_grant[tbl]     = raw_mnt_req_o[tbl].valid && raw_mnt_gnt_i[tbl];
    assign eng_grant[tbl]     = eng_mnt_req_o[tbl].valid && eng_mnt_gnt_i[tbl];

    a_raw_req_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        raw_mnt_req_o[tbl].valid && !raw_mnt_gnt_i[tbl] |=> $stable(
        raw_mnt_req_o[tbl]
    ))
    else $error("raw request withdrawn or changed before its grant");

    a_eng_req_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        eng_mnt_req_o[tbl].valid && !eng_mnt_gnt_i[tbl] |=> $stable(
        eng_mnt_req_o[tbl]
    ))
    else $error("engine request withdrawn or changed before its grant");

    a_raw_gnt_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        raw_mnt_gnt_i[tbl] |-> raw_mnt_req_o[tbl].valid)
    else $error("environment: raw grant without a request");

    a_eng_gnt_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        eng_mnt_gnt_i[tbl] |-> eng_mnt_req_o[tbl].valid)
    else $error("environment: engine grant without a request");

    a_raw_read_return :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        raw_grant[tbl] && !raw_mnt_req_o[tbl].we |->
        ##(gbl_response_latency(TableIdWidth'(tbl))) raw_mnt_rsp_i[tbl].rvalid)
    else $error("environment: raw read word not returned in its table's response latency");
  end

  assign write_grant = ((raw_grant & raw_req_we) != '0) || (eng_grant != '0);
  assign any_grant   = (raw_grant != '0) || (eng_grant != '0);

  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      {raw_req_valid, eng_req_valid}
  ) <= 1)
  else $error("more than one table request at once");

  // Grants and down-bit writes since the last command left the executor
  assign grant_count = grant_count_q + GrantCountWidth'(any_grant) +
      GrantCountWidth'(down_wr_o.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_count_q <= '0;
    end else if (exec_cpl_push || any_grant || down_wr_o.valid) begin
      grant_count_q <= exec_cpl_push ? '0 : grant_count;
    end
  end

  always_comb begin
    grant_expected = '0;
    if (exec_cpl_hdr.status == StOk) begin
      case (gbl_opcode_e'(exec_cpl_hdr.opcode))
        OpRawRead, OpRawWrite, OpSeedWrite, OpGroupDown: grant_expected = GrantCountWidth'(1);
        OpNexthopWrite: grant_expected = GrantCountWidth'(2);
        default: grant_expected = '0;
      endcase
    end
  end

  a_grants_per_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_cpl_push |-> grant_count == grant_expected)
  else $error("command took a different number of grants than its accesses");

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exec_cpl_push |-> cpl_exec_room)
  else $error("completion queue written when full");

  // ---------------------------------------------------------------------------
  // Drain marks
  // ---------------------------------------------------------------------------

  // Retirements are totalled wide, and each write records the total that must be
  // reached before its command may complete. This does not reuse the design's
  // wrapping comparison.
  logic   [DrainCountWidth-1:0] retire_prev_q;
  logic   [     TotalWidth-1:0] retired_total_q;
  logic   [     TotalWidth-1:0] retired_now;
  logic                         write_seen_q;
  logic   [     TotalWidth-1:0] write_target_q;
  logic   [     TotalWidth-1:0] write_target;
  logic                         write_now;
  drain_t                       drain_track_q   [TrackDepth];
  logic   [  TrackPtrWidth-1:0] drain_wr_ptr_q;
  logic   [  TrackPtrWidth-1:0] drain_rd_ptr_q;
  drain_t                       drain_head;
  drain_t                       drain_in;

  assign retired_now  = retired_total_q + TotalWidth'(DrainCountWidth'(retire_count_i - retire_prev_q));
  assign write_now = write_grant || down_wr_o.valid;
  assign write_target = retired_now + TotalWidth'(DrainCountWidth'(admit_count_i - retire_count_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_prev_q   <= '0;
      retired_total_q <= '0;
    end else begin
      retire_prev_q   <= retire_count_i;
      retired_total_q <= retired_now;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_seen_q   <= 1'b0;
      write_target_q <= '0;
    end else if (write_now || exec_cpl_push) begin
      write_seen_q   <= !exec_cpl_push;
      write_target_q <= write_target;
    end
  end

  // Commands handed to an engine hold their place with no write of their own;
  // the completion queue's checker covers the engine's mark
  always_comb begin
    drain_in.has_write = !hand_pop && (write_seen_q || write_now);
    drain_in.target    = write_now ? write_target : write_target_q;
  end

  assign drain_head = drain_track_q[drain_rd_ptr_q];

  always_ff @(posedge clk_i) begin
    if (exec_cpl_push || hand_pop) begin
      drain_track_q[drain_wr_ptr_q] <= drain_in;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wr_ptr_q <= '0;
      drain_rd_ptr_q <= '0;
    end else begin
      if (exec_cpl_push || hand_pop) begin
        drain_wr_ptr_q <= drain_wr_ptr_q + 1'b1;
      end
      if (cpl_first_fire) begin
        drain_rd_ptr_q <= drain_rd_ptr_q + 1'b1;
      end
    end
  end

  a_cpl_after_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_tvalid_o && cpl_tuser_o |-> !drain_head.has_write || (retired_now >= drain_head.target))
  else $error("writing command completed before its drain mark passed");

  a_write_has_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_cpl_push && (exec_cpl_hdr.status == StOk) &&
      (gbl_opcode_e'(exec_cpl_hdr.opcode) inside {OpRawWrite, OpNexthopWrite, OpSeedWrite, OpGroupDown}) |->
      drain_in.has_write)
  else $error("writing command left the executor without a write");

  // Raw access to an engine's table waits for that engine's earlier commands
  for (genvar tbl = 0; tbl < TableCount; tbl++) begin : g_raw_order
    localparam bit RouteTable = (tbl >= TblNode0) && (tbl <= TblResult);
    localparam bit LongTable = ((tbl >= TblHost0) && (tbl < TblOvlMember)) || (tbl == TblTernary);
    localparam bit GroupTable = ((tbl >= TblOvlGroup) && (tbl <= TblUndActivity)) ||
        (tbl == TblOvlMember) || (tbl == TblUndMember);

    a_raw_after_engine :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (raw_mnt_req_o[tbl].valid && raw_mnt_gnt_i[tbl]) |->
        !((RouteTable && cpl_exec_engine_open[EngRoute]) ||
          (LongTable && cpl_exec_engine_open[EngLong]) ||
          (GroupTable && cpl_exec_engine_open[EngGroup])))
    else $error("raw access to table %0d overtook an earlier engine command", tbl);
  end

  a_down_after_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      down_wr_o.valid |-> !cpl_exec_engine_open[EngGroup])
  else $error("group down overtook an earlier group command");

endmodule
// verilator lint_on SYNCASYNCNET
// verilator lint_on UNUSEDSIGNAL

bind gbl_cmd_dispatch gbl_cmd_dispatch_chk u_chk (.*);
