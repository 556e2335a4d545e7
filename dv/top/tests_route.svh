// Top-level route tests, included in tb_top

localparam logic [11:0] RtRegRouteLeak = 12'h0B4;
localparam logic [11:0] RtRegPoolAlloc = 12'h100;
localparam logic [11:0] RtRegPoolFree = 12'h104;
localparam logic [11:0] RtRegPoolLeak = 12'h108;
localparam int unsigned RtUpdateClocksMax = 666;
localparam real RtUpdateTarget = 500.0;

typedef struct {
  int unsigned vrf;
  bit          family;
  int unsigned len;
  bit [127:0]  addr;
} rt_prefix_t;

typedef struct {
  bit          family;
  int unsigned len;
  bit [127:0]  addr;
} rt_prune_t;

typedef struct {
  bit          found;
  bit          leaf;
  int unsigned table_id;
  int unsigned row;
  int unsigned half;
  word_t       word;
} rt_loc_t;

// Prefixes keys are drawn from, routes present in the model, cluster anchors
rt_prefix_t rt_pool[$];
rt_prefix_t rt_live[$];
bit [127:0] rt_anchor[int][$];
bit rt_stream_on;
int unsigned rt_stream_depth;
int unsigned rt_key_id;
// Units the allocator can hand out: it never hands out the last unit of a pool,
// so POOL_FREE starts one below the pool's size
longint rt_pool_units[PoolCount];
// Prefix of each command since rt_setup, by command number. While rt_track_on
// is set, half of the stream's keys fall in a prefix whose command is in flight.
rt_prefix_t rt_track_q[$];
bit rt_track_on;

initial begin
  rt_stream_on = 1'b0;
  rt_stream_depth = 8;
  rt_key_id = 0;
  rt_track_on = 1'b0;
end

// ---------------------------------------------------------------------------
// Set-up and key stream
// ---------------------------------------------------------------------------

// Next hops 1 to 64 and the standard groups, no routes; every later model
// change is journaled so that keys in flight are checked against both sides
task automatic rt_setup();
  lk_setup();
  lk_model_groups();
  lk_load("next hops and groups");
  rt_follow_model();
endtask

// The route lists and the versioned check follow the loaded model from here
function automatic void rt_follow_model();
  lk_model.journal_on = 1'b1;
  vsb_model = lk_model;
  vsb_settle();
  vsb_clear_counts();
  rt_pool.delete();
  rt_live.delete();
  rt_anchor.delete();
  // Long runs keep no result log
  log_results = 1'b0;
  lk_cmd_status_count.delete();
  lk_cmd_done = 0;
  rt_track_on = 1'b0;
  rt_track_q.delete();
  for (int p = 0; p < int'(PoolCount); p++) rt_pool_units[p] = gbl_pool_units(p) - 1;
endfunction

function automatic gbl_key_t rt_key(int unsigned vrf, bit family, bit [127:0] dst);
  return gbl_ref_stim::key(vrf, family, dst, KeyIdWidth'(rt_key_id++));
endfunction

// Inside a prefix, just past it, on it, or anywhere in its VRF
function automatic gbl_key_t rt_pick_key();
  rt_prefix_t prefix;
  int unsigned choice;
  bit [127:0] dst;
  int first;
  int last;
  int pick;
  if (rt_track_on && longint'(rt_track_q.size()) > lk_cmd_done && $urandom_range(1)) begin
    first = int'(lk_cmd_done);
    last  = first + int'(lk_cmd_window) - 1;
    if (last >= rt_track_q.size()) last = rt_track_q.size() - 1;
    pick   = $urandom_range(last, first);
    prefix = rt_track_q[pick];
  end else begin
    if (rt_pool.size() == 0) return rt_key(0, FamilyV4, lk_random_addr(FamilyV4));
    prefix = rt_pool[$urandom_range(rt_pool.size()-1)];
  end
  choice = $urandom_range(99);
  if (choice < 60) dst = lk_inside(prefix.family, prefix.len, prefix.addr);
  else if (choice < 75 && prefix.len > 0)
    dst = lk_diverge(prefix.family, prefix.len - 1, prefix.addr);
  else if (choice < 85) dst = ref_prefix_mask(prefix.family, prefix.len, prefix.addr);
  else dst = lk_random_addr(prefix.family);
  return rt_key(prefix.vrf, prefix.family, dst);
endfunction

initial begin : rt_streamer
  seed_process(200);
  forever begin
    wait (rt_stream_on);
    while (rt_stream_on) begin
      while (key_q.size() < int'(rt_stream_depth) && rt_stream_on)
      void'(vsb_send(rt_pick_key(), "route stream"));
      @(posedge clk_i);
    end
  end
end

task automatic rt_stream_start();
  rt_stream_on = 1'b1;
  repeat (2) @(posedge clk_i);
endtask

task automatic rt_stream_stop();
  rt_stream_on = 1'b0;
  @(posedge clk_i);
  lk_wait(200000);
  vsb_drain();
endtask

function automatic void rt_pool_add(int unsigned vrf, bit family, int unsigned len,
                                    bit [127:0] addr);
  rt_prefix_t prefix;
  prefix.vrf = vrf;
  prefix.family = family;
  prefix.len = len;
  prefix.addr = ref_prefix_mask(family, len, addr);
  rt_pool.push_back(prefix);
endfunction

// ---------------------------------------------------------------------------
// Route commands against the model
// ---------------------------------------------------------------------------

function automatic bit rt_same(rt_prefix_t prefix, int unsigned vrf, bit family, int unsigned len,
                               bit [127:0] addr);
  return prefix.vrf == vrf && prefix.family == family && prefix.len == len &&
      prefix.addr == ref_prefix_mask(family, len, addr);
endfunction

// Status the specification gives the command on the model's state, and the
// model's change when it succeeds
function automatic gbl_status_e rt_apply(logic [7:0] opcode, int unsigned vrf, bit family,
                                         int unsigned len, bit [127:0] addr, gbl_fwd_t fwd);
  bit         present;
  rt_prefix_t prefix;
  rt_prefix_t kept    [$];
  if (vrf >= VrfCount || (family == FamilyV4 && len > 32)) return StRange;
  // A special index with any of bits 14:8 set is a reserved form
  if ((opcode == OpRouteAdd || opcode == OpRouteModify) && fwd.type_sel == FwdSpecial &&
      fwd.index[SpecialTrapBit-1:CodeWidth] != '0)
    return StRange;
  present = lk_model.route_exists(VrfWidth'(vrf), family, len, addr);
  case (opcode)
    OpRouteAdd: begin
      if (present) return StExists;
      lk_model.add_route(VrfWidth'(vrf), family, len, addr, fwd);
      prefix.vrf = vrf;
      prefix.family = family;
      prefix.len = len;
      prefix.addr = ref_prefix_mask(family, len, addr);
      rt_live.push_back(prefix);
      rt_pool.push_back(prefix);
      return StOk;
    end
    OpRouteDelete: begin
      if (!present) return StNotFound;
      lk_model.delete_route(VrfWidth'(vrf), family, len, addr);
      foreach (rt_live[i]) begin
        if (rt_same(rt_live[i], vrf, family, len, addr)) begin
          rt_live.delete(i);
          break;
        end
      end
      return StOk;
    end
    OpRouteModify: begin
      if (!present) return StNotFound;
      lk_model.add_route(VrfWidth'(vrf), family, len, addr, fwd);
      return StOk;
    end
    default: begin
      void'(lk_model.prune_routes(VrfWidth'(vrf), family, len, addr));
      foreach (rt_live[i]) begin
        if (lk_model.route_exists(
                VrfWidth'(rt_live[i].vrf), rt_live[i].family, rt_live[i].len, rt_live[i].addr
            ))
          kept.push_back(rt_live[i]);
      end
      rt_live = kept;
      return StOk;
    end
  endcase
endfunction

// A command whose effect keys in flight may see; returns the expected status
function automatic gbl_status_e rt_op(logic [7:0] opcode, int unsigned vrf, bit family,
                                      int unsigned len, bit [127:0] addr, gbl_fwd_t fwd = '0);
  int          version;
  gbl_status_e status;
  version = lk_model.begin_change();
  status  = rt_apply(opcode, vrf, family, len, addr, fwd);
  lk_queue_route(opcode, vrf, family, len, addr, fwd, status, version);
  return status;
endfunction

// A command expected to fail with this status and change nothing
function automatic void rt_op_fails(logic [7:0] opcode, int unsigned vrf, bit family,
                                    int unsigned len, bit [127:0] addr, gbl_status_e status,
                                    gbl_fwd_t fwd = '0);
  lk_queue_route(opcode, vrf, family, len, addr, fwd, status, lk_model.begin_change());
endfunction

// An add that may also find its pool full
function automatic void rt_add_or_full(int unsigned vrf, bit family, int unsigned len,
                                       bit [127:0] addr, gbl_fwd_t fwd, logic [15:0] other_ok);
  void'(rt_op(OpRouteAdd, vrf, family, len, addr, fwd));
  lk_cmd_q[$].other_ok = other_ok;
endfunction

// Commands that failed where the model expected success left it, so the list follows it
function automatic void rt_live_refresh();
  rt_prefix_t kept[$];
  foreach (rt_live[i]) begin
    if (lk_model.route_exists(
            VrfWidth'(rt_live[i].vrf), rt_live[i].family, rt_live[i].len, rt_live[i].addr
        ))
      kept.push_back(rt_live[i]);
  end
  rt_live = kept;
endfunction

task automatic rt_run(input string what);
  lk_run_cmds(what);
  rt_live_refresh();
endtask

function automatic int rt_status_count(gbl_status_e status);
  return lk_cmd_status_count.exists(int'(status)) ? int'(lk_cmd_status_count[int'(status)]) : 0;
endfunction

// Mostly next hops and groups, a few drop and trap routes
function automatic gbl_fwd_t rt_random_fwd();
  int unsigned choice;
  choice = $urandom_range(99);
  if (choice < 60) return lk_fwd(FwdNexthop, $urandom_range(64, 1));
  if (choice < 80) return lk_fwd(FwdUnderlay, $urandom_range(8, 1));
  if (choice < 85) return lk_fwd(FwdOverlay, $urandom_range(2, 1));
  return tb_fwd_special($urandom_range(1), 8'($urandom));
endfunction

// Lengths with an internet-like lean and every node boundary now and then
function automatic int unsigned rt_random_len(bit family);
  int unsigned choice;
  int unsigned top;
  int unsigned pad;
  int unsigned common;
  top = ref_trie_max_len(family);
  pad = ref_pad(family);
  common = (family == FamilyV4) ? 24 : 48;
  choice = $urandom_range(99);
  if (choice < 25) return $urandom_range(top);
  if (choice < 55) return common;
  if (choice < 70) return $urandom_range(common - 1, common - 8);
  if (choice < 85) return $urandom_range(top, common + 1);
  // Key lengths on a stride boundary, or address lengths that are stride multiples
  if (choice < 93) return $urandom_range(top / Stride) * Stride;
  return ($urandom_range((top + pad) / Stride, 1) * Stride) - pad;
endfunction

// An address sharing a random number of leading bits with one of the VRF's anchors
function automatic bit [127:0] rt_cluster_addr(int unsigned vrf, bit family, int unsigned len);
  int                  id;
  bit          [127:0] anchor;
  int unsigned         shared;
  id = int'(vrf) * 2 + int'(family);
  if (!rt_anchor.exists(id)) begin
    for (int a = 0; a < 6; a++) rt_anchor[id].push_back(lk_random_addr(family));
  end
  anchor = rt_anchor[id][$urandom_range(rt_anchor[id].size()-1)];
  shared = $urandom_range((family == FamilyV4) ? 24 : 56);
  if (shared > len) shared = len;
  return lk_inside(family, shared, anchor);
endfunction

// Raw reads through the server
task automatic rt_raw_read(input int unsigned table_id, input int unsigned row, output word_t word);
  gbl_status_e status;
  lk_raw_read(table_id, row, word, status);
  lk_check(status == StOk, $sformatf(
           "raw read of table %0d row %0d: status %02h", table_id, row, status));
endtask

task automatic rt_raw_write(input int unsigned table_id, input int unsigned row, input word_t word,
                            input logic [1:0] mode, input string what);
  lk_queue_raw(table_id, row, word, mode);
  lk_run_cmds(what);
endtask

// The node a lookup of addr reads at a level, found through the root entry
// and the child pointers as the specification lays them out
task automatic rt_find(input int unsigned vrf, input bit family, input bit [127:0] addr,
                       input int unsigned level, output rt_loc_t loc);
  bit          [127:0] key_bits;
  gbl_node_t           node;
  int unsigned         chunk;
  int unsigned         index;
  int unsigned         half_row;
  word_t               word;
  loc = '{default: 0};
  key_bits = ref_key_bits(family, addr);
  rt_raw_read(TblNode0, tb_root_row(family, vrf), word);
  loc.found = 1'b1;
  loc.table_id = TblNode0;
  loc.row = tb_root_row(family, vrf);
  loc.word = word;
  node = gbl_node_t'(word[NodeWidth-1:0]);
  for (int l = 0; l < int'(level); l++) begin
    chunk = ref_chunk(key_bits, l);
    if (loc.leaf || !node.child_bitmap[chunk] || l == int'(ref_last_level(family))) begin
      loc.found = 1'b0;
      return;
    end
    index = 0;
    for (int c = 0; c < int'(chunk); c++) index += node.child_bitmap[c];
    loc.table_id = int'(TblNode0) + l + 1;
    if (node.child_leaf) begin
      half_row = int'(node.child_base) + index;
      loc.leaf = 1'b1;
      loc.row  = half_row / 2;
      loc.half = half_row % 2;
    end else begin
      loc.leaf = 1'b0;
      loc.row  = int'(node.child_base) / 2 + index;
      loc.half = 0;
    end
    rt_raw_read(loc.table_id, loc.row, word);
    loc.word = word;
    node = gbl_node_t'(word[NodeWidth-1:0]);
  end
endtask

// Pool registers
task automatic rt_pool_read(output longint allocated[PoolCount], output longint free[PoolCount],
                            output longint leaked[PoolCount]);
  logic [31:0] value;
  for (int p = 0; p < int'(PoolCount); p++) begin
    lk_reg_read(RtRegPoolAlloc + 12'(16 * p), value);
    allocated[p] = value;
    lk_reg_read(RtRegPoolFree + 12'(16 * p), value);
    free[p] = value;
    lk_reg_read(RtRegPoolLeak + 12'(16 * p), value);
    leaked[p] = value;
  end
endtask

task automatic rt_check_perr_log(input int unsigned table_id, input int unsigned row,
                                 input string what);
  logic [31:0] value;
  lk_reg_read(RegPerrLog, value);
  lk_check(value[31] && value[4:0] == 5'(table_id), $sformatf(
           "%s: PERR_LOG %08h, expected valid with table %0d", what, value, table_id));
  lk_reg_read(RegPerrAddr, value);
  lk_check(value == row, $sformatf("%s: PERR_ADDR %0d, expected row %0d", what, value, row));
  lk_reg_read(RegPerrCount, value);
  lk_check(value != 0, $sformatf("%s: PERR_COUNT is zero", what));
endtask

// Counters and the parity log back to zero
task automatic rt_clear_log();
  lk_reg_write(RegCtrl, {1'b1, 31'b0});
endtask

// Keys for every route the model holds, checked against the final state; the
// stream may run beside them
task automatic rt_sweep(input string what);
  tb_lookup last;
  longint   start;
  last = null;
  foreach (rt_live[i]) begin
    last = vsb_send(
        rt_key(
            rt_live[i].vrf,
            rt_live[i].family,
            lk_inside(
                rt_live[i].family, rt_live[i].len, rt_live[i].addr)
        ),
        what
    );
    while (key_q.size() > 32) @(posedge clk_i);
  end
  start = cycle;
  while (last != null && last.done_cycle < 0 && cycle - start < 200000) @(posedge clk_i);
  lk_check(last == null || last.done_cycle >= 0, $sformatf("%s: sweep results missing", what));
  repeat (4) @(posedge clk_i);
endtask

function automatic void rt_require_spanning(int unsigned least, string what);
  lk_check(vsb_spanning >= least, $sformatf(
           "%s: %0d keys were in flight across a command, the test needs at least %0d",
           what,
           vsb_spanning,
           least
           ));
endfunction

// ---------------------------------------------------------------------------
// Random add, delete and modify mixes
// ---------------------------------------------------------------------------

// family_filter 0 or 1 for one family, 2 for both
task automatic rt_mix(input int family_filter, input int unsigned ops);
  int unsigned         vrfs   [4];
  int unsigned         vrf;
  int unsigned         len;
  int unsigned         choice;
  bit                  family;
  bit          [127:0] addr;
  rt_prefix_t          prefix;
  int unsigned         batch;

  rt_setup();
  vrfs[0] = 0;
  vrfs[1] = 1;
  vrfs[2] = 7 % VrfCount;
  vrfs[3] = VrfCount - 1;
  void'($value$plusargs("RT_OPS=%d", ops));
  rt_stream_start();
  batch = 0;
  for (int n = 0; n < int'(ops); n++) begin
    vrf = vrfs[$urandom_range(3)];
    family = (family_filter == 2) ? 1'($urandom) : 1'(family_filter);
    choice = $urandom_range(99);
    // Adds lead while the table is small
    if (n < int'(ops) / 5 && choice < 70) choice = 0;
    if (choice < 42) begin
      len  = rt_random_len(family);
      addr = rt_cluster_addr(vrf, family, len);
      // Now and then an add of a prefix that is already there, with other host bits
      if ($urandom_range(9) == 0 && rt_live.size() != 0) begin
        prefix = rt_live[$urandom_range(rt_live.size()-1)];
        vrf = prefix.vrf;
        family = prefix.family;
        len = prefix.len;
        addr = lk_inside(family, len, prefix.addr);
      end
      void'(rt_op(OpRouteAdd, vrf, family, len, addr, rt_random_fwd()));
    end else if (choice < 92) begin
      if (rt_live.size() != 0 && $urandom_range(6) != 0) begin
        prefix = rt_live[$urandom_range(rt_live.size()-1)];
        vrf = prefix.vrf;
        family = prefix.family;
        len = prefix.len;
        addr = lk_inside(family, len, prefix.addr);
      end else begin
        len  = rt_random_len(family);
        addr = rt_cluster_addr(vrf, family, len);
      end
      void'(rt_op(
          choice < 70 ? OpRouteDelete : OpRouteModify, vrf, family, len, addr, rt_random_fwd()
      ));
    end else begin
      // Out of range: an IPv4 length past 32, or a VRF past the build's count
      if (VrfCount < 1024 && $urandom_range(1)) begin
        vrf = $urandom_range(1023, VrfCount);
        len = $urandom_range(ref_trie_max_len(family));
        void'(rt_op(
            8'(OpRouteAdd + $urandom_range(
                2
            )),
            vrf,
            family,
            len,
            lk_random_addr(
                family
            ),
            rt_random_fwd()
        ));
      end else begin
        len = ($urandom_range(3) == 0) ? 255 : $urandom_range(64, 33);
        void'(rt_op(
            8'(OpRouteAdd + $urandom_range(
                2
            )),
            vrfs[$urandom_range(
                3
            )],
            FamilyV4,
            len,
            lk_random_addr(
                FamilyV4
            ),
            rt_random_fwd()
        ));
      end
    end
    batch++;
    if (batch == 64) begin
      rt_run("route mix");
      batch = 0;
    end
  end
  rt_run("route mix");
  rt_sweep("route mix, final state");
  rt_stream_stop();
  vsb_report("route mix");
  tb_info($sformatf(
          "route mix: %0d commands, %0d live routes; status ok %0d, exists %0d, not found %0d, range %0d",
          lk_cmd_done,
          rt_live.size(),
          rt_status_count(
              StOk
          ),
          rt_status_count(
              StExists
          ),
          rt_status_count(
              StNotFound
          ),
          rt_status_count(
              StRange
          )
          ));
  lk_check(rt_status_count(StExists) > 0 && rt_status_count(StNotFound) > 0 && rt_status_count(
           StRange) > 0, "route mix: every status of the mix must occur");
  rt_require_spanning(100, "route mix");
  lk_check(vsb_saw_newer > 0 && vsb_saw_older > 0,
           "route mix: keys in flight must have seen both the older and the newer state");
endtask

task automatic body_route_mix();
  rt_mix(2, (VrfCount < 1024) ? 1500 : 1000);
endtask

task automatic body_route_mix_v4();
  rt_mix(0, 1200);
endtask

task automatic body_route_mix_v6();
  rt_mix(1, 1200);
endtask

// ---------------------------------------------------------------------------
// Statuses
// ---------------------------------------------------------------------------

task automatic body_route_status();
  gbl_fwd_t fwd;
  int       lengths[$];
  rt_setup();
  rt_pool_add(0, FamilyV4, 8, 128'h0A00_0000);
  rt_pool_add(0, FamilyV6, 32, 128'h2001_0DB8 << 96);
  rt_stream_start();
  fwd = lk_fwd(FwdNexthop, 3);

  // Exists, with other host bits too, and not found
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 8, 128'h0A00_0000, fwd));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 8, 128'h0A00_0000, lk_fwd(FwdNexthop, 4)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 8, 128'h0A01_0203, lk_fwd(FwdNexthop, 4)));
  void'(rt_op(OpRouteDelete, 0, FamilyV4, 8, 128'h0B00_0000));
  void'(rt_op(OpRouteModify, 0, FamilyV4, 8, 128'h0B00_0000, fwd));
  void'(rt_op(OpRouteDelete, 0, FamilyV4, 9, 128'h0A00_0000));
  void'(rt_op(OpRouteModify, 0, FamilyV4, 7, 128'h0A00_0000, fwd));
  void'(rt_op(OpRouteModify, 0, FamilyV4, 8, 128'h0AFF_FFFF, lk_fwd(FwdUnderlay, 2)));
  void'(rt_op(OpRouteDelete, 0, FamilyV4, 8, 128'h0A00_0001));
  void'(rt_op(OpRouteDelete, 0, FamilyV4, 8, 128'h0A00_0000));
  void'(rt_op(OpRouteModify, 0, FamilyV4, 8, 128'h0A00_0000, fwd));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 8, 128'h0A00_0000, fwd));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 32, 128'h0A01_0203, fwd));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 32, 128'h0A01_0203, fwd));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 0, 128'hFFFF_FFFF, lk_fwd(FwdNexthop, 5)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 5)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 32, 128'h2001_0DB8 << 96, fwd));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 32, (128'h2001_0DB8 << 96) | 128'h1, fwd));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 64, (128'h2001_0DB8_0000_0001 << 64) | 128'hFF, fwd));
  void'(rt_op(
      OpRouteModify, 0, FamilyV6, 64, 128'h2001_0DB8_0000_0001 << 64, lk_fwd(FwdOverlay, 1)
  ));
  void'(rt_op(OpRouteDelete, 0, FamilyV6, 63, 128'h2001_0DB8_0000_0001 << 64));
  void'(rt_op(OpRouteDelete, 0, FamilyV6, 0, '0));
  rt_run("exists and not found");

  // IPv4 lengths past 32
  lengths = '{33, 34, 40, 64, 65, 128, 129, 200, 255};
  foreach (lengths[i]) begin
    void'(rt_op(OpRouteAdd, 0, FamilyV4, lengths[i], 128'h0A01_0203, fwd));
    void'(rt_op(OpRouteDelete, 0, FamilyV4, lengths[i], 128'h0A00_0000));
    void'(rt_op(OpRouteModify, 0, FamilyV4, lengths[i], 128'h0A00_0000, fwd));
    void'(rt_op(OpRoutePrune, 0, FamilyV4, lengths[i], 128'h0A00_0000));
  end
  rt_run("IPv4 length past 32");

  // VRFs past the build's count
  if (VrfCount < 1024) begin
    for (int vrf = VrfCount; vrf < 1024; vrf += (vrf < VrfCount + 3) ? 1 : 97) begin
      for (int f = 0; f < 2; f++) begin
        void'(rt_op(OpRouteAdd, vrf, f, 8, 128'h0A00_0000, fwd));
        void'(rt_op(OpRouteDelete, vrf, f, 8, 128'h0A00_0000));
        void'(rt_op(OpRouteModify, vrf, f, 8, 128'h0A00_0000, fwd));
        void'(rt_op(OpRoutePrune, vrf, f, 8, 128'h0A00_0000));
      end
    end
    void'(rt_op(OpRouteAdd, 1023, FamilyV4, 0, '0, fwd));
    rt_run("VRF out of range");
  end else begin
    tb_info("VRF out of range: every 10-bit VRF exists in this build, so none can be tried");
  end

  // Special indices with bits 14:8 set, on a new prefix and on a present one
  for (int f = 0; f < 2; f++) begin
    for (int bit_index = CodeWidth; bit_index < SpecialTrapBit; bit_index++) begin
      fwd = tb_fwd_special(bit_index % 2, 8'(bit_index));
      fwd.index[bit_index] = 1'b1;
      void'(rt_op(OpRouteAdd, 0, f, 20, f ? 128'h2001_0DB8_00A0 << 80 : 128'h0A0A_0000, fwd));
      void'(rt_op(OpRouteModify, 0, f, f ? 32 : 8, f ? 128'h2001_0DB8 << 96 : 128'h0A00_0000, fwd));
    end
  end
  rt_run("special index bits 14:8");

  // Next-hop and group indices past the build's counts are not checked: the
  // adds succeed and lookups trap with reason bad index
  rt_pool_add(0, FamilyV4, 24, 128'h0A0B_0C00);
  rt_pool_add(0, FamilyV6, 48, 128'h2001_0DB8_00B0 << 80);
  rt_pool_add(0, FamilyV4, 24, 128'h0A0B_0D00);
  if (NexthopCount < 65536)
    void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A0B_0C00, lk_fwd(FwdNexthop, NexthopCount)));
  void'(rt_op(
      OpRouteAdd, 0, FamilyV6, 48, 128'h2001_0DB8_00B0 << 80, lk_fwd(FwdUnderlay, UnderlayGroups)
  ));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A0B_0D00, lk_fwd(FwdOverlay, OverlayGroups)));
  rt_run("indices past the build's counts");
  repeat (2000) @(posedge clk_i);

  rt_sweep("statuses, final state");
  rt_stream_stop();
  vsb_report("statuses");
  lk_check(rt_status_count(StRange) >= 36 + 4 * (SpecialTrapBit - CodeWidth), $sformatf(
           "statuses: %0d range completions", rt_status_count(StRange)));
  lk_require(RsnBadIndex, 10, "statuses");
