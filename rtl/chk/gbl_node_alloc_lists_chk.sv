// Assertions for gbl_node_alloc_lists
module gbl_node_alloc_lists_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_node_alloc_pkg::*;
#(
    parameter  int unsigned Pool         = 0,
    parameter  int unsigned Units        = gbl_pool_units(Pool),
    localparam int unsigned UnitBits     = $clog2(Units),
    localparam int unsigned Zones        = 1 << gbl_alloc_zone_bits(Pool, Units),
    localparam int unsigned ZoneIdxWidth = (Zones > 1) ? $clog2(Zones) : 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic [   Zones-1:0][UnitBits-1:0] op_list_q,
    input logic [   Zones-1:0][UnitBits-1:0] split_list_q,
    input logic                              op_head_we_i,
    input logic                              op_count_we_i,
    input logic                              op_valid_we_i,
    input logic                              split_we_i,
    input logic [UnitBits-1:0]               head_q       [Zones][UnitBits],
    input logic [   Zones-1:0][UnitBits-1:0] list_valid_q
);

  // Each register names one list, and one list is written a clock
  a_op_list_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(op_list_q))
  else $error("pool %0d operation list register names %0d lists", Pool, $countones(op_list_q));

  a_split_list_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(split_list_q))
  else $error("pool %0d split list register names %0d lists", Pool, $countones(split_list_q));

  a_one_list_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      split_we_i |-> !op_head_we_i && !op_count_we_i && !op_valid_we_i)
  else $error("pool %0d writes the split list and the operation list together", Pool);

  // Every listed head lies inside its zone, checked in one loop so that the
  // pool's heads cost one assertion per clock rather than one per zone and
  // order
  localparam longint unsigned ZoneStart1 = gbl_alloc_zone_start(Pool, Units, 1);
  localparam longint unsigned ZoneStart2 = gbl_alloc_zone_start(Pool, Units, 2);
  localparam longint unsigned ZoneStart3 = gbl_alloc_zone_start(Pool, Units, 3);

  function automatic int unsigned zone_of(input longint unsigned unit);
    if (Zones == 1) return 0;
    return int'(unit >= ZoneStart1) + int'(unit >= ZoneStart2) + int'(unit >= ZoneStart3);
  endfunction

  function automatic longint unsigned last_unit(input logic [UnitBits-1:0] base,
                                                input logic [OrderWidth-1:0] order);
    return longint'(base) + (longint'(1) << order) - 1;
  endfunction

  logic                    head_outside;
  logic [ZoneIdxWidth-1:0] head_outside_zone;
  logic [  OrderWidth-1:0] head_outside_order;

  always_comb begin
    head_outside       = 1'b0;
    head_outside_zone  = '0;
    head_outside_order = '0;
    for (int unsigned zone = 0; zone < Zones; zone++) begin
      for (int unsigned order = 0; order < UnitBits; order++) begin
        if (list_valid_q[zone][order] && !head_outside && ((zone_of(
                head_q[zone][order]
            ) != zone) || (zone_of(
                last_unit(head_q[zone][order], OrderWidth'(order))
            ) != zone))) begin
          head_outside       = 1'b1;
          head_outside_zone  = ZoneIdxWidth'(zone);
          head_outside_order = OrderWidth'(order);
        end
      end
    end
  end

  a_head_in_zone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_outside)
  else
    $error(
        "pool %0d zone %0d order %0d: head outside the zone",
        Pool,
        head_outside_zone,
        head_outside_order
    );

endmodule

bind gbl_node_alloc_lists gbl_node_alloc_lists_chk #(
    .Pool (Pool),
    .Units(Units)
) u_chk (.*);
