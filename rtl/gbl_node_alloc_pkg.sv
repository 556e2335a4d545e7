// Node allocator pool sequence states and counter steps
package gbl_node_alloc_pkg;
  import gbl_pkg::*;

  typedef enum logic [3:0] {
    SeqBuild,
    SeqIdle,
    SeqPopRead,
    SeqPopCheck,
    SeqSplit,
    SeqFreeStep,
    SeqBuddyRead,
    SeqBuddyCheck,
    SeqUnlinkRead,
    SeqUnlinkCheck,
    SeqUnlinkWrite,
    SeqInsertRead,
    SeqInsertCheck,
    SeqInsertWrite,
    SeqTailStep,
    SeqPadWrite
  } gbl_alloc_seq_e;

  typedef enum logic [1:0] {
    StatHold,
    StatFreeUp,
    StatFreeDown,
    StatLeak
  } gbl_alloc_stat_e;

  // Counter change decided in one clock and applied in the next
  typedef struct packed {
    gbl_alloc_stat_e          kind;
    logic [OrderWidth-1:0]    order;
    logic [PoolAddrWidth-1:0] blocks;
    logic                     granted;
    logic [UnitsWidth:0]      grant_units;
    logic                     returned;
    logic [UnitsWidth:0]      return_units;
  } gbl_alloc_stat_step_t;

  // Record checks of the words read, registered for the decision a clock later
  typedef struct packed {
    logic buddy_perr_first;
    logic buddy_perr_second;
    logic buddy_member;
    logic buddy_links_ok;
    logic buddy_shape_ok;
    logic head_is_buddy;
    logic pop_ok;
    logic prev_record_ok;
    logic next_record_ok;
    logic prev_perr;
    logic next_perr;
    logic head_record_ok;
  } gbl_alloc_check_t;

  // Pool geometry. A link is as wide as the pool's unit address. A node record
  // that does not fit a leaf's internal bitmap spans the block's first two
  // units, and such a pool hands out only blocks of an even number of units.
  function automatic int unsigned gbl_alloc_link_width(input int unsigned unit_count);
    return $clog2(unit_count);
  endfunction

  function automatic bit gbl_alloc_pair(input int unsigned pool, input int unsigned unit_count);
    if (pool == PoolResult) return 1'b0;
    return InternalBits < OrderWidth + 2 * gbl_alloc_link_width(unit_count);
  endfunction

  // Largest request handed out at its exact size
  localparam int unsigned ExactUnitsMax = 32;

  // A node pool's zones, split by the top bits of its unit address: blocks
  // held at their exact size come from the low end, larger ones from the high
  // end. The result pool is one zone, which keeps its reserve simple.
  localparam int unsigned NodeZoneBits = 2;

  function automatic int unsigned gbl_alloc_zone_bits(input int unsigned pool);
    return (pool == PoolResult) ? 0 : NodeZoneBits;
  endfunction

  // Smallest order whose block holds the units
  function automatic logic [OrderWidth-1:0] gbl_alloc_order(input logic [UnitsWidth:0] unit_count);
    logic [OrderWidth-1:0] order;
    order = '0;
    for (int unsigned k = 1; k <= UnitsWidth; k++) begin
      if (32'(unit_count) > (32'(1) << (k - 1))) order = OrderWidth'(k);
    end
    return order;
  endfunction

  // Units a block takes. A large request takes its whole power-of-two block,
  // so its tail never pins the block apart, and a small one is rounded up to
  // whole rows where the record spans two.
  function automatic logic [UnitsWidth:0] gbl_alloc_round(input bit pair,
                                                          input logic [UnitsWidth:0] unit_count);
    if (32'(unit_count) > ExactUnitsMax) begin
      return (UnitsWidth + 1)'(1) << gbl_alloc_order(unit_count);
    end
    return pair ? unit_count + (UnitsWidth + 1)'(unit_count[0]) : unit_count;
  endfunction

endpackage
