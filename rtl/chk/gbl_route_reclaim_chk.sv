// Assertions for gbl_route_reclaim
module gbl_route_reclaim_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            start_i,
    input logic                            release_i,
    input logic                            busy_o,
    input gbl_mnt_req_t [      Levels-1:0] mnt_req_o,
    input logic         [      Levels-1:0] mnt_gnt_i,
    input gbl_mnt_rsp_t [      Levels-1:0] mnt_rsp_i,
    input logic                            free_valid_o,
    input logic                            free_ready_i,
    input gbl_free_t                       free_o,
    input logic                            running,
    input logic         [LevelIdxBits-1:0] level,
    input logic         [LevelIdxBits-1:0] top,
    input logic         [  LevelWidth-1:0] last,
    input logic         [             2:0] inflight,
    input logic         [             2:0] words,
    input logic                            leak_add
);

  localparam int unsigned Depth = 4;

  logic [Levels-1:0] req_valid;

  for (genvar bank = 0; bank < Levels; bank++) begin : g_valid
    assign req_valid[bank] = mnt_req_o[bank].valid;
  end

  // Reads in flight never outrun the word buffer
  a_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(inflight) <= Depth);

  a_words_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) words <= inflight);

  // The walk stays between the detached arrays' level and the family's last
  a_level_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running |-> level >= top && LevelWidth'(level) <= last && top != '0);

  // A walk starts only from idle, and reads, frees and counts only while it
  // runs, never before the prune's completion has gone out
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  a_quiet_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !running |-> req_valid == '0 && !leak_add && inflight == '0);

  a_free_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o |-> busy_o);

  // Read data comes back only on the bank of the current level, and never for
  // the root table
  for (genvar bank = 0; bank < Levels; bank++) begin : g_bank
    a_rsp_level :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_rsp_i[bank].rvalid |-> running && level == LevelIdxBits'(bank));

    a_req_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_req_o[bank].valid && !mnt_gnt_i[bank] |=> mnt_req_o[bank].valid && $stable(
        mnt_req_o[bank]
    ));

    a_req_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_req_o[bank].valid |-> !mnt_req_o[bank].we && !mnt_req_o[bank].fill && bank != 0);
  end

  // Frees skip limbo and hold still until taken
  a_free_now :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o |-> free_o.now);

  a_free_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ));

  // Reads in flight together, and a completion sent before the walk may start
  c_pipelined :
  cover property (@(posedge clk_i) disable iff (!rst_ni) running && inflight >= 3'd2);

  c_release_before_mark :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_i && busy_o && !running);

endmodule

bind gbl_route_reclaim gbl_route_reclaim_chk u_route_reclaim_chk (
    .*,
    .running (state_q == RecRun),
    .level   (level_q),
    .top     (top_q),
    .last    (last_q),
    .inflight(3'(inflight_q)),
    .words   (3'(word_count_q)),
    .leak_add(leak_add_q)
);
