// Unit testbench for gbl_long_prefix, tests selected by +TEST=<name>
module tb_long_prefix;
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

  localparam int unsigned Latency = ClkWalkOut - ClkWalkIn;
  localparam int unsigned Slots = HostTables + 1;
  localparam int unsigned TernarySlot = HostTables;
  localparam int unsigned Ways = HostTables / 2;
  localparam int unsigned SetWidth = (HostSets > 1) ? $clog2(HostSets) : 1;
  localparam int unsigned HostWordWidth = $bits(gbl_host_way_t) + 1;
  localparam int unsigned TernaryWordWidth = $bits(gbl_ternary_t) + 1;
  localparam int unsigned RetireDelay = 54;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned KeyPoolMax = 4096;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [VrfWidth+AddrWidth-1:0] host_key_t;
  typedef logic [VrfWidth+LenWidth+AddrWidth-1:0] long_key_t;

  typedef struct {
    bit                  v6;
    logic [VrfWidth-1:0] vrf;
    logic [LenWidth-1:0] len;
    addr_t               addr;
  } route_ref_t;

  typedef struct {
    longint unsigned     due;
    gbl_lp_res_t         old_res;
    gbl_lp_res_t         new_res;
    bit                  either;
    bit                  v6;
    logic [VrfWidth-1:0] vrf;
    addr_t               addr;
  } lookup_t;

  typedef struct {
    bit                  valid;
    bit                  present;
    logic [VrfWidth-1:0] vrf;
    logic [LenWidth-1:0] len;
    addr_t               addr;
    gbl_fwd_t            fwd;
  } delta_t;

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

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                            clk;
  logic                                            rst_n;
  logic                                            lk_valid;
  logic         [       VrfWidth-1:0]              lk_vrf;
  logic                                            lk_family;
  addr_t                                           lk_dst;
  logic                                            lp_valid;
  gbl_lp_res_t                                     lp_res;
  logic                                            cmd_valid;
  logic                                            cmd_ready;
  gbl_eng_cmd_t                                    cmd;
  logic                                            cpl_valid;
  logic                                            cpl_ready;
  gbl_eng_cpl_t                                    cpl;
  logic         [DrainCountWidth-1:0]              admit_count;
  logic         [DrainCountWidth-1:0]              retire_count;
  gbl_mnt_req_t                                    mnt_req        [Slots][MntReqs];
  gbl_mnt_req_t [       HostTables:0][MntReqs-1:0] mnt_req_packed;
  logic         [       HostTables:0][MntReqs-1:0] mnt_gnt;
  gbl_mnt_rsp_t [       HostTables:0][MntReqs-1:0] mnt_rsp;
  gbl_perr_t                                       lk_perr;
  gbl_perr_t                                       eng_perr;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int req = 0; req < MntReqs; req++) begin
        mnt_req_packed[slot][req] = mnt_req[slot][req];
      end
    end
  end

  // The requesters read the responses from an unpacked copy, because picking
  // one out of the packed array copies the whole array in the simulator's code
  gbl_mnt_rsp_t mnt_rsp_copy[Slots][MntReqs];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int req = 0; req < MntReqs; req++) begin
        mnt_rsp_copy[slot][req] = mnt_rsp[slot][req];
      end
    end
  end

  gbl_long_prefix u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lk_valid_i    (lk_valid),
      .lk_vrf_i      (lk_vrf),
      .lk_family_i   (lk_family),
      .lk_dst_i      (lk_dst),
      .lp_valid_o    (lp_valid),
      .lp_res_o      (lp_res),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .cpl_valid_o   (cpl_valid),
      .cpl_ready_i   (cpl_ready),
      .cpl_o         (cpl),
      .admit_count_i (admit_count),
      .retire_count_i(retire_count),
      .mnt_req_i     (mnt_req_packed),
      .mnt_gnt_o     (mnt_gnt),
      .mnt_rsp_o     (mnt_rsp),
      .lk_perr_o     (lk_perr),
      .eng_perr_o    (eng_perr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Hash, written from the definition (zlib CRC-32 of VRF and address)
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] tb_crc32(logic [VrfWidth-1:0] vrf, addr_t addr);
    /* verilator no_inline_task */
    logic [31:0] crc;
    logic [ 7:0] data  [18];
    logic [15:0] vrf16;
    vrf16   = 16'(vrf);
    data[0] = vrf16[15:8];
    data[1] = vrf16[7:0];
    for (int idx = 0; idx < 16; idx++) data[2+idx] = addr[127-8*idx-:8];
    crc = 32'hFFFF_FFFF;
    for (int idx = 0; idx < 18; idx++) begin
      crc ^= 32'(data[idx]);
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic int unsigned set_of(int bank, logic [VrfWidth-1:0] vrf, addr_t addr);
    /* verilator no_inline_task */
    logic [31:0] hash;
    hash = tb_crc32(vrf, addr);
    return (bank == 0) ? (hash % HostSets) : ((hash >> 16) % HostSets);
  endfunction

  // Bank 1 set above bank 0 set, as one value the solver can target
  function automatic logic [31:0] set_pair(logic [VrfWidth-1:0] vrf, addr_t addr);
    /* verilator no_inline_task */
    return (set_of(1, vrf, addr) << 16) | set_of(0, vrf, addr);
  endfunction

  // The CRC is affine in the address, so an address with any wanted pair of
  // sets is a random address corrected by a solved combination of bit flips.
  function automatic addr_t solve_addr(logic [VrfWidth-1:0] vrf, int unsigned set0,
                                       int unsigned set1);
    /* verilator no_inline_task */
    logic  [31:0] pivot_vec [32];
    addr_t        pivot_mask[32];
    bit           pivot_ok  [32];
    addr_t        base;
    logic  [31:0] zero_pair;
    logic  [31:0] vec;
    addr_t        mask;
    for (int bit_idx = 0; bit_idx < 32; bit_idx++) pivot_ok[bit_idx] = 1'b0;
    base      = {$urandom, $urandom, $urandom, $urandom};
    zero_pair = set_pair(vrf, '0);
    for (int addr_bit = 0; addr_bit < AddrWidth; addr_bit++) begin
      vec  = set_pair(vrf, addr_t'(1) << addr_bit) ^ zero_pair;
      mask = addr_t'(1) << addr_bit;
      for (int bit_idx = 31; bit_idx >= 0; bit_idx--) begin
        if (vec[bit_idx]) begin
          if (pivot_ok[bit_idx]) begin
            vec ^= pivot_vec[bit_idx];
            mask ^= pivot_mask[bit_idx];
          end else begin
            pivot_ok[bit_idx]   = 1'b1;
            pivot_vec[bit_idx]  = vec;
            pivot_mask[bit_idx] = mask;
            break;
          end
        end
      end
    end
    vec  = ((set1 << 16) | set0) ^ set_pair(vrf, base);
    mask = '0;
    for (int bit_idx = 31; bit_idx >= 0; bit_idx--) begin
      if (vec[bit_idx]) begin
        if (!pivot_ok[bit_idx]) $fatal(1, "set pair %0d/%0d cannot be solved", set0, set1);
        vec ^= pivot_vec[bit_idx];
        mask ^= pivot_mask[bit_idx];
      end
    end
    base ^= mask;
    if (set_of(0, vrf, base) != set0 || set_of(1, vrf, base) != set1) begin
      $fatal(1, "solver gave sets %0d/%0d, wanted %0d/%0d", set_of(0, vrf, base), set_of(
             1, vrf, base), set0, set1);
    end
    return base;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  gbl_fwd_t        host_routes      [host_key_t];
  gbl_fwd_t        long_routes      [long_key_t];
  bit              bad_way          [logic          [31:0]];
  bit              bad_entry        [int unsigned];
  delta_t          delta;
  bit              cmd_busy;
  longint unsigned cmd_idle_since;
  // Host layout as the specified placement rule gives it, while no walk ran
  host_key_t       layout           [         2]            [HostSets][Ways];
  bit              layout_used      [         2]            [HostSets][Ways];
  bit              layout_exact;
  int              ternary_slot_host[host_key_t];
  int unsigned     ternary_used;
  route_ref_t      key_pool         [         $];
  route_ref_t      focus            [         $];
  route_ref_t      sweep            [         $];
  int unsigned     errors;

  function automatic logic [31:0] way_key(int bank, int unsigned set, int way);
    /* verilator no_inline_task */
    return (bank << 24) | (set << 4) | way;
  endfunction

  function automatic addr_t prefix_mask(int unsigned len);
    /* verilator no_inline_task */
    addr_t mask;
    for (int pos = 0; pos < AddrWidth; pos++) mask[AddrWidth-1-pos] = pos < len;
    return mask;
  endfunction

  function automatic bit lookup_perr(logic [VrfWidth-1:0] vrf, addr_t addr, output gbl_perr_t rep);
    int unsigned sets[2];
    rep     = '0;
    sets[0] = set_of(0, vrf, addr);
    sets[1] = set_of(1, vrf, addr);
    for (int bank = 0; bank < 2; bank++) begin
      for (int way = 0; way < Ways; way++) begin
        if (!rep.valid && bad_way.exists(way_key(bank, sets[bank], way))) begin
          rep.valid    = 1'b1;
          rep.table_id = TblHost0 + TableIdWidth'(bank * Ways + way);
          rep.addr     = MntAddrWidth'(sets[bank]);
        end
      end
    end
    for (int idx = 0; idx < TernaryEntries; idx++) begin
      if (!rep.valid && bad_entry.exists(idx)) begin
        rep.valid    = 1'b1;
        rep.table_id = TblTernary;
        rep.addr     = MntAddrWidth'(idx);
      end
    end
    return rep.valid;
  endfunction

  function automatic gbl_lp_res_t model_lookup(bit v6, logic [VrfWidth-1:0] vrf, addr_t addr,
                                               bit with_delta);
    gbl_lp_res_t                res;
    gbl_perr_t                  rep;
    host_key_t                  hkey;
    logic        [VrfWidth-1:0] route_vrf;
    logic        [LenWidth-1:0] route_len;
    addr_t                      route_addr;
    bit                         use_delta;
    res = '0;
    if (!v6) return res;
    res.perr  = lookup_perr(vrf, addr, rep);
    use_delta = with_delta && delta.valid;
    hkey      = {vrf, addr};
    if (use_delta && delta.len == 128 && {delta.vrf, delta.addr} == hkey) begin
      res.host_hit = delta.present;
      res.host_fwd = delta.present ? delta.fwd : '0;
    end else if (host_routes.exists(hkey)) begin
      res.host_hit = 1'b1;
      res.host_fwd = host_routes[hkey];
    end
    foreach (long_routes[key]) begin
      {route_vrf, route_len, route_addr} = key;
      if (use_delta && delta.len != 128 && key == {delta.vrf, delta.len, delta.addr}) continue;
      if (route_vrf == vrf && ((addr ^ route_addr) & prefix_mask(
              route_len
          )) == '0 && route_len > res.ternary_len) begin
        res.ternary_hit = 1'b1;
        res.ternary_len = route_len;
        res.ternary_fwd = long_routes[key];
      end
    end
    if (use_delta && delta.len != 128 && delta.present && delta.vrf == vrf &&
        ((addr ^ delta.addr) & prefix_mask(
            delta.len
        )) == '0 && delta.len > res.ternary_len) begin
      res.ternary_hit = 1'b1;
      res.ternary_len = delta.len;
      res.ternary_fwd = delta.fwd;
    end
    return res;
  endfunction

  function automatic bit res_match(gbl_lp_res_t got, gbl_lp_res_t want);
    /* verilator no_inline_task */
    if (got.perr != want.perr) return 1'b0;
    if (want.perr) return 1'b1;
    if (got.host_hit != want.host_hit || got.ternary_hit != want.ternary_hit) return 1'b0;
    if (want.host_hit && got.host_fwd != want.host_fwd) return 1'b0;
    if (want.ternary_hit && (got.ternary_len != want.ternary_len ||
                             got.ternary_fwd != want.ternary_fwd))
      return 1'b0;
    return 1'b1;
  endfunction

  function automatic void remember(route_ref_t route);
    if (key_pool.size() < KeyPoolMax) key_pool.push_back(route);
    else key_pool[$urandom_range(KeyPoolMax-1)] = route;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup driver and result monitor
  // ---------------------------------------------------------------------------

  longint unsigned                       cycle;
  bit                                    lookups_on;
  int unsigned                           lookup_percent;
  int unsigned                           v4_percent;
  int unsigned                           miss_percent;
  int unsigned                           vrf_spread;
  lookup_t                               pending         [          $];
  gbl_perr_t                             perr_pending    [          $];
  gbl_perr_t                             eng_perr_seen   [          $];
  longint unsigned                       results_checked;
  logic            [DrainCountWidth-1:0] admit_hist      [RetireDelay];

  function automatic route_ref_t pick_key();
    route_ref_t key;
    route_ref_t pool_entry;
    key.v6  = $urandom_range(99) >= v4_percent;
    key.len = 128;
    if (sweep.size() != 0) begin
      key    = sweep.pop_front();
      key.v6 = 1'b1;
      return key;
    end
    if (focus.size() != 0 && $urandom_range(99) < 90) begin
      key    = focus[$urandom_range(focus.size()-1)];
      key.v6 = 1'b1;
      return key;
    end
    if (key_pool.size() != 0 && $urandom_range(99) >= miss_percent) begin
      pool_entry = key_pool[$urandom_range(key_pool.size() - 1)];
      key.vrf    = pool_entry.vrf;
      key.addr   = pool_entry.addr;
      if (pool_entry.len != 128) begin
        key.addr = (pool_entry.addr & prefix_mask(pool_entry.len)) |
            ({$urandom, $urandom, $urandom, $urandom} & ~prefix_mask(pool_entry.len));
        // Sometimes one bit inside the prefix is wrong
        if ($urandom_range(9) == 0) key.addr[127-$urandom_range(pool_entry.len-1)] ^= 1'b1;
      end
    end else begin
      key.vrf  = VrfWidth'($urandom_range(vrf_spread - 1));
      key.addr = {$urandom, $urandom, $urandom, $urandom};
    end
    return key;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      perr_pending.delete();
      eng_perr_seen.delete();
      lk_valid     <= 1'b0;
      admit_count  <= '0;
      retire_count <= '0;
      for (int idx = 0; idx < RetireDelay; idx++) admit_hist[idx] = '0;
    end else begin
      lookup_t    entry;
      route_ref_t key;
      gbl_perr_t  rep;
      cycle++;

      // Admission and retirement counts
      if (lk_valid) admit_count <= admit_count + 1'b1;
      retire_count <= admit_hist[RetireDelay-1];
      for (int idx = RetireDelay - 1; idx > 0; idx--) admit_hist[idx] = admit_hist[idx-1];
      admit_hist[0] = admit_count;

      // Results, exactly Latency clocks after the key
      if (pending.size() != 0 && pending[0].due == cycle) begin
        entry = pending.pop_front();
        if (lp_valid !== 1'b1) begin
          $error("cycle %0d: no result for the key of cycle %0d", cycle, entry.due - Latency);
          errors++;
        end else if (!res_match(
                lp_res, entry.old_res
            ) && !(entry.either && res_match(
                lp_res, entry.new_res
            ))) begin
          $error("cycle %0d: vrf %0d addr %h v6 %0d: got %p, want %p%s", cycle, entry.vrf,
                 entry.addr, entry.v6, lp_res, entry.old_res, entry.either ? $sformatf
                 (" or %p", entry.new_res) : "");
          errors++;
        end
        results_checked++;
      end else if (lp_valid === 1'b1) begin
        $error("cycle %0d: result without a key", cycle);
        errors++;
      end

      // Lookup parity reports, in key order
      if (lk_perr.valid === 1'b1) begin
        if (perr_pending.size() == 0) begin
          $error("cycle %0d: unexpected lookup parity report %p", cycle, lk_perr);
          errors++;
        end else begin
          rep = perr_pending.pop_front();
          if (lk_perr.table_id != rep.table_id || lk_perr.addr != rep.addr) begin
            $error("cycle %0d: parity report %p, want %p", cycle, lk_perr, rep);
            errors++;
          end
        end
      end
      if (eng_perr.valid === 1'b1) eng_perr_seen.push_back(eng_perr);

      // Next key
      if (lookups_on && (cycle % 16 != 15) && $urandom_range(99) < lookup_percent) begin
        key           = pick_key();
        entry.due     = cycle + Latency + 1;
        entry.v6      = key.v6;
        entry.vrf     = key.vrf;
        entry.addr    = key.addr;
        entry.old_res = model_lookup(key.v6, key.vrf, key.addr, 1'b0);
        entry.new_res = model_lookup(key.v6, key.vrf, key.addr, 1'b1);
        entry.either  = cmd_busy || (cycle < cmd_idle_since + 3);
        if (entry.either && entry.old_res.perr != entry.new_res.perr) begin
          $fatal(1, "parity state changes under a command");
        end
        if (key.v6 && lookup_perr(key.vrf, key.addr, rep)) perr_pending.push_back(rep);
        pending.push_back(entry);
        lk_valid  <= 1'b1;
        lk_vrf    <= key.vrf;
        lk_family <= key.v6 ? FamilyV6 : FamilyV4;
        lk_dst    <= key.addr;
      end else begin
        lk_valid <= 1'b0;
        lk_vrf   <= VrfWidth'($urandom);
        lk_dst   <= {$urandom, $urandom, $urandom, $urandom};
      end
    end
  end

  task automatic drain();
    bit saved;
    saved      = lookups_on;
    lookups_on = 1'b0;
    repeat (Latency + 8) @(posedge clk);
    if (pending.size() != 0) $fatal(1, "%0d lookups never came out", pending.size());
    if (perr_pending.size() != 0) begin
      $error("%0d lookup parity reports missing, first %p", perr_pending.size(), perr_pending[0]);
      errors++;
      perr_pending.delete();
    end
    lookups_on = saved;
  endtask

  // ---------------------------------------------------------------------------
  // Maintenance requesters
  // ---------------------------------------------------------------------------

  task automatic mnt_access(int unsigned slot, int unsigned req, bit we, int unsigned row,
                            logic [MntDataWidth-1:0] wdata, output logic [MntDataWidth-1:0] rdata);
    gbl_mnt_req_t request;
    request.valid = 1'b1;
    request.we    = we;
    request.addr  = MntAddrWidth'(row);
    request.wdata = wdata;
    mnt_req[slot][req] <= request;
    do @(posedge clk); while (mnt_gnt[slot][req] !== 1'b1);
    mnt_req[slot][req] <= '0;
    rdata = '0;
    if (!we) begin
      // Host table ways register their responses, a clock after the ternary table
      repeat (((slot == TernarySlot) ? ReadLatency :
               gbl_response_latency(TblHost0 + TableIdWidth'(slot))) - 1) @(posedge clk);
      @(negedge clk);
      if (mnt_rsp_copy[slot][req].rvalid !== 1'b1)
        $fatal(1, "slot %0d requester %0d: no read data", slot, req);
      rdata = mnt_rsp_copy[slot][req].rdata;
      @(posedge clk);
    end
  endtask

  // The forks sit in their own process, so wait fork sees only them
  task automatic execute_init_tables();
    fork
      begin
        init_all_slots();
      end
    join
  endtask

  task automatic init_all_slots();
    for (int slot = 0; slot < Slots; slot++) begin
      fork
        automatic int unsigned table_slot = slot;
        begin
          logic [MntDataWidth-1:0] unused;
          int unsigned rows;
          rows = (table_slot == TernarySlot) ? TernaryEntries : HostSets;
          for (int unsigned row = 0; row < rows; row++) begin
            mnt_access(table_slot, MntInit, 1'b1, row, '0, unused);
          end
        end
      join_none
    end
    wait fork;
  endtask

  // Raw reads and writes go through one process, like the commands. The
  // hand-over waits on counters only and adds no clock to an access.
  typedef struct {
    int unsigned             slot;
    bit                      we;
    int unsigned             row;
    logic [MntDataWidth-1:0] data;
  } raw_job_t;

  raw_job_t                           raw_jobs         [$];
  longint unsigned                    raw_tickets = 0;
  longint unsigned                    raw_finished = 0;
  logic            [MntDataWidth-1:0] raw_data;

  task automatic raw_access(int unsigned slot, bit we, int unsigned row,
                            logic [MntDataWidth-1:0] wdata, output logic [MntDataWidth-1:0] rdata);
    longint unsigned ticket;
    ticket = raw_tickets;
    raw_jobs.push_back('{slot, we, row, wdata});
    raw_tickets++;
    wait (raw_finished > ticket);
    rdata = raw_data;
  endtask

  initial begin
    raw_job_t job;
    forever begin
      wait (raw_finished < raw_tickets);
      job = raw_jobs.pop_front();
      mnt_access(job.slot, MntRaw, job.we, job.row, job.data, raw_data);
      raw_finished++;
    end
  end

  task automatic raw_write(int unsigned slot, int unsigned row, logic [MntDataWidth-1:0] data);
    logic [MntDataWidth-1:0] unused;
    raw_access(slot, 1'b1, row, data, unused);
  endtask

  task automatic raw_read(int unsigned slot, int unsigned row,
                          output logic [MntDataWidth-1:0] data);
    raw_access(slot, 1'b0, row, '0, data);
  endtask

  bit scrub_on;
  bit scrub_busy = 1'b0;

  // Background reads from the scrubber's requester, for port contention
  initial begin
    logic [MntDataWidth-1:0] unused;
    forever begin
      @(posedge clk);
      if (scrub_on && rst_n && $urandom_range(15) == 0) begin
        int unsigned slot;
        slot = $urandom_range(Slots - 1);
        scrub_busy = 1'b1;
        mnt_access(slot, MntScrub, 1'b0, $urandom_range(
                   ((slot == TernarySlot) ? TernaryEntries : HostSets) - 1), '0, unused);
        scrub_busy = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  int unsigned cpl_ready_percent;

  function automatic logic [HostWordWidth-1:0] host_word(logic [VrfWidth-1:0] vrf, addr_t addr,
                                                         gbl_fwd_t fwd);
    /* verilator no_inline_task */
    gbl_host_way_t way;
    way.valid = 1'b1;
    way.vrf   = vrf;
    way.addr  = addr;
    way.fwd   = fwd;
    return {^way, way};
  endfunction

  function automatic gbl_fwd_t random_fwd();
    /* verilator no_inline_task */
    return gbl_fwd_t'($urandom);
  endfunction

  // Model effect of a command that completed with status ok
  function automatic void apply(gbl_opcode_e op, logic [VrfWidth-1:0] vrf, int unsigned len,
                                addr_t addr, gbl_fwd_t fwd, bit to_ternary);
    host_key_t hkey;
    long_key_t lkey;
    hkey = {vrf, addr};
    lkey = {vrf, LenWidth'(len), addr};
    if (len == 128) begin
      if (op == OpRouteAdd || op == OpRouteModify) host_routes[hkey] = fwd;
      else host_routes.delete(hkey);
    end else begin
      if (op == OpRouteAdd || op == OpRouteModify) long_routes[lkey] = fwd;
      else long_routes.delete(lkey);
    end
    // Placement by the rule: emptier set, ties to bank 0, lowest free way
    if (len == 128 && op == OpRouteAdd && !to_ternary) begin
      int unsigned sets [2];
      int          count[2];
      int          bank;
      sets[0] = set_of(0, vrf, addr);
      sets[1] = set_of(1, vrf, addr);
      for (int side = 0; side < 2; side++) begin
        count[side] = 0;
        for (int way = 0; way < Ways; way++) count[side] += layout_used[side][sets[side]][way];
      end
      if (count[0] == Ways && count[1] == Ways) begin
        layout_exact = 1'b0;
      end else begin
        bank = (count[0] <= count[1]) ? 0 : 1;
        for (int way = 0; way < Ways; way++) begin
          if (!layout_used[bank][sets[bank]][way]) begin
            layout_used[bank][sets[bank]][way] = 1'b1;
            layout[bank][sets[bank]][way]      = hkey;
            break;
          end
        end
      end
    end
    if (len == 128 && op == OpRouteAdd && to_ternary) begin
      ternary_slot_host[hkey] = 1;
      ternary_used++;
    end
    if (len != 128 && op == OpRouteAdd) ternary_used++;
    if (op inside {OpRouteDelete, OpRoutePrune}) begin
      if (len != 128 || ternary_slot_host.exists(hkey)) begin
        ternary_used--;
        ternary_slot_host.delete(hkey);
      end else begin
        for (int side = 0; side < 2; side++) begin
          for (int way = 0; way < Ways; way++) begin
            int unsigned set;
            set = set_of(side, vrf, addr);
            if (layout_used[side][set][way] && layout[side][set][way] == hkey) begin
              layout_used[side][set][way] = 1'b0;
            end
          end
        end
      end
    end
  endfunction

  // Send one command and check its completion. want_perr names the word an
  // engine parity report must point at when the status is parity.
  // Tests hand their commands to one driver process, so that the simulator
  // builds the driver once instead of once for every call.
  typedef struct {
    gbl_opcode_e         op;
    logic [VrfWidth-1:0] vrf;
    int unsigned         len;
    addr_t               addr;
    gbl_fwd_t            fwd;
    gbl_status_e         want;
    bit                  v6;
    logic [45:0]         fwd_high;
    gbl_perr_t           want_perr;
    bit                  to_ternary;
    bit                  any_status;
  } cmd_job_t;

  cmd_job_t        cmd_jobs     [$];
  longint unsigned cmd_tickets;
  longint unsigned cmd_finished;
  gbl_status_e     cmd_status;

  task automatic command(gbl_opcode_e op, logic [VrfWidth-1:0] vrf, int unsigned len, addr_t addr,
                         gbl_fwd_t fwd, gbl_status_e want, output gbl_status_e got,
                         input bit v6 = 1'b1, input logic [45:0] fwd_high = '0,
                         input gbl_perr_t want_perr = '0, input bit to_ternary = 1'b0,
                         input bit any_status = 1'b0);
    longint unsigned ticket;
    ticket = cmd_tickets++;
    cmd_jobs.push_back('{op, vrf, len, addr, fwd, want, v6, fwd_high, want_perr, to_ternary,
                       any_status});
    while (cmd_finished <= ticket) @(posedge clk);
    got = cmd_status;
  endtask

  initial begin
    cmd_job_t job;
    cmd_tickets  = 0;
    cmd_finished = 0;
    forever begin
      @(posedge clk);
      if (cmd_jobs.size() != 0) begin
        job = cmd_jobs.pop_front();
        // A reset ends the command where it stands
        fork
          begin
            fork
              begin
                run_command(job.op, job.vrf, job.len, job.addr, job.fwd, job.want, cmd_status,
                            job.v6, job.fwd_high, job.want_perr, job.to_ternary, job.any_status);
              end
              begin
                @(negedge rst_n);
                cmd_status = StOk;
              end
            join_any
            disable fork;
          end
        join
        cmd_finished++;
      end
    end
  end

  task automatic run_command(gbl_opcode_e op, logic [VrfWidth-1:0] vrf, int unsigned len,
                             addr_t addr, gbl_fwd_t fwd, gbl_status_e want, output gbl_status_e got,
                             input bit v6, input logic [45:0] fwd_high, input gbl_perr_t want_perr,
                             input bit to_ternary, input bit any_status);
    gbl_eng_cmd_t                       request;
    logic         [DrainCountWidth-1:0] admit_at_accept;
    addr_t                              canonical;
    bit                                 wrote;
    canonical = (len <= 128) ? (addr & prefix_mask(len)) : addr;
    request = '0;
    request.hdr.opcode = op;
    request.hdr.tag = 8'($urandom);
    request.hdr.arg[9:0] = vrf;
    request.hdr.arg[RouteArgFamilyBit] = v6 ? FamilyV6 : FamilyV4;
    request.hdr.arg[RouteArgLenLsb+:8] = 8'(len);
    request.payload[0] = addr[127:64];
    request.payload[1] = addr[63:0];
    request.payload[2]       = (op inside {OpRouteAdd, OpRouteModify}) ? {fwd_high, fwd} :
        {$urandom, $urandom};

    delta.valid = want == StOk;
    delta.present = op inside {OpRouteAdd, OpRouteModify};
    delta.vrf = vrf;
    delta.len = LenWidth'(len);
    delta.addr = canonical;
    delta.fwd = fwd;
    cmd_busy = 1'b1;
    eng_perr_seen.delete();

    repeat ($urandom_range(2)) @(posedge clk);
    cmd_valid <= 1'b1;
    cmd       <= request;
    do @(posedge clk); while (cmd_ready !== 1'b1);
    admit_at_accept = admit_count;
    cmd_valid <= 1'b0;
    cmd <= gbl_eng_cmd_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    forever begin
      cpl_ready <= $urandom_range(99) < cpl_ready_percent;
      @(posedge clk);
      if (cpl_valid === 1'b1 && cpl_ready === 1'b1) break;
      if (cmd_ready === 1'b1 && cpl_valid !== 1'b1) begin
        $error("engine ready again before its completion");
        errors++;
      end
    end
    cpl_ready <= 1'b0;
    got = cpl.status;
    if (!any_status && got != want) begin
      $error("cycle %0d: op %s vrf %0d len %0d addr %h: status %s, want %s", cycle, op.name(), vrf,
             len, addr, got.name(), want.name());
      errors++;
    end
    wrote = got == StOk;
    if (cpl.mark_valid != wrote) begin
      $error("op %s status %s: mark_valid %0d", op.name(), got.name(), cpl.mark_valid);
      errors++;
    end
    if (wrote && (16'(cpl.mark - admit_at_accept) > 16'(admit_count - admit_at_accept))) begin
      $error("mark %0d outside the command's admissions %0d to %0d", cpl.mark, admit_at_accept,
             admit_count);
      errors++;
    end
    if (cpl.info != '0) begin
      $error("completion info %h", cpl.info);
      errors++;
    end
    @(negedge clk);
    if (got == StParity) begin
      if (eng_perr_seen.size() != 1 || (want_perr.valid &&
          (eng_perr_seen[0].table_id != want_perr.table_id ||
           eng_perr_seen[0].addr != want_perr.addr))) begin
        $error("parity status with engine reports %p, want %p", eng_perr_seen, want_perr);
        errors++;
      end
    end else if (eng_perr_seen.size() != 0) begin
      $error("engine parity report %p with status %s", eng_perr_seen[0], got.name());
      errors++;
    end
    if (got == StOk) begin
      apply(op, vrf, len, canonical, fwd, to_ternary);
      if (op == OpRouteAdd) remember('{1'b1, vrf, LenWidth'(len), canonical});
    end
    delta.valid    = 1'b0;
    cmd_busy       = 1'b0;
    cmd_idle_since = cycle;
  endtask

  function automatic gbl_status_e predict(gbl_opcode_e op, logic [VrfWidth-1:0] vrf,
                                          int unsigned len, addr_t addr);
    bit present;
    addr = addr & prefix_mask(len);
    present = (len == 128) ? host_routes.exists({vrf, addr}) :
        long_routes.exists({vrf, LenWidth'(len), addr});
    if (op == OpRouteAdd) begin
      if (present) return StExists;
      if (len != 128 && ternary_used >= TernaryEntries) return StNoSpace;
      return StOk;
    end
    return present ? StOk : StNotFound;
  endfunction

  task automatic expect_cmd(gbl_opcode_e op, logic [VrfWidth-1:0] vrf, int unsigned len,
                            addr_t addr, gbl_fwd_t fwd);
    gbl_status_e got;
    command(op, vrf, len, addr, fwd, predict(op, vrf, len, addr), got);
  endtask

  // ---------------------------------------------------------------------------
  // Audit of the stored words through raw reads
  // ---------------------------------------------------------------------------

  // Every /128 in the model sits once in one of its own sets, or in the
  // ternary table; with exact = 1 it sits where the placement rule puts it
  task automatic execute_audit(bit exact);
    logic          [MntDataWidth-1:0] word;
    gbl_host_way_t                    way;
    gbl_ternary_t                     entry;
    int                               seen          [host_key_t];
    int                               long_seen     [long_key_t];
    int unsigned                      ternary_valid;
    int unsigned                      ternary_hosts;
    bit                               saved;
    saved         = lookups_on;
    lookups_on    = 1'b0;
    ternary_valid = 0;
    ternary_hosts = 0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int unsigned set = 0; set < HostSets; set++) begin
        for (int way_idx = 0; way_idx < Ways; way_idx++) begin
          raw_read(bank * Ways + way_idx, set, word);
          way = gbl_host_way_t'(word[HostWordWidth-2:0]);
          if (^word[HostWordWidth-1:0] && !bad_way.exists(way_key(bank, set, way_idx))) begin
            $error("bank %0d set %0d way %0d: bad parity", bank, set, way_idx);
            errors++;
          end
          if (exact && layout_exact && (way.valid != layout_used[bank][set][way_idx] ||
              (way.valid && {way.vrf, way.addr} != layout[bank][set][way_idx]))) begin
            $error("bank %0d set %0d way %0d: holds %0d %h, rule gives %0d %h", bank, set, way_idx,
                   way.valid, {way.vrf, way.addr}, layout_used[bank][set][way_idx],
                   layout[bank][set][way_idx]);
            errors++;
          end
          if (way.valid) begin
            if (set_of(bank, way.vrf, way.addr) != set) begin
              $error("bank %0d set %0d way %0d: route of set %0d", bank, set, way_idx, set_of(
                     bank, way.vrf, way.addr));
              errors++;
            end
            if (!host_routes.exists(
                    {way.vrf, way.addr}
                ) || host_routes[{way.vrf, way.addr}] != way.fwd) begin
              $error("bank %0d set %0d way %0d: unknown route %h", bank, set, way_idx, {way.vrf,
                                                                                        way.addr});
              errors++;
            end
            seen[{way.vrf, way.addr}]++;
          end
        end
      end
    end
    for (int idx = 0; idx < TernaryEntries; idx++) begin
      raw_read(TernarySlot, idx, word);
      entry = gbl_ternary_t'(word[TernaryWordWidth-2:0]);
      if (!entry.valid) continue;
      if (entry.len == 128) begin
        ternary_hosts++;
        seen[{entry.vrf, entry.addr}]++;
        if (!host_routes.exists({entry.vrf, entry.addr})) begin
          $error("ternary %0d: unknown /128", idx);
          errors++;
        end
      end else begin
        ternary_valid++;
        long_seen[{entry.vrf, entry.len, entry.addr}]++;
        if (!long_routes.exists(
                {entry.vrf, entry.len, entry.addr}
            ) || long_routes[{entry.vrf, entry.len, entry.addr}] != entry.fwd) begin
          $error("ternary %0d: unknown route /%0d", idx, entry.len);
          errors++;
        end
      end
    end
    foreach (host_routes[key]) begin
      if (!seen.exists(key) || seen[key] != 1) begin
        $error("/128 %h stored %0d times", key, seen.exists(key) ? seen[key] : 0);
        errors++;
      end
    end
    foreach (long_routes[key]) begin
      if (!long_seen.exists(key) || long_seen[key] != 1) begin
        $error("long route %h stored %0d times", key, long_seen.exists(key) ? long_seen[key] : 0);
        errors++;
      end
    end
    if (ternary_valid != long_routes.num()) begin
      $error("ternary holds %0d long prefixes, model %0d", ternary_valid, long_routes.num());
      errors++;
    end
    if (exact && layout_exact && ternary_hosts != ternary_slot_host.num()) begin
      $error("ternary holds %0d host routes, model %0d", ternary_hosts, ternary_slot_host.num());
      errors++;
    end
    $display("audit: %0d host routes (%0d in the ternary table), %0d long routes",
             host_routes.num(), ternary_hosts, long_routes.num());
    lookups_on = saved;
  endtask

  // ---------------------------------------------------------------------------
  // Request server
  // ---------------------------------------------------------------------------

  // The simulator inlines every task into the process that calls it, so the
  // checks that tests call many times run in this one process. A test hands
  // one over and waits until the server clears the pending flag. Commands and
  // the drain stay in the test's process: the command driver takes a new
  // command at the clock edge that wakes the test, so a command queued after a
  // hand-over would start a clock later.
  typedef enum int unsigned {
    ReqAudit,
    ReqSweepHost,
    ReqInitTables
  } request_e;

  request_e req_kind;
  bit       req_exact;
  bit       req_pending = 1'b0;

  task automatic request(request_e kind);
    req_kind    = kind;
    req_pending = 1'b1;
    wait (!req_pending);
  endtask

  initial begin
    forever begin
      wait (req_pending);
      case (req_kind)
        ReqAudit: execute_audit(req_exact);
        ReqSweepHost: execute_sweep_host();
        default: execute_init_tables();
      endcase
      req_pending = 1'b0;
    end
  end

  task automatic audit(bit exact);
    req_exact = exact;
    request(ReqAudit);
  endtask

  task automatic sweep_host();
    request(ReqSweepHost);
  endtask

  task automatic init_tables();
    request(ReqInitTables);
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic addr_t random_addr();
    /* verilator no_inline_task */
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [VrfWidth-1:0] random_vrf();
    return VrfWidth'($urandom_range(vrf_spread - 1));
  endfunction

  // A /128 whose two sets the rule can still fill without a walk
  function automatic addr_t roomy_host(logic [VrfWidth-1:0] vrf);
    addr_t addr;
    int    count;
    for (int tries = 0; tries < 100_000; tries++) begin
      addr  = random_addr();
      count = 0;
      for (int side = 0; side < 2; side++) begin
        for (int way = 0; way < Ways; way++)
        count += layout_used[side][set_of(side, vrf, addr)][way];
      end
      if (count < 2 * Ways - 1 && !host_routes.exists({vrf, addr})) return addr;
    end
    $fatal(1, "no /128 with room left in its sets");
    return '0;
  endfunction

  task automatic check_hash();
    /* verilator no_inline_task */
    logic [31:0] want[4];
    logic [VrfWidth-1:0] vrfs[4];
    addr_t addrs[4];
    // Values of Python's zlib.crc32 for the same strings
    vrfs[0]  = 0;
    addrs[0] = '0;
    want[0]  = 32'h671b_cf4d;
    vrfs[1]  = 1;
    addrs[1] = 128'h2001_0db8_0000_0000_0000_0000_0000_0001;
    want[1]  = 32'h7394_ff03;
    vrfs[2]  = 1023;
    addrs[2] = '1;
    want[2]  = 32'h462f_a92e;
    vrfs[3]  = 5;
    addrs[3] = 128'h0123_4567_89ab_cdef_fedc_ba98_7654_3210;
    want[3]  = 32'h5c80_0ec9;
    for (int idx = 0; idx < 4; idx++) begin
      if (tb_crc32(vrfs[idx], addrs[idx]) != want[idx]) begin
        $fatal(1, "testbench CRC %h, zlib %h", tb_crc32(vrfs[idx], addrs[idx]), want[idx]);
      end
    end
  endtask

  task automatic reset_model();
    host_routes.delete();
    long_routes.delete();
    bad_way.delete();
    bad_entry.delete();
    ternary_slot_host.delete();
    key_pool.delete();
    focus.delete();
    ternary_used = 0;
    layout_exact = 1'b1;
    for (int bank = 0; bank < 2; bank++) begin
      for (int set = 0; set < HostSets; set++) begin
        for (int way = 0; way < Ways; way++) layout_used[bank][set][way] = 1'b0;
      end
    end
    delta.valid = 1'b0;
    cmd_busy    = 1'b0;
  endtask

  `include "tests_long_prefix.svh"
`ifdef GBL_TB_ONLY
  `include "tb_only.svh"
`endif

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  // Clocks from time zero to the end of each test, reset and table
  // initialization included, as measured at the seeds of tests.list (the
  // longest line of a test, rounded up to a thousand). A test without a
  // figure for this build gets the longest figure of the build.
  localparam bit FormalBuild = VrfCount < 64;
  localparam bit LargeBuild = VrfCount > 64;

  function automatic int unsigned test_clocks(string name);
    if (FormalBuild) begin
      case (name)
        "basic": return 2_000;
        "overflow": return 3_000;
        "parity": return 2_000;
        "random": return 6_000;
        default: return 6_000;
      endcase
    end
    if (LargeBuild) begin
      case (name)
        "basic": return 106_000;
        "fill": return 887_000;
        "moves": return 108_000;
        "one_move": return 107_000;
        "overflow": return 113_000;
        "parity": return 105_000;
        "random": return 117_000;
        default: return 887_000;
      endcase
    end
    case (name)
      "basic": return 16_000;
      "fill": return 111_000;
      "high_load": return 184_000;
      "moves": return 18_000;
      "one_move": return 17_000;
      "overflow": return 24_000;
      "parity": return 16_000;
      "random": return 40_000;
      "reset": return 47_000;
      default: return 184_000;
    endcase
  endfunction

  // A test fails at three times its normal length, whatever it waits for
  localparam int unsigned WatchdogMargin = 3;

  initial begin
    int unsigned seed;
    int unsigned watchdog;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) begin
      watchdog = WatchdogMargin * test_clocks(test_name);
    end
    void'($urandom(seed));
    $display("test %s, seed %0d, HostSets %0d, TernaryEntries %0d", test_name, seed, HostSets,
             TernaryEntries);

    fork
      begin
        repeat (watchdog) @(posedge clk);
        $fatal(1, "watchdog: %s still running after %0d clocks", test_name, watchdog);
      end
    join_none

    errors            = 0;
    cycle             = 0;
    results_checked   = 0;
    lookups_on        = 1'b0;
    lookup_percent    = 100;
    v4_percent        = 10;
    miss_percent      = 20;
    vrf_spread        = (VrfCount < 4) ? VrfCount : 4;
    scrub_on          = 1'b0;
    cpl_ready_percent = 60;
    cmd_idle_since    = 0;
    lk_valid          = 1'b0;
    lk_vrf            = '0;
    lk_family         = 1'b0;
    lk_dst            = '0;
    cmd_valid         = 1'b0;
    cmd               = '0;
    cpl_ready         = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      for (int req = 0; req < MntReqs; req++) mnt_req[slot][req] = '0;
    end
    reset_model();
    check_hash();

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    init_tables();

    test_go = 1'b1;
    #1;
    if (!test_claimed) $fatal(1, "unknown test %s", test_name);
    wait (test_done);

    drain();
    $display("%0d results checked", results_checked);
    $display("TEST LENGTH %0d clocks, watchdog at %0d", cycle, watchdog);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
