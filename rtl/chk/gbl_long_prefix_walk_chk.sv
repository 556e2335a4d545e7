// Assertions for gbl_long_prefix_walk

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
module gbl_long_prefix_walk_chk #(
    parameter  int unsigned MaxMoves     = 8,
    localparam int unsigned PathIdxWidth = $clog2(MaxMoves + 1)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    path_clear_i,
    input logic                    path_push_i,
    input logic                    move_load_i,
    input logic                    move_step_i,
    input logic [PathIdxWidth-1:0] path_len_q,
    input logic [PathIdxWidth-1:0] move_idx_q
);

  a_path_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(path_len_q) <= MaxMoves)
  else $error("cuckoo path longer than %0d moves", MaxMoves);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      path_push_i && !path_clear_i |-> 32'(path_len_q) < MaxMoves)
  else $error("resident pushed onto a full path");

  a_move_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_idx_q <= path_len_q)
  else $error("move index past the end of the path");

  a_move_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      move_step_i |-> !move_load_i && move_idx_q != '0)
  else $error("move step past the new route's write");

endmodule

bind gbl_long_prefix_walk gbl_long_prefix_walk_chk #(.MaxMoves(MaxMoves)) u_chk (.*);
