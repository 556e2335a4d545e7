// Assertions for gbl_route_reconvert
module gbl_route_reconvert_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      start_i,
    input logic                                      busy_o,
    input logic                [DrainCountWidth-1:0] retire_count_i,
    input gbl_mnt_req_t        [         Levels-1:0] mnt_req_o,
    input logic                [         Levels-1:0] mnt_gnt_i,
    input logic                                      alloc_valid_o,
    input logic                                      alloc_ready_i,
    input gbl_alloc_req_t                            alloc_req_o,
    input logic                [         Levels-1:0] job_valid_o,
    input gbl_route_node_job_t                       job_o,
    input logic                [         Levels-1:0] job_busy_i,
    input logic                                      commit_valid_o,
    input logic                [     LevelWidth-1:0] commit_level_o,
    input logic                                      free_valid_o,
    input logic                                      free_ready_i,
    input gbl_free_t                                 free_o,
    input gbl_perr_t                                 perr_o,
    input logic                                      reading,
    input logic                                      copying,
    input logic                                      committing,
    input logic                                      idle,
    input logic                [DrainCountWidth-1:0] mark,
    input logic                                      passed,
    input logic                [     LevelWidth-1:0] keeper,
    input logic                [ChildCountWidth-1:0] count,
    input logic                [ChildCountWidth-1:0] issued,
    input logic                [ChildCountWidth-1:0] returned
);

  logic [Levels-1:0] req_valid;

  for (genvar bank = 0; bank < Levels; bank++) begin : g_valid
    assign req_valid[bank] = mnt_req_o[bank].valid;
  end

  // The job starts from idle, on a keeper below the root whose parent's
  // array it has counted
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle);

  a_keeper_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !idle |-> keeper != '0 && 32'(keeper) < Levels && count != '0);

  // Sibling reads: one bank, reads only, never more than the array holds
  a_read_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid != '0 |-> reading);

  a_read_one_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      req_valid
  ) && (req_valid == '0 || req_valid == Levels'(1) << keeper));

  a_read_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid != '0 |-> !mnt_req_o[keeper].we && !mnt_req_o[keeper].fill);

  a_read_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) returned <= issued && issued <= count);

  for (genvar bank = 0; bank < Levels; bank++) begin : g_bank
    a_req_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_req_o[bank].valid && !mnt_gnt_i[bank] |=> mnt_req_o[bank].valid && $stable(
        mnt_req_o[bank]
    ));
  end

  // One leaf-sized block from the parent's pool, with the reserve bit
  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_o && !alloc_ready_i |=> alloc_valid_o && $stable(
      alloc_req_o
  ));

  a_alloc_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_o |-> alloc_req_o.reserve && alloc_req_o.unit_count == UnitsWidth'(count)
        && 32'(alloc_req_o.pool) == 32'(keeper) - 1);

  // Jobs go to an idle copier, the array copy on the keeper's bank and the
  // commit on the parent's, and the commit sets the leaf flag
  a_job_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(job_valid_o));

  a_job_idle_copier :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (job_valid_o & job_busy_i) == '0);

  a_job_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o != '0 && copying |-> job_valid_o == Levels'(1) << keeper
        && !job_o.old_leaf && job_o.new_leaf && job_o.old_bits == job_o.new_bits
        && !job_o.new_valid);

  a_job_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o != '0 && committing |-> job_valid_o == Levels'(1) << (keeper - 1'b1)
        && job_o.new_word.child_leaf && !job_o.new_leaf);

  // The second commit follows the first one's mark, at the keeper's parent
  a_commit_after_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_valid_o |-> committing && commit_level_o == keeper - 1'b1);

  a_commit_mark_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    committing && job_valid_o != '0 |-> passed && gbl_mark_passed(
      retire_count_i, mark
  ));

  // The old array goes to limbo with the second commit's mark, and holds still
  a_free_limbo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o |-> !free_o.now && free_o.mark == mark
        && free_o.unit_count == UnitsWidth'(2 * count) && 32'(free_o.pool) == 32'(keeper) - 1);

  a_free_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ));

  // Busy is its own flop and must follow the state
  a_busy_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o == !idle);

  // A reconversion that runs to its end, and one stopped by a child
  c_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_o);

  c_bad_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) perr_o.valid);

endmodule

bind gbl_route_reconvert gbl_route_reconvert_chk u_route_reconvert_chk (
    .*,
    .reading   (state_q == RecRead),
    .copying   (state_q == RecCopy),
    .committing(state_q == RecCommit),
    .idle      (state_q == RecIdle),
    .mark      (mark_q),
    .passed    (passed_q),
    .keeper    (keeper_q),
    .count     (count_q),
    .issued    (issued_q),
    .returned  (returned_q)
);
