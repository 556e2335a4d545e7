// Unit testbench for gbl_trie_walk
`include "tb_trie_walk_pkg.svh"

module tb_trie_walk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import tb_trie_walk_pkg::*;
;

  localparam int unsigned WalkLatency = ClkWalkOut - ClkWalkIn;
  localparam int unsigned PerrLatency = 3;
  localparam int unsigned ReadLatency = 2;

  // Test selection
  string test_name;
  bit test_go = 1'b0;
  bit test_claimed = 1'b0;
  bit test_done = 1'b0;

  // Each test runs in its own process, because the simulator inlines every
  // task into the process that calls it
  `define GBL_TB_RUN(NAME) \
  initial begin \
    wait (test_go); \
    if (test_name == `"NAME`") begin \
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

  logic                                       clk;
  logic                                       rst_n;
  logic                                       lk_valid;
  logic          [ VrfWidth-1:0]              lk_vrf;
  logic                                       lk_family;
  logic          [AddrWidth-1:0]              lk_dst;
  gbl_mnt_req_t                               mnt_req        [Levels][MntReqs];
  gbl_mnt_req_t  [   Levels-1:0][MntReqs-1:0] mnt_req_packed;
  logic          [   Levels-1:0][MntReqs-1:0] mnt_gnt;
  gbl_mnt_rsp_t  [   Levels-1:0][MntReqs-1:0] mnt_rsp;
  gbl_perr_t                                  perr;
  logic                                       walk_valid;
  gbl_walk_res_t                              walk_res;

  always_comb begin
    for (int level = 0; level < Levels; level++) begin
      for (int req = 0; req < MntReqs; req++) begin
        mnt_req_packed[level][req] = mnt_req[level][req];
      end
    end
  end

  gbl_trie_walk u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lk_valid_i    (lk_valid),
      .lk_vrf_i      (lk_vrf),
      .lk_family_i   (lk_family),
      .lk_dst_i      (lk_dst),
      .node_mnt_req_i(mnt_req_packed),
      .node_mnt_gnt_o(mnt_gnt),
      .node_mnt_rsp_o(mnt_rsp),
      .perr_o        (perr),
      .walk_valid_o  (walk_valid),
      .walk_res_o    (walk_res)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint unsigned clocks = 0;
  always @(posedge clk) clocks <= clocks + 1;

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  tw_image         image;
  tw_expect        drive_expect;
  tw_expect        history         [longint unsigned];
  longint unsigned cycle;
  int unsigned     checked;
  int unsigned     hits;
  int unsigned     misses;
  int unsigned     perr_results;
  int unsigned     bad_vrf_results;
  int unsigned     perr_reports    [Levels];
  int unsigned     mnt_reads       [Levels];
  int unsigned     perr_collisions;
  int unsigned     inline_hits;
  int unsigned     inline_len_hits [2][AddrWidth+1];
  int unsigned     inline_node_hits;
  int unsigned     inline_node_full_hits[2];

  function automatic tw_expect entry_at(longint unsigned back);
    if (cycle < back) return null;
    if (!history.exists(cycle - back)) return null;
    return history[cycle-back];
  endfunction

  task automatic check_cycle();
    tw_expect out;
    tw_expect first_perr;
    int unsigned first_level;

    // Walk result
    out = entry_at(WalkLatency);
    if (walk_valid !== (out != null)) begin
      $fatal(1, "cycle %0d: walk_valid_o=%b, expected %b", cycle, walk_valid, out != null);
    end
    if (out != null) begin
      checked++;
      if (walk_res.bad_vrf !== out.bad_vrf || walk_res.perr !== out.perr) begin
        $fatal(1, "cycle %0d: bad_vrf/perr %b/%b, expected %b/%b", cycle, walk_res.bad_vrf,
               walk_res.perr, out.bad_vrf, out.perr);
      end
      if (out.bad_vrf) begin
        bad_vrf_results++;
        if (walk_res.hit !== 1'b0 || walk_res.inline_hit !== 1'b0) begin
          $fatal(1, "cycle %0d: hit on a bad VRF", cycle);
        end
      end else if (out.perr) begin
        perr_results++;
      end else begin
        if (walk_res.hit !== (out.hit && !out.is_inline) ||
            walk_res.inline_hit !== (out.hit && out.is_inline)) begin
          $fatal(1, "cycle %0d: hit=%b inline_hit=%b, expected %b %b (len %0d)", cycle,
                 walk_res.hit, walk_res.inline_hit, out.hit && !out.is_inline,
                 out.hit && out.is_inline, out.len);
        end
        if (out.hit && out.is_inline) begin
          hits++;
          inline_hits++;
          inline_len_hits[out.family][out.len]++;
          if (!out.from_leaf) begin
            inline_node_hits++;
            if (out.len == family_width(out.family)) inline_node_full_hits[out.family]++;
          end
          if (32'(walk_res.match_len) != out.len || walk_res.fwd != out.fwd) begin
            $fatal(1, "cycle %0d: inline len %0d index %h, expected len %0d index %h", cycle,
                   walk_res.match_len, walk_res.fwd, out.len, out.fwd);
          end
        end else if (out.hit) begin
          hits++;
          if (32'(walk_res.match_len) != out.len || 32'(walk_res.result_ptr) != out.ptr) begin
            $fatal(1, "cycle %0d: len %0d ptr %0d, expected len %0d ptr %0d", cycle,
                   walk_res.match_len, walk_res.result_ptr, out.len, out.ptr);
          end
        end else begin
          misses++;
        end
      end
    end

    // Parity report, the lowest level first
    first_perr  = null;
    first_level = 0;
    for (int level = Levels - 1; level >= 0; level--) begin
      tw_expect seen;
      seen = entry_at(PerrLatency + LevelClocks * level);
      if (seen != null && seen.perr && seen.perr_level == level) begin
        if (first_perr != null) perr_collisions++;
        first_perr  = seen;
        first_level = level;
      end
    end
    if (perr.valid !== (first_perr != null)) begin
      $fatal(1, "cycle %0d: perr_o.valid=%b, expected %b", cycle, perr.valid, first_perr != null);
    end
    if (first_perr != null) begin
      if (perr.table_id != TblNode0 + TableIdWidth'(first_level) ||
          32'(perr.addr) != first_perr.perr_row) begin
        $fatal(1, "cycle %0d: perr_o table %0d row %0d, expected %0d row %0d", cycle, perr.table_id,
               perr.addr, TblNode0 + TableIdWidth'(first_level), first_perr.perr_row);
      end
      perr_reports[first_level]++;
    end

    // Bank reads: exactly the rows the walk needs
    for (int level = 0; level < Levels; level++) begin
      tw_expect reader;
      bit       expect_read;
      reader      = entry_at(LevelClocks * level);
      expect_read = reader != null && reader.reads > level;
      if (u_dut.level_lk_req[level] !== expect_read) begin
        $fatal(1, "cycle %0d: level %0d lookup read %b, expected %b", cycle, level,
               u_dut.level_lk_req[level], expect_read);
      end
    end

    if (cycle >= WalkLatency) history.delete(cycle - WalkLatency);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history.delete();
    end else begin
      cycle++;
      if (lk_valid) history[cycle] = drive_expect;
      check_cycle();
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic execute_lookup(int unsigned vrf, bit family, addr_t addr);
    tw_expect expected;
    expected = image.expect_lookup(vrf, family, addr);
    @(posedge clk);
    lk_valid     <= 1'b1;
    lk_vrf       <= VrfWidth'(vrf);
    lk_family    <= family;
    lk_dst       <= to_dst(family, addr, random_addr());
    drive_expect <= expected;
  endtask

  task automatic execute_idle(int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      lk_valid <= 1'b0;
      lk_vrf   <= VrfWidth'($urandom());
      lk_dst   <= random_addr();
    end
  endtask

  task automatic execute_drain();
    execute_idle(WalkLatency + 4);
    if (history.num() != 0) $fatal(1, "%0d lookups never came out", history.num());
  endtask

  // One maintenance access, held until granted
  task automatic mnt_access(int unsigned level, int unsigned req, bit we, int unsigned row,
                            row_t wdata, output row_t rdata);
    gbl_mnt_req_t request;
    request.valid = 1'b1;
    request.we    = we;
    request.addr  = MntAddrWidth'(row);
    request.wdata = MntDataWidth'(wdata);
    mnt_req[level][req] <= request;
    do @(posedge clk); while (mnt_gnt[level][req] !== 1'b1);
    mnt_req[level][req] <= '0;
    rdata = '0;
    if (!we) begin
      repeat (ReadLatency) @(posedge clk);
      if (mnt_rsp[level][req].rvalid !== 1'b1) begin
        $fatal(1, "level %0d requester %0d: no read response", level, req);
      end
      rdata = row_t'(mnt_rsp[level][req].rdata);
    end
  endtask

  task automatic execute_write_row(int unsigned level, int unsigned row, row_t value);
    row_t unused;
    mnt_access(level, MntRaw, 1'b1, row, value, unused);
    image.write_row(level, row, value);
  endtask

  // Every row is cleared first, then the image is written, all levels at once
  task automatic load_image();
    // The outer fork keeps wait fork away from the watchdog
    fork
      begin
        for (int level = 0; level < Levels; level++) begin
          fork
            automatic int unsigned bank = level;
            begin
              row_t unused;
              for (int unsigned row = 0; row < NodeRows[bank]; row++) begin
                mnt_access(bank, MntEngine, 1'b1, row, '0, unused);
              end
              foreach (image.rows[key]) begin
                if (key >> 32 == longint'(bank)) begin
                  mnt_access(bank, MntRaw, 1'b1, 32'(key), image.rows[key], unused);
                end
              end
            end
          join_none
        end
        wait fork;
      end
    join
    @(posedge clk);
  endtask

  task automatic execute_build_and_load();
    image.build();
    load_image();
    for (int level = 0; level < Levels; level++) begin
      $display("level %0d: %0d rows, %0d leaf arrays, %0d full arrays, %0d shared leaf rows",
               level, image.rows_used(level), image.leaf_arrays[level], image.full_arrays[level],
               image.shared_rows[level]);
    end
    $display("%0d routes, %0d result entries", image.routes.size(), image.next_result);
    $display("inline leaves by entries %0d %0d %0d %0d, %0d array leaves, %0d mixed arrays",
             image.inline_leaves[0], image.inline_leaves[1], image.inline_leaves[2],
             image.inline_leaves[3], image.array_leaves, image.mixed_arrays);
    $display("%0d full nodes with an inline prefix part", image.inline_nodes);
  endtask

  // Lookup near a random route, or a random address in a used VRF
  task automatic execute_random_lookup(int unsigned vrfs);
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 60) begin
      tw_route route;
      route = image.any_route();
      execute_lookup(route.vrf, route.family, image.near_route(route));
    end else if (pick < 80) begin
      tw_route route;
      addr_t   addr;
      route = image.any_route();
      addr  = image.near_route(route);
      if (route.len > 0) addr[127-$urandom_range(route.len-1)] ^= 1'b1;
      execute_lookup(route.vrf, route.family, addr);
    end else begin
      execute_lookup($urandom_range(vrfs), 1'($urandom()), random_addr());
    end
  endtask

  // ---------------------------------------------------------------------------
  // Request server
  // ---------------------------------------------------------------------------

  // The simulator inlines every task into the process that calls it, so the
  // lookups, idle clocks and row writes that tests call hundreds of times run
  // in this one process. A test hands one over and waits for it to finish.
  typedef enum int unsigned {
    ReqLookup,
    ReqRandomLookup,
    ReqIdle,
    ReqDrain,
    ReqWriteRow,
    ReqBuildAndLoad
  } request_e;

  request_e    req_kind;
  int unsigned req_vrf;
  bit          req_family;
  addr_t       req_addr;
  int unsigned req_count;
  int unsigned req_level;
  int unsigned req_row;
  row_t        req_value;
  bit          req_pending = 1'b0;

  task automatic request(request_e kind);
    req_kind    = kind;
    req_pending = 1'b1;
    wait (!req_pending);
  endtask

  initial begin
    forever begin
      wait (req_pending);
      case (req_kind)
        ReqLookup: execute_lookup(req_vrf, req_family, req_addr);
        ReqRandomLookup: execute_random_lookup(req_count);
        ReqIdle: execute_idle(req_count);
        ReqDrain: execute_drain();
        ReqWriteRow: execute_write_row(req_level, req_row, req_value);
        default: execute_build_and_load();
      endcase
      req_pending = 1'b0;
    end
  end

  task automatic lookup(int unsigned vrf, bit family, addr_t addr);
    req_vrf    = vrf;
    req_family = family;
    req_addr   = addr;
    request(ReqLookup);
  endtask

  task automatic random_lookup(int unsigned vrfs);
    req_count = vrfs;
    request(ReqRandomLookup);
  endtask

  task automatic idle(int unsigned cycles);
    req_count = cycles;
    request(ReqIdle);
  endtask

  task automatic drain();
    request(ReqDrain);
  endtask

  task automatic write_row(int unsigned level, int unsigned row, row_t value);
    req_level = level;
    req_row   = row;
    req_value = value;
    request(ReqWriteRow);
  endtask

  task automatic build_and_load();
    request(ReqBuildAndLoad);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic require(bit condition, string what);
    if (!condition) $fatal(1, "%s", what);
  endtask

  task automatic test_random();
    int unsigned routes;
    int unsigned lookups;
    int unsigned vrfs;
    int unsigned v6_percent;
    int unsigned anchors;
    int unsigned spread;
    routes     = (Stride == 2) ? 40 : 3000;
    lookups    = 20000;
    vrfs       = (VrfCount < 6) ? VrfCount : 6;
    v6_percent = 30;
    anchors    = (Stride == 2) ? 2 : 24;
    spread     = (Stride == 2) ? 3 : 10;
    void'($value$plusargs("ROUTES=%d", routes));
    void'($value$plusargs("LOOKUPS=%d", lookups));
    void'($value$plusargs("VRFS=%d", vrfs));
    void'($value$plusargs("V6=%d", v6_percent));
    void'($value$plusargs("ANCHORS=%d", anchors));
    void'($value$plusargs("SPREAD=%d", spread));
    image.add_random(routes, vrfs, v6_percent, anchors, spread);
    build_and_load();
    repeat (lookups) random_lookup(vrfs);
    drain();
    require(hits > lookups / 4, "too few hits to mean anything");
    require(misses > 0, "no misses seen");
    if (InlineLeaves && image.inline_percent > 0) require(inline_hits > 0, "no inline hits");
  endtask

  // Random routes with the child arrays of every bank of more than one tile
  // row placed across its first tile boundary
  task automatic test_tile_boundary();
    int unsigned rows_below;
    rows_below = 16;
    void'($value$plusargs("ROWS_BELOW=%d", rows_below));
    image.start_below_tile(rows_below);
    test_random();
  endtask

  task automatic test_default_route();
    int unsigned vrf;
    vrf = VrfCount - 1;
    void'(image.add(vrf, FamilyV4, '0, 0));
    void'(image.add(vrf, FamilyV6, '0, 0));
    build_and_load();
    for (int unsigned idx = 0; idx < 400; idx++) begin
      lookup((idx % 4 < 2) ? vrf : 0, 1'(idx % 2), random_addr());
    end
    drain();
    require(hits == 200 && misses == 200, "default route hit count wrong");
  endtask

  // Nested routes on one address at the given lengths, each with a sibling
  // that differs in its last bit, and lookups that stop at every length
  task automatic nested_lengths(bit family, int unsigned vrf, int unsigned lengths[$]);
    addr_t base;
    base = random_addr();
    foreach (lengths[idx]) begin
      void'(image.add(vrf, family, base, lengths[idx]));
      if (lengths[idx] > 0) begin
        addr_t sibling;
        sibling = base;
        sibling[128-lengths[idx]] ^= 1'b1;
        void'(image.add(vrf, family, sibling, lengths[idx]));
      end
    end
  endtask

  task automatic lengths_lookups(int unsigned rounds);
    repeat (rounds) begin
      foreach (image.routes[idx]) begin
        tw_route route;
        addr_t   addr;
        route = image.routes[idx];
        addr  = image.near_route(route);
        if (route.len < family_width(route.family)) addr[127-route.len] ^= 1'b1;
        lookup(route.vrf, route.family, addr);
        lookup(route.vrf, route.family, image.near_route(route));
      end
    end
  endtask

  task automatic test_stride_multiple();
    for (int family = 0; family < 2; family++) begin
      int unsigned lengths[$];
      for (int unsigned len = 0; len <= family_width(1'(family)); len += Stride) begin
        lengths.push_back(len);
      end
      nested_lengths(1'(family), 0, lengths);
    end
    build_and_load();
    lengths_lookups(4);
    drain();
    require(hits > 0, "no hits");
  endtask

  task automatic test_boundaries();
    for (int family = 0; family < 2; family++) begin
      int unsigned lengths[$];
      for (int unsigned level = 1; level <= family_levels(1'(family)); level++) begin
        int unsigned boundary;
        boundary = level * Stride - family_pad(1'(family));
        lengths.push_back(boundary);
        if (boundary > 0) lengths.push_back(boundary - 1);
        if (boundary < family_width(1'(family))) lengths.push_back(boundary + 1);
      end
      nested_lengths(1'(family), 1, lengths);
    end
    build_and_load();
    lengths_lookups(4);
    drain();
    require(hits > 0, "no hits");
  endtask

  // Childless nodes under one anchor, deep routes under another
  task automatic test_leaf_mix();
    int unsigned leaf_level;
    addr_t       leaf_anchor;
    addr_t       full_anchor;
    bit          side_by_side;
    leaf_level = V4Levels - 2;
    leaf_anchor = random_addr();
    full_anchor = with_key_bit(
        FamilyV4,
        leaf_anchor,
        (leaf_level - 2) * Stride,
        !key_bit(
            FamilyV4, leaf_anchor, (leaf_level - 2) * Stride)
    );
    for (int unsigned idx = 0; idx < 60; idx++) begin
      int unsigned len;
      addr_t       addr;
      len  = $urandom_range((leaf_level + 1) * Stride - 1, leaf_level * Stride) - V4Pad;
      addr = leaf_anchor;
      for (
          int unsigned position = (leaf_level - 1) * Stride; position < len + V4Pad; position++
      ) begin
        addr = with_key_bit(FamilyV4, addr, position, 1'($urandom()));
      end
      void'(image.add(0, FamilyV4, addr, len));
      len  = $urandom_range(V4AddrWidth, (leaf_level + 1) * Stride - V4Pad);
      addr = full_anchor;
      for (
          int unsigned position = (leaf_level - 1) * Stride; position < len + V4Pad; position++
      ) begin
        addr = with_key_bit(FamilyV4, addr, position, 1'($urandom()));
      end
      void'(image.add(0, FamilyV4, addr, len));
    end
    build_and_load();
    side_by_side = 1'b0;
    for (int level = 1; level < Levels; level++) begin
      if (image.leaf_arrays[level] > 0 && image.full_arrays[level] > 0) side_by_side = 1'b1;
    end
    require(side_by_side, "image has no level with both leaf and full arrays");
    require(image.shared_rows[leaf_level] > 0, "no row holds two leaves");
    repeat (20) begin
      foreach (image.routes[idx]) lookup(0, FamilyV4, image.near_route(image.routes[idx]));
    end
    repeat (2000) random_lookup(0);
    drain();
    require(hits > 0, "no hits");
  endtask

  // Flips one bit of a node or of one leaf half, checks lookups, then repairs
  task automatic corrupt_and_check(loc_t where, int unsigned vrf, bit family, addr_t through,
                                   addr_t other[$], string what);
    row_t        original;
    row_t        broken;
    int unsigned flip;
    int unsigned reports_before;
    original = image.read_row(where.level, where.row);
    flip = where.leaf ? where.half * HalfWidth + $urandom_range(HalfWidth - 1) :
        $urandom_range(RowWidth - 1);
    broken = original;
    broken[flip] ^= 1'b1;
    reports_before = perr_reports[where.level];
    write_row(where.level, where.row, broken);
    repeat (8) begin
      lookup(vrf, family, through);
      foreach (other[idx]) lookup(vrf, family, other[idx]);
      repeat (8) random_lookup(1);
    end
    drain();
    require(perr_reports[where.level] > reports_before, $sformatf(
            "no parity report for the %s at level %0d", what, where.level));
    write_row(where.level, where.row, original);
  endtask

  task automatic test_parity();
    addr_t main_addr;
    addr_t branch_addr[Levels] [3];
    loc_t  path       [     $];
    // A leaf at level l hangs off a branch that leaves the main path one
    // level above its parent, so the parent's children are all leaves. Level
    // 1 leaves need a root of their own, in VRF 1.
    main_addr = random_addr();
    // A loop, not a copy of the address steps for every level and leaf
    /*verilator unroll_disable*/
    for (int unsigned level = 1; level < V6Levels; level++) begin
      for (int unsigned leaf = 0; leaf < 3; leaf++) begin
        addr_t addr;
        if (level == 1) begin
          addr = random_addr();
        end else begin
          int unsigned turn;
          turn = (level - 1) * Stride - 1;
          addr = with_key_bit(FamilyV6, main_addr, turn, !key_bit(FamilyV6, main_addr, turn));
        end
        for (int unsigned position = 0; position < Stride; position++) begin
          addr = with_key_bit(
              FamilyV6,
              addr,
              (level - 1) * Stride + position,
              1'((leaf >> (Stride - 1 - position)) & 1)
          );
        end
        branch_addr[level][leaf] = addr;
      end
    end
    void'(image.add(0, FamilyV6, main_addr, V6AddrWidth));
    // Full-length neighbours keep the main path's last node too big for an
    // inline leaf, so it stays a full node
    for (int unsigned extra = 1; extra <= InlineSlots; extra++) begin
      addr_t addr;
      addr = main_addr;
      for (int unsigned position = 0; position < 2; position++) begin
        addr = with_key_bit(FamilyV6, addr, V6Levels * Stride - 1 - position,
                            key_bit(FamilyV6, main_addr, V6Levels * Stride - 1 - position) ^
                            1'((extra >> position) & 1));
      end
      void'(image.add(0, FamilyV6, addr, V6AddrWidth));
    end
    void'(image.add(0, FamilyV6, main_addr, V6AddrWidth / 2));
    for (int unsigned level = 1; level < V6Levels; level++) begin
      for (int unsigned leaf = 0; leaf < 3; leaf++) begin
        void'(image.add((level == 1) ? 1 : 0, FamilyV6, branch_addr[level][leaf],
                        level * Stride + 1 - V6Pad));
      end
    end
    build_and_load();

    // Full nodes along the main path
    image.walk(0, FamilyV6, main_addr, path);
    require(path.size() == V6Levels, "main path does not reach the last level");
    for (int unsigned level = 0; level < V6Levels; level++) begin
      addr_t others[$];
      require(!path[level].leaf, "main path holds a leaf");
      for (int unsigned branch = level + 2; branch < V6Levels; branch++) begin
        others.push_back(branch_addr[branch][0]);
      end
      corrupt_and_check(path[level], 0, FamilyV6, main_addr, others, "full node");
    end

    // One leaf per level, checked beside the leaf that shares its row
    for (int unsigned level = 1; level < V6Levels; level++) begin
      loc_t  leaf_loc  [3];
      int    target;
      int    neighbour;
      addr_t others    [$];
      for (int unsigned leaf = 0; leaf < 3; leaf++) begin
        image.walk((level == 1) ? 1 : 0, FamilyV6, branch_addr[level][leaf], path);
        require(path.size() == level + 1 && path[level].leaf, "branch does not end in a leaf");
        leaf_loc[leaf] = path[level];
      end
      target    = -1;
      neighbour = -1;
      for (int unsigned leaf = 0; leaf + 1 < 3; leaf++) begin
        if (target < 0 && leaf_loc[leaf].row == leaf_loc[leaf+1].row) begin
          target    = ($urandom_range(1) == 0) ? leaf : leaf + 1;
          neighbour = (target == leaf) ? leaf + 1 : leaf;
        end
      end
      require(target >= 0, "no two sibling leaves share a row");
      if (level == 1) begin
        // Level 1 leaves hang off the VRF 1 root
        row_t original;
        row_t broken;
        int unsigned reports_before;
        original = image.read_row(1, leaf_loc[target].row);
        broken   = original;
        broken[leaf_loc[target].half*HalfWidth+$urandom_range(HalfWidth-1)] ^= 1'b1;
        reports_before = perr_reports[1];
        write_row(1, leaf_loc[target].row, broken);
        repeat (8) begin
          lookup(1, FamilyV6, branch_addr[1][target]);
          lookup(1, FamilyV6, branch_addr[1][neighbour]);
          repeat (4) random_lookup(1);
        end
        drain();
        require(perr_reports[1] > reports_before, "no parity report for the level 1 leaf");
        write_row(1, leaf_loc[target].row, original);
      end else begin
        others.push_back(branch_addr[level][neighbour]);
        corrupt_and_check(leaf_loc[target], 0, FamilyV6, branch_addr[level][target], others,
                          "leaf");
      end
    end

    // Bad leaves on several branches at once, so that reports from different
    // levels meet in one clock
    begin
      row_t        saved      [$];
      loc_t        broken_locs[$];
      int unsigned branches   [$];
      for (int unsigned level = 3; level < V6Levels; level += 2) begin
        image.walk(0, FamilyV6, branch_addr[level][0], path);
        broken_locs.push_back(path[level]);
        branches.push_back(level);
      end
      foreach (broken_locs[idx]) begin
        row_t broken;
        saved.push_back(image.read_row(broken_locs[idx].level, broken_locs[idx].row));
        broken = saved[idx];
        broken[broken_locs[idx].half*HalfWidth+$urandom_range(HalfWidth-1)] ^= 1'b1;
        write_row(broken_locs[idx].level, broken_locs[idx].row, broken);
      end
      repeat (400) begin
        if ($urandom_range(3) == 0) lookup(0, FamilyV6, main_addr);
        else lookup(0, FamilyV6, branch_addr[branches[$urandom_range(branches.size()-1)]][0]);
      end
      drain();
      foreach (broken_locs[idx]) begin
        write_row(broken_locs[idx].level, broken_locs[idx].row, saved[idx]);
      end
      require(perr_collisions > 0, "no two parity reports met in one clock");
    end

    repeat (500) random_lookup(1);
    drain();
    require(perr_results > 0 && hits > 0, "parity test saw no errors or no hits");
  endtask

  // A parent with a shorter prefix of its own and six children below it:
  // nodes of 0 to 3 entries and one of four. Entries take the lengths of the
  // level in turn. A parent given four prefixes has its prefix part in the
  // array form, one given one prefix in the inline form. The children are
  // leaves unless the four-entry child holds a full-length prefix, which makes
  // the whole array full nodes. Returns the three-entry child's address.
  function automatic addr_t add_inline_group(int unsigned vrf, bit family, int unsigned level,
                                             bit array_parent, bit full_in_array);
    addr_t       base;
    int unsigned pad;
    int unsigned parent_key;
    int unsigned leaves;
    int unsigned slots;
    int unsigned slot_turn;
    addr_t       probe;
    pad        = family_pad(family);
    base       = random_addr();
    parent_key = (level - 1) * Stride + $urandom_range(3);
    void'(image.add(vrf, family, base, (parent_key > pad) ? parent_key - pad : 0));
    if (array_parent) begin
      for (int unsigned extra = 0; extra < InlineSlots; extra++) begin
        addr_t addr;
        addr = with_key_bit(family, base, (level - 1) * Stride + extra, 1'($urandom()));
        void'(image.add(vrf, family, addr, ((level - 1) * Stride + 4 > pad) ?
                        (level - 1) * Stride + 4 - pad : 0));
        void'(image.add(vrf, family, addr, (level - 1) * Stride + 5 - pad));
      end
    end
    // The children differ in the low three bits of the parent's chunk,
    // fewer where those reach into the pad
    leaves    = (level * Stride - 3 >= pad) ? 6 : 1 << (level * Stride - pad);
    slots     = (level + 1 == family_levels(family)) ? Stride + 1 : Stride;
    slot_turn = 0;
    probe     = base;
    for (int unsigned leaf = 0; leaf < leaves; leaf++) begin
      addr_t       leaf_addr;
      int unsigned count;
      int unsigned chunk;
      leaf_addr = base;
      for (int unsigned bit_idx = 0; bit_idx < 3; bit_idx++) begin
        leaf_addr = with_key_bit(family, leaf_addr, level * Stride - 1 - bit_idx,
                                 1'((leaf >> bit_idx) & 1));
      end
      count = (leaf < 5) ? leaf : $urandom_range(3, 1);
      chunk = $urandom_range(ChildBits - 1);
      if (count == 0) void'(image.add(vrf, family, leaf_addr, level * Stride - pad, 1'b1));
      if (count == InlineSlots) probe = leaf_addr;
      for (int unsigned entry = 0; entry < count; entry++) begin
        int unsigned slot;
        addr_t       addr;
        if (count <= InlineSlots) begin
          slot = slot_turn % slots;
          slot_turn++;
        end else if (full_in_array && entry == 0) begin
          slot = Stride;
        end else begin
          slot = entry;
        end
        addr = leaf_addr;
        if ($urandom_range(1) == 0) chunk = $urandom_range(ChildBits - 1);
        for (int unsigned position = 0; position < Stride; position++) begin
          addr = with_key_bit(family, addr, level * Stride + position,
                              1'((chunk >> (Stride - 1 - position)) & 1));
        end
        void'(image.add(vrf, family, addr, (slot == Stride) ? family_width(family) :
                                               level * Stride + slot - pad));
      end
    end
    return probe;
  endfunction

  // Inline groups at every level of both families, each level in a VRF of its
  // own so that a parent's children are exactly its group. On the last level a
  // second group has full-node children with inline prefix parts.
  task automatic test_inline_leaves();
    int unsigned probe_vrf   [$];
    bit          probe_family[$];
    addr_t       probe_addr  [$];
    require(InlineLeaves, "this build has no inline leaves");
    require(VrfCount > V6Levels, "too few VRFs for a trie per leaf level");
    image.inline_percent = 100;
    for (int family = 0; family < 2; family++) begin
      int unsigned levels;
      levels = family_levels(1'(family));
      for (int unsigned level = 1; level < levels; level++) begin
        addr_t probe;
        probe = add_inline_group(level, 1'(family), level, 1'(level % 2), 1'b0);
        if (level == 2 || level + 1 == levels) begin
          probe_vrf.push_back(level);
          probe_family.push_back(1'(family));
          probe_addr.push_back(probe);
        end
        if (level + 1 == levels) begin
          probe = add_inline_group(level, 1'(family), level, 1'b0, 1'b1);
          probe_vrf.push_back(level);
          probe_family.push_back(1'(family));
          probe_addr.push_back(probe);
        end
      end
    end
    build_and_load();
    for (int unsigned count = 0; count < 4; count++) begin
      require(image.inline_leaves[count] > 0, $sformatf("no inline leaf of %0d entries", count));
    end
    require(image.mixed_arrays > 0, "no child array holds both leaf forms");
    require(image.inline_nodes > 0, "no full node has an inline prefix part");
    lengths_lookups(8);
    repeat (3000) random_lookup(V6Levels);
    drain();

    // Every length that a leaf below the root can hold, in both families
    for (int family = 0; family < 2; family++) begin
      for (int unsigned len = Stride - family_pad(1'(family)); len <= family_width(1'(family));
           len++) begin
        require(inline_len_hits[family][len] > 0, $sformatf(
                "no inline hit of length %0d in family %0d", len, family));
      end
      require(inline_node_full_hits[family] > 0, $sformatf(
              "no full-length inline hit in a full node in family %0d", family));
    end
    require(inline_node_hits > 0, "no inline hit in a full node");

    // Bad parity in three-entry children, beside the child that shares the row
    foreach (probe_addr[idx]) begin
      loc_t  path  [$];
      addr_t others[$];
      image.walk(probe_vrf[idx], probe_family[idx], probe_addr[idx], path);
      require(path[path.size()-1].level == probe_vrf[idx], "probe does not reach its group");
      others.push_back(with_key_bit(probe_family[idx], probe_addr[idx],
                                    probe_vrf[idx] * Stride - 1,
                                    !key_bit(probe_family[idx], probe_addr[idx],
                                             probe_vrf[idx] * Stride - 1)));
      corrupt_and_check(path[path.size()-1], probe_vrf[idx], probe_family[idx], probe_addr[idx],
                        others, "inline prefix part");
    end
    repeat (500) random_lookup(V6Levels);
    drain();
    require(perr_results > 0 && inline_hits > 0, "no parity traps or no inline hits");
  endtask

  task automatic test_bad_vrf();
    if (VrfCount >= (1 << VrfWidth)) $fatal(1, "every VRF value is in range in this build");
    image.add_random((Stride == 2) ? 40 : 100, (VrfCount < 4) ? VrfCount : 4, 30, 2, 3);
    build_and_load();
    for (int unsigned idx = 0; idx < 3000; idx++) begin
      tw_route route;
      route = image.any_route();
      case (idx % 4)
        0: lookup(VrfCount, route.family, image.near_route(route));
        1: lookup((1 << VrfWidth) - 1, route.family, image.near_route(route));
        2:
        lookup($urandom_range((1 << VrfWidth) - 1, VrfCount), route.family, image.near_route(route
               ));
        default: lookup(route.vrf, route.family, image.near_route(route));
      endcase
    end
    drain();
    require(bad_vrf_results == 2250 && hits > 0, "bad VRF count wrong");
  endtask

  // Maintenance reads on every level while lookups use 15 of 16 clocks
  task automatic test_mnt_concurrent();
    bit          lookups_done;
    int unsigned lookups;
    lookups = 8000;
    void'($value$plusargs("LOOKUPS=%d", lookups));
    image.add_random((Stride == 2) ? 40 : 1000, (VrfCount < 4) ? VrfCount : 4, 30,
                     (Stride == 2) ? 2 : 4, (Stride == 2) ? 3 : 6);
    build_and_load();
    lookups_done = 1'b0;
    fork
      begin
        // The lookups stay in their own process, beside the maintenance
        // streams, rather than going through the server
        fork
          begin
            for (int unsigned idx = 0; idx < lookups; idx++) begin
              if (idx % 16 == 15) execute_idle(1);
              else execute_random_lookup(4);
            end
            lookups_done = 1'b1;
          end
        join_none
        for (int level = 0; level < Levels; level++) begin
          for (int req = MntEngine; req <= MntRaw; req++) begin
            fork
              automatic int unsigned bank = level;
              automatic int unsigned requester = req;
              begin
                longint unsigned keys[$];
                foreach (image.rows[key]) begin
                  if (key >> 32 == longint'(bank)) keys.push_back(key);
                end
                while (!lookups_done) begin
                  int unsigned row;
                  row_t        data;
                  if (keys.size() > 0 && $urandom_range(3) != 0) begin
                    row = 32'(keys[$urandom_range(keys.size()-1)]);
                  end else begin
                    row = $urandom_range(NodeRows[bank] - 1);
                  end
                  mnt_access(bank, requester, 1'b0, row, '0, data);
                  if (data != image.read_row(bank, row)) begin
                    $fatal(1, "level %0d requester %0d row %0d: read %h, expected %h", bank,
                           requester, row, data, image.read_row(bank, row));
                  end
                  mnt_reads[bank]++;
                end
              end
            join_none
          end
        end
        wait fork;
      end
    join
    drain();
    for (int level = 0; level < Levels; level++) begin
      $display("level %0d: %0d maintenance reads", level, mnt_reads[level]);
      require(mnt_reads[level] >= lookups / 64, $sformatf("level %0d starved", level));
    end
    require(hits > 0, "no hits");
  endtask

  // Reset in mid-traffic, then a lookup in the first clock after it
  task automatic test_reset_mid();
    image.add_random((Stride == 2) ? 40 : 800, (VrfCount < 4) ? VrfCount : 4, 30,
                     (Stride == 2) ? 2 : 4, (Stride == 2) ? 3 : 6);
    build_and_load();
    for (int round = 0; round < 3; round++) begin
      repeat (100 + $urandom_range(40)) random_lookup(4);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) random_lookup(4);
      @(negedge clk);
      rst_n = 1'b1;
      repeat (200) random_lookup(4);
      drain();
    end
    require(hits > 0, "no hits");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  `GBL_TB_TEST(random)
  `GBL_TB_TEST(default_route)
  `GBL_TB_TEST(tile_boundary)
  `GBL_TB_TEST(stride_multiple)
  `GBL_TB_TEST(boundaries)
  `GBL_TB_TEST(leaf_mix)
  `GBL_TB_TEST(inline_leaves)
  `GBL_TB_TEST(parity)
  `GBL_TB_TEST(bad_vrf)
  `GBL_TB_TEST(mnt_concurrent)
  `GBL_TB_TEST(reset_mid)
`ifdef GBL_TB_ONLY
  `include "tb_only.svh"
`endif

  initial begin
    int unsigned seed;
    int unsigned watchdog;
    seed     = 1;
    watchdog = 2_000_000;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("test %s, seed %0d, Stride %0d, Levels %0d", test_name, seed, Stride, Levels);

    fork
      begin
        repeat (watchdog) @(posedge clk);
        $fatal(1, "watchdog: test still running after %0d clocks", watchdog);
      end
    join_none

    image        = new();
    image.inline_percent = 50;
    void'($value$plusargs("INLINE=%d", image.inline_percent));
    drive_expect = null;
    cycle        = 0;
    lk_valid     = 1'b0;
    lk_vrf       = '0;
    lk_family    = 1'b0;
    lk_dst       = '0;
    for (int level = 0; level < Levels; level++) begin
      for (int req = 0; req < MntReqs; req++) mnt_req[level][req] = '0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    test_go = 1'b1;
    #1;
    if (!test_claimed) $fatal(1, "unknown test %s", test_name);
    wait (test_done);

    require(checked > 0, "no lookup was checked");
    $display("%0d lookups checked: %0d hits (%0d inline), %0d misses, %0d parity, %0d bad VRF",
             checked, hits, inline_hits, misses, perr_results, bad_vrf_results);
    $display("test ended at %0t after %0d clocks", $time, clocks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
