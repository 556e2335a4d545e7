// Node allocator pool sequence states and counter steps
package gbl_node_alloc_pkg;
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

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

  // A node pool's zones: blocks held at their exact size come from the low
  // end, larger ones from the high end. The result pool is one zone, which
  // keeps its reserve simple, and so is a node pool whose quarter is smaller
  // than its largest request.
  localparam int unsigned NodeZoneBits = 2;

  // Largest request of a pool, as an order: 2 x ChildBits half rows or
  // ChildBits result words, less in a pool too small for it
  function automatic int unsigned gbl_alloc_largest_order(input int unsigned pool,
                                                          input int unsigned unit_count);
    int unsigned usable;
    int unsigned top_order;
    usable = unit_count - (gbl_alloc_pair(pool, unit_count) ? 2 : 1);
    top_order = $clog2(usable + 1) - 1;
    if (pool == PoolResult) return (Stride < top_order) ? Stride : top_order;
    return (Stride + 1 < top_order) ? Stride + 1 : top_order;
  endfunction

  function automatic int unsigned gbl_alloc_zone_bits(input int unsigned pool,
                                                      input int unsigned unit_count);
    int unsigned usable;
    if (pool == PoolResult) return 0;
    usable = unit_count - (gbl_alloc_pair(pool, unit_count) ? 2 : 1);
    return ((usable >> NodeZoneBits) < (1 << gbl_alloc_largest_order(
        pool, unit_count
    ))) ? 0 : NodeZoneBits;
  endfunction

  // First unit of a zone: its share of the usable units, rounded to the
  // nearest block of the largest request, so that no block of that order or
  // below straddles two zones, and a pool of a power of two keeps the bounds
  // of its top address bits. Zone 0 starts at unit 0, and the index of the
  // zone count gives the end of the last zone.
  function automatic int unsigned gbl_alloc_zone_start(
      input int unsigned pool, input int unsigned unit_count, input int unsigned zone);
    int unsigned usable;
    int unsigned zones;
    int unsigned align;
    longint unsigned share;
    usable = unit_count - (gbl_alloc_pair(pool, unit_count) ? 2 : 1);
    zones  = 1 << gbl_alloc_zone_bits(pool, unit_count);
    align  = gbl_alloc_largest_order(pool, unit_count);
    if (zone >= zones) return usable;
    share = longint'(usable) * longint'(zone) / longint'(zones);
    return int'(((share + (longint'(1) << align) / 2) >> align) << align);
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
