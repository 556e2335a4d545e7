// Assertions for gbl_route_engine
module gbl_route_engine_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      cmd_valid_i,
    input logic                                      cmd_ready_o,
    input logic                                      cpl_valid_o,
    input logic                                      cpl_ready_i,
    input gbl_eng_cpl_t                              cpl_o,
    input logic                [DrainCountWidth-1:0] admit_count_i,
    input logic                [DrainCountWidth-1:0] retire_count_i,
    input logic                                      alloc_valid_o,
    input logic                                      alloc_ready_i,
    input gbl_alloc_req_t                            alloc_req_o,
    input logic                                      alloc_done_i,
    input gbl_alloc_rsp_t                            alloc_rsp_i,
    input logic                                      free_valid_o,
    input logic                                      free_ready_i,
    input gbl_free_t                                 free_o,
    input gbl_mnt_req_t        [           Levels:0] mnt_req_o,
    input logic                [           Levels:0] mnt_lock_o,
    input logic                [           Levels:0] mnt_gnt_i,
    input gbl_mnt_rsp_t        [           Levels:0] mnt_rsp_i,
    input logic                                      commit_gnt,
    input logic                                      reclaim_busy,
    input logic                                      reclaim_run,
    input logic                                      update_free_valid,
    input logic                                      reclaim_free_valid,
    input logic                                      update_perr_valid,
    input logic                                      reclaim_perr_valid,
    input logic                                      leak_add,
    input logic                                      update_idle,
    input logic                                      mark_live,
    input logic                [DrainCountWidth-1:0] mark,
    input logic                [         Levels-1:0] walk_req,
    input logic                [         Levels-1:0] walk_gnt,
    input logic                [   MntAddrWidth-1:0] walk_row,
    input logic                                      walk_ready,
    input logic                                      walk_take,
    input logic                                      commit_valid,
    input logic                [     LevelWidth-1:0] commit_level,
    input logic                [   MntAddrWidth-1:0] commit_row,
    input logic                                      update_whole,
    input logic                                      update_second,
    input logic                                      update_reserve_free,
    input logic                                      update_committed,
    input logic                                      update_cpl_valid,
    input logic                [         Levels-1:0] node_job_valid,
    input gbl_route_node_job_t [         Levels-1:0] node_job,
    input logic                [         Levels-1:0] node_busy,
    input logic                [         Levels-1:0] update_job_valid,
    input logic                [         Levels-1:0] reconvert_job_valid,
    input logic                [         Levels-1:0] survey_job_valid,
    input logic                                      survey_busy,
    input logic                                      reconvert_busy
);

  logic [       7:0]                   open_q;
  logic [Levels-1:0]                   read_valid_q;
  logic [Levels-1:0]                   read_dirty_q;
  logic [Levels-1:0][MntAddrWidth-1:0] read_row_q;
  logic [Levels-1:0]                   walk_read;
  logic [Levels-1:0]                   row_written;

  // Commands accepted and not yet completed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 8'(cmd_valid_i && cmd_ready_o) - 8'(cpl_valid_o && cpl_ready_i);
    end
  end

  // Rows of the walk's current pass, and whether a commit or a whole-row write
  // rewrote one after it was read. A read at a level forgets the levels below
  // it. A read granted in the clock of a write on its bank reaches the table
  // after that write. A locked write merges a leaf into a row and leaves the
  // other half as it was, so only the commit among them counts.
  assign walk_read = walk_req & walk_gnt;

  // A line write names the row of its lane 0 and rewrites the rows it marks
  function automatic logic line_marks(input gbl_mnt_req_t req, input int unsigned level,
                                      input logic [MntAddrWidth-1:0] row);
    int unsigned lanes;
    lanes = gbl_node_lanes(level);
    return req.lanes != '0 && (row & ~MntAddrWidth'(lanes - 1)) == req.addr
        && req.lanes[32'(row) & (lanes - 1)];
  endfunction

  always_comb begin
    for (int unsigned level = 0; level < Levels; level++) begin
      row_written[level] = (commit_valid && 32'(commit_level) == level
                            && commit_row == read_row_q[level])
          || (mnt_req_o[level].valid && mnt_req_o[level].we && mnt_gnt_i[level]
              && !mnt_lock_o[level]
              && (mnt_req_o[level].lanes == '0 ? mnt_req_o[level].addr == read_row_q[level]
                  : line_marks(mnt_req_o[level], level, read_row_q[level])));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_dirty_q <= '0;
      read_row_q   <= '0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      read_valid_q <= '0;
      read_dirty_q <= '0;
    end else begin
      for (int unsigned level = 0; level < Levels; level++) begin
        if (walk_read[level]) begin
          read_valid_q[level] <= 1'b1;
          read_dirty_q[level] <= 1'b0;
          read_row_q[level]   <= walk_row;
        end else if ((walk_read & ((Levels'(1) << level) - 1'b1)) != '0) begin
          read_valid_q[level] <= 1'b0;
          read_dirty_q[level] <= 1'b0;
        end else if (read_valid_q[level] && row_written[level]) begin
          read_dirty_q[level] <= 1'b1;
        end
      end
    end
  end

  // The back end never plans from a path that was rewritten after its read
  a_walk_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_ready || walk_take |-> read_dirty_q == '0);

  // Completions: only the mark's valid bit may change while one waits, and
  // only by falling once the mark has passed
  a_cpl_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o.status
  ) && $stable(
      cpl_o.info
  ) && $stable(
      cpl_o.mark
  ) && (!cpl_o.mark_valid || $past(
      cpl_o.mark_valid
  )));

  a_cpl_mark_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid_o && cpl_o.mark_valid |-> mark_live && cpl_o.mark == mark);

  a_cpl_one_per_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> open_q != '0);

  a_cpl_open_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q <= 8'd2);

  // The back end takes no plan while the reclaim walk is busy, and the walk
  // reads, frees and counts only while the back end sits idle
  a_reclaim_holds_plan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reclaim_busy |-> !walk_take);

  a_reclaim_runs_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reclaim_run |-> update_idle);

  a_reclaim_one_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(update_free_valid && reclaim_free_valid));

  a_reclaim_one_perr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(update_perr_valid && reclaim_perr_valid));

  a_reclaim_free_now :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reclaim_free_valid |-> free_o.now && update_idle);

  a_leak_in_reclaim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leak_add |-> update_idle);

  a_cpl_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid_o && cpl_o.mark_valid |-> cpl_o.status == StOk);

  // Allocator handshakes
  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_o && !alloc_ready_i |=> alloc_valid_o && $stable(
      alloc_req_o
  ));

  a_alloc_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_o |-> 32'(alloc_req_o.pool) < PoolCount);

  a_free_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ));

  a_free_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o |-> 32'(free_o.pool) < PoolCount);

  // A commit starts only after the previous commit's mark has passed
  a_commit_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_gnt |-> !mark_live || gbl_mark_passed(
      retire_count_i, mark
  ));

  // A held mark is dropped the clock after it passes, so it can never read as
  // ahead again once the counts wrap
  a_mark_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_live && gbl_mark_passed(
      retire_count_i, mark
  ) && !commit_gnt |=> !mark_live);

  // A back-end free's mark is the last commit's, and a new limbo free carries a live one
  a_free_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_free_valid && !free_o.now |-> free_o.mark == mark);

  a_free_mark_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_free_valid && !free_o.now && !$past(
      update_free_valid && !free_ready_i
  ) |-> mark_live);

  // Reserve taken whole. Only the second pass asks for the held block, only
  // the old result array of a whole take is kept, the reserve block is freed
  // only after the second commit, and the command completes only after that.
  a_held_in_second_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_o && alloc_req_o.held |->
      update_whole && update_second && (32'(alloc_req_o.pool) == PoolResult));

  a_keep_after_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_free_valid && free_o.keep |->
      update_whole && !update_second && (32'(free_o.pool) == PoolResult));

  a_reserve_free_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_free_valid && update_second |-> update_committed && update_reserve_free);

  a_whole_completes_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_cpl_valid && update_whole |-> update_second && !update_reserve_free);

  // Builds and commits. A unit is fresh from its allocation until the next
  // commit write. A table write that touches no fresh unit is a commit, and
  // it comes only once every lookup admitted before the previous commit
  // write has retired, so no lookup meets two. A node row counts as a build
  // when either half is fresh, because the last leaf of an odd array is merged
  // into a row whose other half has another owner. A row write of the result
  // memory counts as a build when a lane it marks is fresh, and it must mark
  // fresh lanes alone, because the other words of its row belong to live
  // arrays or free records. A line write of a node bank counts as a build
  // when every row it marks is fresh in both halves. One that marks a row
  // with a unit that is not fresh is a commit, and it marks that row alone.
  typedef struct packed {
    logic [PoolIdWidth-1:0]   pool;
    logic [PoolAddrWidth-1:0] base;
    logic [UnitsWidth-1:0]    unit_count;
  } block_t;

  gbl_alloc_req_t                       alloc_wait_q   [$];
  block_t                               fresh_q        [$];
  logic           [           Levels:0] table_write;
  logic           [           Levels:0] table_fresh;
  logic                                 row_lane_fresh;
  logic                                 row_lane_stale;
  logic           [         Levels-1:0] line_stale;
  logic                                 commit_write;
  logic                                 commit_live_q;
  logic           [DrainCountWidth-1:0] commit_mark_q;

  function automatic logic unit_fresh(input int unsigned pool, input int unsigned unit_idx);
    logic hit;
    hit = 1'b0;
    foreach (fresh_q[idx]) begin
      if (32'(fresh_q[idx].pool) == pool && unit_idx >= 32'(fresh_q[idx].base)
          && unit_idx < 32'(fresh_q[idx].base) + 32'(fresh_q[idx].unit_count)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  always_comb begin
    for (int unsigned tbl = 0; tbl <= Levels; tbl++) begin
      table_write[tbl] = mnt_req_o[tbl].valid && mnt_req_o[tbl].we && mnt_gnt_i[tbl];
      if (tbl == 0) begin
        table_fresh[tbl] = 1'b0;
      end else if (tbl == Levels && mnt_req_o[tbl].lanes != '0) begin
        table_fresh[tbl] = row_lane_fresh;
      end else if (tbl == Levels) begin
        table_fresh[tbl] = unit_fresh(PoolResult, 32'(mnt_req_o[tbl].addr));
      end else if (mnt_req_o[tbl].lanes != '0) begin
        table_fresh[tbl] = !line_stale[tbl];
      end else begin
        table_fresh[tbl] = unit_fresh(tbl - 1, 2 * 32'(mnt_req_o[tbl].addr)) ||
            unit_fresh(tbl - 1, 2 * 32'(mnt_req_o[tbl].addr) + 1);
      end
    end
  end

  always_comb begin
    row_lane_fresh = 1'b0;
    row_lane_stale = 1'b0;
    for (int unsigned lane = 0; lane < ResultLanes; lane++) begin
      if (mnt_req_o[Levels].lanes[lane]) begin
        if (unit_fresh(PoolResult, 32'(mnt_req_o[Levels].addr) + lane)) row_lane_fresh = 1'b1;
        else row_lane_stale = 1'b1;
      end
    end
  end

  // Rows of a node line write with a unit that is not fresh
  always_comb begin
    line_stale = '0;
    for (int unsigned tbl = 1; tbl < Levels; tbl++) begin
      for (int unsigned lane = 0; lane < gbl_node_lanes(tbl); lane++) begin
        if (mnt_req_o[tbl].lanes[lane] && !(unit_fresh(
                tbl - 1, 2 * (32'(mnt_req_o[tbl].addr) + lane)
            ) && unit_fresh(
                tbl - 1, 2 * (32'(mnt_req_o[tbl].addr) + lane) + 1
            ))) begin
          line_stale[tbl] = 1'b1;
        end
      end
    end
  end

  assign commit_write = (table_write & ~table_fresh) != '0;

  for (genvar tbl = 1; tbl < Levels; tbl++) begin : g_line_commit
    a_line_commit_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_write[tbl] && mnt_req_o[tbl].lanes != '0 && line_stale[tbl] |-> $onehot(
        mnt_req_o[tbl].lanes
    ));
  end

  a_row_write_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    table_write[Levels] && mnt_req_o[Levels].lanes != '0 |-> !row_lane_stale);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_wait_q.delete();
      fresh_q.delete();
      commit_live_q <= 1'b0;
      commit_mark_q <= '0;
    end else begin
      if (commit_write) begin
        fresh_q.delete();
        commit_live_q <= 1'b1;
        commit_mark_q <= admit_count_i;
      end else if (commit_live_q && gbl_mark_passed(retire_count_i, commit_mark_q)) begin
        commit_live_q <= 1'b0;
      end
      if (free_valid_o && free_ready_i) begin
        for (int idx = fresh_q.size() - 1; idx >= 0; idx--) begin
          if (fresh_q[idx].pool == free_o.pool && fresh_q[idx].base == free_o.base) begin
            fresh_q.delete(idx);
          end
        end
      end
      if (alloc_valid_o && alloc_ready_i) alloc_wait_q.push_back(alloc_req_o);
      if (alloc_done_i && alloc_wait_q.size() != 0) begin
        if (alloc_rsp_i.ok) begin
          fresh_q.push_back('{pool: alloc_wait_q[0].pool, base: alloc_rsp_i.base,
                            unit_count: alloc_wait_q[0].unit_count});
        end
        void'(alloc_wait_q.pop_front());
      end
    end
  end

  a_commit_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_write && commit_live_q |-> gbl_mark_passed(
      retire_count_i, commit_mark_q
  ));

  a_alloc_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_done_i |-> alloc_wait_q.size() != 0 || (alloc_valid_o && alloc_ready_i));

  // Copier jobs. Each bank's job comes from one user at a time and only to
  // an idle copier, and a scan job only while no copier has a job, as the
  // survey and the reconversion's check start after every build has ended.
  for (genvar level = 0; level < Levels; level++) begin : g_job
    a_job_one_user :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {update_job_valid[level], reconvert_job_valid[level], survey_job_valid[level]}
    ));

    a_job_idle_copier :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      node_job_valid[level] |-> !node_busy[level]);

    a_scan_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      node_job_valid[level] && node_job[level].scan |-> node_busy == '0
          && (node_job_valid & ~(Levels'(1) << level)) == '0 && (survey_busy || reconvert_busy));
  end

  // Table requests and the lock around a read-modify-write
  for (genvar tbl = 0; tbl <= Levels; tbl++) begin : g_table
    a_req_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_req_o[tbl].valid && !mnt_gnt_i[tbl] |=> mnt_req_o[tbl].valid && $stable(
        mnt_req_o[tbl]
    ));

    a_lock_rises_with_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        mnt_lock_o[tbl]
    ) |-> mnt_req_o[tbl].valid && !mnt_req_o[tbl].we);

    a_lock_falls_after_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        mnt_lock_o[tbl]
    ) |-> $past(
        mnt_gnt_i[tbl] && mnt_req_o[tbl].we
    ) || $past(
        mnt_rsp_i[tbl].rvalid
    ));

    a_lock_one_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_lock_o[tbl] && mnt_gnt_i[tbl] && mnt_req_o[tbl].we |=> !mnt_lock_o[tbl]);
  end

endmodule

bind gbl_route_engine gbl_route_engine_chk u_route_engine_chk (
    .*,
    .commit_gnt         (u_update.commit_gnt),
    .reclaim_busy       (u_reclaim.busy_o),
    .reclaim_run        (u_reclaim.state_q == u_reclaim.RecRun),
    .update_free_valid  (u_update.free_valid_o),
    .reclaim_free_valid (u_reclaim.free_valid_o),
    .update_perr_valid  (u_update.perr_o.valid),
    .reclaim_perr_valid (u_reclaim.perr_o.valid),
    .leak_add           (u_reclaim.leak_add_q),
    .update_idle        (u_update.state_q == u_update.UpdIdle),
    .mark_live          (u_update.mark_live_q),
    .mark               (u_update.mark_q),
    .update_whole       (u_update.whole_q),
    .update_second      (u_update.second_q),
    .update_reserve_free(u_update.reserve_free_q),
    .update_committed   (u_update.committed_q),
    .update_cpl_valid   (u_update.cpl_valid_o)
);
