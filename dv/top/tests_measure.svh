// Measurement runs of memory use, capacity and update rate

localparam real MsBitsTarget = 96.0;
localparam int unsigned MsBatch = 1024;
localparam int unsigned MsShownCases = 20;
localparam bit MsLarge = (VrfCount >= 1024);

// Stated loads of each build
localparam int unsigned MsCapacityV4 = MsLarge ? 262_144 : 16_384;
localparam int unsigned MsCapacityV6 = MsLarge ? 65_536 : 4_096;
localparam int unsigned MsCapacityHost = MsLarge ? 16_384 : 2_048;

typedef struct {
  int unsigned vrf;
  bit          family;
  int unsigned len;
  bit [127:0]  addr;
  gbl_fwd_t    fwd;
} ms_route_t;

typedef struct {
  tb_lookup item;
  int       route;
} ms_probe_t;

// Routes in load order, and the outcome of each add
ms_route_t   ms_table       [$];
bit          ms_loaded      [$];
gbl_status_e ms_status      [$];
int          ms_refused     [int];
ms_probe_t   ms_probe_q     [$];
longint      ms_probed;
longint      ms_mismatches;
longint      ms_load_clocks;
longint      ms_pool_alloc  [PoolCount];
longint      ms_pool_free   [PoolCount];
longint      ms_pool_leak   [PoolCount];

initial begin
  ms_probed = 0;
  ms_mismatches = 0;
end

// ---------------------------------------------------------------------------
// Generated tables
// ---------------------------------------------------------------------------

function automatic string ms_kind(ms_route_t route);
  if (route.family == FamilyV4) return "IPv4";
  return (route.len > ref_trie_max_len(FamilyV6)) ? "host" : "IPv6";
endfunction

function automatic string ms_route_str(ms_route_t route);
  if (route.family == FamilyV4)
    return $sformatf(
        "vrf %0d IPv4 %0d.%0d.%0d.%0d/%0d fwd %05h",
        route.vrf,
        route.addr[31:24],
        route.addr[23:16],
        route.addr[15:8],
        route.addr[7:0],
        route.len,
        route.fwd
    );
  return $sformatf("vrf %0d IPv6 %032h/%0d fwd %05h", route.vrf, route.addr, route.len, route.fwd);
endfunction

// Lines of one file: kinds 0 IPv4, 1 IPv6 up to /64, 2 host routes; at most limit of
// them, after skipping the first skip
task automatic ms_read(input string name, input bit [2:0] kinds, input int unsigned skip,
                       input int unsigned limit, ref ms_route_t routes[$]);
  int                  fd;
  int                  fields;
  int unsigned         vrf;
  int unsigned         family;
  int unsigned         len;
  int unsigned         fwd;
  int unsigned         kind;
  int unsigned         seen;
  int unsigned         taken;
  bit          [127:0] addr;
  string               line;
  ms_route_t           route;
  fd = lk_open(name);
  if (fd == 0) return;
  seen  = 0;
  taken = 0;
  while (taken < limit && $fgets(line, fd)) begin
    if (line.len() < 2 || line[0] == "#") continue;
    fields = $sscanf(line, "%d %d %d %h %h", vrf, family, len, addr, fwd);
    if (fields != 5 || family > 1 || len > ref_max_len(family[0])) begin
      lk_fail($sformatf("%s: unparsed line: %s", name, line));
      continue;
    end
    kind = (family == 0) ? 0 : ((len > ref_trie_max_len(FamilyV6)) ? 2 : 1);
    if (!kinds[kind]) continue;
    seen++;
    if (seen <= skip) continue;
    if (vrf >= VrfCount) begin
      lk_fail($sformatf("%s: VRF %0d is past the build's %0d: %s", name, vrf, VrfCount, line));
      continue;
    end
    route.vrf = vrf;
    route.family = family[0];
    route.len = len;
    route.addr = ref_prefix_mask(family[0], len, addr);
    route.fwd = gbl_fwd_t'(fwd);
    routes.push_back(route);
    taken++;
  end
  $fclose(fd);
  tb_info($sformatf("%s: %0d prefixes read", name, taken));
endtask

