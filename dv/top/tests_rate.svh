// Top-level tests of the route update time in one node with a large result
// array under full lookup load, included in tb_top

// The node is the IPv4 level-5 node of 192.168.10.64/26 in VRF 3, which holds
// the /26, its 62 longer prefixes down to /31 and its 64 host routes. Entry k
// below 64 is host k, and from 64 on the internal prefix k - 64 in the order
// /26, /27s, /28s and so on.
localparam int unsigned RateVrf = 3;
localparam logic [31:0] RateSubnet = 32'hC0A8_0A40;
localparam int unsigned RateSubnetLen = 26;
localparam int unsigned RateHosts = 64;
localparam int unsigned RateEntries = 127;
localparam int unsigned RateNexthops = 64;
// Commands sent and not yet completed during the measured run
localparam int unsigned RateWindow = 2;
localparam int unsigned RateDenseRounds = 12;
// Deletes, modifies and adds of the full node's mix, twelve of each
localparam int unsigned RateFullEach = 12;
localparam int unsigned RateFullPending = 4;

typedef struct {
  int unsigned len;
  bit [31:0]   addr;
} rate_entry_t;

typedef struct {
  int unsigned adds;
  int unsigned deletes;
  int unsigned modifies;
  longint      keys_first;
  longint      keys_last;
} rate_trace_t;

bit rate_stream_on;

initial rate_stream_on = 1'b0;

function automatic rate_entry_t rate_entry(int unsigned k);
  rate_entry_t entry;
  int unsigned position;
  int unsigned bits;
  if (k < RateHosts) begin
    entry.len  = 32;
    entry.addr = RateSubnet + k;
    return entry;
  end
  position = k - RateHosts;
  bits = 0;
  while ((2 << bits) - 1 <= position) bits++;
  entry.len  = RateSubnetLen + bits;
  entry.addr = RateSubnet + ((position + 1 - (1 << bits)) << (Stride - bits));
  return entry;
endfunction

// ---------------------------------------------------------------------------
// Set-up and key stream
// ---------------------------------------------------------------------------

