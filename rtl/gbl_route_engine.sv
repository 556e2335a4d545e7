// Route update engine: prefix add, delete, modify and prune by copy-on-write
//
// The front end checks a command and walks its trie to the node it changes.
// The plan says what the change rebuilds, and the back end takes blocks from
// the allocator, rebuilds the changed child array, result array and any new
// nodes on their own banks at once, and commits with one write of an existing
// word once the previous commit's drain mark has passed. The walk of the next command overlaps the
// current command's copies and is repeated if the commit rewrote its path.
//
// Worst case per command, with one free cycle in 16 on every bank and the
// allocator answering at once: two walks of eleven levels (about 420 clocks),
// a 64-node child array copy (128 accesses, about 2,050 clocks) beside a
// 64-word result copy on the result memory, the drain mark wait (about 54
// clocks) and the commit with a read-modify-write (about 40 clocks), so about
// 2,600 clocks. An allocation waiting for blocks in limbo adds its own wait, and
// a command behind a prune waits for the prune's reclaim walk, one read of each
// detached word and the frees of what they name. A delete or prune that leaves
// its keeper without children also runs the reconversion before it completes:
// a scan of the parent's array by its bank's copier (nine line reads at
// most), a leaf copy (96), the first commit's drain mark, the second commit
// and its own mark, so about 1,800 clocks more with one free cycle in 16. A
// removal first scans its keeper's array (nine line reads at most, about 160
// clocks), once more for each keeper that the survey removes in turn.
module gbl_route_engine
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
#(
    parameter bit InlineWrite = InlineLeaves
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  cmd_valid_i,
    output logic                                  cmd_ready_o,
    input  gbl_eng_cmd_t                          cmd_i,
    output logic                                  cpl_valid_o,
    input  logic                                  cpl_ready_i,
    output gbl_eng_cpl_t                          cpl_o,
    input  logic            [DrainCountWidth-1:0] admit_count_i,
    input  logic            [DrainCountWidth-1:0] retire_count_i,
    output logic                                  alloc_valid_o,
    input  logic                                  alloc_ready_i,
    output gbl_alloc_req_t                        alloc_req_o,
    input  logic                                  alloc_done_i,
    input  gbl_alloc_rsp_t                        alloc_rsp_i,
    output logic                                  free_valid_o,
    input  logic                                  free_ready_i,
    output gbl_free_t                             free_o,
    output gbl_mnt_req_t    [           Levels:0] mnt_req_o,
    output logic            [           Levels:0] mnt_lock_o,
    input  logic            [           Levels:0] mnt_gnt_i,
    input  gbl_mnt_rsp_t    [           Levels:0] mnt_rsp_i,
    output gbl_result_row_t                       res_row_wdata_o,
    input  gbl_result_row_t                       res_row_rdata_i,
    output gbl_node_line_t  [           Levels-1:0] node_line_wdata_o,
    input  gbl_node_line_t  [           Levels-1:0] node_line_rdata_i,
    output gbl_perr_t                             perr_o,
    output logic            [               31:0] leak_count_o
);

  localparam int unsigned PathTable = 1 << LevelIdxBits;

  logic                  [       Levels-1:0]               walk_req;
  logic                  [ MntAddrWidth-1:0]               walk_row;
  logic                  [       Levels-1:0]               walk_gnt;
  logic                  [       Levels-1:0]               walk_rvalid;
  logic                  [       Levels-1:0][RowWidth-1:0] walk_rdata;

  logic                                                    walk_ready;
  logic                                                    walk_take;
  logic                  [              7:0]               walk_op;
  gbl_status_e                                             walk_status;
  gbl_fwd_t                                                walk_fwd;
  logic                  [   LevelWidth-1:0]               walk_target;
  logic                  [   LevelWidth-1:0]               walk_end;
  logic                  [   LevelWidth-1:0]               walk_depth;
  logic                                                    walk_below;
  logic                  [   LevelWidth-1:0]               walk_last;
  logic                  [    MatchBits-1:0]               walk_cover_entries;
  logic                  [    ChildBits-1:0]               walk_cover_children;
  logic                                                    walk_full;
  logic                  [MatchPosWidth-1:0]               walk_pos;
  logic                  [       Levels-1:0][  Stride-1:0] walk_chunk;
  gbl_route_path_t       [       Levels-1:0]               walk_path;
  gbl_perr_t                                               walk_perr;
  gbl_leaf_inline_t                                        walk_inline;

  logic                                                    plan_load;
  logic                                                    plan_count;
  logic                                                    plan_order;
  logic                                                    plan_fallback;
  gbl_route_plan_t                                         plan;

  logic                                                    commit_valid;
  logic                  [   LevelWidth-1:0]               commit_level;
  logic                  [ MntAddrWidth-1:0]               commit_row;

  logic                  [       Levels-1:0]               node_job_valid;
  gbl_route_node_job_t   [       Levels-1:0]               node_job;
  logic                  [       Levels-1:0]               node_busy;
  logic                  [       Levels-1:0]               node_write_gnt;
  logic                                                    result_job_valid;
  gbl_route_result_job_t                                   result_job;
  logic                                                    result_busy;
  logic                                                    result_bad;
  logic                                                    result_write_gnt;
  gbl_leaf_inline_t                                        result_gather;
  logic                  [ MntAddrWidth-1:0]               result_bad_addr;

  gbl_perr_t                                               update_perr;
  gbl_perr_t                                               back_perr;
  gbl_perr_t                                               perr_held_q;
  gbl_perr_t                                               perr_q;

  gbl_mnt_req_t          [       Levels-1:0]               copy_mnt_req;
  logic                  [       Levels-1:0]               copy_mnt_lock;
  logic                  [       Levels-1:0]               copy_mnt_gnt;
  gbl_mnt_rsp_t          [       Levels-1:0]               copy_mnt_rsp;

  logic                                                    reclaim_start;
  logic                                                    reclaim_release;
  logic                                                    reclaim_busy;
  gbl_mnt_req_t          [       Levels-1:0]               reclaim_mnt_req;
  logic                  [       Levels-1:0]               reclaim_mnt_gnt;
  gbl_mnt_rsp_t          [       Levels-1:0]               reclaim_mnt_rsp;
  logic                                                    update_free_valid;
  gbl_free_t                                               update_free;
  logic                                                    reclaim_free_valid;
  gbl_free_t                                               reclaim_free;
  gbl_perr_t                                               reclaim_perr;

  logic                                                    update_alloc_valid;
  gbl_alloc_req_t                                          update_alloc_req;
  logic                                                    update_alloc_done;
  logic                  [       Levels-1:0]               update_job_valid;
  gbl_route_node_job_t   [       Levels-1:0]               update_job;

  logic                                                    walk_commit_valid;
  logic                  [   LevelWidth-1:0]               walk_commit_level;
  logic                  [ MntAddrWidth-1:0]               walk_commit_row;
  gbl_route_path_t       [    PathTable-1:0]               path_table;
  logic                                                    survey_start;
  logic                                                    survey_busy;
  logic                                                    survey_done;
  logic                  [    ChildBits-1:0]               survey_empty;
  logic                                                    survey_child;
  logic                  [       Levels-1:0]               survey_job_valid;
  gbl_route_node_job_t                                     survey_job;
  gbl_route_level_idx_t                                    survey_scan_level;
  logic                                                    reconvert_arm;
  logic                                                    reconvert_start;
  gbl_route_path_t                                         reconvert_parent;
  logic                                                    reconvert_busy;
  gbl_route_level_idx_t                                    reconvert_scan_level;
  logic                                                    reconvert_alloc_valid;
  gbl_alloc_req_t                                          reconvert_alloc_req;
  logic                  [       Levels-1:0]               reconvert_job_valid;
  gbl_route_node_job_t                                     reconvert_job;
  logic                                                    reconvert_commit_valid;
  logic                  [   LevelWidth-1:0]               reconvert_commit_level;
  logic                  [ MntAddrWidth-1:0]               reconvert_commit_row;
  logic                                                    reconvert_free_valid;
  gbl_free_t                                               reconvert_free;
  gbl_perr_t                                               reconvert_perr;

  logic                  [       Levels-1:0]               scan_valid;
  logic                  [       Levels-1:0][  Stride-1:0] scan_pos;
  logic                  [       Levels-1:0][RowWidth-1:0] scan_word;
  gbl_route_level_idx_t                                    scan_level;
  logic                                                    scan_valid_sel;
  logic                  [           Stride-1:0]           scan_pos_sel;
  logic                  [         RowWidth-1:0]           scan_word_sel;

  gbl_route_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (cmd_i),
      .walk_req_o    (walk_req),
      .walk_row_o    (walk_row),
      .walk_gnt_i    (walk_gnt),
      .walk_rvalid_i (walk_rvalid),
      .walk_rdata_i  (walk_rdata),
      .commit_valid_i(walk_commit_valid),
      .commit_level_i(walk_commit_level),
      .commit_row_i  (walk_commit_row),
      .ready_o       (walk_ready),
      .take_i        (walk_take),
      .op_o          (walk_op),
      .status_o      (walk_status),
      .fwd_o         (walk_fwd),
      .target_o      (walk_target),
      .walk_end_o    (walk_end),
      .depth_o       (walk_depth),
      .below_o       (walk_below),
      .last_o        (walk_last),
      .cover_entries_o (walk_cover_entries),
      .cover_children_o(walk_cover_children),
      .full_o        (walk_full),
      .pos_o         (walk_pos),
      .chunk_o       (walk_chunk),
      .path_o        (walk_path),
      .inline_o      (walk_inline),
      .perr_o        (walk_perr)
  );

  gbl_route_plan #(
      .InlineWrite(InlineWrite)
  ) u_plan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .load_i          (plan_load),
      .count_i         (plan_count),
      .order_i         (plan_order),
      .fallback_i      (plan_fallback),
      .survey_i        (survey_done),
      .survey_empty_i  (survey_empty),
      .survey_child_i  (survey_child),
      .walk_op_i       (walk_op),
      .walk_status_i   (walk_status),
      .walk_fwd_i      (walk_fwd),
      .walk_target_i   (walk_target),
      .walk_end_i      (walk_end),
      .walk_depth_i    (walk_depth),
      .walk_below_i    (walk_below),
      .walk_last_i     (walk_last),
      .walk_cover_entries_i (walk_cover_entries),
      .walk_cover_children_i(walk_cover_children),
      .walk_full_i     (walk_full),
      .walk_pos_i      (walk_pos),
      .walk_chunk_i    (walk_chunk),
      .walk_path_i     (walk_path),
      .walk_inline_i   (walk_inline),
      .plan_o          (plan)
  );

  gbl_route_update u_update (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .walk_ready_i      (walk_ready),
      .walk_take_o       (walk_take),
      .plan_load_o       (plan_load),
      .plan_count_o      (plan_count),
      .plan_order_o      (plan_order),
      .plan_fallback_o   (plan_fallback),
      .plan_i            (plan),
      .commit_valid_o    (commit_valid),
      .commit_level_o    (commit_level),
      .commit_row_o      (commit_row),
      .reclaim_busy_i    (reclaim_busy),
      .reconvert_start_o (reconvert_start),
      .reconvert_busy_i  (reconvert_busy),
      .survey_start_o    (survey_start),
      .survey_done_i     (survey_done),
      .node_job_valid_o  (update_job_valid),
      .node_job_o        (update_job),
      .node_busy_i       (node_busy),
      .node_write_gnt_i  (node_write_gnt),
      .result_job_valid_o(result_job_valid),
      .result_job_o      (result_job),
      .result_busy_i     (result_busy),
      .result_bad_i      (result_bad),
      .result_write_gnt_i(result_write_gnt),
      .result_gather_i   (result_gather),
      .result_bad_addr_i (result_bad_addr),
      .cpl_valid_o       (cpl_valid_o),
      .cpl_ready_i       (cpl_ready_i),
      .cpl_o             (cpl_o),
      .admit_count_i     (admit_count_i),
      .retire_count_i    (retire_count_i),
      .alloc_valid_o     (update_alloc_valid),
      .alloc_ready_i     (alloc_ready_i),
      .alloc_req_o       (update_alloc_req),
      .alloc_done_i      (update_alloc_done),
      .alloc_rsp_i       (alloc_rsp_i),
      .free_valid_o      (update_free_valid),
      .free_ready_i      (free_ready_i),
      .free_o            (update_free),
      .perr_o            (update_perr)
  );

  // Reclaim walk of a prune's detached subtrees, after its completion
  assign reclaim_start = commit_valid && plan.prune && plan.detach_bits != '0;
  assign reclaim_release = cpl_valid_o && cpl_ready_i;

  gbl_route_reclaim u_reclaim (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (reclaim_start),
      .start_level_i   (plan.detach_level),
      .start_last_i    (plan.last),
      .start_base_i    (plan.detach_base),
      .start_leaf_i    (plan.detach_leaf),
      .start_old_bits_i(plan.detach_old_bits),
      .start_bits_i    (plan.detach_bits),
      .release_i       (reclaim_release),
      .admit_count_i   (admit_count_i),
      .retire_count_i  (retire_count_i),
      .busy_o          (reclaim_busy),
      .mnt_req_o       (reclaim_mnt_req),
      .mnt_gnt_i       (reclaim_mnt_gnt),
      .mnt_rsp_i       (reclaim_mnt_rsp),
      .free_valid_o    (reclaim_free_valid),
      .free_ready_i    (free_ready_i),
      .free_o          (reclaim_free),
      .perr_o          (reclaim_perr),
      .leak_count_o    (leak_count_o)
  );

  // Survey of the keeper's array before a removal's copy
  gbl_route_survey u_survey (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (survey_start),
      .level_i     (LevelIdxBits'(plan.cj_level + 1'b1)),
      .base_i      (plan.cj_old_base),
      .leaf_i      (plan.cj_old_leaf),
      .old_bits_i  (plan.cj_old_bits),
      .kept_bits_i (plan.cj_new_bits),
      .busy_o      (survey_busy),
      .done_o      (survey_done),
      .empty_bits_o(survey_empty),
      .child_seen_o(survey_child),
      .job_valid_o (survey_job_valid),
      .job_o       (survey_job),
      .job_busy_i  (node_busy),
      .scan_level_o(survey_scan_level),
      .scan_valid_i(scan_valid_sel && survey_busy),
      .scan_pos_i  (scan_pos_sel),
      .scan_word_i (scan_word_sel)
  );

  // Reconversion of a childless keeper's parent array, inside the command
  assign path_table = $bits(path_table)'(walk_path);
  assign reconvert_arm = commit_valid && plan.cj_valid && plan.commit_cj
      && plan.cj_new_count == '0 && plan.commit_level < plan.last;

  // The parent entry is taken only from a level this walk reached, because
  // deeper entries are left from an earlier walk or unwritten since reset
  assign reconvert_parent = plan.commit_level <= walk_depth
      ? path_table[LevelIdxBits'(plan.commit_level-1'b1)] : '0;

  gbl_route_reconvert u_reconvert (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (walk_take),
      .load_level_i  (plan.commit_level),
      .load_parent_i (reconvert_parent),
      .arm_i         (reconvert_arm),
      .arm_level_i   (plan.commit_level),
      .start_i       (reconvert_start),
      .busy_o        (reconvert_busy),
      .admit_count_i (admit_count_i),
      .retire_count_i(retire_count_i),
      .alloc_valid_o (reconvert_alloc_valid),
      .alloc_ready_i (alloc_ready_i),
      .alloc_req_o   (reconvert_alloc_req),
      .alloc_done_i  (alloc_done_i && reconvert_busy),
      .alloc_rsp_i   (alloc_rsp_i),
      .job_valid_o   (reconvert_job_valid),
      .job_o         (reconvert_job),
      .job_busy_i    (node_busy),
      .write_gnt_i   (node_write_gnt),
      .scan_level_o  (reconvert_scan_level),
      .scan_valid_i  (scan_valid_sel && reconvert_busy),
      .scan_pos_i    (scan_pos_sel),
      .scan_word_i   (scan_word_sel),
      .commit_valid_o(reconvert_commit_valid),
      .commit_level_o(reconvert_commit_level),
      .commit_row_o  (reconvert_commit_row),
      .free_valid_o  (reconvert_free_valid),
      .free_ready_i  (free_ready_i),
      .free_o        (reconvert_free),
      .perr_o        (reconvert_perr)
  );

  // Both commits of a command make a walk that read their row stale
  assign walk_commit_valid = commit_valid || reconvert_commit_valid;
  assign walk_commit_level = reconvert_commit_valid ? reconvert_commit_level : commit_level;
  assign walk_commit_row = reconvert_commit_valid ? reconvert_commit_row : commit_row;

  // The back end waits while the reconversion allocates and frees, so its
  // answers go to the job alone
  assign update_alloc_done = alloc_done_i && !reconvert_busy;
  assign alloc_valid_o = update_alloc_valid || reconvert_alloc_valid;
  assign alloc_req_o = reconvert_alloc_valid ? reconvert_alloc_req : update_alloc_req;

  // The back end sits idle while the walk frees and waits while the
  // reconversion frees, so no two offer a free in the same clock
  assign free_valid_o = update_free_valid || reclaim_free_valid || reconvert_free_valid;
  assign free_o = reclaim_free_valid ? reclaim_free
      : reconvert_free_valid ? reconvert_free : update_free;

  // Jobs of each bank's copier. The back end offers none while the survey
  // or the reconversion runs, and the survey and the reconversion never run
  // together, so at most one of the three offers a job in a clock.
  for (genvar level = 0; level < Levels; level++) begin : g_job
    assign node_job_valid[level] = update_job_valid[level] || reconvert_job_valid[level]
        || survey_job_valid[level];
    assign node_job[level] = reconvert_job_valid[level] ? reconvert_job
        : survey_job_valid[level] ? survey_job : update_job[level];
  end

  // Scan stream of the bank under survey or check. Only one copier scans at
  // a time, and the two users register the node before they judge it.
  assign scan_level = survey_busy ? survey_scan_level : reconvert_scan_level;

  always_comb begin
    scan_valid_sel = 1'b0;
    scan_pos_sel   = '0;
    scan_word_sel  = '0;
    for (int unsigned level = 0; level < Levels; level++) begin
      if (LevelIdxBits'(level) == scan_level) begin
        scan_valid_sel = scan_valid[level];
        scan_pos_sel   = scan_pos[level];
        scan_word_sel  = scan_word[level];
      end
    end
  end

  // Node banks
  for (genvar level = 0; level < Levels; level++) begin : g_node
    localparam int unsigned LineWidth = gbl_node_lanes(level) * RowWidth;

    logic [LineWidth-1:0] line_wdata;

    assign node_line_wdata_o[level] = NodeLineWidth'(line_wdata);

    gbl_route_node_copy #(
        .Lanes(gbl_node_lanes(level))
    ) u_copy (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .walk_req_i   (walk_req[level]),
        .walk_row_i   (walk_row),
        .walk_gnt_o   (walk_gnt[level]),
        .walk_rvalid_o(walk_rvalid[level]),
        .walk_rdata_o (walk_rdata[level]),
        .job_valid_i  (node_job_valid[level]),
        .job_i        (node_job[level]),
        .job_busy_o   (node_busy[level]),
        .write_gnt_o  (node_write_gnt[level]),
        .mnt_req_o    (copy_mnt_req[level]),
        .mnt_lock_o   (copy_mnt_lock[level]),
        .mnt_gnt_i    (copy_mnt_gnt[level]),
        .mnt_rsp_i    (copy_mnt_rsp[level]),
        .line_wdata_o (line_wdata),
        .line_rdata_i (node_line_rdata_i[level][LineWidth-1:0]),
        .scan_valid_o (scan_valid[level]),
        .scan_pos_o   (scan_pos[level]),
        .scan_word_o  (scan_word[level])
    );
  end

  // The root table is never detached, so its copier has the port alone. The
  // reclaim walk runs between commands and shares every other bank's port
  // with the copier.
  assign mnt_req_o[0]    = copy_mnt_req[0];
  assign mnt_lock_o[0]   = copy_mnt_lock[0];
  assign copy_mnt_gnt[0] = mnt_gnt_i[0];
  assign copy_mnt_rsp[0] = mnt_rsp_i[0];

  logic unused_root_reclaim;
  assign unused_root_reclaim = ^reclaim_mnt_req[0];
  assign reclaim_mnt_gnt[0] = 1'b0;
  assign reclaim_mnt_rsp[0] = '0;

  for (genvar level = 1; level < Levels; level++) begin : g_share
    gbl_mnt_share u_share (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i ({reclaim_mnt_req[level], copy_mnt_req[level]}),
        .lock_i({1'b0, copy_mnt_lock[level]}),
        .gnt_o ({reclaim_mnt_gnt[level], copy_mnt_gnt[level]}),
        .rsp_o ({reclaim_mnt_rsp[level], copy_mnt_rsp[level]}),
        .req_o (mnt_req_o[level]),
        .gnt_i (mnt_gnt_i[level]),
        .rsp_i (mnt_rsp_i[level])
    );
    assign mnt_lock_o[level] = copy_mnt_lock[level];
  end

  gbl_route_result_copy u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(result_job_valid),
      .job_i      (result_job),
      .job_busy_o (result_busy),
      .job_bad_o  (result_bad),
      .write_gnt_o(result_write_gnt),
      .gather_o   (result_gather),
      .bad_addr_o (result_bad_addr),
      .mnt_req_o  (mnt_req_o[Levels]),
      .mnt_lock_o (mnt_lock_o[Levels]),
      .mnt_gnt_i  (mnt_gnt_i[Levels]),
      .mnt_rsp_i  (mnt_rsp_i[Levels]),
      .row_wdata_o(res_row_wdata_o),
      .row_rdata_i(res_row_rdata_i)
  );

  // Parity reports: the walk's first, the back end's one clock later if they
  // meet. The reclaim walk reports only while the back end is idle, and the
  // reconversion only while it waits.
  assign back_perr = update_perr.valid ? update_perr
      : reconvert_perr.valid ? reconvert_perr : reclaim_perr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q      <= '0;
      perr_held_q <= '0;
    end else begin
      if (walk_perr.valid) begin
        perr_q      <= walk_perr;
        perr_held_q <= back_perr.valid ? back_perr : perr_held_q;
      end else if (perr_held_q.valid) begin
        perr_q      <= perr_held_q;
        perr_held_q <= back_perr;
      end else begin
        perr_q      <= back_perr;
        perr_held_q <= '0;
      end
    end
  end

  assign perr_o = perr_q;

endmodule
