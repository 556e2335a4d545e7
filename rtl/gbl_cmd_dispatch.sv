// Command dispatch
//
// The parser frames the command stream into a short queue. Raw, next-hop, seed
// and group down commands go to the executor, and route and group commands are
// handed to their engine through one hand-off register, with a pending entry
// in the completion queue that the engine's completion fills later. The
// completion queue sends completions in command order once their drain marks
// have passed, so engines run in parallel while software sees one order.
module gbl_cmd_dispatch
  import gbl_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               init_done_i,
    input  logic                               cmd_tvalid_i,
    output logic                               cmd_tready_o,
    input  logic         [   CmdDataWidth-1:0] cmd_tdata_i,
    input  logic                               cmd_tlast_i,
    input  logic                               cmd_tuser_i,
    output logic                               cpl_tvalid_o,
    input  logic                               cpl_tready_i,
    output logic         [   CmdDataWidth-1:0] cpl_tdata_o,
    output logic                               cpl_tlast_o,
    output logic                               cpl_tuser_o,
    output gbl_mnt_req_t [     TableCount-1:0] raw_mnt_req_o,
    input  logic         [     TableCount-1:0] raw_mnt_gnt_i,
    input  gbl_mnt_rsp_t [     TableCount-1:0] raw_mnt_rsp_i,
    output gbl_mnt_req_t [     TableCount-1:0] eng_mnt_req_o,
    input  logic         [     TableCount-1:0] eng_mnt_gnt_i,
    input  gbl_mnt_rsp_t [     TableCount-1:0] eng_mnt_rsp_i,
    input  logic         [DrainCountWidth-1:0] admit_count_i,
    input  logic         [DrainCountWidth-1:0] retire_count_i,
    output logic         [    EngineCount-1:0] eng_cmd_valid_o,
    input  logic         [    EngineCount-1:0] eng_cmd_ready_i,
    output gbl_eng_cmd_t                       eng_cmd_o,
    input  logic         [    EngineCount-1:0] eng_cpl_valid_i,
    output logic         [    EngineCount-1:0] eng_cpl_ready_o,
    input  gbl_eng_cpl_t [    EngineCount-1:0] eng_cpl_i,
    output gbl_down_wr_t                       down_wr_o,
    output logic                               drop_beat_o,
    output gbl_perr_t                          perr_o
);

  import gbl_cfg_pkg::V6AddrWidth;

  localparam int unsigned CmdQueueDepth = 2;
  localparam int unsigned CplQueueDepth = 8;

  logic                                                            parse_exec_valid;
  gbl_cmd_hdr_t                                                    parse_exec_hdr;
  logic         [                  RawBeats-1:0][CmdDataWidth-1:0] parse_exec_payload;
  gbl_status_e                                                     parse_exec_status;
  logic                                                            parse_exec_route;
  logic                                                            parse_exec_group;
  logic                                                            parse_exec_engine;
  logic                                                            exec_parse_pop;
  logic                                                            exec_hand_busy;
  logic         [               EngineCount-1:0]                   cpl_exec_engine_open;

  logic                                                            exec_cpl_push;
  gbl_cpl_hdr_t                                                    exec_cpl_hdr;
  logic                                                            exec_cpl_mark_valid;
  logic         [           DrainCountWidth-1:0]                   exec_cpl_mark;
  logic                                                            exec_cpl_data_valid;
  logic         [              MntDataWidth-1:0]                   exec_cpl_data;
  logic                                                            cpl_exec_room;
  logic                                                            cpl_exec_idle;

  gbl_engine_e                                                     head_engine;
  logic                                                            hand_pop;
  logic                                                            hand_free;
  logic                                                            hand_valid_q;
  gbl_engine_e                                                     hand_engine_q;
  logic         [(1 << $bits(gbl_engine_e))-1:0]                   eng_ready_all;
  gbl_eng_cmd_t                                                    hand_cmd_q;
  logic                                                            cpl_push;
  gbl_cpl_hdr_t                                                    cpl_push_hdr;

  // Framing
  gbl_cmd_parser #(
      .Depth(CmdQueueDepth)
  ) u_parser (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .cmd_tvalid_i  (cmd_tvalid_i),
      .cmd_tready_o  (cmd_tready_o),
      .cmd_tdata_i   (cmd_tdata_i),
      .cmd_tlast_i   (cmd_tlast_i),
      .cmd_tuser_i   (cmd_tuser_i),
      .head_valid_o  (parse_exec_valid),
      .head_hdr_o    (parse_exec_hdr),
      .head_payload_o(parse_exec_payload),
      .head_status_o (parse_exec_status),
      .head_route_o  (parse_exec_route),
      .head_group_o  (parse_exec_group),
      .head_pop_i    (exec_parse_pop || hand_pop),
      .drop_beat_o   (drop_beat_o)
  );

  // Engine hand-off
  // A malformed route or group command stays with the executor, which completes
  // it with its framing status.
  assign parse_exec_engine = (parse_exec_route || parse_exec_group) && (parse_exec_status == StOk);

  always_comb begin
    head_engine = EngGroup;
    if (parse_exec_route) begin
      head_engine = EngRoute;
      if (parse_exec_hdr.arg[RouteArgFamilyBit] &&
          (32'(parse_exec_hdr.arg[RouteArgLenLsb+:8]) > V6AddrWidth)) begin
        head_engine = EngLong;
      end
    end
  end

  // The executor's slot must be empty first, so that completions enter the
  // queue in command order.
  assign eng_ready_all = $bits(eng_ready_all)'(eng_cmd_ready_i);
  assign hand_free = !hand_valid_q || eng_ready_all[hand_engine_q];
  assign hand_pop = parse_exec_valid && parse_exec_engine && hand_free && !exec_hand_busy &&
      cpl_exec_room && (!parse_exec_hdr.fence || cpl_exec_idle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hand_valid_q  <= 1'b0;
      hand_engine_q <= EngRoute;
    end else if (hand_free) begin
      hand_valid_q  <= hand_pop;
      hand_engine_q <= head_engine;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hand_pop) begin
      hand_cmd_q.hdr     <= parse_exec_hdr;
      hand_cmd_q.payload <= parse_exec_payload;
    end
  end

  for (genvar eng = 0; eng < EngineCount; eng++) begin : g_hand
    assign eng_cmd_valid_o[eng] = hand_valid_q && (hand_engine_q == gbl_engine_e'(eng));
  end

  assign eng_cmd_o       = hand_cmd_q;
  assign eng_cpl_ready_o = '1;

  // Execution
  gbl_cmd_exec u_exec (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_valid_i    (parse_exec_valid),
      .head_hdr_i      (parse_exec_hdr),
      .head_payload_i  (parse_exec_payload),
      .head_status_i   (parse_exec_status),
      .head_engine_i   (parse_exec_engine),
      .head_pop_o      (exec_parse_pop),
      .busy_o          (exec_hand_busy),
      .engine_open_i   (cpl_exec_engine_open),
      .raw_mnt_req_o   (raw_mnt_req_o),
      .raw_mnt_gnt_i   (raw_mnt_gnt_i),
      .raw_mnt_rsp_i   (raw_mnt_rsp_i),
      .eng_mnt_req_o   (eng_mnt_req_o),
      .eng_mnt_gnt_i   (eng_mnt_gnt_i),
      .admit_count_i   (admit_count_i),
      .down_wr_o       (down_wr_o),
      .cpl_room_i      (cpl_exec_room),
      .cpl_idle_i      (cpl_exec_idle),
      .cpl_push_o      (exec_cpl_push),
      .cpl_hdr_o       (exec_cpl_hdr),
      .cpl_mark_valid_o(exec_cpl_mark_valid),
      .cpl_mark_o      (exec_cpl_mark),
      .cpl_data_valid_o(exec_cpl_data_valid),
      .cpl_data_o      (exec_cpl_data)
  );

  // Completions
  always_comb begin
    cpl_push_hdr = exec_cpl_hdr;
    if (hand_pop) begin
      cpl_push_hdr        = '0;
      cpl_push_hdr.opcode = parse_exec_hdr.opcode;
      cpl_push_hdr.tag    = parse_exec_hdr.tag;
      cpl_push_hdr.status = StOk;
    end
  end

  assign cpl_push = exec_cpl_push || hand_pop;

  gbl_cmd_cpl #(
      .Depth(CplQueueDepth)
  ) u_cpl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (cpl_push),
      .push_hdr_i       (cpl_push_hdr),
      // The executor's flags stay at its last command while its slot is empty,
      // so a hand-off push must not take them
      .push_mark_valid_i(exec_cpl_push && exec_cpl_mark_valid),
      .push_mark_i      (exec_cpl_mark),
      .push_data_valid_i(exec_cpl_push && exec_cpl_data_valid),
      .push_data_i      (exec_cpl_data),
      .push_pending_i   (hand_pop),
      .push_engine_i    (head_engine),
      .fill_valid_i     (eng_cpl_valid_i),
      .fill_i           (eng_cpl_i),
      .engine_open_o    (cpl_exec_engine_open),
      .retire_count_i   (retire_count_i),
      .room_o           (cpl_exec_room),
      .idle_o           (cpl_exec_idle),
      .cpl_tvalid_o     (cpl_tvalid_o),
      .cpl_tready_i     (cpl_tready_i),
      .cpl_tdata_o      (cpl_tdata_o),
      .cpl_tlast_o      (cpl_tlast_o),
      .cpl_tuser_o      (cpl_tuser_o)
  );

  // Raw reads return words unchecked, so nothing here reports parity
  assign perr_o = '0;

  logic unused_eng_rsp;
  assign unused_eng_rsp = ^eng_mnt_rsp_i;

endmodule
