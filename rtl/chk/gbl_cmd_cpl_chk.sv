// Assertions for gbl_cmd_cpl
module gbl_cmd_cpl_chk
  import gbl_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              push_i,
    input logic                              push_pending_i,
    input gbl_engine_e                       push_engine_i,
    input logic        [    EngineCount-1:0] fill_valid_i,
    input logic                              room_o,
    input logic                              pop,
    input logic        [          Depth-1:0] entry_pending_q,
    input logic        [          Depth-1:0] entry_wait_q,
    input logic        [$clog2(Depth+1)-1:0] count_q,
    input logic                              cpl_tvalid_o,
    input logic                              cpl_tready_i,
    input logic                              cpl_tlast_o,
    input logic                              cpl_tuser_o,
    input logic        [   CmdDataWidth-1:0] cpl_tdata_o,
    input logic        [  $clog2(Depth)-1:0] rd_ptr_q
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic [EngineCount-1:0][CountWidth-1:0] open_q;

  // Commands each engine still owes a completion for
  for (genvar eng = 0; eng < EngineCount; eng++) begin : g_engine
    logic handed;

    assign handed = push_i && push_pending_i && (push_engine_i == gbl_engine_e'(eng));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[eng] <= '0;
      end else if (handed != fill_valid_i[eng]) begin
        open_q[eng] <= handed ? open_q[eng] + 1'b1 : open_q[eng] - 1'b1;
      end
    end

    a_fill_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_i[eng] |-> open_q[eng] != '0)
    else $error("engine %0d completed a command it was never given", eng);
  end

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> room_o)
  else $error("completion pushed into a full queue");

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth)
  else $error("completion queue count past its depth");

  a_pop_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop |-> !entry_pending_q[rd_ptr_q] && !entry_wait_q[rd_ptr_q])
  else $error("completion sent before its engine or its drain mark");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cpl_tvalid_o && !cpl_tready_i) |=>
      (cpl_tvalid_o && $stable(
      {cpl_tdata_o, cpl_tlast_o, cpl_tuser_o}
  )))
  else $error("completion beat changed while stalled");

endmodule

bind gbl_cmd_cpl gbl_cmd_cpl_chk #(.Depth(Depth)) u_chk (.*);
