// Top-level update rate of route commands that copy or survey a whole child array, included in tb_top

// IPv4 levels 1 to 5 start at /2, /8, /14, /20 and /26. The level-3 node of
// 10.0.0.0/14 in VRF 5 holds lengths 14 to 19, and its 64 children are the
// level-4 nodes of the /20s 10.0.0.0/20 to 10.3.240.0/20. One /24 in each
// /20 makes them 64 leaves of one array, and a prefix of 26 to 32 bits in a
// /20 gives that leaf a level-5 child.
localparam int unsigned NrVrf = 5;
localparam bit [127:0] NrWide = 128'h0A00_0000;
localparam int unsigned NrWideLen = 14;
localparam int unsigned NrArrayLevel = 3;
localparam int unsigned NrChildren = 64;
localparam int unsigned NrPairs = 12;
localparam int unsigned NrStreamDepth = 16;
localparam int unsigned NrSpanningLeast = 100;

typedef struct {
  logic [7:0] opcode;
  ms_route_t  route;
} nr_step_t;

// Prefixes of the running batch
rt_prefix_t nr_focus_q    [$];
longint     nr_focus_base;
bit         nr_stream_on;
longint     nr_keys_sent;

initial begin
  nr_stream_on  = 1'b0;
  nr_keys_sent  = 0;
  nr_focus_base = 0;
end

// Units before the measured updates
longint nr_baseline[PoolCount];

// ---------------------------------------------------------------------------
// Key stream
// ---------------------------------------------------------------------------

// Every key falls in the /14, so it reads the level-3 node and one node of
// the level-4 array. Half of them fall in the prefix of the oldest command
// not yet completed or of the one after it, which reach level 5 while a
// test's child is there.
function automatic gbl_key_t nr_pick_key();
  int         first;
  int         pick;
  bit [127:0] dst;
  dst = lk_inside(FamilyV4, NrWideLen, NrWide);
  if (nr_focus_q.size() != 0 && $urandom_range(1)) begin
    first = int'(lk_cmd_done - nr_focus_base);
    if (first < 0) first = 0;
    pick = first + int'($urandom_range(1));
    if (pick >= nr_focus_q.size()) pick = nr_focus_q.size() - 1;
    dst = lk_inside(FamilyV4, nr_focus_q[pick].len, nr_focus_q[pick].addr);
  end
  return rt_key(NrVrf, FamilyV4, dst);
endfunction

