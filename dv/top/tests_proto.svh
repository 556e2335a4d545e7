// Protocol, register, command and reset tests, included in tb_top

// ---------------------------------------------------------------------------
// Routes and expectations shared by the tests
// ---------------------------------------------------------------------------

gbl_nexthop_t nh_shadow[int unsigned];
gbl_result_t route_template[int unsigned];
gbl_result_t route_alt[int unsigned];
gbl_result_t route_mask[int unsigned];
logic [31:0] ctrl_shadow;
bit stream_on;
int unsigned stream_roots[$];
int unsigned stream_depth;

initial begin
  ctrl_shadow = '0;
  stream_on = 1'b0;
  stream_depth = 8;
end

function automatic int unsigned root_id(bit family, int unsigned vrf);
  return family * 1024 + vrf;
endfunction

function automatic gbl_nexthop_t make_hop(int unsigned port, int unsigned rewrite,
                                          int unsigned mtu);
  gbl_nexthop_t hop;
  hop.port = PortIdWidth'(port);
  hop.rewrite_ptr = RewriteWidth'(rewrite);
  hop.mtu_class = MtuClassWidth'(mtu);
  return hop;
endfunction

task automatic set_nexthop(input int unsigned index, input gbl_nexthop_t hop);
  nexthop_write_ok(index, hop);
  nh_shadow[index] = hop;
endtask

// Root node with only the /0 prefix, whose result entry is the low half of one result word
function automatic word_t default_node_word(bit family, int unsigned result_row);
  gbl_node_t node;
  node = '0;
  node.internal_bitmap[tb_default_position(family)] = 1'b1;
  node.result_base = ResultPtrWidth'(2 * result_row);
  return tb_node_word(node);
endfunction