endtask

// ---------------------------------------------------------------------------
// Default route alone, empty VRFs, consecutive add and delete
// ---------------------------------------------------------------------------

task automatic body_route_default_alone();
  int unsigned vrf;
  rt_setup();
  vrf = 3 % VrfCount;
  rt_pool_add(vrf, FamilyV4, 0, '0);
  rt_pool_add(vrf, FamilyV6, 0, '0);
  rt_stream_start();
  repeat (200) @(posedge clk_i);
  for (int round = 0; round < 6; round++) begin
    for (int f = 0; f < 2; f++) begin
      void'(rt_op(OpRouteAdd, vrf, f, 0, lk_random_addr(f), lk_fwd(FwdNexthop, 1 + round)));
    end
    rt_run("default route added");
    repeat ($urandom_range(300, 100)) @(posedge clk_i);
    // In-place modifies back to back
    for (int m = 0; m < 4; m++) begin
      for (int f = 0; f < 2; f++) void'(rt_op(OpRouteModify, vrf, f, 0, '0, rt_random_fwd()));
    end
    rt_run("default route modified");
    repeat ($urandom_range(300, 100)) @(posedge clk_i);
    for (int f = 0; f < 2; f++) void'(rt_op(OpRouteDelete, vrf, f, 0, '0));
    rt_run("default route deleted");
    repeat ($urandom_range(300, 100)) @(posedge clk_i);
  end
  rt_stream_stop();
  vsb_report("default route alone");
  rt_require_spanning(20, "default route alone");
  lk_require(RsnNoRoute, 100, "default route alone");
  lk_require(RsnNone, 100, "default route alone");
endtask

// Commands to VRFs that hold no route, the last VRF among them
task automatic body_route_empty_vrf();
  int unsigned vrfs[2];
  bit [127:0] addr;
  rt_setup();
  vrfs[0] = 2 % VrfCount;
  vrfs[1] = VrfCount - 1;
  // Traffic in VRF 0 must not notice
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 16, 128'hC0A8_0000, lk_fwd(FwdNexthop, 9)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 48, 128'h2001_0DB8_0001 << 80, lk_fwd(FwdNexthop, 9)));
  rt_run("VRF 0 routes");
  foreach (vrfs[v]) begin
    for (int f = 0; f < 2; f++) rt_pool_add(vrfs[v], f, 0, '0);
  end
  rt_stream_start();
  foreach (vrfs[v]) begin
    for (int f = 0; f < 2; f++) begin
      addr = lk_random_addr(f);
      void'(rt_op(OpRouteDelete, vrfs[v], f, 8, addr));
      void'(rt_op(OpRouteModify, vrfs[v], f, 24, addr, lk_fwd(FwdNexthop, 2)));
      void'(rt_op(OpRouteDelete, vrfs[v], f, 0, '0));
      rt_run("empty VRF, nothing to delete");

      // A first route deep in the trie, then alone at the root, then both gone
      void'(rt_op(OpRouteAdd, vrfs[v], f, ref_trie_max_len(f), addr, lk_fwd(FwdNexthop, 3)));
      rt_pool_add(vrfs[v], f, ref_trie_max_len(f), addr);
      rt_run("empty VRF, first route");
      void'(rt_op(OpRouteAdd, vrfs[v], f, 0, '0, lk_fwd(FwdNexthop, 4)));
      void'(rt_op(OpRouteDelete, vrfs[v], f, ref_trie_max_len(f), addr));
      rt_run("empty VRF, default only");
      void'(rt_op(OpRouteDelete, vrfs[v], f, 0, '0));
      void'(rt_op(OpRouteAdd, vrfs[v], f, 20, addr, lk_fwd(FwdNexthop, 5)));
      rt_pool_add(vrfs[v], f, 20, addr);
      void'(rt_op(OpRouteDelete, vrfs[v], f, 20, addr));
      rt_run("empty VRF, emptied again");
      repeat (200) @(posedge clk_i);
    end
  end
  rt_stream_stop();
  vsb_report("empty VRF");
  lk_check(rt_status_count(StNotFound) == 12, $sformatf(
           "empty VRF: %0d not-found completions, expected 12", rt_status_count(StNotFound)));
  lk_require(RsnNoRoute, 100, "empty VRF");
