// Request slots of one node allocator pool and the pieces of exact-size blocks
//
// The allocation slot holds one request from acceptance until its response is
// taken, with its units rounded to the pool's granule and the order that holds
// them, and finds the list to take it from. In a pool with a reserve, a
// request without the reserve bit may not take or split the last free block of
// the reserve order when no larger block is free. The free slot holds one free of n units and
// hands it to the sequencer as the aligned pieces of n from its base up,
// largest first. After a grant the tail of the block beyond the units asked is
// given back as its aligned pieces, smallest first. A request with the held
// bit takes the pool's held block, and the rest of that block is loaded into
// the free slot as if freed. A request with the reserve bit that can only be
// met from the last block of the reserve order takes that block whole.
module gbl_node_alloc_slot
  import gbl_pkg::*;
  import gbl_node_alloc_pkg::*;
#(
    parameter  int unsigned UnitBits     = 8,
    parameter  int unsigned Zones        = 1,
    parameter  bit          Pair         = 1'b0,
    parameter  int unsigned LargestOrder = 7,
    parameter  bit          Reserve      = 1'b0,
    parameter  bit          Halves       = 1'b0,
    localparam int unsigned ZoneIdxWidth = (Zones > 1) ? $clog2(Zones) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic built_i,
    input logic [Zones-1:0][UnitBits-1:0] list_valid_i,
    input logic [UnitBits-1:0] list_single_i,
    output logic search_found_o,
    output logic [OrderWidth-1:0] search_order_o,
    output logic [ZoneIdxWidth-1:0] search_zone_o,
    output logic reserve_short_o,
    output logic whole_take_o,
    input logic alloc_valid_i,
    output logic alloc_ready_o,
    input logic [UnitsWidth-1:0] alloc_units_i,
    input logic alloc_reserve_i,
    input logic alloc_held_i,
    input logic rsp_ack_i,
    output logic alloc_live_o,
    output logic alloc_reserve_o,
    output logic alloc_held_o,
    input logic rsp_grant_i,
    input logic rsp_refuse_i,
    input logic [UnitBits-1:0] rsp_base_i,
    input logic rsp_whole_i,
    output logic rsp_valid_o,
    output gbl_alloc_rsp_t rsp_o,
    output logic [UnitsWidth:0] alloc_units_o,
    output logic [OrderWidth-1:0] alloc_order_o,
    output logic alloc_bad_o,
    output logic alloc_pad_o,
    output logic [UnitBits-1:0] pad_unit_o,
    input logic free_valid_i,
    output logic free_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PoolAddrWidth-1:0] free_base_i,  // bits above the pool's size are zero
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [UnitsWidth-1:0] free_units_i,
    input logic free_whole_i,
    input logic free_hold_i,
    input logic held_load_i,
    input logic [UnitBits-1:0] held_base_i,
    input logic [UnitBits-1:0] held_skip_i,
    input logic [UnitsWidth:0] held_units_i,
    output logic [UnitsWidth:0] free_return_units_o,
    output logic free_piece_valid_o,
    output logic free_piece_ready_o,
    output logic [UnitBits-1:0] free_piece_base_o,
    output logic [OrderWidth-1:0] free_piece_order_o,
    input logic free_take_i,
    input logic tail_load_i,
    input logic [UnitBits-1:0] tail_base_i,
    output logic [UnitBits-1:0] block_base_o,
    output logic tail_left_o,
    output logic [UnitBits-1:0] tail_piece_base_o,
    output logic [OrderWidth-1:0] tail_piece_order_o,
    input logic tail_take_i
);

  localparam int unsigned OrderIdxWidth = (UnitBits > 1) ? $clog2(UnitBits) : 1;

  typedef logic [UnitBits-1:0] unit_t;
  typedef logic [UnitsWidth:0] count_t;
  typedef logic [OrderWidth-1:0] order_t;

  // The order found is always below the list count. The clamp only keeps the
  // read inside the array, whose length is not a power of two.
  function automatic logic [OrderIdxWidth-1:0] order_idx(input order_t order);
    return (32'(order) < UnitBits) ? OrderIdxWidth'(order) : OrderIdxWidth'(UnitBits - 1);
  endfunction

  function automatic order_t lowest_set(input count_t count);
    order_t order;
    order = '0;
    for (int bit_index = UnitsWidth; bit_index >= 0; bit_index--) begin
      if (count[bit_index]) order = order_t'(bit_index);
    end
    return order;
  endfunction

  // Alignment of a unit, with unit 0 aligned to every order
  function automatic order_t unit_align(input unit_t unit);
    order_t order;
    order = order_t'(UnitBits);
    for (int bit_index = UnitBits - 1; bit_index >= 0; bit_index--) begin
      if (unit[bit_index]) order = order_t'(bit_index);
    end
    return order;
  endfunction

  function automatic order_t highest_set(input count_t count);
    order_t order;
    order = '0;
    for (int bit_index = 0; bit_index <= UnitsWidth; bit_index++) begin
      if (count[bit_index]) order = order_t'(bit_index);
    end
    return order;
  endfunction

  // ---------------------------------------------------------------------------
  // Allocation slot: busy from acceptance until the response is taken
  // ---------------------------------------------------------------------------

  logic   alloc_busy_q;
  count_t alloc_units_q;
  order_t alloc_order_q;
  logic   alloc_reserve_q;
  logic   alloc_held_q;
  logic   alloc_pad_q;
  count_t alloc_last_q;
  count_t alloc_rounded;
  order_t alloc_order;

  assign alloc_ready_o = built_i && !alloc_busy_q;
  assign alloc_rounded = gbl_alloc_round(Pair, count_t'(alloc_units_i));
  assign alloc_order   = gbl_alloc_order(alloc_rounded);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_busy_q    <= 1'b0;
      alloc_units_q   <= '0;
      alloc_order_q   <= '0;
      alloc_reserve_q <= 1'b0;
      alloc_held_q    <= 1'b0;
      alloc_pad_q     <= 1'b0;
      alloc_last_q    <= '0;
    end else if (alloc_valid_i && alloc_ready_o) begin
      alloc_busy_q    <= 1'b1;
      alloc_units_q   <= alloc_rounded;
      alloc_order_q   <= alloc_order;
      alloc_reserve_q <= alloc_reserve_i;
      alloc_held_q    <= alloc_held_i;
      alloc_pad_q     <= Halves && alloc_units_i[0] && (alloc_rounded != count_t'(alloc_units_i));
      alloc_last_q    <= count_t'(alloc_units_i) - count_t'(1);
    end else if (rsp_ack_i) begin
      alloc_busy_q <= 1'b0;
    end
  end

  assign alloc_units_o   = alloc_units_q;
  assign alloc_reserve_o = alloc_reserve_q;
  assign alloc_held_o    = alloc_held_q;
  assign alloc_pad_o   = alloc_pad_q;
  assign alloc_order_o = alloc_order_q;

  // No unit, or more than the largest array of the pool, is refused
  assign alloc_bad_o   = (alloc_units_q == '0) || (32'(alloc_order_q) > LargestOrder);

  // Response, held until the top takes it
  logic  rsp_valid_q;
  logic  rsp_ok_q;
  logic  rsp_whole_q;
  unit_t rsp_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_ok_q    <= 1'b0;
      rsp_whole_q <= 1'b0;
      rsp_base_q  <= '0;
    end else if (rsp_grant_i || rsp_refuse_i) begin
      rsp_valid_q <= 1'b1;
      rsp_ok_q    <= rsp_grant_i;
      rsp_whole_q <= rsp_grant_i && rsp_whole_i;
      rsp_base_q  <= rsp_grant_i ? rsp_base_i : '0;
    end else if (rsp_ack_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  assign alloc_live_o = alloc_busy_q && !rsp_valid_q;
  assign rsp_valid_o  = rsp_valid_q;
  assign rsp_o.ok     = rsp_ok_q;
  assign rsp_o.whole  = rsp_whole_q;
  assign rsp_o.base   = PoolAddrWidth'(rsp_base_q);

  // Zone and list to take from. A request held at its exact size takes the
  // lowest zone with a block of its order or above, a larger one the highest,
  // and within the zone the smallest such list.
  logic   [   Zones-1:0][UnitBits-1:0] search_hits;
  logic   [   Zones-1:0]               zone_hit;
  order_t [   Zones-1:0]               zone_order;
  logic                                alloc_large;
  logic   [UnitBits-1:0]               last_block;
  logic   [UnitBits-1:0]               listed_any;

  assign alloc_large = 32'(alloc_units_q) > ExactUnitsMax;

  always_comb begin
    for (int zone = 0; zone < Zones; zone++) begin
      zone_order[zone] = '0;
      for (int order = 0; order < UnitBits; order++) begin
        search_hits[zone][order] = list_valid_i[zone][order] && (order_t'(order) >= alloc_order_q);
      end
      for (int order = UnitBits - 1; order >= 0; order--) begin
        if (search_hits[zone][order]) zone_order[zone] = order_t'(order);
      end
      zone_hit[zone] = search_hits[zone] != '0;
    end
  end

  always_comb begin
    search_zone_o = '0;
    if (alloc_large) begin
      for (int zone = 0; zone < Zones; zone++) begin
        if (zone_hit[zone]) search_zone_o = ZoneIdxWidth'(zone);
      end
    end else begin
      for (int zone = Zones - 1; zone >= 0; zone--) begin
        if (zone_hit[zone]) search_zone_o = ZoneIdxWidth'(zone);
      end
    end
  end

  assign search_order_o = zone_order[search_zone_o];
  assign search_found_o = zone_hit != '0;

  // The reserve is kept in a pool of one zone. The lists below the order
  // found are empty down to the request's order, so a block found at the
  // reserve order is the last one there when its list holds it alone and
  // nothing is listed above it. The reserve is the largest array's order, and
  // no request is larger, so splitting a block above it always leaves one of
  // the reserve order behind.
  always_comb begin
    listed_any = '0;
    for (int zone = 0; zone < Zones; zone++) listed_any |= list_valid_i[zone];
    for (int order = 0; order < UnitBits; order++) begin
      last_block[order] = list_single_i[order] && ((listed_any >> (order + 1)) == '0);
    end
  end

  assign reserve_short_o = Reserve && !alloc_reserve_q
      && (32'(search_order_o) == LargestOrder) && last_block[order_idx(
      search_order_o
  )];

  // A smaller request with the reserve bit takes that last block whole, so
  // that it comes back whole when freed. A request of the reserve order takes
  // it as any request would.
  assign whole_take_o = Reserve && alloc_reserve_q && !alloc_held_q
      && (32'(alloc_order_q) < LargestOrder) && (32'(search_order_o) == LargestOrder)
      && last_block[order_idx(
      search_order_o
  )];

  // ---------------------------------------------------------------------------
  // Free slot, loaded from limbo or by a free of unpublished blocks
  // ---------------------------------------------------------------------------

  // A free hands out the largest aligned piece at its base that fits the
  // units left. From a block's first unit that is the units' pieces largest
  // first. The rest of a held block starts inside it, so its pieces first
  // rise to the alignment of the units left and then fall.
  //
  // The base moves past a piece, or past the held request's units, in the
  // clock after the take or the load, from a registered step. The add then
  // starts from flops alone, so synthesis cannot merge it into the load
  // from the engine's free, which would put the whole free handshake in
  // front of a carry chain. A piece is not offered while its base is moving.
  // The sequencer spends at least two clocks on every piece, so only the
  // first piece of a held block's rest waits for it.
  logic   free_valid_q;
  unit_t  free_base_q;
  logic   free_step_q;
  unit_t  free_add_q;
  count_t free_left_q;
  count_t free_left_next;
  order_t free_fit_order;
  order_t free_base_order;
  logic   free_load;

  assign free_ready_o = built_i && !free_valid_q && !free_hold_i;
  assign free_load = (free_valid_i && free_ready_o) || held_load_i;
  assign free_fit_order = highest_set(free_left_q);
  assign free_base_order = unit_align(free_base_q);
  assign free_piece_order_o = (free_base_order < free_fit_order) ? free_base_order : free_fit_order;
  assign free_piece_base_o = free_base_q;
  assign free_piece_valid_o = free_valid_q;
  assign free_piece_ready_o = !free_step_q;
  assign free_left_next = free_left_q - (count_t'(1) << free_piece_order_o);

  // Units loaded: the rest of a held block, the whole reserve block, or a
  // free rounded as its request was
  always_comb begin
    free_return_units_o = gbl_alloc_round(Pair, count_t'(free_units_i));
    if (free_whole_i) free_return_units_o = count_t'(1) << LargestOrder;
    if (held_load_i) free_return_units_o = held_units_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_base_q  <= '0;
      free_left_q  <= '0;
      free_step_q  <= 1'b0;
      free_add_q   <= '0;
    end else if (free_load) begin
      free_valid_q <= free_return_units_o != '0;
      free_base_q  <= held_load_i ? held_base_i : unit_t'(free_base_i);
      free_left_q  <= free_return_units_o;
      free_step_q  <= held_load_i;
      free_add_q   <= held_skip_i;
    end else if (free_take_i) begin
      free_valid_q <= free_left_next != '0;
      free_left_q  <= free_left_next;
      free_step_q  <= 1'b1;
      free_add_q   <= unit_t'(1) << free_piece_order_o;
    end else if (free_step_q) begin
      free_base_q <= free_base_q + free_add_q;
      free_step_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Tail of a granted block
  // ---------------------------------------------------------------------------

  unit_t  tail_base_q;
  count_t tail_left_q;
  unit_t  block_base_q;

  assign tail_piece_order_o = lowest_set(tail_left_q);
  assign tail_piece_base_o  = tail_base_q;
  assign tail_left_o        = tail_left_q != '0;
  assign block_base_o       = block_base_q;

  // An odd array in a block held whole ends in a lower half whose upper half
  // nothing else writes, so that row is cleared before the response
  assign pad_unit_o         = block_base_q + unit_t'(alloc_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_base_q  <= '0;
      tail_left_q  <= '0;
      block_base_q <= '0;
    end else if (tail_load_i) begin
      block_base_q <= tail_base_i;
      tail_base_q  <= tail_base_i + unit_t'(alloc_units_q);
      tail_left_q  <= (count_t'(1) << alloc_order_q) - alloc_units_q;
    end else if (tail_take_i) begin
      tail_base_q <= tail_base_q + (unit_t'(1) << tail_piece_order_o);
      tail_left_q <= tail_left_q & (tail_left_q - count_t'(1));
    end
  end

endmodule