initial begin : nr_streamer
  seed_process(300);
  forever begin
    wait (nr_stream_on);
    while (nr_stream_on) begin
      while (key_q.size() < int'(NrStreamDepth) && nr_stream_on) begin
        void'(vsb_send(nr_pick_key(), "node rate stream"));
        nr_keys_sent++;
      end
      @(posedge clk_i);
    end
  end
end

// Stream on, pipeline full
task automatic nr_stream_start();
  vsb_settle();
  vsb_clear_counts();
  nr_keys_sent = 0;
  nr_stream_on = 1'b1;
  repeat (200) @(posedge clk_i);
endtask

task automatic nr_stream_stop();
  nr_stream_on = 1'b0;
  @(posedge clk_i);
  lk_wait(200000);
  vsb_drain();
endtask

// ---------------------------------------------------------------------------
// Routes and checks
// ---------------------------------------------------------------------------

function automatic ms_route_t nr_leaf(int unsigned child);
  bit [31:0] addr;
  addr = 32'h0A00_0000 | (32'(child) << 12) | (32'((child * 5) % 16) << 8);
  return ch_route(NrVrf, FamilyV4, 24, 128'(addr), lk_fwd(FwdNexthop, 1 + child));
endfunction

// A level-5 prefix under a leaf
function automatic ms_route_t nr_below(int unsigned child);
  bit [127:0] addr;
  addr = lk_inside(FamilyV4, 20, 128'(32'h0A00_0000 | (32'(child) << 12)));
  return ch_route(NrVrf, FamilyV4, $urandom_range(32, 26), addr, rt_random_fwd());
endfunction

function automatic nr_step_t nr_step(logic [7:0] opcode, ms_route_t route);
  nr_step_t step;
  step.opcode = opcode;
  step.route  = route;
  return step;
endfunction

// The /14 and its 64 leaves
task automatic nr_load(input string what, input ms_route_t extra[$]);
  ms_route_t routes[$];
  routes.push_back(ch_route(NrVrf, FamilyV4, NrWideLen, NrWide, lk_fwd(FwdNexthop, 1)));
  for (int unsigned c = 0; c < NrChildren; c++) routes.push_back(nr_leaf(c));
  foreach (extra[i]) routes.push_back(extra[i]);
  foreach (routes[i])
    void'(rt_op(
        OpRouteAdd, routes[i].vrf, routes[i].family, routes[i].len, routes[i].addr, routes[i].fwd
    ));
  rt_run(what);
  lk_check(rt_status_count(StOk) == routes.size(), $sformatf(
           "%s: %0d of %0d adds completed ok", what, rt_status_count(StOk), routes.size()));
endtask

// Form of the /14's child array
task automatic nr_array_check(input string what, input int unsigned count, input bit leaves);
  rt_loc_t     loc;
  gbl_node_t   node;
  int unsigned children;
  rt_find(NrVrf, FamilyV4, NrWide, NrArrayLevel, loc);
  node = gbl_node_t'(loc.word[NodeWidth-1:0]);
  children = $countones(node.child_bitmap);
  lk_check(loc.found && !loc.leaf, $sformatf(
           "%s: no full node of 10.0.0.0/14 on level %0d", what, NrArrayLevel));
  lk_check(children == count && node.child_leaf == leaves, $sformatf(
           "%s: the node of 10.0.0.0/14 has %0d children as %s, expected %0d as %s",
           what,
           children,
           node.child_leaf ? "leaves" : "full nodes",
           count,
           leaves ? "leaves" : "full nodes"
           ));
endtask

// Units reachable from the VRF's IPv4 root row against the pool registers.
// No other root row holds a route in these tests.
task automatic nr_units(input string what);
  ch_word_t root;
  root.level = 0;
  root.family = FamilyV4;
  root.leaf = 1'b0;
  root.row = tb_root_row(FamilyV4, NrVrf);
  root.half = 0;
  ch_reach_start.delete();
  ch_reach_start.push_back(root);
  ch_reach(what);
  ch_reach_start.delete();
  lk_check(ch_reach_bad == 0, $sformatf(
           "%s: %0d reachable words with bad parity", what, ch_reach_bad));
  ch_serve(ChServePools);
endtask

// Commands back to back
task automatic nr_run(input string what, input nr_step_t steps[$], output longint clocks,
                      output longint keys);
  ms_route_t route;
  longint    keys_first;
  lk_check(lk_cmd_q.size() == 0, $sformatf(
           "%s: %0d commands already queued", what, lk_cmd_q.size()));
  nr_focus_q.delete();
  nr_focus_base = lk_cmd_done;
  foreach (steps[i]) begin
    route = steps[i].route;
    nr_focus_q.push_back(ch_prefix(route));
    void'(rt_op(steps[i].opcode, route.vrf, route.family, route.len, route.addr, route.fwd));
  end
  lk_cmd_statuses.delete();
  keys_first = keys_accepted;
  rt_run(what);
  keys   = keys_accepted - keys_first;
  clocks = lk_cmd_last_cycle - lk_cmd_first_cycle;
  lk_check(lk_cmd_statuses.size() == steps.size(), $sformatf(
           "%s: %0d completions for %0d commands", what, lk_cmd_statuses.size(), steps.size()));
  foreach (lk_cmd_statuses[i])
    lk_check(lk_cmd_statuses[i] == StOk, $sformatf(
             "%s: command %0d completed with status %02h", what, i, lk_cmd_statuses[i]));
endtask

// Figure and its load checks
task automatic nr_report(input string test, input int unsigned adds, input int unsigned deletes,
                         input longint clocks, input longint keys,
                         input int unsigned scrub_interval);
  int unsigned updates;
  real         per_update;
  real         kilo_per_second;
  real         lookup_rate;
  string       changed;
  updates = adds + deletes;
  if (clocks <= 0) clocks = 1;
  per_update = real'(clocks) / real'(updates);
  kilo_per_second = real'(updates) * ClockMhz * 1000.0 / real'(clocks);
  lookup_rate = real'(keys) / real'(clocks);
  $display(
      "UPDATES %s %s build: %0d route updates (%0d add, %0d delete) in %0d clocks = %0.1f clocks per update, %0.1f K updates/s at %0.0f MHz (target at least %0.0f K/s, at most %0d clocks per update); lookups %0.4f per clock meanwhile (target %0.4f); SCRUB_INTERVAL %0d",
      test, (VrfCount < 1024) ? "small" : "large", updates, adds, deletes, clocks, per_update,
      kilo_per_second, ClockMhz, RtUpdateTarget, RtUpdateClocksMax, lookup_rate, TargetRate,
      scrub_interval);

  nr_stream_stop();
  lk_check(nr_keys_sent > 0 && vsb_checked == nr_keys_sent, $sformatf(
           "%s: %0d keys sent and %0d results checked", test, nr_keys_sent, vsb_checked));
  lk_check(keys_accepted == results_done, $sformatf(
           "%s: %0d keys accepted and %0d results", test, keys_accepted, results_done));
  lk_check(vsb_mismatches == 0, $sformatf("%s: %0d mismatches", test, vsb_mismatches));
  vsb_report(test);
  rt_require_spanning(NrSpanningLeast, test);
  lk_check(lookup_rate >= TargetRate - 0.002, $sformatf(
           "%s: lookups at %0.4f per clock during the updates, target %0.4f",
           test,
           lookup_rate,
           TargetRate
           ));

  // Pools back to their figure
  nr_units({test, ", after the updates"});
  changed = ch_units_changed(nr_baseline);
  lk_check(changed == "", $sformatf(
           "%s: the pools hold other figures than before the updates, in units:%s", test, changed
           ));
  rt_sweep({test, ", every route at the end"});

  lk_check(per_update <= real'(RtUpdateClocksMax), $sformatf(
           "%s: %0.1f clocks per update, target at most %0d", test, per_update, RtUpdateClocksMax
           ));
endtask

// The scrubber at its interval, zero to leave it stopped
task automatic nr_scrub(input string test, input int unsigned scrub_interval);
  logic [31:0] value;
  if (scrub_interval == 0) return;
  lk_reg_write(RegScrubInterval, scrub_interval);
  lk_reg_read(RegScrubInterval, value);
  lk_check(value == scrub_interval, $sformatf(
           "%s: SCRUB_INTERVAL reads %0d after writing %0d", test, value, scrub_interval));
endtask

// Full key and result rate
function automatic void nr_require_full_load(string test);
  lk_check(key_gap_pct == 0 && res_ready_pct == 100, $sformatf(
           "%s: needs keys on every clock and results always taken, not KEY_GAP_PCT=%0d RES_READY_PCT=%0d",
           test,
           key_gap_pct,
           res_ready_pct
           ));
endfunction

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// An add below one of 64 leaves copies the array as 64 full nodes. Its
// delete empties the new level-5 node, surveys that node's array and leaves
// the leaf's node without a child, so the array is read again and copied
// back as 64 leaves in a second commit.
task automatic nr_child_copy(input string test, input int unsigned scrub_interval);
  ms_route_t none   [$];
  ms_route_t below;
  nr_step_t  steps  [$];
  longint    clocks;
  longint    keys;
  rt_setup();
  nr_require_full_load(test);
  nr_load("child copy, 64 leaves", none);
  nr_array_check("child copy, 64 leaves", NrChildren, 1'b1);
  ch_extra_clear();
  nr_units("child copy, 64 leaves");
  for (int p = 0; p < int'(PoolCount); p++) nr_baseline[p] = ch_reach_units[p];
  nr_scrub(test, scrub_interval);
  nr_stream_start();

  // First pair, forms checked
  below = nr_below($urandom_range(NrChildren - 1));
  steps = {nr_step(OpRouteAdd, below)};
  nr_run("child copy, first add", steps, clocks, keys);
  nr_array_check("child copy, first add", NrChildren, 1'b0);
  steps = {nr_step(OpRouteDelete, below)};
  nr_run("child copy, first delete", steps, clocks, keys);
  nr_array_check("child copy, first delete", NrChildren, 1'b1);

  // The measured dozen
  steps.delete();
  for (int n = 0; n < int'(NrPairs); n++) begin
    below = nr_below($urandom_range(NrChildren - 1));
    steps.push_back(nr_step(OpRouteAdd, below));
    steps.push_back(nr_step(OpRouteDelete, below));
  end
  nr_run("child copy, a dozen pairs", steps, clocks, keys);
  nr_array_check("child copy, after the dozen pairs", NrChildren, 1'b1);
  nr_report(test, NrPairs, NrPairs, clocks, keys, scrub_interval);
endtask

task automatic body_route_rate_child_copy();
  nr_child_copy("route_rate_child_copy", 0);
endtask

// A level-5 child under the first leaf makes the array 64 full nodes. A
// delete of another node's only prefix removes that node by a copy of the
// array without it, after a survey of all 64; its add copies the 63 back
// with the new node.
task automatic nr_survey(input string test, input int unsigned scrub_interval);
  ms_route_t leaves [$];
  ms_route_t anchor [$];
  ms_route_t victim;
  nr_step_t  steps  [$];
  longint    clocks;
  longint    keys;
  rt_setup();
  nr_require_full_load(test);
  for (int unsigned c = 0; c < NrChildren; c++) leaves.push_back(nr_leaf(c));
  anchor.push_back(ch_route(NrVrf, FamilyV4, 28, 128'h0A00_0040, lk_fwd(FwdUnderlay, 3)));
  nr_load("survey, 64 full nodes", anchor);
  nr_array_check("survey, 64 full nodes", NrChildren, 1'b0);
  ch_extra_clear();
  nr_units("survey, 64 full nodes");
  for (int p = 0; p < int'(PoolCount); p++) nr_baseline[p] = ch_reach_units[p];
  nr_scrub(test, scrub_interval);
  nr_stream_start();

  // First pair, forms checked
  victim = leaves[$urandom_range(NrChildren-1, 1)];
  steps  = {nr_step(OpRouteDelete, victim)};
  nr_run("survey, first delete", steps, clocks, keys);
  nr_array_check("survey, first delete", NrChildren - 1, 1'b0);
  steps = {nr_step(OpRouteAdd, victim)};
  nr_run("survey, first add", steps, clocks, keys);
  nr_array_check("survey, first add", NrChildren, 1'b0);

  // The measured dozen
  steps.delete();
  for (int n = 0; n < int'(NrPairs); n++) begin
    victim = leaves[$urandom_range(NrChildren-1, 1)];
    steps.push_back(nr_step(OpRouteDelete, victim));
    steps.push_back(nr_step(OpRouteAdd, victim));
  end
  nr_run("survey, a dozen pairs", steps, clocks, keys);
  nr_array_check("survey, after the dozen pairs", NrChildren, 1'b0);
  nr_report(test, NrPairs, NrPairs, clocks, keys, scrub_interval);
endtask

task automatic body_route_rate_survey();
  nr_survey("route_rate_survey", 0);
endtask

// ---------------------------------------------------------------------------
// Test list
// ---------------------------------------------------------------------------

`GBL_RT_TEST(route_rate_child_copy)
`GBL_RT_TEST(route_rate_survey)