endtask

// Add and delete of one prefix on consecutive commands, and the reverse
task automatic body_route_add_delete();
  rt_prefix_t          prefix;
  bit                  family;
  int unsigned         len;
  int unsigned         vrf;
  bit          [127:0] addr;
  rt_setup();
  // A populated neighbourhood, so the pairs touch shared nodes too
  for (int n = 0; n < 60; n++) begin
    family = n % 2;
    len = rt_random_len(family);
    void'(rt_op(
        OpRouteAdd, n % 3, family, len, rt_cluster_addr(n % 3, family, len), rt_random_fwd()
    ));
  end
  rt_run("neighbourhood");
  rt_stream_start();
  for (int n = 0; n < 80; n++) begin
    family = $urandom_range(1);
    vrf = (n % 4 == 3) ? 5 % VrfCount : n % 3;
    len = rt_random_len(family);
    addr = rt_cluster_addr(vrf, family, len);
    if (lk_model.route_exists(VrfWidth'(vrf), family, len, addr)) continue;
    rt_pool_add(vrf, family, len, addr);
    void'(rt_op(OpRouteAdd, vrf, family, len, addr, rt_random_fwd()));
    void'(rt_op(OpRouteDelete, vrf, family, len, addr));
    if (n % 5 == 0) begin
      // Add, add again, delete
      void'(rt_op(OpRouteAdd, vrf, family, len, addr, rt_random_fwd()));
      void'(rt_op(OpRouteAdd, vrf, family, len, addr, rt_random_fwd()));
      void'(rt_op(OpRouteDelete, vrf, family, len, addr));
    end
    if (n % 3 == 0 && rt_live.size() != 0) begin
      // Delete and add back an existing route
      prefix = rt_live[$urandom_range(rt_live.size()-1)];
      void'(rt_op(OpRouteDelete, prefix.vrf, prefix.family, prefix.len, prefix.addr));
      void'(rt_op(OpRouteAdd, prefix.vrf, prefix.family, prefix.len, prefix.addr, rt_random_fwd()));
    end
    if (n % 8 == 7) rt_run("consecutive add and delete");
  end
  rt_run("consecutive add and delete");
  rt_sweep("consecutive add and delete, final state");
  rt_stream_stop();
  vsb_report("consecutive add and delete");
  rt_require_spanning(50, "consecutive add and delete");
  lk_check(rt_status_count(StExists) > 0, "consecutive add and delete: no repeated add");
endtask

// ---------------------------------------------------------------------------
// Stride multiples and node boundaries
// ---------------------------------------------------------------------------

// Lengths whose key bits end on a node boundary, the stride multiples, and
// their neighbours
function automatic void rt_boundary_lengths(bit family, ref int lengths[$]);
  int top;
  int pad;
  bit seen[int];
  top = ref_trie_max_len(family);
  pad = ref_pad(family);
  lengths = {};
  for (int bits = 0; bits <= top + pad; bits += Stride) begin
    for (int d = -1; d <= 1; d++) begin
      if (bits - pad + d >= 0 && bits - pad + d <= top) seen[bits-pad+d] = 1'b1;
      if (bits + d >= 0 && bits + d <= top) seen[bits+d] = 1'b1;
    end
  end
  seen[top] = 1'b1;
  foreach (seen[len]) lengths.push_back(len);
endfunction

task automatic body_route_boundary();
  int                  lengths[$];
  int                  order  [$];
  bit          [127:0] chain  [2];
  bit          [127:0] addr;
  int unsigned         vrf;
  rt_setup();
  chain[0] = 128'hC6A7_5B3D;
  chain[1] = 128'h2A03_5F1C_9B74_E2D8_0F1E_2D3C_4B5A_6978;
  for (int f = 0; f < 2; f++) begin
    rt_boundary_lengths(f, lengths);
    tb_info($sformatf("boundary lengths, family %0d: %p", f, lengths));
    foreach (lengths[i]) rt_pool_add(0, f, lengths[i], chain[f]);
  end
  rt_stream_start();
  for (int round = 0; round < 2; round++) begin
    for (int f = 0; f < 2; f++) begin
      rt_boundary_lengths(f, lengths);

      // Nested on one address in VRF 0, in random order
      order = lengths;
      order.shuffle();
      foreach (order[i]) void'(rt_op(OpRouteAdd, 0, f, order[i], chain[f], rt_random_fwd()));
      rt_run("nested boundary lengths");

      // Each alone in a VRF of its own, next to a sibling that differs in its last bit
      vrf = 1;
      foreach (lengths[i]) begin
        if (lengths[i] == 0) continue;
        addr = lk_random_addr(f);
        void'(rt_op(OpRouteAdd, vrf % VrfCount, f, lengths[i], addr, rt_random_fwd()));
        rt_pool_add(vrf % VrfCount, f, lengths[i], addr);
        addr = lk_diverge(f, lengths[i] - 1, addr);
        void'(rt_op(OpRouteAdd, vrf % VrfCount, f, lengths[i], addr, rt_random_fwd()));
        rt_pool_add(vrf % VrfCount, f, lengths[i], addr);
        vrf++;
      end
      rt_run("boundary lengths alone");
      repeat (300) @(posedge clk_i);

      // Modify and delete in another random order
      order.shuffle();
      foreach (order[i]) void'(rt_op(OpRouteModify, 0, f, order[i], chain[f], rt_random_fwd()));
      order.shuffle();
      foreach (order[i]) begin
        if (i % 2 == 0) void'(rt_op(OpRouteDelete, 0, f, order[i], chain[f]));
      end
      rt_run("nested boundary lengths, half deleted");
      repeat (300) @(posedge clk_i);
      while (rt_live.size() != 0) begin
        void'(rt_op(OpRouteDelete, rt_live[0].vrf, rt_live[0].family, rt_live[0].len,
                    rt_live[0].addr));
      end
      rt_run("boundary lengths, all deleted");
      repeat (300) @(posedge clk_i);
    end
  end
  rt_stream_stop();
  vsb_report("boundary lengths");
  rt_require_spanning(50, "boundary lengths");
  lk_require(RsnNone, 500, "boundary lengths");
endtask

// ---------------------------------------------------------------------------
// Parity errors met by the engine
// ---------------------------------------------------------------------------

// 10.1.0.0/16 and three /24s in different /20s share the level-3 node of
// 10.0.0.0/14, whose children are the /20 leaves; 10.4.0.0/16 and VRF 1 are
// elsewhere
task automatic rt_parity_routes();
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 1)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 8, 128'h0A00_0000, lk_fwd(FwdNexthop, 2)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 16, 128'h0A01_0000, lk_fwd(FwdNexthop, 3)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_0200, lk_fwd(FwdNexthop, 4)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_1100, lk_fwd(FwdNexthop, 5)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_2100, lk_fwd(FwdNexthop, 6)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 16, 128'h0A04_0000, lk_fwd(FwdNexthop, 7)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A04_0500, lk_fwd(FwdNexthop, 8)));
  void'(rt_op(OpRouteAdd, 1, FamilyV4, 16, 128'hC0A8_0000, lk_fwd(FwdNexthop, 9)));
  void'(rt_op(OpRouteAdd, 1, FamilyV6, 48, 128'h2001_0DB8_0001 << 80, lk_fwd(FwdNexthop, 10)));
  rt_run("parity routes");
endtask