// Next hops 0 to 63, port by index, no groups and no routes
task automatic rate_setup();
  lk_setup();
  for (int n = 0; n < int'(RateNexthops); n++)
    lk_model.nexthop[n] = lk_hop(n % PortCount, 20'h10000 + n, n % 16);
  lk_load("next hops 0 to 63");
  rt_follow_model();
endtask

// Every key to a host of the subnet, so every lookup reads the node
initial begin : rate_streamer
  bit [127:0] dst;
  seed_process(210);
  forever begin
    wait (rate_stream_on);
    while (rate_stream_on) begin
      while (key_q.size() < int'(rt_stream_depth) && rate_stream_on) begin
        dst = 128'(RateSubnet + $urandom_range(RateHosts - 1));
        void'(vsb_send(rt_key(RateVrf, FamilyV4, dst), "subnet stream"));
      end
      @(posedge clk_i);
    end
  end
end

task automatic rate_stream_start();
  rate_stream_on = 1'b1;
  repeat (200) @(posedge clk_i);
endtask

task automatic rate_stream_stop();
  rate_stream_on = 1'b0;
  @(posedge clk_i);
  lk_wait(200000);
  vsb_drain();
endtask

// Each add completed before the next
task automatic rate_load(input rate_entry_t entries[$], input int unsigned nexthop[$],
                         input string what);
  lk_cmd_window = 1;
  foreach (entries[i]) begin
    void'(rt_op(
        OpRouteAdd,
        RateVrf,
        FamilyV4,
        entries[i].len,
        128'(entries[i].addr),
        lk_fwd(
            FwdNexthop, nexthop[i])
    ));
  end
  rt_run(what);
  lk_cmd_window = 16;
endtask

// The queued updates, back to back with at most RateWindow waiting
task automatic rate_run(input string what, inout rate_trace_t trace);
  lk_cmd_window = RateWindow;
  trace.keys_first = keys_accepted;
  rt_run(what);
  trace.keys_last = keys_accepted;
  lk_cmd_window   = 16;
endtask

// The figure and its checks, after the stream has drained
function automatic void rate_check(string what, rate_trace_t trace);
  int unsigned updates;
  longint      clocks;
  real         per_update;
  real         kilo_per_second;
  real         lookup_rate;
  updates = trace.adds + trace.deletes + trace.modifies;
  clocks = lk_cmd_last_cycle - lk_cmd_first_cycle;
  per_update = real'(clocks) / real'(updates);
  kilo_per_second = real'(updates) * ClockMhz * 1000.0 / real'(clocks);
  lookup_rate = real'(trace.keys_last - trace.keys_first) / real'(clocks);
  $display(
      "UPDATES %s, %s build: %0d route updates (%0d add, %0d delete, %0d modify) in one level-5 node of %0d prefixes in %0d clocks = %0.1f clocks per update, %0.1f K updates/s at %0.0f MHz (target at least %0.0f K/s, at most %0d clocks per update); lookups %0.4f per clock = %0.1f M/s meanwhile (target %0.1f), %0d keys accepted, %0d results",
      what, (VrfCount < 1024) ? "small" : "large", updates, trace.adds, trace.deletes,
      trace.modifies, rt_live.size(), clocks, per_update, kilo_per_second, ClockMhz,
      RtUpdateTarget, RtUpdateClocksMax, lookup_rate, lookup_rate * ClockMhz, TargetMlps,
      keys_accepted, results_done);
  vsb_report(what);
  rt_require_spanning(100, what);
  lk_check(per_update <= real'(RtUpdateClocksMax), $sformatf(
           "%s: %0.1f clocks per update, target at most %0d", what, per_update, RtUpdateClocksMax));
  lk_check(lookup_rate >= TargetRate - 0.002, $sformatf(
           "%s: lookups at %0.4f per clock during the updates, target %0.4f",
           what,
           lookup_rate,
           TargetRate
           ));
  lk_check(keys_accepted == results_done && key_q.size() == 0, $sformatf(
           "%s: %0d keys accepted, %0d results, %0d keys never accepted",
           what,
           keys_accepted,
           results_done,
           key_q.size()
           ));
endfunction

// ---------------------------------------------------------------------------
// Host routes under a /26, /27 and /28
// ---------------------------------------------------------------------------

// The 64 host routes of the /26 and three shorter prefixes over them, then
// twelve host routes deleted and added back with a new next hop
task automatic body_route_rate_dense();
  rate_entry_t entries[$];
  int unsigned nexthop[$];
  rate_entry_t entry;
  rate_trace_t trace;
  int unsigned host;
  rate_setup();
  for (int unsigned k = 0; k < RateHosts; k++) begin
    entries.push_back(rate_entry(k));
    nexthop.push_back(k);
  end
  // 192.168.10.64/26, 192.168.10.96/27 and 192.168.10.80/28
  entry.len  = 26;
  entry.addr = RateSubnet;
  entries.push_back(entry);
  nexthop.push_back(1);
  entry.len  = 27;
  entry.addr = RateSubnet + 32;
  entries.push_back(entry);
  nexthop.push_back(2);
  entry.len  = 28;
  entry.addr = RateSubnet + 16;
  entries.push_back(entry);
  nexthop.push_back(3);
  rate_load(entries, nexthop, "host routes and three covering prefixes");
  tb_info($sformatf("dense node: %0d prefixes loaded", rt_live.size()));

  rate_stream_start();
  trace = '{default: 0};
  for (int round = 0; round < int'(RateDenseRounds); round++) begin
    host = $urandom_range(RateHosts - 1);
    void'(rt_op(OpRouteDelete, RateVrf, FamilyV4, 32, 128'(RateSubnet + host)));
    void'(rt_op(
        OpRouteAdd,
        RateVrf,
        FamilyV4,
        32,
        128'(RateSubnet + host),
        lk_fwd(
            FwdNexthop, $urandom_range(RateNexthops - 1))
    ));
    trace.deletes++;
    trace.adds++;
  end
  rate_run("host route flaps", trace);
  rt_sweep("dense node, every route at the end");
  rate_stream_stop();
  rate_check("route_rate_dense", trace);