function automatic void ms_shuffle(ref ms_route_t routes[$]);
  ms_route_t swap;
  int        pick;
  for (int i = routes.size() - 1; i > 0; i--) begin
    pick = $urandom_range(i);
    swap = routes[i];
    routes[i] = routes[pick];
    routes[pick] = swap;
  end
endfunction

// ---------------------------------------------------------------------------
// Loading
// ---------------------------------------------------------------------------

// Next hops and groups by rt_setup; the routes follow with the journal off,
// because nothing looks up while they load
task automatic ms_setup();
  rt_setup();
  lk_model.long_prefix_built = 1'b1;
  lk_model.journal_on = 1'b0;
  ms_table.delete();
  ms_loaded.delete();
  ms_status.delete();
  ms_refused.delete();
  ms_probe_q.delete();
  ms_probed = 0;
  ms_mismatches = 0;
endtask

// Every route of ms_table added through the command port, in table order. A
// refused add is taken out of the model again and listed.
task automatic ms_load(input string what);
  int     first;
  int     shown;
  longint start;
  int     done;
  start = cycle;
  shown = 0;
  first = 0;
  while (first < ms_table.size()) begin
    lk_cmd_statuses.delete();
    for (int i = first; i < ms_table.size() && i < first + int'(MsBatch); i++) begin
      lk_model.add_route(VrfWidth'(ms_table[i].vrf), ms_table[i].family, ms_table[i].len,
                         ms_table[i].addr, ms_table[i].fwd);
      lk_queue_route(OpRouteAdd, ms_table[i].vrf, ms_table[i].family, ms_table[i].len,
                     ms_table[i].addr, ms_table[i].fwd);
      // Statuses are judged here, route by route
      lk_cmd_q[$].other_ok = '1;
    end
    lk_run_cmds(what);
    done = lk_cmd_statuses.size();
    for (int n = 0; n < done; n++) begin
      ms_status.push_back(lk_cmd_statuses[n]);
      ms_loaded.push_back(lk_cmd_statuses[n] == StOk);
      if (lk_cmd_statuses[n] == StOk) continue;
      lk_model.delete_route(VrfWidth'(ms_table[first+n].vrf), ms_table[first+n].family,
                            ms_table[first+n].len, ms_table[first+n].addr);
      if (ms_refused.exists(int'(lk_cmd_statuses[n]))) ms_refused[int'(lk_cmd_statuses[n])]++;
      else ms_refused[int'(lk_cmd_statuses[n])] = 1;
      if (shown < int'(MsShownCases)) begin
        $display("REFUSED %s: route add %s (add %0d of %0d) completed with status %02h, expected ok",
                 what, ms_route_str(ms_table[first+n]), first + n + 1, ms_table.size(),
                 lk_cmd_statuses[n]);
        shown++;
      end
    end
    if (done != int'((ms_table.size() - first < MsBatch) ? ms_table.size() - first : MsBatch)) begin
      lk_fail($sformatf("%s: %0d completions for a batch from add %0d", what, done, first + 1));
      break;
    end
    first += done;
    // The flush shows progress in a log that is written to a file
    if (first % (16 * MsBatch) == 0) begin
      tb_info($sformatf("%s: %0d of %0d adds done, %0d clocks", what, first, ms_table.size(),
                        cycle - start));
      $fflush();
    end
  end
  ms_load_clocks = cycle - start;

  // Freed blocks leave limbo once their drain marks pass
  repeat (2000) @(posedge clk_i);
endtask

function automatic int ms_count(string kind, bit loaded_only);
  int count;
  count = 0;
  foreach (ms_table[i]) begin
    if (ms_kind(ms_table[i]) != kind) continue;
    if (loaded_only && !(i < ms_loaded.size() && ms_loaded[i])) continue;
    count++;
  end
  return count;
endfunction

function automatic int ms_refused_total();
  int total;
  total = 0;
  foreach (ms_refused[status]) total += ms_refused[status];
  return total;
endfunction

function automatic string ms_refused_str();
  string text;
  text = "";
  foreach (ms_refused[status]) text = {text, $sformatf(" status %02h: %0d", status, ms_refused[status])};
  return (text == "") ? " none" : text;
endfunction

function automatic string ms_pool_name(int unsigned pool);
  return (pool == PoolResult) ? "result" : $sformatf("level %0d", pool + 1);
endfunction

task automatic ms_read_pools();
  rt_pool_read(ms_pool_alloc, ms_pool_free, ms_pool_leak);
endtask

// ---------------------------------------------------------------------------
// Lookups of loaded routes against the model
// ---------------------------------------------------------------------------

function automatic void ms_check(ms_probe_t probe);
  gbl_result_t expected;
  gbl_result_t care;
  tb_lookup    item;
  item = probe.item;
  expected = lk_model.predict(item.key, lk_live);
  care = lk_model.last_care;
  expected.key_id = item.key.key_id;
  ms_probed++;
  if (((item.result ^ expected) & care) == '0) return;
  ms_mismatches++;
  if (ms_mismatches <= MsShownCases)
    $display(
        "MISMATCH route %s (added with status %02h): key dst %032h\n    got      %s\n    expected %s",
        ms_route_str(ms_table[probe.route]), ms_status[probe.route], item.key.dst_addr,
        tb_result_str(item.result), tb_result_str(expected));
endfunction

always @(posedge clk_i) begin : ms_checker
  while (ms_probe_q.size() != 0 && ms_probe_q[0].item.done_cycle >= 0)
    ms_check(ms_probe_q.pop_front());
end

// One key inside each listed route, checked once the table is still
task automatic ms_probe(input int routes[$], input string what);
  ms_probe_t probe;
  ms_route_t route;
  longint    start;
  longint    probed_before;
  longint    wrong_before;
  probed_before = ms_probed;
  wrong_before = ms_mismatches;
  foreach (routes[n]) begin
    route = ms_table[routes[n]];
    probe.item = lk_send_unchecked(lk_key(route.vrf, route.family,
                                          lk_inside(route.family, route.len, route.addr)), what);
    probe.route = routes[n];
    ms_probe_q.push_back(probe);
    while (key_q.size() > 64) @(posedge clk_i);
  end
  start = cycle;
  while (ms_probe_q.size() != 0 && cycle - start < 200000) @(posedge clk_i);
  lk_check(ms_probe_q.size() == 0, $sformatf(
           "%s: %0d lookups without a result", what, ms_probe_q.size()));
  $display("LOOKUPS %s: %0d keys inside loaded routes checked against the model, %0d mismatches",
           what, ms_probed - probed_before, ms_mismatches - wrong_before);
  lk_check(ms_mismatches == wrong_before, $sformatf(
           "%s: %0d lookups differ from the model", what, ms_mismatches - wrong_before));
endtask

// Every loaded route, or a random sample of them
function automatic void ms_pick(int unsigned sample, ref int routes[$]);
  int all[$];
  int pick;
  int swap;
  routes = {};
  foreach (ms_table[i]) if (i < ms_loaded.size() && ms_loaded[i]) all.push_back(i);
  if (sample == 0 || sample >= all.size()) begin
    routes = all;
    return;
  end
  for (int i = 0; i < int'(sample); i++) begin
    pick = $urandom_range(all.size() - 1, i);
    swap = all[i];
    all[i] = all[pick];
    all[pick] = swap;
    routes.push_back(all[i]);
  end
endfunction

// ---------------------------------------------------------------------------
// Bits per IPv4 prefix
// ---------------------------------------------------------------------------

task automatic ms_bits_body();
  int unsigned count;
  int unsigned sample;
  int          routes   [$];
  longint      node_units;
  real         node_bits;
  real         result_bits;
  real         per_prefix;
  real         root_bits;
  int          loaded;
  bit          roots    [int];
  string       levels;

  ms_setup();
  if (!$value$plusargs("MS_V4=%d", count)) count = MsCapacityV4;
  if (!$value$plusargs("MS_SAMPLE=%d", sample)) sample = 10_000;
  ms_read(MsLarge ? "prefixes_large_v4.txt" : "prefixes_small.txt", 3'b001, 0, count, ms_table);
  ms_load("IPv4 load");
  loaded = ms_count("IPv4", 1'b1);
  tb_info($sformatf("IPv4 load: %0d adds in %0d clocks, %0.1f clocks per route",
                    ms_table.size(), ms_load_clocks,
                    real'(ms_load_clocks) / real'(ms_table.size() == 0 ? 1 : ms_table.size())));
  ms_read_pools();

  node_units = 0;
  levels = "";
  for (int p = 0; p < int'(PoolResult); p++) begin
    node_units += ms_pool_alloc[p];
    levels = {levels, $sformatf(" L%0d %0d", p + 1, ms_pool_alloc[p])};
  end
  foreach (ms_table[i]) if (ms_loaded[i]) roots[int'(ms_table[i].vrf) * 2] = 1'b1;
  node_bits = real'(node_units) * real'(HalfWidth);
  result_bits = real'(ms_pool_alloc[PoolResult]) * real'(ResultWordWidth);
  per_prefix = (node_bits + result_bits) / real'(loaded == 0 ? 1 : loaded);
  root_bits = real'(roots.num()) * real'(RowWidth);
  $display(
      "BITS %s build: %0d IPv4 prefixes loaded of %0d (%0d refused); trie %0d half rows x %0d bits = %0.0f bits, result %0d words x %0d bits = %0.0f bits; %0.1f bits per IPv4 prefix (target at most %0.0f); the %0d root rows of %0d bits in use add %0.2f",
      MsLarge ? "large" : "small", loaded, ms_table.size(), ms_refused_total(), node_units,
      HalfWidth, node_bits, ms_pool_alloc[PoolResult], ResultWordWidth, result_bits, per_prefix,
      MsBitsTarget, roots.num(), RowWidth, root_bits / real'(loaded == 0 ? 1 : loaded));
  $display("BITS half rows allocated per node level:%s", levels);
  for (int p = 0; p < int'(PoolCount); p++)
    $display("BITS pool %0d (%s): allocated %0d, free %0d, leaked %0d of %0d units", p,
             ms_pool_name(p), ms_pool_alloc[p], ms_pool_free[p], ms_pool_leak[p],
             gbl_pool_units(p));
  lk_check(ms_refused_total() == 0, $sformatf(
           "IPv4 load: %0d adds refused,%s", ms_refused_total(), ms_refused_str()));
  lk_check(per_prefix <= MsBitsTarget, $sformatf(
           "IPv4 load: %0.1f bits per prefix, target at most %0.0f", per_prefix, MsBitsTarget));

  ms_pick(sample, routes);
  ms_probe(routes, "IPv4 sample");
endtask

// ---------------------------------------------------------------------------
// Capacity of the stated loads
// ---------------------------------------------------------------------------

task automatic ms_capacity_body();
  int unsigned v4;
  int unsigned v6;
  int unsigned host;
  int          routes[$];
  logic [31:0] route_leak;
  string       kinds [3];

  ms_setup();
  if (!$value$plusargs("MS_V4=%d", v4)) v4 = MsCapacityV4;
  if (!$value$plusargs("MS_V6=%d", v6)) v6 = MsCapacityV6;
  if (!$value$plusargs("MS_HOST=%d", host)) host = MsCapacityHost;
  if (MsLarge) begin
    ms_read("prefixes_large_v4.txt", 3'b001, 0, v4, ms_table);
    ms_read("prefixes_large_v6.txt", 3'b010, 0, v6, ms_table);
    ms_read("prefixes_large_v6.txt", 3'b100, 0, host, ms_table);
  end else begin
    ms_read("prefixes_small.txt", 3'b001, 0, v4, ms_table);
    ms_read("prefixes_small.txt", 3'b010, 0, v6, ms_table);
    ms_read("prefixes_small.txt", 3'b100, 0, host, ms_table);
  end
  ms_shuffle(ms_table);
  ms_load("capacity load");
  tb_info($sformatf("capacity load: %0d adds in %0d clocks, %0.1f clocks per route",
                    ms_table.size(), ms_load_clocks,
                    real'(ms_load_clocks) / real'(ms_table.size() == 0 ? 1 : ms_table.size())));
  ms_read_pools();
  lk_reg_read(RtRegRouteLeak, route_leak);

  kinds = '{"IPv4", "IPv6", "host"};
  $display(
      "CAPACITY %s build: IPv4 %0d of %0d loaded (stated %0d), IPv6 %0d of %0d (stated %0d), host %0d of %0d (stated %0d); %0d refused:%s; %0d clocks for %0d adds",
      MsLarge ? "large" : "small", ms_count("IPv4", 1'b1), ms_count("IPv4", 1'b0), MsCapacityV4,
      ms_count("IPv6", 1'b1), ms_count("IPv6", 1'b0), MsCapacityV6, ms_count("host", 1'b1),
      ms_count("host", 1'b0), MsCapacityHost, ms_refused_total(), ms_refused_str(),
      ms_load_clocks, ms_table.size());
  for (int p = 0; p < int'(PoolCount); p++)
    $display("CAPACITY pool %0d (%s): allocated %0d, free %0d, leaked %0d of %0d units", p,
             ms_pool_name(p), ms_pool_alloc[p], ms_pool_free[p], ms_pool_leak[p],
             gbl_pool_units(p));
  $display("CAPACITY ROUTE_LEAK %0d", route_leak);
  foreach (kinds[k]) begin
    lk_check(ms_count(kinds[k], 1'b1) == ms_count(kinds[k], 1'b0), $sformatf(
             "capacity load: %0d of %0d %s routes refused",
             ms_count(kinds[k], 1'b0) - ms_count(kinds[k], 1'b1),
             ms_count(kinds[k], 1'b0),
             kinds[k]
             ));
  end
  for (int p = 0; p < int'(PoolCount); p++)
    lk_check(ms_pool_leak[p] == 0, $sformatf(
             "capacity load: pool %0d leaked %0d units", p, ms_pool_leak[p]));

  ms_pick(0, routes);
  ms_probe(routes, "capacity, every loaded route");
endtask

// ---------------------------------------------------------------------------
// Update rate over a loaded table
// ---------------------------------------------------------------------------

task automatic ms_update_rate_body();
  int unsigned         load_v4;
  int unsigned         load_v6;
  int unsigned         load_host;
  int unsigned         updates;
  ms_route_t           fresh       [$];
  ms_route_t           route;
  rt_prefix_t          prefix;
  rt_prefix_t          victim;
  int                  next_fresh;
  int unsigned         adds;
  int unsigned         deletes;
  int unsigned         modifies;
  longint              keys_first;
  longint              keys_last;
  longint              clocks;
  real                 per_update;
  real                 kilo_per_second;
  real                 lookup_rate;

  ms_setup();
  if (!$value$plusargs("MS_UPDATES=%d", updates)) updates = 4000;
  if (MsLarge) begin
    // The head of the large tables loads, and later lines are the adds
    if (!$value$plusargs("MS_V4=%d", load_v4)) load_v4 = 26_624;
    if (!$value$plusargs("MS_V6=%d", load_v6)) load_v6 = 4_096;
    if (!$value$plusargs("MS_HOST=%d", load_host)) load_host = 2_048;
    ms_read("prefixes_large_v4.txt", 3'b001, 0, load_v4, ms_table);
    ms_read("prefixes_large_v6.txt", 3'b010, 0, load_v6, ms_table);
    ms_read("prefixes_large_v6.txt", 3'b100, 0, load_host, ms_table);
    ms_read("prefixes_large_v4.txt", 3'b001, load_v4, updates, fresh);
    ms_read("prefixes_large_v6.txt", 3'b010, load_v6, updates / 4, fresh);
    ms_read("prefixes_large_v6.txt", 3'b100, load_host, updates / 8, fresh);
  end else begin
    ms_read("prefixes_small.txt", 3'b111, 0, 32'hFFFF_FFFF, ms_table);
    ms_read("prefixes_small_extra.txt", 3'b111, 0, 32'hFFFF_FFFF, fresh);
  end
  ms_shuffle(ms_table);
  ms_shuffle(fresh);
  ms_load("table load");
  tb_info($sformatf("table load: %0d adds in %0d clocks, %0.1f clocks per route, %0d refused:%s",
                    ms_table.size(), ms_load_clocks,
                    real'(ms_load_clocks) / real'(ms_table.size() == 0 ? 1 : ms_table.size()),
                    ms_refused_total(), ms_refused_str()));
  lk_check(ms_refused_total() == 0, $sformatf(
           "table load: %0d adds refused,%s", ms_refused_total(), ms_refused_str()));

  // The loaded table is what the trace and the key stream work on
  foreach (ms_table[i]) begin
    if (!ms_loaded[i]) continue;
    prefix.vrf = ms_table[i].vrf;
    prefix.family = ms_table[i].family;
    prefix.len = ms_table[i].len;
    prefix.addr = ms_table[i].addr;
    rt_live.push_back(prefix);
    rt_pool.push_back(prefix);
  end
  lk_model.journal_on = 1'b1;
  vsb_settle();
  vsb_clear_counts();
  rt_stream_depth = 16;
  rt_stream_start();
  repeat (500) @(posedge clk_i);

  // The trace: adds of new prefixes, deletes and modifies of loaded ones
  adds = 0;
  deletes = 0;
  modifies = 0;
  next_fresh = 0;
  for (int n = 0; n < int'(updates); n++) begin
    case ($urandom_range(99)) inside
      [0 : 39]: begin
        while (next_fresh < fresh.size() && lk_model.route_exists(
            VrfWidth'(fresh[next_fresh].vrf),
            fresh[next_fresh].family,
            fresh[next_fresh].len,
            fresh[next_fresh].addr
        ))
        next_fresh++;
        if (next_fresh >= fresh.size()) begin
          lk_fail("update trace: the generated adds ran out");
          break;
        end
        route = fresh[next_fresh++];
        void'(rt_op(OpRouteAdd, route.vrf, route.family, route.len, route.addr, route.fwd));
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
  updates = adds + deletes + modifies;
  lk_cmd_statuses.delete();
  keys_first = keys_accepted;
  rt_run("update trace");
  keys_last = keys_accepted;
  clocks = lk_cmd_last_cycle - lk_cmd_first_cycle;
  rt_sweep("after the trace");
  rt_stream_stop();

  per_update = real'(clocks) / real'(updates);
  kilo_per_second = real'(updates) * ClockMhz * 1000.0 / real'(clocks);
  lookup_rate = real'(keys_last - keys_first) / real'(clocks);
  $display(
      "UPDATES %s build: %0d route updates (%0d add, %0d delete, %0d modify) over %0d loaded prefixes in %0d clocks = %0.1f clocks per update, %0.1f K updates/s at %0.0f MHz (target at least %0.0f K/s, at most %0d clocks per update)",
      MsLarge ? "large" : "small", updates, adds, deletes, modifies, ms_count("IPv4", 1'b1) +
      ms_count("IPv6", 1'b1) + ms_count("host", 1'b1), clocks, per_update, kilo_per_second,
      ClockMhz, RtUpdateTarget, RtUpdateClocksMax);
  $display(
      "RATE update trace: %0d lookups in %0d clocks = %0.4f per clock (target %0.4f = 15/16), %0.1f M lookups/s at %0.0f MHz (target %0.0f)",
      keys_last - keys_first, clocks, lookup_rate, TargetRate, lookup_rate * ClockMhz, ClockMhz,
      TargetMlps);
  vsb_report("update trace");
  lk_check(per_update <= real'(RtUpdateClocksMax), $sformatf(
           "update trace: %0.1f clocks per update, target at most %0d", per_update, RtUpdateClocksMax
           ));
  lk_check(lookup_rate >= TargetRate - 0.002, $sformatf(
           "update trace: lookups at %0.4f per clock, target %0.4f", lookup_rate, TargetRate));
  lk_check(keys_accepted == results_done, $sformatf(
           "update trace: %0d keys accepted and %0d results", keys_accepted, results_done));
endtask

// ---------------------------------------------------------------------------
// Test list
// ---------------------------------------------------------------------------

task automatic test_measure_bits();
  ms_bits_body();
  rt_finish();
endtask

task automatic test_measure_capacity();
  ms_capacity_body();
  rt_finish();
endtask

task automatic test_measure_update_rate();
  ms_update_rate_body();
  rt_finish();
endtask

`GBL_TB_TEST(measure_bits)
`GBL_TB_TEST(measure_capacity)
`GBL_TB_TEST(measure_update_rate)
