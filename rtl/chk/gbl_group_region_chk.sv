// Assertions for gbl_group_region

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
module gbl_group_region_chk #(
    parameter int unsigned RecordWords = 4,
    parameter int unsigned RecordAddrWidth = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       op_valid_i,
    input logic                       done_o,
    input logic                       ram_req,
    input logic [RecordAddrWidth-1:0] ram_addr
);

  logic outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
    end else if (op_valid_i) begin
      outstanding_q <= 1'b1;
    end else if (done_o) begin
      outstanding_q <= 1'b0;
    end
  end

  // One operation at a time, one done per operation
  a_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i |-> !outstanding_q)
  else $error("region operation started while another is running");

  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> outstanding_q && !op_valid_i)
  else $error("region done without an operation");

  // Record RAM stays inside its words
  a_addr_in_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_req |-> 32'(ram_addr) < RecordWords)
  else $error("region record word %0d beyond %0d words", ram_addr, RecordWords);

  c_op_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_o);

endmodule

bind gbl_group_region gbl_group_region_chk #(
    .RecordWords    (RecordWords),
    .RecordAddrWidth(RecordAddrWidth)
) u_group_region_chk (.*);
