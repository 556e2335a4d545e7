// Blocks of the initial free lists of one node allocator pool
//
// After reset each zone's units are cut into their aligned power-of-two
// blocks, rising from the zone's first unit and falling to its end, so an
// order occurs at most twice in a zone. A block's order is that of the lowest
// set bit of its base or of the highest set bit of the units left in its zone,
// whichever is lower. The next block is worked out from the current one in
// three registered steps, and the table request pauses three clocks after
// reset and after each block, so all steps have caught up when the next block
// is written.
module gbl_node_alloc_build
  import gbl_pkg::*;
#(
    parameter int unsigned UnitBits   = 8,
    parameter int unsigned Usable     = 255,
    parameter int unsigned ZoneStart1 = 255,
    parameter int unsigned ZoneStart2 = 255,
    parameter int unsigned ZoneStart3 = 255
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  build_i,
    input  logic                  written_i,
    input  logic [  UnitBits-1:0] base_i,
    input  logic [OrderWidth-1:0] order_i,
    output logic [  UnitBits-1:0] next_base_o,
    output logic [OrderWidth-1:0] next_order_o,
    output logic                  last_o,
    output logic                  gap_o
);

  typedef logic [UnitBits-1:0] unit_t;
  typedef logic [OrderWidth-1:0] order_t;
  typedef logic [UnitBits:0] span_t;

  span_t        after;
  span_t        left;
  logic         last;
  unit_t        base;
  order_t       order;
  span_t        after_q;
  span_t        left_q;
  logic         last_q;
  unit_t        base_q;
  order_t       order_q;
  logic   [1:0] wait_q;

  always_comb begin
    span_t  zone_end;
    order_t rise_order;
    order_t fall_order;
    after    = span_t'(base_i) + (span_t'(1) << order_i);
    zone_end = span_t'(Usable);
    if (after_q < span_t'(ZoneStart3)) zone_end = span_t'(ZoneStart3);
    if (after_q < span_t'(ZoneStart2)) zone_end = span_t'(ZoneStart2);
    if (after_q < span_t'(ZoneStart1)) zone_end = span_t'(ZoneStart1);
    left       = zone_end - after_q;
    rise_order = order_t'(UnitBits);
    for (int bit_index = UnitBits; bit_index >= 0; bit_index--) begin
      if (after_q[bit_index]) rise_order = order_t'(bit_index);
    end
    fall_order = '0;
    for (int bit_index = 0; bit_index <= UnitBits; bit_index++) begin
      if (left_q[bit_index]) fall_order = order_t'(bit_index);
    end
    order = (rise_order < fall_order) ? rise_order : fall_order;
    base  = unit_t'(after_q);
    last  = after_q >= span_t'(Usable);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= '0;
      left_q  <= '0;
      last_q  <= 1'b0;
      base_q  <= '0;
      order_q <= '0;
    end else if (build_i) begin
      after_q <= after;
      left_q  <= left;
      last_q  <= last;
      base_q  <= base;
      order_q <= order;
    end
  end

  // Table requests pause while the steps catch up
  assign gap_o = (build_i && written_i) || (wait_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '1;
    end else begin
      wait_q <= {wait_q[0], build_i && written_i};
    end
  end

  assign next_base_o  = base_q;
  assign next_order_o = order_q;
  assign last_o       = last_q;

endmodule
