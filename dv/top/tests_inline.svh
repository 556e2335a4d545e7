// Top-level tests of inline prefix parts, full pools, stale walks and reset, included in tb_top

// ---------------------------------------------------------------------------
// Prefixes of one node and keys around them
// ---------------------------------------------------------------------------

// A prefix of one of a node's own lengths, on the node's path: j bits into
// the node, or the full-length prefix on the family's last level
function automatic rt_prefix_t il_prefix_in(int unsigned vrf, bit family, int unsigned level,
                                            bit [127:0] node_addr, int unsigned len);
  return rt_prefix(vrf, family, len, lk_inside(family, rt_level_first(family, level), node_addr));
endfunction

function automatic bit il_taken(rt_prefix_t prefix, rt_prefix_t taken[$]);
  foreach (taken[i]) begin
    if (rt_same(taken[i], prefix.vrf, prefix.family, prefix.len, prefix.addr)) return 1'b1;
  end
  return 1'b0;
endfunction

// A new prefix of the node, not among taken: at position 0, full-length (on
// the last level), or of any other length the node holds
function automatic rt_prefix_t il_pick(int unsigned vrf, bit family, int unsigned level,
                                       bit [127:0] node_addr, int unsigned kind,
                                       ref rt_prefix_t taken[$]);
  rt_prefix_t  prefix;
  int unsigned first;
  int unsigned last_len;
  int unsigned len;
  first = rt_level_first(family, level);
  last_len = rt_level_last(family, level);
  if (level == ref_last_level(family)) last_len = ref_trie_max_len(family) - 1;
  for (int tries = 0; tries < 1000; tries++) begin
    case (kind)
      0: len = first;
      1: len = ref_trie_max_len(family);
      default: len = $urandom_range(last_len, first + 1);
    endcase
    prefix = il_prefix_in(vrf, family, level, node_addr, len);
    if (!il_taken(prefix, taken)) break;
  end
  taken.push_back(prefix);
  return prefix;
endfunction

typedef rt_prefix_t il_prefix_q_t[$];

function automatic il_prefix_q_t il_join(il_prefix_q_t first, il_prefix_q_t second);
  il_prefix_q_t joined;
  joined = first;
  foreach (second[i]) joined.push_back(second[i]);
  return joined;
endfunction

localparam int unsigned IlFirst = 0;
localparam int unsigned IlFull = 1;
localparam int unsigned IlOther = 2;

// A node address under a parent node, in a child slot that none of used has
function automatic bit [127:0] il_child_node(bit family, int unsigned parent_level,
                                             bit [127:0] parent_addr, ref bit [127:0] used[$]);
  bit          [127:0] node;
  bit                  clash;
  int unsigned         path;
  path = rt_level_first(family, parent_level + 1);
  for (int tries = 0; tries < 1000; tries++) begin
    node  = lk_inside(family, rt_level_first(family, parent_level), parent_addr);
    clash = 1'b0;
    foreach (used[i]) begin
      if (ref_prefix_mask(family, path, used[i]) == ref_prefix_mask(family, path, node))
        clash = 1'b1;
    end
    if (!clash) break;
  end
  used.push_back(node);
  return node;
endfunction

// A unicast IPv4 address or a global IPv6 one
function automatic bit [127:0] il_random_addr(bit family);
  bit [127:0] addr;
  addr = lk_random_addr(family);
  if (family == FamilyV4) addr[31:24] = 8'($urandom_range(223, 11));
  else addr[127:125] = 3'b001;
  return addr;
endfunction

// Keys on a prefix and around it: inside it, its own address, the sibling
// that differs in its last bit and the far half of the prefix
function automatic tb_lookup il_probe(rt_prefix_t prefix, string what);
  tb_lookup item;
  item = vsb_send(
      rt_key(prefix.vrf, prefix.family, lk_inside(prefix.family, prefix.len, prefix.addr)), what);
  item = vsb_send(rt_key(prefix.vrf, prefix.family, prefix.addr), what);
  if (prefix.len > 0)
    item = vsb_send(
        rt_key(
            prefix.vrf, prefix.family, lk_diverge(prefix.family, prefix.len - 1, prefix.addr)
        ),
        what
    );
  if (prefix.len < ref_trie_max_len(prefix.family))
    item = vsb_send(
        rt_key(
            prefix.vrf,
            prefix.family,
            lk_diverge(
                prefix.family, prefix.len, lk_inside(prefix.family, prefix.len, prefix.addr))
        ),
        what
    );
  return item;
endfunction

// Probes of every prefix given, checked against the versions in flight
task automatic il_sweep(input rt_prefix_t prefixes[$], input string what);
  tb_lookup last;
  longint   start;
  last = null;
  foreach (prefixes[i]) begin
    last = il_probe(prefixes[i], what);
    while (key_q.size() > 32) @(posedge clk_i);
  end
  start = cycle;
  while (last != null && last.done_cycle < 0 && cycle - start < 200000) @(posedge clk_i);
  lk_check(last == null || last.done_cycle >= 0, $sformatf("%s: sweep results missing", what));
endtask

// With the engines idle every unit but the last of a pool is allocated, free
// or leaked, and without prunes or bad records nothing has leaked
task automatic il_check_pools(input string what, input bit no_leak);
  longint        allocated[PoolCount];
  longint        free     [PoolCount];
  longint        leaked   [PoolCount];
  logic   [31:0] value;
  repeat (500) @(posedge clk_i);
  rt_pool_read(allocated, free, leaked);
  for (int p = 0; p < int'(PoolCount); p++) begin
    lk_check(allocated[p] + free[p] + leaked[p] == rt_pool_units[p], $sformatf(
             "%s: pool %0d allocated %0d, free %0d and leaked %0d add up to %0d, not %0d",
             what,
             p,
             allocated[p],
             free[p],
             leaked[p],
             allocated[p] + free[p] + leaked[p],
             rt_pool_units[p]
             ));
    lk_check(!no_leak || leaked[p] == 0, $sformatf("%s: pool %0d leaked %0d", what, p, leaked[p]));
  end
  lk_reg_read(RtRegRouteLeak, value);
  lk_check(!no_leak || value == 0, $sformatf("%s: ROUTE_LEAK %0d", what, value));
endtask

function automatic void il_pool_set(rt_prefix_t prefixes[$]);
  rt_pool.delete();
  foreach (prefixes[i]) rt_pool.push_back(prefixes[i]);
endfunction

// Commands one at a time with probes between them, or back to back
task automatic il_apply(input logic [7:0] opcode, input rt_prefix_t prefixes[$],
                        input bit one_by_one, input rt_prefix_t probes[$], input string what);
  foreach (prefixes[i]) begin
    if (opcode == OpRouteDelete)
      void'(rt_track_op(
          opcode,
          prefixes[i].vrf,
          prefixes[i].family,
          prefixes[i].len,
          lk_inside(
              prefixes[i].family, prefixes[i].len, prefixes[i].addr)
      ));
    else
      void'(rt_track_op(
          opcode,
          prefixes[i].vrf,
          prefixes[i].family,
          prefixes[i].len,
          lk_inside(
              prefixes[i].family, prefixes[i].len, prefixes[i].addr
          ),
          rt_random_fwd()
      ));
    if (one_by_one) begin
      rt_run(what);
      repeat ($urandom_range(120, 20)) @(posedge clk_i);
      il_sweep(probes, what);
    end
  end
  rt_run(what);
  il_sweep(probes, what);
endtask

// ---------------------------------------------------------------------------
// One node grown to five prefixes and shrunk again
// ---------------------------------------------------------------------------

