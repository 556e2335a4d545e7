// Unit testbench for gbl_cmd_dispatch
module tb_cmd_dispatch;
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

  localparam realtime HalfPeriod = 1.5ns;
  localparam realtime ResetSkew = 0.7ns;
  localparam int unsigned PipeClocks = 53;
  localparam int unsigned RowShift = 20;
  localparam int unsigned SlotPeriod = 16;
  localparam int unsigned NoLatencyBound = 16;

  typedef logic [MntDataWidth-1:0] word_t;

  // Expected table access, in command order
  typedef struct packed {
    logic [31:0]             cmd;
    logic                    down;
    logic                    eng;
    logic                    we;
    logic [TableIdWidth-1:0] tbl;
    logic [MntAddrWidth-1:0] row;
    word_t                   word;
    logic [15:0]             group;
    logic                    down_bit;
  } access_t;

  // Expected completion
  typedef struct packed {
    logic [31:0] cmd;
    logic [7:0]  opcode;
    logic [7:0]  tag;
    logic [7:0]  status;
    logic        has_data;
    word_t       data;
    logic        via_engine;
  } expect_cpl_t;

  // Test selection
  string test_name;
  int unsigned test_seed;
  bit test_go = 1'b0;
  bit test_claimed = 1'b0;
  bit test_done = 1'b0;

  // Each test runs in its own process, because the simulator inlines every
  // task into the process that calls it. The test seeds its own generator,
  // which would otherwise depend on which other tests the build holds.
  `define GBL_TB_RUN(NAME) \
  initial begin \
    wait (test_go); \
    if (test_name == `"NAME`") begin \
      process::self().srandom(test_seed); \
      test_claimed = 1'b1; \
      test_``NAME(); \
      test_done = 1'b1; \
    end \
  end

  // A build for a few tests names them in tb_only.svh and leaves the rest out
`ifdef GBL_TB_ONLY
  `define GBL_TB_TEST(NAME)