endtask

// ---------------------------------------------------------------------------
// A full last-level node
// ---------------------------------------------------------------------------

// Every prefix the node can hold, then a random mix of deletes, modifies and
// adds in which each deleted prefix goes back in, so the node stays near full
task automatic body_route_rate_full_node();
  rate_entry_t entries       [$];
  int unsigned nexthop       [$];
  int unsigned present       [$];
  int unsigned pending       [$];
  int unsigned current       [int unsigned];
  rate_trace_t trace;
  int unsigned deletes_left;
  int unsigned modifies_left;
  int unsigned adds_left;
  int unsigned weight_delete;
  int unsigned weight_modify;
  int unsigned weight_add;
  int unsigned choice;
  int unsigned pick;
  int unsigned k;
  rate_setup();
  for (int unsigned e = 0; e < RateEntries; e++) begin
    entries.push_back(rate_entry(e));
    nexthop.push_back($urandom_range(RateNexthops - 1));
  end
  rate_load(entries, nexthop, "every prefix of the node");
  tb_info($sformatf("full node: %0d prefixes loaded", rt_live.size()));
  for (int unsigned e = 0; e < RateEntries; e++) begin
    present.push_back(e);
    current[e] = nexthop[e];
  end

  rate_stream_start();
  trace = '{default: 0};
  deletes_left = RateFullEach;
  modifies_left = RateFullEach;
  adds_left = RateFullEach;
  // A random order, each kind drawn by the count it has left, with an add
  // only for a deleted prefix and at most four deleted at once
  while (deletes_left + modifies_left + adds_left != 0) begin
    weight_delete = (pending.size() < RateFullPending) ? deletes_left : 0;
    weight_modify = modifies_left;
    weight_add = (pending.size() != 0) ? adds_left : 0;
    choice = $urandom_range(weight_delete + weight_modify + weight_add - 1);
    if (choice < weight_delete) choice = 0;
    else if (choice < weight_delete + weight_modify) choice = 1;
    else choice = 2;
    case (choice)
      0: begin
        pick = $urandom_range(present.size() - 1);
        k = present[pick];
        present.delete(pick);
        pending.push_back(k);
        void'(rt_op(OpRouteDelete, RateVrf, FamilyV4, entries[k].len, 128'(entries[k].addr)));
        trace.deletes++;
        deletes_left--;
      end
      1: begin
        k = present[$urandom_range(present.size()-1)];
        current[k] = (current[k] + 1 + $urandom_range(RateNexthops - 2)) % RateNexthops;
        void'(rt_op(
            OpRouteModify,
            RateVrf,
            FamilyV4,
            entries[k].len,
            128'(entries[k].addr),
            lk_fwd(
                FwdNexthop, current[k])
        ));
        trace.modifies++;
        modifies_left--;
      end
      default: begin
        pick = $urandom_range(pending.size() - 1);
        k = pending[pick];
        pending.delete(pick);
        present.push_back(k);
        current[k] = $urandom_range(RateNexthops - 1);
        void'(rt_op(
            OpRouteAdd,
            RateVrf,
            FamilyV4,
            entries[k].len,
            128'(entries[k].addr),
            lk_fwd(
                FwdNexthop, current[k])
        ));
        trace.adds++;
        adds_left--;
      end
    endcase
  end
  rate_run("deletes, modifies and adds in the full node", trace);
  lk_check(rt_live.size() == RateEntries, $sformatf(
           "full node: %0d prefixes at the end, expected %0d", rt_live.size(), RateEntries));
  rt_sweep("full node, every route at the end");
  rate_stream_stop();
  rate_check("route_rate_full_node", trace);
endtask

// ---------------------------------------------------------------------------
// Test list
// ---------------------------------------------------------------------------

`GBL_RT_TEST(route_rate_dense)
`GBL_RT_TEST(route_rate_full_node)
