// Unit testbench for gbl_group_engine
module tb_group_engine;
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

  localparam realtime HalfPeriod = 1.5ns;
  localparam int unsigned SlotPeriod = 16;
  localparam int unsigned DrainClocks = 54;
  localparam int unsigned Und = 0;
  localparam int unsigned Ovl = 1;

  typedef logic [MntDataWidth-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  // Every test runs in a process of its own, started when its name is given,
  // because the simulator inlines every task into the process that calls it
  string       test_name;
  int unsigned seed;
  bit          test_go = 1'b0;
  bit          test_claimed = 1'b0;
  bit          test_done = 1'b0;
  string       waiting_for = "";

  `define GBL_TB_RUN(NAME) \
  initial begin \
    wait (test_go); \
    if (test_name == `"NAME`") begin \
      void'($urandom(seed)); \
      test_claimed = 1'b1; \
      test_``NAME(); \
      test_done = 1'b1; \
    end \
  end

  // A build for a few tests only names them in tb_only.svh, and leaves the rest out
`ifdef GBL_TB_ONLY
  `define GBL_TB_TEST(NAME)
`else
  `define GBL_TB_TEST(NAME) `GBL_TB_RUN(NAME)
`endif

  // ---------------------------------------------------------------------------
  // Clock, reset, time and drain counts
  // ---------------------------------------------------------------------------

  logic                         clk;
  logic                         rst_n;
  longint                       cycle;
  logic   [DrainCountWidth-1:0] admit_count;
  logic   [DrainCountWidth-1:0] retire_count;
  logic   [   ActTimeWidth-1:0] act_time;
  logic   [   ActTimeWidth-1:0] idle_period;
  logic   [               31:0] aging_interval;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Admission counts one key a clock, and every key retires 54 clocks later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_count  <= '0;
      retire_count <= '0;
    end else begin
      admit_count  <= admit_count + 1'b1;
      retire_count <= admit_count - DrainCountWidth'(DrainClocks);
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  logic                                        cmd_valid;
  logic                                        cmd_ready;
  gbl_eng_cmd_t                                cmd;
  logic                                        cpl_valid;
  logic                                        cpl_ready;
  gbl_eng_cpl_t                                cpl;
  gbl_hit_t                                    ovl_hit;
  gbl_hit_t                                    und_hit;
  gbl_mnt_req_t [GroupTables-1:0]              eng_req;
  logic         [GroupTables-1:0]              eng_gnt;
  gbl_mnt_rsp_t [GroupTables-1:0]              eng_rsp;
  gbl_mnt_req_t [            1:0][MntReqs-1:0] member_req;
  logic         [            1:0][MntReqs-1:0] member_gnt;
  gbl_mnt_rsp_t [            1:0][MntReqs-1:0] member_rsp;
  gbl_down_wr_t                                down_wr;
  gbl_perr_t                                   perr;
  logic         [           31:0]              unbalanced;

  gbl_group_engine u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_valid_i     (cmd_valid),
      .cmd_ready_o     (cmd_ready),
      .cmd_i           (cmd),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready),
      .cpl_o           (cpl),
      .admit_count_i   (admit_count),
      .retire_count_i  (retire_count),
      .act_time_i      (act_time),
      .idle_period_i   (idle_period),
      .aging_interval_i(aging_interval),
      .ovl_hit_i       (ovl_hit),
      .und_hit_i       (und_hit),
      .mnt_req_o       (eng_req),
      .mnt_gnt_i       (eng_gnt),
      .mnt_rsp_i       (eng_rsp),
      .member_mnt_req_i(member_req),
      .member_mnt_gnt_o(member_gnt),
      .member_mnt_rsp_o(member_rsp),
      .down_wr_o       (down_wr),
      .perr_o          (perr),
      .unbalanced_o    (unbalanced)
  );

  // ---------------------------------------------------------------------------
  // Tables around the engine, with a lookup-busy pattern and injected hits
  // ---------------------------------------------------------------------------

  function automatic int unsigned table_rows(int unsigned tbl);
    case (tbl)
      GrpOvlGroup: return OverlayGroups;
      GrpOvlBucket, GrpOvlActivity: return OverlayBuckets;
      GrpUndGroup: return UnderlayGroups;
      GrpUndBucket, GrpUndActivity: return UnderlayBuckets;
      default: return NexthopCount;
    endcase
  endfunction

  function automatic logic [TableIdWidth-1:0] table_id(int unsigned tbl);
    case (tbl)
      GrpOvlGroup: return TblOvlGroup;
      GrpOvlBucket: return TblOvlBucket;
      GrpOvlActivity: return TblOvlActivity;
      GrpUndGroup: return TblUndGroup;
      GrpUndBucket: return TblUndBucket;
      GrpUndActivity: return TblUndActivity;
      default: return TblNexthopA;
    endcase
  endfunction

  logic busy_on;
  logic [3:0] slot;
  logic busy_now;
  logic [1:0] inject_want;
  logic [1:0][BucketPtrWidth-1:0] inject_bucket;
  logic [1:0] inject_now;
  logic [1:0] bucket_lk_req;
  logic [1:0][BucketPtrWidth-1:0] bucket_lk_addr;
  logic init_run;
  int unsigned init_row;
  logic [GroupTables-1:0] init_left;
  logic [1:0] member_init_left;

  // A raw read that takes the free clock in which an armed engine write to
  // one row is first offered, and a hit on that row in the clock after, so
  // the hit falls while the write waits for its grant
  logic [GroupTables-1:0] steal_armed;
  logic [GroupTables-1:0] steal_valid;
  logic [GroupTables-1:0] steal_gnt;
  logic [GroupTables-1:0] steal_hold_q;
  int unsigned steal_row;
  int unsigned steals;

  for (genvar tbl = 0; tbl < GroupTables; tbl++) begin : g_steal
    assign steal_valid[tbl] = steal_hold_q[tbl] || (steal_armed[tbl] && eng_req[tbl].valid &&
                                                     eng_req[tbl].we &&
                                                     eng_req[tbl].addr == MntAddrWidth'(steal_row));
  end

  always @(posedge clk) begin
    for (int tbl = 0; tbl < GroupTables; tbl++) begin
      int unsigned level;
      level = (tbl <= GrpOvlActivity) ? Ovl : Und;
      steal_hold_q[tbl] <= steal_valid[tbl] && !steal_gnt[tbl];
      if (steal_armed[tbl] && steal_valid[tbl] && steal_gnt[tbl]) begin
        steal_armed[tbl] <= 1'b0;
        steals++;
        inject_bucket[level] <= BucketPtrWidth'(steal_row);
        inject_want[level]   <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot <= '0;
    else slot <= slot + 1'b1;
  end

  assign busy_now = busy_on && (slot != 4'd0);

  // A requested hit takes the next lookup clock, or a clock of its own when idle
  for (genvar level = 0; level < 2; level++) begin : g_lookup
    localparam int unsigned Rows = (level == Ovl) ? OverlayBuckets : UnderlayBuckets;
    assign inject_now[level] = inject_want[level] && (busy_now || !busy_on || slot == 4'd1);
    assign bucket_lk_req[level] = busy_now || inject_now[level];
    assign bucket_lk_addr[level] = inject_now[level] ? inject_bucket[level] :
        BucketPtrWidth'(Rows - 1);
  end

  always @(posedge clk) begin
    for (int level = 0; level < 2; level++) begin
      if (inject_now[level]) inject_want[level] <= 1'b0;
    end
  end

  // A hit reported on one underlay row without the lookup taking the port,
  // which the system never does, timed against the scan's move or idle mark
  // of that row: in the clock before the write is offered, in the clock it is
  // first offered, or in the clock after its grant. The timing is read from
  // the engine's request registers, so the hit never feeds back on itself.
  typedef enum int unsigned {
    TimeBefore,
    TimeSame,
    TimeAfter
  } report_time_e;

  bit           report_armed;
  bit           report_mark;
  report_time_e report_time;
  int unsigned  report_row;
  int unsigned  reports;
  logic         report_write_loading;
  logic         report_write_offered;
  logic         report_write_granted;
  logic         report_after_q;
  logic         report_now;

  always_comb begin
    if (report_mark) begin
      report_write_loading = u_dut.u_bucket.u_activity_port.act_wr_pend_q &&
          !u_dut.u_bucket.u_activity_port.act_req_q.valid &&
          (u_dut.u_bucket.u_activity_port.bucket_i == BucketPtrWidth'(report_row));
      report_write_offered = u_dut.u_bucket.u_activity_port.act_req_q.valid &&
          u_dut.u_bucket.u_activity_port.act_req_q.we &&
          (u_dut.u_bucket.u_activity_port.act_req_q.addr == MntAddrWidth'(report_row));
      report_write_granted = eng_req[GrpUndActivity].valid && eng_req[GrpUndActivity].we &&
          eng_gnt[GrpUndActivity] && (eng_req[GrpUndActivity].addr == MntAddrWidth'(report_row));
    end else begin
      report_write_loading = u_dut.u_bucket.u_bucket_port.bkt_wr_pend_q &&
          u_dut.u_bucket.u_bucket_port.bkt_wr_move_q &&
          !u_dut.u_bucket.u_bucket_port.bkt_req_q.valid &&
          (u_dut.u_bucket.u_bucket_port.bkt_wr_addr_q == BucketPtrWidth'(report_row));
      report_write_offered = u_dut.u_bucket.u_bucket_port.bkt_req_q.valid &&
          u_dut.u_bucket.u_bucket_port.bkt_req_q.we && u_dut.u_bucket.u_bucket_port.bkt_move_q &&
          (u_dut.u_bucket.u_bucket_port.bkt_req_q.addr == MntAddrWidth'(report_row));
      report_write_granted = u_dut.u_bucket.bkt_moved &&
          (eng_req[GrpUndBucket].addr == MntAddrWidth'(report_row));
    end
    case (report_time)
      TimeBefore: report_now = report_armed && report_write_loading;
      TimeSame: report_now = report_armed && report_write_offered;
      default: report_now = report_armed && report_after_q;
    endcase
  end

  always @(posedge clk) begin
    report_after_q <= report_armed && report_write_granted && !report_after_q;
    if (report_now) begin
      report_armed <= 1'b0;
      reports++;
    end
  end

  assign ovl_hit.valid  = bucket_lk_req[Ovl];
  assign ovl_hit.bucket = bucket_lk_addr[Ovl];
  assign und_hit.valid  = bucket_lk_req[Und] || report_now;
  assign und_hit.bucket = report_now ? BucketPtrWidth'(report_row) : bucket_lk_addr[Und];

  gbl_activity_t lookup_stamp;
  assign lookup_stamp.idle_mark = 1'b0;
  assign lookup_stamp.stamp     = act_time;

  for (genvar tbl = 0; tbl < GroupTables; tbl++) begin : g_table
    localparam int unsigned Rows = table_rows(tbl);
    localparam int unsigned Width = gbl_table_width(table_id(tbl));
    localparam int unsigned RowBits = $clog2(Rows);
    localparam bit IsBucket = (tbl == GrpOvlBucket) || (tbl == GrpUndBucket);
    localparam bit IsActivity = (tbl == GrpOvlActivity) || (tbl == GrpUndActivity);
    localparam int unsigned Level = (tbl <= GrpOvlActivity) ? Ovl : Und;

    gbl_mnt_req_t [MntReqs-1:0] req;
    logic         [MntReqs-1:0] gnt;
    gbl_mnt_rsp_t [MntReqs-1:0] rsp;
    logic                       lk_req;
    logic                       lk_we;
    logic         [RowBits-1:0] lk_addr;
    logic         [  Width-1:0] lk_wdata;
    logic                       ram_req;
    logic                       ram_we;
    logic         [RowBits-1:0] ram_addr;
    logic         [  Width-1:0] ram_wdata;
    logic         [  Width-1:0] ram_rdata;

    if (IsBucket || IsActivity) begin : g_bucket_lk
      assign lk_req  = bucket_lk_req[Level];
      assign lk_addr = RowBits'(bucket_lk_addr[Level]);
    end else begin : g_plain_lk
      assign lk_req  = busy_now;
      assign lk_addr = '0;
    end
    assign lk_we    = IsActivity;
    assign lk_wdata = Width'({^lookup_stamp, lookup_stamp});

    always_comb begin
      req               = '0;
      req[MntEngine]    = eng_req[tbl];
      req[MntRaw].valid = steal_valid[tbl];
      req[MntRaw].addr  = MntAddrWidth'(Rows - 2);
      if (init_run && init_left[tbl]) begin
        req[MntInit].valid = 1'b1;
        req[MntInit].we    = 1'b1;
        req[MntInit].addr  = MntAddrWidth'(init_row);
      end
    end

    assign eng_gnt[tbl]   = gnt[MntEngine];
    assign eng_rsp[tbl]   = rsp[MntEngine];
    assign steal_gnt[tbl] = gnt[MntRaw];

    gbl_port_arbiter #(
        .Depth(Rows),
        .Width(Width)
    ) u_arbiter (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .lk_req_i    (lk_req),
        .lk_we_i     (lk_we),
        .lk_addr_i   (lk_addr),
        .lk_wdata_i  (lk_wdata),
        .mnt_req_i   (req),
        .mnt_gnt_o   (gnt),
        .mnt_rsp_o   (rsp),
        .sram_req_o  (ram_req),
        .sram_we_o   (ram_we),
        .sram_addr_o (ram_addr),
        .sram_wdata_o(ram_wdata),
        .sram_rdata_i(ram_rdata)
    );

    gbl_sram_sp #(
        .Depth(Rows),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );
  end

  // Member tables are initialized through the engine's initialization ports
  always_comb begin
    member_req = '0;
    for (int tbl = 0; tbl < 2; tbl++) begin
      if (init_run && member_init_left[tbl]) begin
        member_req[tbl][MntInit].valid = 1'b1;
        member_req[tbl][MntInit].we    = 1'b1;
        member_req[tbl][MntInit].addr  = MntAddrWidth'(init_row);
      end
    end
  end

  // Initialization: every row of every table written empty
  task automatic init_tables();
    init_run = 1'b1;
    init_row = 0;
    for (int tbl = 0; tbl < GroupTables; tbl++) init_left[tbl] = 1'b1;
    member_init_left = 2'b11;
    while ((init_left != '0) || (member_init_left != '0)) begin
      @(posedge clk);
      #0.1ns;
      for (int tbl = 0; tbl < GroupTables; tbl++) begin
        if (init_left[tbl] && (init_row + 1 >= table_rows(tbl))) init_left[tbl] = 1'b0;
      end
      if (init_row + 1 >= OverlayBuckets) member_init_left[0] = 1'b0;
      if (init_row + 1 >= UnderlayBuckets) member_init_left[1] = 1'b0;
      init_row++;
    end
    init_run = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Backdoor access to the tables
  // ---------------------------------------------------------------------------

  function automatic word_t peek(int unsigned tbl, int unsigned row);
    case (tbl)
      GrpOvlGroup: return word_t'(g_table[GrpOvlGroup].u_ram.g_flop.mem[row]);
      GrpOvlBucket: return word_t'(g_table[GrpOvlBucket].u_ram.g_flop.mem[row]);
      GrpOvlActivity: return word_t'(g_table[GrpOvlActivity].u_ram.g_flop.mem[row]);
      GrpUndGroup: return word_t'(g_table[GrpUndGroup].u_ram.g_flop.mem[row]);
      GrpUndBucket: return word_t'(g_table[GrpUndBucket].u_ram.g_flop.mem[row]);
      GrpUndActivity: return word_t'(g_table[GrpUndActivity].u_ram.g_flop.mem[row]);
      default: return word_t'(g_table[GrpNexthop].u_ram.g_flop.mem[row]);
    endcase
  endfunction

  task automatic poke(int unsigned tbl, int unsigned row, word_t word);
    case (tbl)
      GrpOvlGroup: g_table[GrpOvlGroup].u_ram.g_flop.mem[row] = word[$bits(gbl_group_t):0];
      GrpOvlBucket: g_table[GrpOvlBucket].u_ram.g_flop.mem[row] = word[$bits(gbl_bucket_t):0];
      GrpOvlActivity: g_table[GrpOvlActivity].u_ram.g_flop.mem[row] = word[$bits(gbl_activity_t):0];
      GrpUndGroup: g_table[GrpUndGroup].u_ram.g_flop.mem[row] = word[$bits(gbl_group_t):0];
      GrpUndBucket: g_table[GrpUndBucket].u_ram.g_flop.mem[row] = word[$bits(gbl_bucket_t):0];
      GrpUndActivity: g_table[GrpUndActivity].u_ram.g_flop.mem[row] = word[$bits(gbl_activity_t):0];
      default: g_table[GrpNexthop].u_ram.g_flop.mem[row] = word[$bits(gbl_nexthop_t):0];
    endcase
  endtask

  // Member table 0 is the overlay's, 1 the underlay's
  function automatic word_t peek_member(int unsigned level, int unsigned row);
    if (level == Ovl) return word_t'(u_dut.g_member[0].u_ram.g_flop.mem[row]);
    return word_t'(u_dut.g_member[1].u_ram.g_flop.mem[row]);
  endfunction

  task automatic poke_member(int unsigned level, int unsigned row, word_t word);
    if (level == Ovl) u_dut.g_member[0].u_ram.g_flop.mem[row] = word[$bits(gbl_member_t):0];
    else u_dut.g_member[1].u_ram.g_flop.mem[row] = word[$bits(gbl_member_t):0];
  endtask

  function automatic gbl_member_t member_of(word_t word);
    return gbl_member_t'(word[$bits(gbl_member_t)-1:0]);
  endfunction

  function automatic gbl_bucket_t bucket_of(word_t word);
    return gbl_bucket_t'(word[$bits(gbl_bucket_t)-1:0]);
  endfunction

  function automatic gbl_activity_t activity_of(word_t word);
    return gbl_activity_t'(word[$bits(gbl_activity_t)-1:0]);
  endfunction

  function automatic int unsigned grp_tbl(int unsigned level);
    return (level == Ovl) ? GrpOvlGroup : GrpUndGroup;
  endfunction

  function automatic int unsigned bkt_tbl(int unsigned level);
    return (level == Ovl) ? GrpOvlBucket : GrpUndBucket;
  endfunction

  function automatic int unsigned act_tbl(int unsigned level);
    return (level == Ovl) ? GrpOvlActivity : GrpUndActivity;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, written from the interface specification
  // ---------------------------------------------------------------------------

  gbl_group_t  m_group [2]   [int];
  gbl_member_t m_member[2]   [int];
  gbl_bucket_t m_bucket[2]   [int];
  int unsigned m_port  [int];
  bit          m_down  [int];
  bit          m_unbal [2]   [int];
  // Buckets spoiled with bad parity, and buckets whose owner was lost with them
  bit          m_bad   [2]   [int];
  int unsigned m_lost  [2]   [int];

  function automatic int unsigned level_groups(int unsigned level);
    return (level == Ovl) ? OverlayGroups : UnderlayGroups;
  endfunction

  function automatic int unsigned level_buckets(int unsigned level);
    return (level == Ovl) ? OverlayBuckets : UnderlayBuckets;
  endfunction

  function automatic gbl_group_t mg(int unsigned level, int unsigned g);
    if (m_group[level].exists(g)) return m_group[level][g];
    return '0;
  endfunction

  function automatic gbl_member_t mm(int unsigned level, int unsigned row);
    if (m_member[level].exists(row)) return m_member[level][row];
    return '0;
  endfunction

  function automatic gbl_bucket_t mb(int unsigned level, int unsigned row);
    if (m_bucket[level].exists(row)) return m_bucket[level][row];
    return '0;
  endfunction

  function automatic int unsigned port_of(int unsigned level, int unsigned slot,
                                          int unsigned target);
    if (level == Ovl) return 1000 + slot;
    if (m_port.exists(target)) return m_port[target];
    return 0;
  endfunction

  // Quotas by cumulative rounding, round half up
  task automatic model_quotas(int unsigned level, int unsigned g, int unsigned log2_size);
    gbl_group_t  grp;
    longint      total;
    longint      cumulative;
    longint      bound;
    longint      previous;
    longint      size;
    gbl_member_t row;
    grp   = mg(level, g);
    size  = longint'(1) << log2_size;
    total = 0;
    for (int s = 0; s < grp.member_limit; s++) begin
      row = mm(level, grp.member_base + s);
      if (row.valid) total += row.weight;
    end
    cumulative = 0;
    previous   = 0;
    for (int s = 0; s < grp.member_limit; s++) begin
      row = mm(level, grp.member_base + s);
      if (!row.valid) continue;
      cumulative += row.weight;
      bound = (total == 0) ? 0 : (2 * size * cumulative + total) / (2 * total);
      row.quota = GroupSizeWidth'(bound - previous);
      previous = bound;
      m_member[level][grp.member_base+s] = row;
    end
  endtask

  // Rule B
  function automatic gbl_member_ref_t backup_choice(int unsigned level, int unsigned g,
                                                    int unsigned p);
    gbl_group_t      grp;
    gbl_member_t     prim;
    gbl_member_t     row;
    gbl_member_ref_t result;
    int unsigned     q;
    grp    = mg(level, g);
    prim   = mm(level, grp.member_base + p);
    result = '0;
    for (int i = 1; i < grp.member_limit; i++) begin
      q   = (p + i) % grp.member_limit;
      row = mm(level, grp.member_base + q);
      if (row.valid && port_of(level, q, row.target) != port_of(level, p, prim.target)) begin
        result.valid  = 1'b1;
        result.slot   = MemberIdxWidth'(q);
        result.target = row.target;
        return result;
      end
    end
    for (int i = 1; i < grp.member_limit; i++) begin
      q   = (p + i) % grp.member_limit;
      row = mm(level, grp.member_base + q);
      if (row.valid) begin
        result.valid  = 1'b1;
        result.slot   = MemberIdxWidth'(q);
        result.target = row.target;
        return result;
      end
    end
    return result;
  endfunction

  task automatic model_alts(int unsigned level, int unsigned g);
    gbl_group_t      grp;
    gbl_member_t     row;
    gbl_member_ref_t choice;
    grp = mg(level, g);
    for (int s = 0; s < grp.member_limit; s++) begin
      row = mm(level, grp.member_base + s);
      if (!row.valid) continue;
      choice                             = backup_choice(level, g, s);
      row.alt_valid                      = choice.valid;
      row.alt_slot                       = choice.valid ? choice.slot : '0;
      m_member[level][grp.member_base+s] = row;
    end
  endtask

  // Backup of a primary as the stored choice gives it
  function automatic gbl_member_ref_t stored_backup(int unsigned level, int unsigned g,
                                                    int unsigned p);
    gbl_group_t      grp;
    gbl_member_t     row;
    gbl_member_t     alt;
    gbl_member_ref_t result;
    grp    = mg(level, g);
    row    = mm(level, grp.member_base + p);
    result = '0;
    if (row.alt_valid) begin
      alt = mm(level, grp.member_base + row.alt_slot);
      if (alt.valid) begin
        result.valid  = 1'b1;
        result.slot   = row.alt_slot;
        result.target = alt.target;
      end
    end
    return result;
  endfunction

  // Rule A: the lowest valid slot below quota, or -1
  function automatic int rule_a(int unsigned level, int unsigned g);
    gbl_group_t  grp;
    gbl_member_t row;
    grp = mg(level, g);
    for (int s = 0; s < grp.member_limit; s++) begin
      row = mm(level, grp.member_base + s);
      if (row.valid && row.count < row.quota) return s;
    end
    return -1;
  endfunction

  // Give a bucket a primary by rule A and its backup by rule B
  task automatic model_assign(int unsigned level, int unsigned g, int unsigned bucket_row);
    gbl_group_t  grp;
    gbl_member_t row;
    gbl_bucket_t word;
    int          y;
    grp  = mg(level, g);
    y    = rule_a(level, g);
    word = '0;
    if (y >= 0) begin
      row                 = mm(level, grp.member_base + y);
      word.primary.valid  = 1'b1;
      word.primary.slot   = MemberIdxWidth'(y);
      word.primary.target = row.target;
      word.backup         = stored_backup(level, g, y);
      row.count++;
      m_member[level][grp.member_base+y] = row;
    end
    m_bucket[level][bucket_row] = word;
  endtask

  // A bucket of bad parity read by an add, remove or weight pass is rewritten
  // as one without an owner, and the command completes with status parity.
  // Its owner's count keeps it, unless the pass removes that owner.
  bit m_read_bad;

  function automatic bit model_unreadable(int unsigned level, gbl_group_t grp,
                                          int unsigned bucket_row, int removed);
    gbl_bucket_t word;
    if (!m_bad[level].exists(bucket_row) || !m_bad[level][bucket_row]) return 1'b0;
    m_bad[level][bucket_row] = 1'b0;
    m_read_bad = 1'b1;
    word = mb(level, bucket_row);
    if (word.primary.valid && int'(word.primary.slot) != removed) begin
      m_lost[level][grp.member_base+word.primary.slot]++;
    end
    return 1'b1;
  endfunction

  task automatic model_create(int unsigned level, int unsigned g, gbl_group_t entry);
    for (int b = 0; b < (1 << entry.log2_size); b++) m_bucket[level][entry.bucket_base+b] = '0;
    for (int s = 0; s < entry.member_limit; s++) m_member[level][entry.member_base+s] = '0;
    m_group[level][g] = entry;
    m_unbal[level][g] = 1'b0;
  endtask

  task automatic model_add(int unsigned level, int unsigned g, int unsigned s, int unsigned target,
                           int unsigned weight);
    gbl_group_t  grp;
    gbl_member_t row;
    bit          was_empty;
    grp       = mg(level, g);
    was_empty = 1'b1;
    for (int k = 0; k < grp.member_limit; k++) begin
      if (mm(level, grp.member_base + k).valid) was_empty = 1'b0;
    end
    row                                = '0;
    row.valid                          = 1'b1;
    row.target                         = 16'(target);
    row.weight                         = 16'(weight);
    m_member[level][grp.member_base+s] = row;
    model_quotas(level, g, grp.log2_size);
    model_alts(level, g);
    model_fill(level, g);
    if (level == Und && was_empty) m_down[g] = 1'b0;
  endtask

  task automatic model_remove(int unsigned level, int unsigned g, int unsigned s);
    gbl_group_t  grp;
    gbl_bucket_t word;
    bit          empty;
    grp = mg(level, g);
    m_member[level][grp.member_base+s] = '0;
    m_lost[level].delete(grp.member_base + s);
    model_quotas(level, g, grp.log2_size);
    model_alts(level, g);
    for (int b = 0; b < (1 << grp.log2_size); b++) begin
      word = mb(level, grp.bucket_base + b);
      if (model_unreadable(level, grp, grp.bucket_base + b, s)) begin
        model_assign(level, g, grp.bucket_base + b);
      end else if (word.primary.valid && word.primary.slot == s) begin
        model_assign(level, g, grp.bucket_base + b);
      end else if (word.primary.valid && word.backup.valid && word.backup.slot == s) begin
        word.backup = stored_backup(level, g, word.primary.slot);
        m_bucket[level][grp.bucket_base+b] = word;
      end
    end
    empty = 1'b1;
    for (int k = 0; k < grp.member_limit; k++) begin
      if (mm(level, grp.member_base + k).valid) empty = 1'b0;
    end
    if (level == Und && empty) m_down[g] = 1'b1;
  endtask

  task automatic model_weight(int unsigned level, int unsigned g, int unsigned s,
                              int unsigned weight);
    gbl_group_t  grp;
    gbl_member_t row;
    grp                                = mg(level, g);
    row                                = mm(level, grp.member_base + s);
    row.weight                         = 16'(weight);
    m_member[level][grp.member_base+s] = row;
    model_quotas(level, g, grp.log2_size);
    model_alts(level, g);
    model_fill(level, g);
  endtask

  // The bucket pass of an add or weight change: buckets in ascending order
  // until no member is below quota, the rest left unread
  task automatic model_fill(int unsigned level, int unsigned g);
    gbl_group_t grp;
    grp = mg(level, g);
    for (int b = 0; b < (1 << grp.log2_size); b++) begin
      if (rule_a(level, g) < 0) break;
      if (model_unreadable(level, grp, grp.bucket_base + b, -1)) begin
        model_assign(level, g, grp.bucket_base + b);
      end else if (!mb(level, grp.bucket_base + b).primary.valid) begin
        model_assign(level, g, grp.bucket_base + b);
      end
    end
  endtask

  task automatic model_swap(int unsigned level, int unsigned g, int unsigned base,
                            int unsigned log2_size);
    gbl_group_t  grp;
    gbl_member_t row;
    grp = mg(level, g);
    for (int s = 0; s < grp.member_limit; s++) begin
      row = mm(level, grp.member_base + s);
      if (row.valid) begin
        row.count = '0;
        m_member[level][grp.member_base+s] = row;
      end
    end
    model_quotas(level, g, log2_size);
    model_alts(level, g);
    grp.bucket_base = BucketPtrWidth'(base);
    grp.log2_size = Log2SizeWidth'(log2_size);
    m_group[level][g] = grp;
    for (int b = 0; b < (1 << log2_size); b++) model_assign(level, g, base + b);
  endtask

  // One aging pass over a group; idle is what the activity memory says now
  bit m_idle[2][int];
  bit m_mark[2][int];

  task automatic execute_scan_pass(int unsigned level, int unsigned g);
    gbl_group_t      grp;
    gbl_bucket_t     word;
    gbl_member_t     x_row;
    gbl_member_t     y_row;
    gbl_member_ref_t choice;
    int              y;
    int unsigned     row_idx;
    bit              above;
    grp = mg(level, g);
    model_alts(level, g);
    for (int b = 0; b < (1 << grp.log2_size); b++) begin
      row_idx = grp.bucket_base + b;
      word    = mb(level, row_idx);
      y       = rule_a(level, g);
      if (word.primary.valid) begin
        x_row = mm(level, grp.member_base + word.primary.slot);
        if (m_idle[level][row_idx] && x_row.count > x_row.quota && y >= 0) begin
          x_row.count--;
          m_member[level][grp.member_base+word.primary.slot] = x_row;
          model_assign(level, g, row_idx);
        end else begin
          choice = stored_backup(level, g, word.primary.slot);
          if (choice != word.backup) begin
            word.backup = choice;
            m_bucket[level][row_idx] = word;
          end
          if (m_idle[level][row_idx]) m_mark[level][row_idx] = 1'b1;
        end
      end else if (y >= 0) begin
        model_assign(level, g, row_idx);
      end
    end
    above = 1'b0;
    for (int s = 0; s < grp.member_limit; s++) begin
      y_row = mm(level, grp.member_base + s);
      if (y_row.valid && y_row.count > y_row.quota) above = 1'b1;
    end
    m_unbal[level][g] = above;
  endtask

  // ---------------------------------------------------------------------------
  // Checks against the model
  // ---------------------------------------------------------------------------

  int unsigned errors;

  task automatic fail(string what);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic execute_check_group(int unsigned level, int unsigned g);
    gbl_group_t  grp;
    word_t       got;
    gbl_member_t row_got;
    gbl_member_t row_exp;
    int unsigned lost;
    int unsigned count   [int];
    grp = mg(level, g);
    got = peek(grp_tbl(level), g);
    if (^got[$bits(gbl_group_t):0]) fail($sformatf("group %0d.%0d entry parity", level, g));
    if (gbl_group_t'(got[$bits(gbl_group_t)-1:0]) != grp) begin
      fail($sformatf(
           "group %0d.%0d entry %p, expected %p",
           level,
           g,
           gbl_group_t'(got[$bits(
               gbl_group_t
           )-1:0]),
           grp
           ));
    end
    if (!grp.valid) return;
    for (int b = 0; b < (1 << grp.log2_size); b++) begin
      got = peek(bkt_tbl(level), grp.bucket_base + b);
      if (^got[$bits(gbl_bucket_t):0]) fail($sformatf("bucket %0d parity", grp.bucket_base + b));
      if (gbl_bucket_t'(got[$bits(gbl_bucket_t)-1:0]) != mb(level, grp.bucket_base + b)) begin
        fail($sformatf(
             "group %0d.%0d bucket %0d is %p, expected %p",
             level,
             g,
             b,
             gbl_bucket_t'(got[$bits(
                 gbl_bucket_t
             )-1:0]),
             mb(
                 level, grp.bucket_base + b
             )
             ));
      end
      if (mb(level, grp.bucket_base + b).primary.valid) begin
        count[mb(level, grp.bucket_base+b).primary.slot]++;
      end
    end
    for (int s = 0; s < grp.member_limit; s++) begin
      got     = peek_member(level, grp.member_base + s);
      row_got = gbl_member_t'(got[$bits(gbl_member_t)-1:0]);
      row_exp = mm(level, grp.member_base + s);
      if (^got[$bits(gbl_member_t):0]) fail($sformatf("member row %0d parity", s));
      if (row_got != row_exp) begin
        fail($sformatf("group %0d.%0d member %0d is %p, expected %p", level, g, s, row_got, row_exp
             ));
      end
      lost = m_lost[level].exists(grp.member_base + s) ? m_lost[level][grp.member_base+s] : 0;
      if (row_exp.valid && row_exp.count != (count.exists(s) ? count[s] : 0) + lost) begin
        fail($sformatf("model count of member %0d disagrees with its buckets", s));
      end
    end
  endtask

  task automatic execute_check_all();
    for (int level = 0; level < 2; level++) begin
      foreach (m_group[level][g]) execute_check_group(level, g);
    end
  endtask

  // Quotas add up to the group size when any weight is set
  task automatic check_quota_sum(int unsigned level, int unsigned g);
    gbl_group_t grp;
    int unsigned sum;
    longint total;
    grp   = mg(level, g);
    sum   = 0;
    total = 0;
    for (int s = 0; s < grp.member_limit; s++) begin
      if (mm(level, grp.member_base + s).valid) begin
        sum += mm(level, grp.member_base + s).quota;
        total += mm(level, grp.member_base + s).weight;
      end
    end
    if (total != 0 && sum != (1 << grp.log2_size)) fail($sformatf("quotas sum to %0d", sum));
  endtask

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  gbl_status_e last_status;
  gbl_eng_cpl_t last_cpl;
  longint last_cycles;
  longint last_write_cycle;
  logic [DrainCountWidth-1:0] expect_mark;
  bit expect_mark_valid;
  int unsigned commands_sent;

  // Drain mark of the last lookup-visible write, seen at the ports
  always @(posedge clk) begin
    for (int tbl = 0; tbl < GroupTables; tbl++) begin
      if (rst_n && eng_req[tbl].valid && eng_req[tbl].we && eng_gnt[tbl]) begin
        expect_mark       <= admit_count;
        expect_mark_valid <= 1'b1;
      end
    end
  end

  task automatic send(logic [7:0] opcode, int unsigned level, int unsigned g, logic [63:0] word);
    longint start;
    // Drive the command clear of the clock edge that a caller may have
    // stopped at, so that the edge that takes it is the one seen below
    #0.1ns;
    cmd               = '0;
    cmd.hdr.opcode    = opcode;
    cmd.hdr.tag       = 8'(commands_sent);
    cmd.hdr.arg[11:0] = 12'(g);
    cmd.hdr.arg[16]   = level == Ovl;
    cmd.payload[0]    = word;
    cmd_valid         = 1'b1;
    waiting_for       = "the engine to take a command";
    do @(posedge clk); while (!cmd_ready);
    start = cycle;
    #0.1ns;
    // Writes of the aging scan before the command was taken set no mark
    expect_mark_valid = 1'b0;
    cmd_valid         = 1'b0;
    cmd               = '0;
    waiting_for       = "a completion";
    do @(posedge clk); while (!(cpl_valid && cpl_ready));
    waiting_for = "";
    last_cpl    = cpl;
    last_status = cpl.status;
    last_cycles = cycle - start;
    commands_sent++;
    #0.1ns;
    if (cpl.mark_valid != expect_mark_valid) begin
      fail($sformatf(
           "op %0h mark_valid %0b, expected %0b", opcode, cpl.mark_valid, expect_mark_valid));
    end else if (cpl.mark_valid && cpl.mark != expect_mark) begin
      fail($sformatf("op %0h mark %0d, expected %0d", opcode, cpl.mark, expect_mark));
    end
  endtask

  function automatic logic [63:0] create_word(int unsigned base, int unsigned member_base,
                                              int unsigned limit, int unsigned log2_size,
                                              int unsigned hash_sel, bit resilient);
    logic [63:0] word;
    word        = '0;
    word[19:0]  = 20'(base);
    word[39:20] = 20'(member_base);
    word[49:40] = 10'(limit);
    word[53:50] = 4'(log2_size);
    word[55:54] = 2'(hash_sel);
    word[56]    = resilient;
    return word;
  endfunction

  function automatic logic [63:0] member_word(int unsigned target, int unsigned weight,
                                              int unsigned slot);
    logic [63:0] word;
    word        = '0;
    word[15:0]  = 16'(target);
    word[31:16] = 16'(weight);
    word[40:32] = 9'(slot);
    return word;
  endfunction

  task automatic expect_status(gbl_status_e want, string what);
    if (last_status != want) begin
      fail($sformatf("%s: status %s, expected %s", what, last_status.name(), want.name()));
    end
  endtask

  // Model-checked commands, run by the request server below
  task automatic execute_create(int unsigned level, int unsigned g, int unsigned base,
                                int unsigned member_base, int unsigned limit,
                                int unsigned log2_size, bit resilient, gbl_status_e want = StOk);
    gbl_group_t entry;
    send(OpGroupCreate, level, g, create_word(base, member_base, limit, log2_size, 1, resilient));
    expect_status(want, $sformatf("create %0d.%0d", level, g));
    if (want == StOk && last_status == StOk) begin
      entry              = '0;
      entry.valid        = 1'b1;
      entry.resilient    = resilient;
      entry.hash_sel     = HashCrc32High;
      entry.log2_size    = Log2SizeWidth'(log2_size);
      entry.bucket_base  = BucketPtrWidth'(base);
      entry.member_base  = BucketPtrWidth'(member_base);
      entry.member_limit = MemberLimitWidth'(limit);
      model_create(level, g, entry);
    end
  endtask

  task automatic execute_delete(int unsigned level, int unsigned g, gbl_status_e want = StOk);
    send(OpGroupDelete, level, g, '0);
    expect_status(want, $sformatf("delete %0d.%0d", level, g));
    if (want == StOk && last_status == StOk) begin
      m_group[level][g] = '0;
      m_unbal[level][g] = 1'b0;
    end
  endtask

  task automatic execute_add(int unsigned level, int unsigned g, int unsigned slot,
                             int unsigned target, int unsigned weight, gbl_status_e want = StOk);
    send(OpMemberAdd, level, g, member_word(target, weight, slot));
    if (want != StOk) begin
      expect_status(want, $sformatf("add %0d.%0d slot %0d", level, g, slot));
    end else begin
      m_read_bad = 1'b0;
      if (last_status inside {StOk, StParity}) model_add(level, g, slot, target, weight);
      expect_status(m_read_bad ? StParity : StOk, $sformatf("add %0d.%0d slot %0d", level, g, slot
                    ));
    end
  endtask

  task automatic execute_remove(int unsigned level, int unsigned g, int unsigned slot,
                                gbl_status_e want = StOk);
    send(OpMemberRemove, level, g, member_word(0, 0, slot));
    if (want != StOk) begin
      expect_status(want, $sformatf("remove %0d.%0d slot %0d", level, g, slot));
    end else begin
      m_read_bad = 1'b0;
      if (last_status inside {StOk, StParity}) model_remove(level, g, slot);
      expect_status(m_read_bad ? StParity : StOk, $sformatf(
                    "remove %0d.%0d slot %0d", level, g, slot));
    end
  endtask

  task automatic execute_weight(int unsigned level, int unsigned g, int unsigned slot,
                                int unsigned weight, gbl_status_e want = StOk);
    send(OpMemberWeight, level, g, member_word(0, weight, slot));
    if (want != StOk) begin
      expect_status(want, $sformatf("weight %0d.%0d slot %0d", level, g, slot));
    end else begin
      m_read_bad = 1'b0;
      if (last_status inside {StOk, StParity}) model_weight(level, g, slot, weight);
      expect_status(m_read_bad ? StParity : StOk, $sformatf(
                    "weight %0d.%0d slot %0d", level, g, slot));
    end
  endtask

  task automatic execute_swap(int unsigned level, int unsigned g, int unsigned base,
                              int unsigned log2_size, gbl_status_e want = StOk);
    logic [63:0] word;
    word        = '0;
    word[19:0]  = 20'(base);
    word[23:20] = 4'(log2_size);
    send(OpGroupSwap, level, g, word);
    expect_status(want, $sformatf("swap %0d.%0d", level, g));
    if (want == StOk && last_status == StOk) model_swap(level, g, base, log2_size);
  endtask

  task automatic execute_nexthop(int unsigned index, int unsigned port);
    gbl_nexthop_t hop;
    hop             = '0;
    hop.port        = PortIdWidth'(port);
    hop.rewrite_ptr = RewriteWidth'(index);
    poke(GrpNexthop, index, word_t'({^hop, hop}));
    m_port[index] = port;
  endtask

  // Optional trace of the engine's bucket accesses
  bit trace_on;

  always @(posedge clk) begin
    for (int tbl = 0; tbl < GroupTables; tbl++) begin
      if (trace_on && eng_gnt[tbl] && (tbl == GrpUndBucket || tbl == GrpOvlBucket)) begin
        $display("TRACE %0d t%0d %s %0d %h st %s off %0d cnt %0d fl %0d mode %0d slot %0d", cycle,
                 tbl, eng_req[tbl].we ? "W" : "R", eng_req[tbl].addr, eng_req[tbl].wdata[47:0],
                 u_dut.u_bucket.state_q.name(), u_dut.u_bucket.proc_offset_q,
                 u_dut.u_bucket.u_bucket_port.buf_count_q, u_dut.u_bucket.u_bucket_port.in_flight_q,
                 u_dut.u_bucket.mode_q, u_dut.u_bucket.slot_q);
      end
    end
    if (trace_on && eng_rsp[GrpOvlBucket].rvalid) begin
      $display("TRACE %0d rsp %h", cycle, eng_rsp[GrpOvlBucket].rdata[47:0]);
    end
  end

  // Down-bit writes seen at the port
  bit seen_down[int];
  int unsigned down_writes;

  always @(posedge clk) begin
    if (rst_n && down_wr.valid) begin
      seen_down[down_wr.group] = down_wr.down;
      down_writes++;
    end
  end

  task automatic check_down(int unsigned g);
    bit want;
    bit got;
    want = m_down.exists(g) ? m_down[g] : 1'b0;
    got  = seen_down.exists(g) ? seen_down[g] : 1'b0;
    if (want != got) fail($sformatf("down bit of group %0d is %0b, expected %0b", g, got, want));
  endtask

  // Parity reports seen at the port
  gbl_perr_t perr_log[$];

  always @(posedge clk) begin
    if (rst_n && perr.valid) perr_log.push_back(perr);
  end

  task automatic expect_perr(logic [TableIdWidth-1:0] tbl, int unsigned row);
    bit found;
    found = 1'b0;
    foreach (perr_log[i]) begin
      if (perr_log[i].table_id == tbl && perr_log[i].addr == MntAddrWidth'(row)) found = 1'b1;
    end
    if (!found) fail($sformatf("no parity report for table %0d row %0d", tbl, row));
    perr_log.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Reset and scenario helpers
  // ---------------------------------------------------------------------------

  task automatic reset_all();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.2ns;
    rst_n = 1'b1;
    init_tables();
    m_group[0].delete();
    m_group[1].delete();
    m_member[0].delete();
    m_member[1].delete();
    m_bucket[0].delete();
    m_bucket[1].delete();
    m_unbal[0].delete();
    m_unbal[1].delete();
    m_bad[0].delete();
    m_bad[1].delete();
    m_lost[0].delete();
    m_lost[1].delete();
    m_down.delete();
    seen_down.delete();
    m_port.delete();
    perr_log.delete();
    @(posedge clk);
    #0.1ns;
  endtask

  // Activity entries: idle ones get an old stamp, busy ones the current time
  task automatic execute_activity(int unsigned level, int unsigned row, bit idle);
    gbl_activity_t act;
    act.idle_mark = 1'b0;
    act.stamp     = idle ? act_time - idle_period - 15'd5 : act_time;
    poke(act_tbl(level), row, word_t'({^act, act}));
    m_idle[level][row] = idle;
    m_mark[level][row] = 1'b0;
  endtask

  task automatic execute_check_marks(int unsigned level, int unsigned g);
    gbl_group_t    grp;
    word_t         got;
    gbl_activity_t act;
    grp = mg(level, g);
    for (int b = 0; b < (1 << grp.log2_size); b++) begin
      got = peek(act_tbl(level), grp.bucket_base + b);
      act = gbl_activity_t'(got[$bits(gbl_activity_t)-1:0]);
      if (^got[$bits(gbl_activity_t):0]) fail($sformatf("activity %0d parity", b));
      if (act.idle_mark != m_mark[level][grp.bucket_base+b]) begin
        fail($sformatf(
             "activity %0d mark %0b, expected %0b",
             b,
             act.idle_mark,
             m_mark[level][grp.bucket_base+b]
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Request server
  // ---------------------------------------------------------------------------

  // The simulator inlines every task into the process that calls it, so the
  // commands and checks that tests call hundreds of times run in this one
  // process. A test hands one over and waits for it to finish.
  typedef enum int unsigned {
    ReqCreate,
    ReqDelete,
    ReqAdd,
    ReqRemove,
    ReqWeight,
    ReqSwap,
    ReqGroupCheck,
    ReqAllCheck,
    ReqScanPass,
    ReqMarksCheck,
    ReqNexthop,
    ReqActivity
  } request_e;

  request_e    req_kind;
  int unsigned req_level;
  int unsigned req_group;
  int unsigned req_arg            [5];
  gbl_status_e req_want;
  bit          req_pending = 1'b0;

  task automatic request(request_e kind, int unsigned level = 0, int unsigned g = 0,
                         int unsigned a = 0, int unsigned b = 0, int unsigned c = 0,
                         int unsigned d = 0, int unsigned e = 0, gbl_status_e want = StOk);
    req_kind    = kind;
    req_level   = level;
    req_group   = g;
    req_arg     = '{a, b, c, d, e};
    req_want    = want;
    req_pending = 1'b1;
    wait (!req_pending);
  endtask

  initial begin
    forever begin
      wait (req_pending);
      case (req_kind)
        ReqCreate: begin
          execute_create(req_level, req_group, req_arg[0], req_arg[1], req_arg[2], req_arg[3],
                         req_arg[4] != 0, req_want);
        end
        ReqDelete: execute_delete(req_level, req_group, req_want);
        ReqAdd: execute_add(req_level, req_group, req_arg[0], req_arg[1], req_arg[2], req_want);
        ReqRemove: execute_remove(req_level, req_group, req_arg[0], req_want);
        ReqWeight: execute_weight(req_level, req_group, req_arg[0], req_arg[1], req_want);
        ReqSwap: execute_swap(req_level, req_group, req_arg[0], req_arg[1], req_want);
        ReqGroupCheck: execute_check_group(req_level, req_group);
        ReqAllCheck: execute_check_all();
        ReqScanPass: execute_scan_pass(req_level, req_group);
        ReqMarksCheck: execute_check_marks(req_level, req_group);
        ReqNexthop: execute_nexthop(req_arg[0], req_arg[1]);
        default: execute_activity(req_level, req_arg[0], req_arg[1] != 0);
      endcase
      req_pending = 1'b0;
    end
  end

  task automatic do_create(int unsigned level, int unsigned g, int unsigned base,
                           int unsigned member_base, int unsigned limit, int unsigned log2_size,
                           bit resilient, gbl_status_e want = StOk);
    request(ReqCreate, level, g, base, member_base, limit, log2_size, resilient, want);
  endtask

  task automatic do_delete(int unsigned level, int unsigned g, gbl_status_e want = StOk);
    request(ReqDelete, level, g, 0, 0, 0, 0, 0, want);
  endtask

  task automatic do_add(int unsigned level, int unsigned g, int unsigned slot, int unsigned target,
                        int unsigned weight, gbl_status_e want = StOk);
    request(ReqAdd, level, g, slot, target, weight, 0, 0, want);
  endtask

  task automatic do_remove(int unsigned level, int unsigned g, int unsigned slot,
                           gbl_status_e want = StOk);
    request(ReqRemove, level, g, slot, 0, 0, 0, 0, want);
  endtask

  task automatic do_weight(int unsigned level, int unsigned g, int unsigned slot,
                           int unsigned weight, gbl_status_e want = StOk);
    request(ReqWeight, level, g, slot, weight, 0, 0, 0, want);
  endtask

  task automatic do_swap(int unsigned level, int unsigned g, int unsigned base,
                         int unsigned log2_size, gbl_status_e want = StOk);
    request(ReqSwap, level, g, base, log2_size, 0, 0, 0, want);
  endtask

  task automatic check_group(int unsigned level, int unsigned g);
    request(ReqGroupCheck, level, g);
  endtask

  task automatic check_all();
    request(ReqAllCheck);
  endtask

  task automatic model_scan_pass(int unsigned level, int unsigned g);
    request(ReqScanPass, level, g);
  endtask

  task automatic check_marks(int unsigned level, int unsigned g);
    request(ReqMarksCheck, level, g);
  endtask

  task automatic set_nexthop(int unsigned index, int unsigned port);
    request(ReqNexthop, 0, 0, index, port);
  endtask

  task automatic set_activity(int unsigned level, int unsigned row, bit idle);
    request(ReqActivity, level, 0, row, idle);
  endtask

  // Count of the scan's closed passes per level and group
  int unsigned pass_ends[2][int];

  logic scan_pass_level;
  int unsigned scan_pass_group;

  assign scan_pass_level = u_dut.u_control.scan_level_q;
  assign scan_pass_group = 32'(u_dut.u_control.u_walk.group_q[scan_pass_level]);

  always @(posedge clk) begin
    if (rst_n && u_dut.u_control.u_walk.pass_end) pass_ends[scan_pass_level][scan_pass_group]++;
  end

  task automatic run_scan(int unsigned level, int unsigned g, int unsigned passes,
                          int unsigned interval);
    int unsigned start;
    start          = pass_ends[level].exists(g) ? pass_ends[level][g] : 0;
    aging_interval = interval;
    waiting_for    = $sformatf("%0d aging passes over group %0d.%0d", passes, level, g);
    while ((pass_ends[level].exists(
        g
    ) ? pass_ends[level][g] : 0) < start + passes) begin
      @(posedge clk);
    end
    waiting_for = "";
    aging_interval = 0;
    repeat (200) @(posedge clk);
  endtask

  function automatic int unsigned model_unbalanced();
    int unsigned count;
    count = 0;
    for (int level = 0; level < 2; level++) begin
      foreach (m_unbal[level][g]) if (m_unbal[level][g]) count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  function automatic int unsigned rnd(int unsigned span);
    return $urandom % span;
  endfunction

  // Every error status of create and delete, and that errors change nothing
  task automatic test_create_delete();
    word_t saved;
    do_create(Und, 1, 0, 0, 4, GroupLog2Min, 1'b0);
    check_all();
    // The header holds 12 bits of group index, so a level with 4,096 groups
    // has no out-of-range index and the overlay level is used instead
    if (UnderlayGroups < 4096) begin
      do_create(Und, UnderlayGroups, 64, 64, 4, GroupLog2Min, 1'b0, StRange);
    end
    do_create(Ovl, OverlayGroups, 64, 64, 4, GroupLog2Min, 1'b0, StRange);
    do_create(Und, 2, 64, 64, 4, GroupLog2Min - 1, 1'b0, StRange);
    do_create(Und, 2, 64, 64, 4, GroupLog2Max + 1, 1'b0, StRange);
    do_create(Und, 2, UnderlayBuckets - (1 << GroupLog2Min) + 1, 64, 4, GroupLog2Min, 1'b0,
              StRange);
    do_create(Und, 2, 64, 64, 0, GroupLog2Min, 1'b0, StRange);
    do_create(Und, 2, 64, 64, MemberCount + 1, GroupLog2Min, 1'b0, StRange);
    do_create(Und, 2, 64, UnderlayBuckets - 2, 4, GroupLog2Min, 1'b0, StRange);
    do_create(Und, 2, 1, 64, 4, GroupLog2Min, 1'b0, StRange);
    do_create(Und, 2, 64, 2, 4, GroupLog2Min, 1'b0, StRange);
    do_create(Und, 1, 64, 64, 4, GroupLog2Min, 1'b0, StExists);
    do_create(Ovl, 1, 0, 0, 4, GroupLog2Min, 1'b1);
    do_delete(Und, 3, StNotFound);
    do_delete(Ovl, OverlayGroups, StRange);
    check_all();
    saved = peek(GrpUndGroup, 5);
    poke(GrpUndGroup, 5, saved ^ word_t'(1));
    perr_log.delete();
    do_create(Und, 5, 64, 64, 4, GroupLog2Min, 1'b0, StParity);
    expect_perr(TblUndGroup, 5);
    do_delete(Und, 5, StParity);
    expect_perr(TblUndGroup, 5);
    poke(GrpUndGroup, 5, saved);
    do_delete(Und, 1);
    do_create(Und, 2, 0, 0, 4, GroupLog2Min, 1'b1);
    do_add(Und, 2, 0, 7, 1);
    check_all();
    do_delete(Ovl, 1);
    check_all();
  endtask

  // Adds up to a full group, then removes with survivors checked
  task automatic add_remove_level(int unsigned level, bit resilient);
    int unsigned limit;
    int unsigned log2_size;
    int unsigned order[$];
    gbl_bucket_t prior[int];
    gbl_group_t grp;
    limit     = MemberCount;
    log2_size = (GroupLog2Max < 8) ? GroupLog2Max : 8;
    for (int n = 0; n < 64; n++) set_nexthop(n, rnd(4));
    do_create(level, 3, 1 << log2_size, 0, limit, log2_size, resilient);
    for (int s = 0; s < limit; s++) order.push_back(s);
    order.shuffle();
    foreach (order[i]) begin
      do_add(level, 3, order[i], (level == Ovl) ? rnd(UnderlayGroups) : rnd(64), 1 + rnd(5));
      check_group(level, 3);
      check_quota_sum(level, 3);
    end
    do_add(level, 3, 0, 1, 1, StExists);
    do_add(level, 3, limit, 1, 1, StRange);
    do_add(level, 3, 0, (level == Ovl) ? UnderlayGroups : NexthopCount, 1, StRange);
    order.shuffle();
    foreach (order[i]) begin
      grp = mg(level, 3);
      for (int b = 0; b < (1 << log2_size); b++) prior[b] = mb(level, grp.bucket_base + b);
      do_remove(level, 3, order[i]);
      for (int b = 0; b < (1 << log2_size); b++) begin
        if (prior[b].primary.valid && prior[b].primary.slot != order[i] && mb(
                level, grp.bucket_base + b
            ).primary != prior[b].primary) begin
          fail($sformatf("bucket %0d lost its surviving primary", b));
        end
      end
      check_group(level, 3);
      if (i == 0) do_remove(level, 3, order[i], StNotFound);
    end
    if (level == Und) check_down(3);
  endtask

  // Weight changes move no bucket
  task automatic test_weight();
    gbl_bucket_t prior[int];
    gbl_group_t  grp;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 4, 0, 32, 8, 6, 1'b1);
    for (int s = 0; s < 8; s++) do_add(Und, 4, s, s, 1 + s);
    grp = mg(Und, 4);
    for (int round = 0; round < 12; round++) begin
      for (int b = 0; b < 64; b++) prior[b] = mb(Und, grp.bucket_base + b);
      do_weight(Und, 4, rnd(8), rnd(9));
      for (int b = 0; b < 64; b++) begin
        if (mb(Und, grp.bucket_base + b) != prior[b]) fail("weight change moved a bucket");
      end
      check_group(Und, 4);
      check_quota_sum(Und, 4);
    end
    do_weight(Und, 4, 9, 1, StRange);
    do_remove(Und, 4, 2);
    do_weight(Und, 4, 2, 1, StNotFound);
    check_group(Und, 4);
  endtask

  // The specification's example and random weights
  task automatic test_quota();
    gbl_group_t  grp;
    int unsigned want[3];
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 6, 0, 0, 3, 4, 1'b0);
    do_add(Und, 6, 0, 1, 1);
    do_add(Und, 6, 1, 2, 1);
    do_add(Und, 6, 2, 3, 2);
    grp  = mg(Und, 6);
    want = '{4, 4, 8};
    for (int s = 0; s < 3; s++) begin
      if (member_of(peek_member(Und, grp.member_base + s)).quota != want[s]) begin
        fail($sformatf(
             "example quota of slot %0d is %0d, expected %0d",
             s,
             member_of(
                 peek_member(Und, grp.member_base + s)
             ).quota,
             want[s]
             ));
      end
    end
    check_group(Und, 6);
    do_create(Und, 7, 1 << GroupLog2Max, 64, MemberCount, GroupLog2Max, 1'b0);
    for (int s = 0; s < MemberCount; s += 1 + rnd(3)) do_add(Und, 7, s, rnd(8), 1 + rnd(65535));
    check_group(Und, 7);
    check_quota_sum(Und, 7);
    for (int round = 0; round < 6; round++) begin
      for (int s = 0; s < MemberCount; s++) begin
        if (mm(Und, 64 + s).valid && rnd(2) == 0) do_weight(Und, 7, s, rnd(65536));
      end
      check_group(Und, 7);
      check_quota_sum(Und, 7);
    end
  endtask

  // Plain swap to a new region, and its errors
  task automatic test_swap();
    for (int n = 0; n < 8; n++) set_nexthop(n, n % 3);
    do_create(Und, 8, 0, 0, 6, 5, 1'b0);
    for (int s = 0; s < 5; s++) do_add(Und, 8, s, s, 1 + s);
    do_create(Und, 9, 64, 16, 4, 4, 1'b0);
    do_swap(Und, 8, 128, 6);
    check_all();
    do_swap(Und, 8, 64, 4, StRange);
    do_swap(Und, 8, 128, 4, StRange);
    do_swap(Und, 8, 0, GroupLog2Max + 1, StRange);
    do_swap(Und, 10, 0, 4, StNotFound);
    do_swap(Und, 8, 0, 4);
    check_all();
    do_remove(Und, 8, 1);
    do_create(Und, 10, 128, 32, 4, 6, 1'b0);
    check_all();
  endtask

  // Raw write of a group entry with a member limit of zero, in the model too
  task automatic zero_member_limit(int unsigned level, int unsigned g);
    gbl_group_t entry;
    entry              = mg(level, g);
    entry.member_limit = '0;
    poke(grp_tbl(level), g, word_t'({^entry, entry}));
    m_group[level][g] = entry;
  endtask

  // A group left with a member limit of zero has no members: a swap or an add
  // is refused with status range and changes nothing, and a delete frees its
  // bucket region
  task automatic test_swap_zero_limit();
    for (int n = 0; n < 8; n++) set_nexthop(n, n % 3);
    do_create(Und, 2, 0, 0, 4, 4, 1'b0);
    do_add(Und, 2, 0, 1, 1);
    do_add(Und, 2, 1, 2, 3);
    zero_member_limit(Und, 2);
    do_swap(Und, 2, 16, 4, StRange);
    check_all();
    do_add(Und, 2, 0, 1, 1, StRange);
    check_all();
    do_delete(Und, 2);
    do_create(Und, 2, 0, 8, 4, 4, 1'b0);
    do_add(Und, 2, 0, 1, 1);
    check_all();
  endtask

  // Last member removed: down bit and ownerless buckets; an add takes them at once
  task automatic test_last_member();
    set_nexthop(3, 1);
    set_nexthop(4, 2);
    do_create(Und, 11, 0, 0, 4, 5, 1'b1);
    do_add(Und, 11, 1, 3, 5);
    check_down(11);
    do_add(Und, 11, 2, 4, 5);
    do_remove(Und, 11, 1);
    do_remove(Und, 11, 2);
    check_group(Und, 11);
    check_down(11);
    for (int b = 0; b < 32; b++) if (mb(Und, b).primary.valid) fail("bucket kept an owner");
    do_add(Und, 11, 3, 4, 2);
    check_group(Und, 11);
    check_down(11);
    do_create(Ovl, 2, 0, 0, 4, 4, 1'b1);
    do_add(Ovl, 2, 0, 11, 1);
    do_remove(Ovl, 2, 0);
    check_group(Ovl, 2);
  endtask

  // Aging: only idle buckets of members above quota move
  task automatic test_scan_idle();
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 12, 0, 0, 4, 6, 1'b1);
    do_add(Und, 12, 0, 0, 1);
    do_add(Und, 12, 1, 1, 1);
    for (int b = 0; b < 64; b++) set_activity(Und, b, rnd(2) == 0);
    do_add(Und, 12, 2, 2, 2);
    check_group(Und, 12);
    run_scan(Und, 12, 3, 1);
    model_scan_pass(Und, 12);
    model_scan_pass(Und, 12);
    check_group(Und, 12);
    check_marks(Und, 12);
    if (unbalanced != model_unbalanced()) begin
      fail($sformatf("AGING_UNBALANCED %0d, expected %0d", unbalanced, model_unbalanced()));
    end
  endtask

  // A weight increase with too few idle buckets stays unbalanced and counted
  task automatic test_scan_unbalanced();
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Ovl, 0, 0, 0, 4, 5, 1'b1);
    do_add(Ovl, 0, 0, 1, 1);
    do_add(Ovl, 0, 1, 2, 1);
    for (int b = 0; b < 32; b++) set_activity(Ovl, b, b < 4);
    do_weight(Ovl, 0, 1, 7);
    run_scan(Ovl, 0, 3, 2);
    model_scan_pass(Ovl, 0);
    model_scan_pass(Ovl, 0);
    check_group(Ovl, 0);
    check_marks(Ovl, 0);
    if (!m_unbal[Ovl][0]) fail("scenario should leave the group unbalanced");
    if (unbalanced != model_unbalanced()) begin
      fail($sformatf("AGING_UNBALANCED %0d, expected %0d", unbalanced, model_unbalanced()));
    end
    for (int b = 0; b < 32; b++) set_activity(Ovl, b, 1'b1);
    run_scan(Ovl, 0, 2, 1);
    model_scan_pass(Ovl, 0);
    model_scan_pass(Ovl, 0);
    check_group(Ovl, 0);
    if (unbalanced != model_unbalanced()) begin
      fail($sformatf(
           "AGING_UNBALANCED %0d after balancing, expected %0d", unbalanced, model_unbalanced()));
    end
  endtask

  // Scan accesses to the rows of a group that it must pass over
  localparam int unsigned ZeroTables[2] = '{GrpUndBucket, GrpUndActivity};

  bit          zero_watch = 1'b0;
  int unsigned zero_touches;

  always @(posedge clk) begin
    if (zero_watch && rst_n) begin
      foreach (ZeroTables[i]) begin
        if (eng_req[ZeroTables[i]].valid && eng_gnt[ZeroTables[i]] &&
            (eng_req[ZeroTables[i]].addr < MntAddrWidth'(16))) begin
          zero_touches++;
        end
      end
    end
  end

  // An aging scan passes over a resilient group left with a member limit of
  // zero, and keeps balancing the groups after it on both levels
  task automatic test_scan_zero_limit();
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 1, 0, 0, 4, 4, 1'b1);
    do_add(Und, 1, 0, 0, 1);
    do_add(Und, 1, 1, 1, 1);
    do_create(Und, 3, 64, 16, 4, 5, 1'b1);
    do_add(Und, 3, 0, 2, 1);
    do_add(Und, 3, 1, 3, 1);
    do_create(Ovl, 0, 0, 0, 4, 5, 1'b1);
    do_add(Ovl, 0, 0, 1, 1);
    do_add(Ovl, 0, 1, 2, 1);
    for (int b = 0; b < 16; b++) set_activity(Und, b, 1'b1);
    for (int b = 64; b < 96; b++) set_activity(Und, b, 1'b1);
    for (int b = 0; b < 32; b++) set_activity(Ovl, b, 1'b1);
    zero_member_limit(Und, 1);
    if (!model_above(Und, 3) || !model_above(Ovl, 0)) fail("groups should start unbalanced");

    zero_touches   = 0;
    zero_watch     = 1'b1;
    aging_interval = 1;
    waiting_for    = "three aging passes over groups 0.3 and 1.0";
    while (pass_count(Und, 3) < 3 || pass_count(Ovl, 0) < 3) @(posedge clk);
    waiting_for    = "";
    aging_interval = 0;
    repeat (200) @(posedge clk);
    zero_watch = 1'b0;

    if (zero_touches != 0) begin
      fail($sformatf("scan reached group 0.1's buckets %0d times", zero_touches));
    end
    if (pass_count(Und, 1) != 0) fail("scan ended a pass over group 0.1");
    model_scan_pass(Und, 3);
    model_scan_pass(Und, 3);
    model_scan_pass(Ovl, 0);
    model_scan_pass(Ovl, 0);
    check_all();
    check_marks(Und, 3);
    check_marks(Ovl, 0);
    if (m_unbal[Und][3] || m_unbal[Ovl][0]) fail("scenario should balance both groups");
    check_unbalanced("after the scan");
  endtask

  // A hit between the scan's activity read and its write cancels the step
  int unsigned hit_target;
  bit          hit_armed;
  bit          hit_repeat;
  bit          hit_done;

  always @(posedge clk) begin
    if (hit_armed && eng_req[GrpUndActivity].valid && !eng_req[GrpUndActivity].we &&
        eng_gnt[GrpUndActivity] && eng_req[GrpUndActivity].addr == MntAddrWidth'(hit_target)) begin
      hit_armed <= hit_repeat;
      repeat (3) @(posedge clk);
      inject_bucket[Und] <= BucketPtrWidth'(hit_target);
      inject_want[Und]   <= 1'b1;
      hit_done           <= 1'b1;
    end
  end

  task automatic test_scan_hit();
    gbl_bucket_t prior;
    word_t       act;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 13, 0, 0, 4, 4, 1'b1);
    do_add(Und, 13, 0, 0, 1);
    for (int b = 0; b < 16; b++) set_activity(Und, b, 1'b1);
    do_add(Und, 13, 1, 1, 1);
    // Slot 1 gets no bucket at once; the scan would move bucket 0 first
    hit_target = 0;
    prior      = mb(Und, 0);
    hit_done   = 1'b0;
    hit_armed  = 1'b1;
    run_scan(Und, 13, 3, 1);
    if (!hit_done) fail("hit was never injected");
    m_idle[Und][0] = 1'b0;
    model_scan_pass(Und, 13);
    model_scan_pass(Und, 13);
    if (mb(Und, 0).primary != prior.primary) fail("model moved the hit bucket");
    check_group(Und, 13);
    act = peek(GrpUndActivity, 0);
    if (activity_of(act).idle_mark) fail("hit bucket got the idle mark");
    check_marks(Und, 13);
  endtask

  // A hit on every visit of a bucket under lookup load: the move and the mark
  // never happen, but the backup is still repaired
  task automatic test_scan_hit_load();
    gbl_bucket_t prior;
    word_t       act;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 13, 0, 0, 4, 4, 1'b1);
    do_add(Und, 13, 0, 0, 1);
    for (int b = 0; b < 16; b++) set_activity(Und, b, 1'b1);
    do_add(Und, 13, 1, 1, 1);
    hit_target = 0;
    prior      = mb(Und, 0);
    hit_done   = 1'b0;
    hit_repeat = 1'b1;
    hit_armed  = 1'b1;
    busy_on    = 1'b1;
    run_scan(Und, 13, 1, 1);
    hit_repeat = 1'b0;
    hit_armed  = 1'b0;
    busy_on    = 1'b0;
    repeat (50) @(posedge clk);
    if (!hit_done) fail("hit was never injected");
    m_idle[Und][0] = 1'b0;
    model_scan_pass(Und, 13);
    if (mb(Und, 0).primary != prior.primary) fail("model moved the hit bucket");
    if (mb(Und, 0).backup == prior.backup) fail("scenario needs a backup repair on the hit bucket");
    check_group(Und, 13);
    act = peek(GrpUndActivity, 0);
    if (activity_of(act).idle_mark) fail("hit bucket got the idle mark");
    check_marks(Und, 13);
  endtask

  // A hit that falls while the scan's move or idle mark waits for its grant,
  // having lost the free clock to a raw read, cancels it as any earlier hit
  task automatic test_scan_hit_held();
    gbl_bucket_t prior;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);

    // A move: slot 1 is below quota and bucket 0 comes first
    do_create(Und, 13, 0, 0, 4, 4, 1'b1);
    do_add(Und, 13, 0, 0, 1);
    for (int b = 0; b < 16; b++) set_activity(Und, b, 1'b1);
    do_add(Und, 13, 1, 1, 1);
    prior                     = mb(Und, 0);
    steals                    = 0;
    steal_row                 = 0;
    steal_armed[GrpUndBucket] = 1'b1;
    run_scan(Und, 13, 3, 1);
    steal_armed = '0;
    if (steals != 1) fail($sformatf("%0d raw reads took the move's clock, expected 1", steals));
    m_idle[Und][0] = 1'b0;
    model_scan_pass(Und, 13);
    model_scan_pass(Und, 13);
    if (mb(Und, 0).primary != prior.primary) fail("model moved the hit bucket");
    if (mb(Und, 0).backup == prior.backup) fail("scenario needs a backup repair on the hit bucket");
    check_group(Und, 13);
    check_marks(Und, 13);

    // An idle mark: a group of one member, whose idle buckets only get marks
    do_create(Und, 14, 16, 16, 4, 4, 1'b1);
    do_add(Und, 14, 0, 2, 1);
    for (int b = 16; b < 32; b++) set_activity(Und, b, 1'b1);
    steals                      = 0;
    steal_row                   = 19;
    steal_armed[GrpUndActivity] = 1'b1;
    run_scan(Und, 14, 2, 1);
    steal_armed = '0;
    if (steals != 1) fail($sformatf("%0d raw reads took the mark's clock, expected 1", steals));
    m_idle[Und][19] = 1'b0;
    model_scan_pass(Und, 14);
    model_scan_pass(Und, 14);
    check_group(Und, 14);
    check_marks(Und, 14);
  endtask

  // The down bit of a group losing its last member is written before the
  // first bucket write of the remove
  longint down_cycle;
  longint first_write_cycle;
  bit     watch_remove;

  always @(posedge clk) begin
    if (watch_remove) begin
      if (down_wr.valid && down_wr.down && down_cycle < 0) down_cycle = cycle;
      if (eng_req[GrpUndBucket].valid && eng_req[GrpUndBucket].we && eng_gnt[GrpUndBucket] &&
          first_write_cycle < 0) begin
        first_write_cycle = cycle;
      end
    end
  end

  task automatic test_down_first();
    set_nexthop(3, 1);
    set_nexthop(4, 2);
    for (int round = 0; round < 2; round++) begin
      do_create(Und, 9 + round, 64 * round, 8 * round, 4, 6, round == 0);
      do_add(Und, 9 + round, 1, 3, 2);
      if (round == 1) begin
        do_add(Und, 9 + round, 2, 4, 1);
        do_remove(Und, 9 + round, 2);
      end
      busy_on           = round == 0;
      down_cycle        = -1;
      first_write_cycle = -1;
      watch_remove      = 1'b1;
      do_remove(Und, 9 + round, 1);
      watch_remove = 1'b0;
      busy_on      = 1'b0;
      if (down_cycle < 0) fail("no down write for the last member's remove");
      if (first_write_cycle < 0) fail("the last member's remove wrote no bucket");
      if (down_cycle >= first_write_cycle) begin
        fail($sformatf(
             "down bit written in clock %0d, first bucket write in clock %0d",
             down_cycle,
             first_write_cycle
             ));
      end
      check_group(Und, 9 + round);
      check_down(9 + round);
    end
  endtask

  // A next hop moved to another port is repaired by the scan
  task automatic test_scan_port();
    for (int n = 0; n < 8; n++) set_nexthop(n, n / 2);
    do_create(Und, 14, 0, 0, 4, 4, 1'b1);
    for (int s = 0; s < 4; s++) do_add(Und, 14, s, 2 * s, 1);
    for (int b = 0; b < 16; b++) set_activity(Und, b, 1'b0);
    set_nexthop(4, 0);
    set_nexthop(2, 0);
    run_scan(Und, 14, 2, 3);
    model_scan_pass(Und, 14);
    model_scan_pass(Und, 14);
    check_group(Und, 14);
    check_marks(Und, 14);
  endtask

  // Parity errors in member rows, next hops and buckets
  task automatic test_parity();
    word_t saved;
    gbl_group_t grp;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 15, 0, 0, 4, 4, 1'b1);
    do_add(Und, 15, 0, 0, 1);
    do_add(Und, 15, 1, 1, 1);
    grp   = mg(Und, 15);
    saved = peek_member(Und, 1);
    poke_member(Und, 1, saved ^ word_t'(2));
    perr_log.delete();
    do_add(Und, 15, 2, 2, 1, StParity);
    expect_perr(TblUndMember, 1);
    poke_member(Und, 1, saved);
    check_group(Und, 15);
    saved = peek(GrpNexthop, 3);
    poke(GrpNexthop, 3, saved ^ word_t'(4));
    do_add(Und, 15, 2, 3, 1, StParity);
    expect_perr(TblNexthopA, 3);
    poke(GrpNexthop, 3, saved);
    check_group(Und, 15);
    // A remove that reads a bad bucket of the removed member rewrites it as a
    // bucket without an owner, reports it, and completes
    if (!mb(Und, 5).primary.valid || mb(Und, 5).primary.slot != 0) begin
      fail("scenario expects bucket 5 on slot 0");
    end
    spoil_bucket(Und, 5);
    do_remove(Und, 15, 0);
    expect_perr(TblUndBucket, 5);
    check_group(Und, 15);

    // An add over a bad bucket of a member that stays: the bucket goes by
    // rule A and its owner's count keeps the lost bucket
    spoil_bucket(Und, 9);
    do_add(Und, 15, 2, 2, 1);
    expect_perr(TblUndBucket, 9);
    check_group(Und, 15);
    if (!mb(Und, 9).primary.valid || mb(Und, 9).primary.slot != 2) begin
      fail("scenario expects bucket 9 to go to slot 2");
    end

    // A remove over a bad bucket of another member, and a weight change over
    // one, in a resilient group under the busy pattern
    spoil_bucket(Und, 3);
    busy_on = 1'b1;
    do_remove(Und, 15, 2);
    expect_perr(TblUndBucket, 3);
    check_group(Und, 15);
    do_add(Und, 15, 0, 0, 1);
    spoil_bucket(Und, 12);
    do_weight(Und, 15, 0, 3);
    expect_perr(TblUndBucket, 12);
    busy_on = 1'b0;
    check_group(Und, 15);

    // A weight change that keeps every quota finds no member below quota, so
    // its pass reads no bucket and leaves a bad word as it is, unreported.
    // A swap then rebuilds the group.
    do_create(Und, 16, 128, 16, 2, 4, 1'b1);
    do_add(Und, 16, 0, 4, 1);
    saved = peek(bkt_tbl(Und), 135);
    spoil_bucket(Und, 135);
    do_weight(Und, 16, 0, 5);
    if (perr_log.size() != 0) fail("a weight change that keeps every quota reported parity");
    if (peek(bkt_tbl(Und), 135) != (saved ^ word_t'(8))) begin
      fail("a weight change that keeps every quota rewrote its bad bucket");
    end
    do_swap(Und, 16, 160, 4);
    check_group(Und, 16);
  endtask

  task automatic spoil_bucket(int unsigned level, int unsigned row);
    word_t word;
    word = peek(bkt_tbl(level), row);
    poke(bkt_tbl(level), row, word ^ word_t'(8));
    m_bad[level][row] = 1'b1;
    perr_log.delete();
  endtask

  // Random commands against the model under the busy pattern
  task automatic random_rounds(int unsigned rounds);
    int unsigned level;
    int unsigned g;
    int unsigned s;
    gbl_group_t  grp;
    for (int n = 0; n < 32; n++) set_nexthop(n, rnd(6));
    busy_on = 1'b1;
    for (int g0 = 0; g0 < 4; g0++) begin
      do_create(Und, g0, g0 * 64, g0 * MemberCount, 1 + rnd(MemberCount), 4 + rnd(3), rnd(2));
      do_create(Ovl, g0, g0 * 64, g0 * MemberCount, 1 + rnd(MemberCount), 4 + rnd(3), rnd(2));
    end
    for (int round = 0; round < rounds; round++) begin
      level = rnd(2);
      g     = rnd(4);
      grp   = mg(level, g);
      s     = rnd(grp.member_limit);
      case (rnd(
          6
      ))
        0, 1: begin
          if (!mm(level, grp.member_base + s).valid) begin
            do_add(level, g, s, (level == Ovl) ? rnd(UnderlayGroups) : rnd(32), rnd(20));
          end else begin
            do_add(level, g, s, 1, 1, StExists);
          end
        end
        2: begin
          if (mm(level, grp.member_base + s).valid) do_remove(level, g, s);
          else do_remove(level, g, s, StNotFound);
        end
        3: begin
          if (mm(level, grp.member_base + s).valid) do_weight(level, g, s, rnd(20));
          else do_weight(level, g, s, 3, StNotFound);
        end
        4: begin
          if (rnd(3) == 0) set_nexthop(rnd(32), rnd(6));
        end
        default: begin
          if (!grp.resilient) begin
            do_swap(level, g, (grp.bucket_base >= 256) ? g * 64 : 256 + g * 64, grp.log2_size);
          end
        end
      endcase
      check_group(level, g);
      if (level == Und) check_down(g);
    end
    busy_on = 1'b0;
    check_all();
  endtask

  // Remove bound on a 4096-bucket group under the one-in-16 pattern. The group
  // is plain and filled by a swap, so the removed member owns its share and is
  // the backup of the others, which makes every bucket a write.
  task automatic remove_bound_members(int unsigned members);
    longint bound;
    int unsigned log2_size;
    log2_size = GroupLog2Max;
    for (int n = 0; n < 64; n++) set_nexthop(n, n % 7);
    do_create(Und, 0, 0, 0, members, log2_size, 1'b0);
    for (int s = 0; s < members; s++) do_add(Und, 0, s, s % 64, 1);
    do_swap(Und, 0, 1 << log2_size, log2_size);
    check_group(Und, 0);
    busy_on = 1'b1;
    do_remove(Und, 0, members / 2);
    busy_on = 1'b0;
    bound   = 96 * (longint'(1) << log2_size) + 64 * members + 1024;
    $display("REMOVE_BOUND size %0d members %0d clocks %0d bound %0d", 1 << log2_size, members,
             last_cycles, bound);
    if (last_cycles > bound) fail("member remove exceeded its bound");
    check_group(Und, 0);
  endtask

  // Members after the first written straight into the member table, as the
  // model has them after adds in slot order. An add to a group of every member
  // row takes thousands of clocks, and the test needs only the rows.
  task automatic load_members(int unsigned level, int unsigned g, int unsigned members);
    gbl_group_t  grp;
    gbl_member_t row;
    grp = mg(level, g);
    do_add(level, g, 0, 0, 1);
    for (int s = 1; s < members; s++) begin
      row                                = '0;
      row.valid                          = 1'b1;
      row.target                         = 16'(s % 8);
      row.weight                         = 16'd1;
      m_member[level][grp.member_base+s] = row;
    end
    model_quotas(level, g, grp.log2_size);
    model_alts(level, g);
    for (int s = 0; s < members; s++) begin
      row = mm(level, grp.member_base + s);
      poke_member(level, grp.member_base + s, word_t'({^row, row}));
    end
  endtask

  // A member remove that arrives while the scan opens a group of every member
  // row, under lookup load, still meets the remove bound of its own group
  task automatic test_remove_open();
    longint bound;
    longint sent;
    longint took;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 20, 0, 0, MemberCount, GroupLog2Min, 1'b1);
    load_members(Und, 20, MemberCount);
    check_group(Und, 20);
    do_create(Und, 21, 1024, 1024, 4, GroupLog2Min, 1'b0);
    do_add(Und, 21, 0, 1, 1);
    do_add(Und, 21, 1, 2, 1);
    busy_on        = 1'b1;
    aging_interval = 1;
    waiting_for    = "the scan to open the large group";
    while (u_dut.u_control.state_q.name() != "SQuota") @(posedge clk);
    waiting_for = "";
    sent = cycle;
    do_remove(Und, 21, 0);
    took           = cycle - sent;
    aging_interval = 0;
    busy_on        = 1'b0;
    bound          = 96 * (longint'(1) << GroupLog2Min) + 64 * 4 + 1024;
    $display("REMOVE_OPEN members %0d clocks %0d bound %0d", MemberCount, took, bound);
    if (took > bound) begin
      fail($sformatf(
           "member remove took %0d clocks behind the scan's opening, bound %0d", took, bound));
    end
    repeat (200) @(posedge clk);
    check_group(Und, 21);
  endtask

  // The scan stopped in the middle of a group and started again moves the
  // buckets that went idle while it was stopped
  task automatic test_scan_restart();
    localparam int unsigned Base = 64;
    int unsigned stop_offset;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 5, Base, 0, 4, 6, 1'b1);
    do_add(Und, 5, 0, 1, 1);
    do_add(Und, 5, 1, 2, 0);
    for (int b = 0; b < 64; b++) set_activity(Und, Base + b, b < 8);
    do_weight(Und, 5, 1, 3);
    run_scan(Und, 5, 2, 1);
    model_scan_pass(Und, 5);
    model_scan_pass(Und, 5);
    check_group(Und, 5);
    check_marks(Und, 5);
    if (mm(Und, 1).count != 8) fail("scenario expects 8 buckets moved before the stop");
    if (unbalanced != model_unbalanced()) begin
      fail($sformatf("AGING_UNBALANCED %0d, expected %0d", unbalanced, model_unbalanced()));
    end

    // Stop with the group open, part of the way through its buckets
    stop_offset    = 8 + rnd(48);
    aging_interval = 1;
    waiting_for    = $sformatf("the scan to reach offset %0d", stop_offset);
    while (!(u_dut.u_control.u_walk.open_q[Und] &&
             32'(u_dut.u_control.u_walk.offset_q[Und]) == stop_offset)) begin
      @(posedge clk);
    end
    waiting_for = "";
    aging_interval = 0;
    repeat (200) @(posedge clk);
    check_group(Und, 5);

    // Forty more buckets go idle while the scan is stopped. The first pass
    // end after the restart closes the part-way pass, and two full passes
    // follow, so every bucket moved is visited again and marked.
    for (int b = 8; b < 48; b++) set_activity(Und, Base + b, 1'b1);
    run_scan(Und, 5, 3, 1);
    model_scan_pass(Und, 5);
    model_scan_pass(Und, 5);
    check_group(Und, 5);
    check_marks(Und, 5);
    if (mm(Und, 0).count != 16 || mm(Und, 1).count != 48) begin
      fail($sformatf(
           "model counts %0d and %0d, expected 16 and 48", mm(Und, 0).count, mm(Und, 1).count));
    end
    if (unbalanced != model_unbalanced()) begin
      fail($sformatf(
           "AGING_UNBALANCED %0d after the restart, expected %0d", unbalanced, model_unbalanced()));
    end
  endtask

  // Two visits of the scan to one level are at least AGING_INTERVAL clocks
  // apart, also while short and long commands keep the engine busy. Steps are
  // taken from the sequencer, and bucket visits from the activity reads.
  bit          pace_on;
  longint      pace_last  [2][2];
  longint      pace_min   [2][2];
  int unsigned pace_visits[2][2];

  task automatic pace_note(int unsigned kind, int unsigned level);
    if (pace_last[kind][level] >= 0 && (pace_min[kind][level] < 0 ||
                                        cycle - pace_last[kind][level] < pace_min[kind][level]))
    begin
      pace_min[kind][level] = cycle - pace_last[kind][level];
    end
    pace_last[kind][level] = cycle;
    pace_visits[kind][level]++;
  endtask

  always @(posedge clk) begin
    if (pace_on) begin
      if (u_dut.u_control.scan_take) pace_note(0, u_dut.u_control.scan_level_next);
      for (int level = 0; level < 2; level++) begin
        int unsigned tbl;
        tbl = act_tbl(level);
        if (eng_req[tbl].valid && !eng_req[tbl].we && eng_gnt[tbl]) pace_note(1, level);
      end
    end
  end

  task automatic test_scan_pace();
    int unsigned intervals[4];
    int unsigned pick;
    intervals = '{5, 17, 37, 64};
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 3, 0, 0, 4, 4, 1'b1);
    do_create(Ovl, 3, 0, 0, 4, 4, 1'b1);
    for (int s = 0; s < 3; s++) begin
      do_add(Und, 3, s, s, 1);
      do_add(Ovl, 3, s, s, 1);
    end
    do_create(Und, 7, 64, 64, 8, 5, 1'b0);
    for (int s = 0; s < 4; s++) do_add(Und, 7, s, s, 1 + s);
    foreach (intervals[i]) begin
      pace_last      = '{'{-1, -1}, '{-1, -1}};
      pace_min       = '{'{-1, -1}, '{-1, -1}};
      pace_visits    = '{'{0, 0}, '{0, 0}};
      aging_interval = intervals[i];
      pace_on        = 1'b1;
      for (int round = 0; round < 150; round++) begin
        pick = rnd(4);
        case (pick)
          0: do_delete(Und, 9 + rnd(4), StNotFound);
          1: do_weight(Und, 7, rnd(4), 1 + rnd(5));
          2: do_remove(Ovl, 3, 3, StNotFound);
          default: repeat (rnd(3 * intervals[i])) @(posedge clk);
        endcase
      end
      pace_on        = 1'b0;
      aging_interval = 0;
      repeat (200) @(posedge clk);
      for (int kind = 0; kind < 2; kind++) begin
        for (int level = 0; level < 2; level++) begin
          $display("SCAN_PACE interval %0d %s level %0d count %0d closest %0d", intervals[i],
                   (kind == 0) ? "steps" : "bucket visits", level, pace_visits[kind][level],
                   pace_min[kind][level]);
          if (kind == 0 && pace_visits[kind][level] < 20) begin
            fail($sformatf("level %0d took only %0d steps", level, pace_visits[kind][level]));
          end
          if (pace_min[kind][level] >= 0 && pace_min[kind][level] < intervals[i]) begin
            fail($sformatf(
                 "level %0d %s %0d clocks apart, interval %0d",
                 level,
                 (kind == 0) ? "steps" : "bucket visits",
                 pace_min[kind][level],
                 intervals[i]
                 ));
          end
        end
      end
    end
  endtask

  // Openings of underlay group 20 by the scan
  int unsigned stream_opens;
  logic        stream_open_prev;

  always @(posedge clk) begin
    stream_open_prev <= u_dut.u_control.u_walk.open_q[Und];
    if (u_dut.u_control.u_walk.open_q[Und] && !stream_open_prev &&
        u_dut.u_control.u_walk.group_q[Und] == 20) begin
      stream_opens++;
    end
  end

  // A steady stream of commands, each kept waiting by the scan, still lets the
  // scan open a group of every member row. The bound is 200,000 clocks, in
  // which the stream sends over a thousand commands.
  task automatic test_scan_stream();
    localparam longint Bound = 200_000;
    longint      start;
    int unsigned commands;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 20, 0, 0, MemberCount, GroupLog2Min, 1'b1);
    load_members(Und, 20, MemberCount);
    stream_opens   = 0;
    commands       = 0;
    aging_interval = 1;
    start          = cycle;
    while (stream_opens == 0 && cycle - start < Bound) begin
      do_delete(Und, 30, StNotFound);
      commands++;
    end
    aging_interval = 0;
    $display("SCAN_STREAM members %0d commands %0d clocks %0d openings %0d", MemberCount, commands,
             cycle - start, stream_opens);
    if (stream_opens == 0) begin
      fail($sformatf("the scan never opened the group in %0d clocks of commands", Bound));
    end
  endtask

  // Swaps of the scanned group one after another, then deletes and creates of
  // it, under the overlay scan. No such command sends the scan back, so the
  // swapped group's pass ends and the scan reaches the group after it within
  // two passes of the level, at one step of the level for every two commands.
  // The steps of a pass are a group read per group index, and for each open
  // group its bucket visits and at most member_limit / 4 + 5 turns of its
  // opening.
  task automatic test_scan_entry_stream();
    int unsigned pass_steps;
    int unsigned bound;
    int unsigned commands;
    int unsigned first_start;
    int unsigned next_start;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Ovl, 4, 0, 0, 4, 4, 1'b1);
    for (int s = 0; s < 3; s++) do_add(Ovl, 4, s, s, 1);
    do_create(Ovl, 6, 256, 8, 4, 4, 1'b1);
    for (int s = 0; s < 2; s++) do_add(Ovl, 6, s, 4 + s, 1);
    do_swap(Ovl, 6, 512, 4);
    pass_steps = OverlayGroups + 2 * (64 + 4 / 4 + 5);
    bound = 4 * pass_steps + 2;

    // Swaps between two regions, of 16 or 64 buckets
    first_start = pass_ends[Ovl].exists(4) ? pass_ends[Ovl][4] : 0;
    next_start = pass_ends[Ovl].exists(6) ? pass_ends[Ovl][6] : 0;
    commands = 0;
    aging_interval = 1;
    while (commands < bound && (pass_ends[Ovl][4] == first_start ||
                                pass_ends[Ovl][6] == next_start)) begin
      do_swap(Ovl, 4, (commands % 2 == 0) ? 64 : 0, (commands % 3 == 0) ? 6 : 4);
      commands++;
    end
    $display("SCAN_ENTRY_STREAM swaps %0d bound %0d", commands, bound);
    if (pass_ends[Ovl][4] == first_start || pass_ends[Ovl][6] == next_start) begin
      fail($sformatf("swaps of a group kept the scan from ending passes within %0d commands", bound
           ));
    end

    // Deletes and creates, each create followed by its members
    next_start = pass_ends[Ovl][6];
    commands   = 0;
    while (commands < bound && pass_ends[Ovl][6] == next_start) begin
      do_delete(Ovl, 4);
      do_create(Ovl, 4, 64 * (commands % 2), 0, 4, 4, 1'b1);
      for (int s = 0; s < 3; s++) do_add(Ovl, 4, s, s, 1);
      commands += 5;
    end
    aging_interval = 0;
    $display("SCAN_ENTRY_STREAM deletes and creates %0d bound %0d", commands, bound);
    if (pass_ends[Ovl][6] == next_start) begin
      fail($sformatf(
           "deletes and creates of a group kept the scan from the next group within %0d commands",
           bound
           ));
    end
    repeat (200) @(posedge clk);
    do_swap(Ovl, 4, 1024, 4);
    check_group(Ovl, 4);
    check_group(Ovl, 6);
  endtask

  // A hit in the clock before the scan's move or idle mark is offered, in the
  // clock it is first offered (and would be granted), and in the clock after
  // its grant. The first two cancel the move and the mark, the last comes too
  // late. One pass is run, so the hit, which stamps no activity entry here,
  // matters only to that pass.
  task automatic scan_hit_timed_round(report_time_e when, bit mark);
    gbl_bucket_t prior;
    int unsigned g;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    if (!mark) begin
      // Slot 1 is below quota and bucket 0 is the first to move
      g = 13;
      do_create(Und, g, 0, 0, 4, 4, 1'b1);
      do_add(Und, g, 0, 0, 1);
      for (int b = 0; b < 16; b++) set_activity(Und, b, 1'b1);
      do_add(Und, g, 1, 1, 1);
      report_row = 0;
    end else begin
      // One member, so idle buckets only get marks
      g = 14;
      do_create(Und, g, 16, 16, 4, 4, 1'b1);
      do_add(Und, g, 0, 2, 1);
      for (int b = 16; b < 32; b++) set_activity(Und, b, 1'b1);
      report_row = 19;
    end
    prior        = mb(Und, report_row);
    reports      = 0;
    report_mark  = mark;
    report_time  = when;
    report_armed = 1'b1;
    run_scan(Und, g, 1, 1);
    report_armed = 1'b0;
    if (reports != 1) begin
      fail($sformatf(
           "%s hit on %s reported %0d times, expected 1",
           when.name(),
           mark ? "a mark" : "a move",
           reports
           ));
    end
    if (when != TimeAfter) m_idle[Und][report_row] = 1'b0;
    model_scan_pass(Und, g);
    if (!mark && ((mb(Und, report_row).primary != prior.primary) != (when == TimeAfter))) begin
      fail("model and scenario disagree on the move of the hit bucket");
    end
    check_group(Und, g);
    check_marks(Und, g);
  endtask

  task automatic test_scan_hit_timed();
    report_time_e when;
    for (int mark = 0; mark < 2; mark++) begin
      for (int step = 0; step < 3; step++) begin
        when = report_time_e'(step);
        if (mark != 0 || step != 0) reset_all();
        scan_hit_timed_round(when, mark != 0);
        $display("SCAN_HIT_TIMED %s %s errors %0d", when.name(), (mark != 0) ? "mark" : "move",
                 errors);
      end
    end
  endtask

  // Member commands on other groups, each kept waiting by the scan, neither
  // close the scan's group nor keep it from opening. The scan first opens a
  // group of every member row on its own and ends a pass over it. It then
  // passes a second such group while weight writes that leave every quota as
  // it was also go to that group, whose rows they rewrite as an opening would.
  longint      member_stream_wait;
  longint      member_stream_wait_max;
  int unsigned member_stream_yields;
  int unsigned member_stream_adoptions;
  int unsigned member_stream_drops;

  always @(posedge clk) begin
    if (!cmd_valid || cmd_ready) member_stream_wait <= 0;
    else member_stream_wait <= member_stream_wait + 1;
    if (member_stream_wait > member_stream_wait_max) member_stream_wait_max = member_stream_wait;
    if (rst_n && u_dut.u_control.state_q.name() == "SQuota" && u_dut.u_control.scan_yield &&
        u_dut.u_control.scan_quota_quiet_i) begin
      member_stream_yields++;
    end
    if (rst_n && u_dut.u_control.u_walk.cmd_adopt) member_stream_adoptions++;
    if (rst_n && u_dut.u_control.scan_quota_drop_o) member_stream_drops++;
  end

  function automatic int unsigned pass_count(int unsigned level, int unsigned g);
    return pass_ends[level].exists(g) ? pass_ends[level][g] : 0;
  endfunction

  task automatic test_scan_member_stream();
    localparam longint Bound = 200_000;
    longint      start;
    int unsigned commands;
    int unsigned s;
    bit          opening;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 20, 0, 0, MemberCount, GroupLog2Min, 1'b1);
    load_members(Und, 20, MemberCount);
    do_create(Und, 22, 32, MemberCount, MemberCount, GroupLog2Min, 1'b1);
    load_members(Und, 22, MemberCount);
    for (int b = 0; b < 48; b++) set_activity(Und, b, 1'b1);
    do_create(Und, 21, 1024, 2 * MemberCount, 4, GroupLog2Min, 1'b0);
    for (int slot = 0; slot < 4; slot++) do_add(Und, 21, slot, slot, 1);
    check_all();

    // Member commands on group 21 only
    member_stream_yields    = 0;
    member_stream_adoptions = 0;
    member_stream_drops     = 0;
    aging_interval          = 1;
    member_stream_wait_max  = 0;
    commands                = 0;
    start                   = cycle;
    while (pass_count(
        Und, 20
    ) == 0 && cycle - start < Bound) begin
      s = rnd(4);
      if (rnd(3) == 0) begin
        do_remove(Und, 21, s);
        do_add(Und, 21, s, s, 1 + rnd(4));
        commands++;
      end else begin
        do_weight(Und, 21, s, 1 + rnd(4));
      end
      commands++;
    end
    $display("SCAN_MEMBER_STREAM other group: members %0d commands %0d clocks %0d passes %0d",
             MemberCount, commands, cycle - start, pass_count(Und, 20));
    $display("SCAN_MEMBER_STREAM other group: openings set aside %0d", member_stream_yields);
    if (pass_count(Und, 20) == 0) begin
      fail($sformatf("the scan never ended a pass over group 20 in %0d clocks of commands", Bound));
    end

    // Commands on group 21 until the scan's opening of group 22 has been set
    // aside, then on group 21 and on group 22 in turn
    commands = 0;
    opening  = 1'b0;
    start    = cycle;
    while (pass_count(
        Und, 22
    ) == 0 && cycle - start < Bound) begin
      if (!opening || commands % 2 == 0) do_weight(Und, 21, rnd(4), 1 + rnd(4));
      else do_weight(Und, 22, rnd(MemberCount), 1);
      commands++;
      if (u_dut.u_control.u_walk.busy_q && u_dut.u_control.u_walk.group_q[Und] == 22) begin
        opening = 1'b1;
      end
    end
    aging_interval = 0;
    $display("SCAN_MEMBER_STREAM own group: commands %0d clocks %0d passes %0d", commands,
             cycle - start, pass_count(Und, 22));
    $display("SCAN_MEMBER_STREAM in all: openings set aside %0d, adopted %0d, dropped %0d",
             member_stream_yields, member_stream_adoptions, member_stream_drops);
    $display("SCAN_MEMBER_STREAM longest command wait %0d clocks", member_stream_wait_max);
    if (pass_count(Und, 22) == 0) begin
      fail($sformatf("the scan never ended a pass over group 22 in %0d clocks of commands", Bound));
    end
    if (member_stream_drops == 0) fail("no command dropped an opening of group 22");
    repeat (200) @(posedge clk);
    model_scan_pass(Und, 20);
    model_scan_pass(Und, 22);
    check_all();
    check_marks(Und, 20);
    check_marks(Und, 22);
  endtask

  // A swap that leaves the scanned group no larger than the scan's offset.
  // The group has 64 buckets and ends a first pass unbalanced, and once the
  // scan of its second pass has read bucket 20 it is swapped to 16 buckets.
  // That pass must then end at the level's next step without a visit, and
  // balanced, since a swap rebuilds every count. The next pass visits the
  // new region only, in ascending order.
  localparam int unsigned SwapEndOld = 0;
  localparam int unsigned SwapEndNew = 64;
  localparam int unsigned SwapEndLog2 = 4;
  localparam int unsigned SwapEndSeen = 20;

  // Overlay activity reads, which only the scan makes
  bit          ovl_reads_on;
  int unsigned ovl_reads    [$];

  always @(posedge clk) begin
    if (ovl_reads_on && eng_req[GrpOvlActivity].valid && !eng_req[GrpOvlActivity].we &&
        eng_gnt[GrpOvlActivity]) begin
      ovl_reads.push_back(int'(eng_req[GrpOvlActivity].addr));
    end
  end

  function automatic bit model_above(int unsigned level, int unsigned g);
    gbl_group_t  grp;
    gbl_member_t row;
    grp = mg(level, g);
    for (int s = 0; s < grp.member_limit; s++) begin
      row = mm(level, grp.member_base + s);
      if (row.valid && row.count > row.quota) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_unbalanced(string when);
    if (unbalanced != model_unbalanced()) begin
      fail($sformatf("AGING_UNBALANCED %0d %s, expected %0d", unbalanced, when, model_unbalanced()
           ));
    end
  endtask

  task automatic test_scan_swap_end();
    int unsigned passes;
    bit          seen;
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Ovl, 0, SwapEndOld, 0, 4, 6, 1'b1);
    do_add(Ovl, 0, 0, 0, 1);
    do_add(Ovl, 0, 1, 1, 1);
    for (int b = 0; b < 64; b++) set_activity(Ovl, SwapEndOld + b, 1'b0);
    for (int b = 0; b < 16; b++) set_activity(Ovl, SwapEndNew + b, b % 3 == 0);

    // No bucket is idle, so slot 0 stays above its new quota
    do_weight(Ovl, 0, 1, 3);
    run_scan(Ovl, 0, 1, 2);
    model_scan_pass(Ovl, 0);
    if (!m_unbal[Ovl][0]) fail("scenario needs the first pass to end unbalanced");
    check_group(Ovl, 0);
    check_unbalanced("after the first pass");

    // Second pass up to bucket 20, then the swap
    ovl_reads.delete();
    ovl_reads_on   = 1'b1;
    passes         = pass_count(Ovl, 0);
    aging_interval = 4;
    waiting_for    = $sformatf("the scan's read of bucket %0d", SwapEndSeen);
    seen           = 1'b0;
    while (!seen) begin
      @(posedge clk);
      foreach (ovl_reads[i]) if (ovl_reads[i] == SwapEndOld + SwapEndSeen) seen = 1'b1;
    end
    waiting_for = "";
    if (pass_count(Ovl, 0) != passes) fail("the second pass ended before the swap");
    do_swap(Ovl, 0, SwapEndNew, SwapEndLog2);
    ovl_reads.delete();
    if (last_status != StOk) fail("scenario needs the swap to complete");
    check_group(Ovl, 0);
    if (m_unbal[Ovl][0] == model_above(Ovl, 0)) begin
      fail("scenario needs the swap to balance the group");
    end

    // The pass ends without another visit
    run_scan(Ovl, 0, 1, 4);
    if (ovl_reads.size() != 0) begin
      fail($sformatf(
           "the scan read activity row %0d after a swap left its offset beyond the group",
           ovl_reads[0]
           ));
    end
    m_unbal[Ovl][0] = model_above(Ovl, 0);
    check_unbalanced("after the swapped group's pass");
    check_group(Ovl, 0);

    // A full pass over the new region
    ovl_reads.delete();
    run_scan(Ovl, 0, 1, 2);
    ovl_reads_on = 1'b0;
    if (ovl_reads.size() != (1 << SwapEndLog2)) begin
      fail($sformatf(
           "the pass over the new region read %0d activity rows, expected %0d",
           ovl_reads.size(),
           1 << SwapEndLog2
           ));
    end
    foreach (ovl_reads[i]) begin
      if (ovl_reads[i] != SwapEndNew + i) begin
        fail($sformatf(
             "visit %0d of the new region read row %0d, expected %0d",
             i,
             ovl_reads[i],
             SwapEndNew + i
             ));
      end
    end
    model_scan_pass(Ovl, 0);
    check_group(Ovl, 0);
    check_marks(Ovl, 0);
    check_unbalanced("after the pass over the new region");
  endtask

  // Reset in the middle of a command, then a clean start
  task automatic test_reset_mid();
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 1, 0, 0, 8, 8, 1'b1);
    for (int s = 0; s < 8; s++) do_add(Und, 1, s, s, 1);
    busy_on = 1'b1;
    fork
      send(OpMemberRemove, Und, 1, member_word(0, 0, 3));
      begin
        repeat (200 + rnd(400)) @(posedge clk);
      end
    join_any
    disable fork;
    cmd_valid = 1'b0;
    busy_on   = 1'b0;
    reset_all();
    if (cpl_valid) fail("completion valid after reset");
    for (int n = 0; n < 8; n++) set_nexthop(n, n);
    do_create(Und, 1, 0, 0, 8, 8, 1'b1);
    for (int s = 0; s < 4; s++) do_add(Und, 1, s, s, 1);
    do_remove(Und, 1, 2);
    check_all();
  endtask

  task automatic test_add_remove();
    add_remove_level(Und, 1'b1);
    add_remove_level(Ovl, 1'b0);
  endtask

  task automatic test_random();
    random_rounds(150);
  endtask

  task automatic test_remove_bound();
    remove_bound_members(2);
    reset_all();
    remove_bound_members(64);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  `GBL_TB_TEST(create_delete)
  `GBL_TB_TEST(add_remove)
  `GBL_TB_TEST(weight)
  `GBL_TB_TEST(quota)
  `GBL_TB_TEST(swap)
  `GBL_TB_TEST(swap_zero_limit)
  `GBL_TB_TEST(scan_zero_limit)
  `GBL_TB_TEST(last_member)
  `GBL_TB_TEST(scan_idle)
  `GBL_TB_TEST(scan_unbalanced)
  `GBL_TB_TEST(scan_hit)
  `GBL_TB_TEST(scan_hit_load)
  `GBL_TB_TEST(down_first)
  `GBL_TB_TEST(remove_open)
  `GBL_TB_TEST(scan_port)
  `GBL_TB_TEST(parity)
  `GBL_TB_TEST(random)
  `GBL_TB_TEST(remove_bound)
  `GBL_TB_TEST(reset_mid)
  `GBL_TB_TEST(scan_restart)
  `GBL_TB_TEST(scan_pace)
  `GBL_TB_TEST(scan_hit_held)
  `GBL_TB_TEST(scan_stream)
  `GBL_TB_TEST(scan_hit_timed)
  `GBL_TB_TEST(scan_member_stream)
  `GBL_TB_TEST(scan_entry_stream)
  `GBL_TB_TEST(scan_swap_end)
`ifdef GBL_TB_ONLY
  `include "tb_only.svh"
`endif

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  // Clocks from time zero to the end of each test, reset and table
  // initialization included, as measured at the seeds of tests.list (the
  // longest seed of a test, rounded up to a thousand). A test without a figure
  // for this build gets the longest figure of the build.
  localparam bit LargeBuild = MemberCount > 64;

  function automatic longint test_clocks(string name);
    if (LargeBuild) begin
      case (name)
        "create_delete": return 132_000;
        "random": return 473_000;
        "remove_bound": return 912_000;
        "remove_open": return 140_000;
        "scan_hit_held": return 258_000;
        "scan_hit_timed": return 794_000;
        "scan_member_stream": return 371_000;
        "scan_pace": return 184_000;
        "scan_restart": return 306_000;
        "scan_swap_end": return 156_000;
        default: return 912_000;
      endcase
    end
    case (name)
      "create_delete": return 18_000;
      "add_remove": return 394_000;
      "weight": return 23_000;
      "quota": return 784_000;
      "swap": return 19_000;
      "last_member": return 18_000;
      "scan_idle": return 34_000;
      "scan_unbalanced": return 28_000;
      "scan_hit": return 29_000;
      "scan_hit_load": return 19_000;
      "down_first": return 20_000;
      "scan_port": return 24_000;
      "parity": return 19_000;
      "random": return 115_000;
      "reset_mid": return 41_000;
      "remove_bound": return 682_000;
      "remove_open": return 20_000;
      "scan_restart": return 48_000;
      "scan_pace": return 71_000;
      "scan_hit_held": return 36_000;
      "scan_stream": return 218_000;
      "scan_hit_timed": return 106_000;
      "scan_member_stream": return 63_000;
      "scan_entry_stream": return 64_000;
      "scan_swap_end": return 24_000;
      "swap_zero_limit": return 18_000;
      "scan_zero_limit": return 36_000;
      default: return 784_000;
    endcase
  endfunction

  // A test fails at three times its normal length, whatever it waits for
  localparam int unsigned WatchdogMargin = 3;

  longint watchdog_limit;

  initial begin
    rst_n            = 1'b1;
    cmd_valid        = 1'b0;
    cmd              = '0;
    cpl_ready        = 1'b1;
    busy_on          = 1'b0;
    inject_want      = '0;
    inject_bucket    = '0;
    init_run         = 1'b0;
    init_left        = '0;
    member_init_left = '0;
    act_time         = 15'd20000;
    idle_period      = 15'd256;
    aging_interval   = '0;
    errors           = 0;
    hit_armed        = 1'b0;
    hit_repeat       = 1'b0;
    watch_remove     = 1'b0;
    pace_on          = 1'b0;
    steal_armed      = '0;
    steal_hold_q     = '0;
    report_armed     = 1'b0;
    report_mark      = 1'b0;
    report_time      = TimeBefore;
    report_row       = 0;
    ovl_reads_on     = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TRACE=%d", trace_on)) trace_on = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "create_delete";
    if (!$value$plusargs("TIMEOUT_CYCLES=%d", watchdog_limit)) begin
      watchdog_limit = WatchdogMargin * test_clocks(test_name);
    end
    #1ns;
    reset_all();
    test_go = 1'b1;
    #0.1ns;
    if (test_claimed) wait (test_done);
    else fail($sformatf("unknown test %s", test_name));
    repeat (100) @(posedge clk);
    $display("TEST LENGTH %0d clocks, watchdog at %0d", cycle, watchdog_limit);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    wait (test_go);
    wait (cycle >= watchdog_limit);
    $fatal(1, "watchdog: %s still running after %0d clocks%s", test_name, watchdog_limit,
           (waiting_for == "") ? "" : {", waiting for ", waiting_for});
  end

endmodule
