// Assertions for gbl_node_alloc
module gbl_node_alloc_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_node_alloc_pkg::*;
#(
    parameter int unsigned LimboDepth = 32,
    parameter logic [PoolCount-1:0][31:0] PoolUnits = gbl_pool_units_all(),
    localparam int unsigned LimboCountWidth = $clog2(LimboDepth + 1),
    localparam int unsigned LimboPtrWidth = (LimboDepth > 1) ? $clog2(LimboDepth) : 1,
    localparam int unsigned OrderDepth = 2 ** $clog2(PoolCount + 1),
    localparam int unsigned OrderPtrWidth = $clog2(OrderDepth)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 ready_o,
    input logic                                 alloc_valid_i,
    input logic                                 alloc_ready_o,
    input gbl_alloc_req_t                       alloc_req_i,
    input logic                                 alloc_done_o,
    input gbl_alloc_rsp_t                       alloc_rsp_o,
    input logic                                 free_valid_i,
    input logic                                 free_ready_o,
    input gbl_free_t                            free_i,
    input logic           [DrainCountWidth-1:0] retire_count_i,
    input gbl_mnt_req_t   [      PoolCount-1:0] mnt_req_o,
    input logic           [      PoolCount-1:0] mnt_lock_o,
    input logic           [      PoolCount-1:0] mnt_gnt_i,
    input gbl_pool_stat_t [      PoolCount-1:0] pool_stat_o,
    input logic                                 limbo_push,
    input logic                                 limbo_pop,
    input logic           [LimboCountWidth-1:0] limbo_count_q,
    input logic           [    PoolIdWidth-1:0] limbo_head_pool,
    input logic           [  PoolAddrWidth-1:0] limbo_head_base,
    input logic           [     UnitsWidth-1:0] limbo_head_units,
    input logic           [DrainCountWidth-1:0] limbo_head_mark,
    input logic                                 limbo_head_keep,
    input logic                                 limbo_head_passed,
    input logic           [      PoolCount-1:0] pool_hold_ready
);

  localparam int unsigned LiveSlots = 8;
  localparam int unsigned LiveIdxWidth = $clog2(LiveSlots);

  typedef struct packed {
    logic [PoolIdWidth-1:0]     pool;
    logic [PoolAddrWidth-1:0]   base;
    logic [UnitsWidth-1:0]      unit_count;
    logic [DrainCountWidth-1:0] mark;
  } limbo_shadow_t;

  typedef struct packed {
    logic                     valid;
    logic [PoolIdWidth-1:0]   pool;
    logic [PoolAddrWidth-1:0] base;
    logic [UnitsWidth:0]      unit_count;
  } live_slot_t;

  function automatic int unsigned pool_units(input logic [PoolIdWidth-1:0] pool);
    if (32'(pool) >= PoolCount) return 0;
    return PoolUnits[pool];
  endfunction

  // Units a block of the request holds, and the units at the pool's end never handed out
  function automatic logic [UnitsWidth:0] held_units(input logic [PoolIdWidth-1:0] pool,
                                                     input logic [UnitsWidth-1:0] unit_count);
    if (32'(pool) >= PoolCount) return '0;
    return gbl_alloc_round(
        gbl_alloc_pair(32'(pool), PoolUnits[pool]), (UnitsWidth + 1)'(unit_count)
    );
  endfunction

  function automatic int unsigned end_units(input logic [PoolIdWidth-1:0] pool);
    if (32'(pool) >= PoolCount) return 0;
    return gbl_alloc_pair(32'(pool), PoolUnits[pool]) ? 2 : 1;
  endfunction

  // Units of a block taken whole from the reserve
  function automatic logic [UnitsWidth:0] whole_units(input logic [PoolIdWidth-1:0] pool);
    if (32'(pool) >= PoolCount) return '0;
    return (UnitsWidth + 1)'(1) << gbl_alloc_largest_order(32'(pool), PoolUnits[pool]);
  endfunction

  function automatic logic [PoolAddrWidth-1:0] align_mask(input logic [PoolIdWidth-1:0] pool,
                                                          input logic [UnitsWidth-1:0] unit_count);
    return (PoolAddrWidth'(1) << gbl_alloc_order(held_units(pool, unit_count))) - 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Requests accepted and not yet answered
  // ---------------------------------------------------------------------------

  gbl_alloc_req_t                     order_shadow_q [OrderDepth];
  logic           [OrderPtrWidth-1:0] shadow_wr_q;
  logic           [OrderPtrWidth-1:0] shadow_rd_q;
  logic           [  OrderPtrWidth:0] outstanding_q;
  gbl_alloc_req_t                     answered;
  logic                               alloc_accept;
  logic                               free_accept;
  logic           [             63:0] answered_end;
  logic           [     UnitsWidth:0] answered_units;
  logic           [     UnitsWidth:0] answered_whole;
  logic           [     UnitsWidth:0] answered_asked;

  assign alloc_accept = alloc_valid_i && alloc_ready_o;
  assign free_accept = free_valid_i && free_ready_o;
  assign answered = order_shadow_q[shadow_rd_q];
  assign answered_whole = whole_units(answered.pool);
  assign answered_asked = held_units(answered.pool, answered.unit_count);
  assign answered_units = alloc_rsp_o.whole ? answered_whole : answered_asked;
  assign answered_end = 64'(alloc_rsp_o.base) + 64'(answered_units);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_wr_q   <= '0;
      shadow_rd_q   <= '0;
      outstanding_q <= '0;
    end else begin
      if (alloc_accept) shadow_wr_q <= shadow_wr_q + OrderPtrWidth'(1);
      if (alloc_done_o) shadow_rd_q <= shadow_rd_q + OrderPtrWidth'(1);
      if (alloc_accept != alloc_done_o) begin
        outstanding_q <= alloc_accept ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_accept) order_shadow_q[shadow_wr_q] <= alloc_req_i;
  end

  // ---------------------------------------------------------------------------
  // Recently handed-out blocks not yet freed
  // ---------------------------------------------------------------------------

  live_slot_t [   LiveSlots-1:0]       live_q;
  logic       [LiveIdxWidth-1:0]       live_next_q;
  logic                                live_overlap;
  logic                                handout;

  logic       [   LiveSlots-1:0][63:0] live_end;

  assign handout = alloc_done_o && alloc_rsp_o.ok;

  for (genvar slot = 0; slot < LiveSlots; slot++) begin : g_live_end
    assign live_end[slot] = 64'(live_q[slot].base) + 64'(live_q[slot].unit_count);
  end

  always_comb begin
    live_overlap = 1'b0;
    for (int slot = 0; slot < LiveSlots; slot++) begin
      if (live_q[slot].valid && (live_q[slot].pool == answered.pool)
          && (64'(live_q[slot].base) < answered_end)
          && (64'(alloc_rsp_o.base) < live_end[slot])) begin
        live_overlap = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= '0;
      live_next_q <= '0;
    end else begin
      if (free_accept) begin
        for (int slot = 0; slot < LiveSlots; slot++) begin
          if (live_q[slot].valid && (live_q[slot].pool == free_i.pool)
              && (live_q[slot].base == free_i.base)) begin
            live_q[slot].valid <= 1'b0;
          end
        end
      end
      if (handout) begin
        live_q[live_next_q] <= '{
            valid: 1'b1,
            pool: answered.pool,
            base: alloc_rsp_o.base,
            unit_count: answered_units
        };
        live_next_q <= live_next_q + LiveIdxWidth'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Limbo in first-in first-out order
  // ---------------------------------------------------------------------------

  limbo_shadow_t                       limbo_shadow_q    [LimboDepth];
  logic          [               63:0] limbo_total_q     [LimboDepth];
  logic          [  LimboPtrWidth-1:0] limbo_shadow_wr_q;
  logic          [  LimboPtrWidth-1:0] limbo_shadow_rd_q;
  limbo_shadow_t                       limbo_expected;
  limbo_shadow_t                       limbo_released;

  // Retirements counted in 64 bits, and each mark placed on that count when it
  // is pushed, so the release check holds across wraps of the 16-bit count
  logic          [DrainCountWidth-1:0] retire_last_q;
  logic          [               63:0] retire_total_q;
  logic          [               63:0] retire_total;
  logic          [DrainCountWidth-1:0] mark_ahead;

  assign retire_total = retire_total_q + 64'(DrainCountWidth'(retire_count_i - retire_last_q));
  assign mark_ahead   = free_i.mark - retire_count_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_last_q  <= '0;
      retire_total_q <= '0;
    end else begin
      retire_last_q  <= retire_count_i;
      retire_total_q <= retire_total;
    end
  end

  assign limbo_expected = limbo_shadow_q[limbo_shadow_rd_q];
  assign limbo_released = '{
          pool: limbo_head_pool,
          base: limbo_head_base,
          unit_count: limbo_head_units,
          mark: limbo_head_mark
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limbo_shadow_wr_q <= '0;
      limbo_shadow_rd_q <= '0;
    end else begin
      if (limbo_push) begin
        limbo_shadow_wr_q <= (32'(limbo_shadow_wr_q) == LimboDepth - 1) ? '0 :
            limbo_shadow_wr_q + 1'b1;
      end
      if (limbo_pop) begin
        limbo_shadow_rd_q <= (32'(limbo_shadow_rd_q) == LimboDepth - 1) ? '0 :
            limbo_shadow_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (limbo_push) begin
      limbo_shadow_q[limbo_shadow_wr_q] <= '{
          pool: free_i.pool,
          base: free_i.base,
          unit_count: free_i.unit_count,
          mark: free_i.mark
      };
      limbo_total_q[limbo_shadow_wr_q] <= retire_total + {
        {(64 - DrainCountWidth) {mark_ahead[DrainCountWidth-1]}}, mark_ahead
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_ready_before_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (alloc_ready_o || free_ready_o) |-> ready_o)
  else $error("allocation or free accepted before the lists are built");

  a_alloc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i && !alloc_ready_o |=> alloc_valid_i && $stable(
      alloc_req_i
  ))
  else $error("allocation request withdrawn or changed before acceptance");

  a_free_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i && !free_ready_o |=> free_valid_i && $stable(
      free_i
  ))
  else $error("free request withdrawn or changed before acceptance");

  a_done_has_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_done_o |-> outstanding_q != '0)
  else $error("alloc_done_o without an accepted request");

  a_outstanding_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) <= OrderDepth)
  else $error("more allocations outstanding than the order queue holds");

  a_grant_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_done_o && alloc_rsp_o.ok |->
      ((alloc_rsp_o.base & align_mask(
      answered.pool, answered.unit_count
  )) == '0) && (answered_units != '0) && (answered_end + 64'(end_units(
      answered.pool
  )) <= 64'(pool_units(
      answered.pool
  ))))
  else $error("block misaligned, empty, or reaching the pool's reserved last unit");

  a_no_double_handout :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_done_o && alloc_rsp_o.ok |-> !live_overlap)
  else $error("block handed out while it overlaps a live block");

  a_free_in_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i |-> (32'(free_i.pool) < PoolCount)
      && ((free_i.base & align_mask(
      free_i.pool, free_i.unit_count
  )) == '0) && (free_i.unit_count != '0) && (64'(free_i.base) + 64'(held_units(
      free_i.pool, free_i.unit_count
  )) + 64'(end_units(
      free_i.pool
  )) <= 64'(pool_units(
      free_i.pool
  ))))
  else $error("free of a block outside its pool, misaligned or empty");

  // A block is taken whole only by a smaller request with the reserve bit, in
  // the result pool
  a_whole_from_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_done_o && alloc_rsp_o.whole |->
      alloc_rsp_o.ok && answered.reserve && !answered.held
      && (32'(answered.pool) == PoolResult)
      && (answered_asked < answered_whole))
  else $error("block taken whole outside a reserve request");

  // The engine holds one reserve at a time, so a kept free never finds its
  // pool's hold full
  a_kept_hold_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i && free_i.keep && free_i.now && (32'(free_i.pool) < PoolCount) |->
      pool_hold_ready[free_i.pool])
  else $error("kept free found the hold full");

  a_kept_limbo_hold_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (limbo_count_q != '0) && limbo_head_keep && limbo_head_passed
      && (32'(limbo_head_pool) < PoolCount) |-> pool_hold_ready[limbo_head_pool])
  else $error("kept block out of limbo found the hold full");

  a_limbo_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      limbo_pop |-> limbo_released == limbo_expected)
  else $error("limbo released a block out of order");

  a_limbo_mark_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      limbo_pop |-> retire_total >= limbo_total_q[limbo_shadow_rd_q])
  else $error("limbo released a block before its mark passed");

  a_limbo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(limbo_count_q) <= LimboDepth)
  else $error("limbo above its depth");

  // Engine ports, one per pool
  for (genvar pool = 0; pool < PoolCount; pool++) begin : g_port
    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mnt_req_o[pool].valid && !mnt_gnt_i[pool] |=> mnt_req_o[pool].valid && $stable(
        mnt_req_o[pool]
    ))
    else $error("pool %0d changed a waiting table request", pool);

    a_lock_with_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        mnt_lock_o[pool]
    ) |-> mnt_req_o[pool].valid && !mnt_req_o[pool].we)
    else $error("pool %0d raised its lock without a read", pool);

    a_stat_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (32'(pool_stat_o[pool].free) < PoolUnits[pool])
        && (32'(pool_stat_o[pool].leaked) < PoolUnits[pool]))
    else $error("pool %0d free or leaked count beyond the pool", pool);
  end

endmodule

bind gbl_node_alloc gbl_node_alloc_chk #(
    .LimboDepth(LimboDepth),
    .PoolUnits (PoolUnits)
) u_chk (
    .limbo_head_pool (limbo_head.pool),
    .limbo_head_base (limbo_head.base),
    .limbo_head_units(limbo_head.unit_count),
    .limbo_head_mark (limbo_head.mark),
    .limbo_head_keep (limbo_head.keep),
    .*
);