// Keys from VRF 1 only, so no lookup meets the bad word while a command does
function automatic void rt_pool_vrf1();
  rt_pool.delete();
  rt_pool_add(1, FamilyV4, 16, 128'hC0A8_0000);
  rt_pool_add(1, FamilyV6, 48, 128'h2001_0DB8_0001 << 80);
endfunction

function automatic void rt_pool_parity_routes();
  rt_pool_vrf1();
  foreach (rt_live[i]) rt_pool.push_back(rt_live[i]);
  rt_pool_add(0, FamilyV4, 20, 128'h0A01_1000);
  rt_pool_add(0, FamilyV4, 20, 128'h0A01_4000);
endfunction

// Words on the path of 10.1.2.3, root to level 4
task automatic rt_path_words(output word_t words[5]);
  rt_loc_t loc;
  for (int level = 0; level <= 4; level++) begin
    rt_find(0, FamilyV4, 128'h0A01_0203, level, loc);
    words[level] = loc.found ? loc.word : '0;
  end
endtask

task automatic body_route_parity_replace();
  rt_loc_t loc;
  word_t path_old[5];
  word_t path_new[5];
  longint alloc_a[PoolCount];
  longint free_a[PoolCount];
  longint leak_a[PoolCount];
  longint alloc_b[PoolCount];
  longint free_b[PoolCount];
  longint leak_b[PoolCount];
  rt_prefix_t saved[$];
  logic [31:0] leak_before;
  logic [31:0] leak_after;

  rt_setup();
  rt_parity_routes();
  rt_pool_parity_routes();
  rt_stream_start();
  repeat (500) @(posedge clk_i);

  // The level-3 node of 10.0.0.0/14, found through raw reads
  rt_find(0, FamilyV4, 128'h0A01_0203, 3, loc);
  if (!loc.found || loc.leaf) begin
    lk_fail($sformatf(
            "parity replace: no full level-3 node on 10.1.2.3 (found %0d, leaf %0d)",
            loc.found,
            loc.leaf
            ));
    rt_stream_stop();
    return;
  end
  tb_info($sformatf(
          "parity replace: level-3 node of 10.0.0.0/14 at table %0d row %0d", loc.table_id, loc.row
          ));

  // Flip its parity with keys kept away from it, then clear the log
  rt_pool_vrf1();
  repeat (100) @(posedge clk_i);
  rt_raw_write(loc.table_id, loc.row, loc.word, RawParityFlip, "bad node");
  lk_model.mark_bad_node(0, FamilyV4, 3, 128'h0A01_0203);
  rt_clear_log();
  rt_path_words(path_old);
  repeat (200) @(posedge clk_i);
  rt_pool_read(alloc_a, free_a, leak_a);

  // Adds that change that node: an internal prefix, and a new child leaf
  rt_op_fails(OpRouteAdd, 0, FamilyV4, 18, 128'h0A01_0000, StParity, lk_fwd(FwdNexthop, 11));
  rt_run("add into the bad node");
  rt_check_perr_log(loc.table_id, loc.row, "parity replace");
  rt_op_fails(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_4000, StParity, lk_fwd(FwdNexthop, 12));
  rt_op_fails(OpRouteDelete, 0, FamilyV4, 24, 128'h0A01_1100, StParity);
  rt_op_fails(OpRouteModify, 0, FamilyV4, 16, 128'h0A01_0000, StParity, lk_fwd(FwdNexthop, 13));
  rt_run("more commands through the bad node");

  // Nothing changed: the path's words and the pools
  repeat (300) @(posedge clk_i);
  rt_path_words(path_new);
  for (int level = 0; level <= 4; level++) begin
    lk_check(path_new[level] == path_old[level], $sformatf(
             "parity replace: level %0d word on the path changed after failed commands", level));
  end
  rt_pool_read(alloc_b, free_b, leak_b);
  for (int p = 0; p < int'(PoolCount); p++) begin
    lk_check(alloc_a[p] == alloc_b[p] && free_a[p] == free_b[p] && leak_a[p] == leak_b[p],
             $sformatf(
             "parity replace: pool %0d went from %0d/%0d/%0d to %0d/%0d/%0d allocated/free/leaked",
             p,
             alloc_a[p],
             free_a[p],
             leak_a[p],
             alloc_b[p],
             free_b[p],
             leak_b[p]
             ));
  end

  // Lookups under the node trap, the rest forward
  rt_pool_parity_routes();
  repeat (2000) @(posedge clk_i);

  // The recovery: a prune on the node's boundary detaches it, its reclaim walk
  // leaves what the bad word names allocated, and the routes under it go in again
  saved = {};
  foreach (rt_live[i]) begin
    if (rt_live[i].vrf == 0 && rt_live[i].family == FamilyV4 && rt_live[i].len >= 14 &&
        ref_prefix_mask(
            FamilyV4, 14, rt_live[i].addr
        ) == 128'h0A00_0000)
      saved.push_back(rt_live[i]);
  end
  // The model's parity marks are not versioned, so no key reads the pruned
  // range while the prune is in flight
  rt_pool_vrf1();
  repeat (100) @(posedge clk_i);
  lk_reg_read(RtRegRouteLeak, leak_before);
  void'(rt_op(OpRoutePrune, 0, FamilyV4, 14, 128'h0A00_0000));
  rt_run("prune of the bad node");
  repeat (300) @(posedge clk_i);
  lk_reg_read(RtRegRouteLeak, leak_after);
  lk_check(leak_after > leak_before, $sformatf(
           "parity replace: ROUTE_LEAK went from %0d to %0d over the prune of the bad node",
           leak_before,
           leak_after
           ));
  lk_model.clear_bad_nodes();
  rt_pool_parity_routes();
  foreach (saved[i]) begin
    void'(rt_op(OpRouteAdd, 0, FamilyV4, saved[i].len, saved[i].addr, rt_random_fwd()));
  end
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 18, 128'h0A01_0000, lk_fwd(FwdNexthop, 11)));
  rt_run("routes under the pruned node added again");
  rt_sweep("after the recovery");
  repeat (1000) @(posedge clk_i);
  rt_stream_stop();
  vsb_report("parity replace");
  lk_check(saved.size() == 4, $sformatf(
           "parity replace: %0d routes under 10.0.0.0/14, expected 4", saved.size()));
  lk_require(RsnParity, 100, "parity replace");
  lk_require(RsnNone, 100, "parity replace");
endtask

// A bad sibling leaf is copied with its bad parity when its parent's child
// array is rebuilt
task automatic body_route_parity_sibling();
  rt_loc_t loc;
  rt_loc_t moved;
  word_t word;
  int unsigned parity_bit;
  rt_setup();
  rt_parity_routes();
  rt_pool_parity_routes();
  rt_stream_start();
  repeat (300) @(posedge clk_i);

  rt_find(0, FamilyV4, 128'h0A01_1103, 4, loc);
  if (!loc.found || !loc.leaf) begin
    lk_fail($sformatf(
            "parity sibling: 10.1.16.0/20 is not a leaf at level 4 (found %0d, leaf %0d)",
            loc.found,
            loc.leaf
            ));
    rt_stream_stop();
    return;
  end
  tb_info($sformatf(
          "parity sibling: leaf of 10.1.16.0/20 at table %0d row %0d half %0d",
          loc.table_id,
          loc.row,
          loc.half
          ));
  rt_pool_vrf1();
  repeat (100) @(posedge clk_i);
  word = loc.word;
  parity_bit = loc.half * HalfWidth + HalfWidth - 1;
  word[parity_bit] = ~word[parity_bit];
  rt_raw_write(loc.table_id, loc.row, word, RawParityVerbatim, "bad sibling leaf");
  lk_model.mark_bad_node(0, FamilyV4, 4, 128'h0A01_1103);
  rt_pool_parity_routes();

  // A new sibling and the loss of another make the parent copy its child array
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_4000, lk_fwd(FwdNexthop, 14)));
  rt_run("new sibling leaf");
  void'(rt_op(OpRouteDelete, 0, FamilyV4, 24, 128'h0A01_0200));
  rt_run("sibling leaf deleted");
  repeat (300) @(posedge clk_i);

  rt_find(0, FamilyV4, 128'h0A01_1103, 4, moved);
  if (!moved.found || !moved.leaf) begin
    lk_fail("parity sibling: the bad leaf is gone from the trie after the copies");
  end else begin
    tb_info($sformatf(
            "parity sibling: the bad leaf now sits at row %0d half %0d", moved.row, moved.half));
    lk_check(^moved.word[moved.half*HalfWidth+:HalfWidth] == 1'b1,
             "parity sibling: the copied leaf has good parity, its bad parity was not kept");
    lk_check(moved.row != loc.row || moved.half != loc.half,
             "parity sibling: the leaf did not move, so no copy was made");
  end

  // Commands that must decode the bad leaf fail
  rt_op_fails(OpRouteAdd, 0, FamilyV4, 25, 128'h0A01_1180, StParity, lk_fwd(FwdNexthop, 15));
  rt_op_fails(OpRouteModify, 0, FamilyV4, 24, 128'h0A01_1100, StParity, lk_fwd(FwdNexthop, 15));
  rt_run("commands through the bad leaf");
  repeat (2000) @(posedge clk_i);
  rt_stream_stop();
  vsb_report("parity sibling");
  lk_require(RsnParity, 50, "parity sibling");
  lk_require(RsnNone, 100, "parity sibling");
endtask

// Free-list records with bad parity. The allocator writes a free record into
// the first unit of every free block after initialization, so every half row
// of level 1 that is not empty then holds one. The specification does not say
// where the free blocks lie, which of them an allocation takes, or whether it
// reads a record, so every record of pool 0 is damaged. It is silent too on
// what the allocator does with a bad record; the checks that a bad record is
// reported and its block leaked, never handed out, follow the fix for DR-7.
task automatic body_route_parity_free();
  word_t               word;
  word_t               damaged;
  rt_loc_t             loc;
  longint              alloc_a [PoolCount];
  longint              free_a  [PoolCount];
  longint              leak_a  [PoolCount];
  int unsigned         len;
  bit          [127:0] addr;
  logic        [ 31:0] value;
  bit                  bad_half[int];
  int unsigned         records;
  int unsigned         rows;
  rt_setup();
  rows = tb_table_rows(int'(TblNode0) + 1);
  rt_pool_read(alloc_a, free_a, leak_a);
  lk_check(alloc_a[0] == 0 && free_a[0] == rt_pool_units[0] && leak_a[0] == 0, $sformatf(
           "parity free list: pool 0 after initialization allocated %0d free %0d leaked %0d",
           alloc_a[0],
           free_a[0],
           leak_a[0]
           ));

  // Every free record of pool 0, damaged in place
  records = 0;
  for (int row = 0; row < int'(rows); row++) begin
    rt_raw_read(int'(TblNode0) + 1, row, word);
    if (word == '0) continue;
    damaged = word;
    for (int half = 0; half < 2; half++) begin
      if (word[half*HalfWidth+:HalfWidth] == '0) continue;
      damaged[half*HalfWidth+HalfWidth-1] = ~damaged[half*HalfWidth+HalfWidth-1];
      bad_half[2*row+half] = 1'b1;
      records++;
      if (records <= 16)
        tb_info($sformatf(
                "parity free list: record in level 1 row %0d half %0d: %0h",
                row,
                half,
                word[half*HalfWidth+:HalfWidth]
                ));
    end
    rt_raw_write(int'(TblNode0) + 1, row, damaged, RawParityVerbatim, "bad free-list record");
  end
  tb_info($sformatf("parity free list: %0d free records damaged in pool 0", records));
  lk_check(records != 0, "parity free list: level 1 holds no free record after initialization");
  rt_clear_log();

  // A default route needs no level-1 node
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 1)));
  rt_run("default route");
  rt_pool_add(0, FamilyV4, 0, '0);
  rt_stream_start();

  // Routes that need level-1 nodes; the pool may turn out empty
  for (int n = 0; n < 24; n++) begin
    len  = $urandom_range(28, 8);
    addr = lk_random_addr(FamilyV4);
    rt_add_or_full(n % 4, FamilyV4, len, addr, rt_random_fwd(),
                   16'(1 << StNoSpace) | 16'(1 << StParity));
    rt_pool_add(n % 4, FamilyV4, len, addr);
  end
  rt_run("routes needing level 1");
  repeat (500) @(posedge clk_i);
  rt_stream_stop();

  lk_reg_read(RegPerrLog, value);
  lk_check(
      value[31] && value[4:0] == 5'(int'(TblNode0) + 1), $sformatf(
      "parity free list: PERR_LOG %08h, expected valid with table %0d", value, int'(TblNode0) + 1));
  lk_reg_read(RegPerrAddr, value);
  lk_check(bad_half.exists(2 * int'(value)) || bad_half.exists(2 * int'(value) + 1), $sformatf(
           "parity free list: PERR_ADDR %0d is not a row with a damaged record", value));
  lk_reg_read(RegPerrCount, value);
  lk_check(value != 0, "parity free list: PERR_COUNT is zero");
  lk_reg_read(RegIntStatus, value);
  lk_check(value[IrqParity], $sformatf(
           "parity free list: INT_STATUS %08h without the parity bit", value));
  rt_pool_read(alloc_a, free_a, leak_a);
  tb_info($sformatf(
          "parity free list: pool 0 allocated %0d free %0d leaked %0d; commands ok %0d, no space %0d, parity %0d",
          alloc_a[0],
          free_a[0],
          leak_a[0],
          rt_status_count(
              StOk
          ),
          rt_status_count(
              StNoSpace
          ),
          rt_status_count(
              StParity
          )
          ));
  lk_check(leak_a[0] > 0, "parity free list: POOL_LEAK of pool 0 did not grow");
  lk_check(alloc_a[0] + free_a[0] + leak_a[0] == rt_pool_units[0], $sformatf(
           "parity free list: pool 0 allocated, free and leaked add up to %0d, not %0d",
           alloc_a[0] + free_a[0] + leak_a[0],
           rt_pool_units[0]
           ));

  // No route may have been given a block whose record was bad
  foreach (rt_live[i]) begin
    if (rt_live[i].len < 2) continue;
    rt_find(rt_live[i].vrf, rt_live[i].family, rt_live[i].addr, 1, loc);
    lk_check(loc.found, $sformatf("parity free list: route /%0d has no level-1 node", rt_live[i].len
             ));
    lk_check(!loc.found || !bad_half.exists(2 * loc.row + loc.half), $sformatf(
             "parity free list: a level-1 node was placed in row %0d half %0d, whose record was bad",
             loc.row,
             loc.half
             ));
  end
  vsb_report("parity free list");
endtask

// ---------------------------------------------------------------------------
// Pool exhaustion and reuse under load
// ---------------------------------------------------------------------------

task automatic body_route_pool_exhaust();
  int unsigned         vrf;
  int                  full_at;
  int                  full_count;
  rt_prefix_t          victim;
  rt_prefix_t          readd      [$];
  bit          [127:0] addr;
  longint              alloc_a    [PoolCount];
  longint              free_a     [PoolCount];
  longint              leak_a     [PoolCount];
  int                  deleted;
  rt_setup();
  vrf = 2;
  rt_pool_read(alloc_a, free_a, leak_a);
  for (int p = 0; p < int'(PoolCount); p++) begin
    lk_check(alloc_a[p] == 0 && free_a[p] == rt_pool_units[p] && leak_a[p] == 0, $sformatf(
             "pool %0d after initialization: allocated %0d free %0d leaked %0d, expected 0, %0d, 0",
             p,
             alloc_a[p],
             free_a[p],
             leak_a[p],
             rt_pool_units[p]
             ));
  end
  rt_stream_start();

  // Random IPv6 /64s, each a path of its own below the first levels
  full_at = -1;
  for (int batch = 0; batch < 200 && full_at < 0; batch++) begin
    full_count = rt_status_count(StNoSpace);
    for (int n = 0; n < 32; n++) begin
      addr = lk_random_addr(FamilyV6);
      rt_add_or_full(vrf, FamilyV6, 64, addr, lk_fwd(FwdNexthop, $urandom_range(64, 1)),
                     16'(1 << StNoSpace));
    end
    rt_run("filling the pools");
    if (rt_status_count(StNoSpace) > full_count) full_at = rt_live.size();
  end
  rt_pool_read(alloc_a, free_a, leak_a);
  for (int p = 0; p < int'(PoolCount); p++)
    tb_info($sformatf(
            "pool %0d when full: allocated %0d free %0d of %0d",
            p,
            alloc_a[p],
            free_a[p],
            rt_pool_units[p]
            ));
  if (full_at < 0) begin
    lk_fail($sformatf("pool exhaustion: %0d routes added and no pool ran out", rt_live.size()));
    rt_stream_stop();
    return;
  end
  tb_info($sformatf("pool exhaustion: first no space with %0d routes in place", rt_live.size()));

  // Still full, and every route so far still found
  rt_add_or_full(vrf, FamilyV6, 64, lk_random_addr(FamilyV6), lk_fwd(FwdNexthop, 1),
                 16'(1 << StNoSpace));
  rt_run("still full");
  rt_sweep("every route after the pool ran out");

  // A delete then an add of the same prefix, which goes back into the node that
  // the delete left in place, on consecutive commands
  for (int round = 0; round < 20; round++) begin
    victim = rt_live[$urandom_range(rt_live.size()-1)];
    void'(rt_op(OpRouteDelete, victim.vrf, victim.family, victim.len, victim.addr));
    void'(rt_op(OpRouteAdd, victim.vrf, victim.family, victim.len, victim.addr,
                lk_fwd(FwdNexthop, 2)));
    rt_run("delete then add in a full pool");
  end

  // Deletes succeed in a full pool, and their nodes take their prefixes again
  deleted = 0;
  for (int n = 0; n < 100 && rt_live.size() != 0; n++) begin
    victim = rt_live[$urandom_range(rt_live.size()-1)];
    void'(rt_op(OpRouteDelete, victim.vrf, victim.family, victim.len, victim.addr));
    if (n < 20) readd.push_back(victim);
    deleted++;
  end
  rt_run("deletes in a full pool");
  foreach (readd[n]) begin
    void'(rt_op(OpRouteAdd, readd[n].vrf, readd[n].family, readd[n].len, readd[n].addr,
                lk_fwd(FwdNexthop, 3)));
  end
  rt_run("adds after the deletes");
  rt_sweep("every route at the end");
  rt_stream_stop();
  vsb_report("pool exhaustion");
  tb_info($sformatf("pool exhaustion: %0d deleted, %0d routes at the end", deleted, rt_live.size()
          ));
endtask

// ---------------------------------------------------------------------------
// A full table: adds refused, deletes still complete, adds placed again
// ---------------------------------------------------------------------------

task automatic body_route_full_table();
  int unsigned         vrf;
  int                  refused;
  int                  refused_before;
  int                  fullest;
  rt_prefix_t          victim;
  longint              alloc_a    [PoolCount];
  longint              free_a     [PoolCount];
  longint              leak_a     [PoolCount];
  longint              alloc_b    [PoolCount];
  longint              free_b     [PoolCount];
  longint              leak_b     [PoolCount];
  rt_setup();
  vrf = 3;
  rt_stream_start();

  // Random IPv6 /64s until a whole batch finds no space
  refused = 0;
  for (int batch = 0; batch < 300 && refused < 32; batch++) begin
    refused_before = rt_status_count(StNoSpace);
    for (int n = 0; n < 32; n++) begin
      rt_add_or_full(vrf, FamilyV6, 64, lk_random_addr(FamilyV6),
                     lk_fwd(FwdNexthop, $urandom_range(64, 1)), 16'(1 << StNoSpace));
    end
    rt_run("filling the table");
    refused = rt_status_count(StNoSpace) - refused_before;
  end
  if (refused < 32) begin
    lk_fail($sformatf("full table: %0d routes in place and adds still placed", rt_live.size()));
    rt_stream_stop();
    return;
  end
  rt_pool_read(alloc_a, free_a, leak_a);
  fullest = 0;
  for (int p = 0; p < int'(PoolCount); p++) begin
    if (free_a[p] * rt_pool_units[fullest] < free_a[fullest] * rt_pool_units[p]) fullest = p;
  end
  tb_info($sformatf("full table: %0d routes, pool %0d fullest with %0d of %0d units free",
                    rt_live.size(), fullest, free_a[fullest], rt_pool_units[fullest]));

  // Every delete completes, the first ones with the table at its fullest
  for (int n = 0; n < 48 && rt_live.size() != 0; n++) begin
    victim = rt_live[$urandom_range(rt_live.size()-1)];
    lk_check(rt_op(OpRouteDelete, victim.vrf, victim.family, victim.len, victim.addr) == StOk,
             "full table: the model refuses a delete");
  end
  rt_run("deletes on the full table");
  repeat (400) @(posedge clk_i);
  rt_pool_read(alloc_b, free_b, leak_b);
  lk_check(free_b[fullest] > free_a[fullest], $sformatf(
           "full table: pool %0d free units %0d after the deletes, %0d before",
           fullest,
           free_b[fullest],
           free_a[fullest]
           ));
  for (int p = 0; p < int'(PoolCount); p++) begin
    lk_check(leak_b[p] == 0, $sformatf("full table: pool %0d leaked %0d units", p, leak_b[p]));
  end

  // Adds go in again, each one required to succeed
  for (int n = 0; n < 8; n++) begin
    void'(rt_op(OpRouteAdd, vrf, FamilyV6, 64, lk_random_addr(FamilyV6), lk_fwd(FwdNexthop, 5)));
  end
  rt_run("adds after the deletes");
  rt_sweep("every route on the refilled table");
  rt_stream_stop();
  vsb_report("full table");
endtask

// ---------------------------------------------------------------------------
// Reset in mid-command
// ---------------------------------------------------------------------------

task automatic body_route_reset();
  bit     [127:0] addr   [        $];
  bit     [  7:0] tags   [        $];
  longint         target;
  word_t          word;
  longint         alloc_a[PoolCount];
  longint         free_a [PoolCount];
  longint         leak_a [PoolCount];
  logic   [ 31:0] value;
  rt_setup();
  for (int n = 0; n < 150; n++) begin
    addr.push_back(lk_random_addr(n % 2));
    void'(rt_op(OpRouteAdd, n % 3, n % 2, 4 + n % 28, addr[n], rt_random_fwd()));
  end
  rt_run("routes before the reset");
  rt_stream_start();
  repeat (200) @(posedge clk_i);

  // A burst of adds; reset falls once a few of them are inside the block
  target = cmd_beats_accepted + 3 * 5;
  for (int n = 0; n < 12; n++) begin
    tags.push_back(next_tag());
    cmd_push(tb_header(OpRouteAdd, tags[n], 1'b0, route_arg(3, 1'b0, 20)),
             '{64'h0, 64'(32'h0A00_0000 + (n << 12)), 64'(lk_fwd(FwdNexthop, 1))});
  end
  while (cmd_beats_accepted < target) @(posedge clk_i);
  repeat ($urandom_range(6, 1)) @(posedge clk_i);
  tb_info($sformatf("route reset: reset with %0d completions of the burst received", cpl_q.size()));
  rt_stream_on = 1'b0;
  reset_assert();
  repeat (8) @(posedge clk_i);
  cpl_q.delete();
  reset_release();
  wait_init();

  // The block starts empty: no route, every pool free, no leak
  lk_setup();
  lk_loaded.delete();
  lk_model.journal_on = 1'b1;
  vsb_model = lk_model;
  vsb_settle();
  vsb_clear_counts();
  log_results = 1'b0;
  for (int v = 0; v < 4; v++) begin
    for (int f = 0; f < 2; f++) begin
      rt_raw_read(TblNode0, tb_root_row(f, v), word);
      lk_check(word == '0, $sformatf(
               "route reset: root of VRF %0d family %0d not empty: %048h", v, f, word));
    end
  end
  rt_pool_read(alloc_a, free_a, leak_a);
  for (int p = 0; p < int'(PoolCount); p++) begin
    lk_check(alloc_a[p] == 0 && free_a[p] == rt_pool_units[p] && leak_a[p] == 0, $sformatf(
             "route reset: pool %0d allocated %0d free %0d leaked %0d, expected 0, %0d, 0",
             p,
             alloc_a[p],
             free_a[p],
             leak_a[p],
             rt_pool_units[p]
             ));
  end
  lk_reg_read(RtRegRouteLeak, value);
  lk_check(value == 0, $sformatf("route reset: ROUTE_LEAK %0d after reset", value));
  rt_pool.delete();
  for (int n = 0; n < 20; n++) rt_pool_add(n % 3, n % 2, 4 + n % 28, addr[n]);
  rt_pool_add(3, FamilyV4, 20, 128'h0A00_0000);
  rt_stream_start();
  repeat (500) @(posedge clk_i);

  // The same routes go in again as new ones
  lk_model_groups();
  lk_load("next hops and groups again");
  lk_model.journal_on = 1'b1;
  for (int n = 0; n < 150; n++) begin
    void'(rt_op(OpRouteAdd, n % 3, n % 2, 4 + n % 28, addr[n], rt_random_fwd()));
  end
  for (int n = 0; n < 12; n++) begin
    void'(rt_op(OpRouteAdd, 3, FamilyV4, 20, 32'h0A00_0000 + (n << 12), lk_fwd(FwdNexthop, 1)));
  end
  rt_run("routes after the reset");
  rt_sweep("after the reset");
  rt_stream_stop();
  vsb_report("route reset");
  lk_require(RsnNoRoute, 100, "route reset");
  lk_require(RsnNone, 100, "route reset");
endtask

// ---------------------------------------------------------------------------
// Prune
// ---------------------------------------------------------------------------

task automatic body_route_prune();
  logic [31:0] leak_before;
  logic [31:0] leak_after;
  rt_prune_t targets[$];
  rt_prune_t target;
  rt_prefix_t saved[$];
  rt_setup();

  // IPv4: everything at or below 10.0.0.0/14, next to shorter and sibling routes
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 1)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 8, 128'h0A00_0000, lk_fwd(FwdNexthop, 2)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 13, 128'h0A00_0000, lk_fwd(FwdNexthop, 3)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 14, 128'h0A00_0000, lk_fwd(FwdNexthop, 4)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 16, 128'h0A01_0000, lk_fwd(FwdNexthop, 5)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_0200, lk_fwd(FwdNexthop, 6)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_1100, lk_fwd(FwdNexthop, 7)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 32, 128'h0A02_0304, lk_fwd(FwdNexthop, 8)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 20, 128'h0A03_0000, lk_fwd(FwdNexthop, 9)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 16, 128'h0A04_0000, lk_fwd(FwdNexthop, 10)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 26, 128'h0A04_0540, lk_fwd(FwdNexthop, 11)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 30, 128'h0A04_0544, lk_fwd(FwdNexthop, 12)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 32, 128'h0A04_0547, lk_fwd(FwdNexthop, 13)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A04_0500, lk_fwd(FwdNexthop, 14)));
  // IPv6: everything at or below 2001:db8::/34
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 32, 128'h2001_0DB8 << 96, lk_fwd(FwdNexthop, 20)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 33, 128'h2001_0DB8 << 96, lk_fwd(FwdNexthop, 21)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 34, 128'h2001_0DB8 << 96, lk_fwd(FwdNexthop, 22)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 40, 128'h2001_0DB8_0100 << 80, lk_fwd(FwdNexthop, 23)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 48, 128'h2001_0DB8_0001 << 80, lk_fwd(FwdNexthop, 24)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 64, 128'h2001_0DB8_0001_0002 << 64, lk_fwd(FwdNexthop, 25)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 48, 128'h2001_0DB8_4001 << 80, lk_fwd(FwdNexthop, 26)));
  rt_run("routes to prune");
  foreach (rt_live[i]) rt_pool.push_back(rt_live[i]);
  rt_stream_start();
  repeat (300) @(posedge clk_i);

  // Prefixes on node boundaries: IPv4 /14 and /26, IPv6 /34
  targets.push_back('{FamilyV4, 14, 128'h0A00_0000});
  targets.push_back('{FamilyV4, 26, 128'h0A04_0540});
  targets.push_back('{FamilyV6, 34, 128'h2001_0DB8 << 96});
  lk_reg_read(RtRegRouteLeak, leak_before);
  foreach (targets[t]) begin
    target = targets[t];
    saved  = {};
    foreach (rt_live[i]) begin
      if (rt_live[i].family == target.family && rt_live[i].len >= target.len && ref_prefix_mask(
              target.family, target.len, rt_live[i].addr
          ) == ref_prefix_mask(
              target.family, target.len, target.addr
          ))
        saved.push_back(rt_live[i]);
    end
    void'(rt_op(OpRoutePrune, 0, target.family, target.len, target.addr));
    rt_run("prune");
    repeat (500) @(posedge clk_i);
    lk_reg_read(RtRegRouteLeak, leak_after);
    tb_info($sformatf(
            "prune of /%0d: %0d routes detached, ROUTE_LEAK %0d to %0d",
            target.len,
            saved.size(),
            leak_before,
            leak_after
            ));
    // A healthy subtree comes back whole, so nothing counts as leaked
    lk_check(leak_after == leak_before, $sformatf(
             "prune of /%0d: ROUTE_LEAK went from %0d to %0d over a healthy subtree",
             target.len,
             leak_before,
             leak_after
             ));
    leak_before = leak_after;

    // The software recovery: the routes go in again as new ones
    foreach (saved[i]) begin
      void'(rt_op(OpRouteAdd, 0, saved[i].family, saved[i].len, saved[i].addr, rt_random_fwd()));
    end
    rt_run("routes added again after the prune");
    repeat (300) @(posedge clk_i);
  end
  rt_sweep("after the prunes");
  rt_stream_stop();
  vsb_report("prune");
  lk_require(RsnNone, 500, "prune");
endtask

// ---------------------------------------------------------------------------
// Reclaim of a pruned subtree
// ---------------------------------------------------------------------------

// A route command completes only once the reclaim walk of a prune before it
// is done, so a delete of an absent route marks the end of the walk
task automatic rt_after_reclaim(input string what);
  void'(rt_op(OpRouteDelete, VrfCount - 1, FamilyV6, 64, {64'hFEDC_BA98_7654_3210, 64'd0}));
  rt_run(what);
endtask

// Routes of every level under 10.0.0.0/8 and 2001:db8::/32: array and inline
// prefix parts, a full-node array of 20 nodes held as a 64-unit block, a leaf
// array, full nodes down to the last level and a last-level node of 70
// prefixes whose 35 result words are held as a 64-word block
task automatic rt_reclaim_subtree(input int unsigned leaves);
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 8, 128'h0A00_0000, rt_random_fwd()));
  for (int len = 9; len <= 13; len++) begin
    void'(rt_op(OpRouteAdd, 0, FamilyV4, len, 128'h0A00_0000 | (128'h1 << (32 - len)),
                rt_random_fwd()));
  end
  for (int i = 0; i < 20; i++) begin
    bit [127:0] slash14;
    slash14 = 128'h0A00_0000 | (128'(i) << 18);
    void'(rt_op(OpRouteAdd, 0, FamilyV4, 14, slash14, rt_random_fwd()));
    if (i < 6) begin
      void'(rt_op(OpRouteAdd, 0, FamilyV4, 16, slash14 | 128'h0001_0000, rt_random_fwd()));
      void'(rt_op(OpRouteAdd, 0, FamilyV4, 22, slash14 | 128'h0000_2400, rt_random_fwd()));
    end
  end
  for (int i = 0; i < int'(leaves); i++) begin
    void'(rt_op(OpRouteAdd, 0, FamilyV4, 20, 128'h0A04_0000 | (128'(i) << 12), rt_random_fwd()));
  end
  for (int i = 0; i < 5; i++) begin
    void'(rt_op(OpRouteAdd, 0, FamilyV4, 23, 128'h0A05_2000 | (128'(i) << 9), rt_random_fwd()));
  end
  for (int i = 0; i < 64; i++) begin
    void'(rt_op(OpRouteAdd, 0, FamilyV4, 32, 128'h0A07_0840 | 128'(i), rt_random_fwd()));
  end
  for (int len = 26; len <= 31; len++) begin
    void'(rt_op(OpRouteAdd, 0, FamilyV4, len, 128'h0A07_0840, rt_random_fwd()));
  end
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 32, 128'h2001_0DB8 << 96, rt_random_fwd()));
  for (int i = 0; i < 6; i++) begin
    void'(rt_op(OpRouteAdd, 0, FamilyV6, 48, (128'h2001_0DB8 << 96) | (128'(i) << 80),
                rt_random_fwd()));
  end
  for (int len = 49; len <= 53; len++) begin
    void'(rt_op(OpRouteAdd, 0, FamilyV6, len, (128'h2001_0DB8_0001 << 80) | (128'h1 << (128 - len)),
                rt_random_fwd()));
  end
  for (int i = 0; i < 12; i++) begin
    void'(rt_op(OpRouteAdd, 0, FamilyV6, 64, (128'h2001_0DB8_0002 << 80) | (128'(i) << 64),
                rt_random_fwd()));
  end
  rt_run("subtrees to prune");
