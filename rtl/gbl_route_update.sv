// Route engine back end: allocate, build, commit and free
//
// We take a walk and its plan, ask the allocator for every block the plan
// needs at once, and start every build on its own bank together. When the
// builds are written and the previous commit's drain mark has passed, one
// write of an existing word (or the result word of a modify) makes the change
// visible, and the blocks it unlinked are freed with that write's mark. A
// command that fails before its commit frees what it took, and so does one
// whose gather into an inline prefix part read a bad result word. A node
// removal that finds no node block for its copy is planned again as the empty
// node written in place. The walk is let go as the plan is counted, so that
// the next command walks meanwhile, and no plan is taken while the reclaim
// walk of a prune still frees. A removal's plan is counted only after the
// survey of its keeper's array.
//
// A delete or prune whose result array took the reserve block whole commits,
// frees its old array into the allocator's hold, takes that block back at the
// new array's size once it has drained, copies the array into it and commits
// again at the same word. The reserve block is then freed and the command
// completes.
module gbl_route_update
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        walk_ready_i,
    output logic                                        walk_take_o,
    output logic                                        plan_load_o,
    output logic                                        plan_count_o,
    output logic                                        plan_order_o,
    output logic                                        plan_fallback_o,
    input  gbl_route_plan_t                             plan_i,
    output logic                                        commit_valid_o,
    output logic                  [     LevelWidth-1:0] commit_level_o,
    output logic                  [   MntAddrWidth-1:0] commit_row_o,
    input  logic                                        reclaim_busy_i,
    output logic                                        reconvert_start_o,
    input  logic                                        reconvert_busy_i,
    output logic                                        survey_start_o,
    input  logic                                        survey_done_i,
    output logic                  [         Levels-1:0] node_job_valid_o,
    output gbl_route_node_job_t   [         Levels-1:0] node_job_o,
    input  logic                  [         Levels-1:0] node_busy_i,
    input  logic                  [         Levels-1:0] node_write_gnt_i,
    output logic                                        result_job_valid_o,
    output gbl_route_result_job_t                       result_job_o,
    input  logic                                        result_busy_i,
    input  logic                                        result_bad_i,
    input  logic                                        result_write_gnt_i,
    input  gbl_leaf_inline_t                            result_gather_i,
    input  logic                  [   MntAddrWidth-1:0] result_bad_addr_i,
    output logic                                        cpl_valid_o,
    input  logic                                        cpl_ready_i,
    output gbl_eng_cpl_t                                cpl_o,
    input  logic                  [DrainCountWidth-1:0] admit_count_i,
    input  logic                  [DrainCountWidth-1:0] retire_count_i,
    output logic                                        alloc_valid_o,
    input  logic                                        alloc_ready_i,
    output gbl_alloc_req_t                              alloc_req_o,
    input  logic                                        alloc_done_i,
    input  gbl_alloc_rsp_t                              alloc_rsp_i,
    output logic                                        free_valid_o,
    input  logic                                        free_ready_i,
    output gbl_free_t                                   free_o,
    output gbl_perr_t                                   perr_o
);

  // Allocation slots: result array, child array, then one per chain level
  localparam int unsigned SlotRj = 0;
  localparam int unsigned SlotCj = 1;
  localparam int unsigned SlotChain = 2;
  localparam int unsigned SlotCount = Levels + SlotChain;
  localparam int unsigned SlotWidth = $clog2(SlotCount);
  localparam int unsigned FreeWidth = $clog2(FreeCount);

  // Tables read by a computed index have a power-of-two size, so that every
  // index value reads a defined entry
  localparam int unsigned SlotTable = 1 << SlotWidth;
  localparam int unsigned FreeTable = 1 << FreeWidth;
  localparam int unsigned BankTable = 1 << LevelIdxBits;

  typedef enum logic [3:0] {
    UpdIdle      = 4'd0,
    UpdPlan      = 4'd1,
    UpdCount     = 4'd2,
    UpdAlloc     = 4'd3,
    UpdFreeNow   = 4'd4,
    UpdBuild     = 4'd5,
    UpdJobs      = 4'd6,
    UpdCommit    = 4'd7,
    UpdCommitRun = 4'd8,
    UpdFree      = 4'd9,
    UpdCpl       = 4'd10,
    UpdReconvert = 4'd11,
    UpdRecWait   = 4'd12,
    UpdHeld      = 4'd13,
    UpdSurvey    = 4'd14
  } upd_e;

  typedef logic [PoolAddrWidth-1:0] pool_addr_t;

  upd_e                                 state_q;
  logic                                 settle_q;
  logic                                 jobs_done;
  logic                                 gather_bad;
  logic                                 alloc_end;

  gbl_status_e                          status_q;
  logic           [      FreeCount-1:0] free_mask_q;

  // Allocation
  logic           [      SlotCount-1:0] alloc_need_q;
  logic           [      SlotCount-1:0] alloc_ok_q;
  logic                                 alloc_fail_q;
  logic           [  PoolAddrWidth-1:0] slot_base_q      [SlotTable];
  logic           [      SlotWidth-1:0] order_fifo_q     [SlotTable];
  logic           [      SlotWidth-1:0] order_wr_q;
  logic           [      SlotWidth-1:0] order_rd_q;
  logic           [        SlotWidth:0] order_count_q;
  logic           [      SlotWidth-1:0] alloc_slot;
  logic           [      SlotWidth-1:0] done_slot;
  logic           [      SlotWidth-1:0] free_now_slot;
  logic           [      FreeWidth-1:0] free_slot;
  gbl_alloc_req_t                       free_now_req;

  // Reserve taken whole, and the second pass into the held block
  logic                                 whole_q;
  logic                                 second_q;
  logic                                 reserve_free_q;
  logic           [  PoolAddrWidth-1:0] reserve_base_q;
  logic                                 held_start;
  logic                                 copy_start;

  // Commit
  logic                                 committed_q;
  logic           [DrainCountWidth-1:0] mark_q;
  logic                                 mark_live_q;
  logic                                 mark_passed;
  logic                                 free_wait_q;
  logic                                 free_late_q;
  logic                                 free_late;
  logic                                 commit_gnt;
  logic                                 commit_ready_q;
  gbl_perr_t                            perr_q;
  logic           [      FreeCount-1:0] reclaim_mask;

  // Build
  logic           [Levels-1:0][PoolAddrWidth-1:0] chain_base;
  logic                                           plan_result_job_valid;
  gbl_route_result_job_t                          plan_result_job;

  // Padded tables
  logic           [      BankTable-1:0] write_gnt_table;
  pool_addr_t     [      FreeTable-1:0] free_base_table;
  gbl_route_units_t [    FreeTable-1:0] free_units_table;

  // ---------------------------------------------------------------------------
  // Plan strobes and status
  // ---------------------------------------------------------------------------

  assign plan_load_o = state_q == UpdIdle && walk_ready_i && !reclaim_busy_i;

  // The first pass's frees are out and its old result array is kept
  assign held_start = state_q == UpdFree && free_mask_q == '0 && whole_q && !second_q;
  assign copy_start = state_q == UpdBuild && second_q;
  assign plan_count_o = state_q == UpdPlan && !plan_i.survey;
  assign plan_order_o = state_q == UpdCount;

  // A removal asks for one block, its copy's. When the pool has none, the
  // plan falls back and is counted again, so a delete never fails on a node
  // bank.
  assign alloc_end = (state_q == UpdAlloc || state_q == UpdHeld) && alloc_need_q == '0
      && order_count_q == '0;
  assign plan_fallback_o = alloc_end && alloc_fail_q && plan_i.remove;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= StOk;
    end else if (state_q == UpdCount) begin
      status_q <= plan_i.status;
    end else if (alloc_end && alloc_fail_q && !plan_i.remove) begin
      // Status of a command that fails late
      status_q <= StNoSpace;
    end else if (state_q == UpdCommitRun && jobs_done && plan_i.modify && result_bad_i) begin
      status_q <= StParity;
    end else if (state_q == UpdJobs && jobs_done && gather_bad) begin
      status_q <= StParity;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_mask_q <= '0;
    end else if (state_q == UpdCount) begin
      free_mask_q <= plan_i.free_mask & ~reclaim_mask;
    end else if (state_q == UpdFree && free_valid_o && free_ready_i) begin
      free_mask_q[free_slot] <= 1'b0;
    end
  end

  // A removal holds the walk until its keeper's array has been surveyed,
  // because a survey that removes the keeper too plans again from it
  assign walk_take_o = state_q == UpdPlan && !plan_i.survey;
  assign survey_start_o = state_q == UpdPlan && plan_i.survey;

  assign jobs_done = !settle_q && node_busy_i == '0 && !result_busy_i;

  // A gather that read a bad result word writes nothing
  assign gather_bad = plan_i.rj_gather && result_bad_i;

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  function automatic logic [SlotWidth-1:0] first_slot(input logic [SlotCount-1:0] bits);
    logic [SlotWidth-1:0] slot;
    slot = '0;
    for (int idx = SlotCount - 1; idx >= 0; idx--) begin
      if (bits[idx]) slot = SlotWidth'(idx);
    end
    return slot;
  endfunction

  function automatic logic [FreeWidth-1:0] first_free(input logic [FreeCount-1:0] bits);
    logic [FreeWidth-1:0] slot;
    slot = '0;
    for (int idx = FreeCount - 1; idx >= 0; idx--) begin
      if (bits[idx]) slot = FreeWidth'(idx);
    end
    return slot;
  endfunction

  // Pool and size of an allocation slot. Deletes and prunes may take the
  // pools' reserve.
  function automatic gbl_alloc_req_t slot_req(
      input logic [SlotWidth-1:0] slot, input gbl_route_units_t rj_units,
      input logic [PoolIdWidth-1:0] cj_pool, input gbl_route_units_t cj_units,
      input logic [LevelWidth-1:0] target, input logic full, input logic inline_write,
      input logic reserve, input logic held);
    gbl_alloc_req_t req;
    logic [LevelWidth-1:0] level;
    gbl_route_units_t units;
    level = LevelWidth'(slot - SlotWidth'(SlotChain));
    if (slot == SlotWidth'(SlotRj)) begin
      req.pool = PoolIdWidth'(PoolResult);
      units    = rj_units;
    end else if (slot == SlotWidth'(SlotCj)) begin
      req.pool = cj_pool;
      units    = cj_units;
    end else begin
      req.pool = PoolIdWidth'(level - 1'b1);
      units    = gbl_route_child_units(1, gbl_route_nat_leaf(level, target, full, inline_write));
    end
    req.unit_count = units;
    req.reserve    = reserve;
    req.held       = held && (slot == SlotWidth'(SlotRj));
    return req;
  endfunction

  assign alloc_slot = first_slot(alloc_need_q);
  assign alloc_valid_o = (state_q == UpdAlloc || state_q == UpdHeld) && alloc_need_q != '0;
  assign alloc_req_o = slot_req(
      alloc_slot,
      plan_i.rj_units,
      PoolIdWidth'(plan_i.cj_level),
      plan_i.cj_units,
      plan_i.target,
      plan_i.full,
      plan_i.inline_write,
      plan_i.reserve,
      second_q
  );
  assign done_slot = order_fifo_q[order_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_need_q  <= '0;
      alloc_ok_q    <= '0;
      alloc_fail_q  <= 1'b0;
      order_wr_q    <= '0;
      order_rd_q    <= '0;
      order_count_q <= '0;
    end else if (state_q == UpdCount) begin
      alloc_need_q <= '0;
      alloc_need_q[SlotRj] <= plan_i.rj_valid && plan_i.rj_new_count != '0 && !plan_i.rj_gather;
      alloc_need_q[SlotCj] <= plan_i.cj_valid && plan_i.cj_new_count != '0;
      for (int unsigned level = 0; level < Levels; level++) begin
        alloc_need_q[SlotChain+level] <= plan_i.chain_mask[level];
      end
      alloc_ok_q    <= '0;
      alloc_fail_q  <= 1'b0;
      order_wr_q    <= '0;
      order_rd_q    <= '0;
      order_count_q <= '0;
    end else if (held_start) begin
      alloc_need_q         <= '0;
      alloc_need_q[SlotRj] <= 1'b1;
      alloc_ok_q           <= '0;
    end else begin
      if (alloc_valid_o && alloc_ready_i) begin
        alloc_need_q[alloc_slot] <= 1'b0;
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (alloc_done_i) begin
        order_rd_q <= order_rd_q + 1'b1;
        if (alloc_rsp_i.ok) alloc_ok_q[done_slot] <= 1'b1;
        else alloc_fail_q <= 1'b1;
      end
      if (state_q == UpdFreeNow && free_valid_o && free_ready_i) begin
        alloc_ok_q[free_now_slot] <= 1'b0;
      end
      order_count_q <= order_count_q + (SlotWidth + 1)'(alloc_valid_o && alloc_ready_i)
          - (SlotWidth + 1)'(alloc_done_i);
    end
  end

  // A result array that took the reserve whole goes through the second pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_q        <= 1'b0;
      second_q       <= 1'b0;
      reserve_free_q <= 1'b0;
      reserve_base_q <= '0;
    end else if (state_q == UpdCount) begin
      whole_q        <= 1'b0;
      second_q       <= 1'b0;
      reserve_free_q <= 1'b0;
    end else begin
      if (state_q == UpdAlloc && alloc_done_i && alloc_rsp_i.ok && alloc_rsp_i.whole
          && done_slot == SlotWidth'(SlotRj)) begin
        whole_q        <= 1'b1;
        reserve_base_q <= alloc_rsp_i.base;
      end
      if (held_start) begin
        second_q       <= 1'b1;
        reserve_free_q <= 1'b1;
      end
      if (state_q == UpdFree && second_q && free_valid_o && free_ready_i) begin
        reserve_free_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < SlotTable; entry++) begin
        order_fifo_q[entry] <= '0;
      end
    end else if (alloc_valid_o && alloc_ready_i) begin
      order_fifo_q[order_wr_q] <= alloc_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_done_i) begin
      slot_base_q[done_slot] <= alloc_rsp_i.base;
    end
  end

  // ---------------------------------------------------------------------------
  // Build jobs
  // ---------------------------------------------------------------------------

  assign write_gnt_table = $bits(write_gnt_table)'(node_write_gnt_i);
  assign free_base_table = $bits(free_base_table)'(plan_i.free_base);
  assign free_units_table = $bits(free_units_table)'(plan_i.free_units);

  gbl_route_jobs u_jobs (
      .plan_i            (plan_i),
      .gather_i          (result_gather_i),
      .build_i           (state_q == UpdBuild && !second_q),
      .commit_i          (state_q == UpdCommit && commit_ready_q),
      .rj_base_i         (slot_base_q[SlotRj]),
      .cj_base_i         (slot_base_q[SlotCj]),
      .chain_base_i      (chain_base),
      .node_job_valid_o  (node_job_valid_o),
      .node_job_o        (node_job_o),
      .result_job_valid_o(plan_result_job_valid),
      .result_job_o      (plan_result_job)
  );

  // The second pass copies the new array out of the reserve block as an
  // array rebuild that keeps every entry
  always_comb begin
    result_job_valid_o = plan_result_job_valid;
    result_job_o       = plan_result_job;
    if (copy_start) begin
      result_job_valid_o     = 1'b1;
      result_job_o           = '0;
      result_job_o.old_base  = WordPtrWidth'(reserve_base_q);
      result_job_o.old_count = plan_i.rj_new_count;
      result_job_o.old_bits  = plan_i.rj_new_bits;
      result_job_o.new_base  = WordPtrWidth'(slot_base_q[SlotRj]);
      result_job_o.new_bits  = plan_i.rj_new_bits;
    end
  end

  for (genvar level = 0; level < Levels; level++) begin : g_chain_base
    assign chain_base[level] = slot_base_q[SlotChain+level];
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  // The mark of the last commit is watched every clock and dropped once it has
  // passed. Marks compare modulo the count width, so a mark left alone would
  // read as ahead again after half the count range of admissions.
  assign mark_passed = gbl_mark_passed(retire_count_i, mark_q);
  assign commit_gnt = state_q == UpdCommitRun && !committed_q
      && (plan_i.modify ? result_write_gnt_i : write_gnt_table[LevelIdxBits'(plan_i.commit_level)]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
    end else if (state_q == UpdIdle || held_start) begin
      committed_q <= 1'b0;
    end else if (commit_gnt) begin
      committed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else if (commit_gnt) begin
      mark_q <= admit_count_i;
    end
  end

  // The commit waits on the mark as it stood a clock earlier, which keeps the
  // retire count off the job loads. A stale ready can't let a commit through
  // early: the mark only goes live with a commit, and the state machine spends
  // several clocks between one commit and the next commit state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ready_q <= 1'b1;
    end else begin
      commit_ready_q <= !mark_live_q || mark_passed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_live_q <= 1'b0;
    end else if (commit_gnt) begin
      mark_live_q <= 1'b1;
    end else if (mark_live_q && mark_passed) begin
      mark_live_q <= 1'b0;
    end
  end

  assign commit_valid_o = commit_gnt && !plan_i.modify;
  assign commit_level_o = plan_i.commit_level;
  assign commit_row_o = plan_i.commit_row;

  // ---------------------------------------------------------------------------
  // Frees
  // ---------------------------------------------------------------------------

  // The reclaim walk frees a prune's old child array after the detached
  // subtrees it holds, so the commit's frees leave it out
  assign reclaim_mask = (plan_i.prune && plan_i.detach_bits != '0)
      ? FreeCount'(1) << plan_i.detach_level : '0;

  assign free_now_slot = first_slot(alloc_ok_q);
  assign free_slot = first_free(free_mask_q);

  assign free_now_req = slot_req(
      free_now_slot,
      plan_i.rj_units,
      PoolIdWidth'(plan_i.cj_level),
      plan_i.cj_units,
      plan_i.target,
      plan_i.full,
      plan_i.inline_write,
      plan_i.reserve,
      1'b0
  );

  always_comb begin
    free_valid_o = 1'b0;
    free_o = '0;
    if (state_q == UpdFreeNow) begin
      free_valid_o = alloc_ok_q != '0;
      free_o.pool  = free_now_req.pool;
      free_o.unit_count = free_now_req.unit_count;
      free_o.base  = slot_base_q[free_now_slot];
      free_o.now   = 1'b1;
    end else if (state_q == UpdFree && second_q) begin
      // The reserve block, which the pool frees whole
      free_valid_o      = reserve_free_q;
      free_o.pool       = PoolIdWidth'(PoolResult);
      free_o.unit_count = plan_i.rj_units;
      free_o.base       = reserve_base_q;
      free_o.now        = free_late;
      free_o.mark       = mark_q;
    end else if (state_q == UpdFree) begin
      free_valid_o = free_mask_q != '0;
      free_o.pool  = (free_slot == FreeWidth'(FreeResult)) ? PoolIdWidth'(PoolResult)
                                                           : PoolIdWidth'(free_slot);
      free_o.unit_count = free_units_table[free_slot];
      free_o.base = free_base_table[free_slot];
      free_o.now = free_late;
      free_o.keep = whole_q && (free_slot == FreeWidth'(FreeResult));
      free_o.mark = mark_q;
    end
  end

  // A free whose mark has already passed skips limbo. The choice is made when
  // a beat is first offered and held with it, because a beat must not change
  // while it waits.
  assign free_late = free_wait_q ? free_late_q : !mark_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_wait_q <= 1'b0;
      free_late_q <= 1'b0;
    end else begin
      free_wait_q <= free_valid_o && !free_ready_i;
      free_late_q <= free_late;
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= UpdIdle;
      settle_q <= 1'b0;
    end else begin
      settle_q <= 1'b0;
      unique case (state_q)
        UpdIdle: begin
          if (walk_ready_i && !reclaim_busy_i) state_q <= UpdPlan;
        end
        UpdPlan: begin
          state_q <= plan_i.survey ? UpdSurvey : UpdCount;
        end
        UpdSurvey: begin
          if (survey_done_i) state_q <= UpdPlan;
        end
        UpdCount: begin
          if (plan_i.status != StOk) state_q <= UpdCpl;
          else if (plan_i.modify) state_q <= UpdCommit;
          else state_q <= UpdAlloc;
        end
        UpdAlloc: begin
          if (plan_fallback_o) state_q <= UpdCount;
          else if (alloc_end) state_q <= alloc_fail_q ? UpdFreeNow : UpdBuild;
        end
        UpdHeld: begin
          if (alloc_end) state_q <= UpdBuild;
        end
        UpdFreeNow: begin
          if (alloc_ok_q == '0) state_q <= UpdCpl;
        end
        UpdBuild: begin
          state_q <= UpdJobs;
        end
        UpdJobs: begin
          if (jobs_done) state_q <= gather_bad ? UpdFreeNow : UpdCommit;
        end
        UpdCommit: begin
          if (commit_ready_q) begin
            settle_q <= 1'b1;
            state_q  <= UpdCommitRun;
          end
        end
        UpdCommitRun: begin
          if (jobs_done) begin
            state_q <= (plan_i.modify && result_bad_i) ? UpdCpl : UpdFree;
          end
        end
        UpdFree: begin
          if (held_start) state_q <= UpdHeld;
          else if (second_q ? !reserve_free_q : free_mask_q == '0) state_q <= UpdReconvert;
        end
        UpdReconvert: begin
          state_q <= UpdRecWait;
        end
        UpdRecWait: begin
          if (!reconvert_busy_i) state_q <= UpdCpl;
        end
        UpdCpl: begin
          if (cpl_ready_i) state_q <= UpdIdle;
        end
        default: state_q <= UpdIdle;
      endcase
    end
  end

  // A keeper left without children may turn its parent's array back into
  // leaves, and the command completes after that job
  assign reconvert_start_o = state_q == UpdReconvert;

  assign cpl_valid_o = state_q == UpdCpl;
  always_comb begin
    cpl_o            = '0;
    cpl_o.status     = status_q;
    cpl_o.mark_valid = committed_q && mark_live_q;
    cpl_o.mark       = mark_q;
  end

  // Parity report of a modify or a gather
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q <= '0;
    end else begin
      perr_q.valid <= (state_q == UpdCommitRun && jobs_done && plan_i.modify && result_bad_i)
          || (state_q == UpdJobs && jobs_done && gather_bad);
      perr_q.table_id <= TblResult;
      perr_q.addr <= plan_i.modify ? MntAddrWidth'(plan_i.mod_entry >> 1) : result_bad_addr_i;
    end
  end

  assign perr_o = perr_q;

endmodule
