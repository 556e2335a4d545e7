// Free list heads and block counts of one node allocator pool
//
// Each zone keeps one list per order, with its head, block count and valid
// flag in flops. The sequencer writes at most one list a clock, either the
// operation's list or the list that a split's upper half joins. Both are named
// by one-hot registers loaded from the sequencer's next zone and orders, so a
// list's write enable is one flop and a strobe, and the reads of the
// operation's list are an AND-OR of that flop.
module gbl_node_alloc_lists
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_node_alloc_pkg::*;
#(
    parameter  int unsigned Pool            = 0,
    parameter  int unsigned Units           = gbl_pool_units(Pool),
    parameter  int unsigned OpOrderReset    = 0,
    parameter  int unsigned SplitOrderReset = 0,
    localparam int unsigned UnitBits        = $clog2(Units),
    localparam int unsigned Zones           = 1 << gbl_alloc_zone_bits(Pool, Units),
    localparam int unsigned ZoneIdxWidth    = (Zones > 1) ? $clog2(Zones) : 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [ZoneIdxWidth-1:0]               op_zone_next_i,
    input  logic [  OrderWidth-1:0]               op_order_next_i,
    input  logic [  OrderWidth-1:0]               split_order_next_i,
    input  logic                                  split_clear_next_i,
    input  logic                                  op_head_we_i,
    input  logic                                  op_count_we_i,
    input  logic                                  op_valid_we_i,
    input  logic                                  op_stray_we_i,
    input  logic                                  split_we_i,
    input  logic [    UnitBits-1:0]               head_i,
    input  logic [    UnitBits-1:0]               count_i,
    input  logic                                  valid_i,
    output logic [       Zones-1:0][UnitBits-1:0] op_list_o,
    output logic [       Zones-1:0][UnitBits-1:0] split_list_o,
    output logic [    UnitBits-1:0]               op_head_o,
    output logic [    UnitBits-1:0]               op_count_o,
    output logic                                  op_listed_o,
    output logic                                  op_stray_o,
    input  logic [ZoneIdxWidth-1:0]               search_zone_i,
    input  logic [  OrderWidth-1:0]               search_order_i,
    output logic [    UnitBits-1:0]               search_head_o,
    input  logic [ZoneIdxWidth-1:0]               tail_zone_i,
    input  logic [  OrderWidth-1:0]               tail_order_i,
    output logic                                  tail_listed_o,
    output logic [       Zones-1:0][UnitBits-1:0] list_valid_o,
    output logic [    UnitBits-1:0]               list_single_o
);

  localparam int unsigned OrderIdxWidth = (UnitBits > 1) ? $clog2(UnitBits) : 1;

  typedef logic [UnitBits-1:0] unit_t;
  typedef logic [OrderWidth-1:0] order_t;
  typedef logic [ZoneIdxWidth-1:0] zone_t;
  typedef logic [Zones-1:0][UnitBits-1:0] lists_t;
  typedef logic [Zones-1:0][UnitBits-1:0][UnitBits-1:0] list_masks_t;

  // Orders above the top list never reach here. The clamp only keeps the list
  // reads inside their arrays, whose length is not a power of two.
  function automatic logic [OrderIdxWidth-1:0] order_idx(input order_t order);
    return (32'(order) < UnitBits) ? OrderIdxWidth'(order) : OrderIdxWidth'(UnitBits - 1);
  endfunction

  // A pool of one zone still has a one-bit zone index, which is always zero
  function automatic zone_t zone_idx(input zone_t zone);
    return (Zones > 1) ? zone : zone_t'(0);
  endfunction

  // One-hot list of a zone and order, none for an order above the top list
  function automatic lists_t list_hot(input zone_t zone, input order_t order);
    lists_t hot;
    for (int zone_index = 0; zone_index < Zones; zone_index++) begin
      for (int order_index = 0; order_index < UnitBits; order_index++) begin
        hot[zone_index][order_index] = ((Zones == 1) || (zone == zone_t'(zone_index)))
            && (order == order_t'(order_index));
      end
    end
    return hot;
  endfunction

  // ---------------------------------------------------------------------------
  // Zone sizes
  // ---------------------------------------------------------------------------

  function automatic int unsigned zone_units(input int unsigned zone);
    return gbl_alloc_zone_start(Pool, Units, zone + 1) - gbl_alloc_zone_start(Pool, Units, zone);
  endfunction

  // Blocks stay inside their zone, so a list of a zone holds no block above
  // the zone's size, and at most the zone's units of its order. The flops
  // outside these bounds, and the low head bits below a block's alignment,
  // hold zero.
  function automatic logic list_kept(input int unsigned zone, input int unsigned order);
    return (zone_units(zone) >> order) != 0;
  endfunction

  function automatic lists_t lists_kept();
    lists_t kept;
    for (int zone = 0; zone < Zones; zone++) begin
      for (int order = 0; order < UnitBits; order++) kept[zone][order] = list_kept(zone, order);
    end
    return kept;
  endfunction

  function automatic list_masks_t heads_kept();
    list_masks_t kept;
    for (int zone = 0; zone < Zones; zone++) begin
      for (int order = 0; order < UnitBits; order++) begin
        kept[zone][order] = list_kept(zone, order) ? ~((unit_t'(1) << order) - unit_t'(1)) : '0;
      end
    end
    return kept;
  endfunction

  function automatic list_masks_t counts_kept();
    list_masks_t kept;
    int unsigned count_bits;
    for (int zone = 0; zone < Zones; zone++) begin
      for (int order = 0; order < UnitBits; order++) begin
        count_bits = $clog2((zone_units(zone) >> order) + 1);
        kept[zone][order] = unit_t'((64'(1) << count_bits) - 64'(1));
      end
    end
    return kept;
  endfunction

  localparam lists_t ListsKept = lists_kept();
  localparam list_masks_t HeadsKept = heads_kept();
  localparam list_masks_t CountsKept = counts_kept();

  // ---------------------------------------------------------------------------
  // Operation and split lists, a clock ahead
  // ---------------------------------------------------------------------------

  lists_t op_list_q;
  lists_t split_list_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_list_q    <= list_hot('0, order_t'(OpOrderReset));
      split_list_q <= list_hot('0, order_t'(SplitOrderReset));
    end else begin
      op_list_q    <= list_hot(op_zone_next_i, op_order_next_i);
      split_list_q <= list_hot(op_zone_next_i, split_clear_next_i ? '0 : split_order_next_i);
    end
  end

  assign op_list_o    = op_list_q;
  assign split_list_o = split_list_q;

  // ---------------------------------------------------------------------------
  // Heads, counts, valid flags and abandoned lists
  // ---------------------------------------------------------------------------

  unit_t  head_q       [Zones][UnitBits];
  unit_t  count_q      [Zones][UnitBits];
  lists_t list_valid_q;
  lists_t stray_q;
  lists_t head_we;
  lists_t count_we;
  lists_t valid_we;

  assign head_we  = (op_list_q & {Zones * UnitBits{op_head_we_i}})
      | (split_list_q & {Zones * UnitBits{split_we_i}});
  assign count_we = (op_list_q & {Zones * UnitBits{op_count_we_i}})
      | (split_list_q & {Zones * UnitBits{split_we_i}});
  assign valid_we = (op_list_q & {Zones * UnitBits{op_valid_we_i}})
      | (split_list_q & {Zones * UnitBits{split_we_i}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int zone = 0; zone < Zones; zone++) begin
        for (int order = 0; order < UnitBits; order++) begin
          head_q[zone][order]  <= '0;
          count_q[zone][order] <= '0;
        end
      end
    end else begin
      for (int zone = 0; zone < Zones; zone++) begin
        for (int order = 0; order < UnitBits; order++) begin
          if (head_we[zone][order]) head_q[zone][order] <= head_i & HeadsKept[zone][order];
          if (count_we[zone][order]) count_q[zone][order] <= count_i & CountsKept[zone][order];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= '0;
    end else begin
      for (int zone = 0; zone < Zones; zone++) begin
        for (int order = 0; order < UnitBits; order++) begin
          if (valid_we[zone][order]) list_valid_q[zone][order] <= valid_i && ListsKept[zone][order];
        end
      end
    end
  end

  // Lists that have been abandoned. The blocks behind the bad record keep
  // their records, which nothing tells apart from those of the refilled list,
  // so a merge step at such a list merges only with its head until reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= '0;
    end else if (op_stray_we_i) begin
      stray_q <= stray_q | op_list_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  always_comb begin
    op_head_o  = '0;
    op_count_o = '0;
    for (int zone = 0; zone < Zones; zone++) begin
      for (int order = 0; order < UnitBits; order++) begin
        op_head_o |= head_q[zone][order] & {UnitBits{op_list_q[zone][order]}};
        op_count_o |= count_q[zone][order] & {UnitBits{op_list_q[zone][order]}};
      end
    end
  end

  assign op_listed_o   = (list_valid_q & op_list_q) != '0;
  assign op_stray_o    = (stray_q & op_list_q) != '0;
  assign search_head_o = head_q[zone_idx(search_zone_i)][order_idx(search_order_i)];
  assign tail_listed_o = list_valid_q[zone_idx(tail_zone_i)][order_idx(tail_order_i)];
  assign list_valid_o  = list_valid_q;

  always_comb begin
    for (int order = 0; order < UnitBits; order++) begin
      list_single_o[order] = list_valid_q[0][order] && (count_q[0][order] == unit_t'(1));
    end
  end

endmodule