task automatic install_default_route(input bit family, input int unsigned vrf, input gbl_fwd_t fwd,
                                     input int unsigned result_row);
  raw_write_ok(TblResult, result_row, tb_result_word(fwd, '0));
  raw_write_ok(TblNode0, tb_root_row(family, vrf), default_node_word(family, result_row));
endtask

task automatic remove_root(input bit family, input int unsigned vrf);
  raw_write_ok(TblNode0, tb_root_row(family, vrf), '0);
  route_template.delete(root_id(family, vrf));
endtask

// Fields that the specification leaves open for a trap after a matched route
function automatic gbl_result_t stop_mask();
  gbl_result_t mask;
  mask = '1;
  mask.code = '0;
  mask.match_src = SrcNone;
  mask.match_len = '0;
  return mask;
endfunction

function automatic void expect_route(bit family, int unsigned vrf, gbl_result_t value,
                                     gbl_result_t mask = '1);
  route_template[root_id(family, vrf)] = value;
  route_mask[root_id(family, vrf)] = mask;
  route_alt.delete(root_id(family, vrf));
endfunction

function automatic void expect_route_alt(bit family, int unsigned vrf, gbl_result_t value);
  route_alt[root_id(family, vrf)] = value;
endfunction

function automatic void expect_forward(bit family, int unsigned vrf, int unsigned nexthop,
                                       bit backup = 1'b0);
  expect_route(family, vrf, tb_forward('0, 8'd0, nexthop, nh_shadow[nexthop], backup));
endfunction

function automatic void expect_miss(bit family, int unsigned vrf);
  expect_route(family, vrf, tb_stop(
               '0, ctrl_shadow[0] ? ActTrap : ActDrop, RsnNoRoute, ctrl_shadow[15:8], SrcNone, 8'd0
               ));
endfunction

// Reasons whose action the specification does not fix are accepted as drop or trap
function automatic void expect_stop(bit family, int unsigned vrf, gbl_reason_e reason,
                                    bit either_action);
  expect_route(family, vrf, tb_stop('0, ActTrap, reason, 8'd0, SrcTrie, 8'd0), stop_mask());
  if (either_action)
    expect_route_alt(family, vrf, tb_stop('0, ActDrop, reason, 8'd0, SrcTrie, 8'd0));
endfunction

function automatic tb_lookup send_key(bit family, int unsigned vrf);
  gbl_key_t    key;
  tb_lookup    item;
  gbl_result_t value;
  int unsigned id;
  key = tb_random_key(vrf, family);
  item = key_send(key);
  item.label = $sformatf("vrf %0d family %0d", vrf, family);
  id = root_id(family, vrf);
  if (route_template.exists(id)) begin
    value = route_template[id];
    value.key_id = key.key_id;
    item.add_expect(value);
    item.mask = route_mask[id];
    if (route_alt.exists(id)) begin
      value = route_alt[id];
      value.key_id = key.key_id;
      item.add_expect(value);
    end
  end
  return item;
endfunction

task automatic send_keys(input bit family, input int unsigned vrf, input int unsigned count);
  repeat (count) void'(send_key(family, vrf));
endtask

// Background key source over the roots in stream_roots
task automatic stream_run();
  int unsigned id;
  while (stream_on) begin
    while (key_q.size() < stream_depth) begin
      id = stream_roots[$urandom_range(stream_roots.size()-1)];
      void'(send_key(1'(id / 1024), id % 1024));
    end
    @(posedge clk_i);
  end
endtask

task automatic stream_start();
  stream_on = 1'b1;
  fork
    stream_run();
  join_none
endtask

task automatic stream_stop(bit drain = 1'b1);
  stream_on = 1'b0;
  @(posedge clk_i);
  if (drain) wait_results();
endtask

task automatic set_ctrl(input logic [31:0] value);
  reg_write(RegCtrl, value);
  ctrl_shadow = value & 32'h7FFF_FFFF;
endtask

task automatic wait_clocks(input int unsigned clocks);
  repeat (clocks) @(posedge clk_i);
endtask

// Counters compared with what the testbench saw
task automatic check_counters(input string when, input longint lookups, input longint drop_beats);
  reg_check(RegLookupCount, 32'(lookups), {when, ": LOOKUP_COUNT"});
  reg_check(RegFwdCount, 32'(tb_fwd_count), {when, ": FWD_COUNT"});
  reg_check(RegDropCount, 32'(tb_drop_count), {when, ": DROP_COUNT"});
  reg_check(RegTrapCount, 32'(tb_trap_count), {when, ": TRAP_COUNT"});
  reg_check(RegBackupCount, 32'(tb_backup_count), {when, ": BACKUP_COUNT"});
  for (int r = 0; r < 8; r++)
    reg_check(RegReasonCount + 12'(4 * r), 32'(tb_reason_count[r]), $sformatf(
              "%s: REASON_COUNT[%0d]", when, r));
  reg_check(RegCmdCount, 32'(tb_cmd_count), {when, ": CMD_COUNT"});
  reg_check(RegCmdErrCount, 32'(tb_cmd_err_count), {when, ": CMD_ERR_COUNT"});
  wait_cmd_sent();
  wait_clocks(8);
  reg_check(RegDropBeatCount, 32'(drop_beats), {when, ": DROP_BEAT_COUNT"});
endtask

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------

task automatic check_reset_values(input string when, input bit before_init);
  reg_check(RegTime, 32'h0, {when, ": TIME"});
  if (before_init) reg_check(RegStatus, 32'h0, {when, ": STATUS"});
  reg_check(RegId, IdValue, {when, ": ID"});
  reg_check(RegVersion, VersionValue, {when, ": VERSION"});
  reg_check(RegVrfs, VrfCount, {when, ": VRFS"});
  reg_check(RegPorts, PortCount, {when, ": PORTS"});
  reg_check(RegNexthops, NexthopCount, {when, ": NEXTHOPS"});
  reg_check(RegUgroups, UnderlayGroups, {when, ": UGROUPS"});
  reg_check(RegOgroups, OverlayGroups, {when, ": OGROUPS"});
  reg_check(RegCtrl, 32'h0, {when, ": CTRL"});
  reg_check(RegScrubInterval, 32'h0, {when, ": SCRUB_INTERVAL"});
  reg_check(RegTimeTick, 32'd333, {when, ": TIME_TICK"});
  reg_check(RegIdlePeriod, 32'd256, {when, ": IDLE_PERIOD"});
  reg_check(RegAgingInterval, 32'h0, {when, ": AGING_INTERVAL"});
  reg_check(RegIntStatus, 32'h0, {when, ": INT_STATUS"});
  reg_check(RegIntEnable, 32'h0, {when, ": INT_ENABLE"});
  reg_check(RegPerrCount, 32'h0, {when, ": PERR_COUNT"});
  reg_check(RegPerrLog, 32'h0, {when, ": PERR_LOG"});
  reg_check(RegPerrAddr, 32'h0, {when, ": PERR_ADDR"});
  ctrl_shadow = '0;
  tb_clear_counts();
  tb_cmd_count = 0;
  tb_cmd_err_count = 0;
  check_counters(when, 0, 0);
endtask

task automatic test_reg_reset();
  logic        [31:0] first;
  logic        [31:0] second;
  gbl_status_e        status;
  tb_cpl              packet;
  logic        [63:0] none   [$];
  longint             start;

  reset_release();
  check_reset_values("after power-on reset", 1'b1);
  wait_init();
  reg_check(RegStatus, 32'h1, "STATUS after initialization", 32'h1);

  // Activity time at the reset tick of 333 clocks
  reg_read(RegTime, first);
  start = cycle;
  wait_clocks(333 * 6);
  reg_read(RegTime, second);
  tb_check(second - first >= 5 && second - first <= 7, $sformatf(
           "TIME went from %0d to %0d in %0d clocks at TIME_TICK 333", first, second, cycle - start
           ));

  // Time stops at a tick of 0 and wraps at 15 bits
  reg_write(RegTimeTick, 32'd0);
  reg_read(RegTime, first);
  wait_clocks(1000);
  reg_check(RegTime, first, "TIME with TIME_TICK 0");
  reg_write(RegTimeTick, 32'd1);
  wait_clocks(33000);
  reg_read(RegTime, second);
  tb_check(second[31:15] == '0, $sformatf("TIME %08h is wider than 15 bits", second));
  reg_write(RegTimeTick, 32'd333);

  // Move everything away from its reset value
  set_ctrl(32'h0000_5A01);
  reg_write(RegScrubInterval, 32'd5000);
  reg_write(RegIdlePeriod, 32'd9);
  reg_write(RegAgingInterval, 32'd7000);
  reg_write(RegIntEnable, 32'h7);
  expect_miss(1'b0, 2);
  send_keys(1'b0, 2, 20);
  wait_results();
  cmd_run(8'h7E, '0, none, 1'b0, packet);
  tb_check(cpl_status(packet) == StBadOpcode, "opcode 7E did not complete as bad opcode");
  raw_write(TblNexthopA, 3, 192'h1, RawParityFlip, status);
  cmd_push_beat(tb_header(OpSeedWrite, 8'h21, 1'b0, '0), 1'b1, 1'b1);
  cpl_get(packet);
  cmd_push_beat(64'h0, 1'b1, 1'b0);
  wait_cmd_sent();
  wait_clocks(20);
  wait_cmd_sent();
  wait_clocks(8);
  reg_check(RegDropBeatCount, 32'd1, "DROP_BEAT_COUNT before the second reset");
  reg_check(RegIntStatus, 32'h3, "INT_STATUS before the second reset", 32'h3);
  tb_check(irq_o === 1'b1, "irq_o low with trap and command error enabled");

  // Second reset with keys in flight
  stream_roots = '{root_id(1'b0, 2)};
  stream_start();
  wait_clocks(100);
  stream_on = 1'b0;
  reset_cycle(3);
  check_reset_values("after a second reset", 1'b1);
  wait_init();
  raw_check(TblNexthopA, 3, '0, "next hop after the second reset");
endtask

// Allocator and aging registers
localparam logic [11:0] ProtoRegAgingUnbalanced = 12'h0B0;
localparam logic [11:0] ProtoRegRouteLeak = 12'h0B4;
localparam logic [11:0] ProtoRegPoolAlloc = 12'h100;
localparam logic [11:0] ProtoRegPoolFree = 12'h104;
localparam logic [11:0] ProtoRegPoolLeak = 12'h108;

task automatic test_reg_access();
  logic [11:0] rw_regs[$];
  logic [11:0] ro_regs[$];
  logic [11:0] unmapped[$];
  logic [31:0] values[$];
  logic [31:0] previous;
  logic [31:0] value;
  logic [1:0] resp;

  // Full-width read-write registers
  rw_regs = '{RegScrubInterval, RegTimeTick, RegIdlePeriod, RegAgingInterval};
  foreach (rw_regs[i]) begin
    values = '{32'hFFFF_FFFF, 32'h0, 32'hA5A5_5A5A, 32'h5A5A_A5A5, $urandom};
    foreach (values[j]) begin
      reg_write(rw_regs[i], values[j]);
      reg_check(rw_regs[i], values[j], "read-write register");
    end
  end
  reg_write(RegScrubInterval, 0);
  reg_write(RegAgingInterval, 0);
  reg_write(RegIdlePeriod, 256);

  // Byte strobes
  reg_write(RegTimeTick, 32'h0);
  reg_write(RegTimeTick, 32'hFFFF_FFFF, 4'b0001);
  reg_check(RegTimeTick, 32'h0000_00FF, "TIME_TICK after a byte 0 write");
  reg_write(RegTimeTick, 32'hFFFF_FFFF, 4'b0100);
  reg_check(RegTimeTick, 32'h00FF_00FF, "TIME_TICK after a byte 2 write");
  reg_write(RegTimeTick, 32'h1234_5678, 4'b1010);
  reg_check(RegTimeTick, 32'h12FF_56FF, "TIME_TICK after a byte 1 and 3 write");
  reg_write(RegTimeTick, 32'h0, 4'b0000);
  reg_check(RegTimeTick, 32'h12FF_56FF, "TIME_TICK after a write with no strobes");

  // CTRL defines bit 0 and bits 15:8, and bit 31 reads as zero
  set_ctrl(32'h0000_AB01);
  reg_check(RegCtrl, 32'h0000_AB01, "CTRL", 32'h8000_FF01);
  reg_write(RegCtrl, 32'h0000_CD00, 4'b0010);
  reg_check(RegCtrl, 32'h0000_CD01, "CTRL after a byte 1 write", 32'h8000_FF01);
  reg_write(RegCtrl, 32'hFFFF_FFFE, 4'b0001);
  reg_check(RegCtrl, 32'h0000_CD00, "CTRL after a byte 0 write", 32'h8000_FF01);
  reg_write(RegCtrl, 32'hFFFF_FFFF, 4'b0000);
  reg_check(RegCtrl, 32'h0000_CD00, "CTRL after a write with no strobes", 32'h8000_FF01);
  set_ctrl(32'h0);

  // INT_ENABLE holds three bits
  reg_write(RegIntEnable, 32'h7);
  reg_check(RegIntEnable, 32'h7, "INT_ENABLE", 32'h7);
  reg_write(RegIntEnable, 32'h5);
  reg_check(RegIntEnable, 32'h5, "INT_ENABLE", 32'h7);
  reg_write(RegIntEnable, 32'h0);
  reg_check(RegIntEnable, 32'h0, "INT_ENABLE", 32'h7);

  // Writes to read-only registers are ignored with OKAY
  reg_write(RegTimeTick, 32'd0);
  ro_regs = '{
      RegId,
      RegVersion,
      RegVrfs,
      RegPorts,
      RegNexthops,
      RegUgroups,
      RegOgroups,
      RegStatus,
      RegTime,
      RegPerrCount,
      RegPerrLog,
      RegPerrAddr,
      RegLookupCount,
      RegFwdCount,
      RegDropCount,
      RegTrapCount,
      RegBackupCount,
      RegCmdCount,
      RegCmdErrCount,
      RegDropBeatCount
  };
  for (int r = 0; r < 8; r++) ro_regs.push_back(RegReasonCount + 12'(4 * r));
  ro_regs.push_back(ProtoRegAgingUnbalanced);
  ro_regs.push_back(ProtoRegRouteLeak);
  for (int p = 0; p < int'(PoolCount); p++) begin
    ro_regs.push_back(ProtoRegPoolAlloc + 12'(16 * p));
    ro_regs.push_back(ProtoRegPoolFree + 12'(16 * p));
    ro_regs.push_back(ProtoRegPoolLeak + 12'(16 * p));
  end
  foreach (ro_regs[i]) begin
    reg_read(ro_regs[i], previous);
    axil_write(ro_regs[i], ~previous, 4'hF, resp);
    tb_check(resp == AxiRespOkay, $sformatf("write to read-only %03h answered %0d", ro_regs[i], resp
             ));
    reg_check(ro_regs[i], previous, "read-only register after a write");
  end
  reg_write(RegTimeTick, 32'd333);

  // Unmapped addresses answer SLVERR and read zero
  unmapped = '{
      12'h01C,
      12'h03C,
      12'h048,
      12'h04C,
      12'h05C,
      12'h074,
      12'h078,
      12'h07C,
      12'h0AC,
      12'h0B8,
      12'h0BC,
      12'h0FC,
      ProtoRegPoolAlloc + 12'h00C,
      ProtoRegPoolAlloc + 12'(16 * PoolCount),
      ProtoRegPoolAlloc + 12'(16 * PoolCount + 4),
      12'h400,
      12'h800,
      12'hFFC
  };
  foreach (unmapped[i]) begin
    axil_read(unmapped[i], value, resp);
    tb_check(resp == AxiRespSlvErr, $sformatf(
             "read of unmapped %03h answered %0d", unmapped[i], resp));
    tb_check(value == '0, $sformatf("read of unmapped %03h returned %08h", unmapped[i], value));
    axil_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, resp);
    tb_check(resp == AxiRespSlvErr, $sformatf(
             "write to unmapped %03h answered %0d", unmapped[i], resp));
  end
  reg_check(RegCtrl, 32'h0, "CTRL after unmapped writes");
  reg_check(RegIntEnable, 32'h0, "INT_ENABLE after unmapped writes");
  reg_check(RegIdlePeriod, 32'd256, "IDLE_PERIOD after unmapped writes");

  // Address and data in either order, far apart
  reg_write(RegIdlePeriod, 0);
  axil_write(RegIdlePeriod, 32'h1111_1111, 4'hF, resp, -1, 0, 12);
  tb_check(resp == AxiRespOkay, "write with data 12 clocks after address");
  reg_check(RegIdlePeriod, 32'h1111_1111, "IDLE_PERIOD, data after address");
  axil_write(RegIdlePeriod, 32'h2222_2222, 4'hF, resp, -1, 12, 0);
  tb_check(resp == AxiRespOkay, "write with address 12 clocks after data");
  reg_check(RegIdlePeriod, 32'h2222_2222, "IDLE_PERIOD, address after data");

  // Reads and writes at the same time
  fork
    begin
      for (int i = 0; i < 40; i++) reg_write(RegIdlePeriod, 32'(i));
    end
    begin
      for (int i = 0; i < 40; i++) reg_check(RegId, IdValue, "ID during writes");
    end
  join
  reg_check(RegIdlePeriod, 32'd39, "IDLE_PERIOD after concurrent writes");

  // Back to back with no delay
  for (int i = 0; i < 20; i++) begin
    axil_write(RegScrubInterval, 32'(i * 7), 4'hF, resp, 0);
    axil_read(RegScrubInterval, value, resp, 0);
    tb_check(value == 32'(i * 7), $sformatf(
             "SCRUB_INTERVAL read %0d after writing %0d", value, i * 7));
  end
  reg_write(RegScrubInterval, 0);
  reg_write(RegIdlePeriod, 256);
endtask

task automatic irq_expect(input bit level, input string what);
  wait_clocks(3);
  if (irq_o !== level) tb_error($sformatf("%s: irq_o is %b, expected %b", what, irq_o, level));
endtask

task automatic test_int_status();
  tb_cpl        packet;
  logic  [63:0] none   [$];

  reg_check(RegIntStatus, 32'h0, "INT_STATUS after initialization");
  irq_expect(1'b0, "after initialization");

  // Command error
  cmd_run(8'h7E, '0, none, 1'b0, packet);
  tb_check(cpl_status(packet) == StBadOpcode, "opcode 7E did not complete as bad opcode");
  reg_check(RegIntStatus, 32'h2, "INT_STATUS after a command error", 32'h7);
  irq_expect(1'b0, "command error not enabled");
  reg_write(RegIntEnable, 32'h2);
  irq_expect(1'b1, "command error enabled");
  reg_write(RegIntStatus, 32'h0);
  reg_check(RegIntStatus, 32'h2, "INT_STATUS after writing 0", 32'h7);
  reg_write(RegIntStatus, 32'hFFFF_FFFF, 4'b0000);
  reg_check(RegIntStatus, 32'h2, "INT_STATUS after a write with no strobes", 32'h7);
  reg_write(RegIntStatus, 32'h5);
  reg_check(RegIntStatus, 32'h2, "INT_STATUS after clearing other bits", 32'h7);
  irq_expect(1'b1, "command error still set");
  reg_write(RegIntStatus, 32'h2);
  reg_check(RegIntStatus, 32'h0, "INT_STATUS after clearing bit 1", 32'h7);
  irq_expect(1'b0, "command error cleared");

  // An ok completion sets nothing, a malformed one does
  cmd_run(OpNop, '0, none, 1'b0, packet);
  reg_check(RegIntStatus, 32'h0, "INT_STATUS after an ok completion", 32'h7);
  cmd_push_beat(tb_header(OpNexthopWrite, 8'h31, 1'b0, '0), 1'b1, 1'b1);
  cpl_get(packet);
  tb_check(cpl_status(packet) == StMalformed, "short next-hop write did not complete as malformed");
  reg_check(RegIntStatus, 32'h2, "INT_STATUS after a malformed completion", 32'h7);
  reg_write(RegIntStatus, 32'h2);

  // Trap result from a miss that traps
  set_ctrl(32'h0000_0901);
  expect_miss(1'b0, 3);
  send_keys(1'b0, 3, 4);
  wait_results();
  reg_check(RegIntStatus, 32'h1, "INT_STATUS after trapped misses", 32'h7);
  irq_expect(1'b0, "trap with only command errors enabled");
  reg_write(RegIntEnable, 32'h1);
  irq_expect(1'b1, "trap enabled");
  reg_write(RegIntStatus, 32'h1);
  irq_expect(1'b0, "trap cleared");

  // Dropped results set nothing
  set_ctrl(32'h0000_0900);
  expect_miss(1'b0, 3);
  send_keys(1'b0, 3, 4);
  wait_results();
  reg_check(RegIntStatus, 32'h0, "INT_STATUS after dropped misses", 32'h7);

  // Parity error through a lookup
  set_nexthop(7, make_hop(2, 7, 1));
  install_default_route(1'b0, 1, tb_fwd(FwdNexthop, 7), 11);
  raw_write_ok(TblNexthopA, 7, tb_nexthop_word(nh_shadow[7]), RawParityFlip);
  raw_write_ok(TblNexthopB, 7, tb_nexthop_word(nh_shadow[7]), RawParityFlip);
  expect_stop(1'b0, 1, RsnParity, 1'b0);
  send_keys(1'b0, 1, 2);
  wait_results();
  reg_check(RegIntStatus, 32'h5, "INT_STATUS after a parity trap", 32'h7);
  reg_write(RegIntEnable, 32'h4);
  irq_expect(1'b1, "parity enabled");
  reg_write(RegIntStatus, 32'h1);
  irq_expect(1'b1, "parity still set after clearing the trap bit");
  reg_write(RegIntEnable, 32'h0);
  irq_expect(1'b0, "parity set but disabled");
  reg_write(RegIntEnable, 32'h4);
  irq_expect(1'b1, "parity enabled again");
  reg_write(RegIntStatus, 32'h4);
  irq_expect(1'b0, "parity cleared");
  reg_check(RegIntStatus, 32'h0, "INT_STATUS after clearing everything", 32'h7);
endtask

// ---------------------------------------------------------------------------
// Lookup outcomes and counters
// ---------------------------------------------------------------------------

// One root per reason, built from hand-written table words
task automatic setup_reason_routes();
  gbl_group_t  group;
  gbl_bucket_t bucket;

  set_ctrl(32'h0000_4D00);
  set_nexthop(5, make_hop(3, 20'h12345, 2));
  set_nexthop(10, make_hop(10, 20'h0A0A0, 3));
  set_nexthop(11, make_hop(11, 20'h0B0B0, 4));
  set_nexthop(12, make_hop(12, 20'h0C0C0, 5));
  set_nexthop(14, make_hop(255, 20'h0E0E0, 6));
  set_nexthop(15, make_hop(16, 20'h0F0F0, 7));
  set_nexthop(16, make_hop(20, 20'h10101, 8));

  // Forward, both families
  install_default_route(1'b0, 1, tb_fwd(FwdNexthop, 5), 1);
  install_default_route(1'b1, 1, tb_fwd(FwdNexthop, 5), 2);
  expect_forward(1'b0, 1, 5);
  expect_forward(1'b1, 1, 5);

  // Miss
  expect_miss(1'b0, 2);
  expect_miss(1'b1, 2);

  // Route's own trap and drop
  install_default_route(1'b0, 3, tb_fwd_special(1'b1, 8'h5A), 3);
  install_default_route(1'b1, 3, tb_fwd_special(1'b0, 8'h33), 4);
  expect_route(1'b0, 3, tb_stop('0, ActTrap, RsnRoute, 8'h5A, SrcTrie, 8'd0));
  expect_route(1'b1, 3, tb_stop('0, ActDrop, RsnRoute, 8'h33, SrcTrie, 8'd0));

  // Next-hop index out of range, where the index field can hold one
  if (NexthopCount < 65536) begin
    install_default_route(1'b0, 4, tb_fwd(FwdNexthop, NexthopCount + 1), 5);
    expect_stop(1'b0, 4, RsnBadIndex, 1'b1);
  end

  // Underlay group not valid
  install_default_route(1'b0, 5, tb_fwd(FwdUnderlay, 3), 6);
  expect_stop(1'b0, 5, RsnGroupInval, 1'b1);

  // Valid underlay group whose buckets are empty
  group = '0;
  group.valid = 1'b1;
  group.log2_size = 4'd4;
  group.bucket_base = BucketPtrWidth'(32);
  group.member_limit = MemberLimitWidth'(4);
  raw_write_ok(TblUndGroup, 4, tb_group_word(group));
  install_default_route(1'b0, 6, tb_fwd(FwdUnderlay, 4), 7);
  expect_stop(1'b0, 6, RsnNoMember, 1'b0);

  // Underlay group 5: primary next hop 10, backup 11, in every bucket
  group.bucket_base = BucketPtrWidth'(64);
  raw_write_ok(TblUndGroup, 5, tb_group_word(group));
  bucket = '0;
  bucket.primary.valid = 1'b1;
  bucket.primary.slot = '0;
  bucket.primary.target = 16'd10;
  bucket.backup.valid = 1'b1;
  bucket.backup.slot = MemberIdxWidth'(1);
  bucket.backup.target = 16'd11;
  for (int b = 0; b < 16; b++) raw_write_ok(TblUndBucket, 64 + b, tb_bucket_word(bucket));
  install_default_route(1'b0, 7, tb_fwd(FwdUnderlay, 5), 8);
  expect_forward(1'b0, 7, 10);

  // Next hop with bad parity in both copies
  install_default_route(1'b0, 8, tb_fwd(FwdNexthop, 12), 9);
  raw_write_ok(TblNexthopA, 12, tb_nexthop_word(nh_shadow[12]), RawParityFlip);
  raw_write_ok(TblNexthopB, 12, tb_nexthop_word(nh_shadow[12]), RawParityFlip);
  expect_stop(1'b0, 8, RsnParity, 1'b0);

  // Group indices out of range
  install_default_route(1'b0, 9, tb_fwd(FwdOverlay, OverlayGroups + 2), 10);
  expect_stop(1'b0, 9, RsnBadIndex, 1'b1);
  install_default_route(1'b0, 10, tb_fwd(FwdUnderlay, UnderlayGroups + 5), 11);
  expect_stop(1'b0, 10, RsnBadIndex, 1'b1);

  // Valid group with a log2 size below the minimum
  group.bucket_base = BucketPtrWidth'(64);
  group.log2_size   = 4'(GroupLog2Min - 1);
  raw_write_ok(TblUndGroup, 6, tb_group_word(group));
  install_default_route(1'b0, 11, tb_fwd(FwdUnderlay, 6), 12);
  expect_stop(1'b0, 11, RsnGroupInval, 1'b1);

  // Overlay group 2: primary underlay 5, backup underlay 7 (next hop 16 alone)
  group.log2_size   = 4'd4;
  group.bucket_base = BucketPtrWidth'(128);
  raw_write_ok(TblUndGroup, 7, tb_group_word(group));
  bucket = '0;
  bucket.primary.valid = 1'b1;
  bucket.primary.target = 16'd16;
  for (int b = 0; b < 16; b++) raw_write_ok(TblUndBucket, 128 + b, tb_bucket_word(bucket));
  group.bucket_base = BucketPtrWidth'(0);
  raw_write_ok(TblOvlGroup, 2, tb_group_word(group));
  bucket.primary.target = 16'd5;
  bucket.backup.valid = 1'b1;
  bucket.backup.slot = MemberIdxWidth'(1);
  bucket.backup.target = 16'd7;
  for (int b = 0; b < 16; b++) raw_write_ok(TblOvlBucket, b, tb_bucket_word(bucket));
  install_default_route(1'b0, 12, tb_fwd(FwdOverlay, 2), 13);
  expect_forward(1'b0, 12, 10);

  // A port number at or above the port count is down
  if (PortCount < 256) begin
    group.bucket_base = BucketPtrWidth'(160);
    raw_write_ok(TblUndGroup, 8, tb_group_word(group));
    bucket = '0;
    bucket.primary.valid = 1'b1;
    bucket.primary.target = 16'd14;
    bucket.backup.valid = 1'b1;
    bucket.backup.slot = MemberIdxWidth'(1);
    bucket.backup.target = 16'd15;
    for (int b = 0; b < 16; b++) raw_write_ok(TblUndBucket, 160 + b, tb_bucket_word(bucket));
    install_default_route(1'b0, 13, tb_fwd(FwdUnderlay, 8), 14);
    expect_forward(1'b0, 13, 15, 1'b1);
  end

  // Bad VRF, where the VRF field can hold one
  if (VrfCount < 1024) begin
    expect_route(1'b0, VrfCount + 3, tb_stop('0, ActTrap, RsnBadVrf, 8'd0, SrcNone, 8'd0),
                 stop_mask());
    expect_route(1'b1, 1023, tb_stop('0, ActTrap, RsnBadVrf, 8'd0, SrcNone, 8'd0), stop_mask());
  end
endtask

task automatic send_reason_keys(input int unsigned each);
  int unsigned vrfs[$];
  vrfs = '{1, 2, 3, 5, 6, 7, 8, 9, 10, 11, 12};
  if (NexthopCount < 65536) vrfs.push_back(4);
  if (PortCount < 256) vrfs.push_back(13);
  foreach (vrfs[i]) send_keys(1'b0, vrfs[i], each);
  send_keys(1'b1, 1, each);
  send_keys(1'b1, 2, each);
  send_keys(1'b1, 3, each);
  if (VrfCount < 1024) begin
    send_keys(1'b0, VrfCount + 3, each);
    send_keys(1'b1, 1023, each);
  end
endtask

task automatic liveness_phases(input int unsigned each);
  tb_cpl        packet;
  logic  [63:0] none   [$];

  // Primary port down: the backup serves the underlay bucket
  set_port_live(10, 1'b0);
  wait_clocks(20);
  expect_forward(1'b0, 7, 11, 1'b1);
  send_keys(1'b0, 7, each);
  wait_results();

  // Both down: no member
  set_port_live(11, 1'b0);
  wait_clocks(20);
  expect_stop(1'b0, 7, RsnNoMember, 1'b0);
  send_keys(1'b0, 7, each);
  wait_results();
  set_port_live(10, 1'b1);
  set_port_live(11, 1'b1);
  wait_clocks(20);
  expect_forward(1'b0, 7, 10);
  send_keys(1'b0, 7, each);
  wait_results();

  // Underlay 5 marked down: the overlay bucket names its backup, underlay 7
  cmd_run(OpGroupDown, 40'h1_0005, none, 1'b0, packet);
  tb_check(cpl_status(packet) == StOk, "group down on underlay 5");
  expect_forward(1'b0, 12, 16);
  route_mask[root_id(1'b0, 12)].backup = 1'b0;
  send_keys(1'b0, 12, each);
  wait_results();
  cmd_run(OpGroupDown, 40'h0_0005, none, 1'b0, packet);
  tb_check(cpl_status(packet) == StOk, "group up on underlay 5");
  expect_forward(1'b0, 12, 10);
  send_keys(1'b0, 12, each);
  wait_results();
endtask

// Every bucket a lookup reads carries the frozen activity time afterwards
task automatic check_activity(input int unsigned table_id, input int unsigned first_row,
                              input logic [31:0] time_value, input string what);
  word_t         word;
  gbl_status_e   status;
  gbl_activity_t activity;
  int unsigned   stamped;
  int unsigned   width;
  width   = tb_table_width(table_id);
  stamped = 0;
  for (int b = 0; b < 16; b++) begin
    raw_read(table_id, first_row + b, word, status);
    activity = gbl_activity_t'(word[$bits(gbl_activity_t)-1:0]);
    if (status != StOk)
      tb_error($sformatf(
               "%s: raw read of activity row %0d: status %02h", what, first_row + b, status));
    else if (word != '0) begin
      stamped++;
      if (activity.stamp != ActTimeWidth'(time_value))
        tb_error($sformatf(
                 "%s: activity row %0d stamp %0d, TIME is %0d",
                 what,
                 first_row + b,
                 activity.stamp,
                 time_value
                 ));
      if (word !== tb_set_parity(word, width))
        tb_error($sformatf("%s: activity row %0d has bad parity: %05h", what, first_row + b, word));
    end
  end
  tb_check(stamped > 0, $sformatf("%s: no activity entry was written", what));
  tb_info($sformatf("%s: %0d of 16 buckets stamped", what, stamped));
endtask

task automatic test_lookup_reasons();
  logic [31:0] time_value;

  setup_reason_routes();

  // Freeze the activity time while the group routes are used
  wait_clocks(400);
  reg_write(RegTimeTick, 32'd0);
  reg_read(RegTime, time_value);
  tb_check(time_value != '0, "TIME still zero after initialization");
  send_reason_keys(6);
  wait_results();
  check_activity(TblUndActivity, 64, time_value, "underlay group 5");
  check_activity(TblOvlActivity, 0, time_value, "overlay group 2");
  reg_write(RegTimeTick, 32'd333);
  liveness_phases(6);
  for (int r = 0; r < 8; r++) begin
    if (r == RsnBadVrf && VrfCount >= 1024) continue;
    if (tb_reason_count[r] == 0) tb_error($sformatf("no result with reason %0d was seen", r));
  end
  tb_check(tb_backup_count > 0, "no result used a backup member");
endtask

task automatic test_counters();
  longint base;

  base = keys_accepted;
  setup_reason_routes();
  key_gap_pct   = 30;
  res_ready_pct = 70;
  send_reason_keys(10);
  wait_results();
  liveness_phases(5);
  check_counters("after mixed lookups", keys_accepted - base, 0);

  // Clearing keeps the other CTRL bits
  reg_write(RegCtrl, ctrl_shadow | 32'h8000_0000);
  reg_check(RegCtrl, ctrl_shadow, "CTRL after the clear bit");
  reg_check(RegPerrCount, 32'h0, "PERR_COUNT after clear");
  reg_check(RegPerrLog, 32'h0, "PERR_LOG after clear");
  reg_check(RegPerrAddr, 32'h0, "PERR_ADDR after clear");
  tb_clear_counts();
  tb_cmd_count = 0;
  tb_cmd_err_count = 0;
  check_counters("after clear", 0, 0);

  // Counting again from zero
  base = keys_accepted;
  send_reason_keys(3);
  wait_results();
  check_counters("after clear and more lookups", keys_accepted - base, 0);
endtask

// ---------------------------------------------------------------------------
// Command framing
// ---------------------------------------------------------------------------

task automatic push_beats(input logic [63:0] header, input int unsigned payload_beats,
                          input int unsigned last_at);
  // last_at counts beats from the header (0) and may lie before or after the payload's end
  for (int i = 0; i <= int'(payload_beats > last_at ? payload_beats : last_at); i++) begin
    cmd_push_beat(i == 0 ? header : {$urandom, $urandom}, i == int'(last_at), i == 0);
    if (i == int'(last_at)) break;
  end
endtask

task automatic expect_no_completion(input int unsigned clocks, input string what);
  wait_clocks(clocks);
  if (cpl_q.size() != 0)
    tb_error($sformatf(
             "%s: unexpected completion opcode %02h tag %02h status %02h",
             what,
             cpl_q[0].hdr.opcode,
             cpl_q[0].hdr.tag,
             cpl_q[0].hdr.status
             ));
  cpl_q.delete();
endtask

// Arguments that every engine rejects with status range: an IPv4 length of 40,
// or an overlay group index past the build's overlay groups
function automatic logic [39:0] engine_range_arg(input logic [7:0] opcode);
  logic [39:0] arg;
  arg = '0;
  if (opcode[7:4] == 4'h1) begin
    arg[RouteArgVrfLsb+:VrfWidth] = VrfWidth'(1);
    arg[RouteArgLenLsb+:8] = 8'd40;
  end else begin
    arg[11:0] = 12'hFFF;
    arg[16]   = 1'b1;
  end
  return arg;
endfunction

task automatic test_cmd_framing();
  longint             drops;
  tb_cpl              packet;
  logic        [63:0] none   [$];
  logic        [63:0] payload[$];
  logic        [ 7:0] tag;
  logic        [ 7:0] tag2;
  logic        [ 7:0] opcodes[$];
  int unsigned        lengths[$];

  // Beats without a start flag after reset
  cmd_push_beat(tb_header(OpNop, 8'h11, 1'b0, '0), 1'b1, 1'b0);
  cmd_push_beat(tb_header(OpRawWrite, 8'h12, 1'b0, tb_raw_arg(TblNexthopA, 2, 2'd0)), 1'b0, 1'b0);
  cmd_push_beat(64'hFFFF_FFFF_FFFF_FFFF, 1'b1, 1'b0);
  wait_cmd_sent();
  expect_no_completion(100, "beats without a start flag after reset");
  drops = 3;
  wait_cmd_sent();
  wait_clocks(8);
  reg_check(RegDropBeatCount, 32'(drops), "DROP_BEAT_COUNT after three unflagged beats");

  tag = next_tag();
  cmd_push(tb_header(OpNop, tag, 1'b0, '0), none);
  cpl_expect(OpNop, tag, StOk, "no operation after dropped beats", packet);

  // Short: three-beat payload ending after two
  tag = next_tag();
  push_beats(tb_header(OpRawWrite, tag, 1'b0, tb_raw_arg(TblNexthopA, 33, 2'd0)), 3, 2);
  cpl_expect(OpRawWrite, tag, StMalformed, "raw write with two payload beats", packet);
  tag = next_tag();
  push_beats(tb_header(OpRawWrite, tag, 1'b0, tb_raw_arg(TblNexthopA, 33, 2'd0)), 3, 0);
  cpl_expect(OpRawWrite, tag, StMalformed, "raw write with no payload", packet);

  // After a malformed packet, unflagged beats are dropped
  cmd_push_beat(64'h0200_0000_1300_0021, 1'b0, 1'b0);
  cmd_push_beat(64'h1, 1'b1, 1'b0);
  wait_cmd_sent();
  expect_no_completion(100, "unflagged beats after a malformed packet");
  drops += 2;
  raw_check(TblNexthopA, 33, '0, "next hop 33 after malformed writes");

  // Long: the extra beats up to the last flag are dropped
  tag = next_tag();
  push_beats(tb_header(OpNexthopWrite, tag, 1'b0, 40'd40), 1, 3);
  cpl_expect(OpNexthopWrite, tag, StMalformed, "next-hop write with three payload beats", packet);
  drops += 2;
  raw_check(TblNexthopA, 40, '0, "next hop 40 after a long write");
  raw_check(TblNexthopB, 40, '0, "next hop 40 copy B after a long write");
  tag = next_tag();
  push_beats(tb_header(OpNop, tag, 1'b0, '0), 0, 1);
  cpl_expect(OpNop, tag, StMalformed, "no operation with a payload beat", packet);
  drops += 1;
  wait_cmd_sent();
  wait_clocks(8);
  reg_check(RegDropBeatCount, 32'(drops), "DROP_BEAT_COUNT after long packets");

  // A first beat inside an open packet closes it
  tag  = next_tag();
  tag2 = next_tag();
  cmd_push_beat(tb_header(OpRawWrite, tag, 1'b0, tb_raw_arg(TblNexthopA, 34, 2'd0)), 1'b0, 1'b1);
  cmd_push_beat(64'h5, 1'b0, 1'b0);
  cmd_push(tb_header(OpNop, tag2, 1'b0, '0), none);
  cpl_expect(OpRawWrite, tag, StMalformed, "raw write cut by a new header", packet);
  cpl_expect(OpNop, tag2, StOk, "no operation after the cut packet", packet);
  tag  = next_tag();
  tag2 = next_tag();
  cmd_push_beat(tb_header(OpSeedWrite, tag, 1'b0, 40'd3), 1'b0, 1'b1);
  cmd_push(tb_header(OpRawRead, tag2, 1'b0, tb_raw_arg(TblNexthopA, 34, 2'd0)), none);
  cpl_expect(OpSeedWrite, tag, StMalformed, "seed write cut by a new header", packet);
  cpl_expect(OpRawRead, tag2, StOk, "raw read after the cut packet", packet);
  if (packet != null) tb_check(packet.word() == '0, "next hop 34 written by a cut packet");
  raw_check(TblSeed, 3, '0, "seed 3 after a cut seed write");

  // Unknown opcodes
  opcodes = '{8'h05, 8'h0F, 8'h14, 8'h1F, 8'h27, 8'h80, 8'hFF};
  foreach (opcodes[i]) begin
    tag = next_tag();
    cmd_push(tb_header(opcodes[i], tag, 1'b0, 40'($urandom)), none);
    cpl_expect(opcodes[i], tag, StBadOpcode, $sformatf("opcode %02h", opcodes[i]), packet);
  end

  // Update-engine commands: checked for length by the dispatcher, then range by their engine
  opcodes = '{
      OpRouteAdd,
      OpRouteDelete,
      OpRouteModify,
      OpRoutePrune,
      OpGroupCreate,
      OpGroupDelete,
      OpMemberAdd,
      OpMemberRemove,
      OpMemberWeight,
      OpGroupSwap
  };
  lengths = '{3, 2, 3, 2, 1, 0, 1, 1, 1, 1};
  foreach (opcodes[i]) begin
    payload.delete();
    repeat (lengths[i]) payload.push_back({$urandom, $urandom});
    tag = next_tag();
    cmd_push(tb_header(opcodes[i], tag, 1'b0, engine_range_arg(opcodes[i])), payload);
    cpl_expect(opcodes[i], tag, StRange, $sformatf("opcode %02h", opcodes[i]), packet);
    tag = next_tag();
    push_beats(tb_header(opcodes[i], tag, 1'b0, 40'h1_0001), lengths[i], lengths[i] + 1);
    cpl_expect(opcodes[i], tag, StMalformed, $sformatf("opcode %02h one beat long", opcodes[i]),
               packet);
    drops += 1;
    if (lengths[i] > 0) begin
      tag = next_tag();
      push_beats(tb_header(opcodes[i], tag, 1'b0, 40'h1_0001), lengths[i], lengths[i] - 1);
      cpl_expect(opcodes[i], tag, StMalformed, $sformatf("opcode %02h one beat short", opcodes[i]),
                 packet);
    end
  end

  // Group down is executed
  tag = next_tag();
  cmd_push(tb_header(OpGroupDown, tag, 1'b0, 40'h1_0003), none);
  cpl_expect(OpGroupDown, tag, StOk, "group down on underlay 3", packet);
  tag = next_tag();
  cmd_push(tb_header(OpGroupDown, tag, 1'b0, 40'h1_0000 | 40'(UnderlayGroups)), none);
  cpl_expect(OpGroupDown, tag, StRange, "group down past the underlay groups", packet);
  tag = next_tag();
  push_beats(tb_header(OpGroupDown, tag, 1'b0, 40'h0_0003), 0, 1);
  cpl_expect(OpGroupDown, tag, StMalformed, "group down with a payload beat", packet);
  drops += 1;

  // Index ranges
  if (NexthopCount < 65536) begin
    tag = next_tag();
    cmd_push(tb_header(OpNexthopWrite, tag, 1'b0, 40'(NexthopCount)), '{64'h0102_0304});
    cpl_expect(OpNexthopWrite, tag, StRange, "next-hop write past the table", packet);
  end
  if (VrfCount < 1024) begin
    tag = next_tag();
    cmd_push(tb_header(OpSeedWrite, tag, 1'b0, 40'(VrfCount)), '{64'h1});
    cpl_expect(OpSeedWrite, tag, StRange, "seed write past the VRFs", packet);
  end

  // Reserved header bits are ignored
  tag = next_tag();
  cmd_push(tb_header(OpNop, tag, 1'b0, '0) | 64'h0000_7F00_0000_0000, none);
  cpl_expect(OpNop, tag, StOk, "no operation with reserved bits set", packet);

  wait_cmd_sent();
  wait_clocks(8);
  reg_check(RegDropBeatCount, 32'(drops), "DROP_BEAT_COUNT at the end");
  reg_check(RegCmdCount, 32'(tb_cmd_count), "CMD_COUNT");
  reg_check(RegCmdErrCount, 32'(tb_cmd_err_count), "CMD_ERR_COUNT");
  reg_check(RegIntStatus, 32'h2, "INT_STATUS after command errors", 32'h2);
endtask

// Random packets against a framing model of the specification, with lookups at full rate
typedef struct {
  logic [7:0]  opcode;
  logic [7:0]  tag;
  gbl_status_e status;
  bit          is_read;
  int unsigned table_id;
  int unsigned row;
  word_t       word;
} frame_expect_t;

function automatic int unsigned opcode_payload(logic [7:0] opcode);
  case (opcode)
    OpRawWrite, OpRouteAdd, OpRouteModify: return 3;
    OpRouteDelete, OpRoutePrune: return 2;
    OpNexthopWrite, OpSeedWrite, OpGroupCreate, OpMemberAdd, OpMemberRemove, OpMemberWeight, OpGroupSwap:
    return 1;
    default: return 0;
  endcase
endfunction

task automatic test_cmd_random();
  frame_expect_t        expect_q [$];
  frame_expect_t        entry;
  word_t                shadow   [int unsigned];
  word_t                word;
  logic          [63:0] header;
  logic          [39:0] arg;
  logic          [ 7:0] opcode;
  logic          [ 7:0] tag;
  logic          [ 7:0] opcodes  [$];
  int unsigned          need;
  int unsigned          kind;
  int unsigned          table_id;
  int unsigned          row;
  int unsigned          sent;
  bit                   resync;
  longint               drops;
  tb_cpl                packet;
  gbl_nexthop_t         hop;
  logic          [63:0] payload  [$];

  install_basic_routes();
  stream_roots = '{root_id(1'b0, 1), root_id(1'b1, 1)};
  stream_start();
  cmd_gap_pct = 20;
  cpl_ready_pct = 60;
  opcodes = '{
      OpNop,
      OpRawRead,
      OpRawWrite,
      OpNexthopWrite,
      OpSeedWrite,
      OpRouteAdd,
      OpRouteDelete,
      OpGroupCreate,
      OpGroupDelete,
      OpGroupDown,
      OpMemberAdd,
      OpGroupSwap,
      8'h07,
      8'h30,
      8'hC3
  };
  drops = 0;
  resync = 1'b1;

  for (int n = 0; n < 400; n++) begin
    opcode = opcodes[$urandom_range(opcodes.size()-1)];
    need = opcode_payload(opcode);
    tag = next_tag();
    arg = 40'({$urandom, $urandom});
    entry.opcode = opcode;
    entry.tag = tag;
    entry.is_read = 1'b0;
    entry.status = StOk;

    // Arguments, kept to rows this test owns
    table_id = $urandom_range(1) ? TblNexthopA : TblResult;
    row = 100 + $urandom_range(31);
    case (opcode)
      OpNop, OpGroupDown:
      arg = $urandom_range(7) == 0 ? 40'h1_0000 | 40'(UnderlayGroups) : 40'h1_0002;
      OpRawRead, OpRawWrite: begin
        arg = tb_raw_arg(table_id, row, RawParityCompute);
        if ($urandom_range(9) == 0) arg = tb_raw_arg(TblHost0, row, RawParityCompute);
        if ($urandom_range(9) == 0)
          arg = tb_raw_arg(table_id, tb_table_rows(table_id), RawParityCompute);
      end
      OpNexthopWrite: arg = 40'(row);
      OpSeedWrite: arg = 40'($urandom_range(VrfCount - 1));
      default: ;
    endcase
    if (opcode == OpGroupDown && arg[11:0] >= UnderlayGroups) entry.status = StRange;
    if (opcode == OpRawRead || opcode == OpRawWrite) begin
      if (arg[19:0] >= tb_table_rows(arg[36:32])) entry.status = StRange;
    end
    if (opcode inside {OpRouteAdd, OpRouteDelete, OpGroupCreate, OpGroupDelete, OpMemberAdd, OpGroupSwap}) begin
      arg = engine_range_arg(opcode);
      entry.status = StRange;
    end
    if (!(opcode inside {OpNop, OpRawRead, OpRawWrite, OpNexthopWrite, OpSeedWrite, OpRouteAdd,
                         OpRouteDelete, OpGroupCreate, OpGroupDelete, OpGroupDown, OpMemberAdd, OpGroupSwap}))
      entry.status = StBadOpcode;
    header = tb_header(opcode, tag, $urandom_range(7) == 0, arg);

    // Framing: well formed, short, long, cut by the next header, or preceded by stray beats
    kind   = entry.status == StBadOpcode ? 0 : $urandom_range(9);
    if (kind == 6 && !resync) kind = 0;
    if ((kind == 2 || kind == 4) && need == 0) kind = 0;
    if (kind == 6) begin
      repeat ($urandom_range(
          1, 3
      )) begin
        cmd_push_beat({$urandom, $urandom}, $urandom_range(1), 1'b0);
        drops++;
      end
      kind = 0;
    end
    case (kind)
      2: begin
        // Short
        sent = $urandom_range(need - 1);
        cmd_push_beat(header, sent == 0, 1'b1);
        for (int i = 1; i <= int'(sent); i++)
        cmd_push_beat({$urandom, $urandom}, i == int'(sent), 1'b0);
        entry.status = StMalformed;
        resync = 1'b1;
      end
      3: begin
        // Long by one to three beats, all dropped
        sent = need + $urandom_range(1, 3);
        cmd_push_beat(header, 1'b0, 1'b1);
        for (int i = 1; i <= int'(sent); i++)
        cmd_push_beat({$urandom, $urandom}, i == int'(sent), 1'b0);
        drops += sent - need;
        entry.status = StMalformed;
        resync = 1'b1;
      end
      4: begin
        // Cut by the next header, which is a no operation
        sent = $urandom_range(need - 1);
        cmd_push_beat(header, 1'b0, 1'b1);
        for (int i = 1; i <= int'(sent); i++) cmd_push_beat({$urandom, $urandom}, 1'b0, 1'b0);
        entry.status = StMalformed;
        expect_q.push_back(entry);
        entry.opcode = OpNop;
        entry.tag = next_tag();
        entry.status = StOk;
        payload.delete();
        cmd_push(tb_header(OpNop, entry.tag, 1'b0, '0), payload);
        resync = 1'b0;
      end
      default: begin
        word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        if (opcode == OpNexthopWrite) begin
          hop = gbl_nexthop_t'(word[31:0]);
          cmd_push(header, '{64'(hop)});
          shadow[TblNexthopA*65536+row] = tb_nexthop_word(hop);
          shadow[TblNexthopB*65536+row] = tb_nexthop_word(hop);
        end else if (opcode == OpRawWrite) begin
          cmd_push(header, tb_util::word_beats(word));
          if (entry.status == StOk)
            shadow[arg[36:32]*65536+arg[19:0]] = tb_set_parity(word, tb_table_width(arg[36:32]));
        end else begin
          payload = tb_util::word_beats(word);
          while (payload.size() > need) void'(payload.pop_back());
          cmd_push(header, payload);
        end
        if (opcode == OpRawRead && entry.status == StOk) begin
          entry.is_read = 1'b1;
          entry.table_id = arg[36:32];
          entry.row = arg[19:0];
          entry.word = shadow.exists(entry.table_id * 65536 + entry.row) ?
              shadow[entry.table_id*65536+entry.row] : '0;
        end
        resync = 1'b0;
      end
    endcase
    expect_q.push_back(entry);

    // Completions in order; reads see every earlier write to their row
    while (expect_q.size() > 4 || (n == 399 && expect_q.size() > 0)) begin
      entry = expect_q.pop_front();
      cpl_expect(entry.opcode, entry.tag, entry.status, $sformatf(
                 "random command, opcode %02h", entry.opcode), packet);
      if (entry.is_read && packet != null && packet.word() !== entry.word)
        tb_error($sformatf(
                 "random raw read table %0d row %0d: %048h, expected %048h",
                 entry.table_id,
                 entry.row,
                 packet.word(),
                 entry.word
                 ));
    end
  end
  stream_stop();
  cmd_gap_pct   = 0;
  cpl_ready_pct = 100;
  wait_cmd_sent();
  wait_clocks(8);
  reg_check(RegDropBeatCount, 32'(drops), "DROP_BEAT_COUNT after random framing");
  reg_check(RegCmdCount, 32'(tb_cmd_count), "CMD_COUNT after random framing");
  reg_check(RegCmdErrCount, 32'(tb_cmd_err_count), "CMD_ERR_COUNT after random framing");
endtask

// Reset after part of a packet, then the rest of it and a new command
task automatic test_cmd_reset_packet();
  tb_cpl        packet;
  logic  [63:0] none   [$];
  logic  [ 7:0] tag;

  // Raw write cut after its first payload beat; the tail looks like a raw write header
  cmd_push_beat(tb_header(OpRawWrite, 8'h41, 1'b0, tb_raw_arg(TblNexthopA, 7, 2'd0)), 1'b0, 1'b1);
  cmd_push_beat(64'h0000_0000_AAAA_AAAA, 1'b0, 1'b0);
  wait_cmd_sent();
  wait_clocks(2);
  reset_cycle(4, 1'b0);
  wait_init();
  cmd_push_beat(tb_header(OpRawWrite, 8'h42, 1'b0, tb_raw_arg(TblNexthopA, 9, 2'd0)), 1'b0, 1'b0);
  cmd_push_beat(64'h0000_0000_5555_5555, 1'b1, 1'b0);
  tag = next_tag();
  cmd_push(tb_header(OpRawRead, tag, 1'b0, tb_raw_arg(TblNexthopA, 7, 2'd0)), none);
  cpl_expect(OpRawRead, tag, StOk, "raw read after the old tail", packet);
  if (packet != null)
    tb_check(packet.word() == '0, "next hop 7 written by the packet cut by reset");
  raw_check(TblNexthopA, 9, '0, "next hop 9 written by the old tail");
  expect_no_completion(50, "old tail");
  wait_cmd_sent();
  wait_clocks(8);
  reg_check(RegDropBeatCount, 32'd2, "DROP_BEAT_COUNT after the old tail");
  reg_check(RegCmdCount, 32'(tb_cmd_count), "CMD_COUNT after the old tail");

  // Route add cut after its header, with a beat waiting at the port through the reset
  cmd_push_beat(tb_header(OpRouteAdd, 8'h51, 1'b0, 40'h0_0000_0001), 1'b0, 1'b1);
  wait_cmd_sent();
  reset_assert(1'b0);
  cmd_push_beat(tb_header(OpNexthopWrite, 8'h52, 1'b0, 40'd9), 1'b0, 1'b0);
  wait_clocks(4);
  reset_release();
  cmd_push_beat(64'h0000_0000_0102_0304, 1'b0, 1'b0);
  cmd_push_beat(64'h1, 1'b1, 1'b0);
  wait_init();
  wait_cmd_sent();
  expect_no_completion(100, "tail of a route add cut by reset");
  wait_cmd_sent();
  wait_clocks(8);
  reg_check(RegDropBeatCount, 32'd3, "DROP_BEAT_COUNT after the route add tail");
  raw_check(TblNexthopA, 9, '0, "next hop 9 after the route add tail");
  tag = next_tag();
  cmd_push(tb_header(OpNop, tag, 1'b0, '0), none);
  cpl_expect(OpNop, tag, StOk, "no operation after the route add tail", packet);
endtask

// ---------------------------------------------------------------------------
// Raw table access
// ---------------------------------------------------------------------------

task automatic test_raw_tables();
  word_t        written    [int unsigned];
  word_t        word;
  gbl_status_e  status;
  int unsigned  rows;
  int unsigned  row_list   [$];
  int unsigned  key;
  gbl_nexthop_t hop;
  gbl_seed_t    seed_value;

  // First, last and two random rows of every table, all written before any is read
  for (int t = 0; t < TableCount; t++) begin
    if (!tb_table_built(t)) continue;
    rows = tb_table_rows(t);
    row_list = '{0, rows - 1, $urandom_range(rows - 1), $urandom_range(rows - 1)};
    foreach (row_list[i]) begin
      word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      raw_write_ok(t, row_list[i], word);
      written[t*1048576+row_list[i]] = tb_set_parity(word, tb_table_width(t));
    end
  end
  foreach (written[k]) raw_check(k / 1048576, k % 1048576, written[k], "raw write and read back");

  // Rows past the end
  for (int t = 0; t < TableCount; t++) begin
    if (!tb_table_built(t)) continue;
    rows = tb_table_rows(t);
    if (rows < 1048576) begin
      raw_read(t, rows, word, status);
      tb_check(status == StRange, $sformatf(
               "raw read table %0d row %0d: status %02h", t, rows, status));
      raw_write(t, rows, '1, RawParityCompute, status);
      tb_check(status == StRange, $sformatf(
               "raw write table %0d row %0d: status %02h", t, rows, status));
    end
    raw_read(t, 20'hFFFFF, word, status);
    tb_check(status == StRange, $sformatf("raw read table %0d row FFFFF: status %02h", t, status));
    key = t * 1048576 + rows - 1;
    raw_check(t, rows - 1, written[key], "last row after writes past the end");
  end

  // Levels the build does not have
  for (int t = TblNode0 + Levels; t < TblResult; t++) begin
    raw_read(t, 0, word, status);
    tb_check(status == StRange, $sformatf(
             "raw read of missing level table %0d: status %02h", t, status));
  end

  // Next-hop and seed writes fill their tables with parity
  hop = make_hop(45, 20'hABCDE, 9);
  nexthop_write_ok(NexthopCount - 1, hop);
  raw_check(TblNexthopA, NexthopCount - 1, tb_nexthop_word(hop), "next-hop write, copy A");
  raw_check(TblNexthopB, NexthopCount - 1, tb_nexthop_word(hop), "next-hop write, copy B");
  seed_value.symmetric  = 1'b1;
  seed_value.crc16_seed = 16'hBEEF;
  seed_value.crc32_seed = 32'hDEAD_C0DE;
  seed_write(VrfCount - 1, seed_value, status);
  tb_check(status == StOk, $sformatf("seed write: status %02h", status));
  raw_check(TblSeed, VrfCount - 1, tb_seed_word(seed_value), "seed write");
endtask

// ---------------------------------------------------------------------------
// Parity
// ---------------------------------------------------------------------------

task automatic expect_perr(input int unsigned table_id, input int unsigned row, input string what);
  logic [31:0] log_value;
  reg_read(RegPerrLog, log_value);
  tb_check(log_value[31] == 1'b1, $sformatf("%s: PERR_LOG %08h not valid", what, log_value));
  tb_check(log_value[4:0] == 5'(table_id), $sformatf(
           "%s: PERR_LOG table %0d, expected %0d", what, log_value[4:0], table_id));
  reg_check(RegPerrAddr, row, {what, ": PERR_ADDR"});
endtask

task automatic test_raw_parity();
  word_t              word;
  word_t              leaves;
  gbl_leaf_t          low;
  gbl_leaf_t          high;
  gbl_status_e        status;
  logic        [31:0] count;
  logic        [31:0] log_value;
  gbl_seed_t          seed_value;

  // Parity modes as read back
  word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  for (int mode = 0; mode < 3; mode++) begin
    raw_write_ok(TblNexthopA, 100, word, 2'(mode));
    raw_check(TblNexthopA, 100, raw_read_expect(word, TblNexthopA, 2'(mode)), $sformatf(
              "parity mode %0d", mode));
    raw_write_ok(TblResult, 100, ~word, 2'(mode));
    raw_check(TblResult, 100, raw_read_expect(~word, TblResult, 2'(mode)), $sformatf(
              "parity mode %0d", mode));
  end
  word = tb_set_parity(word, tb_table_width(TblNexthopA));
  word[tb_table_width(TblNexthopA)-1] = ~word[tb_table_width(TblNexthopA)-1];
  word[MntDataWidth-1] = 1'b1;
  raw_write_ok(TblNexthopA, 101, word, RawParityVerbatim);
  raw_check(TblNexthopA, 101, word & tb_width_mask(tb_table_width(TblNexthopA)),
            "verbatim bad parity");

  // Two leaves in one row, verbatim and computed
  low = gbl_leaf_t'({$urandom, $urandom, $urandom});
  high = gbl_leaf_t'({$urandom, $urandom, $urandom});
  leaves = tb_leaf_row(low, high);
  raw_write_ok(TblNode0 + 2, 5, leaves, RawParityVerbatim);
  raw_check(TblNode0 + 2, 5, leaves, "leaf row written verbatim");
  raw_write_ok(TblNode0 + 2, 6, leaves, RawParityCompute);
  raw_check(TblNode0 + 2, 6, leaves, "leaf row with computed parity");

  // Raw reads of bad words report nothing
  reg_check(RegPerrCount, 32'h0, "PERR_COUNT after raw reads of bad words");
  reg_check(RegPerrLog, 32'h0, "PERR_LOG after raw reads of bad words");
  reg_check(RegIntStatus, 32'h0, "INT_STATUS after raw reads of bad words", 32'h7);

  // Bad next hop
  set_nexthop(20, make_hop(4, 20'h00020, 1));
  install_default_route(1'b0, 1, tb_fwd(FwdNexthop, 20), 20);
  expect_forward(1'b0, 1, 20);
  send_keys(1'b0, 1, 4);
  wait_results();
  raw_write_ok(TblNexthopA, 20, tb_nexthop_word(nh_shadow[20]), RawParityFlip);
  raw_write_ok(TblNexthopB, 20, tb_nexthop_word(nh_shadow[20]), RawParityFlip);
  expect_stop(1'b0, 1, RsnParity, 1'b0);
  send_keys(1'b0, 1, 5);
  wait_results();
  reg_read(RegPerrCount, count);
  tb_check(count >= 5 && count <= 10, $sformatf(
           "PERR_COUNT %0d after 5 lookups of a bad next hop", count));
  reg_read(RegPerrLog, log_value);
  tb_check(log_value[31] && (log_value[4:0] == TblNexthopA || log_value[4:0] == TblNexthopB),
           $sformatf("PERR_LOG %08h after a bad next hop", log_value));
  reg_check(RegPerrAddr, 32'd20, "PERR_ADDR after a bad next hop");
  reg_check(RegIntStatus, 32'h5, "INT_STATUS after a bad next hop", 32'h7);
  reg_check(RegReasonCount + 12'(4 * RsnParity), 32'd5, "REASON_COUNT[3]");

  // Bad result word; the log restarts after a clear
  reg_write(RegCtrl, 32'h8000_0000);
  install_default_route(1'b1, 2, tb_fwd(FwdNexthop, 20), 60);
  raw_write_ok(TblResult, 60, tb_result_word(tb_fwd(FwdNexthop, 20), '0), RawParityFlip);
  expect_stop(1'b1, 2, RsnParity, 1'b0);
  send_keys(1'b1, 2, 3);
  wait_results();
  reg_check(RegPerrCount, 32'd3, "PERR_COUNT after 3 lookups of a bad result word");
  expect_perr(TblResult, 60, "bad result word");

  // Bad root node; the first error stays logged
  install_default_route(1'b0, 3, tb_fwd(FwdNexthop, 20), 61);
  raw_write_ok(TblNode0, tb_root_row(1'b0, 3), default_node_word(1'b0, 61), RawParityFlip);
  expect_stop(1'b0, 3, RsnParity, 1'b0);
  send_keys(1'b0, 3, 2);
  wait_results();
  reg_check(RegPerrCount, 32'd5, "PERR_COUNT after 2 lookups of a bad node");
  expect_perr(TblResult, 60, "first error kept");

  // Bad seed ahead of a good route
  reg_write(RegCtrl, 32'h8000_0000);
  set_nexthop(21, make_hop(5, 20'h00021, 2));
  install_default_route(1'b0, 4, tb_fwd(FwdNexthop, 21), 62);
  seed_value = '0;
  seed_value.crc32_seed = 32'h1234_5678;
  raw_write_ok(TblSeed, 4, tb_seed_word(seed_value), RawParityFlip);
  expect_stop(1'b0, 4, RsnParity, 1'b0);
  send_keys(1'b0, 4, 2);
  wait_results();
  reg_check(RegPerrCount, 32'd2, "PERR_COUNT after 2 lookups with a bad seed");
  expect_perr(TblSeed, 4, "bad seed");

  // Repairs
  set_nexthop(20, nh_shadow[20]);
  expect_forward(1'b0, 1, 20);
  raw_write_ok(TblSeed, 4, tb_seed_word(seed_value));
  expect_forward(1'b0, 4, 21);
  send_keys(1'b0, 1, 3);
  send_keys(1'b0, 4, 3);
  wait_results();
endtask

// Scrubber finds a bad word that no lookup reads
task automatic test_scrub_parity();
  logic   [31:0] count;
  longint        start;
  longint        total;

  total = 0;
  for (int t = 0; t < TableCount; t++) if (tb_table_built(t)) total += tb_table_rows(t);
  raw_write_ok(TblUndBucket, 300, tb_bucket_word('0), RawParityFlip);
  reg_check(RegPerrCount, 32'h0, "PERR_COUNT with the scrubber stopped");
  reg_write(RegScrubInterval, 32'd1);
  start = cycle;
  count = 0;
  while (count == 0 && cycle - start < 2 * total + 10000) begin
    wait_clocks(1000);
    reg_read(RegPerrCount, count);
  end
  tb_info(
      $sformatf(
      "scrubber found the bad word after %0d clocks (%0d words in all tables)", cycle - start, total
      ));
  tb_check(count != 0, "scrubber found no parity error");
  expect_perr(TblUndBucket, 300, "scrubbed bad bucket");
  reg_check(RegIntStatus, 32'h4, "INT_STATUS after a scrubber error", 32'h7);
  reg_write(RegScrubInterval, 32'd0);
endtask

// ---------------------------------------------------------------------------
// Drain marks
// ---------------------------------------------------------------------------

// Rewrites one next hop under full load; a key accepted after a completion sees that value or a later one
task automatic test_drain_nexthop();
  gbl_nexthop_t        values     [$];
  longint              done_cycle [$];
  int unsigned         first_seq;
  int                  index;
  int                  guaranteed;
  int                  mixed;
  tb_cpl               packet;
  logic         [63:0] payload    [$];
  int unsigned         rounds;

  rounds = 12;
  for (int i = 0; i <= rounds; i++) values.push_back(make_hop(1 + i, 20'h30000 + i, i % 16));
  set_nexthop(30, values[0]);
  install_default_route(1'b0, 1, tb_fwd(FwdNexthop, 30), 30);
  install_default_route(1'b1, 1, tb_fwd(FwdNexthop, 30), 31);
  route_template.delete(root_id(1'b0, 1));
  route_template.delete(root_id(1'b1, 1));
  first_seq = lookup_seq;
  stream_roots = '{root_id(1'b0, 1), root_id(1'b1, 1)};
  stream_start();
  wait_clocks(100);

  // Odd rounds use the next-hop write, even rounds raw writes of copy A then copy B
  for (int i = 1; i <= int'(rounds); i++) begin
    wait_clocks($urandom_range(20, 120));
    if (i % 2 == 1) begin
      payload = '{64'(values[i])};
      cmd_run(OpNexthopWrite, 40'd30, payload, 1'b0, packet);
    end else begin
      raw_write_ok(TblNexthopA, 30, tb_nexthop_word(values[i]));
      raw_payload(tb_nexthop_word(values[i]), payload);
      cmd_run(OpRawWrite, tb_raw_arg(TblNexthopB, 30, RawParityCompute), payload, 1'b0, packet);
    end
    tb_check(cpl_status(packet) == StOk, $sformatf("rewrite %0d of next hop 30", i));
    done_cycle.push_back(packet == null ? cycle : packet.cycle);
  end
  wait_clocks(200);
  stream_stop();

  mixed = 0;
  foreach (res_log[n]) begin
    if (res_log[n].seq < first_seq) continue;
    index = -1;
    foreach (values[v]) if (res_log[n].result.hop == values[v]) index = v;
    guaranteed = 0;
    foreach (done_cycle[c]) if (done_cycle[c] < res_log[n].accept_cycle) guaranteed = c + 1;
    if (res_log[n].result.action != ActForward || res_log[n].result.nexthop != 16'd30 || index < 0) begin
      tb_error($sformatf(
               "key accepted at %0d: %s is no value next hop 30 ever had",
               res_log[n].accept_cycle,
               tb_result_str(
                   res_log[n].result
               )
               ));
    end else if (index < guaranteed) begin
      tb_error($sformatf(
               "key accepted at %0d, after rewrite %0d completed at %0d, saw value %0d",
               res_log[n].accept_cycle,
               guaranteed,
               done_cycle[guaranteed-1],
               index
               ));
    end else if (index > guaranteed) begin
      mixed++;
    end
  end
  tb_info($sformatf("%0d results saw a rewrite before its completion", mixed));
endtask

// A route moves from next hop a to b, and a fenced write then reuses a; no result may pair a with its new value
task automatic test_drain_raw();
  int unsigned         epoch_nh   [$];
  gbl_nexthop_t        epoch_hop  [$];
  longint              epoch_start[$];
  int unsigned         first_seq;
  int unsigned         current;
  int unsigned         other;
  int                  epoch;
  int                  early;
  bit                  ok;
  tb_cpl               packet;
  logic         [63:0] payload    [$];
  logic         [ 7:0] tag;
  logic         [ 7:0] tag2;
  gbl_nexthop_t        fresh;

  set_nexthop(40, make_hop(40, 20'h40000, 1));
  set_nexthop(41, make_hop(41, 20'h41000, 2));
  install_default_route(1'b0, 1, tb_fwd(FwdNexthop, 40), 40);
  route_template.delete(root_id(1'b0, 1));
  epoch_nh.push_back(40);
  epoch_hop.push_back(nh_shadow[40]);
  epoch_start.push_back(-1);
  current = 40;
  other = 41;
  first_seq = lookup_seq;
  stream_roots = '{root_id(1'b0, 1)};
  stream_start();
  wait_clocks(100);

  for (int r = 0; r < 16; r++) begin
    wait_clocks($urandom_range(10, 80));
    fresh = make_hop(r + 2, 20'h50000 + r, r % 16);

    // Move the route, then rewrite the next hop it left, fenced or after the completion
    raw_payload(tb_result_word(tb_fwd(FwdNexthop, other), '0), payload);
    tag = next_tag();
    cmd_push(tb_header(OpRawWrite, tag, 1'b0, tb_raw_arg(TblResult, 40, RawParityCompute)),
             payload);
    if (r % 2 == 0) begin
      tag2 = next_tag();
      cmd_push(tb_header(OpNexthopWrite, tag2, 1'b1, 40'(current)), '{64'(fresh)});
      cpl_expect(OpRawWrite, tag, StOk, "route move", packet);
      epoch_start.push_back(packet == null ? cycle : packet.cycle);
      cpl_expect(OpNexthopWrite, tag2, StOk, "fenced next-hop reuse", packet);
    end else begin
      cpl_expect(OpRawWrite, tag, StOk, "route move", packet);
      epoch_start.push_back(packet == null ? cycle : packet.cycle);
      nexthop_write_ok(current, fresh);
    end
    epoch_nh.push_back(other);
    epoch_hop.push_back(nh_shadow[other]);
    nh_shadow[current] = fresh;
    other = current;
    current = epoch_nh[$];
  end
  wait_clocks(200);
  stream_stop();

  // A key accepted in epoch e sees epoch e or e + 1
  early = 0;
  foreach (res_log[n]) begin
    if (res_log[n].seq < first_seq) continue;
    epoch = 0;
    foreach (epoch_start[e]) if (epoch_start[e] < res_log[n].accept_cycle) epoch = e;
    ok = 1'b0;
    for (int e = epoch; e <= epoch + 1 && e < epoch_nh.size(); e++) begin
      if (res_log[n].result.action == ActForward && res_log[n].result.nexthop == 16'(epoch_nh[e]) &&
          res_log[n].result.hop == epoch_hop[e]) begin
        ok = 1'b1;
        if (e > epoch) early++;
      end
    end
    if (!ok)
      tb_error($sformatf(
               "key accepted at %0d in epoch %0d (route to next hop %0d): %s",
               res_log[n].accept_cycle,
               epoch,
               epoch_nh[epoch],
               tb_result_str(
                   res_log[n].result
               )
               ));
  end
  tb_info($sformatf("%0d results saw a route move before its completion", early));
  tb_check(early > 0, "no lookup was in flight across a route move");
endtask

// Raw reads and writes complete within a bound while keys stream at 15 in 16
task automatic test_raw_progress();
  longint             read_bound;
  longint             write_bound;
  longint             read_worst;
  longint             write_worst;
  longint             latency;
  int unsigned        table_id;
  int unsigned        row;
  word_t              word;
  tb_cpl              packet;
  logic        [63:0] payload     [$];
  real                rate;

  // One free slot in 16 on the table, a few clocks of dispatch, and a drain of 54 for a write
  read_bound  = 64;
  write_bound = 64 + 56;
  read_worst  = 0;
  write_worst = 0;
  set_nexthop(5, make_hop(3, 20'h12345, 2));
  install_default_route(1'b0, 1, tb_fwd(FwdNexthop, 5), 1);
  install_default_route(1'b1, 1, tb_fwd(FwdNexthop, 5), 2);
  expect_forward(1'b0, 1, 5);
  expect_forward(1'b1, 1, 5);
  stream_roots = '{root_id(1'b0, 1), root_id(1'b1, 1)};
  stream_start();
  wait_clocks(100);

  fork
    measure_rate("with raw access", 3200, rate);
    begin
      for (int i = 0; i < 60; i++) begin
        do table_id = $urandom_range(TblNexthopB); while (!tb_table_built(table_id));
        row = $urandom_range(tb_table_rows(table_id) - 1);
        if (table_id == TblNode0 && (row == tb_root_row(1'b0, 1) || row == tb_root_row(1'b1, 1)))
          continue;
        if (table_id == TblResult && row <= 2) continue;
        if ((table_id == TblNexthopA || table_id == TblNexthopB) && row == 5) continue;
        cmd_last_cycle_q.delete();
        if (i % 3 == 2) begin
          word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
          raw_payload(word, payload);
          cmd_run(OpRawWrite, tb_raw_arg(table_id, row, RawParityCompute), payload, 1'b0, packet);
        end else begin
          payload.delete();
          cmd_run(OpRawRead, tb_raw_arg(table_id, row, 2'd0), payload, 1'b0, packet);
        end
        if (packet == null || cmd_last_cycle_q.size() == 0) continue;
        tb_check(packet.hdr.status == StOk, $sformatf(
                 "raw access table %0d row %0d: status %02h", table_id, row, packet.hdr.status));
        latency = packet.cycle - cmd_last_cycle_q[0];
        if (i % 3 == 2) begin
          if (latency > write_worst) write_worst = latency;
          if (latency > write_bound)
            tb_error(
                $sformatf(
                "raw write table %0d took %0d clocks, bound %0d", table_id, latency, write_bound));
        end else begin
          if (latency > read_worst) read_worst = latency;
          if (latency > read_bound)
            tb_error($sformatf(
                     "raw read table %0d took %0d clocks, bound %0d", table_id, latency, read_bound
                     ));
        end
      end
    end
  join
  stream_stop();
  $display(
      "PROGRESS raw read worst %0d clocks (bound %0d), raw write worst %0d clocks (bound %0d) under full load",
      read_worst, read_bound, write_worst, write_bound);
  tb_check(rate >= TargetRate - 0.001, $sformatf(
           "rate %0.4f with raw access, target %0.4f", rate, TargetRate));
endtask

// ---------------------------------------------------------------------------
// Reset
// ---------------------------------------------------------------------------

task automatic install_basic_routes();
  set_nexthop(5, make_hop(3, 20'h12345, 2));
  install_default_route(1'b0, 1, tb_fwd(FwdNexthop, 5), 1);
  install_default_route(1'b1, 1, tb_fwd(FwdNexthop, 5), 2);
  expect_forward(1'b0, 1, 5);
  expect_forward(1'b1, 1, 5);
  expect_miss(1'b0, 2);
endtask

task automatic test_reset_traffic();
  tb_cpl         packet;
  logic   [63:0] none   [$];
  longint        base;
  longint        start;

  for (int round = 0; round < 3; round++) begin
    install_basic_routes();
    stream_roots  = '{root_id(1'b0, 1), root_id(1'b1, 1), root_id(1'b0, 2)};
    res_ready_pct = 30 + 30 * round;
    key_gap_pct   = 10;
    cpl_ready_pct = 20;
    stream_start();
    wait_clocks($urandom_range(150, 400));

    // Reset while a raw read completion is part way out
    for (int i = 0; i < 6; i++)
    cmd_push(tb_header(OpRawRead, next_tag(), 1'b0, tb_raw_arg(TblNexthopA, 5, 2'd0)), none);
    start = cycle;
    while ((cpl_open == null || cpl_open.data_q.size() == 0) && cycle - start < 2000)
    @(posedge clk_i);
    cpl_hold = 1'b1;
    tb_check(cpl_open != null, "no completion packet was open before the reset");
    stream_on = 1'b0;
    tb_info($sformatf(
            "reset with %0d lookups in flight, completion packet open: %0d",
            flight_q.size(),
            cpl_open != null
            ));
    reset_cycle($urandom_range(1, 8));
    cpl_hold = 1'b0;
    cpl_q.delete();
    res_ready_pct = 100;
    cpl_ready_pct = 100;
    key_gap_pct   = 0;

    // Nothing from before the reset may come out
    wait_init();
    expect_no_completion(50, "after reset in mid-traffic");
    check_counters("after reset in mid-traffic", 0, 0);
    raw_check(TblNexthopA, 5, '0, "next hop after reset");
    base = keys_accepted;
    install_basic_routes();
    send_keys(1'b0, 1, 20);
    send_keys(1'b1, 1, 20);
    send_keys(1'b0, 2, 20);
    wait_results();
    check_counters("after recovery", keys_accepted - base, 0);
  end
  tb_info($sformatf("%0d completion packets were cut by reset", cpl_cut_count));
  tb_check(cpl_cut_count == 3, "a reset did not cut a completion packet");
endtask

// Every port is used in the first clock after reset ends
task automatic first_cycle_round(input string label);
  tb_lookup        item;
  logic     [31:0] value;
  logic     [ 1:0] resp;
  logic     [ 7:0] tag;
  longint          first_ready;
  longint          last_zero_ar;
  tb_cpl           packet;
  logic     [63:0] none         [$];

  ctrl_shadow = '0;
  expect_miss(1'b0, 0);
  item = send_key(1'b0, 0);
  tag  = next_tag();
  cmd_push(tb_header(OpNop, tag, 1'b0, '0), none);
  reset_release();
  last_zero_ar = -1;
  fork
    begin
      axil_read(RegId, value, resp, 0);
      tb_check(resp == AxiRespOkay && value == IdValue, $sformatf(
               "%s: first read of ID gave %08h resp %0d", label, value, resp));
    end
    begin
      axil_write(RegScrubInterval, 32'd0, 4'hF, resp, 0, 0, 0);
      tb_check(resp == AxiRespOkay, $sformatf("%s: first write answered %0d", label, resp));
    end
  join
  tb_check(axil_ar_first_cycle >= 0 && axil_ar_first_cycle - reset_release_cycle + 1 <= 3,
           $sformatf(
           "%s: first read address taken at clock %0d after reset rose, the block leaves reset after 2",
           label,
           axil_ar_first_cycle - reset_release_cycle + 1
           ));
  tb_check(axil_aw_first_cycle >= 0 && axil_aw_first_cycle - reset_release_cycle + 1 <= 3,
           $sformatf(
           "%s: first write address taken at clock %0d after reset rose",
           label,
           axil_aw_first_cycle - reset_release_cycle + 1
           ));

  // Key and command ports stay closed while STATUS reads 0
  value = '0;
  while (!value[0] && cycle - reset_release_cycle < init_bound()) begin
    axil_read(RegStatus, value, resp, 0);
    if (!value[0]) last_zero_ar = axil_last_ar_cycle;
  end
  wait_clocks(64);
  first_ready = init_done_cycle;
  tb_check(
      first_ready >= 0 && first_ready > last_zero_ar, $sformatf(
      "%s: key_ready_o rose at %0d, STATUS still read 0 at %0d", label, first_ready, last_zero_ar));
  tb_check(cmd_ready_first_cycle >= 0 && cmd_ready_first_cycle > last_zero_ar, $sformatf(
           "%s: cmd_tready_o rose at %0d, STATUS still read 0 at %0d",
           label,
           cmd_ready_first_cycle,
           last_zero_ar
           ));
  tb_check(item.accept_cycle == first_ready, $sformatf(
           "%s: waiting key accepted at %0d, key_ready_o first high at %0d",
           label,
           item.accept_cycle,
           first_ready
           ));
  tb_check(cmd_last_cycle_q.size() > 0 && cmd_last_cycle_q[$] == cmd_ready_first_cycle, $sformatf(
           "%s: waiting command beat not taken in the first ready clock", label));
  cpl_expect(OpNop, tag, StOk, {label, ": waiting command"}, packet);
  wait_results();
  tb_info($sformatf(
          "%s: key and command ports opened %0d and %0d clocks after reset rose",
          label,
          first_ready - reset_release_cycle,
          cmd_ready_first_cycle - reset_release_cycle
          ));
endtask

task automatic test_reset_first_cycle();
  first_cycle_round("power-on reset");

  // Second reset in the middle of traffic
  install_basic_routes();
  stream_roots = '{root_id(1'b0, 1), root_id(1'b1, 1)};
  stream_start();
  wait_clocks(300);
  stream_on = 1'b0;
  reset_assert();
  cmd_last_cycle_q.delete();
  wait_clocks(3);
  first_cycle_round("second reset");
endtask

// Initialization has every table to itself. The scrubber at its fastest rate
// and raw writes presented in the first clock after reset, to the last row
// that initialization writes in an early-choice table and in one chosen in
// the access clock, must neither log a parity error nor lose the write.
task automatic test_init_alone();
  int unsigned     tables     [2];
  int unsigned     rows       [2];
  word_t           words      [2];
  logic     [ 7:0] tags       [2];
  logic     [63:0] payload    [$];
  logic     [31:0] value;
  logic     [ 1:0] resp;
  tb_cpl           packet;
  longint          irq_cycle;
  longint          init_clocks_seen;

  tables = '{TblNexthopA, TblResult};
  reset_assert();
  wait_clocks(3);
  ctrl_shadow = '0;
  foreach (tables[i]) begin
    rows[i]  = tb_table_rows(tables[i]) - 1;
    words[i] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    tags[i]  = next_tag();
    payload.delete();
    raw_payload(words[i], payload);
    cmd_push(tb_header(OpRawWrite, tags[i], 1'b0, tb_raw_arg(tables[i], rows[i], RawParityCompute)),
             payload);
  end
  reset_release();
  irq_cycle = -1;
  fork
    begin
      axil_write(RegScrubInterval, 32'd1, 4'hF, resp, 0, 0, 0);
      tb_check(resp == AxiRespOkay, "init alone: scrub interval write refused");
      axil_write(RegIntEnable, 32'h7, 4'hF, resp, 0, 0, 0);
      tb_check(resp == AxiRespOkay, "init alone: interrupt enable write refused");
    end
    begin
      while (init_done_cycle < 0 && cycle - reset_release_cycle < init_bound()) begin
        @(posedge clk_i);
        if (irq_o === 1'b1 && irq_cycle < 0) irq_cycle = cycle;
      end
    end
  join
  tb_check(init_done_cycle >= 0, "init alone: initialization did not finish");
  tb_check(irq_cycle < 0, $sformatf(
           "init alone: irq_o rose %0d clocks after reset, during initialization",
           irq_cycle - reset_release_cycle));
  init_clocks_seen = init_done_cycle - reset_release_cycle;
  tb_info($sformatf("init alone: initialization took %0d clocks", init_clocks_seen));
  // 2,048 rows at one a clock, then the allocator's free-list build, which
  // writes node banks that choose a clock early every other clock, within
  // the specification's 2,304
  tb_check(init_clocks_seen <= 2304, $sformatf(
           "init alone: initialization took %0d clocks, more than one row per clock allows",
           init_clocks_seen));

  // The writes wait for the command port, which opens after initialization
  foreach (tables[i]) begin
    cpl_expect(OpRawWrite, tags[i], StOk, $sformatf("init alone: raw write to table %0d",
                                                     tables[i]), packet);
    tb_check(cmd_ready_first_cycle >= init_done_cycle, $sformatf(
             "init alone: command port opened at %0d, before initialization ended at %0d",
             cmd_ready_first_cycle, init_done_cycle));
  end
  wait_clocks(4000);
  foreach (tables[i]) begin
    raw_check(tables[i], rows[i], tb_set_parity(words[i], tb_table_width(tables[i])), $sformatf(
              "init alone: row %0d of table %0d after initialization", rows[i], tables[i]));
  end
  reg_read(RegPerrLog, value);
  tb_check(value[31] == 1'b0, $sformatf("init alone: PERR_LOG %08h after initialization", value));
  reg_read(RegPerrCount, value);
  tb_check(value == 0, $sformatf("init alone: PERR_COUNT %0d after initialization", value));
  reg_read(RegIntStatus, value);
  tb_check(value[2] == 1'b0, $sformatf("init alone: INT_STATUS %08h", value));
  tb_check(irq_o === 1'b0, "init alone: irq_o high after initialization");
  reg_write(RegScrubInterval, 32'd0);
endtask

// ---------------------------------------------------------------------------
// Completion flow control and fences
// ---------------------------------------------------------------------------

task automatic test_cpl_backpressure();
  word_t         words       [$];
  logic   [ 7:0] tags        [$];
  logic   [ 7:0] opcodes     [$];
  tb_cpl         packet;
  logic   [63:0] payload     [$];
  logic   [63:0] none        [$];
  longint        stall_start;
  bit            stalled;

  for (int i = 0; i < 8; i++) begin
    words.push_back({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    raw_write_ok(TblResult, 200 + i, words[i]);
  end

  // Completions held while commands keep coming
  cpl_hold = 1'b1;
  for (int i = 0; i < 16; i++) begin
    tags.push_back(next_tag());
    case (i % 4)
      0, 1: begin
        opcodes.push_back(OpRawRead);
        cmd_push(tb_header(OpRawRead, tags[i], 1'b0, tb_raw_arg(TblResult, 200 + i / 2, 2'd0)),
                 none);
      end
      2: begin
        opcodes.push_back(OpRawWrite);
        raw_payload(~words[i/2], payload);
        cmd_push(tb_header(OpRawWrite, tags[i], 1'b0, tb_raw_arg(TblResult, 300 + i, 2'd0)),
                 payload);
      end
      default: begin
        opcodes.push_back(8'h7E);
        cmd_push(tb_header(8'h7E, tags[i], 1'b0, '0), none);
      end
    endcase
  end
  stall_start = cycle;
  wait_clocks(600);
  stalled = cmd_q.size() != 0;
  tb_check(cpl_q.size() == 0 && cpl_open == null, "completion taken while held");
  tb_info(
      $sformatf(
      "with completions held, %0d command beats were still waiting after 600 clocks", cmd_q.size()
      ));

  cpl_hold = 1'b0;
  cpl_ready_pct = 25;
  for (int i = 0; i < 16; i++) begin
    cpl_expect(opcodes[i], tags[i], opcodes[i] == 8'h7E ? StBadOpcode : StOk, $sformatf(
               "held command %0d", i), packet);
    if (packet != null && opcodes[i] == OpRawRead)
      tb_check(packet.word() == tb_set_parity(words[i/2], tb_table_width(TblResult)), $sformatf(
               "held raw read %0d returned %048h", i, packet.word()));
  end
  cpl_ready_pct = 100;
  for (int i = 0; i < 16; i++)
    if (i % 4 == 2)
      raw_check(TblResult, 300 + i, tb_set_parity(~words[i/2], tb_table_width(TblResult)),
                "write made while completions were held");
endtask

task automatic test_fence();
  word_t        word;
  tb_cpl        packet;
  logic  [63:0] payload[$];
  logic  [63:0] none   [$];
  logic  [ 7:0] tags   [$];

  // Barrier alone
  cmd_run(OpNop, '0, none, 1'b1, packet);
  tb_check(cpl_status(packet) == StOk, "fenced no operation");

  // Fenced read after a write to the same word, with completions held and then slow
  for (int round = 0; round < 4; round++) begin
    word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    tags.delete();
    cpl_hold = round % 2 == 0;
    raw_payload(word, payload);
    tags.push_back(next_tag());
    cmd_push(tb_header(OpRawWrite, tags[0], 1'b0, tb_raw_arg(TblNexthopA, 50 + round, 2'd0)),
             payload);
    tags.push_back(next_tag());
    cmd_push(tb_header(OpRawRead, tags[1], 1'b1, tb_raw_arg(TblNexthopA, 50 + round, 2'd0)), none);
    tags.push_back(next_tag());
    cmd_push(tb_header(OpNop, tags[2], 1'b1, '0), none);
    tags.push_back(next_tag());
    cmd_push(tb_header(OpRawRead, tags[3], 1'b0, tb_raw_arg(TblNexthopA, 50 + round, 2'd0)), none);
    wait_clocks(300);
    cpl_hold = 1'b0;
    cpl_ready_pct = 30;
    cpl_expect(OpRawWrite, tags[0], StOk, "write before a fence", packet);
    cpl_expect(OpRawRead, tags[1], StOk, "fenced read", packet);
    if (packet != null)
      tb_check(packet.word() == tb_set_parity(word, tb_table_width(TblNexthopA)),
               "fenced read missed the write");
    cpl_expect(OpNop, tags[2], StOk, "fenced barrier", packet);
    cpl_expect(OpRawRead, tags[3], StOk, "read after a barrier", packet);
    if (packet != null)
      tb_check(packet.word() == tb_set_parity(word, tb_table_width(TblNexthopA)),
               "read after a barrier");
    cpl_ready_pct = 100;
  end
endtask

// ---------------------------------------------------------------------------
// Rate and latency, and random flow control
// ---------------------------------------------------------------------------

task automatic test_rate();
  real          rate;
  tb_cpl        packet;
  logic  [63:0] payload[$];

  install_basic_routes();
  res_ready_pct = 100;
  key_gap_pct   = 0;

  stream_roots  = '{root_id(1'b0, 1)};
  stream_start();
  wait_clocks(200);
  measure_rate("IPv4", 1600, rate);
  tb_check(rate >= TargetRate - 0.001, $sformatf("IPv4 rate %0.4f, target %0.4f", rate, TargetRate
           ));
  stream_stop();

  stream_roots = '{root_id(1'b1, 1)};
  stream_start();
  wait_clocks(200);
  measure_rate("IPv6", 1600, rate);
  tb_check(rate >= TargetRate - 0.001, $sformatf("IPv6 rate %0.4f, target %0.4f", rate, TargetRate
           ));
  stream_stop();

  // Mixed families with table writes running
  stream_roots = '{root_id(1'b0, 1), root_id(1'b1, 1), root_id(1'b0, 2)};
  stream_start();
  wait_clocks(200);
  fork
    measure_rate("mixed with updates", 3200, rate);
    begin
      for (int i = 0; i < 30; i++) begin
        raw_payload({$urandom, $urandom, $urandom}, payload);
        cmd_run(OpRawWrite, tb_raw_arg(TblUndBucket, 1000 + i, 2'd0), payload, 1'b0, packet);
        tb_check(cpl_status(packet) == StOk, "bucket write during the rate window");
      end
    end
  join
  tb_check(rate >= TargetRate - 0.001, $sformatf("mixed rate %0.4f, target %0.4f", rate, TargetRate
           ));
  stream_stop();
  for (int f = 0; f < 2; f++) begin
    tb_check(lat_count[f] > 0, $sformatf("no latency sample for family %0d", f));
    tb_check(lat_max[f] <= TargetLatencyMax, $sformatf(
             "family %0d latency %0d above %0d", f, lat_max[f], TargetLatencyMax));
  end
endtask

task automatic test_backpressure();
  bit    flow_done;
  word_t word;
  int    writes;

  install_basic_routes();
  stream_roots = '{root_id(1'b0, 1), root_id(1'b1, 1), root_id(1'b0, 2)};
  stream_start();
  flow_done = 1'b0;
  writes = 0;
  fork
    begin
      for (int phase = 0; phase < 40; phase++) begin
        res_ready_pct = $urandom_range(0, 100);
        key_gap_pct = $urandom_range(0, 60);
        res_hold = phase % 10 == 9;
        wait_clocks($urandom_range(100, 600));
      end
      res_hold  = 1'b0;
      flow_done = 1'b1;
    end

    // Table writes wait for their drain marks while the output stalls
    while (!flow_done) begin
      word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      raw_write_ok(TblUndBucket, 2000 + writes % 64, word);
      raw_check(TblUndBucket, 2000 + writes % 64, tb_set_parity(word, tb_table_width(TblUndBucket)),
                "bucket written under output backpressure");
      writes++;
    end
  join
  tb_info($sformatf("%0d table writes completed under output backpressure", writes));
  res_ready_pct = 100;
  stream_stop();
  check_counters("after random flow control", keys_accepted, 0);
endtask

// ---------------------------------------------------------------------------
// Test list
// ---------------------------------------------------------------------------

function automatic bit proto_test_owns_reset(string name);
  return name == "reg_reset" || name == "reset_first_cycle";
endfunction

`GBL_TB_TEST(reg_reset)
`GBL_TB_TEST(reg_access)
`GBL_TB_TEST(int_status)
`GBL_TB_TEST(lookup_reasons)
`GBL_TB_TEST(counters)
`GBL_TB_TEST(cmd_framing)
`GBL_TB_TEST(cmd_reset_packet)
`GBL_TB_TEST(cmd_random)
`GBL_TB_TEST(raw_tables)
`GBL_TB_TEST(raw_parity)
`GBL_TB_TEST(scrub_parity)
`GBL_TB_TEST(drain_nexthop)
`GBL_TB_TEST(drain_raw)
`GBL_TB_TEST(raw_progress)
`GBL_TB_TEST(reset_traffic)
`GBL_TB_TEST(reset_first_cycle)
`GBL_TB_TEST(init_alone)
`GBL_TB_TEST(cpl_backpressure)
`GBL_TB_TEST(fence)
`GBL_TB_TEST(rate)
`GBL_TB_TEST(backpressure)