endtask

// A prune under full lookup load gives back every block of what it detaches:
// the pool registers read what they read before the pruned routes were added
task automatic body_route_reclaim();
  longint      alloc_a[PoolCount];
  longint      free_a [PoolCount];
  longint      leak_a [PoolCount];
  longint      alloc_b[PoolCount];
  longint      free_b [PoolCount];
  longint      leak_b [PoolCount];
  logic [31:0] leak_before;
  logic [31:0] leak_after;
  rt_setup();
  // Routes that stay, beside the pruned ones and in other VRFs. The siblings
  // keep the pruned nodes' own child arrays in the same form.
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 1)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 8, 128'h0B00_0000, lk_fwd(FwdNexthop, 2)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 16, 128'h0B01_0000, lk_fwd(FwdNexthop, 3)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 32, 128'h2001_0DB9 << 96, lk_fwd(FwdNexthop, 4)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 48, 128'h2001_0DB9_0001 << 80, lk_fwd(FwdNexthop, 5)));
  void'(rt_op(OpRouteAdd, 1, FamilyV4, 24, 128'h0A01_0200, lk_fwd(FwdNexthop, 6)));
  void'(rt_op(OpRouteAdd, 1, FamilyV6, 48, 128'h2001_0DB8_0001 << 80, lk_fwd(FwdNexthop, 7)));
  rt_run("routes that stay");
  rt_stream_start();
  repeat (300) @(posedge clk_i);
  for (int round = 0; round < 2; round++) begin
    // Frees of earlier commits leave limbo within a drain mark
    repeat (1000) @(posedge clk_i);
    rt_pool_read(alloc_a, free_a, leak_a);
    lk_reg_read(RtRegRouteLeak, leak_before);
    rt_reclaim_subtree((round == 0) ? 40 : 8);
    repeat (500) @(posedge clk_i);
    void'(rt_op(OpRoutePrune, 0, FamilyV4, 8, 128'h0A00_0000));
    void'(rt_op(OpRoutePrune, 0, FamilyV6, 32, 128'h2001_0DB8 << 96));
    rt_run("prunes of the subtrees");
    rt_after_reclaim("a command behind the prunes");
    repeat (1000) @(posedge clk_i);
    rt_pool_read(alloc_b, free_b, leak_b);
    for (int p = 0; p < int'(PoolCount); p++) begin
      lk_check(alloc_a[p] == alloc_b[p] && free_a[p] == free_b[p] && leak_a[p] == leak_b[p],
               $sformatf(
               "reclaim: round %0d, pool %0d went from %0d/%0d/%0d to %0d/%0d/%0d allocated/free/leaked",
               round,
               p,
               alloc_a[p],
               free_a[p],
               leak_a[p],
               alloc_b[p],
               free_b[p],
               leak_b[p]
               ));
    end
    lk_reg_read(RtRegRouteLeak, leak_after);
    lk_check(leak_after == leak_before, $sformatf(
             "reclaim: round %0d, ROUTE_LEAK went from %0d to %0d", round, leak_before, leak_after));
  end
  rt_sweep("after the prunes");
  rt_stream_stop();
  vsb_report("reclaim");
  lk_require(RsnNone, 500, "reclaim");
endtask

// ---------------------------------------------------------------------------
// Commits close together
// ---------------------------------------------------------------------------

// DR-1: a route's delete and, at once, a fenced rewrite of the next hop it named
task automatic body_route_dr1();
  int unsigned  hop_index;
  gbl_nexthop_t fresh;
  int           version;
  rt_setup();
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 8, 128'h0A00_0000, lk_fwd(FwdNexthop, 2)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 32, 128'h2001_0DB8 << 96, lk_fwd(FwdNexthop, 2)));
  rt_run("covering routes");
  rt_pool.delete();
  rt_pool_add(0, FamilyV4, 24, 128'h0A01_0200);
  rt_pool_add(0, FamilyV6, 48, 128'h2001_0DB8_0001 << 80);
  rt_stream_start();
  for (int round = 0; round < 24; round++) begin
    hop_index = 50 + round % 2;
    void'(rt_op(
        OpRouteAdd,
        0,
        round % 4 < 2 ? FamilyV4 : FamilyV6,
        round % 4 < 2 ? 24 : 48,
        round % 4 < 2 ? 128'h0A01_0200 : 128'h2001_0DB8_0001 << 80,
        lk_fwd(
            FwdNexthop, hop_index)
    ));
    rt_run("route to the next hop");
    repeat ($urandom_range(200, 60)) @(posedge clk_i);
    void'(rt_op(
        OpRouteDelete,
        0,
        round % 4 < 2 ? FamilyV4 : FamilyV6,
        round % 4 < 2 ? 24 : 48,
        round % 4 < 2 ? 128'h0A01_0200 : 128'h2001_0DB8_0001 << 80
    ));
    fresh   = lk_hop($urandom_range(PortCount - 1), $urandom, $urandom);
    version = lk_model.begin_change();
    lk_model.set_nexthop(hop_index, fresh);
    lk_queue_cmd(OpNexthopWrite, 40'(hop_index), 1, {128'b0, 64'(fresh)}, StOk, version);
    lk_cmd_q[$].fence = 1'b1;
    rt_run("delete, then the next hop rewritten");
    repeat ($urandom_range(200, 60)) @(posedge clk_i);
  end
  rt_stream_stop();
  vsb_report("DR-1");
  rt_require_spanning(100, "DR-1");
endtask

// Two commits inside one lookup's flight: a deeper add, then an in-place
// modify of the route above it
task automatic body_route_commit_pair();
  bit [127:0] addr;
  rt_setup();
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_0200, lk_fwd(FwdNexthop, 1)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 48, 128'h2001_0DB8_0001 << 80, lk_fwd(FwdNexthop, 1)));
  rt_run("routes to modify");
  rt_pool.delete();
  rt_pool_add(0, FamilyV4, 24, 128'h0A01_0200);
  rt_pool_add(0, FamilyV6, 48, 128'h2001_0DB8_0001 << 80);
  rt_stream_start();
  for (int round = 0; round < 40; round++) begin
    for (int f = 0; f < 2; f++) begin
      addr = lk_inside(f, f ? 48 : 24, f ? 128'h2001_0DB8_0001 << 80 : 128'h0A01_0200);
      void'(rt_op(OpRouteAdd, 0, f, ref_trie_max_len(f), addr, rt_random_fwd()));
      void'(rt_op(OpRouteModify, 0, f, f ? 48 : 24, addr, rt_random_fwd()));
      rt_run("deeper add, then in-place modify");
      void'(rt_op(OpRouteDelete, 0, f, ref_trie_max_len(f), addr));
      void'(rt_op(OpRouteModify, 0, f, f ? 48 : 24, addr, rt_random_fwd()));
    end
    rt_run("deeper delete, then in-place modify");
    repeat ($urandom_range(100, 20)) @(posedge clk_i);
  end
  rt_stream_stop();
  vsb_report("commit pairs");
  rt_require_spanning(100, "commit pairs");
endtask

// The versioned check itself, on next-hop writes the dispatcher executes: the
// trie is a raw image, and every key in flight across a write must see the
// old or the new next hop
task automatic body_route_versions_nexthop();
  gbl_nexthop_t fresh;
  int           version;
  int unsigned  index;
  rt_setup();
  lk_use_image = 1'b1;
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 1));
  lk_model.add_route(0, FamilyV4, 8, 128'h0A00_0000, lk_fwd(FwdNexthop, 2));
  lk_model.add_route(0, FamilyV4, 16, 128'h0A01_0000, lk_fwd(FwdUnderlay, 1));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdNexthop, 3));
  lk_model.add_route(0, FamilyV6, 32, 128'h2001_0DB8 << 96, lk_fwd(FwdNexthop, 4));
  lk_load("trie image");
  rt_pool_add(0, FamilyV4, 0, '0);
  rt_pool_add(0, FamilyV4, 8, 128'h0A00_0000);
  rt_pool_add(0, FamilyV4, 16, 128'h0A01_0000);
  rt_pool_add(0, FamilyV6, 0, '0);
  rt_pool_add(0, FamilyV6, 32, 128'h2001_0DB8 << 96);
  rt_stream_start();
  for (int round = 0; round < 60; round++) begin
    for (int n = 0; n < 4; n++) begin
      index   = (n < 2) ? $urandom_range(4, 1) : $urandom_range(64, 1);
      fresh   = lk_hop($urandom_range(PortCount - 1), $urandom, $urandom);
      version = lk_model.begin_change();
      lk_model.set_nexthop(index, fresh);
      lk_queue_cmd(OpNexthopWrite, 40'(index), 1, {128'b0, 64'(fresh)}, StOk, version);
    end
    rt_run("next-hop writes");
    repeat ($urandom_range(60)) @(posedge clk_i);
  end
  rt_stream_stop();
  vsb_report("next-hop versions");
  rt_require_spanning(100, "next-hop versions");
  lk_check(vsb_saw_newer > 0 && vsb_saw_older > 0,
           "next-hop versions: keys in flight must have seen both the older and the newer state");
endtask

// ---------------------------------------------------------------------------
// Update rate
// ---------------------------------------------------------------------------

// Internet-like prefixes in four VRFs, IPv4 four to one
function automatic void rt_table_prefix(int unsigned n, output int unsigned vrf, output bit family,
                                        output int unsigned len, output bit [127:0] addr);
  vrf = n % 4;
  family = (n % 5 == 4);
  len = rt_random_len(family);
  addr = rt_cluster_addr(vrf, family, len);
endfunction

task automatic body_route_update_rate();
  int unsigned         prefixes;
  int unsigned         updates;
  int unsigned         vrf;
  bit                  family;
  int unsigned         len;
  bit          [127:0] addr;
  rt_prefix_t          victim;
  int unsigned         adds;
  int unsigned         deletes;
  int unsigned         modifies;
  longint              first_cycle;
  longint              last_cycle;
  longint              keys_first;
  longint              keys_last;
  longint              clocks;
  real                 per_update;
  real                 kilo_per_second;
  real                 lookup_rate;
  int unsigned         attempts;
  int unsigned         pick;

  rt_setup();
  if (!$value$plusargs("RT_PREFIXES=%d", prefixes)) prefixes = (VrfCount < 1024) ? 5000 : 12000;
  if (!$value$plusargs("RT_UPDATES=%d", updates)) updates = (VrfCount < 1024) ? 2000 : 3000;
  rt_stream_start();

  // Load under lookups, in batches
  attempts = 0;
  while (rt_live.size() < prefixes && attempts < 4 * prefixes) begin
    rt_table_prefix(attempts, vrf, family, len, addr);
    attempts++;
    if (lk_model.route_exists(VrfWidth'(vrf), family, len, addr)) continue;
    void'(rt_op(OpRouteAdd, vrf, family, len, addr, rt_random_fwd()));
    if (lk_cmd_q.size() == 256) rt_run("loading the table");
  end
  rt_run("loading the table");
  tb_info($sformatf("update rate: %0d prefixes loaded", rt_live.size()));
  repeat (500) @(posedge clk_i);

  // The trace: adds of new prefixes, deletes and modifies of loaded ones
  adds = 0;
  deletes = 0;
  modifies = 0;
  for (int n = 0; n < int'(updates); n++) begin
    pick = $urandom_range(99);
    case (pick) inside
      [0 : 39]: begin
        do begin
          rt_table_prefix($urandom, vrf, family, len, addr);
        end while (lk_model.route_exists(
            VrfWidth'(vrf), family, len, addr
        ));
        void'(rt_op(OpRouteAdd, vrf, family, len, addr, rt_random_fwd()));
        adds++;
      end
      [40 : 74]: begin
        victim = rt_live[$urandom_range(rt_live.size()-1)];
        void'(rt_op(OpRouteDelete, victim.vrf, victim.family, victim.len, victim.addr));
        deletes++;
      end
      default: begin
        victim = rt_live[$urandom_range(rt_live.size()-1)];
        void'(rt_op(
            OpRouteModify, victim.vrf, victim.family, victim.len, victim.addr, rt_random_fwd()
        ));
        modifies++;
      end
    endcase
  end
  keys_first = keys_accepted;
  rt_run("update trace");
  keys_last   = keys_accepted;
  first_cycle = lk_cmd_first_cycle;
  last_cycle  = lk_cmd_last_cycle;
  rt_sweep("after the trace");
  rt_stream_stop();

  clocks = last_cycle - first_cycle;
  per_update = real'(clocks) / real'(updates);
  kilo_per_second = real'(updates) * ClockMhz * 1000.0 / real'(clocks);
  lookup_rate = real'(keys_last - keys_first) / real'(clocks);
  $display(
      "UPDATES %s build: %0d route updates (%0d add, %0d delete, %0d modify) over %0d prefixes in %0d clocks = %0.1f clocks per update, %0.1f K updates/s at %0.0f MHz (target at least %0.0f K/s, at most %0d clocks per update); lookups %0.4f per clock = %0.1f M/s meanwhile (target %0.1f), %0d keys accepted, %0d results, latency %0d to %0d clocks (target at most %0d)",
      (VrfCount < 1024) ? "small" : "large", updates, adds, deletes, modifies, rt_live.size(),
      clocks, per_update, kilo_per_second, ClockMhz, RtUpdateTarget, RtUpdateClocksMax,
      lookup_rate, lookup_rate * ClockMhz, TargetMlps, keys_accepted, results_done,
      lat_min[0] < lat_min[1] || lat_min[1] < 0 ? lat_min[0] : lat_min[1],
      lat_max[0] > lat_max[1] ? lat_max[0] : lat_max[1], TargetLatencyMax);
  vsb_report("update rate");
  lk_check(per_update <= real'(RtUpdateClocksMax), $sformatf(
           "update rate: %0.1f clocks per update, target at most %0d", per_update, RtUpdateClocksMax
           ));
  lk_check(lookup_rate >= TargetRate - 0.002, $sformatf(
           "update rate: lookups at %0.4f per clock during the trace, target %0.4f",
           lookup_rate,
           TargetRate
           ));
  lk_check(keys_accepted == results_done, $sformatf(
           "update rate: %0d keys accepted and %0d results", keys_accepted, results_done));
endtask

// ---------------------------------------------------------------------------
// Dependent commands back to back
// ---------------------------------------------------------------------------

function automatic rt_prefix_t rt_prefix(int unsigned vrf, bit family, int unsigned len,
                                         bit [127:0] addr);
  rt_prefix_t prefix;
  prefix.vrf = vrf;
  prefix.family = family;
  prefix.len = len;
  prefix.addr = ref_prefix_mask(family, len, addr);
  return prefix;
endfunction

// A command whose prefix the stream aims at while it is in flight
function automatic gbl_status_e rt_track_op(logic [7:0] opcode, int unsigned vrf, bit family,
                                            int unsigned len, bit [127:0] addr, gbl_fwd_t fwd = '0);
  rt_track_q.push_back(rt_prefix(vrf, family, len, addr));
  return rt_op(opcode, vrf, family, len, addr, fwd);
endfunction

// Prefix lengths held by the node of a level: its internal prefixes, and on
// the family's last level the full-length ones too
function automatic int rt_level_first(bit family, int unsigned level);
  int first;
  first = int'(level * Stride) - int'(ref_pad(family));
  return (first < 0) ? 0 : first;
endfunction

function automatic int rt_level_last(bit family, int unsigned level);
  if (level >= ref_last_level(family)) return int'(ref_trie_max_len(family));
  return int'(level * Stride + Stride - 1) - int'(ref_pad(family));
endfunction

function automatic int unsigned rt_level_of(bit family, int unsigned len);
  int unsigned level;
  level = (len + ref_pad(family)) / Stride;
  return (level > ref_last_level(family)) ? ref_last_level(family) : level;
endfunction

// An address bit, counted from the first, that the stride of a level consumes
function automatic int unsigned rt_level_bit(bit family, int unsigned level, int unsigned least);
  int first;
  int last;
  first = rt_level_first(family, level);
  last  = int'(level * Stride + Stride - 1) - int'(ref_pad(family));
  if (last > int'(ref_trie_max_len(family)) - 1) last = int'(ref_trie_max_len(family)) - 1;
  if (first < int'(least)) first = int'(least);
  if (first > last) first = last;
  return $urandom_range(last, first);
endfunction

function automatic bit rt_present(rt_prefix_t prefix);
  return lk_model.route_exists(VrfWidth'(prefix.vrf), prefix.family, prefix.len, prefix.addr);
endfunction

// Every route the model holds, deleted back to back in random order
task automatic rt_delete_all(input string what);
  rt_prefix_t doomed[$];
  doomed = rt_live;
  doomed.shuffle();
  foreach (doomed[i]) begin
    void'(rt_track_op(
        OpRouteDelete, doomed[i].vrf, doomed[i].family, doomed[i].len, doomed[i].addr
    ));
    if (i % 128 == 127) rt_run(what);
  end
  rt_run(what);
  lk_check(rt_live.size() == 0, $sformatf("%s: %0d routes left", what, rt_live.size()));
endtask

// With every route gone and limbo drained, the result memory holds what it
// held after initialization and nothing has leaked. Deletes leave their nodes
// in place, so the node banks keep the emptied paths, and only their units
// are checked to add up.
task automatic rt_check_pools_empty(input string what);
  longint        allocated[PoolCount];
  longint        free     [PoolCount];
  longint        leaked   [PoolCount];
  logic   [31:0] value;
  repeat (1000) @(posedge clk_i);
  rt_pool_read(allocated, free, leaked);
  for (int p = 0; p < int'(PoolCount); p++) begin
    lk_check((p != int'(PoolResult) || allocated[p] == 0)
             && allocated[p] + free[p] == rt_pool_units[p] && leaked[p] == 0, $sformatf(
             "%s: pool %0d allocated %0d free %0d leaked %0d of %0d",
             what,
             p,
             allocated[p],
             free[p],
             leaked[p],
             rt_pool_units[p]
             ));
  end
  lk_reg_read(RtRegRouteLeak, value);
  lk_check(value == 0, $sformatf("%s: ROUTE_LEAK %0d", what, value));
endtask

task automatic rt_dependent_checks(input string what, input int unsigned spanning);
  vsb_report(what);
  tb_info($sformatf(
          "%s: %0d commands; status ok %0d, exists %0d, not found %0d",
          what,
          lk_cmd_done,
          rt_status_count(
              StOk
          ),
          rt_status_count(
              StExists
          ),
          rt_status_count(
              StNotFound
          )
          ));
  rt_require_spanning(spanning, what);
  lk_check(vsb_saw_newer > 0 && vsb_saw_older > 0, $sformatf(
           "%s: keys in flight must have seen both the older and the newer state", what));
  lk_require(RsnNone, 500, what);
endtask

// A prefix, then at once a longer one in its node and one in the next
// level's node, which turns the new leaf into a full node
task automatic body_route_dependent_convert();
  int unsigned         rounds;
  bit                  family;
  int unsigned         vrf;
  int unsigned         level;
  int unsigned         len_p;
  int unsigned         len_q;
  int unsigned         len_r;
  bit          [127:0] addr_p;
  bit          [127:0] addr_q;
  bit          [127:0] addr_r;
  bit          [127:0] addr_s;
  rt_loc_t             loc;
  rt_prefix_t          doomed    [$];
  int unsigned         converted;

  rt_setup();
  if (!$value$plusargs("RT_ROUNDS=%d", rounds)) rounds = 48;
  // VRF 0 holds neighbours, so some paths branch off nodes in use
  for (int n = 0; n < 40; n++) begin
    family = n % 2;
    len_p  = rt_random_len(family);
    void'(rt_track_op(
        OpRouteAdd, 0, family, len_p, rt_cluster_addr(0, family, len_p), rt_random_fwd()
    ));
  end
  rt_run("neighbours");
  rt_track_on = 1'b1;
  rt_stream_start();
  converted = 0;
  for (int round = 0; round < int'(rounds); round++) begin
    family = round % 2;
    vrf = (round / 2) % 4;
    level = $urandom_range(ref_last_level(family) - 1, 1);
    len_p = $urandom_range(rt_level_last(family, level) - 1, rt_level_first(family, level));
    len_q = $urandom_range(rt_level_last(family, level), len_p + 1);
    len_r = $urandom_range(rt_level_last(family, level + 1), rt_level_first(family, level + 1));
    addr_p = (vrf == 0) ? rt_cluster_addr(0, family, len_p) : lk_random_addr(family);
    addr_q = lk_inside(family, len_p, addr_p);
    addr_r = lk_inside(family, len_p, addr_p);
    // Another child of the prefix's node
    addr_s = lk_diverge(family, rt_level_bit(family, level, len_p), addr_r);
    doomed.delete();
    doomed.push_back(rt_prefix(vrf, family, len_p, addr_p));
    doomed.push_back(rt_prefix(vrf, family, len_q, addr_q));
    doomed.push_back(rt_prefix(vrf, family, len_r, addr_r));
    rt_pool_add(vrf, family, len_p, addr_p);
    case (round % 4)
      0: begin
        void'(rt_track_op(OpRouteAdd, vrf, family, len_p, addr_p, rt_random_fwd()));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_q, addr_q, rt_random_fwd()));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_r, addr_r, rt_random_fwd()));
      end
      1: begin
        void'(rt_track_op(OpRouteAdd, vrf, family, len_p, addr_p, rt_random_fwd()));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_r, addr_r, rt_random_fwd()));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_q, addr_q, rt_random_fwd()));
      end
      2: begin
        void'(rt_track_op(OpRouteAdd, vrf, family, len_p, addr_p, rt_random_fwd()));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_r, addr_r, rt_random_fwd()));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_r, addr_s, rt_random_fwd()));
        void'(rt_track_op(OpRouteModify, vrf, family, len_p, addr_p, rt_random_fwd()));
        doomed.push_back(rt_prefix(vrf, family, len_r, addr_s));
      end
      default: begin
        // The prefix's leaf is in place before the pair arrives
        void'(rt_track_op(OpRouteAdd, vrf, family, len_p, addr_p, rt_random_fwd()));
        rt_run("prefix alone");
        repeat ($urandom_range(120, 20)) @(posedge clk_i);
        void'(rt_track_op(OpRouteAdd, vrf, family, len_q, addr_q, rt_random_fwd()));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_r, addr_r, rt_random_fwd()));
        void'(rt_track_op(OpRouteModify, vrf, family, len_q, addr_q, rt_random_fwd()));
      end
    endcase
    rt_run("prefix, then longer ones in its node and the next");
    repeat ($urandom_range(100, 10)) @(posedge clk_i);

    // The prefix's node now has a child on the longer prefix's path
    rt_find(vrf, family, addr_r, level + 1, loc);
    lk_check(loc.found, $sformatf(
             "dependent convert: round %0d, no level-%0d node under /%0d for the /%0d of family %0d",
             round,
             level + 1,
             len_p,
             len_r,
             family
             ));
    if (loc.found) converted++;

    // Taken apart again back to back, in random order
    doomed.shuffle();
    foreach (doomed[i]) begin
      void'(rt_track_op(OpRouteDelete, doomed[i].vrf, doomed[i].family, doomed[i].len,
                        doomed[i].addr));
    end
    rt_run("prefixes deleted back to back");
    repeat ($urandom_range(100, 10)) @(posedge clk_i);
  end
  rt_sweep("dependent convert, final state");
  rt_delete_all("dependent convert, every route deleted");
  rt_stream_stop();
  rt_check_pools_empty("dependent convert");
  tb_info($sformatf("dependent convert: %0d of %0d rounds reached the next level", converted, rounds
          ));
  rt_dependent_checks("dependent convert", 200);
endtask

// The only prefix of a deep path deleted, then at once a prefix added under
// the same path
task automatic body_route_dependent_collapse();
  int unsigned         rounds;
  bit                  family;
  int unsigned         vrf;
  int unsigned         top;
  int unsigned         last_level;
  int unsigned         keep;
  int unsigned         len_t;
  int unsigned         len_u;
  int unsigned         split;
  bit          [127:0] addr;
  bit          [127:0] addr_u;
  rt_prefix_t          anchor;
  rt_prefix_t          added      [$];
  rt_loc_t             loc;
  bit                  has_anchor;
  int unsigned         found;

  rt_setup();
  if (!$value$plusargs("RT_ROUNDS=%d", rounds)) rounds = 60;
  rt_track_on = 1'b1;
  rt_stream_start();
  found = 0;
  for (int round = 0; round < int'(rounds); round++) begin
    family = round % 2;
    vrf = 1 + (round / 2) % 4;
    top = ref_trie_max_len(family);
    last_level = ref_last_level(family);
    len_t = $urandom_range(top, rt_level_first(family, last_level - 1));
    addr = lk_random_addr(family);
    rt_pool_add(vrf, family, len_t, addr);

    // The level whose node survives: a covering prefix in it, another branch
    // below it, or nothing but the root. A shorter prefix added after the
    // delete must still lie below that node.
    keep = $urandom_range(last_level - 2);
    if (round % 5 == 1 || round % 5 == 4) keep = $urandom_range(rt_level_of(family, len_t - 1) - 1);
    has_anchor = (round % 3 != 2) || (keep != 0);
    if (round % 3 == 0) begin
      anchor = rt_prefix(
          vrf,
          family,
          $urandom_range(
              rt_level_last(family, keep), rt_level_first(family, keep)
          ),
          addr
      );
    end else begin
      split = rt_level_bit(family, keep, 0);
      anchor =
          rt_prefix(vrf, family, $urandom_range(top, split + 1), lk_diverge(family, split, addr));
    end
    if (has_anchor) begin
      void'(rt_track_op(OpRouteAdd, vrf, family, anchor.len, anchor.addr, rt_random_fwd()));
      rt_pool_add(vrf, family, anchor.len, anchor.addr);
    end
    void'(rt_track_op(OpRouteAdd, vrf, family, len_t, addr, rt_random_fwd()));
    rt_run("deep path");
    repeat ($urandom_range(200, 40)) @(posedge clk_i);

    // Delete, then at once an add on the same path
    added = {};
    void'(rt_track_op(OpRouteDelete, vrf, family, len_t, addr));
    case (round % 5)
      0: begin
        len_u  = len_t;
        addr_u = lk_inside(family, len_t, addr);
      end
      1: begin
        len_u  = $urandom_range(len_t - 1, rt_level_first(family, keep + 1));
        addr_u = addr;
      end
      2: begin
        len_u  = len_t;
        addr_u = lk_diverge(family, len_t - 1, addr);
      end
      3: begin
        len_u  = top;
        addr_u = lk_inside(family, len_t, addr);
      end
      default: begin
        len_u  = $urandom_range(len_t - 1, rt_level_first(family, keep + 1));
        addr_u = addr;
      end
    endcase
    void'(rt_track_op(OpRouteAdd, vrf, family, len_u, addr_u, rt_random_fwd()));
    added.push_back(rt_prefix(vrf, family, len_u, addr_u));
    rt_pool_add(vrf, family, len_u, addr_u);
    if (round % 5 == 4) begin
      // A third and a fourth command on the path
      void'(rt_track_op(OpRouteAdd, vrf, family, len_t, addr, rt_random_fwd()));
      void'(rt_track_op(OpRouteDelete, vrf, family, len_u, addr_u));
      added.push_back(rt_prefix(vrf, family, len_t, addr));
    end
    rt_run("delete of a deep path, then an add under it");
    repeat ($urandom_range(100, 10)) @(posedge clk_i);

    // The node that holds the new prefix hangs on its path
    rt_find(vrf, family, added[$].addr, rt_level_of(family, added[$].len), loc);
    lk_check(loc.found, $sformatf(
             "dependent collapse: round %0d, no level-%0d node for the new /%0d of family %0d",
             round,
             rt_level_of(
                 family, added[$].len
             ),
             added[$].len,
             family
             ));
    if (loc.found) found++;

    rt_delete_all("round taken apart");
    repeat ($urandom_range(100, 10)) @(posedge clk_i);
  end
  rt_stream_stop();
  rt_check_pools_empty("dependent collapse");
  tb_info($sformatf(
          "dependent collapse: the new prefix's node found in %0d of %0d rounds", found, rounds));
  rt_dependent_checks("dependent collapse", 200);
endtask

// Prefixes around a target that share its nodes
function automatic void rt_siblings(rt_prefix_t target, ref rt_prefix_t siblings[$]);
  int unsigned top;
  int unsigned level;
  int unsigned first_bit;
  top = ref_trie_max_len(target.family);
  level = rt_level_of(target.family, target.len);
  first_bit = rt_level_first(target.family, level);
  siblings = {};
  if (target.len > 0) begin
    siblings.push_back(rt_prefix(
                       target.vrf,
                       target.family,
                       target.len,
                       lk_diverge(
                           target.family, target.len - 1, target.addr)
                       ));
    siblings.push_back(rt_prefix(target.vrf, target.family, target.len - 1, target.addr));
  end
  if (target.len > first_bit + 1) begin
    siblings.push_back(rt_prefix(
                       target.vrf,
                       target.family,
                       target.len,
                       lk_diverge(
                           target.family, $urandom_range(target.len - 2, first_bit), target.addr)
                       ));
  end
  if (target.len < top) begin
    siblings.push_back(
        rt_prefix(
        target.vrf, target.family, target.len + 1, lk_inside(target.family, target.len, target.addr)
        ));
    siblings.push_back(
        rt_prefix(target.vrf, target.family, top, lk_inside(target.family, target.len, target.addr)
        ));
  end
  if (level < ref_last_level(target.family)) begin
    siblings.push_back(rt_prefix(
                       target.vrf,
                       target.family,
                       rt_level_first(
                           target.family, level + 1
                       ),
                       lk_inside(
                           target.family, target.len, target.addr)
                       ));
  end
endfunction

// Add and delete of one prefix on consecutive commands, many times over in
// one burst, between commands on prefixes that share its nodes
task automatic body_route_dependent_flap();
  int unsigned targets;
  int unsigned repeats;
  int          lengths [$];
  rt_prefix_t  target;
  rt_prefix_t  siblings[$];
  rt_prefix_t  sibling;
  int unsigned len;
  bit          family;
  int unsigned vrf;
  int unsigned choice;
  int unsigned others;

  rt_setup();
  if (!$value$plusargs("RT_ROUNDS=%d", targets)) targets = 16;
  if (!$value$plusargs("RT_REPEATS=%d", repeats)) repeats = 12;
  // A populated neighbourhood in VRFs 0 to 2
  for (int n = 0; n < 60; n++) begin
    family = n % 2;
    len = rt_random_len(family);
    void'(rt_track_op(
        OpRouteAdd, n % 3, family, len, rt_cluster_addr(n % 3, family, len), rt_random_fwd()
    ));
  end
  rt_run("neighbourhood");
  rt_track_on = 1'b1;
  rt_stream_start();
  for (int t = 0; t < int'(targets); t++) begin
    family = t % 2;
    vrf = t % 3;
    rt_boundary_lengths(family, lengths);
    len = lengths[$urandom_range(lengths.size()-1)];
    target = rt_prefix(vrf, family, len, rt_cluster_addr(vrf, family, len));
    rt_siblings(target, siblings);
    rt_pool_add(vrf, family, len, target.addr);
    foreach (siblings[i]) rt_pool_add(vrf, family, siblings[i].len, siblings[i].addr);

    // Some of the siblings are there before the burst
    foreach (siblings[i]) begin
      if (i % 2 == 0 && !rt_present(siblings[i]))
        void'(rt_track_op(
            OpRouteAdd, vrf, family, siblings[i].len, siblings[i].addr, rt_random_fwd()
        ));
    end
    if (rt_present(target)) void'(rt_track_op(OpRouteDelete, vrf, family, len, target.addr));
    rt_run("siblings before the burst");
    repeat ($urandom_range(100, 20)) @(posedge clk_i);

    for (int r = 0; r < int'(repeats); r++) begin
      void'(rt_track_op(
          OpRouteAdd, vrf, family, len, lk_inside(family, len, target.addr), rt_random_fwd()
      ));
      void'(rt_track_op(OpRouteDelete, vrf, family, len, lk_inside(family, len, target.addr)));
      if (r == 3) begin
        // Repeated add and delete
        void'(rt_track_op(OpRouteAdd, vrf, family, len, target.addr, rt_random_fwd()));
        void'(rt_track_op(OpRouteAdd, vrf, family, len, target.addr, rt_random_fwd()));
        void'(rt_track_op(OpRouteDelete, vrf, family, len, target.addr));
        void'(rt_track_op(OpRouteDelete, vrf, family, len, target.addr));
      end
      others = $urandom_range(2, 1);
      for (int s = 0; s < int'(others); s++) begin
        sibling = siblings[$urandom_range(siblings.size()-1)];
        choice  = $urandom_range(99);
        if (!rt_present(sibling))
          void'(rt_track_op(OpRouteAdd, vrf, family, sibling.len, sibling.addr, rt_random_fwd()));
        else if (choice < 50)
          void'(rt_track_op(OpRouteDelete, vrf, family, sibling.len, sibling.addr));
        else
          void'(rt_track_op(
              OpRouteModify, vrf, family, sibling.len, sibling.addr, rt_random_fwd()
          ));
      end
    end
    // The burst ends with the target in place
    void'(rt_track_op(OpRouteAdd, vrf, family, len, target.addr, rt_random_fwd()));
    rt_run("add and delete burst");
    repeat ($urandom_range(100, 20)) @(posedge clk_i);
  end
  rt_sweep("dependent flap, final state");
  rt_delete_all("dependent flap, every route deleted");
  rt_stream_stop();
  rt_check_pools_empty("dependent flap");
  lk_check(
      rt_status_count(StExists) >= int'(targets) && rt_status_count(StNotFound) >= int'(targets),
      "dependent flap: every burst's repeated add and delete must complete exists and not found");
  rt_dependent_checks("dependent flap", 200);
endtask

// Modify, delete and add of one prefix back to back, on nested prefixes of
// every boundary length
task automatic body_route_dependent_modify();
  int unsigned         rounds;
  int                  lengths[$];
  bit          [127:0] chain  [2];
  int unsigned         len_a;
  int unsigned         len_b;
  bit                  family;
  int unsigned         vrf;

  rt_setup();
  if (!$value$plusargs("RT_ROUNDS=%d", rounds)) rounds = 60;
  vrf = 0;
  for (int f = 0; f < 2; f++) begin
    chain[f] = lk_random_addr(f);
    rt_boundary_lengths(f, lengths);
    foreach (lengths[i]) begin
      void'(rt_track_op(OpRouteAdd, vrf, f, lengths[i], chain[f], rt_random_fwd()));
      // A neighbour at every other length
      if (i % 2 == 1)
        void'(rt_track_op(
            OpRouteAdd, vrf, f, lengths[i], lk_diverge(f, lengths[i] - 1, chain[f]), rt_random_fwd()
        ));
    end
  end
  rt_run("nested prefixes");
  rt_track_on = 1'b1;
  rt_stream_start();
  for (int round = 0; round < int'(rounds); round++) begin
    family = round % 2;
    rt_boundary_lengths(family, lengths);
    len_a = lengths[$urandom_range(lengths.size()-1)];
    len_b = lengths[$urandom_range(lengths.size()-1)];
    case ((round / 2) % 4)
      0: begin
        // One prefix after the other
        void'(rt_track_op(OpRouteModify, vrf, family, len_a, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteDelete, vrf, family, len_a, chain[family]));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_a, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteModify, vrf, family, len_b, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteDelete, vrf, family, len_b, chain[family]));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_b, chain[family], rt_random_fwd()));
      end
      1: begin
        // Two prefixes of one path interleaved
        void'(rt_track_op(OpRouteModify, vrf, family, len_a, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteModify, vrf, family, len_b, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteDelete, vrf, family, len_a, chain[family]));
        void'(rt_track_op(OpRouteDelete, vrf, family, len_b, chain[family]));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_a, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_b, chain[family], rt_random_fwd()));
      end
      2: begin
        // A modify right after the add
        void'(rt_track_op(OpRouteModify, vrf, family, len_a, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteDelete, vrf, family, len_a, chain[family]));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_a, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteModify, vrf, family, len_a, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteModify, vrf, family, len_a, chain[family], rt_random_fwd()));
      end
      default: begin
        // A modify of the deleted prefix finds nothing
        void'(rt_track_op(OpRouteModify, vrf, family, len_a, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteDelete, vrf, family, len_a, chain[family]));
        void'(rt_track_op(OpRouteModify, vrf, family, len_a, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_a, chain[family], rt_random_fwd()));
        void'(rt_track_op(OpRouteDelete, vrf, family, len_a, chain[family]));
        void'(rt_track_op(OpRouteAdd, vrf, family, len_a, chain[family], rt_random_fwd()));
      end
    endcase
    rt_run("modify, delete and add back to back");
    repeat ($urandom_range(100)) @(posedge clk_i);
  end
  rt_sweep("dependent modify, final state");
  rt_delete_all("dependent modify, every route deleted");
  rt_stream_stop();
  rt_check_pools_empty("dependent modify");
  lk_check(rt_status_count(StNotFound) > 0,
           "dependent modify: no modify of a just deleted prefix completed not found");
  rt_dependent_checks("dependent modify", 200);
endtask

// Random commands over a few /16s of one VRF in both families, each often on
// the path of the one before
bit [127:0] rt_region_anchor[2][$];

function automatic bit [127:0] rt_region_addr(bit family, int unsigned len);
  bit [127:0] anchor;
  anchor = rt_region_anchor[family][$urandom_range(rt_region_anchor[family].size()-1)];
  if (len <= 16) return anchor;
  return lk_inside(family, $urandom_range(len, 16), anchor);
endfunction

// Stride and node boundaries of the right-aligned layout and their
// neighbours, now and then any length, now and then one that covers a /16
function automatic int unsigned rt_region_len(bit family);
  int          lengths[$];
  int unsigned choice;
  int unsigned pick;
  choice = $urandom_range(99);
  if (choice < 8) return $urandom_range(15, 8);
  if (choice < 25) return $urandom_range(ref_trie_max_len(family), 16);
  rt_boundary_lengths(family, lengths);
  do pick = lengths[$urandom_range(lengths.size()-1)]; while (pick < 16);
  return pick;
endfunction

function automatic rt_prefix_t rt_region_next(rt_prefix_t previous, bit have_previous,
                                              int unsigned vrf);
  int unsigned choice;
  int unsigned top;
  int unsigned delta;
  int unsigned len;
  bit          family;
  choice = $urandom_range(99);
  if (have_previous && choice < 55) begin
    family = previous.family;
    top = ref_trie_max_len(family);
    if (choice < 15) return previous;
    if (choice < 35) begin
      // Above or below it on its path
      delta = $urandom_range(Stride, 1);
      if ($urandom_range(1) && previous.len + delta <= top)
        return rt_prefix(
            vrf, family, previous.len + delta, lk_inside(family, previous.len, previous.addr)
        );
      len = (previous.len > delta + 8) ? previous.len - delta : 8;
      return rt_prefix(vrf, family, len, previous.addr);
    end
    // A sibling in its node
    if (previous.len <= 16) return previous;
    delta = rt_level_bit(family, rt_level_of(family, previous.len - 1), 16);
    if (delta > previous.len - 1) delta = previous.len - 1;
    return rt_prefix(vrf, family, previous.len, lk_diverge(family, delta, previous.addr));
  end
  if (rt_live.size() != 0 && (choice < 75 || rt_live.size() > 600))
    return rt_live[$urandom_range(rt_live.size()-1)];
  family = $urandom_range(1);
  len = rt_region_len(family);
  return rt_prefix(vrf, family, len, rt_region_addr(family, len));
endfunction

task automatic body_route_dependent_region();
  int unsigned         ops;
  int unsigned         vrf;
  rt_prefix_t          prefix;
  rt_prefix_t          previous;
  int unsigned         choice;
  int unsigned         batch;
  bit          [127:0] anchor;
  tb_lookup            last;
  longint              start;
  int unsigned         top;

  rt_setup();
  if (!$value$plusargs("RT_OPS=%d", ops)) ops = 3000;
  vrf = 5 % VrfCount;
  // Three IPv4 and two IPv6 /16s, with a few anchors in each
  for (int f = 0; f < 2; f++) begin
    rt_region_anchor[f].delete();
    for (int block = 0; block < 3 - f; block++) begin
      anchor = lk_random_addr(f);
      if (f == FamilyV4) anchor[31:24] = 8'($urandom_range(223, 11));
      else anchor[127:125] = 3'b001;
      for (int a = 0; a < 2 + f; a++) rt_region_anchor[f].push_back(lk_inside(f, 16, anchor));
    end
    rt_pool_add(vrf, f, 16, rt_region_anchor[f][0]);
  end
  rt_track_on = 1'b1;
  rt_stream_start();
  batch = 0;
  for (int n = 0; n < int'(ops); n++) begin
    prefix = rt_region_next(previous, n > 0, vrf);
    choice = $urandom_range(99);
    if (rt_present(prefix)) begin
      if (choice < 50)
        void'(rt_track_op(
            OpRouteDelete,
            vrf,
            prefix.family,
            prefix.len,
            lk_inside(
                prefix.family, prefix.len, prefix.addr)
        ));
      else if (choice < 88)
        void'(rt_track_op(
            OpRouteModify,
            vrf,
            prefix.family,
            prefix.len,
            lk_inside(
                prefix.family, prefix.len, prefix.addr
            ),
            rt_random_fwd()
        ));
      else
        void'(rt_track_op(
            OpRouteAdd, vrf, prefix.family, prefix.len, prefix.addr, rt_random_fwd()
        ));
    end else begin
      if (choice < 86)
        void'(rt_track_op(
            OpRouteAdd,
            vrf,
            prefix.family,
            prefix.len,
            lk_inside(
                prefix.family, prefix.len, prefix.addr
            ),
            rt_random_fwd()
        ));
      else if (choice < 94)
        void'(rt_track_op(OpRouteDelete, vrf, prefix.family, prefix.len, prefix.addr));
      else
        void'(rt_track_op(
            OpRouteModify, vrf, prefix.family, prefix.len, prefix.addr, rt_random_fwd()
        ));
    end
    previous = prefix;
    batch++;
    if (batch == 128) begin
      rt_run("region burst");
      batch = 0;
    end
  end
  rt_run("region burst");
  tb_info($sformatf("dependent region: %0d routes in place after the burst", rt_live.size()));

  // Final sweep: inside every route, in its other branch and just beside it
  rt_sweep("dependent region, final state");
  last = null;
  foreach (rt_live[i]) begin
    top = ref_trie_max_len(rt_live[i].family);
    if (rt_live[i].len < top)
      last = vsb_send(
          rt_key(
              vrf, rt_live[i].family, lk_diverge(rt_live[i].family, rt_live[i].len, rt_live[i].addr)
          ),
          "other branch of a route"
      );
    if (rt_live[i].len > 0)
      last = vsb_send(
          rt_key(
              vrf,
              rt_live[i].family,
              lk_diverge(
                  rt_live[i].family, rt_live[i].len - 1, rt_live[i].addr)
          ),
          "beside a route"
      );
    while (key_q.size() > 32) @(posedge clk_i);
  end
  start = cycle;
  while (last != null && last.done_cycle < 0 && cycle - start < 200000) @(posedge clk_i);
  lk_check(last == null || last.done_cycle >= 0, "dependent region: edge sweep results missing");

  rt_delete_all("dependent region, every route deleted");
  rt_stream_stop();
  rt_check_pools_empty("dependent region");
  lk_check(rt_status_count(StExists) > 0 && rt_status_count(StNotFound) > 0,
           "dependent region: exists and not found must both occur");
  rt_dependent_checks("dependent region", 1000);
