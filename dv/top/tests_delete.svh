// Top-level tests of route deletes on full memories, included in tb_top

// Last-level IPv4 nodes of VRF 12, laid out as the reserve sequence's: node n
// is the /26 at 100.0.0.0 + n * 64 and entry k below 64 its host k, above
// that its internal prefix k - 64. Targets count from 0, spares for the adds
// from 128, the fill from 256 and two-word arrays from 8192.
localparam int unsigned DlVrf = 12;
localparam int unsigned DlSpareFirst = 128;
localparam int unsigned DlSpares = 48;
localparam int unsigned DlBigSpareFirst = 200;
localparam int unsigned DlBigSpares = 6;
localparam int unsigned DlFillFirst = 256;
localparam int unsigned DlPadFirst = 8192;
localparam int unsigned DlPads = 1024;
localparam int unsigned DlFillEntries = 65;
localparam int unsigned DlReserveWords = 64;

// Entries of each target node. The first ones are the deletes the sequence
// names: five words to four, a 64-word block to 63 words, 33 words to 32,
// four words to four, two words to the inline form. The rest cover the
// other sizes once or twice.
localparam int unsigned DlTargets = 20;
localparam int unsigned DlTargetEntries[DlTargets] = '{
    9, 127, 65, 8, 4, 66, 5, 33, 34, 17, 64, 100, 6, 10, 65, 9, 4, 8, 67, 126
};

function automatic ms_route_t dl_entry(int unsigned node, int unsigned k);
  ms_route_t route;
  route = ch_entry(node, k);
  route.vrf = DlVrf;
  return route;
endfunction

