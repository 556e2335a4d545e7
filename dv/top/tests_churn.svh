// Top-level tests of route memory under churn, prunes and full pools, included in tb_top

localparam int unsigned ChExactMax = 32;
localparam int unsigned ChReadWindow = 16;
localparam int unsigned ChShown = 8;

// ---------------------------------------------------------------------------
// Memory reachable from the root rows
// ---------------------------------------------------------------------------

// A node or leaf word to decode: its level, family and place in the bank
typedef struct {
  int unsigned level;
  bit          family;
  bit          leaf;
  int unsigned row;
  int unsigned half;
} ch_word_t;

// Units a block takes in its pool when an array of this many units is asked
// for: the exact size up to 32 units, and above that the whole power-of-two
// block. Every count of the walk goes through here, so a change of the
// allocator's rule is made in one place.
function automatic longint ch_block_units(int unsigned pool, longint units);
  longint held;
  if (units <= 0) return 0;
  if (units <= ChExactMax) return units;
  held = 1;
  while (held < units) held = held << 1;
  return held;
endfunction

// Walk results: units per pool, words decoded, reachable words with bad
// parity, blocks that overlap another reachable block
longint ch_reach_units[PoolCount];
longint ch_reach_blocks[PoolCount];
int ch_reach_words;
int ch_reach_bad;
int ch_reach_overlap;
int ch_reach_records;
bit ch_reach_used[longint];
// Words the walk starts from; empty means every root row
ch_word_t ch_reach_start[$];
string ch_reach_what;
// Units per pool that the pool registers may hold beyond the reachable ones
longint ch_extra[PoolCount];

function automatic string ch_word_str(ch_word_t item);
  return $sformatf("level %0d %s row %0d%s", item.level, item.family ? "IPv6" : "IPv4", item.row,
                   item.leaf ? $sformatf(" half %0d", item.half) : "");
endfunction

