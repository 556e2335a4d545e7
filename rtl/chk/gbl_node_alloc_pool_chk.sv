// Assertions for gbl_node_alloc_pool
module gbl_node_alloc_pool_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_node_alloc_pkg::*;
#(
    parameter  int unsigned Pool     = 0,
    parameter  int unsigned Units    = gbl_pool_units(Pool),
    localparam int unsigned UnitBits = $clog2(Units),
    localparam int unsigned Zones    = 1 << gbl_alloc_zone_bits(Pool)
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input gbl_alloc_seq_e                                      state_q,
    input logic                 [OrderWidth-1:0]               op_order_q,
    input logic                 [OrderWidth-1:0]               split_order_q,
    input logic                                                split_clear_q,
    input logic                 [  UnitBits-1:0]               buddy,
    input logic                 [  UnitBits-1:0]               buddy_head,
    input logic                 [     Zones-1:0][UnitBits-1:0] list_valid_q,
    input logic                 [     Zones-1:0][UnitBits-1:0] list_valid_d,
    input logic                 [  UnitBits-1:0]               stray_q,
    input gbl_alloc_stat_step_t                                stat_step_d,
    input logic                                                init_done_i,
    input gbl_mnt_req_t                                        req
);

  logic abandon;

  assign abandon = stat_step_d.kind == StatLeak;

  // The list flops are indexed by clamped orders, which is exact only in range
  a_order_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(op_order_q) < UnitBits)
  else $error("pool %0d order beyond its top list", Pool);

  a_split_order_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == SeqBuild) || ((state_q == SeqSplit) && !split_clear_q) |->
      32'(split_order_q) < UnitBits)
  else $error("pool %0d split order beyond its top list", Pool);

  // A list is dropped only for a record reached through its head flops
  a_abandon_from_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abandon |-> (state_q == SeqPopCheck) || (state_q == SeqInsertCheck)
      || ((state_q == SeqBuddyCheck) && (buddy_head == buddy)))
  else $error("pool %0d abandoned a list for a record off its head", Pool);

  a_unlink_keeps_lists :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SeqUnlinkCheck |-> (list_valid_d == list_valid_q) && !abandon)
  else $error("pool %0d changed its lists on an unlink check", Pool);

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
      (state_q == SeqUnlinkRead) && (32'(op_order_q) < UnitBits) |-> !stray_q[op_order_q])
  else $error("pool %0d unlinks a buddy off the head of an abandoned order", Pool);

endmodule

bind gbl_node_alloc_pool gbl_node_alloc_pool_chk #(
    .Pool (Pool),
    .Units(Units)
) u_chk (.*);
