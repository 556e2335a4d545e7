// Assertions for gbl_admit
module gbl_admit_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    localparam int unsigned SlotWidth = 4,
    localparam int unsigned StoreDepth = ResultFifoDepth - 1,
    localparam int unsigned StoreCountWidth = $clog2(StoreDepth + 1)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              init_done_i,
    input logic                              key_valid_i,
    input logic                              key_ready_o,
    input gbl_key_t                          key_data_i,
    input logic                              lk_valid_o,
    input gbl_key_t                          lk_key_o,
    input logic                              fifo_valid_i,
    input logic                              res_valid_o,
    input logic                              res_ready_i,
    input gbl_result_t                       res_data_o,
    input logic        [      SlotWidth-1:0] slot_q,
    input logic        [    CreditWidth-1:0] credit_count_q,
    input logic        [StoreCountWidth-1:0] store_count_q,
    input logic                              store_write,
    input logic                              store_read
);

  localparam logic [SlotWidth-1:0] SlotReserved = 4'd15;
  localparam int unsigned OrderPtrWidth = $clog2(ResultFifoDepth);

  logic                    key_accept;
  logic                    res_fire;
  logic [ CreditWidth-1:0] outstanding_q;
  logic [ClkFifoWrite-1:0] accept_history_q;

  assign key_accept = key_valid_i && key_ready_o;
  assign res_fire   = res_valid_o && res_ready_i;

  // Properties spell out their handshakes on the ports, because Verilator 5.052 can
  // sample a net derived in this module after the clock edge.

  // Results accepted but not yet transferred
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (key_accept != res_fire) begin
      outstanding_q <= key_accept ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // Key ids of accepted keys in order, at most ResultFifoDepth owed
  logic [   KeyIdWidth-1:0] order_id_q [ResultFifoDepth];
  logic [OrderPtrWidth-1:0] order_wr_q;
  logic [OrderPtrWidth-1:0] order_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else begin
      if (key_accept) begin
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (res_fire) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_accept) begin
      order_id_q[order_wr_q] <= key_data_i.key_id;
    end
  end

  // Accepted keys by age, bit 0 being the previous clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_history_q <= '0;
    end else begin
      accept_history_q <= {accept_history_q[ClkFifoWrite-2:0], key_accept};
    end
  end

  // Reset
  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !key_ready_o && !res_valid_o && !lk_valid_o)
  else $error("key_ready, res_valid or lk_valid high in reset");

  // Admission
  a_ready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_ready_o |-> init_done_i && (slot_q != SlotReserved) && (credit_count_q != '0))
  else $error("key_ready high in the reserved slot, before init_done or without credit");

  a_ready_when_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_done_i && (slot_q != SlotReserved) && (credit_count_q != '0) |-> key_ready_o)
  else $error("key_ready low although a key may be accepted");

  // The first clock out of reset has no previous count to compare with
  a_slot_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) |-> slot_q == SlotWidth'($past(slot_q) + 1'b1))
  else $error("slot counter did not advance");

  a_lk_one_per_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid_i && key_ready_o |=> lk_valid_o && (lk_key_o == $past(
      key_data_i
  )))
  else $error("accepted key missing from lk_valid_o/lk_key_o");

  a_lk_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(key_valid_i && key_ready_o) |=> !lk_valid_o)
  else $error("lk_valid_o without an accepted key");

  // Credits
  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_count_q <= CreditWidth'(ResultFifoDepth))
  else $error("credit count above the FIFO depth");

  a_credit_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_count_q == CreditWidth'(ResultFifoDepth) - outstanding_q)
  else $error("credit count differs from 64 minus results outstanding");

  a_no_result_without_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o && res_ready_i |-> outstanding_q != '0)
  else $error("result transferred with no lookup outstanding");

  // The formal harness proves the same rule with a tagged key
  a_one_result_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_o && res_ready_i |-> (outstanding_q != '0) &&
      (res_data_o.key_id == order_id_q[order_rd_q]))
  else $error("result not the next accepted key in order, or with no key owed");

  // Pipeline return
  a_fifo_write_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_valid_i == accept_history_q[ClkFifoWrite-1])
  else $error("fifo_valid_i not exactly ClkFifoWrite clocks after an accepted key");

  // Result FIFO
  a_store_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_write |-> 32'(store_count_q) < StoreDepth)
  else $error("result FIFO written when full");

  a_store_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_read |-> store_count_q != '0)
  else $error("result FIFO read when empty");

  a_store_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(store_count_q) <= StoreDepth)
  else $error("result FIFO count out of range");

  // Result stream
  a_res_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_o && !res_ready_i |=> res_valid_o)
  else $error("res_valid_o dropped before res_ready_i");

  a_res_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o && !res_ready_i |=> $stable(
      res_data_o
  ))
  else $error("res_data_o changed while waiting for res_ready_i");

endmodule

bind gbl_admit gbl_admit_chk u_chk (.*);
