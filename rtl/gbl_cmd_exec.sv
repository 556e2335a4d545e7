// Command execution: range checks, table access and group down bits
//
// A command from the parser is checked and its table word is built on the way
// into the execution slot. The word's parity bit is added on the way out. From
// the slot it requests its table port and holds the request until the grant,
// writes both next-hop copies in turn, or pulses the down bit. The command then
// leaves for the completion queue with the admission count at its last write
// as its drain mark, so the next command can start while this one waits for
// its lookups to drain.
module gbl_cmd_exec
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 head_valid_i,
    input  gbl_cmd_hdr_t                                         head_hdr_i,
    input  logic         [       RawBeats-1:0][CmdDataWidth-1:0] head_payload_i,
    input  gbl_status_e                                          head_status_i,
    input  logic                                                 head_engine_i,
    output logic                                                 head_pop_o,
    output logic                                                 busy_o,
    input  logic         [    EngineCount-1:0]                   engine_open_i,
    output gbl_mnt_req_t [     TableCount-1:0]                   raw_mnt_req_o,
    input  logic         [     TableCount-1:0]                   raw_mnt_gnt_i,
    input  gbl_mnt_rsp_t [     TableCount-1:0]                   raw_mnt_rsp_i,
    output gbl_mnt_req_t [     TableCount-1:0]                   eng_mnt_req_o,
    input  logic         [     TableCount-1:0]                   eng_mnt_gnt_i,
    input  logic         [DrainCountWidth-1:0]                   admit_count_i,
    output gbl_down_wr_t                                         down_wr_o,
    input  logic                                                 cpl_room_i,
    input  logic                                                 cpl_idle_i,
    output logic                                                 cpl_push_o,
    output gbl_cpl_hdr_t                                         cpl_hdr_o,
    output logic                                                 cpl_mark_valid_o,
    output logic         [DrainCountWidth-1:0]                   cpl_mark_o,
    output logic                                                 cpl_data_valid_o,
    output logic         [   MntDataWidth-1:0]                   cpl_data_o
);

  localparam int unsigned TableSlots = 2 ** TableIdWidth;
  localparam int unsigned RowLimitWidth = MntAddrWidth + 1;
  localparam int unsigned NexthopBits = $bits(gbl_nexthop_t);
  localparam int unsigned SeedBits = $bits(gbl_seed_t);
  localparam int unsigned GroupArgWidth = 12;
  localparam logic [1:0] RawParityReserved = 2'd3;

  // Header argument fields
  localparam int unsigned ArgTableLsb = 32;
  localparam int unsigned ArgModeLsb = 24;
  localparam int unsigned ArgDownBit = 16;

  typedef logic [TableSlots-1:0][MntDataWidth-1:0] mask_map_t;
  typedef logic [TableSlots-1:0][RowLimitWidth-1:0] row_map_t;

  typedef enum logic [2:0] {
    DoNone,
    DoRawRead,
    DoRawWrite,
    DoNexthop,
    DoSeed,
    DoDown
  } exec_op_e;

  typedef enum logic [1:0] {
    StepFirst,
    StepSecond,
    StepRead
  } exec_step_e;

  // Tables of this build, whether or not their unit is built
  function automatic logic [TableSlots-1:0] table_present_map();
    logic [TableSlots-1:0] map;
    for (int unsigned id = 0; id < TableSlots; id++) begin
      map[id] = id < TableCount;
      if (id >= 32'(TblNode0) && id < 32'(TblResult)) begin
        map[id] = (id - 32'(TblNode0)) < Levels;
      end
    end
    return map;
  endfunction

  function automatic row_map_t row_limit_map();
    row_map_t map;
    for (int unsigned id = 0; id < TableSlots; id++) begin
      map[id] = (id < TableCount) ? RowLimitWidth'(gbl_table_rows(TableIdWidth'(id))) : '0;
    end
    return map;
  endfunction

  // Ones below each table's width
  function automatic mask_map_t width_mask_map();
    mask_map_t map;
    for (int unsigned id = 0; id < TableSlots; id++) begin
      map[id] = '0;
      if (id < TableCount) begin
        map[id] = (MntDataWidth'(1'b1) << gbl_table_width(TableIdWidth'(id))) - MntDataWidth'(1'b1);
      end
    end
    return map;
  endfunction

  // Tables each engine owns; a raw access to one waits for that engine
  function automatic logic [TableSlots-1:0] engine_table_map(input gbl_engine_e engine);
    logic [TableSlots-1:0] map;
    for (int unsigned id = 0; id < TableSlots; id++) begin
      case (engine)
        EngRoute: map[id] = (id >= 32'(TblNode0)) && (id <= 32'(TblResult));
        EngLong:
        map[id] = ((id >= 32'(TblHost0)) && (id < 32'(TblOvlMember))) || (id == 32'(TblTernary));
        default:
        map[id] = ((id >= 32'(TblOvlGroup)) && (id <= 32'(TblUndActivity))) ||
            (id == 32'(TblOvlMember)) || (id == 32'(TblUndMember));
      endcase
    end
    return map;
  endfunction

  localparam logic [TableSlots-1:0] RouteOwned = engine_table_map(EngRoute);
  localparam logic [TableSlots-1:0] LongOwned = engine_table_map(EngLong);
  localparam logic [TableSlots-1:0] GroupOwned = engine_table_map(EngGroup);
  localparam logic [TableSlots-1:0] TablePresent = table_present_map();
  localparam row_map_t RowLimit = row_limit_map();
  localparam mask_map_t WidthMask = width_mask_map();

  // Header arguments
  logic         [    TableIdWidth-1:0] arg_table;
  logic         [    MntAddrWidth-1:0] arg_row;
  logic         [                 1:0] arg_parity_mode;
  logic         [  NexthopIdWidth-1:0] arg_index;
  logic         [        VrfWidth-1:0] arg_vrf;
  logic         [   GroupArgWidth-1:0] arg_group;
  logic                                arg_down;

  // Decode
  exec_op_e                            dec_op;
  gbl_status_e                         dec_status;
  logic         [    MntAddrWidth-1:0] dec_addr;
  logic         [    MntDataWidth-1:0] dec_word;
  logic         [    TableIdWidth-1:0] word_table;
  logic         [    MntDataWidth-1:0] word_src;
  logic         [                 1:0] word_mode;
  logic         [    MntDataWidth-1:0] word_mask;
  logic         [    MntDataWidth-1:0] word_body;
  logic         [    MntDataWidth-1:0] word_out;
  logic                                word_parity_add;

  // Execution slot
  logic                                slot_valid_q;
  exec_op_e                            slot_op_q;
  exec_step_e                          slot_step_q;
  logic                                slot_fence_q;
  logic         [                 7:0] slot_opcode_q;
  logic         [                 7:0] slot_tag_q;
  gbl_status_e                         slot_status_q;
  logic         [    TableIdWidth-1:0] slot_table_q;
  logic         [    MntAddrWidth-1:0] slot_addr_q;
  logic         [    MntDataWidth-1:0] slot_word_q;
  logic         [    TableIdWidth-1:0] slot_word_table_q;
  logic                                slot_parity_add_q;
  logic                                slot_parity_flip_q;
  logic         [    MntDataWidth-1:0] slot_word_mask;
  logic         [    MntDataWidth-1:0] slot_word_top;
  logic                                slot_word_parity;
  logic         [    MntDataWidth-1:0] slot_wdata;
  logic         [UnderlayIdxWidth-1:0] slot_group_q;
  logic                                slot_down_q;

  logic                                slot_go;
  logic                                slot_raw;
  logic                                slot_access;
  logic                                req_raise;
  logic                                req_keep;
  logic         [      TableSlots-1:0] raw_req_next;
  logic         [      TableSlots-1:0] eng_req_next;
  logic         [      TableSlots-1:0] raw_req_q;
  logic         [      TableSlots-1:0] eng_req_q;
  logic                                req_on;
  logic         [    TableIdWidth-1:0] eng_table;
  gbl_mnt_req_t                        req_word;
  logic         [      TableSlots-1:0] raw_gnt_slots;
  logic         [      TableSlots-1:0] eng_gnt_slots;
  gbl_mnt_rsp_t [      TableSlots-1:0] raw_rsp_slots;
  logic                                granted;
  logic                                read_return;
  logic                                down_now;
  logic                                finish;
  logic                                step_update;
  exec_step_e                          step_next;
  logic                                slot_free;
  logic                                slot_engine_wait;

  assign arg_table       = head_hdr_i.arg[ArgTableLsb+:TableIdWidth];
  assign arg_row         = head_hdr_i.arg[MntAddrWidth-1:0];
  assign arg_parity_mode = head_hdr_i.arg[ArgModeLsb+:2];
  assign arg_index       = head_hdr_i.arg[NexthopIdWidth-1:0];
  assign arg_vrf         = head_hdr_i.arg[VrfWidth-1:0];
  assign arg_group       = head_hdr_i.arg[GroupArgWidth-1:0];
  assign arg_down        = head_hdr_i.arg[ArgDownBit];

  // Reserved header bits are ignored
  logic unused_rsvd;
  assign unused_rsvd = ^head_hdr_i.rsvd;

  // Status and operation
  always_comb begin
    dec_op     = DoNone;
    dec_status = head_status_i;
    if (head_status_i == StOk) begin
      case (gbl_opcode_e'(head_hdr_i.opcode))
        OpNop:   dec_op = DoNone;
        OpRawRead, OpRawWrite: begin
          if (!TablePresent[arg_table]) begin
            dec_status = StRange;
          end else if (RowLimitWidth'(arg_row) >= RowLimit[arg_table]) begin
            dec_status = StRange;
          end else if (head_hdr_i.opcode == OpRawRead) begin
            dec_op = DoRawRead;
          end else if (arg_parity_mode == RawParityReserved) begin
            dec_status = StRange;
          end else begin
            dec_op = DoRawWrite;
          end
        end
        OpNexthopWrite: begin
          if (32'(arg_index) >= NexthopCount) begin
            dec_status = StRange;
          end else begin
            dec_op = DoNexthop;
          end
        end
        OpSeedWrite: begin
          if (32'(arg_vrf) >= VrfCount) begin
            dec_status = StRange;
          end else begin
            dec_op = DoSeed;
          end
        end
        OpGroupDown: begin
          if (32'(arg_group) >= UnderlayGroups) begin
            dec_status = StRange;
          end else begin
            dec_op = DoDown;
          end
        end
        default: dec_status = StNotSupported;
      endcase
    end
  end

  always_comb begin
    dec_addr = arg_row;
    if (head_hdr_i.opcode == OpNexthopWrite) begin
      dec_addr = MntAddrWidth'(arg_index);
    end else if (head_hdr_i.opcode == OpSeedWrite) begin
      dec_addr = MntAddrWidth'(arg_vrf);
    end
  end

  // Table word with its parity bit on top
  always_comb begin
    word_table = arg_table;
    word_src   = MntDataWidth'(head_payload_i);
    word_mode  = arg_parity_mode;
    if (head_hdr_i.opcode == OpNexthopWrite) begin
      word_table = TblNexthopA;
      word_src   = MntDataWidth'(head_payload_i[0][NexthopBits-1:0]);
      word_mode  = RawParityCompute;
    end else if (head_hdr_i.opcode == OpSeedWrite) begin
      word_table = TblSeed;
      word_src   = MntDataWidth'(head_payload_i[0][SeedBits-1:0]);
      word_mode  = RawParityCompute;
    end
  end

  // The parity bit is added on the way out of the slot, because the XOR tree
  // behind the head's read and the decode does not fit in one clock.
  assign word_mask       = WidthMask[word_table];
  assign word_body       = word_src & (word_mask >> 1);
  assign word_out        = (word_mode == RawParityVerbatim) ? (word_src & word_mask) : word_body;
  assign word_parity_add = (dec_op != DoRawRead) && (word_mode != RawParityVerbatim);

  assign dec_word        = (dec_op == DoRawRead) ? '0 : word_out;

  // Slot control
  // Raw access to an engine's table and group down writes keep command order
  // with that engine's earlier commands.
  always_comb begin
    slot_engine_wait = 1'b0;
    if ((slot_op_q == DoRawRead) || (slot_op_q == DoRawWrite)) begin
      slot_engine_wait = (RouteOwned[slot_table_q] && engine_open_i[EngRoute]) ||
          (LongOwned[slot_table_q] && engine_open_i[EngLong]) ||
          (GroupOwned[slot_table_q] && engine_open_i[EngGroup]);
    end else if (slot_op_q == DoDown) begin
      slot_engine_wait = engine_open_i[EngGroup];
    end
  end

  assign slot_go = slot_valid_q && cpl_room_i && (!slot_fence_q || cpl_idle_i) && !slot_engine_wait;
  assign slot_raw = (slot_op_q == DoRawRead) || (slot_op_q == DoRawWrite);
  assign slot_access = slot_raw || (slot_op_q == DoNexthop) || (slot_op_q == DoSeed);

  // Table request
  // Each port's request valid is a register of its own, raised a clock after
  // the go condition, so the table arbiters and the engines behind their
  // grants see no logic of the slot. The go condition cannot fall while the
  // slot waits, because only this slot pushes into the completion queue, so a
  // raised request stays up until its grant. A next-hop write moves it on to
  // the second copy.
  assign req_raise = slot_valid_q && slot_access && (slot_step_q == StepFirst) && slot_go &&
      !req_on;
  assign req_keep = step_update && (step_next == StepSecond);

  always_comb begin
    raw_req_next = '0;
    eng_req_next = '0;
    if (req_raise && slot_raw) begin
      raw_req_next[slot_table_q] = 1'b1;
    end
    if (req_raise && !slot_raw) begin
      eng_req_next[eng_table] = 1'b1;
    end
    if (req_keep) begin
      eng_req_next[TblNexthopB] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_req_q <= '0;
      eng_req_q <= '0;
    end else if (req_raise || granted) begin
      raw_req_q <= raw_req_next;
      eng_req_q <= eng_req_next;
    end
  end

  assign req_on = (raw_req_q != '0) || (eng_req_q != '0);

  always_comb begin
    eng_table = TblNexthopA;
    if (slot_op_q == DoSeed) begin
      eng_table = TblSeed;
    end else if (slot_step_q == StepSecond) begin
      eng_table = TblNexthopB;
    end
  end

  // Parity bit on top of the slot word
  assign slot_word_mask = WidthMask[slot_word_table_q];
  assign slot_word_top = slot_word_mask & ~(slot_word_mask >> 1);
  assign slot_word_parity = (^slot_word_q) ^ slot_parity_flip_q;

  assign slot_wdata = slot_word_q |
      (slot_word_top & {MntDataWidth{slot_parity_add_q && slot_word_parity}});

  always_comb begin
    req_word       = '0;
    req_word.valid = 1'b1;
    req_word.we    = slot_op_q != DoRawRead;
    req_word.addr  = slot_addr_q;
    req_word.wdata = slot_wdata;
  end

  always_comb begin
    raw_gnt_slots                 = '0;
    eng_gnt_slots                 = '0;
    raw_rsp_slots                 = '0;
    raw_gnt_slots[TableCount-1:0] = raw_mnt_gnt_i;
    eng_gnt_slots[TableCount-1:0] = eng_mnt_gnt_i;
    raw_rsp_slots[TableCount-1:0] = raw_mnt_rsp_i;
  end

  assign granted = ((raw_req_q & raw_gnt_slots) != '0) || ((eng_req_q & eng_gnt_slots) != '0);
  assign read_return = slot_valid_q && (slot_step_q == StepRead) &&
      raw_rsp_slots[slot_table_q].rvalid;
  assign down_now = slot_go && (slot_step_q == StepFirst) && (slot_op_q == DoDown);

  always_comb begin
    finish      = 1'b0;
    step_update = 1'b0;
    step_next   = slot_step_q;
    if (slot_go && (slot_step_q == StepFirst) && !slot_access) begin
      finish = 1'b1;
    end
    if (granted) begin
      if ((slot_step_q == StepFirst) && (slot_op_q == DoRawRead)) begin
        step_update = 1'b1;
        step_next   = StepRead;
      end else if ((slot_step_q == StepFirst) && (slot_op_q == DoNexthop)) begin
        step_update = 1'b1;
        step_next   = StepSecond;
      end else begin
        finish = 1'b1;
      end
    end
    if (read_return) begin
      finish = 1'b1;
    end
  end

  // Slot registers
  assign slot_free  = !slot_valid_q || finish;
  // Commands for the engines leave the head through the hand-off instead
  assign head_pop_o = head_valid_i && !head_engine_i && slot_free;
  assign busy_o     = slot_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
    end else if (slot_free) begin
      slot_valid_q <= head_valid_i && !head_engine_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_step_q <= StepFirst;
    end else if (head_pop_o || step_update) begin
      slot_step_q <= head_pop_o ? StepFirst : step_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_op_q          <= DoNone;
      slot_fence_q       <= 1'b0;
      slot_opcode_q      <= '0;
      slot_tag_q         <= '0;
      slot_status_q      <= StOk;
      slot_table_q       <= '0;
      slot_addr_q        <= '0;
      slot_group_q       <= '0;
      slot_down_q        <= 1'b0;
      slot_word_table_q  <= '0;
      slot_parity_add_q  <= 1'b0;
      slot_parity_flip_q <= 1'b0;
    end else if (head_pop_o) begin
      slot_op_q          <= dec_op;
      slot_fence_q       <= head_hdr_i.fence;
      slot_opcode_q      <= head_hdr_i.opcode;
      slot_tag_q         <= head_hdr_i.tag;
      slot_status_q      <= dec_status;
      slot_table_q       <= arg_table;
      slot_addr_q        <= dec_addr;
      slot_group_q       <= UnderlayIdxWidth'(arg_group);
      slot_down_q        <= arg_down;
      slot_word_table_q  <= word_table;
      slot_parity_add_q  <= word_parity_add;
      slot_parity_flip_q <= word_mode == RawParityFlip;
    end
  end

  // Write data, not reset
  always_ff @(posedge clk_i) begin
    if (head_pop_o) begin
      slot_word_q <= dec_word;
    end
  end

  // Table ports; elements no command uses stay at zero
  for (genvar tbl = 0; tbl < TableCount; tbl++) begin : g_port
    localparam logic [TableIdWidth-1:0] TableId = TableIdWidth'(tbl);

    if (TablePresent[tbl]) begin : g_raw
      assign raw_mnt_req_o[tbl] = raw_req_q[tbl] ? req_word : '0;
    end else begin : g_raw_unused
      assign raw_mnt_req_o[tbl] = '0;
    end

    if ((TableId == TblSeed) || (TableId == TblNexthopA) || (TableId == TblNexthopB)) begin : g_eng
      assign eng_mnt_req_o[tbl] = eng_req_q[tbl] ? req_word : '0;
    end else begin : g_eng_unused
      assign eng_mnt_req_o[tbl] = '0;
    end
  end

  // Down bit
  always_comb begin
    down_wr_o       = '0;
    down_wr_o.valid = down_now;
    down_wr_o.group = slot_group_q;
    down_wr_o.down  = slot_down_q;
  end

  // Completion
  always_comb begin
    cpl_hdr_o        = '0;
    cpl_hdr_o.opcode = slot_opcode_q;
    cpl_hdr_o.tag    = slot_tag_q;
    cpl_hdr_o.status = slot_status_q;
  end

  assign cpl_push_o       = finish;
  assign cpl_mark_valid_o = (slot_op_q != DoNone) && (slot_op_q != DoRawRead);
  assign cpl_mark_o       = admit_count_i;
  assign cpl_data_valid_o = slot_op_q == DoRawRead;
  assign cpl_data_o       = raw_rsp_slots[slot_table_q].rdata;

endmodule
