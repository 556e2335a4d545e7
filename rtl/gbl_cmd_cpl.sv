// In-order completion queue and completion stream
//
// Completions enter in command order with their drain mark, and each entry
// watches the retirement count until its mark has passed. A command handed to
// an engine enters as a pending entry, and the engine's completion fills the
// oldest pending entry of that engine later. Only the head may be sent, so a
// command never overtakes an earlier one. Beats go out through a register, and
// an entry leaves the queue when its last beat is loaded there.
module gbl_cmd_cpl
  import gbl_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               push_i,
    input  gbl_cpl_hdr_t                       push_hdr_i,
    input  logic                               push_mark_valid_i,
    input  logic         [DrainCountWidth-1:0] push_mark_i,
    input  logic                               push_data_valid_i,
    input  logic         [   MntDataWidth-1:0] push_data_i,
    input  logic                               push_pending_i,
    input  gbl_engine_e                        push_engine_i,
    input  logic         [    EngineCount-1:0] fill_valid_i,
    input  gbl_eng_cpl_t [    EngineCount-1:0] fill_i,
    output logic         [    EngineCount-1:0] engine_open_o,
    input  logic         [DrainCountWidth-1:0] retire_count_i,
    output logic                               room_o,
    output logic                               idle_o,
    output logic                               cpl_tvalid_o,
    input  logic                               cpl_tready_i,
    output logic         [   CmdDataWidth-1:0] cpl_tdata_o,
    output logic                               cpl_tlast_o,
    output logic                               cpl_tuser_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned BeatWidth = $clog2(RawBeats + 1);
  localparam logic [PtrWidth-1:0] PtrLast = PtrWidth'(Depth - 1);

  typedef logic [RawBeats-1:0][CmdDataWidth-1:0] cpl_data_t;

  // Entries
  logic         [                7:0]                             entry_opcode_q   [Depth];
  logic         [                7:0]                             entry_tag_q      [Depth];
  gbl_status_e                                                    entry_status_q   [Depth];
  logic         [DrainCountWidth-1:0]                             entry_mark_q     [Depth];
  cpl_data_t                                                      entry_data_q     [Depth];
  logic         [          Depth-1:0]                             entry_has_data_q;
  logic         [          Depth-1:0]                             entry_wait_q;
  logic         [          Depth-1:0]                             entry_pending_q;
  logic         [   CmdDataWidth-1:0]                             head_data;

  logic         [       PtrWidth-1:0]                             wr_ptr_q;
  logic         [       PtrWidth-1:0]                             rd_ptr_q;
  logic         [     CountWidth-1:0]                             count_q;
  logic                                                           pop;

  // Sender
  logic         [      BeatWidth-1:0]                             beat_q;
  logic                                                           head_ready;
  logic                                                           head_last;
  gbl_cpl_hdr_t                                                   head_hdr;
  logic         [   CmdDataWidth-1:0]                             head_beat;
  logic                                                           out_load;
  logic                                                           out_valid_q;
  logic         [   CmdDataWidth-1:0]                             out_data_q;
  logic                                                           out_last_q;
  logic                                                           out_first_q;

  // Pending entries of each engine, oldest first
  logic         [    EngineCount-1:0][   Depth-1:0][PtrWidth-1:0] pend_slot_q;
  logic         [    EngineCount-1:0][PtrWidth-1:0]               pend_wr_q;
  logic         [    EngineCount-1:0][PtrWidth-1:0]               pend_rd_q;
  logic         [    EngineCount-1:0][PtrWidth-1:0]               fill_slot;

  for (genvar eng = 0; eng < EngineCount; eng++) begin : g_pend
    logic                  pend_push;
    logic [CountWidth-1:0] open_q;

    assign pend_push      = push_i && push_pending_i && (push_engine_i == gbl_engine_e'(eng));
    assign fill_slot[eng] = pend_slot_q[eng][pend_rd_q[eng]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_slot_q[eng] <= '0;
      end else if (pend_push) begin
        pend_slot_q[eng][pend_wr_q[eng]] <= wr_ptr_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_wr_q[eng] <= '0;
      end else if (pend_push) begin
        pend_wr_q[eng] <= (pend_wr_q[eng] == PtrLast) ? '0 : pend_wr_q[eng] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_rd_q[eng] <= '0;
      end else if (fill_valid_i[eng]) begin
        pend_rd_q[eng] <= (pend_rd_q[eng] == PtrLast) ? '0 : pend_rd_q[eng] + 1'b1;
      end
    end

    // Commands the engine still owes a completion for
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q <= '0;
      end else if (pend_push != fill_valid_i[eng]) begin
        open_q <= pend_push ? open_q + 1'b1 : open_q - 1'b1;
      end
    end

    assign engine_open_o[eng] = open_q != '0;
  end

  // Queue storage, not reset
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_opcode_q[wr_ptr_q] <= push_hdr_i.opcode;
      entry_tag_q[wr_ptr_q]    <= push_hdr_i.tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i && push_data_valid_i) begin
      entry_data_q[wr_ptr_q] <= cpl_data_t'(push_data_i);
    end
  end

  // The reserved and info fields are always sent as zero
  logic unused_hdr;
  assign unused_hdr = ^{push_hdr_i.rsvd, push_hdr_i.info};

  // Per-entry status, mark and flags
  // The wait flag is cleared the first time the mark is seen to pass and never
  // set again, so a completion held back for more than half the count range of
  // retirements is not mistaken for one whose mark is still ahead. An engine
  // never fills the entry being pushed, because that entry is not pending yet.
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    logic                           entry_push;
    logic                           entry_passed;
    logic         [EngineCount-1:0] entry_fill;
    logic                           entry_filled;
    gbl_eng_cpl_t                   fill_word;

    assign entry_push   = push_i && (wr_ptr_q == PtrWidth'(unsigned'(entry)));
    assign entry_passed = gbl_mark_passed(retire_count_i, entry_mark_q[entry]);
    assign entry_filled = entry_fill != '0;

    // Completions always carry info zero
    logic unused_fill_info;
    assign unused_fill_info = ^fill_word.info;

    always_comb begin
      fill_word = fill_i[0];
      for (int eng = 0; eng < EngineCount; eng++) begin
        entry_fill[eng] = fill_valid_i[eng] && (fill_slot[eng] == PtrWidth'(unsigned'(entry)));
        if (entry_fill[eng]) fill_word = fill_i[eng];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_status_q[entry] <= StOk;
        entry_mark_q[entry]   <= '0;
      end else if (entry_push) begin
        entry_status_q[entry] <= push_hdr_i.status;
        entry_mark_q[entry]   <= push_mark_i;
      end else if (entry_filled) begin
        entry_status_q[entry] <= fill_word.status;
        entry_mark_q[entry]   <= fill_word.mark;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_pending_q[entry] <= 1'b0;
      end else if (entry_push || entry_filled) begin
        entry_pending_q[entry] <= entry_push && push_pending_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_has_data_q[entry] <= 1'b0;
      end else if (entry_push) begin
        entry_has_data_q[entry] <= push_data_valid_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_wait_q[entry] <= 1'b0;
      end else if (entry_push) begin
        entry_wait_q[entry] <= !push_pending_i && push_mark_valid_i &&
            !gbl_mark_passed(retire_count_i, push_mark_i);
      end else if (entry_filled) begin
        entry_wait_q[entry] <= fill_word.mark_valid &&
            !gbl_mark_passed(retire_count_i, fill_word.mark);
      end else if (entry_wait_q[entry] && entry_passed) begin
        entry_wait_q[entry] <= 1'b0;
      end
    end
  end

  // Queue control
  assign room_o = count_q != CountWidth'(Depth);
  assign idle_o = (count_q == '0) && !out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
    end else if (push_i) begin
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
      count_q <= '0;
    end else if (push_i != pop) begin
      count_q <= push_i ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Head beat
  always_comb begin
    head_hdr        = '0;
    head_hdr.opcode = entry_opcode_q[rd_ptr_q];
    head_hdr.tag    = entry_tag_q[rd_ptr_q];
    head_hdr.status = entry_status_q[rd_ptr_q];
  end

  assign head_ready = (count_q != '0) && !entry_wait_q[rd_ptr_q] && !entry_pending_q[rd_ptr_q];
  assign head_last  = !entry_has_data_q[rd_ptr_q] || (beat_q == BeatWidth'(RawBeats));
  // Data beat by compare, so no index can pass the last beat
  always_comb begin
    head_data = entry_data_q[rd_ptr_q][0];
    for (int beat = 1; beat < RawBeats; beat++) begin
      if (beat_q == BeatWidth'(beat + 1)) head_data = entry_data_q[rd_ptr_q][beat];
    end
  end

  assign head_beat = (beat_q == '0) ? CmdDataWidth'(head_hdr) : head_data;

  assign out_load = head_ready && (!out_valid_q || cpl_tready_i);
  assign pop = out_load && head_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (out_load) begin
      beat_q <= head_last ? '0 : beat_q + 1'b1;
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load || cpl_tready_i) begin
      out_valid_q <= out_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_data_q  <= '0;
      out_last_q  <= 1'b0;
      out_first_q <= 1'b0;
    end else if (out_load) begin
      out_data_q  <= head_beat;
      out_last_q  <= head_last;
      out_first_q <= beat_q == '0;
    end
  end

  assign cpl_tvalid_o = out_valid_q;
  assign cpl_tdata_o  = out_data_q;
  assign cpl_tlast_o  = out_last_q;
  assign cpl_tuser_o  = out_first_q;

endmodule
