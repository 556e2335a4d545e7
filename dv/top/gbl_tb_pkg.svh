// Testbench types, register map and table word builders
package gbl_tb_pkg;

  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

  // Register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegVrfs = 12'h008;
  localparam logic [11:0] RegPorts = 12'h00C;
  localparam logic [11:0] RegNexthops = 12'h010;
  localparam logic [11:0] RegUgroups = 12'h014;
  localparam logic [11:0] RegOgroups = 12'h018;
  localparam logic [11:0] RegCtrl = 12'h020;
  localparam logic [11:0] RegStatus = 12'h024;
  localparam logic [11:0] RegScrubInterval = 12'h028;
  localparam logic [11:0] RegTimeTick = 12'h02C;
  localparam logic [11:0] RegTime = 12'h030;
  localparam logic [11:0] RegIdlePeriod = 12'h034;
  localparam logic [11:0] RegAgingInterval = 12'h038;
  localparam logic [11:0] RegIntStatus = 12'h040;
  localparam logic [11:0] RegIntEnable = 12'h044;
  localparam logic [11:0] RegPerrCount = 12'h050;
  localparam logic [11:0] RegPerrLog = 12'h054;
  localparam logic [11:0] RegPerrAddr = 12'h058;
  localparam logic [11:0] RegLookupCount = 12'h060;
  localparam logic [11:0] RegFwdCount = 12'h064;
  localparam logic [11:0] RegDropCount = 12'h068;
  localparam logic [11:0] RegTrapCount = 12'h06C;
  localparam logic [11:0] RegBackupCount = 12'h070;
  localparam logic [11:0] RegReasonCount = 12'h080;
  localparam logic [11:0] RegCmdCount = 12'h0A0;
  localparam logic [11:0] RegCmdErrCount = 12'h0A4;
  localparam logic [11:0] RegDropBeatCount = 12'h0A8;

  localparam logic [31:0] IdValue = 32'h4742_4C45;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // Figures the block is measured against
  localparam int unsigned SpecLatency = 56;
  localparam int unsigned TargetLatencyMax = 56;
  localparam real TargetRate = 15.0 / 16.0;
  localparam real ClockMhz = 333.0;
  localparam real TargetMlps = 312.0;
  localparam int unsigned ResultCredits = 64;

  typedef logic [MntDataWidth-1:0] word_t;

  // One lookup from key to result
  class tb_lookup;
    int unsigned seq;
    gbl_key_t    key;
    longint      accept_cycle;
    longint      offer_cycle;
    longint      done_cycle;
    bit          clean_latency;
    gbl_result_t result;
    bit          has_expect;
    gbl_result_t expect_q      [$];
    gbl_result_t mask;
    string       label;

    function new(gbl_key_t key_value);
      key = key_value;
      accept_cycle = -1;
      offer_cycle = -1;
      done_cycle = -1;
      has_expect = 1'b0;
      mask = '1;
      label = "";
    endfunction

    // Several expectations mean any one of them is accepted
    function void add_expect(gbl_result_t value);
      has_expect = 1'b1;
      expect_q.push_back(value);
    endfunction

    function bit accepts(gbl_result_t value);
      if (!has_expect) return 1'b1;
      foreach (expect_q[i]) begin
        if (((expect_q[i] ^ value) & mask) == '0) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // One completion packet
  class tb_cpl;
    gbl_cpl_hdr_t        hdr;
    logic         [63:0] data_q[$];
    longint              cycle;
    int unsigned         beats;

    function word_t word();
      word_t value;
      value = '0;
      foreach (data_q[i]) begin
        if (i < RawBeats) value[i*64+:64] = data_q[i];
      end
      return value;
    endfunction
  endclass

  // One AXI4-Lite transfer with its channel delays
  class tb_axil_req;
    logic        [11:0] addr;
    logic        [31:0] data;
    logic        [ 3:0] strb;
    logic        [ 1:0] resp;
    int unsigned        aw_delay;
    int unsigned        w_delay;
    int unsigned        resp_delay;
    bit                 done;

    function new(logic [11:0] addr_value, int unsigned max_delay);
      addr = addr_value;
      data = 'x;
      strb = 4'hF;
      resp = 2'bxx;
      aw_delay = $urandom_range(max_delay);
      w_delay = $urandom_range(max_delay);
      resp_delay = $urandom_range(max_delay);
      done = 1'b0;
    endfunction
  endclass

  // Command beat as driven on the stream
  typedef struct packed {
    logic [63:0] data;
    logic        last;
    logic        user;
  } tb_beat_t;

  typedef logic [63:0] tb_data_q_t[$];

  // Command requests served by the command process
  class tb_cmd_req;
    logic  [ 7:0] opcode;
    logic  [39:0] arg;
    logic  [63:0] payload[$];
    bit           fence;
    tb_cpl        packet;
    bit           done;

    function new(logic [7:0] opcode_value, logic [39:0] arg_value, tb_data_q_t payload_value,
                 bit fence_value);
      opcode = opcode_value;
      arg = arg_value;
      payload = payload_value;
      fence = fence_value;
      packet = null;
      done = 1'b0;
    endfunction
  endclass

  // Bodies kept out of the testbench module. Verilator inlines every module task and function at
  // each call, and class methods are the exception.
  class tb_util;
    static function void push_beat(ref tb_beat_t beat_q[$], input logic [63:0] data, input bit last,
                                   input bit user);
      tb_beat_t beat;
      beat.data = data;
      beat.last = last;
      beat.user = user;
      beat_q.push_back(beat);
    endfunction

    static function void push_packet(ref tb_beat_t beat_q[$], input logic [63:0] header,
                                     input tb_data_q_t payload);
      push_beat(beat_q, header, payload.size() == 0, 1'b1);
      foreach (payload[i]) push_beat(beat_q, payload[i], i == payload.size() - 1, 1'b0);
    endfunction

    static function tb_data_q_t word_beats(word_t word);
      tb_data_q_t beats;
      for (int i = 0; i < RawBeats; i++) beats.push_back(word[i*64+:64]);
      return beats;
    endfunction

    static function string cpl_mismatch(tb_cpl packet, logic [7:0] opcode, logic [7:0] tag);
      if (packet == null) return $sformatf("no completion for opcode %02h tag %02h", opcode, tag);
      if (packet.hdr.opcode != opcode || packet.hdr.tag != tag)
        return $sformatf(
            "completion opcode %02h tag %02h, expected opcode %02h tag %02h",
            packet.hdr.opcode,
            packet.hdr.tag,
            opcode,
            tag
        );
      return "";
    endfunction

    static function string reg_mismatch(string what, logic [11:0] addr, logic [31:0] value,
                                        logic [31:0] expected, logic [31:0] mask);
      if (((value ^ expected) & mask) == '0) return "";
      return $sformatf(
          "%s: register %03h read %08h, expected %08h (mask %08h)",
          what,
          addr,
          value,
          expected,
          mask
      );
    endfunction
  endclass

  // Table geometry
  function automatic bit tb_table_built(int unsigned id);
    if (id >= TblNode0 && id < TblResult) return (id - TblNode0) < Levels;
    return id < TableCount;
  endfunction

  function automatic int unsigned tb_table_rows(int unsigned id);
    if (id == TblSeed) return VrfCount;
    if (id >= TblNode0 && id < TblResult) return NodeRows[id-TblNode0];
    if (id == TblResult) return ResultWords;
    if (id == TblOvlGroup) return OverlayGroups;
    if (id == TblOvlBucket || id == TblOvlActivity) return OverlayBuckets;
    if (id == TblUndGroup) return UnderlayGroups;
    if (id == TblUndBucket || id == TblUndActivity) return UnderlayBuckets;
    if (id == TblNexthopA || id == TblNexthopB) return NexthopCount;
    if (id >= TblHost0 && id < TblOvlMember) return HostSets;
    if (id == TblOvlMember) return OverlayBuckets;
    if (id == TblUndMember) return UnderlayBuckets;
    if (id == TblTernary) return TernaryEntries;
    return 0;
  endfunction

  function automatic int unsigned tb_table_width(int unsigned id);
    if (id == TblSeed) return $bits(gbl_seed_t) + 1;
    if (id >= TblNode0 && id < TblResult) return $bits(gbl_node_t) + 1;
    if (id == TblResult) return 2 * $bits(gbl_result_entry_t) + 1;
    if (id == TblOvlGroup || id == TblUndGroup) return $bits(gbl_group_t) + 1;
    if (id == TblOvlBucket || id == TblUndBucket) return $bits(gbl_bucket_t) + 1;
    if (id == TblOvlActivity || id == TblUndActivity) return $bits(gbl_activity_t) + 1;
    if (id == TblNexthopA || id == TblNexthopB) return $bits(gbl_nexthop_t) + 1;
    if (id >= TblHost0 && id < TblOvlMember) return $bits(gbl_host_way_t) + 1;
    if (id == TblOvlMember || id == TblUndMember) return $bits(gbl_member_t) + 1;
    if (id == TblTernary) return $bits(gbl_ternary_t) + 1;
    return 0;
  endfunction

  function automatic word_t tb_width_mask(int unsigned width);
    word_t value;
    value = '0;
    for (int i = 0; i < width; i++) value[i] = 1'b1;
    return value;
  endfunction

  // Parity at bit width-1 makes the word even
  function automatic word_t tb_set_parity(word_t value, int unsigned width);
    word_t masked;
    masked = value & tb_width_mask(width - 1);
    masked[width-1] = ^masked;
    return masked;
  endfunction

  // Table words
  function automatic word_t tb_node_word(gbl_node_t node);
    return tb_set_parity(word_t'(node), $bits(gbl_node_t) + 1);
  endfunction

  function automatic word_t tb_leaf_row(gbl_leaf_t low, gbl_leaf_t high);
    int unsigned half;
    word_t       low_word;
    word_t       high_word;
    half = $bits(gbl_leaf_t) + 1;
    low_word = tb_set_parity(word_t'(low), half);
    high_word = tb_set_parity(word_t'(high), half);
    return low_word | (high_word << half);
  endfunction

  function automatic gbl_fwd_t tb_fwd(gbl_fwd_type_e type_sel, int unsigned index);
    gbl_fwd_t fwd;
    fwd.type_sel = type_sel;
    fwd.index = 16'(index);
    return fwd;
  endfunction

  function automatic gbl_fwd_t tb_fwd_special(bit trap, logic [7:0] code);
    gbl_fwd_t fwd;
    fwd.type_sel = FwdSpecial;
    fwd.index = '0;
    fwd.index[SpecialTrapBit] = trap;
    fwd.index[7:0] = code;
    return fwd;
  endfunction

  function automatic word_t tb_result_word(gbl_fwd_t low, gbl_fwd_t high);
    gbl_result_entry_t entry_low;
    gbl_result_entry_t entry_high;
    entry_low  = '{rsvd: 1'b0, fwd: low};
    entry_high = '{rsvd: 1'b0, fwd: high};
    return tb_set_parity(word_t'({entry_high, entry_low}), 2 * $bits(gbl_result_entry_t) + 1);
  endfunction

  function automatic word_t tb_nexthop_word(gbl_nexthop_t hop);
    return tb_set_parity(word_t'(hop), $bits(gbl_nexthop_t) + 1);
  endfunction

  function automatic word_t tb_group_word(gbl_group_t group);
    return tb_set_parity(word_t'(group), $bits(gbl_group_t) + 1);
  endfunction

  function automatic word_t tb_bucket_word(gbl_bucket_t bucket);
    return tb_set_parity(word_t'(bucket), $bits(gbl_bucket_t) + 1);
  endfunction

  function automatic word_t tb_seed_word(gbl_seed_t seed);
    return tb_set_parity(word_t'(seed), $bits(gbl_seed_t) + 1);
  endfunction

  // Root row and the internal position of a default route
  function automatic int unsigned tb_root_row(bit family, int unsigned vrf);
    return family * VrfCount + vrf;
  endfunction

  function automatic int unsigned tb_default_position(bit family);
    int unsigned pad;
    pad = family ? V6Pad : V4Pad;
    return (1 << pad) - 1;
  endfunction

  // Command headers
  function automatic logic [63:0] tb_header(logic [7:0] opcode, logic [7:0] tag, bit fence,
                                            logic [39:0] arg);
    gbl_cmd_hdr_t hdr;
    hdr.opcode = opcode;
    hdr.tag = tag;
    hdr.fence = fence;
    hdr.rsvd = '0;
    hdr.arg = arg;
    return 64'(hdr);
  endfunction

  function automatic logic [39:0] tb_raw_arg(int unsigned table_id, int unsigned row,
                                             logic [1:0] mode);
    logic [39:0] arg;
    arg = '0;
    arg[36:32] = 5'(table_id);
    arg[25:24] = mode;
    arg[19:0] = 20'(row);
    return arg;
  endfunction

  // Keys and results
  function automatic gbl_key_t tb_random_key(int unsigned vrf, bit family);
    gbl_key_t key;
    key.key_id = 16'($urandom);
    key.vrf = 10'(vrf);
    key.family = family;
    key.src_addr = {$urandom, $urandom, $urandom, $urandom};
    key.dst_addr = {$urandom, $urandom, $urandom, $urandom};
    key.protocol = 8'($urandom);
    key.src_port = 16'($urandom);
    key.dst_port = 16'($urandom);
    key.flow_label = 20'($urandom);
    key.ingress_port = 8'($urandom);
    return key;
  endfunction

  function automatic gbl_result_t tb_forward(logic [15:0] key_id, logic [7:0] len,
                                             int unsigned nexthop, gbl_nexthop_t hop, bit backup);
    gbl_result_t res;
    res = '0;
    res.key_id = key_id;
    res.action = ActForward;
    res.reason = RsnNone;
    res.match_src = SrcTrie;
    res.match_len = len;
    res.backup = backup;
    res.nexthop = 16'(nexthop);
    res.hop = hop;
    return res;
  endfunction

  function automatic gbl_result_t tb_stop(logic [15:0] key_id, gbl_action_e action,
                                          gbl_reason_e reason, logic [7:0] code,
                                          gbl_match_src_e src, logic [7:0] len);
    gbl_result_t res;
    res = '0;
    res.key_id = key_id;
    res.action = action;
    res.reason = reason;
    res.code = code;
    res.match_src = src;
    res.match_len = len;
    return res;
  endfunction

  function automatic string tb_result_str(gbl_result_t res);
    return $sformatf(
        "id=%04h act=%0d rsn=%0d code=%02h src=%0d len=%0d bk=%0d nh=%0d port=%0d rw=%05h mtu=%0d",
        res.key_id,
        res.action,
        res.reason,
        res.code,
        res.match_src,
        res.match_len,
        res.backup,
        res.nexthop,
        res.hop.port,
        res.hop.rewrite_ptr,
        res.hop.mtu_class
    );
  endfunction

endpackage
