// Command stream framing and parsed-command queue
//
// Beats are written straight into the queue entry at the write pointer, so a
// packet is assembled in place and committed with its framing status when it
// closes. A header is recognised only on a beat with the start flag, and any
// other beat outside an open packet is dropped, which resynchronises the stream
// after reset and after a malformed packet. The queue head is the hand-off
// point to the executors, tagged with the engine class of its opcode.
module gbl_cmd_parser
  import gbl_pkg::*;
#(
    parameter int unsigned Depth = 2
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              init_done_i,
    input  logic                                              cmd_tvalid_i,
    output logic                                              cmd_tready_o,
    input  logic         [CmdDataWidth-1:0]                   cmd_tdata_i,
    input  logic                                              cmd_tlast_i,
    input  logic                                              cmd_tuser_i,
    output logic                                              head_valid_o,
    output gbl_cmd_hdr_t                                      head_hdr_o,
    output logic         [    RawBeats-1:0][CmdDataWidth-1:0] head_payload_o,
    output gbl_status_e                                       head_status_o,
    output logic                                              head_route_o,
    output logic                                              head_group_o,
    input  logic                                              head_pop_i,
    output logic                                              drop_beat_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned FillWidth = $clog2(Depth + 1);
  localparam int unsigned BeatIdxWidth = $clog2(RawBeats + 1);
  localparam logic [PtrWidth-1:0] PtrLast = PtrWidth'(Depth - 1);

  typedef logic [RawBeats-1:0][CmdDataWidth-1:0] payload_t;

  // Packet in assembly
  logic                            packet_open_q;
  logic                            op_known_q;
  logic         [BeatIdxWidth-1:0] op_beats_q;
  logic         [BeatIdxWidth-1:0] beat_idx_q;

  // First beat held back while the packet it closed is committed
  logic                            stash_valid_q;
  logic         [CmdDataWidth-1:0] stash_data_q;
  logic                            stash_last_q;

  // Queue
  gbl_cmd_hdr_t                    entry_hdr_q    [Depth];
  payload_t                        entry_payload_q[Depth];
  gbl_status_e                     entry_status_q [Depth];
  logic         [    PtrWidth-1:0] wr_ptr_q;
  logic         [    PtrWidth-1:0] rd_ptr_q;
  logic         [   FillWidth-1:0] fill_q;
  logic                            entry_free;

  logic                            live_beat;
  logic                            replay;
  logic                            beat_valid;
  logic                            beat_first;
  logic                            beat_last;
  logic         [CmdDataWidth-1:0] beat_data;
  gbl_cmd_hdr_t                    beat_hdr;
  logic                            hdr_known;
  logic         [BeatIdxWidth-1:0] hdr_beats;
  logic                            payload_final;

  logic                            hdr_write;
  logic                            payload_write;
  logic                            commit;
  gbl_status_e                     commit_status;
  logic                            open_set;
  logic                            open_clear;
  logic                            stash_set;
  logic                            drop;
  logic                            idx_advance;
  logic                            pop;

  // Beat source
  assign entry_free   = fill_q != FillWidth'(Depth);
  assign cmd_tready_o = init_done_i && entry_free && !stash_valid_q;
  assign live_beat    = cmd_tvalid_i && cmd_tready_o;
  assign replay       = stash_valid_q && entry_free;
  assign beat_valid   = live_beat || replay;
  assign beat_first   = replay || cmd_tuser_i;
  assign beat_last    = replay ? stash_last_q : cmd_tlast_i;
  assign beat_data    = replay ? stash_data_q : cmd_tdata_i;
  assign beat_hdr     = gbl_cmd_hdr_t'(beat_data);

  // Payload beats per opcode
  always_comb begin
    hdr_known = 1'b1;
    hdr_beats = '0;
    case (gbl_opcode_e'(beat_hdr.opcode))
      OpNop, OpRawRead, OpGroupDelete, OpGroupDown: hdr_beats = BeatIdxWidth'(0);
      OpNexthopWrite, OpSeedWrite, OpGroupCreate, OpMemberAdd, OpMemberRemove, OpMemberWeight,
          OpGroupSwap:
      hdr_beats = BeatIdxWidth'(1);
      OpRouteDelete, OpRoutePrune: hdr_beats = BeatIdxWidth'(2);
      OpRawWrite, OpRouteAdd, OpRouteModify: hdr_beats = BeatIdxWidth'(3);
      default: hdr_known = 1'b0;
    endcase
  end

  assign payload_final = (beat_idx_q + 1'b1) == op_beats_q;

  // Framing
  always_comb begin
    hdr_write     = 1'b0;
    payload_write = 1'b0;
    commit        = 1'b0;
    commit_status = StOk;
    open_set      = 1'b0;
    open_clear    = 1'b0;
    stash_set     = 1'b0;
    drop          = 1'b0;
    idx_advance   = 1'b0;
    if (beat_valid) begin
      if (beat_first && packet_open_q) begin
        // A start inside an open packet closes it. The new header waits one
        // clock in the stash, because its entry is the one after this commit.
        commit        = 1'b1;
        commit_status = StMalformed;
        open_clear    = 1'b1;
        stash_set     = 1'b1;
      end else if (beat_first) begin
        hdr_write = 1'b1;
        if (beat_last) begin
          commit = 1'b1;
          if (!hdr_known) begin
            commit_status = StBadOpcode;
          end else if (hdr_beats != '0) begin
            commit_status = StMalformed;
          end
        end else if (hdr_known && (hdr_beats == '0)) begin
          commit        = 1'b1;
          commit_status = StMalformed;
        end else begin
          open_set = 1'b1;
        end
      end else if (!packet_open_q) begin
        drop = 1'b1;
      end else if (op_known_q) begin
        payload_write = 1'b1;
        if (beat_last || payload_final) begin
          commit     = 1'b1;
          open_clear = 1'b1;
          if (!(beat_last && payload_final)) begin
            commit_status = StMalformed;
          end
        end else begin
          idx_advance = 1'b1;
        end
      end else if (beat_last) begin
        commit        = 1'b1;
        commit_status = StBadOpcode;
        open_clear    = 1'b1;
      end
    end
  end

  // Packet state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_open_q <= 1'b0;
    end else if (open_set || open_clear) begin
      packet_open_q <= open_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_known_q <= 1'b0;
      op_beats_q <= '0;
    end else if (hdr_write) begin
      op_known_q <= hdr_known;
      op_beats_q <= hdr_beats;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_idx_q <= '0;
    end else if (hdr_write || idx_advance) begin
      beat_idx_q <= hdr_write ? '0 : beat_idx_q + 1'b1;
    end
  end

  // Stash
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_valid_q <= 1'b0;
    end else if (stash_set || replay) begin
      stash_valid_q <= stash_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_data_q <= '0;
      stash_last_q <= 1'b0;
    end else if (stash_set) begin
      stash_data_q <= beat_data;
      stash_last_q <= beat_last;
    end
  end

  // Queue storage. The header and status are reset, because the dispatcher
  // decodes the head's opcode into its engine choice even while the queue is
  // empty. The payload is not reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < Depth; entry++) begin
        entry_hdr_q[entry] <= '0;
      end
    end else if (hdr_write) begin
      entry_hdr_q[wr_ptr_q] <= beat_hdr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (payload_write) begin
      entry_payload_q[wr_ptr_q][beat_idx_q] <= beat_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < Depth; entry++) begin
        entry_status_q[entry] <= StOk;
      end
    end else if (commit) begin
      entry_status_q[wr_ptr_q] <= commit_status;
    end
  end

  // Queue control
  assign pop = head_pop_i && head_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
    end else if (commit) begin
      wr_ptr_q <= (wr_ptr_q == PtrLast) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
    end else if (pop) begin
      rd_ptr_q <= (rd_ptr_q == PtrLast) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (commit != pop) begin
      fill_q <= commit ? fill_q + 1'b1 : fill_q - 1'b1;
    end
  end

  // Dropped beat pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_beat_o <= 1'b0;
    end else begin
      drop_beat_o <= drop;
    end
  end

  // Queue head and its engine class
  assign head_valid_o   = fill_q != '0;
  assign head_hdr_o     = entry_hdr_q[rd_ptr_q];
  assign head_payload_o = entry_payload_q[rd_ptr_q];
  assign head_status_o  = entry_status_q[rd_ptr_q];
  assign head_route_o   = head_hdr_o.opcode[7:4] == 4'h1;
  assign head_group_o   = (head_hdr_o.opcode[7:4] == 4'h2) && (head_hdr_o.opcode != OpGroupDown);

endmodule
