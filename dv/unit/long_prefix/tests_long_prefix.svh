// Tests of the long-prefix unit bench, included in tb_long_prefix

bit set_used[2][HostSets];

function automatic int unsigned fresh_set(int bank);
  int unsigned set;
  for (int tries = 0; tries < 64 * HostSets; tries++) begin
    set = $urandom_range(HostSets - 1);
    if (!set_used[bank][set]) begin
      set_used[bank][set] = 1'b1;
      return set;
    end
  end
  $fatal(1, "no fresh set left in bank %0d", bank);
  return 0;
endfunction

task automatic idle(int unsigned cycles);
  repeat (cycles) @(posedge clk);
endtask

// Sweep one lookup of every /128 the model holds
task automatic execute_sweep_host();
  logic [VrfWidth-1:0] vrf;
  addr_t addr;
  foreach (host_routes[key]) begin
    {vrf, addr} = key;
    sweep.push_back('{1'b1, vrf, 8'd128, addr});
  end
  lookups_on = 1'b1;
  while (sweep.size() != 0) @(posedge clk);
  drain();
endtask

// Put a route straight into a way, as the engine might have placed it
task automatic place(int bank, int way, int unsigned set, logic [VrfWidth-1:0] vrf, addr_t addr);
  gbl_fwd_t fwd;
  fwd = random_fwd();
  raw_write(bank * Ways + way, set, MntDataWidth'(host_word(vrf, addr, fwd)));
  host_routes[{vrf, addr}] = fwd;
  layout_used[bank][set][way] = 1'b1;
  layout[bank][set][way] = {vrf, addr};
  remember('{1'b1, vrf, 8'd128, addr});
  focus.push_back('{1'b1, vrf, 8'd128, addr});
endtask

// Fill a set of one bank with routes that belong there, each with a fresh
// set in the other bank, and fill those sets too down to the given depth
task automatic preload(int bank, int unsigned set, int unsigned depth);
  int          todo_bank [$];
  int unsigned todo_set  [$];
  int unsigned todo_depth[$];
  todo_bank.push_back(bank);
  todo_set.push_back(set);
  todo_depth.push_back(depth);
  while (todo_bank.size() != 0) begin
    int                         side;
    int unsigned                row;
    int unsigned                left;
    int unsigned                other;
    logic        [VrfWidth-1:0] vrf;
    addr_t                      addr;
    side = todo_bank.pop_front();
    row  = todo_set.pop_front();
    left = todo_depth.pop_front();
    for (int way = 0; way < Ways; way++) begin
      other = fresh_set(1 - side);
      vrf   = random_vrf();
      addr  = (side == 0) ? solve_addr(vrf, row, other) : solve_addr(vrf, other, row);
      place(side, way, row, vrf, addr);
      if (left > 1) begin
        todo_bank.push_back(1 - side);
        todo_set.push_back(other);
        todo_depth.push_back(left - 1);
      end
    end
  end
endtask

// ---------------------------------------------------------------------------
// Directed cases
// ---------------------------------------------------------------------------

task automatic test_basic();
  gbl_status_e                got;
  addr_t                      host;
  addr_t                      other;
  logic        [VrfWidth-1:0] vrf;
  scrub_on   = 1'b1;
  lookups_on = 1'b1;
  vrf        = (VrfCount > 1) ? 1 : 0;
  host       = random_addr();

  // Nested lengths around one host
  expect_cmd(OpRouteAdd, vrf, 128, host, random_fwd());
  expect_cmd(OpRouteAdd, vrf, 128, host, random_fwd());
  expect_cmd(OpRouteAdd, vrf, 100, host ^ 128'hFFFF, random_fwd());
  expect_cmd(OpRouteAdd, vrf, 80, host, random_fwd());
  expect_cmd(OpRouteAdd, vrf, 65, host, random_fwd());
  expect_cmd(OpRouteAdd, vrf, 127, host ^ 128'h1, random_fwd());
  if (VrfCount > 1) expect_cmd(OpRouteAdd, 0, 128, host, random_fwd());
  focus.push_back('{1'b1, vrf, 8'd128, host});
  focus.push_back('{1'b1, vrf, 8'd128, host ^ 128'h1});
  focus.push_back('{1'b1, vrf, 8'd128, host ^ 128'h2});
  focus.push_back('{1'b1, vrf, 8'd128, host ^ 128'h8000});
  focus.push_back('{1'b1, vrf, 8'd128, host ^ (128'h1 << 30)});
  focus.push_back('{1'b1, vrf, 8'd128, host ^ (128'h1 << 50)});
  focus.push_back('{1'b1, vrf, 8'd128, host ^ (128'h1 << 63)});
  focus.push_back('{1'b1, 0, 8'd128, host});
  idle(200);

  // Modify, delete and prune, present and absent
  expect_cmd(OpRouteModify, vrf, 128, host, random_fwd());
  expect_cmd(OpRouteModify, vrf, 100, host, random_fwd());
  expect_cmd(OpRouteModify, vrf, 128, host ^ 128'h4, random_fwd());
  expect_cmd(OpRouteDelete, vrf, 128, host ^ 128'h4, '0);
  expect_cmd(OpRouteDelete, vrf, 99, host, '0);
  expect_cmd(OpRoutePrune, vrf, 80, host, '0);
  expect_cmd(OpRoutePrune, vrf, 80, host, '0);
  idle(100);
  // Bits past the length are ignored
  expect_cmd(OpRouteDelete, vrf, 100, host ^ 128'h0F0F, '0);
  expect_cmd(OpRouteAdd, vrf, 100, host, random_fwd());
  idle(100);

  // Range
  if (VrfCount < 2 ** VrfWidth) begin
    command(OpRouteAdd, VrfWidth'(VrfCount), 128, host, random_fwd(), StRange, got);
  end
  command(OpRouteAdd, vrf, 64, host, random_fwd(), StRange, got);
  command(OpRouteAdd, vrf, 129, host, random_fwd(), StRange, got);
  command(OpRouteAdd, vrf, 255, host, random_fwd(), StRange, got);
  command(OpRouteDelete, vrf, 0, host, random_fwd(), StRange, got);
  command(OpRouteAdd, vrf, 100, host, random_fwd(), StRange, got, 1'b0);
  command(OpRouteAdd, vrf, 128, random_addr(), random_fwd(), StRange, got, 1'b1, 46'h1);
  command(OpRouteModify, vrf, 128, host, random_fwd(), StRange, got, 1'b1, 46'h2000_0000_0000);
  idle(50);

  // Ternary full, then space again
  while (ternary_used < TernaryEntries) begin
    other = random_addr();
    expect_cmd(OpRouteAdd, random_vrf(), $urandom_range(127, 65), other, random_fwd());
  end
  other = random_addr();
  expect_cmd(OpRouteAdd, vrf, 90, other, random_fwd());
  expect_cmd(OpRouteAdd, vrf, 128, roomy_host(vrf), random_fwd());
  expect_cmd(OpRouteDelete, vrf, 100, host, '0);
  expect_cmd(OpRouteAdd, vrf, 90, other, random_fwd());
  expect_cmd(OpRouteAdd, vrf, 91, other, random_fwd());
  idle(200);
  focus.delete();
  drain();
  audit(1'b1);
endtask

// ---------------------------------------------------------------------------
// Random commands under full lookup load
// ---------------------------------------------------------------------------

task automatic test_random();
  int unsigned                cmds;
  int unsigned                pick;
  int unsigned                len;
  logic        [VrfWidth-1:0] vrf;
  addr_t                      addr;
  route_ref_t                 known;
  gbl_status_e                got;
  cmds = 300;
  void'($value$plusargs("CMDS=%d", cmds));
  scrub_on   = 1'b1;
  lookups_on = 1'b1;
  for (int unsigned step = 0; step < cmds; step++) begin
    pick = $urandom_range(99);
    vrf  = random_vrf();
    len  = ($urandom_range(99) < 55) ? 128 : $urandom_range(127, 65);
    addr = random_addr();
    if (key_pool.size() != 0 && $urandom_range(99) < 60) begin
      known = key_pool[$urandom_range(key_pool.size()-1)];
      vrf   = known.vrf;
      addr  = known.addr;
      if (pick < 45) begin
        // A new route near a known one
        len = ($urandom_range(99) < 50) ? 128 : $urandom_range(127, 65);
        addr ^= addr_t'($urandom) << $urandom_range(60);
      end else begin
        len = known.len;
      end
    end
    // Small builds keep the host table at most half full, so a /128 always has room
    if (len == 128 && pick < 45 && host_routes.num() >= HostSets * Ways / 2) begin
      len = $urandom_range(127, 65);
    end
    if (len == 128 && pick < 45 && !host_routes.exists({vrf, addr})) begin
      int count;
      count = 0;
      for (int side = 0; side < 2; side++) begin
        for (int way = 0; way < Ways; way++)
        count += layout_used[side][set_of(side, vrf, addr)][way];
      end
      if (count >= 2 * Ways - 1) addr = roomy_host(vrf);
    end
    if (pick < 45) begin
      expect_cmd(OpRouteAdd, vrf, len, addr, random_fwd());
    end else if (pick < 65) begin
      expect_cmd(OpRouteDelete, vrf, len, addr, '0);
    end else if (pick < 85) begin
      expect_cmd(OpRouteModify, vrf, len, addr, random_fwd());
    end else if (pick < 93) begin
      expect_cmd(OpRoutePrune, vrf, len, addr, '0);
    end else begin
      command(OpRouteAdd, vrf, $urandom_range(1) ? 64 : 129, addr, random_fwd(), StRange, got);
    end
    if ($urandom_range(9) == 0) idle($urandom_range(60));
  end
  drain();
  audit(1'b1);
  sweep_host();
endtask

// ---------------------------------------------------------------------------
// Host table to its stated capacity, half the ways
// ---------------------------------------------------------------------------

task automatic test_fill();
  int unsigned                routes;
  logic        [VrfWidth-1:0] vrf;
  addr_t                      addr;
  routes            = HostSets * Ways;
  vrf_spread        = VrfCount;
  cpl_ready_percent = 100;
  lookups_on        = 1'b1;
  miss_percent      = 5;
  for (int unsigned step = 0; step < routes; step++) begin
    do begin
      vrf  = random_vrf();
      addr = random_addr();
    end while (host_routes.exists(
        {vrf, addr}
    ));
    expect_cmd(OpRouteAdd, vrf, 128, addr, random_fwd());
    if (step % 1024 == 1023) $display("cycle %0d: %0d routes added", cycle, step + 1);
  end
  drain();
  audit(1'b0);
  sweep_host();
  $display("filled %0d routes, placement rule exact throughout: %0d", routes, layout_exact);
endtask

// ---------------------------------------------------------------------------
// Forced cuckoo moves with lookups on every resident
// ---------------------------------------------------------------------------

task automatic test_moves();
  int unsigned                rounds;
  int unsigned                depth;
  int unsigned                set0;
  int unsigned                set1;
  logic        [VrfWidth-1:0] vrf;
  addr_t                      addr;
  gbl_status_e                got;
  rounds = 9;
  void'($value$plusargs("ROUNDS=%d", rounds));
  scrub_on = 1'b1;
  for (int unsigned round = 0; round < rounds; round++) begin
    depth = 1 + round % 3;
    lookups_on = 1'b0;
    drain();
    focus.delete();
    set0 = fresh_set(0);
    set1 = fresh_set(1);
    vrf  = random_vrf();
    addr = solve_addr(vrf, set0, set1);
    preload(0, set0, depth);
    preload(1, set1, depth);
    $display("round %0d: %0d moves needed, %0d residents watched", round, depth, focus.size());
    focus.push_back('{1'b1, vrf, 8'd128, addr});
    lookups_on = 1'b1;
    idle(50);
    command(OpRouteAdd, vrf, 128, addr, random_fwd(), StOk, got);
    idle(100);
  end
  focus.delete();
  drain();
  audit(1'b0);
  sweep_host();
endtask

// Where a /128 sits in its own two sets, read through the raw requester;
// bank -1 when it is in neither
task automatic host_place(logic [VrfWidth-1:0] vrf, addr_t addr, output int bank, output int way);
  logic          [MntDataWidth-1:0] word;
  gbl_host_way_t                    entry;
  bank = -1;
  way  = -1;
  for (int side = 0; side < 2; side++) begin
    for (int idx = 0; idx < Ways; idx++) begin
      raw_read(side * Ways + idx, set_of(side, vrf, addr), word);
      entry = gbl_host_way_t'(word[HostWordWidth-2:0]);
      if (entry.valid && entry.vrf == vrf && entry.addr == addr) begin
        bank = side;
        way  = idx;
      end
    end
  end
endtask

// Both sets full, and exactly one of the eight residents can move: its other
// set has one free way. Every other resident leads into two sets F and G that
// hold only routes of F and G, so a walk that enters them never finds room.
task automatic test_one_move();
  int unsigned                rounds;
  int unsigned                set_a;
  int unsigned                set_b;
  int unsigned                set_c;
  int unsigned                set_f;
  int unsigned                set_g;
  int                         mover_way;
  int                         free_way;
  int                         bank;
  int                         way;
  logic        [VrfWidth-1:0] vrf;
  logic        [VrfWidth-1:0] mover_vrf;
  addr_t                      addr;
  addr_t                      mover;
  gbl_status_e                got;
  rounds = 6;
  void'($value$plusargs("ROUNDS=%d", rounds));
  scrub_on = 1'b1;
  for (int unsigned round = 0; round < rounds; round++) begin
    lookups_on = 1'b0;
    drain();
    focus.delete();
    set_a     = fresh_set(0);
    set_f     = fresh_set(0);
    set_b     = fresh_set(1);
    set_c     = fresh_set(1);
    set_g     = fresh_set(1);
    mover_way = $urandom_range(Ways - 1);
    free_way  = $urandom_range(Ways - 1);

    for (int idx = 0; idx < Ways; idx++) begin
      vrf = random_vrf();
      place(0, idx, set_f, vrf, solve_addr(vrf, set_f, set_g));
      vrf = random_vrf();
      place(1, idx, set_g, vrf, solve_addr(vrf, set_f, set_g));
      vrf = random_vrf();
      place(1, idx, set_b, vrf, solve_addr(vrf, set_f, set_b));
      if (idx == mover_way) begin
        mover_vrf = random_vrf();
        mover     = solve_addr(mover_vrf, set_a, set_c);
        place(0, idx, set_a, mover_vrf, mover);
      end else begin
        vrf = random_vrf();
        place(0, idx, set_a, vrf, solve_addr(vrf, set_a, set_g));
      end
      if (idx != free_way) begin
        vrf = random_vrf();
        place(1, idx, set_c, vrf, solve_addr(vrf, set_f, set_c));
      end
    end

    vrf  = random_vrf();
    addr = solve_addr(vrf, set_a, set_b);
    $display("round %0d: mover in way %0d, room in way %0d of its other set", round, mover_way,
             free_way);
    focus.push_back('{1'b1, vrf, 8'd128, addr});
    lookups_on = 1'b1;
    idle(50);
    command(OpRouteAdd, vrf, 128, addr, random_fwd(), StOk, got);
    idle(100);

    // The mover goes to its free way and the new route takes the mover's way
    host_place(vrf, addr, bank, way);
    if (bank != 0 || way != mover_way) begin
      $error("round %0d: new route at bank %0d way %0d, want bank 0 way %0d", round, bank, way,
             mover_way);
      errors++;
    end
    host_place(mover_vrf, mover, bank, way);
    if (bank != 1 || way != free_way) begin
      $error("round %0d: mover at bank %0d way %0d, want bank 1 way %0d", round, bank, way,
             free_way);
      errors++;
    end
  end
  focus.delete();
  drain();
  audit(1'b0);
  sweep_host();
endtask

// Random /128 adds far past the stated capacity; walks run often and an add
// may fail once the ternary table is full too
task automatic test_high_load();
  int unsigned                routes;
  int unsigned                no_space;
  logic        [VrfWidth-1:0] vrf;
  addr_t                      addr;
  gbl_status_e                got;
  routes            = (2 * HostSets * Ways * 85) / 100;
  no_space          = 0;
  vrf_spread        = VrfCount;
  cpl_ready_percent = 100;
  lookups_on        = 1'b1;
  miss_percent      = 5;
  for (int unsigned step = 0; step < routes; step++) begin
    do begin
      vrf  = random_vrf();
      addr = random_addr();
    end while (host_routes.exists(
        {vrf, addr}
    ));
    command(OpRouteAdd, vrf, 128, addr, random_fwd(), StOk, got, 1'b1, '0, '0, 1'b0, 1'b1);
    if (got == StNoSpace) no_space++;
    else if (got != StOk) begin
      $error("add at load %0d: status %s", step, got.name());
      errors++;
    end
  end
  drain();
  audit(1'b0);
  sweep_host();
  $display("%0d adds, %0d without space", routes, no_space);
endtask

// ---------------------------------------------------------------------------
// Overflow of one set pair into the ternary table
// ---------------------------------------------------------------------------

task automatic test_overflow();
  int unsigned                set0;
  int unsigned                set1;
  logic        [VrfWidth-1:0] vrfs  [$];
  addr_t                      addrs [$];
  gbl_status_e                got;
  int unsigned                total;
  addr_t                      spare;
  scrub_on = 1'b1;
  set0     = $urandom_range(HostSets - 1);
  set1     = $urandom_range(HostSets - 1);
  total    = 2 * Ways + TernaryEntries + 1;
  for (int idx = 0; idx < total; idx++) begin
    vrfs.push_back(random_vrf());
    addrs.push_back(solve_addr(vrfs[idx], set0, set1));
    focus.push_back('{1'b1, vrfs[idx], 8'd128, addrs[idx]});
  end
  lookups_on = 1'b1;
  for (int idx = 0; idx < total - 1; idx++) begin
    command(OpRouteAdd, vrfs[idx], 128, addrs[idx], random_fwd(), StOk, got, 1'b1, '0, '0,
            idx >= 2 * Ways);
  end
  idle(100);
  command(OpRouteAdd, vrfs[total-1], 128, addrs[total-1], random_fwd(), StNoSpace, got);
  spare = random_addr();
  command(OpRouteAdd, vrfs[0], 100, spare, random_fwd(), StNoSpace, got);
  idle(100);

  // A host way frees up and takes the next /128
  expect_cmd(OpRouteDelete, vrfs[3], 128, addrs[3], '0);
  command(OpRouteAdd, vrfs[total-1], 128, addrs[total-1], random_fwd(), StOk, got);

  // A ternary entry frees up and takes a long prefix
  expect_cmd(OpRouteDelete, vrfs[2*Ways], 128, addrs[2*Ways], '0);
  command(OpRouteAdd, vrfs[0], 100, spare, random_fwd(), StOk, got);
  expect_cmd(OpRouteModify, vrfs[2*Ways+1], 128, addrs[2*Ways+1], random_fwd());
  idle(200);
  focus.delete();
  drain();
  audit(1'b1);
endtask

// ---------------------------------------------------------------------------
// Parity errors through the raw requester
// ---------------------------------------------------------------------------

task automatic test_parity();
  gbl_status_e                    got;
  logic        [    VrfWidth-1:0] vrf;
  addr_t                          host;
  addr_t                          near;
  addr_t                          other;
  addr_t                          prefix;
  int                             bank;
  int                             way;
  int unsigned                    set;
  gbl_perr_t                      want;
  logic        [MntDataWidth-1:0] word;
  scrub_on   = 1'b0;
  lookups_on = 1'b1;
  vrf        = random_vrf();
  host       = random_addr();
  prefix     = random_addr();
  other      = random_addr();
  expect_cmd(OpRouteAdd, vrf, 128, host, random_fwd());
  expect_cmd(OpRouteAdd, vrf, 100, prefix, random_fwd());
  expect_cmd(OpRouteAdd, vrf, 128, other, random_fwd());
  focus.push_back('{1'b1, vrf, 8'd128, host});
  focus.push_back('{1'b1, vrf, 8'd128, prefix});
  focus.push_back('{1'b1, vrf, 8'd128, other});
  idle(100);

  // Bad host way: the route's own word
  bank = -1;
  for (int side = 0; side < 2; side++) begin
    for (int idx = 0; idx < Ways; idx++) begin
      if (bank < 0 && layout_used[side][set_of(
              side, vrf, host
          )][idx] && layout[side][set_of(
              side, vrf, host
          )][idx] == {vrf, host}) begin
        bank = side;
        way  = idx;
      end
    end
  end
  set = set_of(bank, vrf, host);
  lookups_on = 1'b0;
  drain();
  raw_read(bank * Ways + way, set, word);
  word[HostWordWidth-1] ^= 1'b1;
  raw_write(bank * Ways + way, set, word);
  bad_way[way_key(bank, set, way)] = 1'b1;
  lookups_on                       = 1'b1;
  want.valid                       = 1'b1;
  want.table_id                    = TblHost0 + TableIdWidth'(bank * Ways + way);
  want.addr                        = MntAddrWidth'(set);
  idle(200);
  command(OpRouteModify, vrf, 128, host, random_fwd(), StParity, got, 1'b1, '0, want);
  command(OpRouteDelete, vrf, 128, host, '0, StParity, got, 1'b1, '0, want);
  command(OpRouteAdd, vrf, 128, host, random_fwd(), StParity, got, 1'b1, '0, want);
  near = (bank == 0) ? solve_addr(vrf, set, $urandom_range(HostSets - 1)) :
      solve_addr(vrf, $urandom_range(HostSets - 1), set);
  command(OpRouteAdd, vrf, 128, near, random_fwd(), StParity, got, 1'b1, '0, want);
  // A long prefix does not read the host table
  expect_cmd(OpRouteAdd, vrf, 70, random_addr(), random_fwd());
  lookups_on = 1'b0;
  drain();
  command(OpRoutePrune, vrf, 128, host, '0, StOk, got);
  bad_way.delete(way_key(bank, set, way));
  lookups_on = 1'b1;
  idle(200);
  expect_cmd(OpRouteAdd, vrf, 128, host, random_fwd());
  idle(100);

  // Bad ternary entry: every IPv6 lookup and every command sees it
  lookups_on = 1'b0;
  drain();
  raw_read(TernarySlot, 0, word);
  word[TernaryWordWidth-1] ^= 1'b1;
  raw_write(TernarySlot, 0, word);
  bad_entry[0]  = 1'b1;
  lookups_on    = 1'b1;
  want.valid    = 1'b1;
  want.table_id = TblTernary;
  want.addr     = '0;
  idle(200);
  command(OpRouteAdd, vrf, 128, random_addr(), random_fwd(), StParity, got, 1'b1, '0, want);
  command(OpRouteModify, vrf, 128, other, random_fwd(), StParity, got, 1'b1, '0, want);
  command(OpRouteDelete, vrf, 100, prefix, '0, StParity, got, 1'b1, '0, want);
  lookups_on = 1'b0;
  drain();
  command(OpRoutePrune, vrf, 100, prefix, '0, StOk, got);
  bad_entry.delete(0);
  lookups_on = 1'b1;
  idle(200);

  // Bad empty way in a set an add must read
  lookups_on = 1'b0;
  drain();
  way = Ways - 1;
  do set = $urandom_range(HostSets - 1); while (layout_used[1][set][way]);
  raw_write(Ways + way, set, MntDataWidth'(1) << (HostWordWidth - 1));
  bad_way[way_key(1, set, way)] = 1'b1;
  want.valid                    = 1'b1;
  want.table_id                 = TblHost0 + TableIdWidth'(Ways + way);
  want.addr                     = MntAddrWidth'(set);
  near                          = solve_addr(vrf, $urandom_range(HostSets - 1), set);
  focus.push_back('{1'b1, vrf, 8'd128, near});
  lookups_on = 1'b1;
  idle(100);
  command(OpRouteAdd, vrf, 128, near, random_fwd(), StParity, got, 1'b1, '0, want);
  command(OpRoutePrune, vrf, 128, near, '0, StNotFound, got);
  lookups_on = 1'b0;
  drain();
  raw_write(Ways + way, set, '0);
  bad_way.delete(way_key(1, set, way));
  lookups_on = 1'b1;
  expect_cmd(OpRouteAdd, vrf, 128, near, random_fwd());
  idle(200);
  focus.delete();
  drain();
  audit(1'b1);
endtask

// ---------------------------------------------------------------------------
// Reset in mid-traffic
// ---------------------------------------------------------------------------

task automatic test_reset();
  gbl_status_e got;
  scrub_on   = 1'b1;
  lookups_on = 1'b1;
  for (int round = 0; round < 3; round++) begin
    fork
      begin
        fork
          begin
            for (int step = 0; step < 40; step++) begin
              expect_cmd(OpRouteAdd, random_vrf(), ($urandom_range(1) == 0) ? 128 : $urandom_range(
                         127, 65), random_addr(), random_fwd());
            end
          end
          begin
            idle($urandom_range(2000, 200));
          end
        join_any
        disable fork;
      end
    join
    // Reset with the engine and the lookups in any state. We let a background
    // read still in flight finish first, because the reset would clear its
    // data and stop the run.
    scrub_on   = 1'b0;
    lookups_on = 1'b0;
    wait (!scrub_busy);
    @(negedge clk);
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cpl_ready = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      for (int req = 0; req < MntReqs; req++) mnt_req[slot][req] = '0;
    end
    repeat (3) begin
      @(negedge clk);
      if (lp_valid !== 1'b0 || cpl_valid !== 1'b0 || cmd_ready !== 1'b0 ||
            lk_perr.valid !== 1'b0 || eng_perr.valid !== 1'b0 || mnt_gnt != '0) begin
        $error("outputs active in reset");
        errors++;
      end
    end
    rst_n = 1'b1;
    #1;
    if (cmd_ready !== 1'b0) begin
      $error("command ready in the clock in which reset ends");
      errors++;
    end
    reset_model();
    init_tables();
    scrub_on   = 1'b1;
    lookups_on = 1'b1;
    for (int step = 0; step < 30; step++) begin
      expect_cmd(OpRouteAdd, random_vrf(), ($urandom_range(1) == 0) ? 128 : $urandom_range(127, 65),
                 random_addr(), random_fwd());
    end
    idle(100);
    drain();
    audit(1'b1);
  end
  got = StOk;
endtask

`GBL_TB_TEST(basic)
`GBL_TB_TEST(random)
`GBL_TB_TEST(fill)
`GBL_TB_TEST(moves)
`GBL_TB_TEST(one_move)
`GBL_TB_TEST(high_load)
`GBL_TB_TEST(overflow)
`GBL_TB_TEST(parity)
`GBL_TB_TEST(reset)