`else
  `define GBL_TB_TEST(NAME) `GBL_TB_RUN(NAME)
`endif

  // ---------------------------------------------------------------------------
  // Clock, reset and initialization
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
  logic        init_done;
  int unsigned init_delay;
  int unsigned init_count;
  longint      cycle;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= 0;
      init_done  <= 1'b0;
    end else if (init_count >= init_delay) begin
      init_done <= 1'b1;
    end else begin
      init_count <= init_count + 1;
    end
  end

  // First clock with init_done high
  longint init_rise_cycle;

  always @(posedge clk) begin
    if (!init_done) init_rise_cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  logic                               cmd_tvalid;
  logic                               cmd_tready;
  logic         [   CmdDataWidth-1:0] cmd_tdata;
  logic                               cmd_tlast;
  logic                               cmd_tuser;
  logic                               cpl_tvalid;
  logic                               cpl_tready;
  logic         [   CmdDataWidth-1:0] cpl_tdata;
  logic                               cpl_tlast;
  logic                               cpl_tuser;
  gbl_mnt_req_t [     TableCount-1:0] raw_req;
  logic         [     TableCount-1:0] raw_gnt;
  gbl_mnt_rsp_t [     TableCount-1:0] raw_rsp;
  gbl_mnt_req_t [     TableCount-1:0] eng_req;
  logic         [     TableCount-1:0] eng_gnt;
  gbl_mnt_rsp_t [     TableCount-1:0] eng_rsp;
  logic         [DrainCountWidth-1:0] admit_count;
  logic         [DrainCountWidth-1:0] retire_count;
  gbl_down_wr_t                       down_wr;
  logic                               drop_beat;
  gbl_perr_t                          perr;
  logic         [    EngineCount-1:0] eng_cmd_valid;
  logic         [    EngineCount-1:0] eng_cmd_ready;
  gbl_eng_cmd_t                       eng_cmd;
  logic         [    EngineCount-1:0] eng_cpl_valid;
  logic         [    EngineCount-1:0] eng_cpl_ready;
  gbl_eng_cpl_t [    EngineCount-1:0] eng_cpl;

  gbl_cmd_dispatch u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_i    (init_done),
      .cmd_tvalid_i   (cmd_tvalid),
      .cmd_tready_o   (cmd_tready),
      .cmd_tdata_i    (cmd_tdata),
      .cmd_tlast_i    (cmd_tlast),
      .cmd_tuser_i    (cmd_tuser),
      .cpl_tvalid_o   (cpl_tvalid),
      .cpl_tready_i   (cpl_tready),
      .cpl_tdata_o    (cpl_tdata),
      .cpl_tlast_o    (cpl_tlast),
      .cpl_tuser_o    (cpl_tuser),
      .raw_mnt_req_o  (raw_req),
      .raw_mnt_gnt_i  (raw_gnt),
      .raw_mnt_rsp_i  (raw_rsp),
      .eng_mnt_req_o  (eng_req),
      .eng_mnt_gnt_i  (eng_gnt),
      .eng_mnt_rsp_i  (eng_rsp),
      .admit_count_i  (admit_count),
      .retire_count_i (retire_count),
      .eng_cmd_valid_o(eng_cmd_valid),
      .eng_cmd_ready_i(eng_cmd_ready),
      .eng_cmd_o      (eng_cmd),
      .eng_cpl_valid_i(eng_cpl_valid),
      .eng_cpl_ready_o(eng_cpl_ready),
      .eng_cpl_i      (eng_cpl),
      .down_wr_o      (down_wr),
      .drop_beat_o    (drop_beat),
      .perr_o         (perr)
  );

  // ---------------------------------------------------------------------------
  // Table facts from the specification, sections Tables and Builds
  // ---------------------------------------------------------------------------

  // Table ids of this build; trie levels beyond the build's count do not exist
  function automatic bit spec_table_in_build(int unsigned id);
    if (id > 31) return 1'b0;
    if (id >= 1 && id <= 11) return (id - 1) < Levels;
    return 1'b1;
  endfunction

  // Every table of the build takes raw reads and writes
  function automatic bit spec_table_built(int unsigned id);
    return spec_table_in_build(id);
  endfunction

  function automatic int unsigned spec_rows(int unsigned id);
    if (!spec_table_in_build(id)) return 0;
    if (id == 0) return VrfCount;
    if (id >= 1 && id <= 11) return NodeRows[id-1];
    if (id == 12) return ResultWords;
    if (id == 13) return OverlayGroups;
    if (id == 14 || id == 15) return OverlayBuckets;
    if (id == 16) return UnderlayGroups;
    if (id == 17 || id == 18) return UnderlayBuckets;
    if (id == 19 || id == 20) return NexthopCount;
    if (id >= 21 && id <= 28) return HostSets;
    if (id == 29) return OverlayBuckets;
    if (id == 30) return UnderlayBuckets;
    if (id == 31) return TernaryEntries;
    return 0;
  endfunction

  // Word widths are the stored type plus the parity bit
  function automatic int unsigned spec_width(int unsigned id);
    if (id == 0) return $bits(gbl_seed_t) + 1;
    if (id >= 1 && id <= 11) return $bits(gbl_node_t) + 1;
    if (id == 12) return 2 * $bits(gbl_result_entry_t) + 1;
    if (id == 13 || id == 16) return $bits(gbl_group_t) + 1;
    if (id == 14 || id == 17) return $bits(gbl_bucket_t) + 1;
    if (id == 15 || id == 18) return $bits(gbl_activity_t) + 1;
    if (id == 19 || id == 20) return $bits(gbl_nexthop_t) + 1;
    if (id >= 21 && id <= 28) return $bits(gbl_host_way_t) + 1;
    if (id == 29 || id == 30) return $bits(gbl_member_t) + 1;
    if (id == 31) return $bits(gbl_ternary_t) + 1;
    return MntDataWidth;
  endfunction

  function automatic word_t width_mask(int unsigned width);
    word_t mask;
    mask = '0;
    for (int unsigned bit_idx = 0; bit_idx < width; bit_idx++) mask[bit_idx] = 1'b1;
    return mask;
  endfunction

  // Payload beats per opcode, -1 when the opcode is unknown
  function automatic int spec_payload_beats(logic [7:0] opcode);
    case (opcode)
      8'h00, 8'h01, 8'h21, 8'h22: return 0;
      8'h03, 8'h04, 8'h20, 8'h23, 8'h24, 8'h25, 8'h26: return 1;
      8'h11, 8'h13: return 2;
      8'h02, 8'h10, 8'h12: return 3;
      default: return -1;
    endcase
  endfunction

  function automatic bit spec_engine_op(logic [7:0] opcode);
    return (opcode inside {8'h10, 8'h11, 8'h12, 8'h13, 8'h20, 8'h21, 8'h23, 8'h24, 8'h25, 8'h26});
  endfunction

  // Route commands go to the route engine, IPv6 lengths beyond the trie's
  // address bits to the long-prefix unit, group commands to the group engine
  function automatic int unsigned spec_engine(logic [63:0] hdr);
    if (hdr[63:56] inside {8'h10, 8'h11, 8'h12, 8'h13}) begin
      if (hdr[16] && 32'(hdr[31:24]) > V6AddrWidth) return 1;
      return 0;
    end
    return 2;
  endfunction

  // Even parity over the table's width, parity bit on top
  function automatic word_t spec_parity_word(word_t payload, int unsigned width, bit flip);
    word_t body;
    bit    parity;
    body   = payload & width_mask(width - 1);
    parity = ^body;
    return body | (word_t'(parity ^ flip) << (width - 1));
  endfunction

  function automatic word_t spec_raw_word(word_t payload, int unsigned tbl, logic [1:0] mode);
    if (mode == 2'd2) return payload & width_mask(spec_width(tbl));
    return spec_parity_word(payload, spec_width(tbl), mode == 2'd1);
  endfunction

  // The large build's widths are printed in the specification
  task automatic check_spec_widths();
    if (VrfCount == 1024) begin
      if (spec_width(
              0
          ) != 50 || spec_width(
              1
          ) != 166 || spec_width(
              12
          ) != 39 || spec_width(
              13
          ) != 53 || spec_width(
              14
          ) != 53 || spec_width(
              15
          ) != 17 || spec_width(
              19
          ) != 33) begin
        $fatal(1, "table widths differ from the specification's large build");
      end
    end
    if (VrfCount == 64 && spec_width(1) != 160) begin
      $fatal(1, "node row width differs from the specification's small build");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Table contents
  // ---------------------------------------------------------------------------

  // Words written through the ports, and the reference's view of the same tables
  word_t       port_mem      [longint unsigned];
  word_t       ref_mem       [longint unsigned];
  bit          mem_preloaded;
  int unsigned mem_salt;

  function automatic longint unsigned mem_key(int unsigned tbl, int unsigned row);
    return (longint'(tbl) << RowShift) | longint'(row);
  endfunction

  // Content before the first write: a pattern per word after power-up, and the
  // empty word once initialization has run after a reset
  function automatic word_t initial_word(int unsigned tbl, int unsigned row);
    word_t       word;
    int unsigned state;
    if (!mem_preloaded) return '0;
    state = mem_salt ^ (tbl * 32'h9e37_79b9) ^ (row * 32'h85eb_ca6b) ^ 32'h1234_5678;
    for (int part = 0; part < MntDataWidth / 32; part++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      word[part*32+:32] = state;
    end
    return word & width_mask(spec_width(tbl));
  endfunction

  function automatic word_t port_read(int unsigned tbl, int unsigned row);
    longint unsigned key;
    key = mem_key(tbl, row);
    if (port_mem.exists(key)) return port_mem[key];
    return initial_word(tbl, row);
  endfunction

  function automatic word_t ref_read(int unsigned tbl, int unsigned row);
    longint unsigned key;
    key = mem_key(tbl, row);
    if (ref_mem.exists(key)) return ref_mem[key];
    return initial_word(tbl, row);
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup pipeline model: retirement lags admission by 53 clocks
  // ---------------------------------------------------------------------------

  int unsigned                      key_pct;
  bit                               key_full_rate;
  longint unsigned                  adm_total;
  longint unsigned                  ret_total;
  logic            [PipeClocks-1:0] key_pipe;
  logic                             key_accept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_total <= 0;
      ret_total <= 0;
      key_pipe  <= '0;
    end else begin
      if (key_full_rate) begin
        key_accept = (cycle % SlotPeriod) != (SlotPeriod - 1);
      end else begin
        key_accept = $urandom_range(99) < key_pct;
      end
      key_pipe <= {key_pipe[PipeClocks-2:0], key_accept};
      if (key_accept) adm_total <= adm_total + 1;
      if (key_pipe[PipeClocks-1]) ret_total <= ret_total + 1;
    end
  end

  assign admit_count  = adm_total[DrainCountWidth-1:0];
  assign retire_count = ret_total[DrainCountWidth-1:0];

  // ---------------------------------------------------------------------------
  // Port arbiter and table model
  // ---------------------------------------------------------------------------

  // 0: grant with probability grant_pct, 1: one cycle in 16, 2: always
  int unsigned                  grant_mode;
  int unsigned                  grant_pct;
  logic        [TableCount-1:0] raw_allow;
  logic        [TableCount-1:0] eng_allow;
  logic        [TableCount-1:0] rd_valid_c1;
  logic        [TableCount-1:0] rd_valid_c2;
  logic        [TableCount-1:0] rd_valid_c3;
  word_t                        rd_data_c1  [TableCount];
  word_t                        rd_data_c2  [TableCount];
  word_t                        rd_data_c3  [TableCount];
  word_t                        rsp_junk;

  function automatic bit grant_draw();
    case (grant_mode)
      1: return (cycle % SlotPeriod) == (SlotPeriod - 2);
      2: return 1'b1;
      default: return $urandom_range(99) < grant_pct;
    endcase
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int part = 0; part < MntDataWidth / 32; part++) word[part*32+:32] = $urandom;
    return word;
  endfunction

  always @(posedge clk) begin
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      raw_allow[tbl] <= grant_draw();
      eng_allow[tbl] <= grant_draw();
    end
    rsp_junk <= random_word();
  end

  always_comb begin
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      raw_gnt[tbl] = raw_req[tbl].valid && raw_allow[tbl];
      eng_gnt[tbl] = eng_req[tbl].valid && eng_allow[tbl] && !raw_gnt[tbl];
    end
  end

  // Read words come back two clocks after the grant, three on a host table way;
  // rdata is junk otherwise
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_c1 <= '0;
      rd_valid_c2 <= '0;
      rd_valid_c3 <= '0;
    end else begin
      // A loop, not a copy of the table model for every table
      /*verilator unroll_disable*/
      for (int tbl = 0; tbl < TableCount; tbl++) begin
        rd_valid_c1[tbl] <= raw_gnt[tbl] && !raw_req[tbl].we;
        rd_data_c1[tbl]  <= port_read(tbl, raw_req[tbl].addr);
        rd_data_c2[tbl]  <= rd_data_c1[tbl];
        rd_data_c3[tbl]  <= rd_data_c2[tbl];
      end
      rd_valid_c2 <= rd_valid_c1;
      rd_valid_c3 <= rd_valid_c2;
    end
  end

  always_comb begin
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      if (gbl_response_latency(TableIdWidth'(tbl)) > SramReadLatency) begin
        raw_rsp[tbl].rvalid = rd_valid_c3[tbl];
        raw_rsp[tbl].rdata  = rd_valid_c3[tbl] ? rd_data_c3[tbl] : rsp_junk;
      end else begin
        raw_rsp[tbl].rvalid = rd_valid_c2[tbl];
        raw_rsp[tbl].rdata  = rd_valid_c2[tbl] ? rd_data_c2[tbl] : rsp_junk;
      end
      eng_rsp[tbl].rvalid = 1'b0;
      eng_rsp[tbl].rdata  = rsp_junk;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine state: commands the specification routes to each engine, commands
  // each engine holds, and the completions the engines returned
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0]               cmd;
    logic [63:0]               hdr;
    logic [RawBeats-1:0][63:0] payload;
    logic [1:0]                beats;
  } eng_expect_t;

  typedef struct packed {
    logic [31:0] cmd;
    logic [63:0] due;
  } eng_flight_t;

  eng_expect_t           eng_expect        [EngineCount]  [$];
  eng_flight_t           eng_flight        [EngineCount]  [$];
  bit                    eng_offer_seen    [EngineCount];
  gbl_eng_cmd_t          eng_offer_cmd     [EngineCount];
  logic            [7:0] fill_status       [int unsigned];
  bit                    fill_mark_valid   [int unsigned];
  longint unsigned       fill_mark_total   [int unsigned];
  bit                    fill_done         [int unsigned];
  int unsigned           eng_ready_pct     [EngineCount];
  int unsigned           eng_cpl_pct       [EngineCount];
  int unsigned           eng_delay_min     [EngineCount];
  int unsigned           eng_delay_max     [EngineCount];
  bit                    eng_hold_cmd      [EngineCount];
  bit                    eng_hold_cpl      [EngineCount];
  int unsigned           eng_ok_pct;
  int unsigned           eng_mark_pct;
  int unsigned           eng_behind_max;
  int unsigned           eng_received      [EngineCount];
  int unsigned           eng_op_received   [int unsigned];
  int unsigned           eng_fence_checked;
  int unsigned           eng_early_starts;
  int unsigned           eng_mark_checked;
  int unsigned           fills_ahead;
  int unsigned           fence_held;

  function automatic void ref_engine_push(int unsigned id, logic [63:0] hdr, word_t payload,
                                          int beats);
    eng_expect_t entry;
    int unsigned eng;
    eng           = spec_engine(hdr);
    entry.cmd     = id;
    entry.hdr     = hdr;
    entry.payload = payload;
    entry.beats   = 2'(beats);
    eng_expect[eng].push_back(entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model: framing and execution from the specification
  // ---------------------------------------------------------------------------

  access_t                exp_access      [$];
  expect_cpl_t            exp_cpl         [$];
  bit                     cmd_fenced      [int unsigned];
  bit                     cmd_writes      [int unsigned];
  longint unsigned        cmd_mark        [int unsigned];
  longint                 cmd_accept_cycle[int unsigned];
  longint                 cmd_grant_cycle [int unsigned];
  bit                     ref_open;
  logic            [63:0] ref_hdr;
  logic            [63:0] ref_payload     [$];
  int                     ref_expect;
  longint                 ref_hdr_cycle;
  int unsigned            ref_next_id;
  int unsigned            ref_drops;

  function automatic int unsigned ref_new_cpl(logic [63:0] hdr, logic [7:0] status, bit has_data,
                                              word_t data, longint accept_cycle,
                                              bit via_engine = 1'b0);
    expect_cpl_t entry;
    int unsigned id;
    id               = ref_next_id;
    ref_next_id      = ref_next_id + 1;
    entry.cmd        = id;
    entry.opcode     = hdr[63:56];
    entry.tag        = hdr[55:48];
    entry.status     = status;
    entry.has_data   = has_data;
    entry.data       = data;
    entry.via_engine = via_engine;
    exp_cpl.push_back(entry);
    cmd_fenced[id]       = hdr[47];
    cmd_writes[id]       = 1'b0;
    cmd_accept_cycle[id] = accept_cycle;
    return id;
  endfunction

  function automatic void ref_access(int unsigned id, bit down, bit eng, bit we, int unsigned tbl,
                                     int unsigned row, word_t word, int unsigned group,
                                     bit down_bit);
    access_t access;
    access.cmd      = id;
    access.down     = down;
    access.eng      = eng;
    access.we       = we;
    access.tbl      = TableIdWidth'(tbl);
    access.row      = MntAddrWidth'(row);
    access.word     = word;
    access.group    = 16'(group);
    access.down_bit = down_bit;
    exp_access.push_back(access);
    if (we || down) cmd_writes[id] = 1'b1;
  endfunction

  // A command that passed framing
  function automatic void ref_execute(logic [63:0] hdr, longint accept_cycle);
    logic        [ 7:0] opcode;
    logic        [39:0] arg;
    logic        [ 7:0] status;
    int unsigned        tbl;
    int unsigned        row;
    int unsigned        id;
    word_t              payload;
    word_t              word;
    bit                 has_data;
    word_t              data;
    opcode   = hdr[63:56];
    arg      = hdr[39:0];
    status   = StOk;
    has_data = 1'b0;
    data     = '0;
    payload  = '0;
    for (int beat = 0; beat < ref_payload.size(); beat++) payload[beat*64+:64] = ref_payload[beat];
    tbl = arg[36:32];
    row = arg[19:0];

    // The engine's completion gives the status
    if (spec_engine_op(opcode)) begin
      id = ref_new_cpl(hdr, StOk, 0, '0, accept_cycle, 1'b1);
      ref_engine_push(id, hdr, payload, spec_payload_beats(opcode));
      return;
    end

    if (opcode == 8'h01 || opcode == 8'h02) begin
      if (!spec_table_in_build(tbl)) status = StRange;
      else if (!spec_table_built(tbl)) status = StNotSupported;
      else if (row >= spec_rows(tbl)) status = StRange;
      else if (opcode == 8'h02 && arg[25:24] == 2'd3) status = StRange;
    end else if (opcode == 8'h03) begin
      if (arg[15:0] >= NexthopCount) status = StRange;
    end else if (opcode == 8'h04) begin
      if (arg[9:0] >= VrfCount) status = StRange;
    end else if (opcode == 8'h22) begin
      if (arg[11:0] >= UnderlayGroups) status = StRange;
    end

    if (status == StOk && opcode == 8'h01) begin
      has_data = 1'b1;
      data     = ref_read(tbl, row);
    end
    id = ref_new_cpl(hdr, status, has_data, data, accept_cycle);
    if (status != StOk) return;

    case (opcode)
      8'h01:   ref_access(id, 0, 0, 0, tbl, row, '0, 0, 0);
      8'h02: begin
        word = spec_raw_word(payload, tbl, arg[25:24]);
        ref_mem[mem_key(tbl, row)] = word;
        ref_access(id, 0, 0, 1, tbl, row, word, 0, 0);
      end
      8'h03: begin
        word = spec_parity_word(payload & width_mask($bits(gbl_nexthop_t)), 33, 1'b0);
        row = arg[15:0];
        ref_mem[mem_key(19, row)] = word;
        ref_mem[mem_key(20, row)] = word;
        ref_access(id, 0, 1, 1, 19, row, word, 0, 0);
        ref_access(id, 0, 1, 1, 20, row, word, 0, 0);
      end
      8'h04: begin
        word = spec_parity_word(payload & width_mask($bits(gbl_seed_t)), 50, 1'b0);
        row = arg[9:0];
        ref_mem[mem_key(0, row)] = word;
        ref_access(id, 0, 1, 1, 0, row, word, 0, 0);
      end
      8'h22:   ref_access(id, 1, 0, 0, 0, 0, '0, arg[11:0], arg[16]);
      default: ;
    endcase
  endfunction

  function automatic void ref_close();
    ref_open = 1'b0;
    if (ref_expect < 0) begin
      void'(ref_new_cpl(ref_hdr, StBadOpcode, 0, '0, ref_hdr_cycle));
    end else if (ref_payload.size() != ref_expect) begin
      void'(ref_new_cpl(ref_hdr, StMalformed, 0, '0, ref_hdr_cycle));
    end else begin
      ref_execute(ref_hdr, ref_hdr_cycle);
    end
  endfunction

  function automatic void ref_beat(logic [63:0] data, bit first, bit last);
    bit close;
    close = 1'b0;
    if (first) begin
      if (ref_open) void'(ref_new_cpl(ref_hdr, StMalformed, 0, '0, ref_hdr_cycle));
      ref_open      = 1'b1;
      ref_hdr       = data;
      ref_hdr_cycle = cycle;
      ref_expect    = spec_payload_beats(data[63:56]);
      ref_payload.delete();
      if (last) begin
        close = 1'b1;
      end else if (ref_expect == 0) begin
        void'(ref_new_cpl(ref_hdr, StMalformed, 0, '0, ref_hdr_cycle));
        ref_open = 1'b0;
      end
    end else if (!ref_open) begin
      ref_drops++;
    end else if (ref_expect < 0) begin
      close = last;
    end else begin
      ref_payload.push_back(data);
      if (last) begin
        close = 1'b1;
      end else if (ref_payload.size() == ref_expect) begin
        void'(ref_new_cpl(ref_hdr, StMalformed, 0, '0, ref_hdr_cycle));
        ref_open = 1'b0;
      end
    end
    // Closed in one place, because the simulator copies the whole reference
    // model into every call
    if (close) ref_close();
  endfunction

  always @(posedge clk) begin
    if (rst_n && cmd_tvalid && cmd_tready) begin
      if ($test$plusargs("TRACE"))
        $display("%0d beat %h first %0d last %0d", cycle, cmd_tdata, cmd_tuser, cmd_tlast);
      if (!init_done) $fatal(1, "command beat accepted before init_done");
      ref_beat(cmd_tdata, cmd_tuser, cmd_tlast);
    end
  end

  // ---------------------------------------------------------------------------
  // Port monitor: accesses against the reference, fence and overlap
  // ---------------------------------------------------------------------------

  int unsigned cpl_done;
  bit          front_seen;
  int unsigned fence_checked;
  int unsigned early_starts;
  int unsigned overlap_grants;
  int unsigned access_count;

  function automatic bit raw_port_exists(int unsigned tbl);
    return spec_table_built(tbl);
  endfunction

  function automatic bit eng_port_exists(int unsigned tbl);
    return tbl == 0 || tbl == 19 || tbl == 20;
  endfunction

  // Has an earlier command with a table write not completed yet?
  function automatic bit earlier_write_open(int unsigned id);
    for (int unsigned prev = cpl_done; prev < id; prev++) begin
      if (cmd_writes.exists(prev) && cmd_writes[prev]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void access_start();
    access_t front;
    if (exp_access.size() == 0) $fatal(1, "table request or down write with none expected");
    front      = exp_access[0];
    front_seen = 1'b1;
    if (cmd_fenced[front.cmd]) begin
      if (cpl_done != front.cmd) begin
        $fatal(1, "fenced command %0d started with %0d of its %0d earlier commands complete",
               front.cmd, cpl_done, front.cmd);
      end
      fence_checked++;
      if (cycle - cmd_accept_cycle[front.cmd] > 100) fence_held++;
    end else if (cpl_done < front.cmd) begin
      early_starts++;
    end
  endfunction

  function automatic void access_done(bit down, bit eng, int unsigned tbl, gbl_mnt_req_t req);
    access_t front;
    front = exp_access.pop_front();
    if (front.down != down || (!down && (front.eng != eng || front.tbl != tbl ||
        front.row != req.addr || front.we != req.we || (req.we && front.word != req.wdata)))) begin
      $fatal(
          1,
          "access mismatch: expected cmd %0d down %0d eng %0d we %0d table %0d row %0d word %h, got down %0d eng %0d we %0d table %0d row %0d word %h",
          front.cmd, front.down, front.eng, front.we, front.tbl, front.row, front.word, down, eng,
          req.we, tbl, req.addr, req.wdata);
    end
    if (down && (down_wr.group != UnderlayIdxWidth'(front.group) ||
        down_wr.down != front.down_bit)) begin
      $fatal(1, "down write mismatch: expected group %0d bit %0d, got group %0d bit %0d",
             front.group, front.down_bit, down_wr.group, down_wr.down);
    end
    if (down || req.we) begin
      cmd_mark[front.cmd]        = adm_total;
      cmd_grant_cycle[front.cmd] = cycle;
      if (earlier_write_open(front.cmd)) overlap_grants++;
    end
    front_seen = 1'b0;
    access_count++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      bit any_request;
      any_request = down_wr.valid;
      // Loops, not a copy of the checks for every table
      /*verilator unroll_disable*/
      for (int tbl = 0; tbl < TableCount; tbl++) begin
        if (!raw_port_exists(tbl) && raw_req[tbl] != '0) begin
          $fatal(1, "raw request on table %0d, which has no raw port", tbl);
        end
        if (!eng_port_exists(tbl) && eng_req[tbl] != '0) begin
          $fatal(1, "engine request on table %0d, which has no engine port", tbl);
        end
        if (raw_req[tbl].valid || eng_req[tbl].valid) any_request = 1'b1;
      end
      if (any_request && !front_seen) access_start();
      /*verilator unroll_disable*/
      for (int tbl = 0; tbl < TableCount; tbl++) begin
        if (raw_gnt[tbl]) begin
          access_done(0, 0, tbl, raw_req[tbl]);
          if (raw_req[tbl].we) port_mem[mem_key(tbl, raw_req[tbl].addr)] = raw_req[tbl].wdata;
        end
        if (eng_gnt[tbl]) begin
          if (!eng_req[tbl].we) $fatal(1, "read on an engine port");
          access_done(0, 1, tbl, eng_req[tbl]);
          port_mem[mem_key(tbl, eng_req[tbl].addr)] = eng_req[tbl].wdata;
        end
      end
      if (down_wr.valid) access_done(1, 0, 0, '0);
      if (perr != '0) $fatal(1, "perr_o is not zero");
    end
  end

  // ---------------------------------------------------------------------------
  // Engine models
  // ---------------------------------------------------------------------------

  localparam int unsigned EngStatusCount = 6;
  localparam logic [7:0] EngStatuses[EngStatusCount] = '{
      StOk,
      StRange,
      StParity,
      StNoSpace,
      StNotFound,
      StExists
  };

  function automatic bit engine_fill_seen(int unsigned id);
    if (fill_done.exists(id)) return 1'b1;
    for (int eng = 0; eng < EngineCount; eng++) begin
      if (eng_cpl_valid[eng] && eng_cpl_ready[eng] && eng_flight[eng].size() != 0 &&
          eng_flight[eng][0].cmd == id) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Status and mark of the head command, with a mark ahead of or behind the
  // retirement count; marks ahead stay within the admitted lookups so that
  // they pass once the pipeline drains
  function automatic gbl_eng_cpl_t engine_offer(int unsigned eng);
    gbl_eng_cpl_t    cpl;
    int unsigned     id;
    longint unsigned target;
    longint unsigned behind;
    id = eng_flight[eng][0].cmd;
    if ($urandom_range(99) < eng_ok_pct) cpl.status = StOk;
    else cpl.status = gbl_status_e'(EngStatuses[$urandom_range(1, EngStatusCount-1)]);
    cpl.info       = $urandom | 32'h1;
    cpl.mark_valid = $urandom_range(99) < eng_mark_pct;
    if ($urandom_range(1)) begin
      target = ret_total + longint'($urandom_range(32'(adm_total - ret_total)));
    end else begin
      behind = longint'($urandom_range(eng_behind_max));
      target = (behind > ret_total) ? 0 : ret_total - behind;
    end
    cpl.mark            = cpl.mark_valid ? target[DrainCountWidth-1:0] : DrainCountWidth'($urandom);
    fill_status[id]     = cpl.status;
    fill_mark_valid[id] = cpl.mark_valid;
    fill_mark_total[id] = target;
    return cpl;
  endfunction

  // Completion taken by the dispatcher; counts an engine finishing before an
  // earlier command of another engine
  function automatic void engine_fill(int unsigned eng);
    eng_flight_t head;
    head = eng_flight[eng].pop_front();
    fill_done[head.cmd] = 1'b1;
    if ($test$plusargs("TRACE")) begin
      $display("%0d engine %0d completes cmd %0d status %h mark %0d %0d", cycle, eng, head.cmd,
               fill_status[head.cmd], fill_mark_valid[head.cmd], fill_mark_total[head.cmd]);
    end
    foreach (exp_cpl[idx]) begin
      if (exp_cpl[idx].cmd >= head.cmd) break;
      if (exp_cpl[idx].via_engine && !fill_done.exists(exp_cpl[idx].cmd)) begin
        fills_ahead++;
        break;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_cmd_ready <= '0;
      eng_cpl_valid <= '0;
      eng_cpl       <= '0;
    end else begin
      // The engine loops stay unrolled: kept as loops, they draw their random
      // numbers in another order, which changes the stimulus of every test
      for (int eng = 0; eng < EngineCount; eng++) begin
        bit fired;
        fired = eng_cpl_valid[eng] && eng_cpl_ready[eng];
        if (fired) engine_fill(eng);
        if (fired || !eng_cpl_valid[eng]) begin
          if (eng_flight[eng].size() != 0 && !eng_hold_cpl[eng] &&
              longint'(eng_flight[eng][0].due) <= cycle &&
              $urandom_range(
                  99
              ) < eng_cpl_pct[eng]) begin
            eng_cpl_valid[eng] <= 1'b1;
            eng_cpl[eng]       <= engine_offer(eng);
          end else begin
            eng_cpl_valid[eng] <= 1'b0;
            eng_cpl[eng]       <= gbl_eng_cpl_t'({$urandom, $urandom, $urandom});
          end
        end
        eng_cmd_ready[eng] <= !eng_hold_cmd[eng] && ($urandom_range(99) < eng_ready_pct[eng]);
      end
    end
  end

  // Payload beats beyond the opcode's count carry nothing
  function automatic bit payload_equal(gbl_eng_cmd_t cmd, logic [RawBeats-1:0][63:0] payload,
                                       logic [1:0] beats);
    for (int beat = 0; beat < 32'(beats); beat++) begin
      if (cmd.payload[beat] != payload[beat]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Offers and hand-offs, checked against the routed commands
  function automatic void engine_monitor();
    for (int eng = 0; eng < EngineCount; eng++) begin
      eng_expect_t front;
      eng_flight_t flight;
      if (!eng_cmd_valid[eng]) begin
        if (eng_offer_seen[eng]) $fatal(1, "engine %0d command withdrawn before its ready", eng);
        continue;
      end
      if (eng_expect[eng].size() == 0) begin
        $fatal(1, "engine %0d offered command %h with none routed to it", eng, eng_cmd.hdr);
      end
      front = eng_expect[eng][0];
      if (!eng_offer_seen[eng]) begin
        eng_offer_seen[eng] = 1'b1;
        eng_offer_cmd[eng]  = eng_cmd;
        if (cmd_fenced[front.cmd]) begin
          if (cpl_done != front.cmd) begin
            $fatal(
                1,
                "fenced command %0d handed to engine %0d with %0d of its %0d earlier commands complete",
                front.cmd, eng, cpl_done, front.cmd);
          end
          fence_checked++;
          eng_fence_checked++;
          if (cycle - cmd_accept_cycle[front.cmd] > 100) fence_held++;
        end else if (cpl_done < front.cmd) begin
          eng_early_starts++;
        end
      end else if (eng_cmd.hdr != eng_offer_cmd[eng].hdr || !payload_equal(
              eng_cmd, eng_offer_cmd[eng].payload, front.beats
          )) begin
        $fatal(1, "engine %0d command changed while waiting for its ready", eng);
      end
      if (!eng_cmd_ready[eng]) continue;
      if (eng_cmd.hdr != front.hdr) begin
        $fatal(1, "engine %0d got header %h, expected %h (command %0d)", eng, eng_cmd.hdr,
               front.hdr, front.cmd);
      end
      if (!payload_equal(eng_cmd, front.payload, front.beats)) begin
        $fatal(1, "engine %0d got payload %h, expected %h in its first %0d beats (command %0d)",
               eng, eng_cmd.payload, front.payload, front.beats, front.cmd);
      end
      void'(eng_expect[eng].pop_front());
      if ($test$plusargs("TRACE")) $display("%0d engine %0d takes cmd %0d", cycle, eng, front.cmd);
      eng_offer_seen[eng] = 1'b0;
      eng_received[eng]++;
      eng_op_received[32'(front.hdr[63:56])]++;
      flight.cmd = front.cmd;
      flight.due = 64'(cycle + longint'($urandom_range(eng_delay_min[eng], eng_delay_max[eng])));
      eng_flight[eng].push_back(flight);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n && eng_cmd_valid != '0) $fatal(1, "engine command valid high in reset");
  end

  // ---------------------------------------------------------------------------
  // Completion monitor
  // ---------------------------------------------------------------------------

  expect_cpl_t       cpl_current;
  int unsigned       cpl_beat;
  bit                cpl_offered;
  int unsigned       status_seen       [int unsigned];
  logic        [7:0] step_statuses     [$];
  longint            mark_wait_min;
  longint            mark_wait_max;
  int unsigned       mark_checked;
  longint            plain_latency_max;
  int unsigned       drops_seen;
  int unsigned       drops_base;

  always @(posedge clk) begin
    if (rst_n) begin
      engine_monitor();
      if (drop_beat) drops_seen++;
      if (cpl_tvalid && $test$plusargs("TRACE")) begin
        $display("%0d cpl beat %h first %0d last %0d ready %0d", cycle, cpl_tdata, cpl_tuser,
                 cpl_tlast, cpl_tready);
      end

      // Drain mark, checked when the header is first offered
      if (cpl_tvalid && cpl_tuser && !cpl_offered && cpl_beat == 0) begin
        expect_cpl_t head;
        cpl_offered = 1'b1;
        if (exp_cpl.size() == 0) $fatal(1, "completion offered with none expected");
        head = exp_cpl[0];
        if (exp_access.size() != 0 && exp_access[0].cmd <= head.cmd) begin
          $fatal(1, "command %0d completed before all of its accesses", head.cmd);
        end
        if (head.via_engine) begin
          if (!engine_fill_seen(head.cmd)) begin
            $fatal(1, "command %0d completed before its engine returned a completion", head.cmd);
          end
          if (fill_mark_valid[head.cmd]) begin
            if (ret_total < fill_mark_total[head.cmd]) begin
              $fatal(1, "command %0d completed with retire count %0d before its engine mark %0d",
                     head.cmd, ret_total, fill_mark_total[head.cmd]);
            end
            eng_mark_checked++;
          end
        end else if (cmd_writes[head.cmd]) begin
          if (ret_total < cmd_mark[head.cmd]) begin
            $fatal(1, "command %0d completed with retire count %0d before its mark %0d", head.cmd,
                   ret_total, cmd_mark[head.cmd]);
          end
          mark_checked++;
          if (cycle - cmd_grant_cycle[head.cmd] < mark_wait_min) begin
            mark_wait_min = cycle - cmd_grant_cycle[head.cmd];
          end
          if (cycle - cmd_grant_cycle[head.cmd] > mark_wait_max) begin
            mark_wait_max = cycle - cmd_grant_cycle[head.cmd];
          end
        end else if (cycle - cmd_accept_cycle[head.cmd] > plain_latency_max) begin
          plain_latency_max = cycle - cmd_accept_cycle[head.cmd];
        end
      end

      if (cpl_tvalid && cpl_tready) begin
        bit last_expected;
        if (cpl_beat == 0) begin
          if (!cpl_tuser) $fatal(1, "completion beat without cpl_tuser where a header belongs");
          cpl_current = exp_cpl.pop_front();
          if (cpl_current.via_engine) begin
            if (!engine_fill_seen(cpl_current.cmd)) begin
              $fatal(1, "command %0d completed before its engine returned a completion",
                     cpl_current.cmd);
            end
            cpl_current.status = fill_status[cpl_current.cmd];
          end
          if (cpl_tdata != {cpl_current.opcode, cpl_current.tag, cpl_current.status, 8'h00, 32'h0})
          begin
            $fatal(1, "completion header %h, expected opcode %h tag %h status %h (command %0d)",
                   cpl_tdata, cpl_current.opcode, cpl_current.tag, cpl_current.status,
                   cpl_current.cmd);
          end
          if ($test$plusargs("TRACE"))
            $display(
                "%0d cpl cmd %0d op %h tag %h status %h",
                cycle,
                cpl_current.cmd,
                cpl_current.opcode,
                cpl_current.tag,
                cpl_current.status
            );
          cpl_offered = 1'b0;
          status_seen[{cpl_current.opcode, cpl_current.status}]++;
          step_statuses.push_back(cpl_current.status);
        end else begin
          if (cpl_tuser) $fatal(1, "cpl_tuser on a data beat");
          if (cpl_tdata != cpl_current.data[(cpl_beat-1)*64+:64]) begin
            $fatal(1, "read data beat %0d is %h, expected %h (command %0d)", cpl_beat, cpl_tdata,
                   cpl_current.data[(cpl_beat-1)*64+:64], cpl_current.cmd);
          end
        end
        last_expected = cpl_current.has_data ? (cpl_beat == RawBeats) : 1'b1;
        if (cpl_tlast != last_expected) $fatal(1, "cpl_tlast wrong on beat %0d", cpl_beat);
        if (last_expected) begin
          cpl_beat = 0;
          cpl_done++;
        end else begin
          cpl_beat++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int unsigned cpl_ready_pct;
  int unsigned cmd_gap_pct;
  bit          cpl_hold;

  always @(posedge clk) begin
    cpl_tready <= !cpl_hold && ($urandom_range(99) < cpl_ready_pct);
  end

  task automatic tick(int unsigned count = 1);
    repeat (count) @(posedge clk);
  endtask

  // Command beats go through one driver process, which holds each beat until
  // it is taken and may leave idle clocks between beats
  typedef struct packed {
    logic [63:0] data;
    logic        first;
    logic        last;
  } beat_t;

  beat_t beat_queue[$];

  always @(posedge clk) begin
    bit fired;
    fired = rst_n && cmd_tvalid && cmd_tready;
    if (fired && beat_queue.size() != 0) void'(beat_queue.pop_front());
    if (fired || !cmd_tvalid || beat_queue.size() == 0) begin
      if (beat_queue.size() != 0 && !(cmd_gap_pct != 0 && $urandom_range(99) < cmd_gap_pct)) begin
        cmd_tvalid <= 1'b1;
        cmd_tdata  <= beat_queue[0].data;
        cmd_tuser  <= beat_queue[0].first;
        cmd_tlast  <= beat_queue[0].last;
      end else begin
        cmd_tvalid <= 1'b0;
        cmd_tdata  <= {$urandom, $urandom};
        cmd_tuser  <= 1'($urandom_range(1));
        cmd_tlast  <= 1'($urandom_range(1));
      end
    end
  end

  function automatic logic [63:0] make_hdr(logic [7:0] opcode, logic [7:0] tag, bit fence,
                                           logic [39:0] arg);
    return {opcode, tag, fence, 7'($urandom), arg};
  endfunction

  function automatic logic [39:0] raw_arg(int unsigned tbl, int unsigned row, logic [1:0] mode);
    logic [39:0] arg;
    arg        = '0;
    arg[36:32] = tbl[4:0];
    arg[25:24] = mode;
    arg[19:0]  = row[19:0];
    return arg;
  endfunction

  function automatic int unsigned random_row(int unsigned tbl);
    if (!spec_table_built(tbl)) return $urandom_range(15);
    return $urandom_range(spec_rows(tbl) - 1);
  endfunction

  function automatic int unsigned random_built_table();
    int unsigned tbl;
    do tbl = $urandom_range(TableCount - 1); while (!spec_table_built(tbl));
    return tbl;
  endfunction

  // Engine that owns a table, from the specification's command order rule:
  // node banks and result memory to the route engine, host ways and the ternary
  // table to the long-prefix unit, group, bucket, activity and member tables to
  // the group engine; EngineCount for a table no engine owns
  function automatic int unsigned spec_table_owner(int unsigned tbl);
    if (tbl >= TblNode0 && tbl <= TblResult) return EngRoute;
    if ((tbl >= TblHost0 && tbl < TblOvlMember) || tbl == TblTernary) return EngLong;
    if ((tbl >= TblOvlGroup && tbl <= TblUndActivity) || tbl == TblOvlMember || tbl == TblUndMember)
      return EngGroup;
    return EngineCount;
  endfunction

  // A table whose raw access does not wait for the given engine
  function automatic int unsigned random_table_not_of(int unsigned engine);
    int unsigned tbl;
    do tbl = random_built_table(); while (spec_table_owner(tbl) == engine);
    return tbl;
  endfunction

  // Route lengths around the trie's IPv6 limit, or any length
  function automatic logic [7:0] random_route_len();
    case ($urandom_range(
        5
    ))
      0: return 8'(V6AddrWidth);
      1: return 8'(V6AddrWidth + 1);
      2: return 8'd128;
      3: return 8'(V4AddrWidth);
      default: return 8'($urandom);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Reset, drain and result checks
  // ---------------------------------------------------------------------------

  function automatic void clear_state();
    exp_access.delete();
    exp_cpl.delete();
    cmd_fenced.delete();
    cmd_writes.delete();
    cmd_mark.delete();
    cmd_accept_cycle.delete();
    cmd_grant_cycle.delete();
    ref_open    = 1'b0;
    ref_next_id = 0;
    ref_drops   = 0;
    drops_seen  = 0;
    drops_base  = 0;
    step_statuses.delete();
    cpl_done    = 0;
    cpl_beat    = 0;
    cpl_offered = 1'b0;
    front_seen  = 1'b0;
    ref_payload.delete();
    for (int eng = 0; eng < EngineCount; eng++) begin
      eng_expect[eng].delete();
      eng_flight[eng].delete();
      eng_offer_seen[eng] = 1'b0;
    end
    fill_status.delete();
    fill_mark_valid.delete();
    fill_mark_total.delete();
    fill_done.delete();
    // Initialization writes the empty word everywhere
    port_mem.delete();
    ref_mem.delete();
    mem_preloaded = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Commands and checks of the tests
  // ---------------------------------------------------------------------------

  // The simulator inlines a module task at every call, but compiles a class
  // method once. The commands and checks that tests call hundreds of times
  // are static tasks of this class, which run in the calling process, and the
  // module tasks of the same names hand over to them.
  class steps;

    // Returns once the beat is on the stream, so the next one can follow at once
    static task automatic send_beat(logic [63:0] data, bit first, bit last);
      beat_t beat;
      beat.data  = data;
      beat.first = first;
      beat.last  = last;
      beat_queue.push_back(beat);
      while (beat_queue.size() > 1) tick();
    endtask

    static task automatic wait_sent();
      while (beat_queue.size() != 0) tick();
    endtask

    // Header and payload; with beats other than the opcode's count the packet is malformed
    static task automatic send_cmd(logic [7:0] opcode, bit fence, logic [39:0] arg, int beats,
                                   word_t payload = '0);
      logic [63:0] hdr;
      hdr = make_hdr(opcode, 8'($urandom), fence, arg);
      send_beat(hdr, 1'b1, beats == 0);
      for (int beat = 0; beat < beats; beat++) begin
        send_beat(beat < RawBeats ? payload[beat*64+:64] : {$urandom, $urandom}, 1'b0,
                  beat == beats - 1);
      end
    endtask

    static task automatic cmd_nop(bit fence = 0);
      send_cmd(8'h00, fence, 40'($urandom), 0);
    endtask

    static task automatic cmd_raw_read(int unsigned tbl, int unsigned row, bit fence = 0);
      send_cmd(8'h01, fence, raw_arg(tbl, row, 2'($urandom)), 0);
    endtask

    static task automatic cmd_raw_write(int unsigned tbl, int unsigned row, logic [1:0] mode,
                                        word_t word, bit fence = 0);
      send_cmd(8'h02, fence, raw_arg(tbl, row, mode), 3, word);
    endtask

    static task automatic cmd_nexthop(int unsigned index, bit fence = 0);
      send_cmd(8'h03, fence, {24'($urandom), index[15:0]}, 1, random_word());
    endtask

    static task automatic cmd_seed(int unsigned vrf, bit fence = 0);
      send_cmd(8'h04, fence, {30'($urandom), vrf[9:0]}, 1, random_word());
    endtask

    static task automatic cmd_down(int unsigned group, bit down, bit fence = 0);
      logic [39:0] arg;
      arg       = 40'($urandom);
      arg[11:0] = group[11:0];
      arg[16]   = down;
      send_cmd(8'h22, fence, arg, 0);
    endtask

    // A route or group command of the right length, sent to the given engine
    // class: 0 route, 1 long-prefix, 2 group, 3 any
    static task automatic cmd_engine(bit fence = 0, int unsigned target = 3);
      logic [39:0] arg;
      logic [ 7:0] opcode;
      if (target == 3) target = $urandom_range(2);
      arg = 40'({$urandom, $urandom});
      if (target == 2) begin
        do opcode = 8'(8'h20 + $urandom_range(6)); while (opcode == 8'h22);
      end else begin
        opcode     = 8'(8'h10 + $urandom_range(3));
        arg[31:24] = random_route_len();
        if (target == 1) begin
          arg[16] = 1'b1;
          if (32'(arg[31:24]) <= V6AddrWidth) arg[31:24] = 8'(V6AddrWidth + 1 + $urandom_range(3));
        end else if (arg[16] && 32'(arg[31:24]) > V6AddrWidth) begin
          arg[31:24] = 8'($urandom_range(V6AddrWidth));
        end
      end
      send_cmd(opcode, fence, arg, spec_payload_beats(opcode), random_word());
    endtask

    // Engine timing: ready and completion rates, and the delay range
    static task automatic engine_profile(int unsigned ready_pct, int unsigned cpl_pct,
                                         int unsigned delay_min, int unsigned delay_max);
      for (int eng = 0; eng < EngineCount; eng++) begin
        eng_ready_pct[eng] = ready_pct;
        eng_cpl_pct[eng]   = cpl_pct;
        eng_delay_min[eng] = delay_min;
        eng_delay_max[eng] = delay_max;
      end
    endtask

    static task automatic engine_profile_random();
      for (int eng = 0; eng < EngineCount; eng++) begin
        eng_ready_pct[eng] = $urandom_range(5, 100);
        eng_cpl_pct[eng] = $urandom_range(5, 100);
        eng_delay_min[eng] = $urandom_range(1, 20);
        eng_delay_max[eng] = eng_delay_min[eng] +
            $urandom_range(($urandom_range(3) == 0) ? 400 : 40);
      end
      eng_ok_pct   = $urandom_range(100);
      eng_mark_pct = $urandom_range(100);
    endtask

    // Any command: engine, raw, next hop, seed, group down or nop
    static task automatic cmd_random_mixed(bit fence);
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: cmd_engine(fence);
        4: cmd_nop(fence);
        5: begin
          int unsigned tbl;
          tbl = random_built_table();
          cmd_raw_read(tbl, random_row(tbl), fence);
        end
        default: cmd_random_valid(fence);
      endcase
    endtask

    // A writing or reading command with valid arguments
    static task automatic cmd_random_valid(bit fence);
      int unsigned tbl;
      tbl = random_built_table();
      case ($urandom_range(
          5
      ))
        0: cmd_raw_read(tbl, random_row(tbl), fence);
        1, 2: cmd_raw_write(tbl, random_row(tbl), 2'($urandom_range(2)), random_word(), fence);
        3: cmd_nexthop($urandom_range(NexthopCount - 1), fence);
        4: cmd_seed($urandom_range(VrfCount - 1), fence);
        default: cmd_down($urandom_range(UnderlayGroups - 1), $urandom_range(1), fence);
      endcase
    endtask

    // Reset asserted between clock edges, as an asynchronous reset can be
    static task automatic apply_reset(int unsigned low_clocks, int unsigned init_clocks);
      #(ResetSkew);
      rst_n      = 1'b0;
      init_delay = init_clocks;
      clear_state();
      tick(low_clocks);
      #(ResetSkew);
      rst_n = 1'b1;
    endtask

    static task automatic wait_init();
      while (!init_done) tick();
    endtask

    static task automatic wait_idle(int unsigned limit = 200000);
      int unsigned waited;
      waited = 0;
      while (exp_cpl.size() != 0 || cpl_beat != 0 || beat_queue.size() != 0) begin
        tick();
        waited++;
        if (waited > limit) begin
          $fatal(1, "no progress: %0d completions and %0d accesses outstanding", exp_cpl.size(),
                 exp_access.size());
        end
      end
      tick(4);
      if (exp_access.size() != 0)
        $fatal(1, "%0d expected accesses never happened", exp_access.size());
      for (int eng = 0; eng < EngineCount; eng++) begin
        if (eng_expect[eng].size() != 0 || eng_flight[eng].size() != 0) begin
          $fatal(1, "engine %0d still has %0d commands to receive and %0d to complete", eng,
                 eng_expect[eng].size(), eng_flight[eng].size());
        end
      end
    endtask

    static task automatic check_drops();
      if (drops_seen != ref_drops) begin
        $fatal(1, "dropped beats: design pulsed %0d, expected %0d", drops_seen, ref_drops);
      end
    endtask

    // Statuses of the completions received since the last call
    static task automatic expect_statuses(string step, logic [7:0] expected[$]);
      wait_idle();
      if (step_statuses.size() != expected.size()) begin
        $fatal(1, "%s: %0d completions, expected %0d", step, step_statuses.size(), expected.size());
      end
      foreach (expected[idx]) begin
        if (step_statuses[idx] != expected[idx]) begin
          $fatal(1, "%s: completion %0d has status %h, expected %h", step, idx, step_statuses[idx],
                 expected[idx]);
        end
      end
      step_statuses.delete();
    endtask

    // Beats dropped since the last call
    static task automatic expect_drops(string step, int unsigned expected);
      wait_idle();
      check_drops();
      if (drops_seen - drops_base != expected) begin
        $fatal(1, "%s: %0d beats dropped, expected %0d", step, drops_seen - drops_base, expected);
      end
      drops_base = drops_seen;
    endtask

    static task automatic require_seen(logic [7:0] opcode, logic [7:0] status);
      if (!status_seen.exists({opcode, status})) begin
        $fatal(1, "no completion of opcode %h with status %h was seen", opcode, status);
      end
    endtask

    static task automatic finish_test(string name);
      wait_idle();
      check_drops();
      $display(
          "%s: %0d completions, %0d accesses, %0d marks checked (wait %0d to %0d clocks), %0d dropped beats, %0d fence checks, %0d early starts, %0d overlapped write grants, longest markless completion %0d clocks",
          name, cpl_done, access_count, mark_checked, mark_checked ? mark_wait_min : 0,
          mark_wait_max, drops_seen, fence_checked, early_starts, overlap_grants,
          plain_latency_max);
      $display(
          "%s: engines received %0d %0d %0d commands, %0d engine marks checked, %0d engine fence checks, %0d hand-offs before earlier completions, %0d completions ahead of another engine, %0d fences held over 100 clocks",
          name, eng_received[0], eng_received[1], eng_received[2], eng_mark_checked,
          eng_fence_checked, eng_early_starts, fills_ahead, fence_held);
    endtask

    // One packet, whole or damaged
    static task automatic random_framing();
      case ($urandom_range(
          7
      ))
        0: send_beat({$urandom, $urandom}, 0, $urandom_range(1));
        1: send_cmd(8'h02, 0, raw_arg(12, 9, 0), $urandom_range(2), random_word());
        2: send_cmd(8'(8'h40 + $urandom_range(63)), $urandom_range(1), '0, $urandom_range(4));
        3: begin
          send_beat(make_hdr(8'h02, 8'($urandom), 0, raw_arg(12, 9, 0)), 1, 0);
          for (int beat = 0; beat < $urandom_range(2); beat++)
          send_beat({$urandom, $urandom}, 0, 0);
        end
        4: send_cmd(8'h03, 0, '0, 2 + $urandom_range(2), random_word());
        default: cmd_random_valid($urandom_range(9) == 0);
      endcase
    endtask
  endclass

  task automatic send_beat(logic [63:0] data, bit first, bit last);
    steps::send_beat(data, first, last);
  endtask

  task automatic wait_sent();
    steps::wait_sent();
  endtask

  task automatic send_cmd(logic [7:0] opcode, bit fence, logic [39:0] arg, int beats,
                          word_t payload = '0);
    steps::send_cmd(opcode, fence, arg, beats, payload);
  endtask

  task automatic cmd_nop(bit fence = 0);
    steps::cmd_nop(fence);
  endtask

  task automatic cmd_raw_read(int unsigned tbl, int unsigned row, bit fence = 0);
    steps::cmd_raw_read(tbl, row, fence);
  endtask

  task automatic cmd_raw_write(int unsigned tbl, int unsigned row, logic [1:0] mode, word_t word,
                               bit fence = 0);
    steps::cmd_raw_write(tbl, row, mode, word, fence);
  endtask

  task automatic cmd_nexthop(int unsigned index, bit fence = 0);
    steps::cmd_nexthop(index, fence);
  endtask

  task automatic cmd_seed(int unsigned vrf, bit fence = 0);
    steps::cmd_seed(vrf, fence);
  endtask

  task automatic cmd_down(int unsigned group, bit down, bit fence = 0);
    steps::cmd_down(group, down, fence);
  endtask

  task automatic cmd_engine(bit fence = 0, int unsigned target = 3);
    steps::cmd_engine(fence, target);
  endtask

  task automatic engine_profile(int unsigned ready_pct, int unsigned cpl_pct,
                                int unsigned delay_min, int unsigned delay_max);
    steps::engine_profile(ready_pct, cpl_pct, delay_min, delay_max);
  endtask

  task automatic engine_profile_random();
    steps::engine_profile_random();
  endtask

  task automatic cmd_random_mixed(bit fence);
    steps::cmd_random_mixed(fence);
  endtask

  task automatic cmd_random_valid(bit fence);
    steps::cmd_random_valid(fence);
  endtask

  task automatic apply_reset(int unsigned low_clocks, int unsigned init_clocks);
    steps::apply_reset(low_clocks, init_clocks);
  endtask

  task automatic wait_init();
    steps::wait_init();
  endtask

  task automatic wait_idle(int unsigned limit = 200000);
    steps::wait_idle(limit);
  endtask

  task automatic check_drops();
    steps::check_drops();
  endtask

  task automatic expect_statuses(string step, logic [7:0] expected[$]);
    steps::expect_statuses(step, expected);
  endtask

  task automatic expect_drops(string step, int unsigned expected);
    steps::expect_drops(step, expected);
  endtask

  task automatic require_seen(logic [7:0] opcode, logic [7:0] status);
    steps::require_seen(opcode, status);
  endtask

  task automatic finish_test(string name);
    steps::finish_test(name);
  endtask

  task automatic random_framing();
    steps::random_framing();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_opcodes();
    logic [7:0] route_lens[$];
    route_lens = '{
        8'd0,
        8'(V4AddrWidth),
        8'(V4AddrWidth + 1),
        8'(V6AddrWidth),
        8'(V6AddrWidth + 1),
        8'd127,
        8'd128,
        8'd255
    };
    key_pct = 40;
    grant_pct = 50;
    cpl_ready_pct = 70;
    cmd_gap_pct = 20;

    cmd_nop();
    cmd_nop(1);

    // Raw access to every table id, in and out of range
    for (int unsigned tbl = 0; tbl < 32; tbl++) begin
      int unsigned rows;
      rows = spec_table_built(tbl) ? spec_rows(tbl) : 1;
      cmd_raw_read(tbl, 0);
      cmd_raw_read(tbl, $urandom_range(rows - 1));
      cmd_raw_read(tbl, rows);
      cmd_raw_read(tbl, 20'hfffff);
      for (int mode = 0; mode < 4; mode++) begin
        cmd_raw_write(tbl, $urandom_range(rows - 1), 2'(mode), random_word());
      end
      cmd_raw_write(tbl, rows, 2'd0, random_word());
      cmd_raw_read(tbl, rows - 1);
    end

    cmd_nexthop(0);
    cmd_nexthop(NexthopCount - 1);
    cmd_nexthop($urandom_range(NexthopCount - 1));
    cmd_nexthop(NexthopCount);
    cmd_nexthop(16'hffff);
    cmd_raw_read(19, 0);
    cmd_raw_read(20, 0);
    cmd_raw_read(19, NexthopCount - 1);
    cmd_raw_read(20, NexthopCount - 1);

    cmd_seed(0);
    cmd_seed(VrfCount - 1);
    cmd_seed(VrfCount);
    cmd_seed(10'h3ff);
    cmd_raw_read(0, 0);
    cmd_raw_read(0, VrfCount - 1);

    cmd_down(0, 1);
    cmd_down(UnderlayGroups - 1, 0);
    cmd_down(UnderlayGroups, 1);
    cmd_down(12'hfff, 0);

    // Engine commands: right length, one beat more, one beat less
    for (int op = 0; op < 256; op++) begin
      int beats;
      if (!spec_engine_op(8'(op))) continue;
      beats = spec_payload_beats(8'(op));
      send_cmd(8'(op), 0, 40'($urandom), beats, random_word());
      send_cmd(8'(op), 0, 40'($urandom), beats + 1, random_word());
      if (beats > 0) send_cmd(8'(op), 0, 40'($urandom), beats - 1, random_word());
    end

    // Route lengths on both sides of the trie's IPv6 limit, in both families
    for (int op = 8'h10; op <= 8'h13; op++) begin
      foreach (route_lens[idx]) begin
        for (int family = 0; family < 2; family++) begin
          logic [39:0] arg;
          arg        = 40'({$urandom, $urandom});
          arg[16]    = 1'(family);
          arg[31:24] = route_lens[idx];
          send_cmd(8'(op), 0, arg, spec_payload_beats(8'(op)), random_word());
        end
      end
    end

    // Local commands with the wrong length
    send_cmd(8'h00, 0, '0, 1);
    send_cmd(8'h01, 0, raw_arg(12, 0, 0), 1);
    send_cmd(8'h02, 0, raw_arg(12, 0, 0), 2, random_word());
    send_cmd(8'h02, 0, raw_arg(12, 0, 0), 4, random_word());
    send_cmd(8'h03, 0, '0, 0);
    send_cmd(8'h03, 0, '0, 2, random_word());
    send_cmd(8'h04, 0, '0, 2, random_word());
    send_cmd(8'h22, 0, '0, 1);

    // Unknown opcodes
    for (int op = 0; op < 256; op += 7) begin
      if (spec_payload_beats(8'(op)) >= 0) continue;
      send_cmd(8'(op), 0, 40'($urandom), $urandom_range(4), random_word());
    end
    send_cmd(8'hff, 0, '0, 0);
    send_cmd(8'h05, 0, '0, 5, random_word());

    wait_idle();
    require_seen(8'h00, StOk);
    require_seen(8'h00, StMalformed);
    for (int op = 1; op <= 2; op++) begin
      require_seen(8'(op), StOk);
      require_seen(8'(op), StRange);
      require_seen(8'(op), StMalformed);
    end
    // Every table of the build takes raw access, and engines answer their opcodes
    foreach (status_seen[key]) begin
      if (key[7:0] == StNotSupported) begin
        $fatal(1, "opcode %h completed with status not supported", key[15:8]);
      end
    end
    // An index field as wide as the table leaves no value out of range
    for (int op = 3; op <= 4; op++) begin
      require_seen(8'(op), StOk);
      require_seen(8'(op), StMalformed);
    end
    if (NexthopCount < (1 << 16)) require_seen(8'h03, StRange);
    if (VrfCount < (1 << 10)) require_seen(8'h04, StRange);
    require_seen(8'h22, StOk);
    require_seen(8'h22, StMalformed);
    if (UnderlayGroups < (1 << 12)) require_seen(8'h22, StRange);
    for (int op = 0; op < 256; op++) begin
      if (!spec_engine_op(8'(op))) continue;
      if (!eng_op_received.exists(op)) $fatal(1, "no engine received opcode %h", op);
      require_seen(8'(op), StMalformed);
    end
    for (int eng = 0; eng < EngineCount; eng++) begin
      if (eng_received[eng] == 0) $fatal(1, "engine %0d received no command", eng);
    end
    require_seen(8'hff, StBadOpcode);
    require_seen(8'h05, StBadOpcode);
    finish_test("opcodes");
  endtask

  task automatic test_framing();
    logic [63:0] fake_hdr;
    key_pct       = 30;
    grant_pct     = 70;
    cpl_ready_pct = 60;
    cmd_gap_pct   = 10;
    fake_hdr      = {8'h02, 8'h5a, 8'h00, raw_arg(19, 1, 2'd2)};

    // Beats before the first start flag are dropped, one a lookalike header
    step_statuses.delete();
    send_beat({$urandom, $urandom}, 0, 0);
    send_beat(fake_hdr, 0, 0);
    send_beat({$urandom, $urandom}, 0, 1);
    cmd_nop();
    expect_statuses("leading beats", '{StOk});
    expect_drops("leading beats", 3);

    // Short packets
    send_cmd(8'h02, 0, raw_arg(12, 1, 0), 2, random_word());
    send_cmd(8'h03, 0, '0, 0);
    send_cmd(8'h11, 0, '0, 1, random_word());
    expect_statuses("short", '{StMalformed, StMalformed, StMalformed});

    // Long packets and their tails
    send_beat(make_hdr(8'h00, 8'h01, 0, '0), 1, 0);
    send_beat(fake_hdr, 0, 0);
    send_beat({$urandom, $urandom}, 0, 1);
    send_beat(make_hdr(8'h02, 8'h02, 0, raw_arg(12, 2, 0)), 1, 0);
    for (int beat = 0; beat < 3; beat++) send_beat({$urandom, $urandom}, 0, 0);
    send_beat(fake_hdr, 0, 0);
    send_beat({$urandom, $urandom}, 0, 1);
    send_beat({$urandom, $urandom}, 0, 0);
    cmd_raw_read(12, 2);
    expect_statuses("long", '{StMalformed, StMalformed, StOk});
    expect_drops("long", 5);

    // Long packet whose next beat is a start
    send_beat(make_hdr(8'h04, 8'h03, 0, '0), 1, 0);
    send_beat({$urandom, $urandom}, 0, 0);
    cmd_nop();
    expect_statuses("long then start", '{StMalformed, StOk});
    expect_drops("long then start", 0);

    // A start inside an open packet
    send_beat(make_hdr(8'h02, 8'h04, 0, raw_arg(12, 3, 0)), 1, 0);
    send_beat({$urandom, $urandom}, 0, 0);
    cmd_nexthop(3);
    send_beat(make_hdr(8'h02, 8'h05, 0, raw_arg(12, 3, 0)), 1, 0);
    cmd_nop();
    send_beat(make_hdr(8'h02, 8'h06, 0, raw_arg(12, 3, 0)), 1, 0);
    send_beat(make_hdr(8'h10, 8'h07, 0, '0), 1, 0);
    send_beat({$urandom, $urandom}, 0, 0);
    send_beat(make_hdr(8'h04, 8'h08, 0, '0), 1, 0);
    send_beat(make_hdr(8'h01, 8'h09, 0, raw_arg(12, 3, 0)), 1, 1);
    expect_statuses(
        "start inside a packet",
        '{StMalformed, StOk, StMalformed, StOk, StMalformed, StMalformed, StMalformed, StOk});

    // Unknown opcodes run to their last beat, unless a start cuts them short
    send_beat(make_hdr(8'h77, 8'h0a, 0, '0), 1, 0);
    send_beat(fake_hdr, 0, 0);
    send_beat({$urandom, $urandom}, 0, 0);
    send_beat({$urandom, $urandom}, 0, 1);
    send_beat(make_hdr(8'h78, 8'h0b, 0, '0), 1, 1);
    send_beat(make_hdr(8'h79, 8'h0c, 0, '0), 1, 0);
    send_beat({$urandom, $urandom}, 0, 0);
    cmd_nop();
    expect_statuses("unknown opcode", '{StBadOpcode, StBadOpcode, StMalformed, StOk});
    expect_drops("unknown opcode", 0);

    // A beat without the start flag after a complete packet is dropped
    cmd_nop();
    send_beat(fake_hdr, 0, 1);
    cmd_raw_read(19, 1);
    expect_statuses("stray beat", '{StOk, StOk});
    expect_drops("stray beat", 1);

    // Framing errors while the queues are full
    cpl_hold = 1'b1;
    fork
      begin
        for (int idx = 0; idx < 8; idx++) cmd_raw_write(12, 4 + idx, 2'd0, random_word());
        send_beat(make_hdr(8'h02, 8'h0d, 0, raw_arg(12, 20, 0)), 1, 0);
        send_beat({$urandom, $urandom}, 0, 0);
        send_beat(make_hdr(8'h00, 8'h0e, 0, '0), 1, 1);
        send_beat(make_hdr(8'h03, 8'h0f, 0, '0), 1, 0);
        send_beat(make_hdr(8'h03, 8'h10, 0, '0), 1, 0);
        send_beat({$urandom, $urandom}, 0, 1);
      end
      begin
        tick(400);
        cpl_hold = 1'b0;
      end
    join
    expect_statuses(
        "full queues",
        '{StOk, StOk, StOk, StOk, StOk, StOk, StOk, StOk, StMalformed, StOk, StMalformed, StOk});

    // Random framing mix
    for (int idx = 0; idx < 300; idx++) begin
      random_framing();
    end
    wait_idle();
    step_statuses.delete();
    finish_test("framing");
  endtask

  task automatic test_reset_mid_packet();
    logic [63:0] fake_hdr;
    int unsigned rows;
    int unsigned count;
    key_pct       = 60;
    grant_pct     = 60;
    cpl_ready_pct = 80;
    cmd_gap_pct   = 0;
    cmd_raw_write(19, 5, 2'd0, random_word());
    cmd_raw_read(19, 5);
    wait_idle();

    // Reset after the second beat of a route add whose third beat looks like a
    // raw write of next hop 5; only the command after the tail may run
    fake_hdr = {8'h02, 8'h66, 8'h00, raw_arg(19, 5, 2'd2)};
    send_beat(make_hdr(8'h10, 8'h61, 0, '0), 1, 0);
    send_beat({$urandom, $urandom}, 0, 0);
    wait_sent();
    apply_reset(3, 20);
    send_beat(fake_hdr, 0, 0);
    send_beat({$urandom, $urandom}, 0, 0);
    send_beat({$urandom, $urandom}, 0, 1);
    cmd_raw_write(19, 7, 2'd0, random_word());
    cmd_raw_read(19, 5);
    cmd_raw_read(19, 7);
    expect_statuses("reset in a route add", '{StOk, StOk, StOk});
    expect_drops("reset in a route add", 3);
    if (port_mem.exists(mem_key(19, 5)))
      $fatal(1, "tail beat of a packet cut by reset wrote a table");

    // Reset after two beats of a raw write
    send_beat(make_hdr(8'h02, 8'h62, 0, raw_arg(12, 6, 0)), 1, 0);
    send_beat({$urandom, $urandom}, 0, 0);
    send_beat({$urandom, $urandom}, 0, 0);
    wait_sent();
    apply_reset(1, 5);
    send_beat({$urandom, $urandom}, 0, 1);
    cmd_nop();
    cmd_raw_read(12, 6);
    expect_statuses("reset in a raw write", '{StOk, StOk});
    expect_drops("reset in a raw write", 1);

    // Reset in the middle of a read completion
    cpl_hold = 1'b1;
    cmd_raw_read(12, 6);
    while (!(cpl_tvalid && cpl_tuser)) tick();
    cpl_hold = 1'b0;
    cpl_ready_pct = 100;
    while (!(cpl_tvalid && cpl_tready && !cpl_tuser)) tick();
    apply_reset(2, 8);
    if (cpl_tvalid) $fatal(1, "cpl_tvalid high in reset");
    cpl_ready_pct = 80;
    cmd_raw_read(12, 6);
    expect_statuses("reset in a completion", '{StOk});

    // Reset while a write waits for its drain mark
    key_full_rate = 1'b1;
    wait_idle();
    tick(100);
    count = access_count;
    cmd_raw_write(12, 8, 2'd0, random_word());
    while (access_count == count) tick();
    tick(5);
    if (cpl_tvalid) $fatal(1, "write completed before its mark could pass");
    apply_reset(4, 12);
    step_statuses.delete();
    cmd_raw_read(12, 8);
    expect_statuses("reset while draining", '{StOk});

    // Reset with the whole unit busy
    key_full_rate = 1'b0;
    cpl_ready_pct = 30;
    fork
      begin
        for (int idx = 0; idx < 40; idx++) cmd_random_valid(0);
      end
      begin
        tick(150);
      end
    join_any
    disable fork;
    beat_queue.delete();
    apply_reset(3, 10);
    tick(2);
    step_statuses.delete();
    cpl_ready_pct = 80;
    rows = spec_rows(12);
    for (int idx = 0; idx < 20; idx++) cmd_random_valid(0);
    cmd_raw_read(12, rows - 1);
    wait_idle();
    step_statuses.delete();
    finish_test("reset_mid_packet");
  endtask

  task automatic test_raw_parity();
    int unsigned tables[$];
    int unsigned rows[$];
    logic [1:0] modes[$];
    word_t payloads[$];
    key_pct       = 50;
    grant_pct     = 60;
    cpl_ready_pct = 80;
    cmd_gap_pct   = 10;
    for (int unsigned tbl = 0; tbl < TableCount; tbl++) begin
      if (!spec_table_built(tbl)) continue;
      for (int idx = 0; idx < 4; idx++) begin
        for (int mode = 0; mode < 3; mode++) begin
          int unsigned row;
          word_t payload;
          row     = random_row(tbl);
          payload = random_word();
          cmd_raw_write(tbl, row, 2'(mode), payload);
          cmd_raw_read(tbl, row);
          tables.push_back(tbl);
          rows.push_back(row);
          modes.push_back(2'(mode));
          payloads.push_back(payload);
          wait_idle();

          // Parity straight from the stored word
          begin
            word_t stored;
            int unsigned width;
            stored = port_mem[mem_key(tbl, row)];
            width  = spec_width(tbl);
            if ((stored & ~width_mask(width)) != '0) begin
              $fatal(1, "table %0d row %0d has bits set above its width", tbl, row);
            end
            if (mode == 2 && stored != (payload & width_mask(width))) begin
              $fatal(1, "verbatim write to table %0d changed the word", tbl);
            end
            if (mode != 2 && (^stored) != (mode == 1)) begin
              $fatal(1, "table %0d row %0d: parity over the word is %0d in mode %0d", tbl, row,
                     ^stored, mode);
            end
            if (mode != 2 && ((stored ^ payload) & width_mask(width - 1)) != '0) begin
              $fatal(1, "table %0d row %0d: bits below the parity bit changed", tbl, row);
            end
          end
        end
      end
    end
    finish_test("raw_parity");
  endtask

  task automatic test_nexthop();
    int unsigned indexes[$];
    key_pct       = 70;
    grant_pct     = 25;
    cpl_ready_pct = 80;
    cmd_gap_pct   = 10;
    for (int idx = 0; idx < 200; idx++) begin
      int unsigned index;
      index = (idx % 5 == 0 && indexes.size() != 0) ? indexes[$urandom_range(indexes.size()-1)] :
          $urandom_range(NexthopCount - 1);
      indexes.push_back(index);
      cmd_nexthop(index);
      if (idx % 7 == 0) begin
        cmd_raw_read(19, index);
        cmd_raw_read(20, index);
      end
    end
    grant_mode = 1;
    for (int idx = 0; idx < 30; idx++) cmd_nexthop($urandom_range(NexthopCount - 1));
    grant_mode = 0;
    foreach (indexes[idx]) begin
      cmd_raw_read(19, indexes[idx]);
      cmd_raw_read(20, indexes[idx]);
    end
    wait_idle();
    foreach (indexes[idx]) begin
      if (port_mem[mem_key(19, indexes[idx])] != port_mem[mem_key(20, indexes[idx])]) begin
        $fatal(1, "next hop %0d differs between copies", indexes[idx]);
      end
    end
    finish_test("nexthop");
  endtask

  task automatic test_drain();
    key_full_rate = 1'b1;
    grant_mode    = 2;
    cpl_ready_pct = 100;
    cmd_gap_pct   = 0;
    tick(200);

    // Commands without a write do not wait for the pipeline to drain
    for (int idx = 0; idx < 20; idx++) begin
      wait_idle();
      plain_latency_max = 0;
      if (idx % 2 == 0) cmd_nop();
      else cmd_raw_read(random_built_table(), 0);
      wait_idle();
      if (plain_latency_max > NoLatencyBound) begin
        $fatal(1, "command without a write took %0d clocks under lookup traffic",
               plain_latency_max);
      end
    end

    // Writes of every kind, alone and in bursts, past two wraps of the counts
    eng_mark_pct = 70;
    while (adm_total < 3 * (1 << DrainCountWidth)) begin
      for (int burst = $urandom_range(1, 6); burst > 0; burst--) begin
        if ($urandom_range(3) == 0) cmd_engine(0);
        else cmd_random_valid(0);
      end
      tick($urandom_range(80));
      if ($urandom_range(9) == 0) begin
        key_full_rate = 1'b0;
        key_pct       = $urandom_range(100);
      end else begin
        key_full_rate = 1'b1;
      end
    end
    if (mark_checked < 100) $fatal(1, "only %0d drain marks were checked", mark_checked);
    if (eng_mark_checked < 50) $fatal(1, "only %0d engine marks were checked", eng_mark_checked);
    finish_test("drain");
  endtask

  task automatic test_fence();
    key_full_rate = 1'b1;
    grant_pct     = 70;
    cpl_ready_pct = 70;
    cmd_gap_pct   = 0;
    tick(100);
    for (int idx = 0; idx < 120; idx++) begin
      for (int count = $urandom_range(1, 4); count > 0; count--) cmd_random_valid(0);
      case ($urandom_range(
          2
      ))
        0: cmd_random_valid(1);
        1: cmd_nop(1);
        default: cmd_raw_read(random_built_table(), 0, 1);
      endcase
    end
    wait_idle();
    if (fence_checked < 60) $fatal(1, "only %0d fenced commands were checked", fence_checked);
    if (early_starts == 0) $fatal(1, "no command started before earlier completions");
    finish_test("fence");
  endtask

  task automatic test_overlap();
    key_full_rate = 1'b1;
    grant_mode    = 2;
    cpl_ready_pct = 100;
    cmd_gap_pct   = 0;
    tick(100);
    for (int idx = 0; idx < 60; idx++) begin
      int unsigned tbl;
      tbl = random_built_table();
      cmd_raw_write(tbl, random_row(tbl), 2'd0, random_word());
    end
    for (int idx = 0; idx < 200; idx++) cmd_random_valid(0);
    wait_idle();
    if (overlap_grants == 0) $fatal(1, "no write was granted while an earlier one drained");
    finish_test("overlap");
  endtask

  task automatic test_backpressure();
    longint released;
    key_pct       = 60;
    grant_pct     = 60;
    cpl_ready_pct = 15;
    cmd_gap_pct   = 0;
    for (int idx = 0; idx < 300; idx++) begin
      if ($urandom_range(2) == 0) cmd_raw_read(random_built_table(), 0);
      else cmd_random_valid($urandom_range(19) == 0);
    end
    wait_idle();

    // Hold the completions while more than half the count range retires
    key_full_rate = 1'b1;
    cpl_hold      = 1'b1;
    fork
      begin
        for (int idx = 0; idx < 12; idx++) cmd_random_valid(0);
      end
      begin
        tick(40000);
        cpl_ready_pct = 100;
        cpl_hold      = 1'b0;
        released      = cycle;
      end
    join

    // Every held completion must leave promptly once the stream opens
    wait_idle();
    if (cycle - released > 1000) begin
      $fatal(1, "held completions took %0d clocks to leave after the stream opened",
             cycle - released);
    end
    finish_test("backpressure");
  endtask

  task automatic test_first_cycle();
    longint accepted;
    key_pct       = 50;
    grant_pct     = 80;
    cpl_ready_pct = 100;
    cmd_gap_pct   = 0;
    for (int round = 0; round < 3; round++) begin
      apply_reset(2, 6 + round);
      step_statuses.delete();
      // The beat is waiting when initialization finishes
      fork
        case (round)
          0: cmd_nop();
          1: cmd_raw_write(12, 1, 2'd0, random_word());
          default: cmd_down(1, 1);
        endcase
        begin
          while (!(cmd_tvalid && cmd_tready)) tick();
          accepted = cycle;
        end
      join
      cmd_raw_read(12, 1);
      expect_statuses("first cycle", '{StOk, StOk});
      $display("round %0d: command accepted %0d clocks after init_done rose", round,
               accepted - init_rise_cycle);
    end
    finish_test("first_cycle");
  endtask

  int unsigned random_count;

  task automatic test_random();
    for (int idx = 0; idx < random_count; idx++) begin
      if (idx % 200 == 0) begin
        key_full_rate = $urandom_range(2) == 0;
        key_pct       = $urandom_range(100);
        grant_mode    = $urandom_range(3) == 0 ? 1 : 0;
        grant_pct     = $urandom_range(10, 100);
        cpl_ready_pct = $urandom_range(10, 100);
        cmd_gap_pct   = $urandom_range(40);
        engine_profile_random();
      end
      case ($urandom_range(
          24
      ))
        0: random_framing();
        1: cmd_nop($urandom_range(1));
        2: begin
          int unsigned tbl;
          tbl = $urandom_range(31);
          cmd_raw_read(tbl, $urandom_range(1) ? $urandom_range(20'hfffff) : random_row(tbl));
        end
        3: send_cmd(8'(8'h10 + $urandom_range(3)), 0, '0, $urandom_range(3), random_word());
        4, 5, 6, 7, 8: cmd_engine($urandom_range(9) == 0);
        default: cmd_random_valid($urandom_range(9) == 0);
      endcase
    end
    finish_test("random");
  endtask

  // ---------------------------------------------------------------------------
  // Engine hand-off tests
  // ---------------------------------------------------------------------------

  function automatic int unsigned engines_holding();
    int unsigned count;
    count = 0;
    for (int eng = 0; eng < EngineCount; eng++) begin
      if (eng_flight[eng].size() != 0) count++;
    end
    return count;
  endfunction

  task automatic test_engine_mix();
    key_pct       = 50;
    grant_pct     = 60;
    cpl_ready_pct = 70;
    cmd_gap_pct   = 10;
    for (int idx = 0; idx < 1500; idx++) begin
      if (idx % 150 == 0) begin
        engine_profile_random();
        grant_pct     = $urandom_range(20, 100);
        cpl_ready_pct = $urandom_range(20, 100);
      end
      cmd_random_mixed($urandom_range(19) == 0);
    end
    wait_idle();
    for (int eng = 0; eng < EngineCount; eng++) begin
      if (eng_received[eng] < 50) begin
        $fatal(1, "engine %0d received only %0d commands", eng, eng_received[eng]);
      end
    end
    finish_test("engine_mix");
  endtask

  // Fenced commands of every kind behind engines that take hundreds of clocks
  task automatic test_engine_fence();
    key_full_rate = 1'b1;
    grant_pct     = 70;
    cpl_ready_pct = 80;
    cmd_gap_pct   = 0;
    engine_profile(80, 50, 150, 400);
    for (int idx = 0; idx < 40; idx++) begin
      for (int count = $urandom_range(1, 3); count > 0; count--) cmd_engine(0);
      if ($urandom_range(1)) cmd_random_valid(0);
      case ($urandom_range(
          3
      ))
        0: cmd_random_valid(1);
        1: cmd_engine(1);
        2: cmd_raw_read(random_built_table(), 0, 1);
        default: cmd_nop(1);
      endcase
    end
    wait_idle();
    if (eng_fence_checked < 5) begin
      $fatal(1, "only %0d fenced engine commands were checked", eng_fence_checked);
    end
    if (fence_held < 10)
      $fatal(1, "only %0d fenced commands waited behind slow engines", fence_held);
    finish_test("engine_fence");
  endtask

  // One engine holds its completion while another finishes later commands
  task automatic test_engine_order();
    key_pct       = 40;
    grant_pct     = 80;
    cpl_ready_pct = 90;
    cmd_gap_pct   = 0;
    engine_profile(100, 100, 1, 5);
    for (int round = 0; round < 30; round++) begin
      int unsigned slow;
      int unsigned fast;
      int unsigned done;
      int unsigned waited;
      slow = $urandom_range(EngineCount - 1);
      fast = $urandom_range(EngineCount - 2);
      if (fast >= slow) fast++;
      eng_hold_cpl[slow] = 1'b1;
      done = cpl_done;
      cmd_engine(0, slow);
      if ($urandom_range(1)) cmd_raw_read(random_table_not_of(slow), 0);
      cmd_engine(0, fast);
      if ($urandom_range(1)) cmd_nexthop($urandom_range(NexthopCount - 1));
      cmd_engine(0, fast);
      wait_sent();
      waited = 0;
      while (eng_expect[fast].size() != 0 || eng_flight[fast].size() != 0) begin
        tick();
        waited++;
        if (waited > 5000) begin
          $fatal(1, "engine %0d got no later command while engine %0d held an earlier one", fast,
                 slow);
        end
      end
      tick(50);
      if (cpl_done != done) begin
        $fatal(1, "%0d completions sent while the first command was still in engine %0d",
               cpl_done - done, slow);
      end
      eng_hold_cpl[slow] = 1'b0;
      wait_idle();
    end
    if (fills_ahead < 30) begin
      $fatal(1, "only %0d engine completions came ahead of an earlier command", fills_ahead);
    end
    finish_test("engine_order");
  endtask

  task automatic test_engine_backpressure();
    longint released;
    key_pct       = 60;
    grant_pct     = 60;
    cpl_ready_pct = 15;
    cmd_gap_pct   = 0;
    engine_profile(70, 70, 1, 40);
    for (int idx = 0; idx < 300; idx++) cmd_random_mixed($urandom_range(19) == 0);
    wait_idle();

    // Engine completions held while more than half the count range retires
    key_full_rate  = 1'b1;
    cpl_hold       = 1'b1;
    eng_mark_pct   = 100;
    eng_behind_max = 50;
    fork
      begin
        for (int idx = 0; idx < 12; idx++) begin
          if (idx % 3 == 2) cmd_random_valid(0);
          else cmd_engine(0);
        end
      end
      begin
        tick(40000);
        cpl_ready_pct = 100;
        cpl_hold      = 1'b0;
        released      = cycle;
      end
    join
    wait_idle();
    if (cycle - released > 1000) begin
      $fatal(1, "held completions took %0d clocks to leave after the stream opened",
             cycle - released);
    end
    finish_test("engine_backpressure");
  endtask

  // Reset while engines hold commands, then normal traffic
  task automatic test_engine_reset();
    int unsigned pending_rounds;
    key_pct        = 50;
    grant_pct      = 60;
    cpl_ready_pct  = 60;
    cmd_gap_pct    = 0;
    pending_rounds = 0;
    for (int round = 0; round < 8; round++) begin
      engine_profile(80, 60, 20, 300);
      fork
        begin
          for (int idx = 0; idx < 80; idx++) cmd_random_mixed(0);
        end
        begin
          int unsigned waited;
          waited = 0;
          while (engines_holding() < 2 && waited < 5000) begin
            tick();
            waited++;
          end
          tick($urandom_range(20));
        end
      join_any
      disable fork;
      beat_queue.delete();
      if (engines_holding() != 0) pending_rounds++;
      apply_reset(1 + $urandom_range(3), 5 + $urandom_range(20));
      tick(2);
      engine_profile(80, 80, 1, 30);
      for (int idx = 0; idx < 30; idx++) cmd_random_mixed($urandom_range(9) == 0);
      wait_idle();
      step_statuses.delete();
    end
    if (pending_rounds < 6) begin
      $fatal(1, "only %0d resets came with commands held in engines", pending_rounds);
    end
    finish_test("engine_reset");
  endtask

  `GBL_TB_TEST(opcodes)
  `GBL_TB_TEST(framing)
  `GBL_TB_TEST(reset_mid_packet)
  `GBL_TB_TEST(raw_parity)
  `GBL_TB_TEST(nexthop)
  `GBL_TB_TEST(drain)
  `GBL_TB_TEST(fence)
  `GBL_TB_TEST(overlap)
  `GBL_TB_TEST(backpressure)
  `GBL_TB_TEST(first_cycle)
  `GBL_TB_TEST(random)
  `GBL_TB_TEST(engine_mix)
  `GBL_TB_TEST(engine_fence)
  `GBL_TB_TEST(engine_order)
  `GBL_TB_TEST(engine_backpressure)
  `GBL_TB_TEST(engine_reset)
`ifdef GBL_TB_ONLY
  `include "tb_only.svh"
`endif

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  longint watchdog_limit;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: test still running after %0d clocks", cycle);
  end

  initial begin
    int unsigned seed;
    cycle             = 0;
    rst_n             = 1'b1;
    init_delay        = 30;
    cmd_tvalid        = 1'b0;
    cmd_tdata         = '0;
    cmd_tlast         = 1'b0;
    cmd_tuser         = 1'b0;
    cpl_hold          = 1'b0;
    key_pct           = 0;
    key_full_rate     = 1'b0;
    grant_mode        = 0;
    grant_pct         = 100;
    cpl_ready_pct     = 100;
    cmd_gap_pct       = 0;
    watchdog_limit    = 2_000_000;
    mark_wait_min     = 64'h7fff_ffff_ffff_ffff;
    mark_wait_max     = 0;
    plain_latency_max = 0;
    engine_profile(60, 60, 1, 30);
    for (int eng = 0; eng < EngineCount; eng++) begin
      eng_hold_cmd[eng] = 1'b0;
      eng_hold_cpl[eng] = 1'b0;
      eng_received[eng] = 0;
    end
    eng_ok_pct        = 50;
    eng_mark_pct      = 50;
    eng_behind_max    = 2000;
    eng_fence_checked = 0;
    eng_early_starts  = 0;
    eng_mark_checked  = 0;
    fills_ahead       = 0;
    fence_held        = 0;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name> given");
    // Every test process takes its generator from the shared one at time
    // zero. Seeding the shared one again here keeps the background draws the
    // same whichever tests the build holds.
    if ($value$plusargs("SEED=%d", seed) || $value$plusargs("verilator+seed+%d", seed))
      void'($urandom(seed));
    if (!$value$plusargs("SEED=%d", test_seed)) test_seed = 1;
    if (!$value$plusargs("COUNT=%d", random_count)) random_count = 2000;
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    check_spec_widths();

    clear_state();
    mem_preloaded = 1'b1;
    mem_salt      = $urandom;
    // Reset falls before the first clock edge, so no output starts out of reset
    #(ResetSkew);
    rst_n = 1'b0;
    tick(3);
    #(ResetSkew);
    rst_n = 1'b1;
    if (test_name != "first_cycle") wait_init();

    test_go = 1'b1;
    #1;
    if (!test_claimed) $fatal(1, "unknown test %s", test_name);
    wait (test_done);
    $display("test ended at %0t after %0d clocks", $time, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
