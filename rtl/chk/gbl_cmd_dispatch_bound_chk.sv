// Completion bound of gbl_cmd_dispatch
// A no-operation, raw read, raw write, next-hop write, seed write or group down
// command whose header arrives when every earlier completion has been
// transferred must offer its completion header within five clocks (six with a
// table request), plus the clocks its table requests waited for a grant, plus
// the clocks from its last table access until its drain mark passed, after its
// last beat. The formal harness formal/gbl_cmd_bound_fv.sv proves the same
// rule.
// verilator lint_off UNUSEDSIGNAL
module gbl_cmd_dispatch_bound_chk
  import gbl_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               cmd_tvalid_i,
    input logic                               cmd_tready_o,
    input logic         [   CmdDataWidth-1:0] cmd_tdata_i,
    input logic                               cmd_tlast_i,
    input logic                               cmd_tuser_i,
    input logic                               cpl_tvalid_o,
    input logic                               cpl_tready_i,
    input logic                               cpl_tlast_o,
    input logic                               cpl_tuser_o,
    input gbl_mnt_req_t [     TableCount-1:0] raw_mnt_req_o,
    input logic         [     TableCount-1:0] raw_mnt_gnt_i,
    input gbl_mnt_req_t [     TableCount-1:0] eng_mnt_req_o,
    input logic         [     TableCount-1:0] eng_mnt_gnt_i,
    input logic         [DrainCountWidth-1:0] admit_count_i,
    input logic         [DrainCountWidth-1:0] retire_count_i,
    input logic                               exec_cpl_push
);

  localparam int unsigned OwedWidth = 8;
  localparam int unsigned WaitWidth = 16;
  localparam int unsigned SlackClocks = 5;

  typedef enum logic [1:0] {
    TrackIdle,
    TrackBeats,
    TrackWait
  } track_state_e;

  gbl_cmd_hdr_t                       beat_hdr;
  logic                               beat_accept;
  logic                               header_accept;
  logic                               cpl_last_fire;
  logic                               cpl_offered;
  logic                               track_own;
  logic         [                7:0] track_op_q;
  logic                               track_late_q;
  logic         [                2:0] track_beats;
  logic                               port_wait;
  logic                               drain_wait;
  logic         [      OwedWidth-1:0] owed_q;
  track_state_e                       track_state_q;
  logic         [                2:0] track_left_q;
  logic                               pushed_q;
  logic         [DrainCountWidth-1:0] mark_q;
  logic         [      WaitWidth-1:0] elapsed_q;
  logic         [      WaitWidth-1:0] grant_wait_q;
  logic         [      WaitWidth-1:0] drain_wait_q;

  assign beat_hdr      = gbl_cmd_hdr_t'(cmd_tdata_i);
  assign beat_accept   = cmd_tvalid_i && cmd_tready_o;
  assign header_accept = beat_accept && cmd_tuser_i;
  assign cpl_last_fire = cpl_tvalid_o && cpl_tready_i && cpl_tlast_o;
  assign cpl_offered   = cpl_tvalid_o && cpl_tuser_o;
  assign track_own     = beat_hdr.opcode inside {OpNop, OpRawRead, OpRawWrite, OpNexthopWrite,
      OpSeedWrite, OpGroupDown};

  always_comb begin
    case (beat_hdr.opcode)
      OpRawWrite: track_beats = 3'(RawBeats + 1);
      OpNexthopWrite, OpSeedWrite: track_beats = 3'd2;
      default: track_beats = 3'd1;
    endcase
  end

  // Table requests waiting for their grant
  always_comb begin
    port_wait = 1'b0;
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      if ((raw_mnt_req_o[tbl].valid && !raw_mnt_gnt_i[tbl]) ||
          (eng_mnt_req_o[tbl].valid && !eng_mnt_gnt_i[tbl])) begin
        port_wait = 1'b1;
      end
    end
  end

  assign drain_wait = pushed_q && !gbl_mark_passed(retire_count_i, mark_q);

  // Commands whose completion packet has not been transferred
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (header_accept != cpl_last_fire) begin
      owed_q <= cpl_last_fire ? owed_q - 1'b1 : owed_q + 1'b1;
    end
  end

  // Tracked command, dropped if its packet turns out malformed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_state_q <= TrackIdle;
      track_left_q  <= '0;
      track_op_q    <= '0;
      track_late_q  <= 1'b0;
    end else begin
      case (track_state_q)
        TrackIdle: begin
          if (header_accept && track_own && (owed_q == '0)) begin
            track_op_q <= beat_hdr.opcode;
            // A raw read of a host table way returns its word a clock later
            track_late_q <= (beat_hdr.opcode == OpRawRead) &&
                (gbl_response_latency(beat_hdr.arg[36:32]) > SramReadLatency);
            if (cmd_tlast_i) begin
              track_state_q <= (track_beats == 3'd1) ? TrackWait : TrackIdle;
            end else begin
              track_state_q <= (track_beats == 3'd1) ? TrackIdle : TrackBeats;
            end
            track_left_q <= track_beats - 1'b1;
          end
        end
        TrackBeats: begin
          if (beat_accept) begin
            track_left_q <= track_left_q - 1'b1;
            if (cmd_tuser_i || (cmd_tlast_i != (track_left_q == 3'd1))) begin
              track_state_q <= TrackIdle;
            end else if (cmd_tlast_i) begin
              track_state_q <= TrackWait;
            end
          end
        end
        TrackWait: begin
          if (cpl_offered) begin
            track_state_q <= TrackIdle;
          end
        end
        default: track_state_q <= TrackIdle;
      endcase
    end
  end

  // Clocks since the last beat, waiting for a grant and waiting for the drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q    <= '0;
      grant_wait_q <= '0;
      drain_wait_q <= '0;
      pushed_q     <= 1'b0;
      mark_q       <= '0;
    end else if (track_state_q != TrackWait) begin
      elapsed_q    <= '0;
      grant_wait_q <= '0;
      drain_wait_q <= '0;
      pushed_q     <= 1'b0;
    end else begin
      elapsed_q <= elapsed_q + 1'b1;
      if (!pushed_q && port_wait) begin
        grant_wait_q <= grant_wait_q + 1'b1;
      end
      if (drain_wait) begin
        drain_wait_q <= drain_wait_q + 1'b1;
      end
      if (!pushed_q && exec_cpl_push) begin
        pushed_q <= 1'b1;
        mark_q   <= admit_count_i;
      end
    end
  end

  a_own_cpl_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (track_state_q == TrackWait) |->
      (32'(elapsed_q) <= 32'(grant_wait_q) + 32'(drain_wait_q) + SlackClocks +
      32'(track_op_q inside {OpRawRead, OpRawWrite, OpSeedWrite, OpNexthopWrite}) +
      32'(track_late_q)))
  else $error("command completion offered later than its grant and drain waits allow");

endmodule

bind gbl_cmd_dispatch gbl_cmd_dispatch_bound_chk u_bound_chk (.*);