// The node of an IPv4 /20 (lengths /20 to /25) and the IPv6 node of /46 to
// /51, which holds the /48s. A sibling node with one prefix shares the parent's
// child array, and a shorter covering route is there in the middle pass only.
task automatic body_route_inline_grow();
  int unsigned         vrf;
  int unsigned         reps;
  int unsigned         level    [2];
  bit          [127:0] node_addr[2];
  bit          [127:0] used     [$];
  rt_prefix_t          covering [2];
  rt_prefix_t          taken    [$];
  rt_prefix_t          drawn    [$];
  rt_prefix_t          order    [$];
  rt_prefix_t          every    [2] [$];
  rt_prefix_t          sibling  [$];
  bit          [127:0] parent;

  rt_setup();
  if (!$value$plusargs("RT_ROUNDS=%d", reps)) reps = 3;
  vrf = 3 % VrfCount;
  level[FamilyV4] = 4;
  level[FamilyV6] = 8;
  for (int f = 0; f < 2; f++) begin
    parent = il_random_addr(f);
    used = {};
    node_addr[f] = il_child_node(f, level[f] - 1, parent, used);
    taken = {};
    sibling.push_back(
        il_pick(vrf, f, level[f], il_child_node(f, level[f] - 1, parent, used), IlOther, taken));
    covering[f] = rt_prefix(vrf, f, rt_level_first(f, level[f] - 1) + 2, node_addr[f]);
  end
  foreach (sibling[i]) begin
    void'(rt_op(OpRouteAdd, vrf, sibling[i].family, sibling[i].len, sibling[i].addr,
                rt_random_fwd()));
  end
  rt_run("sibling nodes");
  rt_track_on = 1'b1;
  rt_stream_start();

  for (int rep = 0; rep < int'(reps); rep++) begin
    if (rep % 3 == 1) begin
      for (int f = 0; f < 2; f++)
      void'(rt_track_op(OpRouteAdd, vrf, f, covering[f].len, covering[f].addr, rt_random_fwd()));
      rt_run("covering routes added");
    end
    if (rep % 3 == 2) begin
      for (int f = 0; f < 2; f++)
      void'(rt_track_op(OpRouteDelete, vrf, f, covering[f].len, covering[f].addr));
      rt_run("covering routes deleted");
    end
    for (int count = 1; count <= 5; count++) begin
      for (int f = 0; f < 2; f++) begin
        taken = {};
        drawn = {};
        for (int n = 0; n < count; n++) begin
          drawn.push_back(il_pick(
                          vrf,
                          f,
                          level[f],
                          node_addr[f],
                          (n == 0 && (count + rep) % 2 == 1) ? IlFirst : IlOther,
                          taken
                          ));
          every[f].push_back(drawn[n]);
        end
        drawn.shuffle();
        il_pool_set(every[f]);
        foreach (sibling[i]) rt_pool.push_back(sibling[i]);
        rt_pool.push_back(covering[f]);

        // Grown one prefix at a time, or by a burst of adds
        il_apply(OpRouteAdd, drawn, rep % 3 != 1, every[f], $sformatf(
                 "inline grow, family %0d, %0d prefixes added", f, count));
        if (rep % 3 == 2) il_apply(OpRouteModify, drawn, 1'b0, every[f], "inline grow, modified");
        order = drawn;
        order.shuffle();
        il_apply(OpRouteDelete, order, rep % 3 != 1, every[f], $sformatf(
                 "inline grow, family %0d, %0d prefixes deleted", f, count));
      end
    end
  end
  il_sweep(every[0], "inline grow, IPv4 node empty");
  il_sweep(every[1], "inline grow, IPv6 node empty");
  rt_delete_all("inline grow, every route deleted");
  rt_stream_stop();
  il_check_pools("inline grow", 1'b1);
  rt_dependent_checks("inline grow", 200);
  lk_require(RsnNoRoute, 100, "inline grow");
endtask

function automatic void il_kinds(ref int unsigned kinds[$], input int first, input int second,
                                 input int third, input int fourth, input int fifth);
  kinds = {};
  kinds.push_back(first);
  kinds.push_back(second);
  kinds.push_back(third);
  kinds.push_back(fourth);
  if (fifth >= 0) kinds.push_back(fifth);
endfunction

// ---------------------------------------------------------------------------
// The family's last level
// ---------------------------------------------------------------------------

// Three prefixes of a last-level node, one or more of them full-length, then
// a fourth and a fifth, then deletes. Each case has a node of its own under
// one parent, beside a sibling that holds a full-length and a shorter prefix.
// The first IPv4 case is the one of review finding DR-15.
task automatic body_route_inline_last_level();
  int unsigned         vrf;
  int unsigned         last;
  bit          [127:0] parent     [2];
  bit          [127:0] used       [2] [$];
  bit          [127:0] node;
  rt_prefix_t          taken      [$];
  rt_prefix_t          three      [$];
  rt_prefix_t          more       [$];
  rt_prefix_t          order      [$];
  rt_prefix_t          probes     [$];
  rt_prefix_t          every      [$];
  rt_prefix_t          sibling    [$];
  int unsigned         kinds      [$];
  int unsigned         case_count;

  rt_setup();
  if (!$value$plusargs("RT_ROUNDS=%d", case_count)) case_count = 6;
  vrf = 4 % VrfCount;
  for (int f = 0; f < 2; f++) begin
    last = ref_last_level(f);
    parent[f] = il_random_addr(f);
    node = il_child_node(f, last - 1, parent[f], used[f]);
    taken = {};
    sibling.push_back(il_pick(vrf, f, last, node, IlFull, taken));
    sibling.push_back(il_pick(vrf, f, last, node, IlOther, taken));
  end
  foreach (sibling[i]) begin
    void'(rt_op(
        OpRouteAdd, vrf, sibling[i].family, sibling[i].len, sibling[i].addr, rt_random_fwd()
    ));
    every.push_back(sibling[i]);
  end
  rt_run("sibling nodes");
  rt_track_on = 1'b1;
  rt_stream_start();

  for (int c = 0; c < int'(case_count); c++) begin
    for (int f = 0; f < 2; f++) begin
      last  = ref_last_level(f);
      taken = {};
      three = {};
      more  = {};
      if (c == 0 && f == FamilyV4) begin
        three.push_back(rt_prefix(vrf, f, 28, 128'h0A01_0100));
        three.push_back(rt_prefix(vrf, f, 29, 128'h0A01_0108));
        three.push_back(rt_prefix(vrf, f, 32, 128'h0A01_0105));
        more.push_back(rt_prefix(vrf, f, 28, 128'h0A01_0110));
      end else begin
        node  = il_child_node(f, last - 1, parent[f], used[f]);
        kinds = {};
        case (c % 6)
          0: il_kinds(kinds, IlFull, IlOther, IlOther, IlOther, -1);
          1: il_kinds(kinds, IlFull, IlOther, IlOther, IlFull, -1);
          2: il_kinds(kinds, IlFull, IlFull, IlFull, IlOther, -1);
          3: il_kinds(kinds, IlFull, IlFull, IlOther, IlFull, IlOther);
          4: il_kinds(kinds, IlFirst, IlFull, IlOther, IlFull, -1);
          default: il_kinds(kinds, IlOther, IlFull, IlOther, IlOther, -1);
        endcase
        foreach (kinds[k]) begin
          if (k < 3) three.push_back(il_pick(vrf, f, last, node, kinds[k], taken));
          else more.push_back(il_pick(vrf, f, last, node, kinds[k], taken));
        end
      end
      probes = il_join(il_join(three, more), sibling);
      foreach (three[i]) every.push_back(three[i]);
      foreach (more[i]) every.push_back(more[i]);
      il_pool_set(probes);

      // Three prefixes, then the fourth and fifth, each alone or all back to back
      if (c % 6 == 5) begin
        il_apply(OpRouteAdd, il_join(three, more), 1'b0, probes, "last level, four back to back");
      end else begin
        il_apply(OpRouteAdd, three, 1'b0, probes, "last level, three prefixes");
        repeat ($urandom_range(200, 50)) @(posedge clk_i);
        il_apply(OpRouteAdd, more, 1'b1, probes, "last level, the fourth and fifth");
      end

      // Deletes, the newest first in case 4
      if (c % 6 == 4) begin
        order = {};
        order.push_back(more[0]);
        il_apply(OpRouteDelete, order, 1'b1, probes, "last level, the fourth deleted");
        order = three;
      end else begin
        order = il_join(three, more);
      end
      order.shuffle();
      il_apply(OpRouteDelete, order, c % 2 == 0, probes, "last level, deleted");
    end
  end
  il_sweep(every, "last level, final state");
  rt_delete_all("last level, every route deleted");
  rt_stream_stop();
  il_check_pools("last level", 1'b1);
  rt_dependent_checks("last level", 200);
endtask

// ---------------------------------------------------------------------------
// A child under one of several inline siblings
// ---------------------------------------------------------------------------

// The siblings are IPv4 /20 nodes under a /14 and IPv6 /46 nodes under a
// /40, with one to three prefixes each and, in every other round, one sibling
// with four. A child under one of them turns the leaf array into full nodes.
task automatic body_route_inline_child();
  int unsigned         vrf;
  int unsigned         rounds;
  int unsigned         plevel;
  int unsigned         siblings;
  int unsigned         target;
  int unsigned         other;
  int unsigned         count;
  longint              clocks;
  bit          [127:0] parent;
  bit          [127:0] used             [$];
  bit          [127:0] node             [$];
  rt_prefix_t          taken            [$];
  rt_prefix_t          members          [$];
  rt_prefix_t          per_node         [int][$];
  rt_prefix_t          children         [$];
  rt_prefix_t          probes           [$];
  rt_prefix_t          order            [$];
  rt_prefix_t          extra            [$];
  longint              child_clocks_max;

  rt_setup();
  if (!$value$plusargs("RT_ROUNDS=%d", rounds)) rounds = 4;
  vrf = 5 % VrfCount;
  child_clocks_max = 0;
  rt_track_on = 1'b1;
  rt_stream_start();

  for (int round = 0; round < int'(rounds); round++) begin
    for (int f = 0; f < 2; f++) begin
      plevel = (f == FamilyV4) ? 3 : 7;
      parent = il_random_addr(f);
      siblings = 3 + (round + f) % 4;
      used = {};
      node = {};
      members = {};
      per_node.delete();
      for (int s = 0; s < int'(siblings); s++) begin
        node.push_back(il_child_node(f, plevel, parent, used));
        taken = {};
        count = (s == 1 && round % 2 == 1) ? 4 : 1 + (s + round) % 3;
        for (int n = 0; n < int'(count); n++) begin
          per_node[s].push_back(
              il_pick(vrf, f, plevel + 1, node[s], (s == 0 && n == 0) ? IlFirst : IlOther, taken));
          members.push_back(per_node[s][n]);
        end
      end
      il_pool_set(members);
      order = members;
      order.shuffle();
      il_apply(OpRouteAdd, order, 1'b0, members, "inline child, siblings added");

      // A child under one sibling turns the array into full nodes
      target = $urandom_range(siblings - 1);
      children = {};
      taken = {};
      children.push_back(il_pick(
                         vrf,
                         f,
                         plevel + 2,
                         lk_inside(
                             f, rt_level_first(f, plevel + 1), node[target]
                         ),
                         IlOther,
                         taken
                         ));
      probes = il_join(members, children);
      il_pool_set(probes);
      void'(rt_track_op(OpRouteAdd, vrf, f, children[0].len, children[0].addr, rt_random_fwd()));
      rt_run("inline child, child added");
      clocks = lk_cmd_last_cycle - lk_cmd_first_cycle;
      if (clocks > child_clocks_max) child_clocks_max = clocks;
      tb_info($sformatf(
              "inline child: family %0d, %0d siblings, child /%0d under sibling %0d completed %0d clocks after its header",
              f,
              siblings,
              children[0].len,
              target,
              clocks
              ));
      il_sweep(probes, "inline child, after the child");

      // A prefix more and one less in another sibling, now a full node
      other = (target + 1) % siblings;
      taken = per_node[other];
      extra = {};
      extra.push_back(il_pick(vrf, f, plevel + 1, node[other], IlOther, taken));
      probes = il_join(probes, extra);
      il_pool_set(probes);
      il_apply(OpRouteAdd, extra, 1'b1, probes, "inline child, prefix added beside the child");
      il_apply(OpRouteDelete, extra, 1'b1, probes, "inline child, prefix deleted beside the child");

      // A second child under another sibling, back to back with a modify elsewhere
      if (round % 2 == 0 && siblings > 2) begin
        other = (target + 2) % siblings;
        children.push_back(il_pick(
                           vrf,
                           f,
                           plevel + 2,
                           lk_inside(
                               f, rt_level_first(f, plevel + 1), node[other]
                           ),
                           IlOther,
                           taken
                           ));
        probes = il_join(members, children);
        il_pool_set(probes);
        void'(rt_track_op(OpRouteAdd, vrf, f, children[1].len, children[1].addr, rt_random_fwd()));
        void'(rt_track_op(
            OpRouteModify,
            vrf,
            f,
            per_node[target][0].len,
            per_node[target][0].addr,
            rt_random_fwd()
        ));
        rt_run("inline child, second child and a modify");
        il_sweep(probes, "inline child, after the second child");
      end

      // The children go, then every sibling prefix
      order = children;
      order.shuffle();
      il_apply(OpRouteDelete, order, round % 2 == 1, probes, "inline child, children deleted");
      order = members;
      order.shuffle();
      il_apply(OpRouteDelete, order, 1'b0, probes, "inline child, siblings deleted");
    end
  end
  rt_stream_stop();
  il_check_pools("inline child", 1'b1);
  tb_info($sformatf(
          "inline child: the slowest child add completed %0d clocks after its header (no bound is specified for route commands)",
          child_clocks_max
          ));
  rt_dependent_checks("inline child", 200);
endtask

// ---------------------------------------------------------------------------
// Deletes on a full node bank
// ---------------------------------------------------------------------------

// Random IPv6 lengths from /52 to /64 under four /32 blocks fill the deep
// node banks, with IPv4 adds of random lengths in between. Most IPv6 routes
// of VRF 0 fall in 24 /46s, so the level-9 child arrays grow large. Once adds
// come back with no space, deletes must all complete ok, and part of the
// deleted routes must go in again. The first pass deletes half of the routes
// at random; the second fills the bank again and deletes the clustered routes
// one /46 after the other, so one large array after another shrinks.
task automatic body_route_delete_full();
  bit          [127:0] anchor       [        4];
  bit          [127:0] cluster      [       24];
  longint              allocated    [PoolCount];
  longint              free         [PoolCount];
  longint              leaked       [PoolCount];
  longint              full_alloc   [PoolCount];
  longint              full_free    [PoolCount];
  longint              after_alloc  [PoolCount];
  longint              after_free   [PoolCount];
  longint              after_leak   [PoolCount];
  rt_prefix_t          victims      [        $];
  rt_prefix_t          shuffled     [        $];
  int                  full_batches;
  int                  refused;
  int                  fullest;
  int unsigned         vrf;
  int unsigned         len;
  bit          [127:0] addr;
  int                  batches;

  rt_setup();
  for (int a = 0; a < 4; a++) anchor[a] = il_random_addr(FamilyV6);
  foreach (cluster[c]) cluster[c] = lk_inside(FamilyV6, 32, anchor[c%4]);
  rt_pool_read(allocated, free, leaked);
  for (int p = 0; p < int'(PoolCount); p++) begin
    lk_check(allocated[p] == 0 && free[p] == rt_pool_units[p] && leaked[p] == 0, $sformatf(
             "delete full: pool %0d after initialization allocated %0d free %0d leaked %0d",
             p,
             allocated[p],
             free[p],
             leaked[p]
             ));
  end
  rt_stream_start();

  for (int phase = 0; phase < 2; phase++) begin
    // Fill until three batches have met no space
    full_batches = 0;
    batches = 0;
    while (full_batches < 3 && batches < 400) begin
      refused = rt_status_count(StNoSpace);
      for (int n = 0; n < 32; n++) begin
        vrf = n % 4;
        if (n % 4 == 3) begin
          len  = $urandom_range(32, 8);
          addr = il_random_addr(FamilyV4);
          rt_add_or_full(vrf, FamilyV4, len, addr, rt_random_fwd(), 16'(1 << StNoSpace));
        end else if ($urandom_range(9) < 7) begin
          len  = $urandom_range(64, 52);
          addr = lk_inside(FamilyV6, 46, cluster[$urandom_range(23)]);
          rt_add_or_full(0, FamilyV6, len, addr, rt_random_fwd(), 16'(1 << StNoSpace));
        end else begin
          len  = $urandom_range(64, 52);
          addr = lk_inside(FamilyV6, 32, anchor[$urandom_range(3)]);
          rt_add_or_full(vrf, FamilyV6, len, addr, rt_random_fwd(), 16'(1 << StNoSpace));
        end
      end
      rt_run("delete full, filling");
      batches++;
      if (rt_status_count(StNoSpace) > refused) full_batches++;
    end
    rt_pool_read(full_alloc, full_free, leaked);
    fullest = 0;
    for (int p = 0; p < int'(PoolCount); p++) begin
      tb_info($sformatf(
              "delete full: pool %0d allocated %0d free %0d of %0d",
              p,
              full_alloc[p],
              full_free[p],
              rt_pool_units[p]
              ));
      if (full_free[p] * rt_pool_units[fullest] < full_free[fullest] * rt_pool_units[p])
        fullest = p;
    end
    tb_info($sformatf(
            "delete full: %0d routes in place after %0d batches, %0d adds refused, fullest pool %0d",
            rt_live.size(),
            batches,
            rt_status_count(
                StNoSpace
            ),
            fullest
            ));
    if (full_batches < 3) begin
      lk_fail($sformatf("delete full: only %0d batches met no space in %0d", full_batches, batches
              ));
      break;
    end
    il_check_pools("delete full, when full", 1'b1);

    // Adds refused with no space leave every pool as it was
    rt_pool_read(full_alloc, full_free, leaked);
    refused = rt_status_count(StNoSpace);
    for (int n = 0; n < 8; n++) begin
      rt_add_or_full(5, FamilyV6, 64, lk_inside(FamilyV6, 32, anchor[n%4]), rt_random_fwd(),
                     16'(1 << StNoSpace));
    end
    rt_run("delete full, adds on the full bank");
    repeat (500) @(posedge clk_i);
    rt_pool_read(after_alloc, after_free, after_leak);
    if (rt_status_count(StNoSpace) - refused == 8) begin
      for (int p = 0; p < int'(PoolCount); p++) begin
        lk_check(
            after_alloc[p] == full_alloc[p] && after_free[p] == full_free[p] &&
                 after_leak[p] == leaked[p],
            $sformatf(
            "delete full: pool %0d went from %0d/%0d/%0d to %0d/%0d/%0d allocated/free/leaked over refused adds",
            p,
            full_alloc[p],
            full_free[p],
            leaked[p],
            after_alloc[p],
            after_free[p],
            after_leak[p]
            ));
      end
    end else begin
      tb_info($sformatf(
              "delete full: %0d of 8 adds of new chains were refused, so the pools were not compared",
              rt_status_count(
                  StNoSpace
              ) - refused
              ));
    end
    rt_pool_read(full_alloc, full_free, leaked);
    refused  = rt_status_count(StNoSpace);

    // Deletes of random routes or cluster by cluster, with adds that need only
    // the first levels between them
    shuffled = rt_live;
    shuffled.shuffle();
    victims = {};
    if (phase == 0) begin
      for (int i = 0; i < shuffled.size() / 2; i++) victims.push_back(shuffled[i]);
    end else begin
      foreach (cluster[c]) begin
        foreach (shuffled[i]) begin
          if (shuffled[i].vrf == 0 && shuffled[i].family == FamilyV6 && shuffled[i].len >= 46 &&
              ref_prefix_mask(
                  FamilyV6, 46, shuffled[i].addr
              ) == ref_prefix_mask(
                  FamilyV6, 46, cluster[c]
              ))
            victims.push_back(shuffled[i]);
        end
      end
    end
    foreach (victims[i]) begin
      void'(rt_op(
          OpRouteDelete, victims[i].vrf, victims[i].family, victims[i].len, victims[i].addr
      ));
      if (i % 8 == 7) begin
        len  = $urandom_range(19, 2);
        addr = il_random_addr(FamilyV4);
        if (!lk_model.route_exists(4, FamilyV4, len, addr)) begin
          void'(rt_op(OpRouteAdd, 4, FamilyV4, len, addr, rt_random_fwd()));
          rt_pool_add(4, FamilyV4, len, addr);
        end
      end
      if (i % 32 == 31) rt_run("delete full, deletes");
    end
    rt_run("delete full, deletes");
    tb_info($sformatf(
            "delete full: pass %0d, %0d deletes, %0d of them no space",
            phase,
            victims.size(),
            rt_status_count(
                StNoSpace
            ) - refused
            ));
    rt_sweep("delete full, after the deletes");
    il_check_pools("delete full, after the deletes", 1'b1);

    // Deletes keep no memory once limbo has drained, so no deep node pool holds
    // more than when full. The IPv4 adds between the deletes take levels 1 to 3
    // and result entries.
    rt_pool_read(after_alloc, after_free, after_leak);
    for (int p = 3; p < int'(PoolCount) - 1; p++) begin
      lk_check(after_alloc[p] <= full_alloc[p], $sformatf(
               "delete full: pool %0d went from %0d to %0d units allocated over the deletes",
               p,
               full_alloc[p],
               after_alloc[p]
               ));
    end

    // A quarter of the deleted routes go in again
    for (int i = 0; i < victims.size() / 4; i++)
    void'(rt_op(
        OpRouteAdd,
        victims[i].vrf,
        victims[i].family,
        victims[i].len,
        victims[i].addr,
        rt_random_fwd()
    ));
    rt_run("delete full, deleted routes added again");
  end
  rt_sweep("delete full, final state");
  rt_stream_stop();
  il_check_pools("delete full, at the end", 1'b1);
  vsb_report("delete full");
  lk_require(RsnNone, 500, "delete full");
endtask

// ---------------------------------------------------------------------------
// Bad words in the node a command changes
// ---------------------------------------------------------------------------

// Words of a path from the root down to a level
task automatic il_path_words(input int unsigned vrf, input bit family, input bit [127:0] addr,
                             input int unsigned level, output word_t words[$]);
  rt_loc_t loc;
  words = {};
  for (int l = 0; l <= int'(level); l++) begin
    rt_find(vrf, family, addr, l, loc);
    words.push_back(loc.found ? loc.word : '0);
  end
endtask

// One data bit of the node's word flipped with its parity bit left as it was.
// In an inline prefix part the flip changes the last entry's forwarding index,
// in the array form it changes the result base's bit 1. Returns the row as it
// was.
task automatic il_damage(input rt_loc_t loc, input string what, output word_t good);
  word_t            word;
  int unsigned      base;
  int unsigned      target;
  gbl_leaf_inline_t part;
  good = loc.word;
  word = loc.word;
  base = loc.leaf ? loc.half * HalfWidth : 0;
  if (!loc.leaf && !img_prefix_part_low()) begin
    target = $bits(gbl_node_t) - 1;
  end else begin
    part = gbl_leaf_inline_t'(word[base+:LeafInlineWidth]);
    if (part.is_inline && part.count != 0)
      target = InlineHeadWidth + (int'(part.count) - 1) * InlineEntryWidth;
    else if (part.is_inline) target = InlineHeadWidth;
    else target = 1;
  end
  word[base+target] = ~word[base+target];
  tb_info($sformatf(
          "%s: table %0d row %0d half %0d, bit %0d of the %s flipped",
          what,
          loc.table_id,
          loc.row,
          loc.half,
          target,
          loc.leaf ? "leaf" : "node"
          ));
  rt_raw_write(loc.table_id, loc.row, word, RawParityVerbatim, what);
endtask

// The parity log holds the row, the count moved and the interrupt bit is set
task automatic il_check_logged(input rt_loc_t loc, input string what);
  logic [31:0] value;
  rt_check_perr_log(loc.table_id, loc.row, what);
  lk_reg_read(RegIntStatus, value);
  lk_check(value[IrqParity], $sformatf("%s: INT_STATUS %08h without the parity bit", what, value));
endtask

// Routes of the parity cases in VRF 0, and two far routes in VRF 1
task automatic il_parity_routes();
  // Leaf A, two prefixes, and sibling B, one prefix, under 10.0.0.0/14
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_0100, lk_fwd(FwdNexthop, 1)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_0200, lk_fwd(FwdNexthop, 2)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_1100, lk_fwd(FwdNexthop, 3)));
  // Leaf C, four prefixes
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 22, 128'h0A01_2000, lk_fwd(FwdNexthop, 4)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_2100, lk_fwd(FwdNexthop, 5)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_2200, lk_fwd(FwdNexthop, 6)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 23, 128'h0A01_2400, lk_fwd(FwdNexthop, 7)));
  // Last-level node D of 10.4.5.0/26 with a /32
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 28, 128'h0A04_0500, lk_fwd(FwdNexthop, 8)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 29, 128'h0A04_0508, lk_fwd(FwdNexthop, 9)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 32, 128'h0A04_0505, lk_fwd(FwdNexthop, 10)));
  // IPv6 node E of 2001:db8::/46 with two /48s
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 48, 128'h2001_0DB8_0001 << 80, lk_fwd(FwdNexthop, 11)));
  void'(rt_op(OpRouteAdd, 0, FamilyV6, 48, 128'h2001_0DB8_0002 << 80, lk_fwd(FwdNexthop, 12)));
  void'(rt_op(OpRouteAdd, 1, FamilyV4, 16, 128'hC0A8_0000, lk_fwd(FwdNexthop, 13)));
  void'(rt_op(OpRouteAdd, 1, FamilyV6, 48, 128'h2001_0DB8_0001 << 80, lk_fwd(FwdNexthop, 14)));
  rt_run("parity routes");
endtask

// One case: the node on addr's path at level is damaged with keys kept away,
// the commands must complete with status parity and change nothing, keys then
// trap on the damaged node and forward elsewhere, and the row is repaired
logic [7:0] il_case_opcodes[$];
int unsigned il_case_lens[$];
bit [127:0] il_case_addrs[$];

function automatic void il_case_clear();
  il_case_opcodes.delete();
  il_case_lens.delete();
  il_case_addrs.delete();
endfunction

function automatic void il_case_cmd(logic [7:0] opcode, int unsigned len, bit [127:0] addr);
  il_case_opcodes.push_back(opcode);
  il_case_lens.push_back(len);
  il_case_addrs.push_back(addr);
endfunction

task automatic il_parity_case(input string what, input bit family, input bit [127:0] addr,
                              input int unsigned level);
  rt_loc_t loc;
  word_t good;
  word_t words_before[$];
  word_t words_after[$];
  longint alloc_a[PoolCount];
  longint free_a[PoolCount];
  longint leak_a[PoolCount];
  longint alloc_b[PoolCount];
  longint free_b[PoolCount];
  longint leak_b[PoolCount];
  rt_prefix_t saved[$];

  saved = rt_pool;
  rt_find(0, family, addr, level, loc);
  if (!loc.found) begin
    lk_fail($sformatf("%s: no node at level %0d on the path", what, level));
    return;
  end
  rt_pool_vrf1();
  repeat (200) @(posedge clk_i);
  il_damage(loc, what, good);
  lk_model.mark_bad_node(0, family, level, addr);
  rt_clear_log();
  lk_reg_write(RegIntStatus, 32'(1 << IrqParity));
  il_path_words(0, family, addr, level, words_before);
  rt_pool_read(alloc_a, free_a, leak_a);

  foreach (il_case_opcodes[i])
    rt_op_fails(il_case_opcodes[i], 0, family, il_case_lens[i], il_case_addrs[i], StParity, lk_fwd(
                FwdNexthop, 20 + i));
  rt_run({what, ", commands"});
  il_check_logged(loc, what);

  // Nothing changed
  repeat (300) @(posedge clk_i);
  il_path_words(0, family, addr, level, words_after);
  foreach (words_before[l]) begin
    lk_check(words_after[l] == words_before[l], $sformatf(
             "%s: level %0d word on the path changed after failed commands", what, l));
  end
  rt_pool_read(alloc_b, free_b, leak_b);
  for (int p = 0; p < int'(PoolCount); p++) begin
    lk_check(alloc_a[p] == alloc_b[p] && free_a[p] == free_b[p] && leak_a[p] == leak_b[p],
             $sformatf(
             "%s: pool %0d went from %0d/%0d/%0d to %0d/%0d/%0d allocated/free/leaked",
             what,
             p,
             alloc_a[p],
             free_a[p],
             leak_a[p],
             alloc_b[p],
             free_b[p],
             leak_b[p]
             ));
  end

  // Keys through the damaged node trap, the others forward
  rt_pool = saved;
  il_sweep(saved, {what, ", keys through the bad word"});
  repeat (1000) @(posedge clk_i);

  // Repaired, with the keys kept away again
  rt_pool_vrf1();
  repeat (200) @(posedge clk_i);
  rt_raw_write(loc.table_id, loc.row, good, RawParityVerbatim, {what, ", repaired"});
  lk_model.bad_node.delete();
  rt_pool = saved;
  il_sweep(saved, {what, ", repaired"});
endtask

task automatic body_route_inline_parity();
  rt_loc_t loc;
  rt_loc_t moved;
  word_t good;
  word_t word;
  rt_prefix_t saved[$];
  logic [31:0] leak_before;
  logic [31:0] leak_after;

  rt_setup();
  il_parity_routes();
  foreach (rt_live[i]) rt_pool.push_back(rt_live[i]);
  rt_pool_add(0, FamilyV4, 24, 128'h0A01_0300);
  rt_pool_add(0, FamilyV4, 28, 128'h0A04_0510);
  rt_pool_add(0, FamilyV6, 48, 128'h2001_0DB8_0003 << 80);
  rt_stream_start();
  repeat (500) @(posedge clk_i);

  // Leaf A: an add, a delete and a modify that must rewrite it
  il_case_clear();
  il_case_cmd(OpRouteAdd, 24, 128'h0A01_0300);
  il_case_cmd(OpRouteDelete, 24, 128'h0A01_0100);
  il_case_cmd(OpRouteModify, 24, 128'h0A01_0200);
  il_parity_case("leaf of two prefixes", FamilyV4, 128'h0A01_0203, 4);
  // Leaf C: a delete down to three, and an add
  il_case_clear();
  il_case_cmd(OpRouteDelete, 24, 128'h0A01_2100);
  il_case_cmd(OpRouteAdd, 25, 128'h0A01_2280);
  il_parity_case("leaf of four prefixes", FamilyV4, 128'h0A01_2103, 4);
  // Last-level node D: a fourth prefix beside the /32, and the /32 deleted
  il_case_clear();
  il_case_cmd(OpRouteAdd, 28, 128'h0A04_0510);
  il_case_cmd(OpRouteDelete, 32, 128'h0A04_0505);
  il_parity_case("last-level node with a /32", FamilyV4, 128'h0A04_0505, 5);
  // IPv6 node E: a third /48, and a modify
  il_case_clear();
  il_case_cmd(OpRouteAdd, 48, 128'h2001_0DB8_0003 << 80);
  il_case_cmd(OpRouteModify, 48, 128'h2001_0DB8_0002 << 80);
  il_parity_case("IPv6 node of two /48s", FamilyV6, 128'h2001_0DB8_0001 << 80, 8);

  // Sibling B damaged, then a child under A turns the array into full nodes.
  // B is only copied, so the add completes ok and B keeps its bad parity.
  saved = rt_pool;
  rt_find(0, FamilyV4, 128'h0A01_1103, 4, loc);
  rt_pool_vrf1();
  repeat (200) @(posedge clk_i);
  il_damage(loc, "copied sibling", good);
  lk_model.mark_bad_node(0, FamilyV4, 4, 128'h0A01_1103);
  rt_pool = saved;
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 26, 128'h0A01_0140, lk_fwd(FwdNexthop, 30)));
  rt_run("child under the sibling of a bad leaf");
  repeat (300) @(posedge clk_i);
  rt_find(0, FamilyV4, 128'h0A01_1103, 4, moved);
  tb_info($sformatf(
          "copied sibling: now at table %0d row %0d half %0d, %s",
          moved.table_id,
          moved.row,
          moved.half,
          moved.leaf ? "leaf" : "full node"
          ));
  lk_check(moved.found && (moved.row != loc.row || moved.leaf != loc.leaf),
           "copied sibling: the array was not copied");
  il_sweep(rt_pool, "copied sibling, keys through the copy");
  repeat (1000) @(posedge clk_i);

  // Recovery by prune of the bad node's /20, and its route added again
  rt_pool_vrf1();
  repeat (200) @(posedge clk_i);
  lk_reg_read(RtRegRouteLeak, leak_before);
  void'(rt_op(OpRoutePrune, 0, FamilyV4, 20, 128'h0A01_1000));
  rt_run("prune of the copied bad node");
  lk_model.clear_bad_nodes();
  lk_reg_read(RtRegRouteLeak, leak_after);
  // The bad leaf holds its one prefix inline and names no block
  lk_check(leak_after == leak_before, $sformatf(
           "copied sibling: ROUTE_LEAK went from %0d to %0d over the prune", leak_before, leak_after
           ));
  rt_pool = saved;
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_1100, lk_fwd(FwdNexthop, 3)));
  rt_run("pruned route added again");
  rt_sweep("parity cases, final state");
  rt_stream_stop();
  il_check_pools("parity cases", 1'b0);
  vsb_report("inline parity");
  lk_require(RsnParity, 50, "inline parity");
  lk_require(RsnNone, 200, "inline parity");
  lk_check(rt_status_count(StParity) == 9, $sformatf(
           "inline parity: %0d commands completed with status parity, 9 expected",
           rt_status_count(
               StParity
           )
           ));
endtask

// ---------------------------------------------------------------------------
// A prune and, at once, a command whose walk passes the pruned subtree
// ---------------------------------------------------------------------------

// A bad word sits in the subtree of 10.0.0.0/14: the level-3 node itself or
// the level-4 leaf of 10.1.0.0/20. The prune detaches it, and the command
// right behind it walks the same path, so a walk made during the prune's
// copies meets the old subtree. That walk is stale and must be repeated: the
// command completes as it would on the pruned trie, and the only parity
// report is the reclaim walk's, which reads the bad word once and leaves the
// blocks it names allocated (the level-3 node's two-leaf child array).
task automatic body_route_stale_walk_parity();
  rt_loc_t            loc;
  word_t              good;
  logic        [31:0] value;
  logic        [31:0] leak_before;
  logic        [31:0] leak_after;
  int unsigned        rounds;
  int unsigned        level;
  rt_prefix_t         saved       [$];

  rt_setup();
  if (!$value$plusargs("RT_ROUNDS=%d", rounds)) rounds = 6;
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 8, 128'h0A00_0000, lk_fwd(FwdNexthop, 1)));
  void'(rt_op(OpRouteAdd, 0, FamilyV4, 16, 128'h0A04_0000, lk_fwd(FwdNexthop, 2)));
  void'(rt_op(OpRouteAdd, 1, FamilyV4, 16, 128'hC0A8_0000, lk_fwd(FwdNexthop, 13)));
  void'(rt_op(OpRouteAdd, 1, FamilyV6, 48, 128'h2001_0DB8_0001 << 80, lk_fwd(FwdNexthop, 14)));
  rt_run("routes outside the subtree");
  rt_pool_add(0, FamilyV4, 24, 128'h0A01_0200);
  rt_pool_add(0, FamilyV4, 24, 128'h0A01_1100);
  rt_pool_add(0, FamilyV4, 16, 128'h0A01_0000);
  rt_pool_add(0, FamilyV4, 8, 128'h0A00_0000);
  rt_pool_add(0, FamilyV4, 16, 128'h0A04_0000);
  saved = rt_pool;
  rt_stream_start();

  for (int round = 0; round < int'(rounds); round++) begin
    // The subtree, built again each round
    if (!lk_model.route_exists(0, FamilyV4, 24, 128'h0A01_0200))
      void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_0200, rt_random_fwd()));
    void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_1100, rt_random_fwd()));
    void'(rt_op(OpRouteAdd, 0, FamilyV4, 16, 128'h0A01_0000, rt_random_fwd()));
    void'(rt_op(OpRouteAdd, 0, FamilyV4, 25, 128'h0A01_0280, rt_random_fwd()));
    rt_run("subtree under 10.0.0.0/14");
    rt_pool = saved;
    il_sweep(saved, "stale walk, subtree in place");

    // Damaged with the keys kept away
    level = (round % 2 == 0) ? 4 : 3;
    rt_find(0, FamilyV4, 128'h0A01_0203, level, loc);
    if (!loc.found) begin
      lk_fail($sformatf("stale walk: no level-%0d node on 10.1.2.3", level));
      break;
    end
    rt_pool_vrf1();
    repeat (200) @(posedge clk_i);
    il_damage(loc, "stale walk, bad word in the subtree", good);
    lk_model.mark_bad_node(0, FamilyV4, level, 128'h0A01_0203);
    rt_clear_log();
    lk_reg_write(RegIntStatus, 32'(1 << IrqParity));
    lk_reg_read(RtRegRouteLeak, leak_before);

    // The prune, and at once a command on the pruned path
    void'(rt_op(OpRoutePrune, 0, FamilyV4, 14, 128'h0A00_0000));
    case (round % 3)
      0: void'(rt_op(OpRouteAdd, 0, FamilyV4, 24, 128'h0A01_0200, rt_random_fwd()));
      1: void'(rt_op(OpRouteDelete, 0, FamilyV4, 24, 128'h0A01_1100));
      default: void'(rt_op(OpRouteModify, 0, FamilyV4, 25, 128'h0A01_0280, rt_random_fwd()));
    endcase
    // An add puts its prefix in the key pool, and the parity marks are not versioned
    rt_pool_vrf1();
    rt_run("stale walk, prune and a command right behind it");
    lk_model.clear_bad_nodes();

    lk_reg_read(RegPerrCount, value);
    lk_check(value == 1, $sformatf(
             "stale walk: round %0d, PERR_COUNT %0d after a prune and a command on the pruned path",
             round,
             value
             ));
    rt_check_perr_log(loc.table_id, loc.row, $sformatf("stale walk: round %0d", round));
    lk_reg_read(RtRegRouteLeak, leak_after);
    lk_check(leak_after == leak_before + ((level == 3) ? 2 : 0), $sformatf(
             "stale walk: round %0d, ROUTE_LEAK went from %0d to %0d over the prune",
             round,
             leak_before,
             leak_after
             ));
    rt_pool = saved;
    il_sweep(saved, "stale walk, after the prune");
    repeat ($urandom_range(300, 100)) @(posedge clk_i);
  end
  rt_stream_stop();
  vsb_report("stale walk");
  lk_check(rt_status_count(StParity) == 0, $sformatf(
           "stale walk: %0d commands completed with status parity", rt_status_count(StParity)));
  lk_require(RsnNone, 200, "stale walk");
endtask

// ---------------------------------------------------------------------------
// Reset in the middle of a converting add
// ---------------------------------------------------------------------------

// The add that reset cuts turns a three-prefix node into four (the inline
// form into the array form), gives a leaf a child, or adds a fourth prefix to
// a last-level node that holds a full-length one. In the first clock after
// reset ends an add and a lookup are waiting, and both go through once the
// block is ready.
task automatic body_route_reset_inline();
  int unsigned        rounds;
  int unsigned        kind;
  bit                 family;
  int unsigned        vrf;
  int unsigned        delay;
  int unsigned        beats;
  rt_prefix_t         base          [$];
  rt_prefix_t         convert;
  rt_prefix_t         earlier       [$];
  bit          [ 7:0] tag;
  tb_lookup           first;
  longint             release_cycle;
  logic        [31:0] value;

  if (!$value$plusargs("RT_ROUNDS=%d", rounds)) rounds = 6;
  vrf = 2;
  for (int round = 0; round < int'(rounds); round++) begin
    kind   = round % 3;
    family = (round / 3) % 2;
    // Versions start again with each model, and nothing is in flight here
    vsb_cmds.delete();
    vsb_base = 0;
    rt_setup();
    base = {};
    if (family == FamilyV4) begin
      case (kind)
        0: begin
          base = '{
              rt_prefix(vrf, 0, 24, 128'h0A01_0100),
              rt_prefix(vrf, 0, 23, 128'h0A01_0200),
              rt_prefix(vrf, 0, 20, 128'h0A01_0000)
          };
          convert = rt_prefix(vrf, 0, 25, 128'h0A01_0480);
        end
        1: begin
          base = '{
              rt_prefix(vrf, 0, 24, 128'h0A01_0100),
              rt_prefix(vrf, 0, 24, 128'h0A01_0200),
              rt_prefix(vrf, 0, 24, 128'h0A01_1100)
          };
          convert = rt_prefix(vrf, 0, 26, 128'h0A01_0140);
        end
        default: begin
          base = '{
              rt_prefix(vrf, 0, 28, 128'h0A04_0500),
              rt_prefix(vrf, 0, 29, 128'h0A04_0508),
              rt_prefix(vrf, 0, 32, 128'h0A04_0505)
          };
          convert = rt_prefix(vrf, 0, 28, 128'h0A04_0510);
        end
      endcase
    end else begin
      case (kind)
        0: begin
          base = '{
              rt_prefix(vrf, 1, 48, 128'h2001_0DB8_0001 << 80),
              rt_prefix(vrf, 1, 47, 128'h2001_0DB8_0002 << 80),
              rt_prefix(vrf, 1, 46, 128'h2001_0DB8 << 96)
          };
          convert = rt_prefix(vrf, 1, 49, 128'h2001_0DB8_0001_8000 << 64);
        end
        1: begin
          base = '{
              rt_prefix(vrf, 1, 48, 128'h2001_0DB8_0001 << 80),
              rt_prefix(vrf, 1, 48, 128'h2001_0DB8_0041 << 80)
          };
          convert = rt_prefix(vrf, 1, 56, 128'h2001_0DB8_0001_0100 << 64);
        end
        default: begin
          base = '{
              rt_prefix(vrf, 1, 60, 128'h2001_0DB8_0001_0020 << 64),
              rt_prefix(vrf, 1, 61, 128'h2001_0DB8_0001_0028 << 64),
              rt_prefix(vrf, 1, 64, 128'h2001_0DB8_0001_0025 << 64)
          };
          convert = rt_prefix(vrf, 1, 60, 128'h2001_0DB8_0001_0030 << 64);
        end
      endcase
    end
    foreach (base[i])
    void'(rt_op(OpRouteAdd, vrf, family, base[i].len, base[i].addr, rt_random_fwd()));
    rt_run("routes before the reset");
    earlier = {base, convert};
    il_pool_set(earlier);
    rt_stream_start();
    repeat (300) @(posedge clk_i);

    // The converting add, cut by reset part way
    beats = cmd_last_cycle_q.size();
    tag   = next_tag();
    cmd_push(tb_header(OpRouteAdd, tag, 1'b0, route_arg(vrf, family, convert.len)),
             '{64'(convert.addr >> 64), 64'(convert.addr), 64'(lk_fwd(FwdNexthop, 7))});
    while (cmd_last_cycle_q.size() == beats) @(posedge clk_i);
    delay = (round == 0) ? 1 : $urandom_range(160, 2);
    repeat (delay) @(posedge clk_i);
    tb_info($sformatf(
            "reset inline: round %0d, reset %0d clocks after the add's last beat, %0d completions waiting",
            round,
            delay,
            cpl_q.size()
            ));
    rt_stream_on = 1'b0;
    reset_assert();
    repeat (8) @(posedge clk_i);
    cpl_q.delete();
    cmd_last_cycle_q.delete();

    // The block starts empty
    lk_setup();
    lk_loaded.delete();
    lk_model.journal_on = 1'b1;
    vsb_model = lk_model;
    vsb_settle();
    vsb_clear_counts();
    log_results = 1'b0;
    rt_pool.delete();
    rt_live.delete();
    rt_track_q.delete();
    rt_track_on = 1'b0;
    il_pool_set(earlier);

    // A lookup and an add waiting from the first clock after reset ends
    reset_release();
    release_cycle = cycle;
    first = vsb_send(rt_key(vrf, family, lk_inside(family, convert.len, convert.addr)),
                     "first key after reset");
    void'(rt_op(OpRouteAdd, vrf, family, convert.len, convert.addr, lk_fwd(FwdNexthop, 9)));
    rt_run("first add after reset");
    lk_check(first.accept_cycle >= 0 && first.accept_cycle == init_done_cycle, $sformatf(
             "reset inline: round %0d, the waiting key was accepted at %0d, key_ready_o rose at %0d",
             round,
             first.accept_cycle,
             init_done_cycle
             ));
    lk_check(
        cmd_ready_first_cycle >= 0 && cmd_ready_first_cycle >= init_done_cycle - 16 &&
             cmd_last_cycle_q.size() != 0,
        $sformatf(
        "reset inline: round %0d, cmd_tready_o rose at %0d, key_ready_o at %0d",
        round,
        cmd_ready_first_cycle,
        init_done_cycle
        ));
    tb_info($sformatf(
            "reset inline: round %0d, key port open %0d and command port %0d clocks after reset rose",
            round,
            init_done_cycle - release_cycle,
            cmd_ready_first_cycle - release_cycle
            ));

    // Only the new route is there, and the pools are as after initialization
    rt_stream_start();
    il_sweep(earlier, "reset inline, after the first add");
    rt_stream_stop();
    il_check_pools("reset inline, after the first add", 1'b1);
    lk_reg_read(RegPerrCount, value);
    lk_check(value == 0, $sformatf("reset inline: round %0d, PERR_COUNT %0d", round, value));
    vsb_report("reset inline");

    // Counts start again at each reset, so these are the round's own: the new
    // route forwards and the routes from before the reset are gone
    lk_require(RsnNone, 4, $sformatf("reset inline, round %0d", round));
    lk_require(RsnNoRoute, 12, $sformatf("reset inline, round %0d", round));

    // The next round's model starts empty
    void'(rt_op(OpRouteDelete, vrf, family, convert.len, convert.addr));
    rt_run("route of the round deleted");
  end
endtask

// ---------------------------------------------------------------------------
// Lookups through an image with inline prefix parts
// ---------------------------------------------------------------------------

function automatic bit il_image_agrees(int unsigned vrf, bit family, bit [127:0] addr);
  gbl_ref_route_t route;
  gbl_match_src_e source;
  int unsigned    len;
  gbl_fwd_t       fwd;
  bit             model_hit;
  bit             image_hit;
  model_hit = lk_model.longest_match(VrfWidth'(vrf), family, addr, route, source);
  image_hit = lk_image.walk(VrfWidth'(vrf), family, addr, len, fwd);
  if (model_hit == image_hit && (!model_hit || (route.len == len && route.fwd == fwd))) return 1'b1;
  lk_fail($sformatf(
          "inline image: walk of the image for VRF %0d family %0d address %032h gives hit %0d /%0d %05h, the model hit %0d /%0d %05h",
          vrf,
          family,
          addr,
          image_hit,
          len,
          fwd,
          model_hit,
          route.len,
          route.fwd
          ));
  return 1'b0;
endfunction

// Sparse nodes of both families at every level, written as an image whose
// prefix parts are inline where they fit (leaves, and full nodes when the
// node format keeps a leaf-shaped part in its low bits). Result entries start
// at entry 1,024, so words 0 to 511 are unused; in the second pass they hold
// bad parity, which no lookup may meet.
task automatic il_inline_image();
  int unsigned         level;
  int unsigned         count;
  int unsigned         kinds;
  bit                  family;
  bit          [127:0] node;
  rt_prefix_t          taken      [$];
  rt_prefix_t          routes     [$];
  rt_prefix_t          prefix;
  logic        [ 31:0] value;
  bit          [127:0] addr;
  int unsigned         mismatches;

  lk_setup();
  lk_model_groups();
  lk_use_image = 1'b1;
  lk_image.inline_parts = 1'b1;
  lk_image.inline_pct = 75;
  lk_image.inline_root_pct = 50;
  lk_image.result_floor = 1024;
  for (int vrf = 0; vrf < 8; vrf++) begin
    for (int f = 0; f < 2; f++) begin
      family = f;
      if (vrf % 4 == 1) lk_model.add_route(vrf, family, 0, '0, rt_random_fwd());
      for (int n = 0; n < 24; n++) begin
        level = (n < 8) ? ref_last_level(family) : $urandom_range(ref_last_level(family), 1);
        node  = il_random_addr(family);
        count = (n % 6 == 5) ? $urandom_range(6, 4) : $urandom_range(3, 1);
        taken = {};
        for (int k = 0; k < int'(count); k++) begin
          kinds = $urandom_range(2);
          if (kinds == IlFull && level != ref_last_level(family)) kinds = IlOther;
          prefix = il_pick(vrf, family, level, node, kinds, taken);
          lk_model.add_route(vrf, family, prefix.len, prefix.addr, rt_random_fwd());
          routes.push_back(prefix);
        end
      end
    end
  end
  lk_load("inline image");
  tb_info($sformatf(
          "inline image: %0d routes, %0d inline leaves, %0d inline prefix parts of full nodes, %0d full nodes, %0d leaves",
          routes.size(),
          lk_image.inline_leaves,
          lk_image.inline_nodes,
          lk_image.full_nodes,
          lk_image.leaf_nodes
          ));
  lk_check(lk_image.inline_leaves > 100, "inline image: too few inline leaves in the image");
  if (img_prefix_part_low())
    lk_check(lk_image.inline_nodes > 20, "inline image: too few inline full-node prefix parts");
  else
    tb_info(
        "inline image: the node format keeps no leaf-shaped part in its low bits, so full nodes are in the array form");

  // The image itself, walked by the testbench as the trie layout gives it,
  // agrees with the model on every key the test sends and on random ones
  mismatches = 0;
  foreach (routes[i]) begin
    prefix = routes[i];
    for (int k = 0; k < 5; k++) begin
      case (k)
        0: addr = lk_inside(prefix.family, prefix.len, prefix.addr);
        1: addr = prefix.addr;
        2: addr = lk_diverge(prefix.family, prefix.len == 0 ? 0 : prefix.len - 1, prefix.addr);
        3: addr = lk_diverge(prefix.family, prefix.len, prefix.addr);
        default: addr = il_random_addr(prefix.family);
      endcase
      if (!il_image_agrees(prefix.vrf, prefix.family, addr)) mismatches++;
    end
  end
  lk_check(mismatches == 0, $sformatf(
           "inline image: the testbench's own walk of the image disagrees with the model on %0d keys",
           mismatches
           ));

  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) begin
      for (int w = 0; w < 512; w++) lk_queue_raw(TblResult, w, '0, RawParityFlip);
      lk_run_cmds("unused result words with bad parity");
    end
    foreach (routes[i]) begin
      prefix = routes[i];
      void'(lk_send(
          lk_key(
              prefix.vrf, prefix.family, lk_inside(prefix.family, prefix.len, prefix.addr)
          ),
          "inside"
      ));
      void'(lk_send(lk_key(prefix.vrf, prefix.family, prefix.addr), "on the prefix"));
      if (prefix.len > 0)
        void'(lk_send(
            lk_key(
                prefix.vrf, prefix.family, lk_diverge(prefix.family, prefix.len - 1, prefix.addr)
            ),
            "beside"
        ));
      if (prefix.len < ref_trie_max_len(prefix.family))
        void'(lk_send(
            lk_key(
                prefix.vrf, prefix.family, lk_diverge(prefix.family, prefix.len, prefix.addr)
            ),
            "far half"
        ));
      while (key_q.size() > 64) @(posedge clk_i);
    end
    for (int vrf = 0; vrf < 8; vrf++) begin
      lk_send_spread(vrf, FamilyV4, 40, "spread v4");
      lk_send_spread(vrf, FamilyV6, 40, "spread v6");
    end
    lk_wait(200000);
    lk_reg_read(RegPerrCount, value);
    lk_check(
        value == 0, $sformatf(
        "inline image: pass %0d, PERR_COUNT %0d, and no lookup may read a bad word", pass, value));
  end
  lk_require(RsnNone, 1000, "inline image");
  lk_require(RsnNoRoute, 200, "inline image");
endtask

// ---------------------------------------------------------------------------
// Test list
// ---------------------------------------------------------------------------

`GBL_RT_TEST(route_inline_grow)
`GBL_RT_TEST(route_inline_last_level)
`GBL_RT_TEST(route_inline_child)
`GBL_RT_TEST(route_delete_full)
`GBL_RT_TEST(route_inline_parity)
`GBL_RT_TEST(route_stale_walk_parity)
`GBL_RT_TEST(route_reset_inline)
`GBL_LK_TEST(lookup_inline_image, il_inline_image())
