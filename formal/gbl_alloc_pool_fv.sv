// Formal harness of gbl_node_alloc_pool: no block is handed out while a live path or an unretired lookup can reach it
//
// One pool of the formal build, its level-1 node pool cut to 16 half rows or
// its result pool cut to 8 words, runs behind a model of its table: empty
// after initialization, a write takes effect at its grant and a read returns
// two clocks after it. The sizes keep the proof short. A pool's logic depends
// on its size only through its unit count, which need not be a power of two. The solver allocates and frees at will, but frees only
// blocks that are handed out, with the units they were asked with. A free
// either skips the drain, for a block never published, or takes the current
// admission count as its drain mark and waits in a slot of the harness until
// the retirement count passes it, as the limbo FIFO of gbl_node_alloc does
// (the FIFO itself is outside this harness), and only then reaches the pool.
// While a freed block waits, the pool's allocations wait too. Between the
// pool's accesses the route engine may write any live word into a handed-out
// unit. We assert that a successful allocation is aligned, stays below the
// pool's reserved end and returns no unit that is handed out or draining.
module gbl_alloc_pool_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter bit Result = 1'b0
) (
    input logic                       clk_i,
    input logic                       init_done_i,
    input logic                       alloc_valid_i,
    input logic [     UnitsWidth-1:0] alloc_units_i,
    input logic                       alloc_reserve_i,
    input logic                       rsp_ack_i,
    input logic                       free_valid_i,
    input logic [  PoolAddrWidth-1:0] free_base_i,
    input logic                       free_now_i,
    input logic                       admit_i,
    input logic                       retire_i,
    input logic                       mnt_gnt_i,
    input logic                       perr_ack_i,
    input logic                       live_write_i,
    input logic [  PoolAddrWidth-1:0] live_unit_i,
    input logic [ResultWordWidth-1:0] live_data_i
);

  localparam int unsigned Pool = Result ? PoolResult : 0;
  localparam int unsigned Units = Result ? 8 : 16;
  localparam int unsigned UnitBits = $clog2(Units);
  localparam int unsigned Rows = Result ? Units : Units / 2;
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned Width = Result ? ResultWordWidth : RowWidth;
  localparam int unsigned Drains = 2;
  localparam int unsigned EntryRsvdBit = ResultEntryWidth - 1;

  // A node record that does not fit a leaf takes the block's first row, and
  // node blocks are then whole rows, the last one never handed out
  localparam bit Pair = !Result && (InternalBits < OrderWidth + 2 * UnitBits);
  localparam int unsigned EndUnits = Pair ? 2 : 1;

  typedef logic [UnitBits-1:0] unit_t;
  typedef logic [UnitsWidth:0] count_t;

  function automatic count_t held(input logic [UnitsWidth-1:0] unit_count);
    return Pair ? count_t'(unit_count) + count_t'(unit_count[0]) : count_t'(unit_count);
  endfunction

  function automatic logic [Units-1:0] span(input unit_t base, input count_t unit_count);
    logic [Units-1:0] bits;
    for (int unit = 0; unit < Units; unit++) begin
      bits[unit] = (32'(unit) >= 32'(base)) && (32'(unit) < 32'(base) + 32'(unit_count));
    end
    return bits;
  endfunction

  // Start in reset, then stay out of it
  logic first_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_ni = !first_q;

  // Initialization finishes once
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (init_done_i) begin
      init_done_q <= 1'b1;
    end
  end

  always_comb begin
    assume (!init_done_q || init_done_i);
  end

  // Admissions and retirements, the retirements never ahead
  logic [DrainCountWidth-1:0] admit_q;
  logic [DrainCountWidth-1:0] retire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_q  <= '0;
      retire_q <= '0;
    end else begin
      if (admit_i) admit_q <= admit_q + 1'b1;
      if (retire_i && (retire_q != admit_q)) retire_q <= retire_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                       valid;
    unit_t                      base;
    logic [UnitsWidth-1:0]      unit_count;
    count_t                     held_units;
    logic [DrainCountWidth-1:0] mark;
  } drain_t;

  logic                               built;
  logic                               alloc_ready;
  logic                               rsp_valid;
  gbl_alloc_rsp_t                     rsp;
  logic                               pool_free_valid;
  logic                               pool_free_ready;
  logic           [PoolAddrWidth-1:0] pool_free_base;
  logic           [   UnitsWidth-1:0] pool_free_units;
  logic                               draining;
  gbl_mnt_req_t                       mnt_req;
  logic                               mnt_lock;
  gbl_mnt_rsp_t                       mnt_rsp;
  logic                               perr_valid;
  logic           [ MntAddrWidth-1:0] perr_addr;
  gbl_pool_stat_t                     stat;

  gbl_node_alloc_pool #(
      .Pool (Pool),
      .Units(Units)
  ) u_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .built_o        (built),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ready_o  (alloc_ready),
      .alloc_units_i  (alloc_units_i),
      .alloc_reserve_i(alloc_reserve_i),
      .alloc_held_i   (1'b0),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ack_i      (rsp_ack_i),
      .free_valid_i   (pool_free_valid),
      .free_ready_o   (pool_free_ready),
      .free_base_i    (pool_free_base),
      .free_units_i   (pool_free_units),
      .free_keep_i    (1'b0),
      .hold_ready_o   (),
      .limbo_pending_i(draining),
      .mnt_req_o      (mnt_req),
      .mnt_lock_o     (mnt_lock),
      .mnt_gnt_i      (mnt_gnt_i),
      .mnt_rsp_i      (mnt_rsp),
      .perr_valid_o   (perr_valid),
      .perr_addr_o    (perr_addr),
      .perr_ack_i     (perr_ack_i),
      .stat_o         (stat)
  );

  // ---------------------------------------------------------------------------
  // Table behind the port
  // ---------------------------------------------------------------------------

  logic [          Width-1:0] ram_q      [Rows];
  logic [          Width-1:0] rd_c1_q;
  logic [          Width-1:0] rd_c2_q;
  logic [                1:0] rd_q;
  logic                       port_grant;
  logic                       live_write;
  logic [ResultWordWidth-1:0] live_word;
  logic [      HalfWidth-1:0] live_half;
  logic [        RowBits-1:0] row;

  assign port_grant = mnt_gnt_i && mnt_req.valid;
  assign row        = RowBits'(mnt_req.addr);

  always_comb begin
    assume (!mnt_gnt_i || mnt_req.valid);
    if (rst_ni && mnt_req.valid) begin
      a_port_in_range : assert (mnt_req.addr < MntAddrWidth'(Rows));
    end
  end

  // A live leaf has an even result base and good parity; a live result word
  // has both reserved bits clear and good parity
  always_comb begin
    live_half                                = HalfWidth'(live_data_i);
    live_half[0]                             = 1'b0;
    live_half[HalfWidth-1]                   = 1'b0;
    live_half[HalfWidth-1]                   = ^live_half;
    live_word                                = live_data_i;
    live_word[EntryRsvdBit]                  = 1'b0;
    live_word[ResultEntryWidth+EntryRsvdBit] = 1'b0;
    live_word[ResultWordWidth-1]             = 1'b0;
    live_word[ResultWordWidth-1]             = ^live_word;
  end

  // The harness starts in reset, so an initial value stands for the
  // initialization writes
  initial begin
    for (int index = 0; index < Rows; index++) ram_q[index] = '0;
  end

  always_ff @(posedge clk_i) begin
    if (port_grant && mnt_req.we) begin
      ram_q[row] <= Width'(mnt_req.wdata);
    end else if (live_write && Result) begin
      ram_q[RowBits'(live_unit_i)] <= Width'(live_word);
    end else if (live_write && live_unit_i[0]) begin
      ram_q[RowBits'(live_unit_i>>1)][Width-1:HalfWidth] <= live_half;
    end else if (live_write) begin
      ram_q[RowBits'(live_unit_i>>1)][HalfWidth-1:0] <= live_half;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_c1_q <= ram_q[row];
    rd_c2_q <= rd_c1_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q <= '0;
    end else begin
      rd_q <= {rd_q[0], port_grant && !mnt_req.we};
    end
  end

  always_comb begin
    mnt_rsp        = '0;
    mnt_rsp.rvalid = rd_q[1];
    mnt_rsp.rdata  = MntDataWidth'(rd_c2_q);
  end

  // ---------------------------------------------------------------------------
  // Blocks handed out, and freed blocks still draining
  // ---------------------------------------------------------------------------

  logic   [         Units-1:0]                 live_base_q;
  logic   [         Units-1:0][UnitsWidth-1:0] live_count_q;
  logic   [         Units-1:0]                 live_mask_q;
  logic   [         Units-1:0]                 reachable;
  logic   [         Units-1:0]                 recycled_q;
  drain_t [        Drains-1:0]                 drain_q;
  logic   [        Drains-1:0]                 drain_passed;
  logic                                        drain_free;
  logic   [$clog2(Drains)-1:0]                 drain_slot;
  logic                                        drain_out;
  logic   [$clog2(Drains)-1:0]                 drain_out_slot;
  logic                                        asked_q;
  logic   [    UnitsWidth-1:0]                 asked_units_q;
  logic                                        free_accept;
  logic                                        now_free;
  logic                                        handout;
  unit_t                                       rsp_base;
  count_t                                      rsp_units;
  logic   [         Units-1:0]                 handout_units;
  logic   [         Units-1:0]                 free_units;
  unit_t                                       free_base;
  logic   [    UnitsWidth-1:0]                 free_count;

  assign free_base = unit_t'(free_base_i);
  assign free_count = live_count_q[free_base];
  assign free_units = span(free_base, held(free_count));
  assign handout = rsp_valid && rsp_ack_i && rsp.ok;
  assign rsp_base = unit_t'(rsp.base);
  assign rsp_units = held(asked_units_q);
  assign handout_units = span(rsp_base, rsp_units);

  // The engine's frees: one that skips the drain goes straight to the pool,
  // the others take a drain slot
  assign now_free = free_valid_i && free_now_i;
  assign free_accept = free_valid_i && (free_now_i ? pool_free_ready && !drain_out : drain_free);

  always_comb begin
    drain_free     = 1'b0;
    drain_slot     = '0;
    drain_out      = 1'b0;
    drain_out_slot = '0;
    for (int slot = Drains - 1; slot >= 0; slot--) begin
      drain_passed[slot] = drain_q[slot].valid && gbl_mark_passed(retire_q, drain_q[slot].mark);
      if (!drain_q[slot].valid) begin
        drain_free = 1'b1;
        drain_slot = $clog2(Drains)'(slot);
      end
      if (drain_passed[slot]) begin
        drain_out      = 1'b1;
        drain_out_slot = $clog2(Drains)'(slot);
      end
    end
  end

  assign draining = drain_q[0].valid || drain_q[1].valid;

  always_comb begin
    pool_free_valid = 1'b0;
    pool_free_base  = free_base_i;
    pool_free_units = free_count;
    if (drain_out) begin
      pool_free_valid = 1'b1;
      pool_free_base  = PoolAddrWidth'(drain_q[drain_out_slot].base);
      pool_free_units = drain_q[drain_out_slot].unit_count;
    end else if (now_free) begin
      pool_free_valid = 1'b1;
    end
  end

  // Reachable: handed out and not freed, or freed and still draining
  always_comb begin
    reachable = live_mask_q;
    for (int slot = 0; slot < Drains; slot++) begin
      if (drain_q[slot].valid) begin
        reachable |= span(drain_q[slot].base, drain_q[slot].held_units);
      end
    end
  end

  // Requests as the route engine makes them: one allocation at a time, frees
  // of handed-out blocks only, a waiting free held
  logic free_wait_q;
  logic [PoolAddrWidth:0] free_held_q;

  always_comb begin
    assume (!(alloc_valid_i && asked_q));
    assume ((alloc_units_i != '0) && (32'(alloc_units_i) <= (Result ? ChildBits : 2 * ChildBits)));
    assume (!rsp_ack_i || rsp_valid);
    assume (!free_valid_i || live_base_q[free_base]);
    if (free_wait_q) begin
      assume (free_valid_i && (free_held_q == {free_now_i, free_base_i}));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_wait_q <= 1'b0;
      free_held_q <= '0;
    end else begin
      free_wait_q <= free_valid_i && !free_accept;
      free_held_q <= {free_now_i, free_base_i};
    end
  end

  // The engine writes live words only into units it holds, off the pool's
  // accesses and lock
  assign live_write = rst_ni && live_write_i && (32'(live_unit_i) < Units)
      && live_mask_q[unit_t'(live_unit_i)] && !port_grant && !mnt_lock;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q       <= 1'b0;
      asked_units_q <= '0;
      live_base_q   <= '0;
      live_count_q  <= '0;
      live_mask_q   <= '0;
      recycled_q    <= '0;
      drain_q       <= '0;
    end else begin
      if (alloc_valid_i && alloc_ready) begin
        asked_q       <= 1'b1;
        asked_units_q <= alloc_units_i;
      end else if (rsp_valid && rsp_ack_i) begin
        asked_q <= 1'b0;
      end
      if (drain_out && pool_free_ready) begin
        drain_q[drain_out_slot].valid <= 1'b0;
        recycled_q <= recycled_q | span(
            drain_q[drain_out_slot].base, drain_q[drain_out_slot].held_units
        );
      end
      if (free_accept) begin
        live_base_q[free_base] <= 1'b0;
        live_mask_q            <= live_mask_q & ~free_units;
        if (!free_now_i) begin
          drain_q[drain_slot] <= '{
              valid: 1'b1,
              base: free_base,
              unit_count: free_count,
              held_units: held(free_count),
              mark: admit_q
          };
        end
      end
      if (handout) begin
        live_mask_q            <= live_mask_q | handout_units;
        live_base_q[rsp_base]  <= 1'b1;
        live_count_q[rsp_base] <= asked_units_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni && handout) begin
      a_alloc_aligned : assert ((32'(rsp_base) & ((32'(1) << $clog2(32'(rsp_units))) - 1)) == 0);
      a_alloc_in_pool : assert (32'(rsp_base) + 32'(rsp_units) + EndUnits <= Units);
      a_alloc_unreachable : assert ((handout_units & reachable) == '0);
    end
  end

  // A block that drained and is handed out again
  logic reuse;
  logic reused_q;

  assign reuse = (handout_units & recycled_q) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reused_q <= 1'b0;
    end else if (handout && reuse) begin
      reused_q <= 1'b1;
    end
  end

  always_comb begin
    c_handout : cover (rst_ni && handout);
    c_reuse : cover (rst_ni && handout && reuse);
  end

  // The reach task refutes this, which shows that its depth holds a free, its
  // drain and the reuse of the block
`ifdef GBL_FV_REACH
  always_comb begin
    if (rst_ni) begin
      a_no_reuse : assert (!reused_q);
    end
  end
`endif

endmodule