// Result words an array of this many entries takes, zero in the inline form
function automatic longint dl_words(int unsigned entries);
  if (InlineLeaves && entries <= InlineSlots) return 0;
  return (longint'(entries) + 1) / 2;
endfunction

function automatic string dl_shape(int unsigned entries);
  longint words;
  words = dl_words(entries);
  if (words == 0) return $sformatf("%0d entries inline", entries);
  return $sformatf("%0d entries in %0d words (block %0d)", entries, words,
                   ch_block_units(PoolResult, words));
endfunction

// Entries first to last of a node in one run, outside the model's journal;
// returns the first refused entry or -1 and takes refused adds out of the model
task automatic dl_grow(input int unsigned node, input int unsigned first, input int unsigned last,
                       input string what, output int refused);
  lk_cmd_statuses.delete();
  for (int unsigned k = first; k <= last; k++) ch_op(OpRouteAdd, dl_entry(node, k), 1'b0);
  rt_run(what);
  refused = -1;
  foreach (lk_cmd_statuses[i]) begin
    if (lk_cmd_statuses[i] == StOk) continue;
    ch_undo(OpRouteAdd, dl_entry(node, first + i));
    if (refused < 0) refused = int'(first) + i;
  end
endtask

// Targets, spares of three entries, big spares of 64, then fill nodes of 65
// entries (a 64-word block each) until an add completes with no space
int unsigned dl_fill_nodes;
int          dl_fill_refused;

task automatic dl_build_and_fill(input string what);
  int          refused;
  int unsigned node;
  int unsigned limit;
  logic [31:0] value;
  lk_model.journal_on = 1'b0;
  for (int t = 0; t < int'(DlTargets); t++) begin
    dl_grow(t, 0, DlTargetEntries[t] - 1, {what, ", targets"}, refused);
    lk_check(refused < 0, $sformatf("%s: target node %0d refused entry %0d", what, t, refused));
  end
  for (int s = 0; s < int'(DlSpares); s++) begin
    dl_grow(DlSpareFirst + s, 0, 2, {what, ", spares"}, refused);
    lk_check(refused < 0, $sformatf("%s: spare node %0d refused entry %0d", what, s, refused));
  end
  for (int s = 0; s < int'(DlBigSpares); s++) begin
    dl_grow(DlBigSpareFirst + s, 0, 63, {what, ", big spares"}, refused);
    lk_check(refused < 0, $sformatf("%s: big spare %0d refused entry %0d", what, s, refused));
  end
  node = DlFillFirst;
  limit = DlFillFirst + rt_pool_units[PoolResult] / DlReserveWords + 64;
  refused = -1;
  while (refused < 0 && node < limit) begin
    dl_grow(node, 0, DlFillEntries - 1, {what, ", filling"}, refused);
    node++;
  end
  dl_fill_nodes = node - DlFillFirst;
  dl_fill_refused = refused;
  lk_reg_read(RtRegPoolFree + 12'(16 * PoolResult), value);
  tb_info($sformatf("%s: %0d fill nodes, the last refused entry %0d, %0d result words free", what,
                    dl_fill_nodes, refused, value));
  lk_check(refused >= 0, $sformatf("%s: %0d fill nodes placed and no add refused", what,
                                   dl_fill_nodes));
endtask

// Prefixes the stream draws keys from: every target, spare and a few fill nodes
function automatic void dl_stream_pool();
  rt_pool.delete();
  for (int t = 0; t < int'(DlTargets); t++)
    for (int unsigned k = 0; k < DlTargetEntries[t]; k++)
      rt_pool.push_back(ch_prefix(dl_entry(t, k)));
  for (int s = 0; s < int'(DlSpares); s++)
    for (int unsigned k = 0; k < 4; k++) rt_pool.push_back(ch_prefix(dl_entry(DlSpareFirst + s, k)));
  for (int s = 0; s < int'(DlBigSpares); s++)
    rt_pool.push_back(ch_prefix(dl_entry(DlBigSpareFirst + s, 64)));
  for (int n = 0; n < 8; n++)
    for (int unsigned k = 60; k < DlFillEntries; k++)
      rt_pool.push_back(ch_prefix(dl_entry(DlFillFirst + n, k)));
endfunction

// The model's routes of the targets and spares, swept at the end
function automatic void dl_probes(ref rt_prefix_t probes[$]);
  probes = {};
  foreach (rt_pool[i]) begin
    if (lk_model.route_exists(VrfWidth'(rt_pool[i].vrf), rt_pool[i].family, rt_pool[i].len,
                              rt_pool[i].addr) || $urandom_range(3) == 0)
      probes.push_back(rt_pool[i]);
  end
endfunction

// ---------------------------------------------------------------------------
// Deletes on a full result memory
// ---------------------------------------------------------------------------

typedef struct {
  bit          add;
  int unsigned node;
  int unsigned entry;
  int unsigned held;
} dl_op_t;

function automatic dl_op_t dl_delete_op(ref int unsigned entries[DlTargets], input int t);
  dl_op_t op;
  op.add = 1'b0;
  op.node = t;
  op.held = entries[t];
  op.entry = entries[t] - 1;
  entries[t]--;
  return op;
endfunction

// A spare's fourth entry, which asks for a two-word array, or a big spare's
// 65th, which asks for a 64-word block
function automatic dl_op_t dl_add_op(ref int unsigned small_next, ref int unsigned big_next);
  dl_op_t op;
  op.add = 1'b1;
  if (big_next < DlBigSpares && $urandom_range(3) == 0) begin
    op.node = DlBigSpareFirst + big_next++;
    op.entry = 64;
  end else begin
    op.node = DlSpareFirst + small_next % DlSpares;
    op.entry = 3 + small_next / DlSpares;
    small_next++;
  end
  op.held = op.entry;
  return op;
endfunction

// Fill the result memory until an add is refused, then with lookups at full
// rate: two deletes in a row (five words to four, then one that needs a
// 64-word block), an add, a delete of 66 entries to 65, and then one or two
// deletes of every target in random order with adds between them at random.
// Every delete must complete ok, adds may complete with no space, and at the
// end the pools hold exactly what the trie reaches and nothing has leaked.
// With pieces set, two-word arrays then fill every free block below 64 words
// until one is refused, so the first delete must split the reserve block.
task automatic dl_full_memory(input bit pieces, input string what);
  dl_op_t       ops      [$];
  dl_op_t       rest     [$];
  dl_op_t       op;
  int unsigned  entries  [DlTargets];
  int unsigned  small_next;
  int unsigned  big_next;
  int           failed_deletes;
  int           refused_adds;
  int           placed_adds;
  int           refused;
  int unsigned  node;
  ms_route_t    route;
  gbl_status_e  status;
  rt_prefix_t   probes   [$];
  logic  [31:0] value;
  string        label;
  rt_setup();
  dl_build_and_fill(what);
  if (pieces) begin
    node = DlPadFirst;
    refused = -1;
    while (refused < 0 && node < DlPadFirst + DlPads) begin
      dl_grow(node, 0, 3, {what, ", two-word arrays"}, refused);
      node++;
    end
    lk_reg_read(RtRegPoolFree + 12'(16 * PoolResult), value);
    tb_info($sformatf("%s: %0d two-word arrays, the last refused entry %0d, %0d result words free",
                      what, node - DlPadFirst, refused, value));
    lk_check(refused == 3, $sformatf("%s: two-word arrays ended with entry %0d refused", what,
                                     refused));
  end
  for (int t = 0; t < int'(DlTargets); t++) entries[t] = DlTargetEntries[t];
  small_next = 0;
  big_next = 0;

  // The named sequence
  ops.push_back(dl_delete_op(entries, 0));
  ops.push_back(dl_delete_op(entries, 1));
  ops.push_back(dl_add_op(small_next, big_next));
  ops.push_back(dl_delete_op(entries, 5));
  // Every target once more, some twice, shuffled
  for (int t = 0; t < int'(DlTargets); t++) begin
    if (t != 0 && t != 1 && t != 5) rest.push_back(dl_delete_op(entries, t));
    if ($urandom_range(1)) rest.push_back(dl_delete_op(entries, t));
  end
  rest.shuffle();
  foreach (rest[i]) begin
    if ($urandom_range(2) == 0) ops.push_back(dl_add_op(small_next, big_next));
    ops.push_back(rest[i]);
  end
  // Entries each delete finds, in command order
  for (int t = 0; t < int'(DlTargets); t++) entries[t] = DlTargetEntries[t];
  foreach (ops[i]) begin
    if (ops[i].add) continue;
    ops[i].held = entries[ops[i].node];
    entries[ops[i].node]--;
  end

  lk_model.journal_on = 1'b1;
  vsb_settle();
  vsb_clear_counts();
  dl_stream_pool();
  rt_stream_depth = 16;
  rt_stream_start();
  repeat (500) @(posedge clk_i);

  foreach (ops[i]) begin
    route = dl_entry(ops[i].node, ops[i].entry);
    if (ops[i].add) begin
      ch_op(OpRouteAdd, route);
    end else begin
      ch_op(OpRouteDelete, route);
      lk_cmd_q[$].other_ok = '0;
    end
  end
  lk_cmd_statuses.delete();
  rt_run({what, ", deletes and adds"});

  failed_deletes = 0;
  refused_adds = 0;
  placed_adds = 0;
  foreach (ops[i]) begin
    status = (i < lk_cmd_statuses.size()) ? lk_cmd_statuses[i] : gbl_status_e'(8'hFF);
    op = ops[i];
    if (op.add) begin
      if (status == StOk) placed_adds++;
      else refused_adds++;
      label = $sformatf("add node %0d entry %0d (%s)", op.node, op.entry, dl_shape(op.entry + 1));
    end else begin
      if (status != StOk) failed_deletes++;
      label = $sformatf("delete node %0d entry %0d (%s to %s)", op.node, op.entry,
                        dl_shape(op.held), dl_shape(op.held - 1));
    end
    $display("OP %s %0d: %s: status %02h", what, i, label, status);
  end
  lk_check(lk_cmd_statuses.size() == ops.size(), $sformatf(
           "%s: %0d completions for %0d commands", what, lk_cmd_statuses.size(), ops.size()));
  lk_reg_read(RtRegPoolFree + 12'(16 * PoolResult), value);
  $display("SUMMARY %s: %0d deletes failed, %0d adds placed, %0d refused, %0d result words free",
           what, failed_deletes, placed_adds, refused_adds, value);

  // Routes the model holds, and the pools against the trie
  repeat (500) @(posedge clk_i);
  dl_probes(probes);
  il_sweep(probes, {what, ", after the deletes"});
  rt_stream_stop();
  vsb_report(what);
  rt_require_spanning(200, what);
  ch_extra_clear();
  ch_count({what, ", end"});
  lk_reg_read(RtRegRouteLeak, value);
  lk_check(value == 0, $sformatf("%s: ROUTE_LEAK %0d", what, value));
  lk_require(RsnNone, 200, what);
endtask

task automatic body_route_delete_full_memory();
  dl_full_memory(1'b0, "full memory");
endtask

task automatic body_route_delete_full_reserve();
  dl_full_memory(1'b1, "full reserve");
endtask

// ---------------------------------------------------------------------------
// Reset in the middle of a delete on a full result memory
// ---------------------------------------------------------------------------

// The delete of the 127-entry target, whose new 63-word array is copied in
// free cycles under full lookup load. Reset falls after its last beat and
// before its completion. The block then starts empty with every unit free,
// and after the same fill the same delete completes ok with nothing lost.
task automatic body_route_delete_reset_full();
  ms_route_t     route;
  bit     [ 7:0] tag;
  longint        target;
  int unsigned   delay;
  int            version;
  longint        alloc_a [PoolCount];
  longint        free_a  [PoolCount];
  longint        leak_a  [PoolCount];
  longint        start;
  bit            settled;
  word_t         word;
  gbl_status_e   status;
  rt_prefix_t    probes  [$];
  logic   [31:0] value;
  rt_setup();
  dl_build_and_fill("reset mid-delete, first fill");
  lk_model.journal_on = 1'b1;
  vsb_settle();
  vsb_clear_counts();
  dl_stream_pool();
  rt_stream_depth = 16;
  rt_stream_start();
  repeat (500) @(posedge clk_i);

  // Keys in flight may see the delete's commit before the reset
  route = dl_entry(1, DlTargetEntries[1] - 1);
  tag = next_tag();
  version = lk_model.begin_change();
  lk_model.delete_route(VrfWidth'(route.vrf), route.family, route.len, route.addr);
  vsb_track(OpRouteDelete, tag, version);
  target = cmd_beats_accepted + 3;
  cmd_push(tb_header(OpRouteDelete, tag, 1'b0, route_arg(DlVrf, FamilyV4, route.len)),
           '{route.addr[127:64], route.addr[63:0]});
  while (cmd_beats_accepted < target) @(posedge clk_i);
  delay = $urandom_range(400, 60);
  repeat (delay) @(posedge clk_i);
  tb_info($sformatf("reset mid-delete: reset %0d clocks after the delete's last beat, %0d completions received",
                    delay, cpl_q.size()));
  lk_check(cpl_q.size() == 0, $sformatf(
           "reset mid-delete: the delete completed within %0d clocks, before the reset", delay));
  rt_stream_on = 1'b0;
  reset_assert();
  repeat (8) @(posedge clk_i);
  cpl_q.delete();
  reset_release();
  wait_init();

  // Every unit free once the pools are built, no root holds a route
  lk_loaded.delete();
  rt_setup();
  start = cycle;
  settled = 1'b0;
  while (!settled && cycle - start < 100000) begin
    rt_pool_read(alloc_a, free_a, leak_a);
    settled = 1'b1;
    for (int p = 0; p < int'(PoolCount); p++)
      if (free_a[p] != rt_pool_units[p]) settled = 1'b0;
    if (!settled) repeat (1000) @(posedge clk_i);
  end
  for (int p = 0; p < int'(PoolCount); p++) begin
    lk_check(alloc_a[p] == 0 && free_a[p] == rt_pool_units[p] && leak_a[p] == 0, $sformatf(
             "reset mid-delete: pool %0d allocated %0d free %0d leaked %0d after reset, expected 0, %0d, 0",
             p, alloc_a[p], free_a[p], leak_a[p], rt_pool_units[p]));
  end
  for (int f = 0; f < 2; f++) begin
    rt_raw_read(TblNode0, tb_root_row(f, DlVrf), word);
    lk_check(word == '0, $sformatf("reset mid-delete: root of VRF %0d family %0d not empty: %048h",
                                   DlVrf, f, word));
  end
  lk_reg_read(RtRegRouteLeak, value);
  lk_check(value == 0, $sformatf("reset mid-delete: ROUTE_LEAK %0d after reset", value));

  // The same fill and the same delete
  dl_build_and_fill("reset mid-delete, second fill");
  lk_model.journal_on = 1'b1;
  vsb_settle();
  vsb_clear_counts();
  dl_stream_pool();
  rt_stream_start();
  repeat (500) @(posedge clk_i);
  lk_cmd_statuses.delete();
  ch_op(OpRouteDelete, route);
  lk_cmd_q[$].other_ok = '0;
  rt_run("reset mid-delete, the delete again");
  status = lk_cmd_statuses.size() == 0 ? gbl_status_e'(8'hFF) : lk_cmd_statuses[0];
  $display("SEQUENCE reset mid-delete: the delete again (%s to %s) completed with status %02h",
           dl_shape(DlTargetEntries[1]), dl_shape(DlTargetEntries[1] - 1), status);
  repeat (500) @(posedge clk_i);
  dl_probes(probes);
  il_sweep(probes, "reset mid-delete, after the delete");
  rt_stream_stop();
  vsb_report("reset mid-delete");
  ch_extra_clear();
  ch_count("reset mid-delete, end");
  lk_require(RsnNone, 200, "reset mid-delete");
endtask

// ---------------------------------------------------------------------------
// Arrays of full nodes left without children
// ---------------------------------------------------------------------------

localparam int unsigned DlChildlessVrf = 13;

// Pool registers once the engines are idle and limbo has drained: each pool's
// sum, and its allocated units against the baseline plus the expected change
task automatic dl_expect_pools(input string what, input longint baseline[PoolCount],
                               input longint change[PoolCount]);
  longint allocated[PoolCount];
  longint free     [PoolCount];
  longint leaked   [PoolCount];
  string  text;
  repeat (1000) @(posedge clk_i);
  rt_pool_read(allocated, free, leaked);
  text = "";
  for (int p = 0; p < int'(PoolCount); p++) begin
    text = {text, $sformatf(" %0d", allocated[p] - baseline[p])};
    lk_check(allocated[p] + free[p] + leaked[p] == rt_pool_units[p], $sformatf(
             "%s: pool %0d allocated %0d, free %0d and leaked %0d add up to %0d, not %0d", what, p,
             allocated[p], free[p], leaked[p], allocated[p] + free[p] + leaked[p],
             rt_pool_units[p]));
    lk_check(allocated[p] == baseline[p] + change[p], $sformatf(
             "%s: pool %0d allocates %0d units more than before the routes, expected %0d", what,
             p, allocated[p] - baseline[p], change[p]));
  end
  $display("POOLS %s: allocated beyond the baseline by pool:%s", what, text);
endtask

function automatic void dl_change_clear(ref longint change[PoolCount]);
  for (int p = 0; p < int'(PoolCount); p++) change[p] = 0;
endfunction

// One command at a time against the model, with the stream running
task automatic dl_route(input logic [7:0] opcode, input ms_route_t route, input string what);
  void'(rt_track_op(opcode, route.vrf, route.family, route.len, route.addr, route.fwd));
  rt_run(what);
  repeat ($urandom_range(120, 40)) @(posedge clk_i);
endtask

// IPv4: four /20 nodes under 10.0.0.0/14 with a /24 each, two of them with
// /28s below, so the level-4 array holds four full nodes (eight half rows).
// The /28s go one by one. Once none of the four has a child, the route
// engine's section plans the array copied back as four leaves. IPv6: three
// /46 nodes under one /40 with a /48 each and one /56 below one of them.
task automatic body_route_delete_childless_full();
  ms_route_t   v4_top  [$];
  ms_route_t   v4_low  [$];
  ms_route_t   v6_top  [$];
  ms_route_t   v6_low;
  longint      baseline[PoolCount];
  longint      change  [PoolCount];
  longint      ignored [PoolCount];
  bit  [127:0] v6_base;
  rt_setup();
  rt_pool_read(baseline, ignored, ignored);
  for (int n = 0; n < 4; n++)
    v4_top.push_back(ch_route(DlChildlessVrf, FamilyV4, 24, 32'h0A00_0100 + (n << 12),
                              lk_fwd(FwdNexthop, 1 + n)));
  v4_low.push_back(ch_route(DlChildlessVrf, FamilyV4, 28, 32'h0A00_0010, lk_fwd(FwdNexthop, 11)));
  v4_low.push_back(ch_route(DlChildlessVrf, FamilyV4, 28, 32'h0A00_2010, lk_fwd(FwdNexthop, 12)));
  v4_low.push_back(ch_route(DlChildlessVrf, FamilyV4, 28, 32'h0A00_0050, lk_fwd(FwdNexthop, 13)));
  v6_base = 128'h2001_0DB8_1200_0000_0000_0000_0000_0000;
  for (int n = 0; n < 3; n++)
    v6_top.push_back(ch_route(DlChildlessVrf, FamilyV6, 48, v6_base | (128'(4 * n) << 80),
                              lk_fwd(FwdNexthop, 21 + n)));
  v6_low = ch_route(DlChildlessVrf, FamilyV6, 56, 128'h2001_0DB8_1204_AB00 << 64,
                    lk_fwd(FwdNexthop, 31));

  rt_pool.delete();
  foreach (v4_top[i]) rt_pool.push_back(ch_prefix(v4_top[i]));
  foreach (v4_low[i]) rt_pool.push_back(ch_prefix(v4_low[i]));
  foreach (v6_top[i]) rt_pool.push_back(ch_prefix(v6_top[i]));
  rt_pool.push_back(ch_prefix(v6_low));
  rt_track_on = 1'b1;
  rt_stream_depth = 16;
  rt_stream_start();

  // IPv4: one full node on levels 1 to 3, four full nodes on level 4, and
  // level-5 arrays of two leaves and one leaf; every prefix inline
  foreach (v4_top[i]) dl_route(OpRouteAdd, v4_top[i], "childless IPv4, /24s");
  foreach (v4_low[i]) dl_route(OpRouteAdd, v4_low[i], "childless IPv4, /28s");
  dl_change_clear(change);
  change[0] = 2;
  change[1] = 2;
  change[2] = 2;
  change[3] = 8;
  change[4] = 3;
  dl_expect_pools("childless IPv4, built", baseline, change);
  dl_route(OpRouteDelete, v4_low[0], "childless IPv4, first /28 of 10.0.0.0/20");
  change[4] = 2;
  dl_expect_pools("childless IPv4, a sibling leaf left under 10.0.0.0/20", baseline, change);
  dl_route(OpRouteDelete, v4_low[1], "childless IPv4, the /28 of 10.0.32.0/20");
  change[4] = 1;
  dl_expect_pools("childless IPv4, one child left in the array", baseline, change);
  dl_route(OpRouteDelete, v4_low[2], "childless IPv4, the last /28");
  change[3] = 4;
  change[4] = 0;
  dl_expect_pools("childless IPv4, no child below the level-4 array", baseline, change);

  // IPv6: one full node on levels 1 to 7, three on level 8, one leaf on level 9
  rt_pool_read(baseline, ignored, ignored);
  foreach (v6_top[i]) dl_route(OpRouteAdd, v6_top[i], "childless IPv6, /48s");
  dl_route(OpRouteAdd, v6_low, "childless IPv6, /56");
  dl_change_clear(change);
  for (int p = 0; p < 7; p++) change[p] = 2;
  change[7] = 6;
  change[8] = 1;
  dl_expect_pools("childless IPv6, built", baseline, change);
  dl_route(OpRouteDelete, v6_low, "childless IPv6, the /56");
  change[7] = 3;
  change[8] = 0;
  dl_expect_pools("childless IPv6, no child below the level-8 array", baseline, change);

  rt_stream_stop();
  rt_track_on = 1'b0;
  rt_sweep("childless, every route at the end");
  vsb_report("childless");
  ch_extra_clear();
  ch_count("childless, end");
  lk_require(RsnNone, 200, "childless");
endtask

// ---------------------------------------------------------------------------
// Test list
// ---------------------------------------------------------------------------

`GBL_RT_TEST(route_delete_full_memory)
`GBL_RT_TEST(route_delete_full_reserve)
`GBL_RT_TEST(route_delete_reset_full)
`GBL_RT_TEST(route_delete_childless_full)
