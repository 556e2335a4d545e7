// Assertions for gbl_node_alloc_pool
module gbl_node_alloc_pool_chk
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
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input gbl_alloc_seq_e                                        state_q,
    input logic                 [  OrderWidth-1:0]               op_order_q,
    input logic                 [    UnitBits-1:0]               op_base_q,
    input logic                 [ZoneIdxWidth-1:0]               op_zone,
    input logic                 [  OrderWidth-1:0]               split_order_q,
    input logic                                                  split_clear_q,
    input logic                 [    UnitBits-1:0]               buddy,
    input logic                 [    UnitBits-1:0]               head_of_order,
    input logic                                                  list_of_order,
    input logic                                                  stray_of_order,
    input logic                 [    UnitBits-1:0]               count_of_order,
    input logic                 [    UnitBits-1:0]               op_count_q,
    input logic                                                  op_listed_q,
    input logic                                                  next_valid_q,
    input logic                                                  req_grant,
    input logic                                                  req_last,
    input logic                 [       Zones-1:0][UnitBits-1:0] op_list,
    input logic                 [       Zones-1:0][UnitBits-1:0] split_list,
    input logic                                                  list_head_we,
    input logic                                                  list_count_we,
    input logic                                                  list_valid_we,
    input logic                                                  split_list_we,
    input gbl_alloc_stat_step_t                                  stat_step_d,
    input logic                                                  init_done_i,
    input gbl_mnt_req_t                                          req,
    input logic                                                  free_valid_i,
    input logic                                                  free_keep_i,
    input logic                                                  hold_ready_o,
    input logic                                                  hold_valid_q,
    input logic                                                  held_go,
    input logic                                                  held_fits,
    input logic                                                  reserve_grant,
    input logic                                                  reserve_out_q,
    input logic                                                  alloc_live,
    input logic                                                  alloc_held,
    input logic                                                  free_take,
    input logic                                                  free_valid,
    input logic                                                  free_settled
);

  logic abandon;

  assign abandon = stat_step_d.kind == StatLeak;

  // The free slot's base moves a clock after a take, and no piece is taken
  // before it has
  a_free_take_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_take |-> free_valid && free_settled)
  else $error("pool %0d took a free piece while its base was moving", Pool);

  // The list flops are indexed by clamped orders, which is exact only in range
  a_order_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(op_order_q) < UnitBits)
  else $error("pool %0d order beyond its top list", Pool);

  a_split_order_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == SeqSplit) && !split_clear_q |->
      32'(split_order_q) < UnitBits)
  else $error("pool %0d split order beyond its top list", Pool);

  // A list is dropped only for a record reached through its head flops
  a_abandon_from_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abandon |-> (state_q == SeqPopCheck) || (state_q == SeqInsertCheck)
      || ((state_q == SeqBuddyCheck) && (head_of_order == buddy)))
  else $error("pool %0d abandoned a list for a record off its head", Pool);

  a_unlink_keeps_lists :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SeqUnlinkCheck |->
      !list_head_we && !list_count_we && !list_valid_we && !split_list_we && !abandon)
  else $error("pool %0d changed its lists on an unlink check", Pool);

  // The registered count of the current list matches its flops wherever the
  // sequencer or the buddy check reads it
  logic count_used;

  assign count_used = (state_q inside {SeqPopCheck, SeqBuddyCheck, SeqInsertCheck, SeqUnlinkWrite})
      || ((state_q == SeqInsertWrite) && list_of_order)
      || ((state_q == SeqBuild) && list_of_order && req_grant && req_last);

  a_count_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_used |-> op_count_q == count_of_order)
  else $error("pool %0d registered list count disagrees with its flops", Pool);

  a_listed_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == SeqBuddyCheck) || ((state_q == SeqBuild) && req.valid) |->
      op_listed_q == list_of_order)
  else $error("pool %0d registered list flag disagrees with its flops", Pool);

  a_insert_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SeqInsertWrite |-> next_valid_q == list_of_order)
  else $error("pool %0d inserts with a next link that disagrees with its list", Pool);

  // The lists named a clock ahead are those of the zone and order flops.
  // Every list write and every read of the operation's list goes by them.
  function automatic logic [Zones-1:0][UnitBits-1:0] list_of(input logic [ZoneIdxWidth-1:0] zone,
                                                             input logic [OrderWidth-1:0] order);
    logic [Zones-1:0][UnitBits-1:0] list;
    list = '0;
    if (32'(order) < UnitBits) list[(Zones==1)?0 : zone][order] = 1'b1;
    return list;
  endfunction

  a_op_list_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_list == list_of(op_zone, op_order_q))
  else $error("pool %0d operation list register disagrees with its zone and order", Pool);

  a_split_list_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_list == list_of(
      op_zone, split_clear_q ? '0 : split_order_q
  ))
  else $error("pool %0d split list register disagrees with its zone and order", Pool);

  // The registered request valid matches the state it stands for
  a_request_valid_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != SeqBuild |-> req.valid == (state_q inside {SeqPopRead, SeqSplit, SeqBuddyRead,
      SeqUnlinkRead, SeqUnlinkWrite, SeqInsertRead, SeqInsertWrite, SeqPadWrite}))
  else $error("pool %0d request valid disagrees with its state", Pool);

  a_build_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == SeqBuild) && req.valid |-> init_done_i)
  else $error("pool %0d builds its lists before the tables are clear", Pool);

  // After an abandon, blocks off the head may be left behind and are never unlinked
  a_stray_head_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SeqUnlinkRead |-> !stray_of_order)
  else $error("pool %0d unlinks a buddy off the head of an abandoned order", Pool);

  // Hold and reserve block. The top offers a kept free only to an empty hold,
  // the engine asks a held block for no more than it holds, and only one
  // block is taken whole from the reserve at a time.
  localparam int unsigned LargestOrder = gbl_alloc_largest_order(Pool, Units);

  a_hold_fill_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i && free_keep_i |-> hold_ready_o && !hold_valid_q)
  else $error("pool %0d kept a block over a full hold", Pool);

  a_held_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_go |-> held_fits)
  else $error("pool %0d held request larger than its held block", Pool);

  a_held_takes_no_list_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_live && alloc_held |-> !(state_q inside {SeqPopRead, SeqPopCheck, SeqSplit}))
  else $error("pool %0d took a list block for a held request", Pool);

  a_whole_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_grant |-> !reserve_out_q && (op_order_q == OrderWidth'(LargestOrder)))
  else $error("pool %0d took a second block whole, or one of another order", Pool);

  // Every free block lies inside one zone, checked here for each block put on
  // a list, and for each list head in the lists' checker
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

  // The zone register follows the current block, which merges and tail
  // pieces keep in the zone it had
  a_zone_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) zone_of(op_base_q) == 32'(op_zone))
  else $error("pool %0d zone register disagrees with its block", Pool);

  a_insert_in_zone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {SeqInsertWrite, SeqBuild} |->
      (zone_of(
      op_base_q
  ) == 32'(op_zone)) && (zone_of(
      last_unit(op_base_q, op_order_q)
  ) == 32'(op_zone)))
  else $error("pool %0d lists a block that leaves its zone", Pool);

endmodule

bind gbl_node_alloc_pool gbl_node_alloc_pool_chk #(
    .Pool (Pool),
    .Units(Units)
) u_chk (.*);