// One block named by a reachable word, checked against the pool and against
// every other block of the walk
function automatic void ch_reach_block(int unsigned pool, longint base, longint units,
                                       ch_word_t owner);
  longint held;
  longint key;
  held = ch_block_units(pool, units);
  ch_reach_units[pool] += held;
  ch_reach_blocks[pool]++;
  if (base + held > longint'(gbl_pool_units(pool)) - 1) begin
    lk_fail($sformatf("%s: %s names a block of %0d units at %0d past the end of pool %0d",
                      ch_reach_what, ch_word_str(owner), held, base, pool));
    return;
  end
  for (longint unit = base; unit < base + held; unit++) begin
    key = (longint'(pool) << 32) | unit;
    if (ch_reach_used.exists(key)) begin
      ch_reach_overlap++;
      if (ch_reach_overlap <= int'(ChShown))
        lk_fail($sformatf("%s: unit %0d of pool %0d is held by two blocks, one named by %s",
                          ch_reach_what, unit, pool, ch_word_str(owner)));
      break;
    end
    ch_reach_used[key] = 1'b1;
  end
endfunction

// Breadth first from the start words, one level at a time, with up to 16 raw
// reads in flight. The caller keeps every other command off the stream.
task automatic ch_reach_body();
  ch_word_t             level_q [$];
  ch_word_t             next_q  [$];
  ch_word_t             item;
  ch_word_t             child;
  int unsigned          rows    [$];
  bit                   wanted  [int unsigned];
  word_t                words   [int unsigned];
  logic        [   7:0] tags    [$];
  tb_cpl                packet;
  int                   sent;
  int                   got;
  int unsigned          table_id;
  word_t                word;
  logic [HalfWidth-1:0] half_bits;
  logic [LeafWidth-1:0] part_bits;
  gbl_leaf_t            part;
  gbl_node_t            node;
  int unsigned          entries;
  int unsigned          count;
  string                message;
  for (int p = 0; p < int'(PoolCount); p++) begin
    ch_reach_units[p]  = 0;
    ch_reach_blocks[p] = 0;
  end
  ch_reach_used.delete();
  ch_reach_words = 0;
  ch_reach_bad = 0;
  ch_reach_overlap = 0;
  ch_reach_records = 0;
  level_q = ch_reach_start;
  if (level_q.size() == 0) begin
    for (int r = 0; r < 2 * int'(VrfCount); r++) begin
      item.level = 0;
      item.family = bit'(r / int'(VrfCount));
      item.leaf = 1'b0;
      item.row = r;
      item.half = 0;
      level_q.push_back(item);
    end
  end

  while (level_q.size() != 0) begin
    // Rows of this level, each read once
    table_id = int'(TblNode0) + level_q[0].level;
    rows = {};
    wanted.delete();
    words.delete();
    foreach (level_q[i]) begin
      if (!wanted.exists(level_q[i].row)) begin
        wanted[level_q[i].row] = 1'b1;
        rows.push_back(level_q[i].row);
      end
    end
    sent = 0;
    got  = 0;
    tags = {};
    while (got < rows.size()) begin
      while (sent < rows.size() && sent - got < int'(ChReadWindow)) begin
        tags.push_back(next_tag());
        cmd_push(tb_header(OpRawRead, tags[sent], 1'b0, tb_raw_arg(table_id, rows[sent],
                                                                   RawParityCompute)),
                 cmd_no_payload);
        sent++;
      end
      cpl_get(packet, 100000);
      if (packet == null) begin
        lk_fail($sformatf("%s: raw reads of table %0d stalled", ch_reach_what, table_id));
        return;
      end
      message = tb_util::cpl_mismatch(packet, OpRawRead, tags[got]);
      if (message == "" && packet.hdr.status != StOk)
        message = $sformatf("status %02h", packet.hdr.status);
      if (message != "")
        lk_fail($sformatf("%s: raw read of table %0d row %0d: %s", ch_reach_what, table_id,
                          rows[got], message));
      words[rows[got]] = packet.word();
      got++;
    end

    // Each word's result array and child array
    next_q = {};
    foreach (level_q[i]) begin
      item = level_q[i];
      word = words[item.row];
      ch_reach_words++;
      node = '0;
      if (item.leaf) begin
        half_bits = word[item.half*HalfWidth+:HalfWidth];
        if (^half_bits) begin
          ch_reach_bad++;
          if (ch_reach_bad <= int'(ChShown))
            tb_info($sformatf("%s: %s has bad parity", ch_reach_what, ch_word_str(item)));
        end
        part_bits = half_bits[LeafWidth-1:0];
      end else begin
        if (^word[RowWidth-1:0]) begin
          ch_reach_bad++;
          if (ch_reach_bad <= int'(ChShown))
            tb_info($sformatf("%s: %s has bad parity", ch_reach_what, ch_word_str(item)));
        end
        node = gbl_node_t'(word[NodeWidth-1:0]);
        part_bits = word[LeafWidth-1:0];
      end
      part = gbl_leaf_t'(part_bits);

      // An allocator record has its low result-base bits all ones
      if (InlineLeaves && part_bits[1:0] == 2'b11) begin
        ch_reach_records++;
        if (ch_reach_records <= int'(ChShown))
          lk_fail($sformatf("%s: %s holds a free record but is linked from the trie",
                            ch_reach_what, ch_word_str(item)));
        continue;
      end

      entries = 0;
      if (!(InlineLeaves && part_bits[0])) begin
        entries = $countones(part.internal_bitmap);
        if (!item.leaf && item.level == ref_last_level(item.family))
          entries += $countones(node.child_bitmap);
      end
      if (entries != 0)
        ch_reach_block(PoolResult, longint'(part.result_base) / 2, (entries + 1) / 2, item);

      if (!item.leaf && item.level < ref_last_level(item.family) && node.child_bitmap != '0)
      begin
        count = $countones(node.child_bitmap);
        ch_reach_block(item.level, longint'(node.child_base),
                       node.child_leaf ? count : 2 * count, item);
        for (int c = 0; c < int'(count); c++) begin
          child.level = item.level + 1;
          child.family = item.family;
          child.leaf = node.child_leaf;
          if (node.child_leaf) begin
            child.row  = (int'(node.child_base) + c) / 2;
            child.half = (int'(node.child_base) + c) % 2;
          end else begin
            child.row  = int'(node.child_base) / 2 + c;
            child.half = 0;
          end
          next_q.push_back(child);
        end
      end
    end
    level_q = next_q;
  end
endtask

// Pool registers against the last walk: allocated units equal the reachable
// ones plus ch_extra, and allocated, free and leaked add up to the pool
task automatic ch_pools_body();
  logic   [31:0] value;
  longint        allocated;
  longint        free;
  longint        leaked;
  longint        expected;
  repeat (1000) @(posedge clk_i);
  for (int p = 0; p < int'(PoolCount); p++) begin
    reg_read(RtRegPoolAlloc + 12'(16 * p), value);
    allocated = value;
    reg_read(RtRegPoolFree + 12'(16 * p), value);
    free = value;
    reg_read(RtRegPoolLeak + 12'(16 * p), value);
    leaked = value;
    expected = ch_reach_units[p] + ch_extra[p];
    $display("POOL %s: pool %0d reachable %0d units in %0d blocks, expected allocated %0d; registers allocated %0d free %0d leaked %0d of %0d",
             ch_reach_what, p, ch_reach_units[p], ch_reach_blocks[p], expected, allocated, free,
             leaked, rt_pool_units[p]);
    if (allocated != expected) begin
      lk_fail($sformatf(
              "%s: pool %0d allocates %0d units, but %0d are reachable from the root rows and %0d more are expected",
              ch_reach_what, p, allocated, ch_reach_units[p], ch_extra[p]));
    end
    if (allocated + free + leaked != rt_pool_units[p]) begin
      lk_fail($sformatf("%s: pool %0d allocated %0d, free %0d and leaked %0d add up to %0d, not %0d",
                        ch_reach_what, p, allocated, free, leaked, allocated + free + leaked,
                        rt_pool_units[p]));
    end
    if (leaked != 0) begin
      lk_fail($sformatf("%s: pool %0d leaked %0d units", ch_reach_what, p, leaked));
    end
  end
  $display("REACH %s: %0d words decoded, %0d with bad parity, %0d overlapping blocks",
           ch_reach_what, ch_reach_words, ch_reach_bad, ch_reach_overlap);
endtask

// The walk and the pool check run in one process of their own, so their
// bodies are compiled once
typedef enum int {
  ChServeReach,
  ChServePools
} ch_serve_e;

ch_serve_e ch_serve_op;
int        ch_serve_requests;
int        ch_serve_done;

initial begin : ch_server
  ch_serve_requests = 0;
  ch_serve_done = 0;
  forever begin
    wait (ch_serve_requests != ch_serve_done);
    if (ch_serve_op == ChServeReach) ch_reach_body();
    else ch_pools_body();
    ch_serve_done++;
  end
end

task automatic ch_serve(input ch_serve_e op);
  ch_serve_op = op;
  ch_serve_requests++;
  wait (ch_serve_done == ch_serve_requests);
endtask

// Units reachable from the start words, or from every root row
task automatic ch_reach(input string what);
  ch_reach_what = what;
  ch_serve(ChServeReach);
endtask

// The nothing-leaks check: every root row walked, then the pool registers
task automatic ch_count(input string what);
  ch_reach_start.delete();
  ch_reach(what);
  lk_check(ch_reach_bad == 0, $sformatf("%s: %0d reachable words with bad parity", what,
                                        ch_reach_bad));
  ch_serve(ChServePools);
endtask

function automatic void ch_extra_clear();
  for (int p = 0; p < int'(PoolCount); p++) ch_extra[p] = 0;
endfunction

// ---------------------------------------------------------------------------
// Commands of these tests
// ---------------------------------------------------------------------------

// An add or delete the model takes at once; no space is let through so that
// the test counts it, and a refused command goes back out of the model
function automatic void ch_op(logic [7:0] opcode, ms_route_t route, bit versioned = 1'b1);
  int version;
  version = versioned ? lk_model.begin_change() : -1;
  if (opcode == OpRouteDelete)
    lk_model.delete_route(VrfWidth'(route.vrf), route.family, route.len, route.addr);
  else lk_model.add_route(VrfWidth'(route.vrf), route.family, route.len, route.addr, route.fwd);
  lk_queue_route(opcode, route.vrf, route.family, route.len, route.addr, route.fwd, StOk, version);
  lk_cmd_q[$].other_ok = 16'(1 << StNoSpace);
endfunction

// The model state of a command that completed with no space, when the
// runner could not revert it
function automatic void ch_undo(logic [7:0] opcode, ms_route_t route);
  if (opcode == OpRouteAdd)
    lk_model.delete_route(VrfWidth'(route.vrf), route.family, route.len, route.addr);
  else lk_model.add_route(VrfWidth'(route.vrf), route.family, route.len, route.addr, route.fwd);
endfunction

function automatic ms_route_t ch_route(int unsigned vrf, bit family, int unsigned len,
                                       bit [127:0] addr, gbl_fwd_t fwd);
  ms_route_t route;
  route.vrf = vrf;
  route.family = family;
  route.len = len;
  route.addr = ref_prefix_mask(family, len, addr);
  route.fwd = fwd;
  return route;
endfunction

function automatic rt_prefix_t ch_prefix(ms_route_t route);
  return rt_prefix(route.vrf, route.family, route.len, route.addr);
endfunction

// One command run alone; returns its status
task automatic ch_run_one(input logic [7:0] opcode, input ms_route_t route, input string what,
                          output gbl_status_e status);
  lk_cmd_statuses.delete();
  ch_op(opcode, route, lk_model.journal_on);
  rt_run(what);
  status = lk_cmd_statuses.size() == 0 ? gbl_status_e'(8'hFF) : lk_cmd_statuses[0];
  if (status == StNoSpace && !lk_model.journal_on) ch_undo(opcode, route);
endtask

// ---------------------------------------------------------------------------
// Churn on a loaded table
// ---------------------------------------------------------------------------

// The stated table, or the share the plusargs give, then rounds that each
// delete a random quarter of the trie routes and add a quarter that is not in
// the table, interleaved, with lookups at full rate checked by the versioned
// scoreboard. Routes deleted in a round may come back in a later one.
task automatic body_route_churn();
  int unsigned v4;
  int unsigned v6;
  int unsigned host;
  int unsigned rounds;
  int unsigned quarter;
  ms_route_t   live    [$];
  ms_route_t   fresh   [$];
  ms_route_t   kept    [$];
  ms_route_t   gone    [$];
  ms_route_t   ops     [$];
  logic [7:0]  codes   [$];
  ms_route_t   route;
  string       kind;
  bit          made    [string];
  int          deletes;
  int          adds;
  int          refused_add;
  int          refused_delete;
  int          shown;
  longint      start;
  logic [31:0] value;
  string       alloc;

  ms_setup();
  if (!$value$plusargs("CH_V4=%d", v4)) v4 = MsCapacityV4;
  if (!$value$plusargs("CH_V6=%d", v6)) v6 = MsCapacityV6;
  if (!$value$plusargs("CH_HOST=%d", host)) host = MsCapacityHost;
  if (!$value$plusargs("CH_ROUNDS=%d", rounds)) rounds = 10;
  if (MsLarge) begin
    ms_read("prefixes_large_v4.txt", 3'b001, 0, v4, ms_table);
    ms_read("prefixes_large_v6.txt", 3'b010, 0, v6, ms_table);
    ms_read("prefixes_large_v6.txt", 3'b100, 0, host, ms_table);
    ms_read("prefixes_large_v4.txt", 3'b001, v4, v4, fresh);
    ms_read("prefixes_large_v6.txt", 3'b010, v6, v6, fresh);
  end else begin
    ms_read("prefixes_small.txt", 3'b001, 0, v4, ms_table);
    ms_read("prefixes_small.txt", 3'b010, 0, v6, ms_table);
    ms_read("prefixes_small.txt", 3'b100, 0, host, ms_table);
    ms_read("prefixes_small.txt", 3'b001, v4, v4, fresh);
    ms_read("prefixes_small.txt", 3'b010, v6, v6, fresh);
    ms_read("prefixes_small_extra.txt", 3'b011, 0, 32'hFFFF_FFFF, fresh);
  end
  ms_shuffle(ms_table);
  ms_shuffle(fresh);
  ms_load("churn load");
  tb_info($sformatf("churn load: %0d adds in %0d clocks, %0d refused:%s", ms_table.size(),
                    ms_load_clocks, ms_refused_total(), ms_refused_str()));
  lk_check(ms_refused_total() == 0, $sformatf("churn load: %0d adds refused,%s",
                                              ms_refused_total(), ms_refused_str()));
  foreach (ms_table[i]) begin
    if (ms_loaded[i] && ms_kind(ms_table[i]) != "host") live.push_back(ms_table[i]);
  end
  // A fresh route may repeat a loaded one in another file
  foreach (fresh[i]) begin
    if (!lk_model.route_exists(VrfWidth'(fresh[i].vrf), fresh[i].family, fresh[i].len,
                               fresh[i].addr))
      kept.push_back(fresh[i]);
  end
  fresh = kept;
  tb_info($sformatf("churn: %0d trie routes loaded, %0d fresh routes to draw from", live.size(),
                    fresh.size()));

  lk_model.journal_on = 1'b1;
  vsb_settle();
  vsb_clear_counts();
  rt_pool.delete();
  foreach (live[i]) rt_pool.push_back(ch_prefix(live[i]));
  rt_stream_depth = 16;
  rt_stream_start();
  repeat (500) @(posedge clk_i);

  for (int round = 0; round < int'(rounds); round++) begin
    start = cycle;
    quarter = live.size() / 4;
    live.shuffle();
    ops = {};
    codes = {};
    gone = {};
    kept = {};
    for (int i = 0; i < live.size(); i++) begin
      if (i < int'(quarter)) gone.push_back(live[i]);
      else kept.push_back(live[i]);
    end
    // Short of fresh routes, loaded ones go in again in the next VRF up
    if (fresh.size() < int'(quarter)) begin
      foreach (fresh[i])
        made[gbl_ref_model::route_name(VrfWidth'(fresh[i].vrf), fresh[i].family, fresh[i].len,
                                       fresh[i].addr)] = 1'b1;
    end
    for (int tries = 0; fresh.size() < int'(quarter) && tries < 8 * int'(quarter); tries++) begin
      route = live[$urandom_range(live.size() - 1)];
      route.vrf = (route.vrf + 1 + $urandom_range(2)) % VrfCount;
      if (lk_model.route_exists(VrfWidth'(route.vrf), route.family, route.len, route.addr) ||
          made.exists(gbl_ref_model::route_name(VrfWidth'(route.vrf), route.family, route.len,
                                                route.addr)))
        continue;
      made[gbl_ref_model::route_name(VrfWidth'(route.vrf), route.family, route.len, route.addr)] =
          1'b1;
      fresh.push_back(route);
    end
    lk_check(fresh.size() >= int'(quarter), $sformatf(
             "churn round %0d: %0d fresh routes for %0d adds", round, fresh.size(), quarter));

    // Deletes and adds interleaved at random
    deletes = 0;
    adds = 0;
    while (deletes < int'(quarter) || (adds < int'(quarter) && adds < fresh.size())) begin
      if (deletes < int'(quarter) && (adds >= int'(quarter) || adds >= fresh.size() ||
                                      $urandom_range(1))) begin
        ops.push_back(gone[deletes++]);
        codes.push_back(OpRouteDelete);
      end else begin
        ops.push_back(fresh[adds++]);
        codes.push_back(OpRouteAdd);
      end
    end
    foreach (ops[i]) ch_op(codes[i], ops[i]);
    rt_pool.delete();
    foreach (kept[i]) rt_pool.push_back(ch_prefix(kept[i]));
    foreach (ops[i]) rt_pool.push_back(ch_prefix(ops[i]));
    lk_cmd_statuses.delete();
    rt_run($sformatf("churn round %0d", round));

    // Refused commands leave their route where it was
    refused_add = 0;
    refused_delete = 0;
    shown = 0;
    live = kept;
    kept = {};
    for (int i = adds; i < fresh.size(); i++) kept.push_back(fresh[i]);
    fresh = kept;
    foreach (ops[i]) begin
      if (i < lk_cmd_statuses.size() && lk_cmd_statuses[i] == StNoSpace) begin
        kind = (codes[i] == OpRouteAdd) ? "add" : "delete";
        if (shown < int'(ChShown))
          $display("REFUSED churn round %0d: route %s %s (command %0d of %0d) completed with no space",
                   round, kind, ms_route_str(ops[i]), i + 1, ops.size());
        shown++;
        if (codes[i] == OpRouteAdd) begin
          refused_add++;
          fresh.push_back(ops[i]);
        end else begin
          refused_delete++;
          live.push_back(ops[i]);
        end
      end else if (codes[i] == OpRouteAdd) begin
        live.push_back(ops[i]);
      end else begin
        fresh.push_back(ops[i]);
      end
    end
    lk_check(lk_cmd_statuses.size() == ops.size(), $sformatf(
             "churn round %0d: %0d completions for %0d commands", round, lk_cmd_statuses.size(),
             ops.size()));
    alloc = "";
    for (int p = 0; p < int'(PoolCount); p++) begin
      lk_reg_read(RtRegPoolAlloc + 12'(16 * p), value);
      alloc = {alloc, $sformatf(" %0d", value)};
    end
    $display("ROUND churn %0d: %0d deletes (%0d no space), %0d adds (%0d no space), %0d trie routes, %0d clocks; pools allocated%s",
             round, deletes, refused_delete, adds, refused_add, live.size(), cycle - start, alloc);
    lk_check(refused_add + refused_delete == 0, $sformatf(
             "churn round %0d: %0d adds and %0d deletes completed with no space", round,
             refused_add, refused_delete));
    $fflush();
  end

  // Every route is found, and memory holds exactly what the trie reaches
  rt_live.delete();
  foreach (live[i]) rt_live.push_back(ch_prefix(live[i]));
  rt_sweep("churn, every route at the end");
  rt_stream_stop();
  vsb_report("churn");
  rt_require_spanning(1000, "churn");
  ch_extra_clear();
  ch_count("churn end");
  lk_reg_read(RtRegRouteLeak, value);
  lk_check(value == 0, $sformatf("churn end: ROUTE_LEAK %0d", value));
  lk_require(RsnNone, 1000, "churn");
endtask

// The same at the build's whole stated table, a run of its own in the long list
task automatic body_route_churn_full();
  body_route_churn();
endtask

// ---------------------------------------------------------------------------
// A prune over a word with bad parity
// ---------------------------------------------------------------------------

// A subtree of four levels under 10.0.0.0/8 in VRF 3, and routes beside it.
// The level-3 node of 10.4.0.0/14 has a result array and children below it
// down to the last level, and its row is written with bad parity.
task automatic body_route_prune_bad_word();
  ms_route_t     routes   [$];
  ms_route_t     beside   [$];
  rt_loc_t       loc;
  ch_word_t      bad;
  longint        leak_units[PoolCount];
  longint        leak_total;
  logic   [31:0] leak_before;
  logic   [31:0] leak_after;
  logic   [31:0] value;
  int unsigned   vrf;
  vrf = 3;
  rt_setup();

  // Routes kept: the default, a sibling /8 and routes in VRF 4 for the stream
  beside.push_back(ch_route(vrf, FamilyV4, 0, 0, lk_fwd(FwdNexthop, 1)));
  beside.push_back(ch_route(vrf, FamilyV4, 8, 32'h0B00_0000, lk_fwd(FwdNexthop, 2)));
  beside.push_back(ch_route(vrf, FamilyV4, 16, 32'h0B01_0000, lk_fwd(FwdNexthop, 3)));
  beside.push_back(ch_route(vrf, FamilyV4, 24, 32'h0B01_0200, lk_fwd(FwdNexthop, 4)));
  beside.push_back(ch_route(vrf, FamilyV4, 7, 32'h0A00_0000, lk_fwd(FwdNexthop, 5)));
  for (int n = 0; n < 24; n++)
    beside.push_back(ch_route(4, n % 2, n % 2 ? 48 : 24, lk_random_addr(n % 2), rt_random_fwd()));

  // The pruned /8: four prefixes in its own node, three /14 nodes below it
  routes.push_back(ch_route(vrf, FamilyV4, 8, 32'h0A00_0000, lk_fwd(FwdNexthop, 10)));
  routes.push_back(ch_route(vrf, FamilyV4, 9, 32'h0A00_0000, lk_fwd(FwdNexthop, 11)));
  routes.push_back(ch_route(vrf, FamilyV4, 10, 32'h0A80_0000, lk_fwd(FwdNexthop, 12)));
  routes.push_back(ch_route(vrf, FamilyV4, 11, 32'h0A40_0000, lk_fwd(FwdNexthop, 13)));
  routes.push_back(ch_route(vrf, FamilyV4, 16, 32'h0A00_0000, lk_fwd(FwdNexthop, 14)));
  routes.push_back(ch_route(vrf, FamilyV4, 24, 32'h0A00_0100, lk_fwd(FwdNexthop, 15)));
  routes.push_back(ch_route(vrf, FamilyV4, 16, 32'h0A08_0000, lk_fwd(FwdNexthop, 16)));
  routes.push_back(ch_route(vrf, FamilyV4, 26, 32'h0A08_0140, lk_fwd(FwdNexthop, 17)));
  routes.push_back(ch_route(vrf, FamilyV4, 32, 32'h0A08_0141, lk_fwd(FwdNexthop, 18)));
  // The damaged /14: four prefixes, then /20 nodes with /24s, one of them with
  // /26 nodes below it, one of those a last-level node in the array form
  routes.push_back(ch_route(vrf, FamilyV4, 16, 32'h0A04_0000, lk_fwd(FwdNexthop, 20)));
  routes.push_back(ch_route(vrf, FamilyV4, 16, 32'h0A05_0000, lk_fwd(FwdNexthop, 21)));
  routes.push_back(ch_route(vrf, FamilyV4, 17, 32'h0A06_0000, lk_fwd(FwdNexthop, 22)));
  routes.push_back(ch_route(vrf, FamilyV4, 18, 32'h0A07_0000, lk_fwd(FwdNexthop, 23)));
  for (int n = 0; n < 5; n++)
    routes.push_back(ch_route(vrf, FamilyV4, 24, 32'h0A04_0100 + (n << 8), lk_fwd(FwdNexthop,
                                                                                   24 + n)));
  routes.push_back(ch_route(vrf, FamilyV4, 22, 32'h0A04_1000, lk_fwd(FwdNexthop, 30)));
  routes.push_back(ch_route(vrf, FamilyV4, 24, 32'h0A05_2000, lk_fwd(FwdNexthop, 31)));
  routes.push_back(ch_route(vrf, FamilyV4, 28, 32'h0A04_0040, lk_fwd(FwdNexthop, 32)));
  for (int n = 0; n < 5; n++)
    routes.push_back(ch_route(vrf, FamilyV4, 32, 32'h0A04_0081 + n, lk_fwd(FwdNexthop, 33 + n)));
  routes.push_back(ch_route(vrf, FamilyV4, 27, 32'h0A04_00C0, lk_fwd(FwdNexthop, 40)));
  routes.push_back(ch_route(vrf, FamilyV4, 30, 32'h0A04_00E0, lk_fwd(FwdNexthop, 41)));
  routes.push_back(ch_route(vrf, FamilyV4, 26, 32'h0A04_1140, lk_fwd(FwdNexthop, 42)));

  foreach (beside[i]) ch_op(OpRouteAdd, beside[i]);
  foreach (routes[i]) ch_op(OpRouteAdd, routes[i]);
  rt_run("prune bad word, routes");
  lk_check(rt_status_count(StOk) == beside.size() + routes.size(), $sformatf(
           "prune bad word: %0d of %0d adds completed ok", rt_status_count(StOk),
           beside.size() + routes.size()));
  ch_extra_clear();
  ch_count("prune bad word, built");

  // The blocks the bad word names and everything below them
  rt_find(vrf, FamilyV4, 32'h0A04_0000, 3, loc);
  if (!loc.found || loc.leaf) begin
    lk_fail($sformatf("prune bad word: the /14 node is %s", loc.found ? "a leaf" : "not found"));
    return;
  end
  bad.level = 3;
  bad.family = FamilyV4;
  bad.leaf = 1'b0;
  bad.row = loc.row;
  bad.half = 0;
  ch_reach_start.delete();
  ch_reach_start.push_back(bad);
  ch_reach("prune bad word, under the bad word");
  ch_reach_start.delete();
  leak_total = 0;
  for (int p = 0; p < int'(PoolCount); p++) begin
    leak_units[p] = ch_reach_units[p];
    leak_total += leak_units[p];
    if (leak_units[p] != 0)
      tb_info($sformatf("prune bad word: %0d units of pool %0d in %0d blocks under the bad word",
                        leak_units[p], p, ch_reach_blocks[p]));
  end
  lk_check(ch_reach_blocks[PoolResult] != 0 && ch_reach_units[3] != 0 && ch_reach_units[4] != 0,
           "prune bad word: the damaged node must name a result array and two levels of children");

  // The stream stays in VRF 4 while the word is bad
  rt_pool.delete();
  foreach (beside[i]) if (beside[i].vrf == 4) rt_pool.push_back(ch_prefix(beside[i]));
  rt_stream_start();
  rt_raw_write(loc.table_id, loc.row, loc.word, RawParityFlip, "prune bad word, damage");
  rt_clear_log();
  lk_reg_read(RtRegRouteLeak, leak_before);

  void'(rt_op(OpRoutePrune, vrf, FamilyV4, 8, 32'h0A00_0000));
  rt_run("prune bad word, prune");
  // A route command behind the prune waits for its reclaim walk
  void'(rt_op(OpRouteModify, vrf, FamilyV4, 16, 32'h0B01_0000, lk_fwd(FwdNexthop, 6)));
  rt_run("prune bad word, command after the prune");
  rt_stream_stop();

  // Lookups of the pruned range find the routes beside it
  foreach (routes[i]) rt_pool.push_back(ch_prefix(routes[i]));
  foreach (beside[i]) rt_pool.push_back(ch_prefix(beside[i]));
  rt_stream_start();
  repeat (3000) @(posedge clk_i);
  rt_stream_stop();

  // Everything but the blocks under the bad word came back
  lk_reg_read(RtRegRouteLeak, leak_after);
  $display("LEAK prune bad word: ROUTE_LEAK %0d to %0d, %0d units under the bad word",
           leak_before, leak_after, leak_total);
  lk_check(longint'(leak_after - leak_before) == leak_total, $sformatf(
           "prune bad word: ROUTE_LEAK rose by %0d, the blocks under the bad word hold %0d units",
           leak_after - leak_before, leak_total));
  for (int p = 0; p < int'(PoolCount); p++) ch_extra[p] = leak_units[p];
  ch_count("prune bad word, after the prune");
  ch_extra_clear();
  rt_check_perr_log(loc.table_id, loc.row, "prune bad word, the bad word's row");
  lk_reg_read(RegIntStatus, value);
  lk_check(value[IrqParity], $sformatf("prune bad word: INT_STATUS %08h without the parity bit",
                                       value));
  vsb_report("prune bad word");
  lk_require(RsnNone, 500, "prune bad word");
endtask

// ---------------------------------------------------------------------------
// Prunes over several bad words, a leaf half among them
// ---------------------------------------------------------------------------

// Level of the node that holds prefixes of this length
function automatic int unsigned ch_level_of(bit family, int unsigned len);
  return (len + ref_pad(family)) / Stride;
endfunction

// A bad word's place, found through the trie before it is damaged
task automatic ch_bad_word(input int unsigned vrf, input bit family, input bit [127:0] addr,
                           input int unsigned level, input bit leaf, input string what,
                           output rt_loc_t loc, output ch_word_t bad);
  rt_find(vrf, family, addr, level, loc);
  lk_check(loc.found && loc.leaf == leaf, $sformatf("%s: the %s is %s", what,
                                                    leaf ? "leaf" : "full node",
                                                    loc.found ? "of the other form" : "not found"));
  bad.level = level;
  bad.family = family;
  bad.leaf = loc.leaf;
  bad.row = loc.row;
  bad.half = loc.half;
endtask

// The row as read with one word's parity inverted: a leaf's own half, or the
// whole row of a full node. Only the parity bit changes, so every pointer
// field stays intact and the leak count is exact.
function automatic word_t ch_damaged(rt_loc_t loc);
  word_t word;
  word = loc.word;
  if (loc.leaf) word[loc.half*HalfWidth+HalfWidth-1] = ~word[loc.half*HalfWidth+HalfWidth-1];
  else word[RowWidth-1] = ~word[RowWidth-1];
  return word;
endfunction

// Units under the start words, per pool; the walk runs before any damage
task automatic ch_units_under(input ch_word_t start[$], input string what,
                              output longint units[PoolCount], output longint total);
  ch_reach_start = start;
  ch_reach(what);
  ch_reach_start.delete();
  total = 0;
  for (int p = 0; p < int'(PoolCount); p++) begin
    units[p] = ch_reach_units[p];
    total += units[p];
    if (units[p] != 0)
      tb_info($sformatf("%s: %0d units of pool %0d in %0d blocks", what, units[p], p,
                        ch_reach_blocks[p]));
  end
  lk_check(ch_reach_overlap == 0 && ch_reach_bad == 0, $sformatf(
           "%s: %0d overlapping blocks and %0d bad words before the damage", what,
           ch_reach_overlap, ch_reach_bad));
endtask

// One prune over damaged words: ROUTE_LEAK rises by exactly the units under
// them, every row is counted once in PERR_COUNT, and every other block of the
// subtree comes back, so each pool allocates the reachable units and the leak
task automatic ch_prune_damaged(input int unsigned vrf, input bit family, input int unsigned len,
                                input bit [127:0] addr, input rt_loc_t damage[$],
                                input longint leak_total, input string what);
  logic [31:0] leak_before;
  logic [31:0] leak_after;
  logic [31:0] value;
  bit          logged;
  foreach (damage[i]) rt_raw_write(damage[i].table_id, damage[i].row, ch_damaged(damage[i]),
                                   RawParityVerbatim, $sformatf("%s, damage", what));
  rt_clear_log();
  lk_reg_read(RtRegRouteLeak, leak_before);
  void'(rt_op(OpRoutePrune, vrf, family, len, addr));
  rt_run($sformatf("%s, prune", what));
  // A route command behind the prune waits for its reclaim walk
  void'(rt_op(OpRouteModify, vrf, FamilyV4, 16, 32'h0B01_0000, lk_fwd(FwdNexthop,
                                                                      $urandom_range(64, 1))));
  rt_run($sformatf("%s, command after the prune", what));
  repeat (1000) @(posedge clk_i);
  lk_reg_read(RtRegRouteLeak, leak_after);
  $display("LEAK %s: ROUTE_LEAK %0d to %0d, %0d units under %0d bad words", what, leak_before,
           leak_after, leak_total, damage.size());
  lk_check(longint'(leak_after - leak_before) == leak_total, $sformatf(
           "%s: ROUTE_LEAK rose by %0d, the blocks under the %0d bad words hold %0d units", what,
           leak_after - leak_before, damage.size(), leak_total));
  // Each bad word is logged; the allocator may read a freed row beside one
  lk_reg_read(RegPerrCount, value);
  tb_info($sformatf("%s: PERR_COUNT %0d", what, value));
  lk_check(value >= damage.size(), $sformatf("%s: PERR_COUNT %0d after %0d bad words", what,
                                             value, damage.size()));
  lk_reg_read(RegPerrLog, value);
  lk_check(value[31] && value[4:0] == 5'(damage[0].table_id), $sformatf(
           "%s: PERR_LOG %08h, expected valid with table %0d", what, value, damage[0].table_id));
  lk_reg_read(RegPerrAddr, value);
  logged = 1'b0;
  foreach (damage[i]) if (value == damage[i].row) logged = 1'b1;
  lk_check(logged, $sformatf("%s: PERR_ADDR %0d is none of the bad rows", what, value));
endtask

// VRF 3 holds an IPv4 /8 and an IPv6 /32 with subtrees of several levels. In
// the /8, a level-4 full node with a result array and level-5 children, and
// one leaf of a level-4 leaf array whose row holds a second leaf of the same
// array, get bad parity, and the /8 is pruned. Then a level-7 full node under
// the IPv6 /32 gets bad parity and the /32 is pruned.
task automatic body_route_prune_bad_words();
  ms_route_t   beside   [$];
  ms_route_t   routes   [$];
  rt_loc_t     loc;
  rt_loc_t     damage   [$];
  ch_word_t    bad      [$];
  ch_word_t    word;
  longint      leak_units[PoolCount];
  longint      leak_v4  [PoolCount];
  longint      leak_total;
  bit [127:0]  v6;
  int unsigned vrf;
  int unsigned v6_level;
  vrf = 3;
  rt_setup();

  // Kept beside the pruned ranges, and routes in VRF 4 for the stream
  beside.push_back(ch_route(vrf, FamilyV4, 0, 0, lk_fwd(FwdNexthop, 1)));
  beside.push_back(ch_route(vrf, FamilyV4, 7, 32'h0A00_0000, lk_fwd(FwdNexthop, 2)));
  beside.push_back(ch_route(vrf, FamilyV4, 8, 32'h0B00_0000, lk_fwd(FwdNexthop, 3)));
  beside.push_back(ch_route(vrf, FamilyV4, 16, 32'h0B01_0000, lk_fwd(FwdNexthop, 4)));
  beside.push_back(ch_route(vrf, FamilyV6, 31, 128'h2001_0DB8 << 96, lk_fwd(FwdNexthop, 5)));
  beside.push_back(ch_route(vrf, FamilyV6, 48, 128'h2001_0DB9_0001 << 80, lk_fwd(FwdNexthop,
                                                                                  6)));
  for (int n = 0; n < 24; n++)
    beside.push_back(ch_route(4, n % 2, n % 2 ? 48 : 24, lk_random_addr(n % 2), rt_random_fwd()));

  // The /8's own node and the level-3 node of 10.4.0.0/14
  routes.push_back(ch_route(vrf, FamilyV4, 8, 32'h0A00_0000, lk_fwd(FwdNexthop, 10)));
  routes.push_back(ch_route(vrf, FamilyV4, 9, 32'h0A80_0000, lk_fwd(FwdNexthop, 11)));
  routes.push_back(ch_route(vrf, FamilyV4, 16, 32'h0A04_0000, lk_fwd(FwdNexthop, 12)));
  routes.push_back(ch_route(vrf, FamilyV4, 16, 32'h0A05_0000, lk_fwd(FwdNexthop, 13)));
  routes.push_back(ch_route(vrf, FamilyV4, 17, 32'h0A06_0000, lk_fwd(FwdNexthop, 14)));
  routes.push_back(ch_route(vrf, FamilyV4, 18, 32'h0A07_0000, lk_fwd(FwdNexthop, 15)));
  // Damaged level-4 node 10.4.16.0/20: four prefixes, two /26 nodes below
  routes.push_back(ch_route(vrf, FamilyV4, 20, 32'h0A04_1000, lk_fwd(FwdNexthop, 20)));
  routes.push_back(ch_route(vrf, FamilyV4, 21, 32'h0A04_1800, lk_fwd(FwdNexthop, 21)));
  routes.push_back(ch_route(vrf, FamilyV4, 22, 32'h0A04_1400, lk_fwd(FwdNexthop, 22)));
  routes.push_back(ch_route(vrf, FamilyV4, 24, 32'h0A04_1300, lk_fwd(FwdNexthop, 23)));
  for (int n = 0; n < 5; n++)
    routes.push_back(ch_route(vrf, FamilyV4, 32, 32'h0A04_1041 + n, lk_fwd(FwdNexthop, 24 + n)));
  routes.push_back(ch_route(vrf, FamilyV4, 27, 32'h0A04_1180, lk_fwd(FwdNexthop, 29)));
  // A good level-4 node beside it, with a /26 node below
  routes.push_back(ch_route(vrf, FamilyV4, 20, 32'h0A04_0000, lk_fwd(FwdNexthop, 30)));
  routes.push_back(ch_route(vrf, FamilyV4, 28, 32'h0A04_0040, lk_fwd(FwdNexthop, 31)));
  routes.push_back(ch_route(vrf, FamilyV4, 30, 32'h0A04_0044, lk_fwd(FwdNexthop, 32)));
  // Level-3 node of 10.8.0.0/14 over five leaves of four prefixes each
  for (int c = 0; c < 5; c++) begin
    routes.push_back(ch_route(vrf, FamilyV4, 20, 32'h0A08_0000 + (c << 12), lk_fwd(FwdNexthop,
                                                                                    40 + c)));
    routes.push_back(ch_route(vrf, FamilyV4, 21, 32'h0A08_0800 + (c << 12), lk_fwd(FwdNexthop,
                                                                                    45 + c)));
    routes.push_back(ch_route(vrf, FamilyV4, 22, 32'h0A08_0400 + (c << 12), lk_fwd(FwdNexthop,
                                                                                    50 + c)));
    routes.push_back(ch_route(vrf, FamilyV4, 24, 32'h0A08_0200 + (c << 12), lk_fwd(FwdNexthop,
                                                                                    55 + c)));
  end
  // The IPv6 /32: a chain down to /64, four prefixes around /44 and /56
  v6 = 128'h2001_0DB8_0100_1000 << 64;
  routes.push_back(ch_route(vrf, FamilyV6, 32, v6, lk_fwd(FwdNexthop, 60)));
  routes.push_back(ch_route(vrf, FamilyV6, 40, v6, lk_fwd(FwdNexthop, 61)));
  for (int n = 0; n < 4; n++) begin
    routes.push_back(ch_route(vrf, FamilyV6, 42 + n, v6, lk_fwd(FwdNexthop, 62 + n)));
    routes.push_back(ch_route(vrf, FamilyV6, 54 + n, v6, lk_fwd(FwdNexthop, 2 + n)));
  end
  routes.push_back(ch_route(vrf, FamilyV6, 64, v6 | (128'h1 << 64), lk_fwd(FwdNexthop, 7)));
  routes.push_back(ch_route(vrf, FamilyV6, 64, v6 | (128'h2 << 64), lk_fwd(FwdNexthop, 8)));
  routes.push_back(ch_route(vrf, FamilyV6, 48, v6 ^ (128'h1 << 80), lk_fwd(FwdNexthop, 9)));

  foreach (beside[i]) ch_op(OpRouteAdd, beside[i]);
  foreach (routes[i]) ch_op(OpRouteAdd, routes[i]);
  rt_run("prune bad words, routes");
  lk_check(rt_status_count(StOk) == beside.size() + routes.size(), $sformatf(
           "prune bad words: %0d of %0d adds completed ok", rt_status_count(StOk),
           beside.size() + routes.size()));
  ch_extra_clear();
  ch_count("prune bad words, built");

  // The IPv4 words and the units under them
  ch_bad_word(vrf, FamilyV4, 32'h0A04_1000, 4, 1'b0, "prune bad words, IPv4 node", loc, word);
  damage.push_back(loc);
  bad.push_back(word);
  ch_bad_word(vrf, FamilyV4, 32'h0A08_2000, 4, 1'b1, "prune bad words, IPv4 leaf", loc, word);
  damage.push_back(loc);
  bad.push_back(word);
  tb_info($sformatf("prune bad words: node at level 4 row %0d, leaf at level 4 row %0d half %0d",
                    damage[0].row, damage[1].row, damage[1].half));
  lk_check(damage[1].row != damage[0].row, "prune bad words: the node and the leaf share a row");
  ch_units_under(bad, "prune bad words, under the IPv4 words", leak_v4, leak_total);
  lk_check(leak_v4[PoolResult] != 0 && leak_v4[4] != 0,
           "prune bad words: the IPv4 words must name result arrays and a level-5 array");

  // The other leaf in the damaged leaf's row is a good one of the same array
  ch_bad_word(vrf, FamilyV4, damage[1].half ? 32'h0A08_1000 : 32'h0A08_3000, 4, 1'b1,
              "prune bad words, row mate", loc, word);
  lk_check(loc.row == damage[1].row && loc.half != damage[1].half,
           "prune bad words: the damaged leaf's row mate is not in its array");

  // IPv4 prune with lookups in VRF 4
  rt_pool.delete();
  foreach (beside[i]) if (beside[i].vrf == 4) rt_pool.push_back(ch_prefix(beside[i]));
  rt_stream_start();
  ch_prune_damaged(vrf, FamilyV4, 8, 32'h0A00_0000, damage, leak_total, "prune bad words, IPv4");
  rt_stream_stop();
  for (int p = 0; p < int'(PoolCount); p++) ch_extra[p] = leak_v4[p];
  ch_count("prune bad words, after the IPv4 prune");

  // The IPv6 word, a full node with a result array and children
  damage.delete();
  bad.delete();
  v6_level = ch_level_of(FamilyV6, 44);
  ch_bad_word(vrf, FamilyV6, v6, v6_level, 1'b0, "prune bad words, IPv6 node", loc, word);
  damage.push_back(loc);
  bad.push_back(word);
  ch_units_under(bad, "prune bad words, under the IPv6 word", leak_units, leak_total);
  lk_check(leak_units[PoolResult] != 0 && leak_units[v6_level] != 0, $sformatf(
           "prune bad words: the IPv6 word at level %0d must name a result array and children",
           v6_level));
  rt_stream_start();
  ch_prune_damaged(vrf, FamilyV6, 32, v6, damage, leak_total, "prune bad words, IPv6");
  rt_stream_stop();
  for (int p = 0; p < int'(PoolCount); p++) ch_extra[p] = leak_v4[p] + leak_units[p];
  ch_count("prune bad words, after the IPv6 prune");
  ch_extra_clear();

  // Lookups of the pruned ranges find the routes beside them
  foreach (routes[i]) rt_pool.push_back(ch_prefix(routes[i]));
  foreach (beside[i]) rt_pool.push_back(ch_prefix(beside[i]));
  rt_stream_start();
  repeat (3000) @(posedge clk_i);
  rt_stream_stop();
  vsb_report("prune bad words");
  lk_require(RsnNone, 500, "prune bad words");
endtask

// ---------------------------------------------------------------------------
// The reserve sequence on a full result memory
// ---------------------------------------------------------------------------

// Last-level IPv4 nodes of VRF 7: node n is the /26 at 100.0.0.0 + n * 64.
// Its entry k is the /32 of host k for k below 64, and above that the prefix
// at internal position k - 64 (the /26, then the two /27s and so on), so a
// node holds up to 127 entries. Fill nodes count from 0, and the nodes of
// the sequence follow them.
localparam int unsigned ChSeqVrf = 7;
localparam int unsigned ChBlockWords = ChildBits;
// Twice as many fill nodes as 64-word arrays fit in the result memory, so
// every fill ends refused before its last node
localparam int unsigned ChFillNodes = 2 * ResultWords / ChBlockWords;
localparam int unsigned ChNodeS = (ChFillNodes + 63) / 64 * 64;
localparam int unsigned ChNodeM = ChNodeS + 1;
localparam int unsigned ChNodeL = ChNodeS + 2;
localparam int unsigned ChNodeProbe = ChNodeS + 3;
localparam int unsigned ChProbes = 12;
localparam int unsigned ChNodeSmall = ChNodeS + 64;
localparam int unsigned ChEntries = 127;

function automatic ms_route_t ch_entry(int unsigned node, int unsigned k);
  bit [31:0]   base;
  int unsigned pos;
  int unsigned bits;
  base = 32'h6400_0000 + (node << 6);
  if (k < 64) return ch_route(ChSeqVrf, FamilyV4, 32, base + k, lk_fwd(FwdNexthop, 1 + k % 64));
  pos  = k - 64;
  bits = 0;
  while ((2 << bits) - 1 <= pos) bits++;
  return ch_route(ChSeqVrf, FamilyV4, 26 + bits, base + ((pos + 1 - (1 << bits)) << (6 - bits)),
                  lk_fwd(FwdNexthop, 2 + bits));
endfunction

// Entries first to last of a node, in one run; returns the first refused
// entry, or -1, and takes refused adds out of the model
task automatic ch_grow(input int unsigned node, input int unsigned first, input int unsigned last,
                       input string what, output int refused);
  lk_cmd_statuses.delete();
  for (int unsigned k = first; k <= last; k++) ch_op(OpRouteAdd, ch_entry(node, k), 1'b0);
  rt_run(what);
  refused = -1;
  foreach (lk_cmd_statuses[i]) begin
    if (lk_cmd_statuses[i] == StOk) continue;
    ch_undo(OpRouteAdd, ch_entry(node, first + i));
    if (refused < 0) refused = int'(first) + i;
  end
endtask

task automatic ch_result_free(output longint words);
  logic [31:0] value;
  lk_reg_read(RtRegPoolFree + 12'(16 * PoolResult), value);
  words = value;
endtask

// First word of a sequence node's result array, read through the trie
task automatic ch_result_base(input int unsigned node, output longint base);
  rt_loc_t   loc;
  gbl_leaf_t part;
  rt_find(ChSeqVrf, FamilyV4, ch_entry(node, 0).addr, 5, loc);
  part = gbl_leaf_t'(loc.leaf ? loc.word[loc.half*HalfWidth+:LeafWidth] : loc.word[LeafWidth-1:0]);
  base = (loc.found && !part[0]) ? longint'(part.result_base) / 2 : -1;
endtask

// Nodes of 65 entries (a 64-word block each) from node on, until an add is
// refused. The refused add is either a 65th entry or a smaller array that
// would split the last free block of 64 words or more.
task automatic ch_fill(inout int node, input string what);
  int     refused;
  longint free_words;
  refused = -1;
  while (refused < 0 && node < int'(ChFillNodes)) begin
    ch_grow(node, 0, 64, what, refused);
    node++;
  end
  ch_result_free(free_words);
  tb_info($sformatf("%s: node %0d refused entry %0d with %0d result words free", what, node - 1,
                    refused, free_words));
  lk_check(refused >= 0, $sformatf("%s: %0d nodes placed and none refused", what, node));
endtask

// The result memory full before the sequence, by the pool registers: the
// reserve block free and less than a second 64-word block beside it
task automatic ch_check_full(input string what);
  logic   [31:0] value;
  longint        allocated;
  longint        free;
  longint        leaked;
  lk_reg_read(RtRegPoolAlloc + 12'(16 * PoolResult), value);
  allocated = value;
  lk_reg_read(RtRegPoolFree + 12'(16 * PoolResult), value);
  free = value;
  lk_reg_read(RtRegPoolLeak + 12'(16 * PoolResult), value);
  leaked = value;
  $display("FULL %s: result pool allocated %0d free %0d leaked %0d of %0d words", what,
           allocated, free, leaked, rt_pool_units[PoolResult]);
  lk_check(allocated + free + leaked == rt_pool_units[PoolResult] && leaked == 0, $sformatf(
           "%s: result pool allocated %0d, free %0d and leaked %0d, expected %0d in all and none leaked",
           what, allocated, free, leaked, rt_pool_units[PoolResult]));
  lk_check(free >= ChBlockWords && free < 2 * ChBlockWords, $sformatf(
           "%s: result memory not full before the sequence, %0d of %0d words free, expected %0d to %0d",
           what, free, rt_pool_units[PoolResult], ChBlockWords, 2 * ChBlockWords - 1));
endtask

task automatic body_route_delete_reserve_sequence();
  int          refused;
  int          node;
  int          probe;
  int unsigned l_entries;
  longint      free_words;
  longint      base_words;
  bit          settled;
  string       outcome;
  gbl_status_e status;
  rt_prefix_t  probes[$];
  rt_setup();
  lk_model.journal_on = 1'b0;

  // The sequence's nodes: S with five entries (three words), M with 32
  // (16 words), L with 127 (a 64-word block) and probes at 64 entries
  // (32 words), each of which takes a 64-word block with its 65th
  ch_grow(ChNodeS, 0, 4, "reserve sequence, node S", refused);
  lk_check(refused < 0, "reserve sequence: node S refused");
  ch_grow(ChNodeM, 0, 31, "reserve sequence, node M", refused);
  lk_check(refused < 0, "reserve sequence: node M refused");
  ch_grow(ChNodeL, 0, ChEntries - 1, "reserve sequence, node L", refused);
  lk_check(refused < 0, "reserve sequence: node L refused");
  l_entries = ChEntries;
  for (int w = 0; w < int'(ChProbes); w++) begin
    ch_grow(ChNodeProbe + w, 0, 63, "reserve sequence, probe node", refused);
    lk_check(refused < 0, "reserve sequence: a probe node refused");
  end
  node = 0;
  ch_fill(node, "reserve sequence, filling");

  // Adds stop while one free block of 64 words or more is left, whatever its
  // size. A delete in L takes 64 words of it and frees L's old block, whose
  // buddy is taken. A probe's 64-word add is then refused only when the
  // delete took the whole block, which leaves L's old block as the one free
  // 64-word block. Otherwise the fill goes on and the last block halves.
  settled = 1'b0;
  probe = 0;
  while (!settled && probe < int'(ChProbes)) begin
    l_entries--;
    ch_run_one(OpRouteDelete, ch_entry(ChNodeL, l_entries), "reserve sequence, L shrinks",
               status);
    lk_check(status == StOk, $sformatf("reserve sequence: delete in L completed with %02h",
                                       status));
    repeat (500) @(posedge clk_i);
    ch_result_base(ChNodeL, base_words);
    ch_grow(ChNodeProbe + probe, 64, 64, "reserve sequence, probe", refused);
    outcome = (refused < 0) ? "placed" : "refused";
    ch_result_free(free_words);
    tb_info($sformatf(
            "reserve sequence: L's array moved to word %0d, probe %0d's 64-word add %s, %0d words free",
            base_words, probe, outcome, free_words));
    probe++;
    if (refused >= 0) settled = 1'b1;
    else ch_fill(node, "reserve sequence, filling after a delete in L");
  end
  ch_result_free(free_words);
  lk_check(settled, $sformatf(
           "reserve sequence: a 64-word add is still placed after %0d deletes in L, with %0d of %0d result words free",
           probe, free_words, rt_pool_units[PoolResult]));

  // Nodes of four entries (two words) until one is refused, so that nothing
  // of two words or more is free beside the reserve block
  node = ChNodeSmall;
  refused = -1;
  while (refused < 0 && node < int'(ChNodeSmall) + 512) begin
    ch_grow(node, 0, 3, "reserve sequence, small arrays", refused);
    if (refused >= 0 && refused != 3)
      lk_fail($sformatf("reserve sequence: small node %0d refused entry %0d", node, refused));
    node++;
  end
  lk_check(refused >= 0, "reserve sequence: small arrays never filled the pieces");
  ch_result_free(free_words);
  tb_info($sformatf("reserve sequence: %0d small arrays, %0d result words free", node - 1 -
                    ChNodeSmall, free_words));
  ch_check_full("reserve sequence");

  // The sequence, with lookups at full rate
  lk_model.journal_on = 1'b1;
  vsb_settle();
  vsb_clear_counts();
  rt_pool.delete();
  for (int k = 0; k < int'(l_entries); k++) rt_pool.push_back(ch_prefix(ch_entry(ChNodeL, k)));
  for (int k = 0; k < 33; k++) rt_pool.push_back(ch_prefix(ch_entry(ChNodeM, k)));
  for (int k = 0; k < 5; k++) rt_pool.push_back(ch_prefix(ch_entry(ChNodeS, k)));
  rt_stream_start();
  ch_run_one(OpRouteDelete, ch_entry(ChNodeS, 4), "reserve sequence, delete in S", status);
  ch_result_base(ChNodeS, base_words);
  $display("SEQUENCE delete in S (three words to two, takes the reserve block whole): status %02h, array at word %0d",
           status, base_words);
  lk_check(status == StOk, $sformatf("reserve sequence: delete in S completed with %02h", status));
  repeat (500) @(posedge clk_i);
  // The delete took the reserve block whole and gave it back, so the add
  // finds no split-off piece and may be refused for space
  ch_run_one(OpRouteAdd, ch_entry(ChNodeM, 32), "reserve sequence, add in M", status);
  ch_result_base(ChNodeM, base_words);
  $display("SEQUENCE add in M (16 words to 17): status %02h, array at word %0d", status,
           base_words);
  lk_check(status inside {StOk, StNoSpace}, $sformatf(
           "reserve sequence: add in M completed with %02h", status));
  repeat (500) @(posedge clk_i);
  l_entries--;
  ch_run_one(OpRouteDelete, ch_entry(ChNodeL, l_entries), "reserve sequence, delete in L",
             status);
  ch_result_base(ChNodeL, base_words);
  $display("SEQUENCE delete in L (%0d entries to %0d, a 64-word block): status %02h, array at word %0d",
           l_entries + 1, l_entries, status, base_words);
  lk_check(status == StOk, $sformatf(
           "reserve sequence: the delete that needs a 64-word block completed with %02h, expected ok",
           status));
  repeat (500) @(posedge clk_i);

  foreach (rt_pool[i]) probes.push_back(rt_pool[i]);
  il_sweep(probes, "reserve sequence, after the sequence");
  rt_stream_stop();
  vsb_report("reserve sequence");
  ch_extra_clear();
  ch_count("reserve sequence, end");
  lk_require(RsnNone, 200, "reserve sequence");
endtask

// ---------------------------------------------------------------------------
// The reserve sequence with prunes
// ---------------------------------------------------------------------------

// One prune run alone against the model; returns its status
task automatic ch_prune_one(input ms_route_t route, input string what, output gbl_status_e status);
  lk_cmd_statuses.delete();
  void'(rt_op(OpRoutePrune, route.vrf, route.family, route.len, route.addr));
  rt_run(what);
  status = lk_cmd_statuses.size() == 0 ? gbl_status_e'(8'hFF) : lk_cmd_statuses[0];
endtask

// The memory is filled as for the delete sequence, and the two deletes become
// prunes of a /32: one whose smaller array would split the last 64-word
// block, so it takes that block whole, and then one that needs a whole
// 64-word block. A prune may take the reserve as a delete does, so both must
// complete ok.
task automatic body_route_prune_reserve_sequence();
  int          refused;
  int          node;
  int          probe;
  int unsigned l_entries;
  longint      free_words;
  longint      base_words;
  bit          settled;
  gbl_status_e status;
  rt_prefix_t  probes[$];
  rt_setup();
  lk_model.journal_on = 1'b0;

  ch_grow(ChNodeS, 0, 4, "prune reserve sequence, node S", refused);
  lk_check(refused < 0, "prune reserve sequence: node S refused");
  ch_grow(ChNodeM, 0, 31, "prune reserve sequence, node M", refused);
  lk_check(refused < 0, "prune reserve sequence: node M refused");
  ch_grow(ChNodeL, 0, ChEntries - 1, "prune reserve sequence, node L", refused);
  lk_check(refused < 0, "prune reserve sequence: node L refused");
  l_entries = ChEntries;
  for (int w = 0; w < int'(ChProbes); w++) begin
    ch_grow(ChNodeProbe + w, 0, 63, "prune reserve sequence, probe node", refused);
    lk_check(refused < 0, "prune reserve sequence: a probe node refused");
  end
  node = 0;
  ch_fill(node, "prune reserve sequence, filling");

  // Down to one free 64-word block, as in the delete sequence
  settled = 1'b0;
  probe = 0;
  while (!settled && probe < int'(ChProbes)) begin
    l_entries--;
    ch_run_one(OpRouteDelete, ch_entry(ChNodeL, l_entries), "prune reserve sequence, L shrinks",
               status);
    lk_check(status == StOk, $sformatf("prune reserve sequence: delete in L completed with %02h",
                                       status));
    repeat (500) @(posedge clk_i);
    ch_grow(ChNodeProbe + probe, 64, 64, "prune reserve sequence, probe", refused);
    probe++;
    if (refused >= 0) settled = 1'b1;
    else ch_fill(node, "prune reserve sequence, filling after a delete in L");
  end
  ch_result_free(free_words);
  lk_check(settled, $sformatf(
           "prune reserve sequence: a 64-word add is still placed after %0d deletes in L, with %0d of %0d result words free",
           probe, free_words, rt_pool_units[PoolResult]));

  // Nothing of two words or more free beside the reserve block
  node = ChNodeSmall;
  refused = -1;
  while (refused < 0 && node < int'(ChNodeSmall) + 512) begin
    ch_grow(node, 0, 3, "prune reserve sequence, small arrays", refused);
    if (refused >= 0 && refused != 3)
      lk_fail($sformatf("prune reserve sequence: small node %0d refused entry %0d", node,
                        refused));
    node++;
  end
  lk_check(refused >= 0, "prune reserve sequence: small arrays never filled the pieces");
  ch_result_free(free_words);
  tb_info($sformatf("prune reserve sequence: %0d small arrays, %0d result words free", node - 1 -
                    ChNodeSmall, free_words));
  ch_check_full("prune reserve sequence");

  // The sequence, with lookups at full rate
  lk_model.journal_on = 1'b1;
  vsb_settle();
  vsb_clear_counts();
  rt_pool.delete();
  for (int k = 1; k < int'(l_entries); k++) rt_pool.push_back(ch_prefix(ch_entry(ChNodeL, k)));
  for (int k = 0; k < 33; k++) rt_pool.push_back(ch_prefix(ch_entry(ChNodeM, k)));
  for (int k = 0; k < 5; k++) rt_pool.push_back(ch_prefix(ch_entry(ChNodeS, k)));
  rt_stream_start();
  ch_prune_one(ch_entry(ChNodeS, 4), "prune reserve sequence, prune in S", status);
  ch_result_base(ChNodeS, base_words);
  $display("SEQUENCE prune in S (three words to two, takes the reserve block whole): status %02h, array at word %0d",
           status, base_words);
  lk_check(status == StOk, $sformatf("prune reserve sequence: prune in S completed with %02h",
                                     status));
  repeat (500) @(posedge clk_i);
  ch_run_one(OpRouteAdd, ch_entry(ChNodeM, 32), "prune reserve sequence, add in M", status);
  ch_result_base(ChNodeM, base_words);
  $display("SEQUENCE add in M (16 words to 17): status %02h, array at word %0d", status,
           base_words);
  lk_check(status inside {StOk, StNoSpace}, $sformatf(
           "prune reserve sequence: add in M completed with %02h", status));
  repeat (500) @(posedge clk_i);
  ch_prune_one(ch_entry(ChNodeL, 0), "prune reserve sequence, prune in L", status);
  ch_result_base(ChNodeL, base_words);
  $display("SEQUENCE prune in L (%0d entries to %0d, a 64-word block): status %02h, array at word %0d",
           l_entries, l_entries - 1, status, base_words);
  lk_check(status == StOk, $sformatf(
           "prune reserve sequence: the prune that needs a 64-word block completed with %02h, expected ok",
           status));
  repeat (500) @(posedge clk_i);

  foreach (rt_pool[i]) probes.push_back(rt_pool[i]);
  il_sweep(probes, "prune reserve sequence, after the sequence");
  rt_stream_stop();
  vsb_report("prune reserve sequence");
  ch_extra_clear();
  ch_count("prune reserve sequence, end");
  lk_require(RsnNone, 200, "prune reserve sequence");
endtask

// ---------------------------------------------------------------------------
// A prune over a node that a delete emptied in place
// ---------------------------------------------------------------------------

// Address in VRF 8 under one IPv6 node two levels above the last: group picks
// that node's place, parent the node one level above the last, and child the
// last-level node. Each route is the child's /(start + 2).
function automatic bit [127:0] ch_deep_addr(bit [127:0] anchor, int unsigned group,
                                            int unsigned parent, int unsigned child);
  int unsigned start;
  start = ref_last_level(FamilyV6) * Stride - ref_pad(FamilyV6);
  return anchor ^ (128'(group) << (128 - start + 12)) | (128'(parent) << (128 - start + 6)) |
      (128'(child) << (128 - start));
endfunction

// The last-level node bank is filled with leaf arrays of up to 64 leaves and
// then with one-leaf arrays until those are refused too, so it has no block
// left. A delete of a leaf in a full array then has no block for the copy and
// empties the leaf in place, which the walk sees as a leaf still linked. A
// prune of that leaf's range finds only the emptied node, and the interface
// specification has it complete ok rather than not found.
task automatic body_route_prune_emptied_node();
  bit [127:0]  anchor;
  bit [127:0]  addr;
  int unsigned start;
  int unsigned vrf;
  int unsigned last;
  int          refused;
  int          streak;
  int          group;
  int          tries;
  bit          emptied;
  rt_loc_t     loc;
  gbl_status_e status;
  longint      allocated[PoolCount];
  longint      free     [PoolCount];
  longint      leaked   [PoolCount];
  vrf = 8;
  last = ref_last_level(FamilyV6);
  start = last * Stride - ref_pad(FamilyV6);
  rt_setup();
  anchor = ref_prefix_mask(FamilyV6, start - 18, il_random_addr(FamilyV6));

  // Arrays of 64 leaves under one node, one leaf at a time
  for (int parent = 0; parent < 64; parent++) begin
    for (int child = 0; child < 64; child++)
      rt_add_or_full(vrf, FamilyV6, start + 2, ch_deep_addr(anchor, 0, parent, child),
                     rt_random_fwd(), 16'(1 << StNoSpace));
    rt_run("prune emptied node, large arrays");
  end
  refused = rt_status_count(StNoSpace);
  tb_info($sformatf("prune emptied node: %0d of 4,096 leaves refused", refused));

  // One-leaf arrays under fresh nodes until eight in a row are refused
  streak = 0;
  group = 1;
  for (int n = 0; n < 2048 && streak < 8; n++) begin
    if (n % 64 == 0 && n != 0) group++;
    rt_add_or_full(vrf, FamilyV6, start + 2, ch_deep_addr(anchor, group, n % 64, 0),
                   rt_random_fwd(), 16'(1 << StNoSpace));
    rt_run("prune emptied node, one-leaf arrays");
    if (rt_status_count(StNoSpace) > refused) streak++;
    else streak = 0;
    refused = rt_status_count(StNoSpace);
  end
  lk_check(streak >= 8, "prune emptied node: one-leaf arrays were never refused");
  repeat (2000) @(posedge clk_i);
  rt_pool_read(allocated, free, leaked);
  tb_info($sformatf("prune emptied node: pool %0d allocated %0d free %0d of %0d", last - 1,
                    allocated[last-1], free[last-1], rt_pool_units[last-1]));
  ch_extra_clear();
  ch_count("prune emptied node, full");

  // Deletes in the full arrays until one leaves its leaf linked
  rt_stream_start();
  emptied = 1'b0;
  for (tries = 0; tries < 16 && !emptied; tries++) begin
    addr = ch_deep_addr(anchor, 0, tries, 7);
    if (!lk_model.route_exists(VrfWidth'(vrf), FamilyV6, start + 2, addr)) continue;
    lk_cmd_statuses.delete();
    void'(rt_op(OpRouteDelete, vrf, FamilyV6, start + 2, addr));
    rt_run("prune emptied node, delete");
    rt_find(vrf, FamilyV6, addr, last, loc);
    emptied = loc.found;
  end
  $display("EMPTIED prune emptied node: %s after %0d deletes",
           emptied ? "a leaf emptied in place" : "no leaf emptied in place", tries);
  lk_check(emptied, "prune emptied node: no delete on the full bank left its leaf linked");

  // The prune of the emptied leaf's range must complete ok
  if (emptied) begin
    lk_cmd_statuses.delete();
    void'(rt_op(OpRoutePrune, vrf, FamilyV6, start, addr));
    rt_run("prune emptied node, prune");
    status = lk_cmd_statuses.size() == 0 ? gbl_status_e'(8'hFF) : lk_cmd_statuses[0];
    $display("PRUNE prune emptied node: status %02h", status);
    lk_check(status == StOk, $sformatf(
             "prune emptied node: a prune of a range holding only an emptied node completed with %02h, expected ok",
             status));
  end
  rt_stream_stop();
  repeat (1000) @(posedge clk_i);
  ch_count("prune emptied node, end");
  vsb_report("prune emptied node");
endtask

// ---------------------------------------------------------------------------
// The scrubber over an odd leaf array in a block that held full nodes
// ---------------------------------------------------------------------------

// Level-5 arrays of VRF 6. Parents P hold 33 last-level full nodes, grown one
// at a time, so each of their 64-unit blocks from 17 to 32 nodes is freed with
// node 16 in row 16. That node's route is chosen so that the row's upper half
// alone has odd parity. Parents Q then grow from 32 leaves to 33, whose
// 64-unit block ends in the low half of row 16 and leaves its upper half as
// it was. A stale upper half of odd parity there makes the row's parity odd.
localparam int unsigned ChScrubVrf = 6;
localparam int unsigned ChFullParents = 4;
localparam int unsigned ChLeafParents = 8;

function automatic bit [31:0] ch_child_addr(bit [31:0] parent, int unsigned c);
  return parent + (c << 6);
endfunction

task automatic ch_level5_array(input bit [31:0] parent, output int unsigned base,
                               output int unsigned count, output bit leaf);
  rt_loc_t   loc;
  gbl_node_t node;
  rt_find(ChScrubVrf, FamilyV4, parent, 4, loc);
  node  = gbl_node_t'(loc.word[NodeWidth-1:0]);
  base  = node.child_base;
  count = $countones(node.child_bitmap);
  leaf  = node.child_leaf;
  lk_check(loc.found && !loc.leaf, $sformatf("scrub odd leaf: parent %08h is not a full node",
                                             parent));
endtask

task automatic body_route_scrub_odd_leaf();
  bit          [ 31:0] full_parent[ChFullParents];
  bit          [ 31:0] leaf_parent[ChLeafParents];
  ms_route_t           route;
  int unsigned         base;
  int unsigned         count;
  bit                  leaf;
  word_t               word;
  int unsigned         row;
  int                  exposed;
  int                  stale;
  int                  control_hits;
  int                  polls;
  logic        [ 31:0] value;
  logic        [ 31:0] log_value;
  logic        [ 31:0] addr_value;
  int unsigned         control_row;
  string               upper;
  string               parity;
  rt_setup();
  lk_model.journal_on = 1'b0;
  for (int k = 0; k < int'(ChFullParents); k++) full_parent[k] = 32'h1400_0000 + (k << 12);
  for (int j = 0; j < int'(ChLeafParents); j++) leaf_parent[j] = 32'h1E00_0000 + (j << 12);

  // Leaf arrays of 32
  for (int j = 0; j < int'(ChLeafParents); j++) begin
    for (int c = 0; c < 32; c++)
      ch_op(OpRouteAdd, ch_route(ChScrubVrf, FamilyV4, 27, ch_child_addr(leaf_parent[j], c),
                                 lk_fwd(FwdNexthop, 1 + c)), 1'b0);
  end
  rt_run("scrub odd leaf, leaf arrays of 32");

  // Arrays of full nodes grown to 33, node 16 with an upper half of odd parity
  for (int k = 0; k < int'(ChFullParents); k++) begin
    for (int n = 0; n < 4; n++)
      ch_op(OpRouteAdd, ch_route(ChScrubVrf, FamilyV4, 32, full_parent[k] + 1 + n, lk_fwd(
            FwdNexthop, 5 + n)), 1'b0);
    for (int c = 1; c < 17; c++)
      ch_op(OpRouteAdd, ch_route(ChScrubVrf, FamilyV4, 32, ch_child_addr(full_parent[k], c) + 1,
                                 lk_fwd(FwdNexthop, 10)), 1'b0);
    rt_run("scrub odd leaf, full nodes");
    ch_level5_array(full_parent[k], base, count, leaf);
    lk_check(count == 17 && !leaf, $sformatf(
             "scrub odd leaf: parent %08h holds %0d children, leaves %0d", full_parent[k], count,
             leaf));
    rt_raw_read(int'(TblNode0) + 5, base / 2 + 16, word);
    if (!(^word[RowWidth-1:HalfWidth])) begin
      route = ch_route(ChScrubVrf, FamilyV4, 32, ch_child_addr(full_parent[k], 16) + 1, lk_fwd(
                       FwdNexthop, 11));
      ch_op(OpRouteModify, route, 1'b0);
      rt_run("scrub odd leaf, node 16 modified");
      rt_raw_read(int'(TblNode0) + 5, base / 2 + 16, word);
    end
    lk_check(^word[RowWidth-1:HalfWidth], $sformatf(
             "scrub odd leaf: row %0d of parent %08h keeps an upper half of even parity",
             base / 2 + 16, full_parent[k]));
    for (int c = 17; c < 33; c++)
      ch_op(OpRouteAdd, ch_route(ChScrubVrf, FamilyV4, 32, ch_child_addr(full_parent[k], c) + 1,
                                 lk_fwd(FwdNexthop, 12)), 1'b0);
    rt_run("scrub odd leaf, full nodes to 33");
  end
  repeat (500) @(posedge clk_i);

  // The 33rd leaf takes a 64-unit block
  for (int j = 0; j < int'(ChLeafParents); j++)
    ch_op(OpRouteAdd, ch_route(ChScrubVrf, FamilyV4, 27, ch_child_addr(leaf_parent[j], 32),
                               lk_fwd(FwdNexthop, 40)), 1'b0);
  lk_cmd_statuses.delete();
  rt_run("scrub odd leaf, 33rd leaves");
  lk_check(rt_status_count(StNoSpace) == 0, "scrub odd leaf: an add found no space");
  exposed = 0;
  stale = 0;
  for (int j = 0; j < int'(ChLeafParents); j++) begin
    ch_level5_array(leaf_parent[j], base, count, leaf);
    lk_check(count == 33 && leaf, $sformatf(
             "scrub odd leaf: parent %08h holds %0d children, leaves %0d", leaf_parent[j], count,
             leaf));
    row = (base + 32) / 2;
    rt_raw_read(int'(TblNode0) + 5, row, word);
    if (word[RowWidth-1:HalfWidth] != '0) stale++;
    if (^word[RowWidth-1:0]) exposed++;
    upper = (word[RowWidth-1:HalfWidth] != '0) ? "stale" : "zero";
    parity = (^word[RowWidth-1:0]) ? "odd" : "even";
    tb_info($sformatf("scrub odd leaf: parent %08h array at half row %0d, last row %0d upper half %s, row parity %s",
                      leaf_parent[j], base, row, upper, parity));
  end
  $display("SCRUB odd leaf arrays: %0d of %0d end in a row with a stale upper half, %0d rows with odd parity",
           stale, ChLeafParents, exposed);
  ch_extra_clear();
  ch_count("scrub odd leaf, arrays");

  // A control word the scrubber must report: the seed of the last VRF, which
  // no lookup here reads
  control_row = VrfCount - 1;
  rt_raw_write(TblSeed, control_row, '0, RawParityFlip, "scrub odd leaf, control word");
  rt_clear_log();
  lk_reg_write(RegScrubInterval, 1);
  // Each report is taken off the log before the next can come; the control
  // word comes round once a pass, so two sightings span a whole pass
  control_hits = 0;
  polls = 0;
  while (control_hits < 2 && polls < 600) begin
    repeat (2000) @(posedge clk_i);
    polls++;
    lk_reg_read(RegPerrCount, value);
    if (value == 0) continue;
    lk_reg_read(RegPerrLog, log_value);
    lk_reg_read(RegPerrAddr, addr_value);
    if (value == 1 && log_value[31] && log_value[4:0] == 5'(TblSeed) && addr_value == control_row)
    begin
      control_hits++;
    end else begin
      lk_fail($sformatf(
              "scrub odd leaf: the scrubber reported %0d parity errors in 2,000 clocks, the first in table %0d row %0d (PERR_LOG %08h)",
              value, log_value[4:0], addr_value, log_value));
    end
    rt_clear_log();
  end
  lk_reg_write(RegScrubInterval, 0);
  $display("SCRUB %0d sightings of the control word in %0d clocks", control_hits, polls * 2000);
  lk_check(control_hits >= 2, $sformatf(
           "scrub odd leaf: the control word was reported %0d times, a whole pass needs two",
           control_hits));
  rt_raw_write(TblSeed, control_row, '0, RawParityCompute, "scrub odd leaf, control repaired");
endtask

// ---------------------------------------------------------------------------
// Deletes that empty nodes
// ---------------------------------------------------------------------------

// Pools whose reachable units differ from a figure taken earlier, as text
function automatic string ch_units_changed(longint earlier[PoolCount]);
  string text;
  text = "";
  for (int p = 0; p < int'(PoolCount); p++) begin
    if (ch_reach_units[p] != earlier[p])
      text = {text, $sformatf(" pool %0d %0d to %0d;", p, earlier[p], ch_reach_units[p])};
  end
  return text;
endfunction

// Chains in VRF 9, beside a few routes that keep the roots and first levels.
// Order 0 deletes the deepest prefix first, 1 the shallowest, 2 at random.
task automatic ch_chain(input string what, input ms_route_t chain[$], input int order);
  ms_route_t doomed  [$];
  ms_route_t route;
  longint    earlier [PoolCount];
  string     changed;

  ch_count({what, ", before"});
  for (int p = 0; p < int'(PoolCount); p++) earlier[p] = ch_reach_units[p];
  foreach (chain[i]) void'(rt_track_op(OpRouteAdd, chain[i].vrf, chain[i].family, chain[i].len,
                                       chain[i].addr, chain[i].fwd));
  rt_run({what, ", adds"});
  ch_count({what, ", built"});
  // The chain is listed shallowest first
  doomed = chain;
  if (order == 0) doomed.reverse();
  if (order == 2) doomed.shuffle();
  foreach (doomed[i]) begin
    route = doomed[i];
    void'(rt_track_op(OpRouteDelete, route.vrf, route.family, route.len, route.addr));
    rt_run({what, ", delete"});
    repeat ($urandom_range(200, 60)) @(posedge clk_i);
    ch_count($sformatf("%s, after deleting /%0d", what, route.len));
  end
  changed = ch_units_changed(earlier);
  lk_check(changed == "", $sformatf(
           "%s: the pools hold other figures after every delete than before the adds, in units:%s",
           what, changed));
endtask

function automatic void ch_chain_of(bit family, bit [127:0] addr, int unsigned lens[$],
                                    ref ms_route_t chain[$]);
  chain = {};
  foreach (lens[i])
    chain.push_back(ch_route(9, family, lens[i], addr, lk_fwd(FwdNexthop, 20 + i)));
endfunction

task automatic body_route_delete_removes_nodes();
  ms_route_t  beside [$];
  ms_route_t  chain  [$];
  longint     baseline[PoolCount];
  int unsigned lens[$];
  bit [127:0] v6;
  rt_setup();
  beside.push_back(ch_route(9, FamilyV4, 0, 0, lk_fwd(FwdNexthop, 1)));
  beside.push_back(ch_route(9, FamilyV4, 16, 32'hC801_0000, lk_fwd(FwdNexthop, 2)));
  beside.push_back(ch_route(9, FamilyV4, 24, 32'h0A63_0100, lk_fwd(FwdNexthop, 3)));
  beside.push_back(ch_route(9, FamilyV6, 0, 0, lk_fwd(FwdNexthop, 4)));
  beside.push_back(ch_route(9, FamilyV6, 16, 128'h3000 << 112, lk_fwd(FwdNexthop, 5)));
  beside.push_back(ch_route(9, FamilyV6, 48, 128'h2001_0DB8_7700 << 80, lk_fwd(FwdNexthop, 6)));
  foreach (beside[i])
    void'(rt_track_op(OpRouteAdd, beside[i].vrf, beside[i].family, beside[i].len, beside[i].addr,
                      beside[i].fwd));
  rt_run("delete removes nodes, routes beside");
  ch_extra_clear();
  ch_count("delete removes nodes, before the chains");
  for (int p = 0; p < int'(PoolCount); p++) baseline[p] = ch_reach_units[p];

  rt_pool.delete();
  foreach (beside[i]) rt_pool.push_back(ch_prefix(beside[i]));
  rt_track_on = 1'b1;
  rt_stream_depth = 16;
  rt_stream_start();

  // IPv4, one prefix on every level down to a /32, deepest deleted first
  lens = {2, 8, 14, 20, 26, 32};
  ch_chain_of(FamilyV4, 32'h0A01_0203, lens, chain);
  foreach (chain[i]) rt_pool.push_back(ch_prefix(chain[i]));
  ch_chain("IPv4 chain, deepest first", chain, 0);

  // IPv6, one prefix on every level down to a /64, shallowest deleted first
  v6 = 128'h2001_0DB8_1234_5678_9ABC_DEF0_0000_0000;
  lens = {4, 10, 16, 22, 28, 34, 40, 46, 52, 58, 64};
  ch_chain_of(FamilyV6, v6, lens, chain);
  foreach (chain[i]) rt_pool.push_back(ch_prefix(chain[i]));
  ch_chain("IPv6 chain, shallowest first", chain, 1);

  // IPv4 with a level-4 node in the array form, deleted at random
  lens = {12, 16, 20, 21, 22, 24, 28, 31};
  ch_chain_of(FamilyV4, 32'hAC10_0506, lens, chain);
  foreach (chain[i]) rt_pool.push_back(ch_prefix(chain[i]));
  ch_chain("IPv4 chain with an array, at random", chain, 2);

  // One IPv6 /64 whose nodes above hold no prefix
  lens = {64};
  ch_chain_of(FamilyV6, 128'h2001_0DB8_4321_8765_0000_0000_0000_0000, lens, chain);
  foreach (chain[i]) rt_pool.push_back(ch_prefix(chain[i]));
  ch_chain("IPv6 /64 alone", chain, 0);

  rt_stream_stop();
  rt_track_on = 1'b0;
  ch_count("delete removes nodes, every chain deleted");
  lk_check(ch_units_changed(baseline) == "", $sformatf(
           "delete removes nodes: the pools hold other figures than before the chains, in units:%s",
           ch_units_changed(baseline)));
  vsb_report("delete removes nodes");
  rt_require_spanning(100, "delete removes nodes");
  lk_require(RsnNone, 500, "delete removes nodes");
endtask

// Arrays of full nodes whose children all go: the delete of the last child
// copies the array back as leaves, and the pools return to their figures with
// the leaves alone. Lookups run at full rate against the versioned model.
task automatic ch_reconvert(input string what, input ms_route_t nodes[$],
                            input ms_route_t children[$]);
  ms_route_t doomed   [$];
  longint    baseline [PoolCount];
  string     changed;

  foreach (nodes[i]) void'(rt_track_op(OpRouteAdd, nodes[i].vrf, nodes[i].family, nodes[i].len,
                                       nodes[i].addr, nodes[i].fwd));
  rt_run({what, ", leaves"});
  repeat (200) @(posedge clk_i);
  ch_count({what, ", leaves"});
  for (int p = 0; p < int'(PoolCount); p++) baseline[p] = ch_reach_units[p];
  foreach (children[i])
    void'(rt_track_op(OpRouteAdd, children[i].vrf, children[i].family, children[i].len,
                      children[i].addr, children[i].fwd));
  rt_run({what, ", children"});
  ch_count({what, ", full nodes"});
  lk_check(ch_units_changed(baseline) != "", $sformatf(
           "%s: the children took no node memory", what));
  doomed = children;
  doomed.shuffle();
  foreach (doomed[i]) begin
    void'(rt_track_op(OpRouteDelete, doomed[i].vrf, doomed[i].family, doomed[i].len,
                      doomed[i].addr));
    rt_run({what, ", delete"});
  end
  repeat (200) @(posedge clk_i);
  ch_count({what, ", every child deleted"});
  changed = ch_units_changed(baseline);
  lk_check(changed == "", $sformatf(
           "%s: the pools hold other figures than with the leaves alone, in units:%s", what,
           changed));
endtask

task automatic body_route_reconvert_leaves();
  ms_route_t beside   [$];
  ms_route_t nodes    [$];
  ms_route_t children [$];
  bit [127:0] v6;
  rt_setup();
  beside.push_back(ch_route(9, FamilyV4, 0, 0, lk_fwd(FwdNexthop, 1)));
  beside.push_back(ch_route(9, FamilyV4, 8, 32'h0A00_0000, lk_fwd(FwdNexthop, 2)));
  beside.push_back(ch_route(9, FamilyV6, 0, 0, lk_fwd(FwdNexthop, 3)));
  foreach (beside[i])
    void'(rt_track_op(OpRouteAdd, beside[i].vrf, beside[i].family, beside[i].len, beside[i].addr,
                      beside[i].fwd));
  rt_run("reconversion, routes beside");

  rt_pool.delete();
  foreach (beside[i]) rt_pool.push_back(ch_prefix(beside[i]));
  rt_track_on = 1'b1;
  rt_stream_depth = 16;
  rt_stream_start();

  // 24 level-3 nodes under 10.0.0.0/8, each a /17 with a /21 below it
  nodes.delete();
  children.delete();
  for (int unsigned c = 0; c < 24; c++) begin
    bit [31:0] addr;
    addr = 32'h0A00_0000 | ((c * 32'd10 % 64) << 18);
    nodes.push_back(ch_route(9, FamilyV4, 17, addr, lk_fwd(FwdNexthop, 100 + c)));
    children.push_back(ch_route(9, FamilyV4, 21, addr | 32'h0000_3000,
                                lk_fwd(FwdNexthop, 200 + c)));
  end
  foreach (nodes[i]) rt_pool.push_back(ch_prefix(nodes[i]));
  foreach (children[i]) rt_pool.push_back(ch_prefix(children[i]));
  ch_reconvert("IPv4 array of 24 on level 3", nodes, children);

  // Two IPv6 level-1 nodes under the root row, each with a host route below
  v6 = 128'h2001_0DB8_0000_0000_0000_0000_0000_0000;
  nodes.delete();
  children.delete();
  for (int unsigned c = 0; c < 2; c++) begin
    bit [127:0] addr;
    addr = v6 ^ (128'(c) << 125);
    nodes.push_back(ch_route(9, FamilyV6, 6, addr, lk_fwd(FwdNexthop, 300 + c)));
    children.push_back(ch_route(9, FamilyV6, 64, addr | 128'h1234, lk_fwd(FwdNexthop,
                                                                           400 + c)));
  end
  foreach (nodes[i]) rt_pool.push_back(ch_prefix(nodes[i]));
  foreach (children[i]) rt_pool.push_back(ch_prefix(children[i]));
  ch_reconvert("IPv6 array of two under the root row", nodes, children);

  rt_stream_stop();
  rt_track_on = 1'b0;
  vsb_report("reconversion");
  rt_require_spanning(50, "reconversion");
  lk_require(RsnNone, 500, "reconversion");
endtask

// A removal's copy drops what would be left behind. First a full node of a
// chain goes from an array whose other node has no child, so that node is
// copied back as a leaf. Then an empty sibling, planted by a raw write of an
// empty inline part as the delete's fallback on a full node bank leaves it,
// goes with the next removal from its array. Each time the pools are checked
// against the memory reachable from the root rows and against their figures
// before the routes.
task automatic ch_expect_units(input string what, input longint baseline[PoolCount]);
  string changed;
  repeat (200) @(posedge clk_i);
  ch_count(what);
  changed = ch_units_changed(baseline);
  lk_check(changed == "", $sformatf(
           "%s: the pools hold other figures than before the routes, in units:%s", what,
           changed));
endtask

task automatic body_route_delete_drops_siblings();
  ms_route_t beside   [$];
  ms_route_t chain;
  ms_route_t planted;
  ms_route_t removed;
  longint    baseline [PoolCount];
  rt_loc_t   loc;
  word_t     word;
  logic [HalfWidth-1:0] half_bits;
  gbl_node_t node;
  rt_setup();
  beside.push_back(ch_route(9, FamilyV4, 0, 0, lk_fwd(FwdNexthop, 1)));
  beside.push_back(ch_route(9, FamilyV4, 8, 32'h0A00_0000, lk_fwd(FwdNexthop, 2)));
  beside.push_back(ch_route(9, FamilyV4, 17, 32'h0A40_0000, lk_fwd(FwdNexthop, 3)));
  chain   = ch_route(9, FamilyV4, 21, 32'h0A00_3000, lk_fwd(FwdNexthop, 4));
  planted = ch_route(9, FamilyV4, 17, 32'h0A80_0000, lk_fwd(FwdNexthop, 5));
  removed = ch_route(9, FamilyV4, 17, 32'h0AC0_0000, lk_fwd(FwdNexthop, 6));
  foreach (beside[i])
    void'(rt_track_op(OpRouteAdd, beside[i].vrf, beside[i].family, beside[i].len, beside[i].addr,
                      beside[i].fwd));
  rt_run("dropped siblings, routes beside");

  rt_pool.delete();
  foreach (beside[i]) rt_pool.push_back(ch_prefix(beside[i]));
  rt_pool.push_back(ch_prefix(chain));
  rt_pool.push_back(ch_prefix(planted));
  rt_pool.push_back(ch_prefix(removed));
  rt_track_on = 1'b1;
  rt_stream_depth = 16;
  rt_stream_start();
  ch_extra_clear();
  repeat (200) @(posedge clk_i);
  ch_count("dropped siblings, leaf of 10.64.0.0/17 alone");
  for (int p = 0; p < int'(PoolCount); p++) baseline[p] = ch_reach_units[p];

  // The /21 makes 10.0.0.0/14 a full node with a child, so the level-3 array
  // under 10.0.0.0/8 becomes full. Its delete removes that node, and the
  // node of 10.64.0.0/17 goes back to a leaf in the copy.
  void'(rt_track_op(OpRouteAdd, chain.vrf, chain.family, chain.len, chain.addr, chain.fwd));
  rt_run("dropped siblings, chain added");
  rt_find(9, FamilyV4, 32'h0A40_0000, 3, loc);
  lk_check(loc.found && !loc.leaf, "dropped siblings: 10.64.0.0/14 is not a full node beside the chain");
  void'(rt_track_op(OpRouteDelete, chain.vrf, chain.family, chain.len, chain.addr));
  rt_run("dropped siblings, chain deleted");
  rt_find(9, FamilyV4, 32'h0A40_0000, 3, loc);
  lk_check(loc.found && loc.leaf, "dropped siblings: 10.64.0.0/14 stays a full node without a child");
  ch_expect_units("dropped siblings, chain deleted", baseline);

  // Two more leaves in the same array, one of them emptied by a raw write
  // while no lookup runs, as the fallback would write it
  void'(rt_track_op(OpRouteAdd, planted.vrf, planted.family, planted.len, planted.addr,
                    planted.fwd));
  void'(rt_track_op(OpRouteAdd, removed.vrf, removed.family, removed.len, removed.addr,
                    removed.fwd));
  rt_run("dropped siblings, two leaves added");
  rt_stream_stop();
  // The array is one of leaves unless the first part failed, and either way
  // the node gets an empty inline part with its parity made good
  rt_find(9, FamilyV4, 32'h0A80_0000, 3, loc);
  lk_check(loc.found, "dropped siblings: no node of 10.128.0.0/14");
  word = loc.word;
  if (loc.leaf) begin
    half_bits = '0;
    half_bits[0] = 1'b1;
    half_bits[HalfWidth-1] = 1'b1;
    word[loc.half*HalfWidth+:HalfWidth] = half_bits;
  end else begin
    node = gbl_node_t'(word[NodeWidth-1:0]);
    lk_check(node.child_bitmap == '0, "dropped siblings: 10.128.0.0/14 has a child");
    {node.internal_bitmap, node.result_base} = LeafWidth'(1);
    word[NodeWidth-1:0] = node;
    word[RowWidth-1] = ^node;
  end
  rt_raw_write(loc.table_id, loc.row, word, RawParityVerbatim, "dropped siblings, node emptied");
  void'(lk_model.begin_change());
  lk_model.delete_route(VrfWidth'(planted.vrf), planted.family, planted.len, planted.addr);
  rt_stream_start();

  // The delete of the other new leaf copies the array without both
  void'(rt_track_op(OpRouteDelete, removed.vrf, removed.family, removed.len, removed.addr));
  rt_run("dropped siblings, delete beside the empty leaf");
  rt_find(9, FamilyV4, 32'h0A80_0000, 3, loc);
  lk_check(!loc.found, "dropped siblings: the empty leaf of 10.128.0.0/14 is still in the trie");
  ch_expect_units("dropped siblings, empty leaf dropped", baseline);

  rt_stream_stop();
  rt_track_on = 1'b0;
  rt_sweep("dropped siblings, every route at the end");
  vsb_report("dropped siblings");
  rt_require_spanning(50, "dropped siblings");
  lk_require(RsnNone, 200, "dropped siblings");
endtask

// A sibling's removal beside a last-level full node whose child bitmap holds
// two /32s, under lookups. The survey must keep the level-5 array full, so
// the /32s stay found and the pools come back to their figure.
task automatic body_route_survey_last_level();
  ms_route_t routes  [$];
  ms_route_t removed;
  longint    baseline [PoolCount];
  rt_loc_t   loc;
  rt_setup();
  routes.push_back(ch_route(9, FamilyV4, 8, 32'h0A00_0000, lk_fwd(FwdNexthop, 1)));
  routes.push_back(ch_route(9, FamilyV4, 27, 32'h0A01_0200, lk_fwd(FwdNexthop, 2)));
  routes.push_back(ch_route(9, FamilyV4, 28, 32'h0A01_0200, lk_fwd(FwdNexthop, 3)));
  routes.push_back(ch_route(9, FamilyV4, 32, 32'h0A01_0201, lk_fwd(FwdNexthop, 4)));
  routes.push_back(ch_route(9, FamilyV4, 32, 32'h0A01_0202, lk_fwd(FwdNexthop, 5)));
  removed = ch_route(9, FamilyV4, 27, 32'h0A01_0240, lk_fwd(FwdNexthop, 6));
  foreach (routes[i])
    void'(rt_track_op(OpRouteAdd, routes[i].vrf, routes[i].family, routes[i].len, routes[i].addr,
                      routes[i].fwd));
  rt_run("last-level survey, routes added");
  rt_find(9, FamilyV4, 32'h0A01_0200, 5, loc);
  lk_check(loc.found && !loc.leaf, "last-level survey: 10.1.2.0/26 is not a full node");

  rt_pool.delete();
  foreach (routes[i]) rt_pool.push_back(ch_prefix(routes[i]));
  rt_pool.push_back(ch_prefix(removed));
  rt_track_on = 1'b1;
  rt_stream_depth = 16;
  rt_stream_start();
  ch_extra_clear();
  repeat (200) @(posedge clk_i);
  ch_count("last-level survey, before the sibling");
  for (int p = 0; p < int'(PoolCount); p++) baseline[p] = ch_reach_units[p];

  void'(rt_track_op(OpRouteAdd, removed.vrf, removed.family, removed.len, removed.addr,
                    removed.fwd));
  rt_run("last-level survey, sibling added");
  void'(rt_track_op(OpRouteDelete, removed.vrf, removed.family, removed.len, removed.addr));
  rt_run("last-level survey, sibling deleted");
  rt_find(9, FamilyV4, 32'h0A01_0240, 5, loc);
  lk_check(!loc.found, "last-level survey: the sibling's node is still in the trie");
  rt_find(9, FamilyV4, 32'h0A01_0200, 5, loc);
  lk_check(loc.found && !loc.leaf, "last-level survey: 10.1.2.0/26 was copied as a leaf");
  ch_expect_units("last-level survey, sibling deleted", baseline);

  rt_stream_stop();
  rt_track_on = 1'b0;
  rt_sweep("last-level survey, every route at the end");
  vsb_report("last-level survey");
  lk_require(RsnNone, 200, "last-level survey");
endtask

// ---------------------------------------------------------------------------
// Test list
// ---------------------------------------------------------------------------

`GBL_RT_TEST(route_churn)
`GBL_RT_TEST(route_churn_full)
`GBL_RT_TEST(route_prune_bad_word)
`GBL_RT_TEST(route_delete_reserve_sequence)
`GBL_RT_TEST(route_prune_bad_words)
`GBL_RT_TEST(route_prune_reserve_sequence)
`GBL_RT_TEST(route_prune_emptied_node)
`GBL_RT_TEST(route_scrub_odd_leaf)
`GBL_RT_TEST(route_delete_removes_nodes)
`GBL_RT_TEST(route_reconvert_leaves)
`GBL_RT_TEST(route_delete_drops_siblings)
`GBL_RT_TEST(route_survey_last_level)
