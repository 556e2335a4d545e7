// Node allocator: one binary buddy pool per node bank of levels 1 and up, and
// one for the result memory
//
// Each pool (gbl_node_alloc_pool) owns its table's engine port and runs its own
// allocations and frees, so different pools work at once. Here we route
// requests to the pools, return allocation responses in request order, and
// hold freed blocks in a limbo FIFO until their drain mark has passed. A free
// of blocks that were never published skips limbo. A free with keep goes
// through limbo as any other and then into its pool's hold. The pools' usage
// counters on pool_stat_o show each step a clock after it is taken.
//
// Blocks. A request asks for a number of units and gets the first units of
// the smallest free block that holds them, split as far as the order that
// holds them; the rest of that block goes back onto the lists as its aligned
// power-of-two pieces. A free of n units, rounded as its request was, frees
// the aligned pieces of the result. Each pool is built zone by zone from its
// units below its reserved last unit, and keeps a reserve: a request without
// the reserve bit may not take the last free block of its largest order.
//
// Free records. A free block's first unit holds a tag, its order and the prev
// and next links of its order's list; a null link is all ones and a link is as
// wide as the pool's unit address. A node record is a leaf-form half row whose
// result base field is all ones (the tag), with the order, prev and next links
// in the internal bitmap field and its own parity on top. Where that field is
// too narrow, the record takes the block's whole first row, with the links
// counted in rows, and the pool hands out only whole rows. A result record has
// entry 0 reserved bit set (the tag), prev in entry 0, next in entry 1, entry 1
// reserved bit set for order 0, and for order 1 and up a second word with entry
// 0 reserved bit set and the order in its low bits. The last unit of every
// pool, result pool included, is never handed out, so an all-ones link is never
// a block and no live node row can carry the tag. Handing out a block clears
// its first unit.
//
// Bad records. Every record or link read is parity checked, and a record read
// through a list must also carry the tag, the list's order and links that
// point back. A bad record found at a list head, which the flops name, abandons
// the whole list: the list's block count times its block size moves from the
// free to the leaked count, so blocks on the list ahead of the bad record count
// as leaked too, and the table row goes out on perr_o. The blocks behind it
// keep their records. So a buddy, or a neighbour of a buddy being unlinked,
// that does not check out may belong to a list abandoned earlier. We then
// write nothing around it, keep the current list and free the block alone at
// its own order, reporting the row only if its parity is bad. A tagged buddy
// whose list is empty or holds another single block is not merged with. Once
// an order has had its list abandoned, frees at that order merge only with the
// list head, because nothing tells a block left behind from a member of the
// refilled list. The blocks left behind stay leaked until reset.
//
// Access bounds, with M the pool's log2 unit count, k the order asked and j
// the order found. An allocation takes one read and at most 2 * (j - k) + 1
// writes, plus one read for each list it abandons (at most M), and then for
// each tail piece at most one read and three writes (a read and a write of the
// old list head, and its record, two words in the result pool). A node block
// of an odd number of units is answered only after its order-0 tail piece is
// on its list. A free piece of order k takes, for
// each order it merges through, at most two buddy reads, two reads and two
// writes to unlink the buddy and one write to clear it. At its final order it
// takes at most two buddy reads, two reads of the buddy's neighbours, one read
// and one write of the old head and two writes of its own record: at most
// 7 * (M - 1 - k) + 8 accesses in the result pool. Node records are one word,
// so a node free piece takes at most 6 * (M - 1 - k) + 6.
module gbl_node_alloc
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned                       LimboDepth = 32,
    parameter logic        [PoolCount-1:0][31:0] PoolUnits  = gbl_pool_units_all()
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 init_done_i,
    output logic                                 ready_o,
    input  logic                                 alloc_valid_i,
    output logic                                 alloc_ready_o,
    input  gbl_alloc_req_t                       alloc_req_i,
    output logic                                 alloc_done_o,
    output gbl_alloc_rsp_t                       alloc_rsp_o,
    input  logic                                 free_valid_i,
    output logic                                 free_ready_o,
    input  gbl_free_t                            free_i,
    input  logic           [DrainCountWidth-1:0] retire_count_i,
    output gbl_mnt_req_t   [      PoolCount-1:0] mnt_req_o,
    output logic           [      PoolCount-1:0] mnt_lock_o,
    input  logic           [      PoolCount-1:0] mnt_gnt_i,
    input  gbl_mnt_rsp_t   [      PoolCount-1:0] mnt_rsp_i,
    output gbl_perr_t                            perr_o,
    output gbl_pool_stat_t [      PoolCount-1:0] pool_stat_o
);

  localparam int unsigned LimboPtrWidth = (LimboDepth > 1) ? $clog2(LimboDepth) : 1;
  localparam int unsigned LimboCountWidth = $clog2(LimboDepth + 1);
  localparam int unsigned OrderDepth = 2 ** $clog2(PoolCount + 1);
  localparam int unsigned OrderPtrWidth = $clog2(OrderDepth);

  typedef struct packed {
    logic [PoolIdWidth-1:0]     pool;
    logic [PoolAddrWidth-1:0]   base;
    logic [UnitsWidth-1:0]      unit_count;
    logic                       keep;
    logic [DrainCountWidth-1:0] mark;
  } limbo_entry_t;

  typedef struct packed {
    logic                   bad_pool;
    logic [PoolIdWidth-1:0] pool;
  } order_entry_t;

  // Pool ids past the last pool are refused before any use. The clamp only
  // keeps the per-pool reads inside their arrays.
  function automatic logic [PoolIdWidth-1:0] pool_idx(input logic [PoolIdWidth-1:0] pool);
    return (32'(pool) < PoolCount) ? pool : PoolIdWidth'(PoolResult);
  endfunction

  function automatic logic [TableIdWidth-1:0] pool_table(input int unsigned pool);
    if (pool == PoolResult) return TblResult;
    return TblNode0 + TableIdWidth'(pool + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Pools
  // ---------------------------------------------------------------------------

  logic           [PoolCount-1:0]                    pool_built;
  logic           [PoolCount-1:0]                    pool_alloc_valid;
  logic           [PoolCount-1:0]                    pool_alloc_ready;
  logic           [PoolCount-1:0]                    pool_rsp_valid;
  gbl_alloc_rsp_t [PoolCount-1:0]                    pool_rsp;
  logic           [PoolCount-1:0]                    pool_rsp_ack;
  logic           [PoolCount-1:0]                    pool_free_valid;
  logic           [PoolCount-1:0]                    pool_free_ready;
  logic           [PoolCount-1:0][PoolAddrWidth-1:0] pool_free_base;
  logic           [PoolCount-1:0][   UnitsWidth-1:0] pool_free_units;
  logic           [PoolCount-1:0]                    pool_free_keep;
  logic           [PoolCount-1:0]                    pool_hold_ready;
  logic           [PoolCount-1:0]                    pool_limbo_pending;
  logic           [PoolCount-1:0]                    pool_perr_valid;
  logic           [PoolCount-1:0][ MntAddrWidth-1:0] pool_perr_addr;
  logic           [PoolCount-1:0]                    pool_perr_ack;

  for (genvar pool = 0; pool < PoolCount; pool++) begin : g_pool
    gbl_node_alloc_pool #(
        .Pool (pool),
        .Units(PoolUnits[pool])
    ) u_pool (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .init_done_i    (init_done_i),
        .built_o        (pool_built[pool]),
        .alloc_valid_i  (pool_alloc_valid[pool]),
        .alloc_ready_o  (pool_alloc_ready[pool]),
        .alloc_units_i  (alloc_req_i.unit_count),
        .alloc_reserve_i(alloc_req_i.reserve),
        .alloc_held_i   (alloc_req_i.held),
        .rsp_valid_o    (pool_rsp_valid[pool]),
        .rsp_o          (pool_rsp[pool]),
        .rsp_ack_i      (pool_rsp_ack[pool]),
        .free_valid_i   (pool_free_valid[pool]),
        .free_ready_o   (pool_free_ready[pool]),
        .free_base_i    (pool_free_base[pool]),
        .free_units_i   (pool_free_units[pool]),
        .free_keep_i    (pool_free_keep[pool]),
        .hold_ready_o   (pool_hold_ready[pool]),
        .limbo_pending_i(pool_limbo_pending[pool]),
        .mnt_req_o      (mnt_req_o[pool]),
        .mnt_lock_o     (mnt_lock_o[pool]),
        .mnt_gnt_i      (mnt_gnt_i[pool]),
        .mnt_rsp_i      (mnt_rsp_i[pool]),
        .perr_valid_o   (pool_perr_valid[pool]),
        .perr_addr_o    (pool_perr_addr[pool]),
        .perr_ack_i     (pool_perr_ack[pool]),
        .stat_o         (pool_stat_o[pool])
    );
  end

  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= &pool_built;
    end
  end

  assign ready_o = ready_q;

  // ---------------------------------------------------------------------------
  // Allocation requests and in-order responses
  // ---------------------------------------------------------------------------

  order_entry_t                     order_queue_q   [OrderDepth];
  logic         [OrderPtrWidth-1:0] order_wr_q;
  logic         [OrderPtrWidth-1:0] order_rd_q;
  logic         [  OrderPtrWidth:0] order_count_q;
  logic                             alloc_pool_ok;
  logic                             alloc_accept;
  order_entry_t                     order_head;
  logic                             order_head_done;

  assign alloc_pool_ok = 32'(alloc_req_i.pool) < PoolCount;
  assign alloc_ready_o = ready_q && (32'(order_count_q) < OrderDepth)
      && (!alloc_pool_ok || pool_alloc_ready[pool_idx(
      alloc_req_i.pool
  )]);
  assign alloc_accept = alloc_valid_i && alloc_ready_o;

  always_comb begin
    pool_alloc_valid = '0;
    if (alloc_accept && alloc_pool_ok) pool_alloc_valid[alloc_req_i.pool] = 1'b1;
  end

  assign order_head = order_queue_q[order_rd_q];
  assign order_head_done = (order_count_q != '0) && (order_head.bad_pool || pool_rsp_valid[pool_idx(
      order_head.pool
  )]);

  always_comb begin
    pool_rsp_ack = '0;
    if (order_head_done && !order_head.bad_pool) pool_rsp_ack[order_head.pool] = 1'b1;
  end

  assign alloc_done_o = order_head_done;
  assign alloc_rsp_o  = order_head.bad_pool ? '0 : pool_rsp[pool_idx(order_head.pool)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_wr_q    <= '0;
      order_rd_q    <= '0;
      order_count_q <= '0;
    end else begin
      if (alloc_accept) order_wr_q <= order_wr_q + OrderPtrWidth'(1);
      if (order_head_done) order_rd_q <= order_rd_q + OrderPtrWidth'(1);
      if (alloc_accept != order_head_done) begin
        order_count_q <= alloc_accept ? order_count_q + 1'b1 : order_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < OrderDepth; entry++) begin
        order_queue_q[entry] <= '0;
      end
    end else if (alloc_accept) begin
      order_queue_q[order_wr_q] <= '{bad_pool: !alloc_pool_ok, pool: alloc_req_i.pool};
    end
  end

  // ---------------------------------------------------------------------------
  // Frees: limbo FIFO, and unpublished blocks straight to their pool
  // ---------------------------------------------------------------------------

  limbo_entry_t                       limbo_q           [LimboDepth];
  logic         [  LimboPtrWidth-1:0] limbo_wr_q;
  logic         [  LimboPtrWidth-1:0] limbo_rd_q;
  logic         [LimboCountWidth-1:0] limbo_count_q;
  logic         [LimboCountWidth-1:0] limbo_pool_count_q[ PoolCount];
  limbo_entry_t                       limbo_head;
  logic         [     LimboDepth-1:0] limbo_valid_q;
  logic         [     LimboDepth-1:0] limbo_valid_d;
  logic         [     LimboDepth-1:0] limbo_passed_q;
  logic         [     LimboDepth-1:0] limbo_passed_d;
  logic                               limbo_head_passed;
  logic                               limbo_head_ready;
  logic         [    PoolIdWidth-1:0] free_idx;
  logic         [    PoolIdWidth-1:0] head_idx;
  logic                               free_pool_ok;
  logic                               free_accept;
  logic                               free_direct;
  logic                               limbo_push;
  logic                               limbo_pop;

  assign free_pool_ok = 32'(free_i.pool) < PoolCount;
  assign free_idx = pool_idx(free_i.pool);
  assign head_idx = pool_idx(limbo_head.pool);
  assign limbo_head = limbo_q[limbo_rd_q];

  always_comb begin
    free_ready_o = ready_q;
    if (free_pool_ok) begin
      if (free_i.now) begin
        free_ready_o = ready_q && (free_i.keep ? pool_hold_ready[free_idx] :
                                   pool_free_ready[free_idx]);
      end else free_ready_o = ready_q && (32'(limbo_count_q) < LimboDepth);
    end
  end

  assign free_accept = free_valid_i && free_ready_o;
  assign free_direct = free_accept && free_pool_ok && free_i.now;
  assign limbo_push  = free_accept && free_pool_ok && !free_i.now;

  // Every waiting mark is watched every clock and flagged once it has passed.
  // A 16-bit mark compared only at the head would look ahead again after
  // 32,768 more admissions, and the entry would then wait for good.
  always_comb begin
    limbo_valid_d  = limbo_valid_q;
    limbo_passed_d = limbo_passed_q;
    for (int entry = 0; entry < LimboDepth; entry++) begin
      if (limbo_valid_q[entry] && gbl_mark_passed(retire_count_i, limbo_q[entry].mark)) begin
        limbo_passed_d[entry] = 1'b1;
      end
    end
    if (limbo_pop) limbo_valid_d[limbo_rd_q] = 1'b0;
    if (limbo_push) begin
      limbo_valid_d[limbo_wr_q]  = 1'b1;
      limbo_passed_d[limbo_wr_q] = gbl_mark_passed(retire_count_i, free_i.mark);
    end
  end

  assign limbo_head_passed = limbo_passed_q[limbo_rd_q] || gbl_mark_passed(
      retire_count_i, limbo_head.mark
  );

  // The head leaves once its mark has passed and its pool's slot, or its
  // hold for a kept block, is free. A direct free to the same pool goes first.
  assign limbo_head_ready = limbo_head.keep ? pool_hold_ready[head_idx] : pool_free_ready[head_idx];
  assign limbo_pop = (limbo_count_q != '0) && limbo_head_passed && limbo_head_ready
      && !(free_direct && (free_i.pool == limbo_head.pool));

  always_comb begin
    pool_free_valid = '0;
    pool_free_base  = '0;
    pool_free_units = '0;
    pool_free_keep  = '0;
    if (limbo_pop) begin
      pool_free_valid[limbo_head.pool] = 1'b1;
      pool_free_base[limbo_head.pool]  = limbo_head.base;
      pool_free_units[limbo_head.pool] = limbo_head.unit_count;
      pool_free_keep[limbo_head.pool]  = limbo_head.keep;
    end
    if (free_direct) begin
      pool_free_valid[free_i.pool] = 1'b1;
      pool_free_base[free_i.pool]  = free_i.base;
      pool_free_units[free_i.pool] = free_i.unit_count;
      pool_free_keep[free_i.pool]  = free_i.keep;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limbo_wr_q     <= '0;
      limbo_rd_q     <= '0;
      limbo_count_q  <= '0;
      limbo_valid_q  <= '0;
      limbo_passed_q <= '0;
    end else begin
      limbo_valid_q  <= limbo_valid_d;
      limbo_passed_q <= limbo_passed_d;
      if (limbo_push) begin
        limbo_wr_q <= (32'(limbo_wr_q) == LimboDepth - 1) ? '0 : limbo_wr_q + LimboPtrWidth'(1);
      end
      if (limbo_pop) begin
        limbo_rd_q <= (32'(limbo_rd_q) == LimboDepth - 1) ? '0 : limbo_rd_q + LimboPtrWidth'(1);
      end
      if (limbo_push != limbo_pop) begin
        limbo_count_q <= limbo_push ? limbo_count_q + 1'b1 : limbo_count_q - 1'b1;
      end
    end
  end

  // Reset whole, because the pool, keep and mark fields steer the pools'
  // free handshakes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < LimboDepth; entry++) begin
        limbo_q[entry] <= '0;
      end
    end else if (limbo_push) begin
      limbo_q[limbo_wr_q] <= '{
          pool: free_i.pool,
          base: free_i.base,
          unit_count: free_i.unit_count,
          keep: free_i.keep,
          mark: free_i.mark
      };
    end
  end

  // Blocks each pool has in limbo, for allocations that wait on them
  for (genvar pool = 0; pool < PoolCount; pool++) begin : g_limbo_count
    logic count_up;
    logic count_down;

    assign count_up   = limbo_push && (32'(free_i.pool) == pool);
    assign count_down = limbo_pop && (32'(limbo_head.pool) == pool);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        limbo_pool_count_q[pool] <= '0;
      end else if (count_up != count_down) begin
        limbo_pool_count_q[pool] <= count_up ? limbo_pool_count_q[pool] + 1'b1 :
            limbo_pool_count_q[pool] - 1'b1;
      end
    end

    assign pool_limbo_pending[pool] = limbo_pool_count_q[pool] != '0;
  end

  // ---------------------------------------------------------------------------
  // Bad record reports, one pool a cycle
  // ---------------------------------------------------------------------------

  gbl_perr_t perr_q;
  gbl_perr_t perr_d;

  always_comb begin
    perr_d        = '0;
    pool_perr_ack = '0;
    for (int pool = PoolCount - 1; pool >= 0; pool--) begin
      if (pool_perr_valid[pool]) begin
        perr_d        = '{valid: 1'b1, table_id: pool_table(pool), addr: pool_perr_addr[pool]};
        pool_perr_ack = PoolCount'(1) << pool;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q <= '0;
    end else begin
      perr_q <= perr_d;
    end
  end

  assign perr_o = perr_q;

endmodule