endtask

// ---------------------------------------------------------------------------
// Test list
// ---------------------------------------------------------------------------

// ---------------------------------------------------------------------------
// An odd leaf array in a whole block that held full nodes
// ---------------------------------------------------------------------------

// The high zone of the level-4 bank, where a block of 33 or more units comes
// from, is filled with rows laid out as old full nodes: good parity over the
// row, odd parity in each half and no free-record tag. A /14 then gets 33
// /20 children, which are leaves, so its array takes a whole 64-unit block
// and ends in the lower half of a row. The scrubber must find no bad row.
task automatic body_route_odd_whole_block();
  localparam int unsigned TableId = int'(TblNode0) + 4;
  word_t               word;
  logic        [ 31:0] value;
  int unsigned         rows;
  int unsigned         filled;
  longint              total;
  longint              start;
  bit          [127:0] addr;
  rt_setup();
  rows   = tb_table_rows(TableId);
  filled = 0;
  for (int unsigned row = rows - rows / 4; row < rows; row++) begin
    rt_raw_read(TableId, row, word);
    if (word != '0) continue;
    word = '0;
    for (int half = 0; half < 2; half++) begin
      logic [HalfWidth-1:0] part;
      part = {$urandom, $urandom, $urandom};
      part[0] = 1'b0;
      if (!(^part)) part[1] = !part[1];
      word[half*HalfWidth+:HalfWidth] = part;
    end
    lk_queue_raw(TableId, row, word, RawParityVerbatim);
    filled++;
  end
  lk_run_cmds("old full nodes in the level-4 bank's high zone");
  tb_info($sformatf("odd whole block: %0d rows of level 4 written as old full nodes", filled));
  rt_clear_log();
  rt_stream_start();
  for (int unsigned child = 0; child < 33; child++) begin
    addr = 128'h0A00_0000 | (128'(child) << 12);
    void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, addr, lk_fwd(FwdNexthop, 1 + child)));
    rt_pool_add(0, FamilyV4, 24, addr);
  end
  rt_run("33 leaves under one /14");
  repeat (500) @(posedge clk_i);
  rt_stream_stop();
  lk_check(rt_status_count(StOk) >= 33, $sformatf(
           "odd whole block: %0d commands completed ok", rt_status_count(StOk)));
  rt_sweep("33 leaves under one /14");

  // One scrub of every table
  total = 0;
  for (int t = 0; t < TableCount; t++) if (tb_table_built(t)) total += tb_table_rows(t);
  lk_reg_write(RegScrubInterval, 32'd1);
  start = cycle;
  while (cycle - start < 2 * total + 10000) @(posedge clk_i);
  lk_reg_write(RegScrubInterval, 32'd0);
  lk_reg_read(RegPerrCount, value);
  if (value != 0) begin
    logic [31:0] log_value;
    logic [31:0] log_addr;
    lk_reg_read(RegPerrLog, log_value);
    lk_reg_read(RegPerrAddr, log_addr);
    lk_check(1'b0, $sformatf(
             "odd whole block: the scrubber reported %0d parity errors, the first in table %0d row %0d",
             value,
             log_value[4:0],
             log_addr
             ));
  end
  vsb_report("odd whole block");
endtask

task automatic rt_finish();
  lk_outcomes();
  lk_flush_errors();
endtask

// Every test ends by reporting the errors its server requests queued
`define GBL_RT_TEST(NAME) \
  task automatic test_``NAME(); \
    body_``NAME(); \
    rt_finish(); \
  endtask \
  `GBL_TB_TEST(NAME)

`GBL_RT_TEST(route_mix)
`GBL_RT_TEST(route_odd_whole_block)
`GBL_RT_TEST(route_mix_v4)
`GBL_RT_TEST(route_mix_v6)
`GBL_RT_TEST(route_status)
`GBL_RT_TEST(route_default_alone)
`GBL_RT_TEST(route_empty_vrf)
`GBL_RT_TEST(route_add_delete)
`GBL_RT_TEST(route_boundary)
`GBL_RT_TEST(route_parity_replace)
`GBL_RT_TEST(route_parity_sibling)
`GBL_RT_TEST(route_parity_free)
`GBL_RT_TEST(route_pool_exhaust)
`GBL_RT_TEST(route_full_table)
`GBL_RT_TEST(route_reset)
`GBL_RT_TEST(route_prune)
`GBL_RT_TEST(route_reclaim)
`GBL_RT_TEST(route_dr1)
`GBL_RT_TEST(route_commit_pair)
`GBL_RT_TEST(route_update_rate)
`GBL_RT_TEST(route_versions_nexthop)
`GBL_RT_TEST(route_dependent_convert)
`GBL_RT_TEST(route_dependent_collapse)
`GBL_RT_TEST(route_dependent_flap)
`GBL_RT_TEST(route_dependent_modify)
`GBL_RT_TEST(route_dependent_region)
