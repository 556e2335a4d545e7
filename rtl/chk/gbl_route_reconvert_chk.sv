// Assertions for gbl_route_reconvert
module gbl_route_reconvert_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       start_i,
    input logic                                       busy_o,
    input logic                 [DrainCountWidth-1:0] retire_count_i,
    input logic                                       alloc_valid_o,
    input logic                                       alloc_ready_i,
    input gbl_alloc_req_t                             alloc_req_o,
    input logic                 [         Levels-1:0] job_valid_o,
    input gbl_route_node_job_t                        job_o,
    input logic                 [         Levels-1:0] job_busy_i,
    input gbl_route_level_idx_t                       scan_level_o,
    input logic                                       scan_valid_i,
    input logic                 [         Stride-1:0] scan_pos_i,
    input logic                                       commit_valid_o,
    input logic                 [     LevelWidth-1:0] commit_level_o,
    input logic                                       free_valid_o,
    input logic                                       free_ready_i,
    input gbl_free_t                                  free_o,
    input gbl_perr_t                                  perr_o,
    input logic                                       scanning,
    input logic                                       scan_sent,
    input logic                                       checking,
    input logic                                       copying,
    input logic                                       committing,
    input logic                                       idle,
    input logic                 [DrainCountWidth-1:0] mark,
    input logic                                       passed,
    input logic                 [     LevelWidth-1:0] keeper,
    input logic                 [ChildCountWidth-1:0] count,
    input logic                 [ChildCountWidth-1:0] returned,
    input gbl_node_t                                  parent_word
);

  logic [Stride:0] next_pos_q;

  // The job starts from idle, on a keeper below the root whose parent's
  // array it has counted
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle);

  a_keeper_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !idle |-> keeper != '0 && 32'(keeper) < Levels && count != '0);

  // Sibling scan: one job on the keeper's bank over the whole parent array,
  // offered only once every copier has ended the first commit's jobs, and a
  // stream of every node of that array in child-bit order
  a_scan_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !idle |-> 32'(scan_level_o) == 32'(keeper));

  a_scan_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o != '0 && scanning |-> job_valid_o == Levels'(1) << keeper && job_o.scan
        && !scan_sent && !job_o.old_leaf && job_o.old_bits == parent_word.child_bitmap
        && job_o.new_bits == job_o.old_bits && job_o.old_base == parent_word.child_base);

  a_scan_after_jobs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o != '0 && scanning |-> job_busy_i == '0);

  a_scan_only_in_scan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_o != '0 && job_o.scan |-> scanning);

  a_scan_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_valid_i && scanning |-> scan_sent && parent_word.child_bitmap[scan_pos_i]
        && (Stride + 1)'(scan_pos_i) >= next_pos_q);

  a_scan_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) returned <= count);

  // The check judges the array only once every node has come
  a_scan_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checking |-> returned == count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_pos_q <= '0;
    end else if (idle) begin
      next_pos_q <= '0;
    end else if (scan_valid_i && scanning) begin
      next_pos_q <= (Stride + 1)'(scan_pos_i) + 1'b1;
    end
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
    .scanning   (state_q == RecScan),
    .scan_sent  (scan_sent_q),
    .checking   (state_q == RecCheck),
    .copying    (state_q == RecCopy),
    .committing (state_q == RecCommit),
    .idle       (state_q == RecIdle),
    .mark       (mark_q),
    .passed     (passed_q),
    .keeper     (keeper_q),
    .count      (count_q),
    .returned   (returned_q),
    .parent_word(parent_word_q)
);
