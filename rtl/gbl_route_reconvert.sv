// Route engine reconversion: an array of childless full nodes copied as leaves
//
// When a delete or prune commit leaves its keeper without children, the back
// end starts us before its completion. Once every copier has ended the first
// commit's jobs, we hand the keeper's bank a scan job over the keeper's
// parent's array and check each node it streams. If none has a child and every
// word is good, we copy the array as leaves into a block taken with the
// reserve bit, wait for the first commit's mark, and commit at the parent
// with the leaf flag and the new base. The old array is freed with that
// second commit's mark, and we stay busy until the mark has passed, so the
// command completes after it. A bad word, a child or no space ends the job
// with nothing written.
module gbl_route_reconvert
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       load_i,
    input  logic                 [     LevelWidth-1:0] load_level_i,
    input  gbl_route_path_t                            load_parent_i,
    input  logic                                       arm_i,
    input  logic                 [     LevelWidth-1:0] arm_level_i,
    input  logic                                       start_i,
    output logic                                       busy_o,
    input  logic                 [DrainCountWidth-1:0] admit_count_i,
    input  logic                 [DrainCountWidth-1:0] retire_count_i,
    output logic                                       alloc_valid_o,
    input  logic                                       alloc_ready_i,
    output gbl_alloc_req_t                             alloc_req_o,
    input  logic                                       alloc_done_i,
    input  gbl_alloc_rsp_t                             alloc_rsp_i,
    output logic                 [         Levels-1:0] job_valid_o,
    output gbl_route_node_job_t                        job_o,
    input  logic                 [         Levels-1:0] job_busy_i,
    input  logic                 [         Levels-1:0] write_gnt_i,
    output gbl_route_level_idx_t                       scan_level_o,
    input  logic                                       scan_valid_i,
    input  logic                 [         Stride-1:0] scan_pos_i,
    input  logic                 [       RowWidth-1:0] scan_word_i,
    output logic                                       commit_valid_o,
    output logic                 [     LevelWidth-1:0] commit_level_o,
    output logic                 [   MntAddrWidth-1:0] commit_row_o,
    output logic                                       free_valid_o,
    input  logic                                       free_ready_i,
    output gbl_free_t                                  free_o,
    output gbl_perr_t                                  perr_o
);

  localparam int unsigned LevelTable = 1 << LevelIdxBits;

  typedef enum logic [3:0] {
    RecIdle   = 4'd0,
    RecScan   = 4'd1,
    RecCheck  = 4'd2,
    RecAlloc  = 4'd3,
    RecWait   = 4'd4,
    RecCopy   = 4'd5,
    RecMark   = 4'd6,
    RecCommit = 4'd7,
    RecFree   = 4'd8,
    RecDrain  = 4'd9
  } rec_e;

  rec_e                            state_q;
  logic                            settle_q;

  // Keeper and its parent, from the walk
  logic      [     LevelWidth-1:0] keeper_q;
  gbl_node_t                       parent_word_q;
  logic      [   MntAddrWidth-1:0] parent_row_q;
  logic      [ChildCountWidth-1:0] count_q;
  logic                            loaded_q;
  logic                            armed_q;

  // Marks of the first and second commits
  logic      [DrainCountWidth-1:0] mark_q;
  logic                            passed_q;

  // Sibling scan
  logic                            scan_sent_q;
  logic      [ChildCountWidth-1:0] returned_q;
  logic                            rdata_valid_q;
  logic      [       RowWidth-1:0] rdata_q;
  logic      [   MntAddrWidth-1:0] rdata_row_q;
  logic                            child_seen_q;
  logic                            bad_seen_q;
  gbl_perr_t                       perr_q;

  // New block and jobs
  logic      [  PoolAddrWidth-1:0] base_q;
  logic                            job_pulse_q;
  logic                            committed_q;

  logic                            load_job;
  logic      [     LevelWidth-1:0] parent_level;
  logic      [   MntAddrWidth-1:0] array_row;
  logic                            scan_offer;
  logic                            scan_done;
  gbl_node_t                       rdata_node;
  logic                            word_bad;
  logic                            word_child;
  logic      [     LevelTable-1:0] busy_table;
  logic      [     LevelTable-1:0] write_table;
  logic                            array_busy;
  logic                            parent_busy;
  logic                            commit_gnt;
  gbl_node_t                       commit_word;

  assign parent_level = keeper_q - 1'b1;
  assign array_row = MntAddrWidth'(parent_word_q.child_base >> 1);
  assign busy_table = $bits(busy_table)'(job_busy_i);
  assign write_table = $bits(write_table)'(write_gnt_i);
  assign array_busy = busy_table[LevelIdxBits'(keeper_q)];
  assign parent_busy = busy_table[LevelIdxBits'(parent_level)];

  // ---------------------------------------------------------------------------
  // Keeper, parent and arming
  // ---------------------------------------------------------------------------

  // The walk's parent entry is taken as the walk is handed over
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parent_word_q <= '0;
      parent_row_q  <= '0;
    end else if (load_i) begin
      parent_word_q <= load_parent_i.word;
      parent_row_q  <= load_parent_i.row;
    end
  end

  // Only the word, row and count of the parent entry are taken
  logic unused_parent;
  assign unused_parent = ^{load_parent_i.entries, load_parent_i.inline_part, load_parent_i.half,
                           load_parent_i.entry_count};

  // The commit arms the job only at that keeper, whose parent's array holds
  // full nodes. The count is taken only for such a keeper, because the walk
  // leaves the entries of levels it did not reach unwritten.
  assign load_job = load_level_i != '0 && !load_parent_i.leaf && !load_parent_i.word.child_leaf
      && load_parent_i.child_count != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keeper_q <= '0;
      count_q  <= '0;
      loaded_q <= 1'b0;
      armed_q  <= 1'b0;
    end else if (load_i) begin
      keeper_q <= load_level_i;
      count_q  <= load_job ? load_parent_i.child_count : '0;
      loaded_q <= load_job;
      armed_q  <= 1'b0;
    end else if (arm_i) begin
      armed_q <= loaded_q && arm_level_i == keeper_q;
    end else if (start_i) begin
      armed_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  // The scan is offered once no copier has a job, so it follows every job of
  // the first commit, and it has ended once the keeper's copier is idle again
  // and its last node has been checked
  assign scan_offer = state_q == RecScan && !scan_sent_q && job_busy_i == '0;
  assign scan_done = state_q == RecScan && scan_sent_q && !job_pulse_q && !array_busy
      && !scan_valid_i && !rdata_valid_q;
  assign commit_gnt = state_q == RecCommit && !committed_q && write_table[LevelIdxBits'(parent_level)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= RecIdle;
      settle_q <= 1'b0;
    end else begin
      settle_q <= 1'b0;
      unique case (state_q)
        RecIdle: begin
          if (start_i && armed_q) state_q <= RecScan;
        end
        RecScan: begin
          if (scan_done) state_q <= RecCheck;
        end
        RecCheck: begin
          state_q <= (child_seen_q || bad_seen_q) ? RecIdle : RecAlloc;
        end
        RecAlloc: begin
          if (alloc_valid_o && alloc_ready_i) state_q <= RecWait;
        end
        RecWait: begin
          if (alloc_done_i) begin
            settle_q <= 1'b1;
            state_q  <= alloc_rsp_i.ok ? RecCopy : RecIdle;
          end
        end
        RecCopy: begin
          if (!settle_q && !job_pulse_q && !array_busy) state_q <= RecMark;
        end
        RecMark: begin
          if (passed_q) begin
            settle_q <= 1'b1;
            state_q  <= RecCommit;
          end
        end
        RecCommit: begin
          if (!settle_q && !job_pulse_q && !parent_busy) state_q <= RecFree;
        end
        RecFree: begin
          if (free_ready_i) state_q <= RecDrain;
        end
        RecDrain: begin
          if (passed_q) state_q <= RecIdle;
        end
        default: state_q <= RecIdle;
      endcase
    end
  end

  // The back end waits from its start strobe until we are idle again. Busy
  // selects every port, request and free that the engine shares with us, so
  // it is a flop of its own, moved with the state into and out of idle.
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      unique case (state_q)
        RecIdle: begin
          if (start_i && armed_q) busy_q <= 1'b1;
        end
        RecCheck: begin
          if (child_seen_q || bad_seen_q) busy_q <= 1'b0;
        end
        RecWait: begin
          if (alloc_done_i && !alloc_rsp_i.ok) busy_q <= 1'b0;
        end
        RecDrain: begin
          if (passed_q) busy_q <= 1'b0;
        end
        RecScan, RecAlloc, RecCopy, RecMark, RecCommit, RecFree: ;
        default: busy_q <= 1'b0;
      endcase
    end
  end

  assign busy_o = busy_q;

  // ---------------------------------------------------------------------------
  // Marks
  // ---------------------------------------------------------------------------

  // The first commit's mark is taken as it commits, and the second replaces
  // it. Either is watched every clock from then on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q   <= '0;
      passed_q <= 1'b1;
    end else if (arm_i || commit_gnt) begin
      mark_q   <= admit_count_i;
      passed_q <= 1'b0;
    end else if (!passed_q && gbl_mark_passed(retire_count_i, mark_q)) begin
      passed_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sibling scan
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_sent_q <= 1'b0;
    end else if (state_q == RecIdle) begin
      scan_sent_q <= 1'b0;
    end else if (scan_offer) begin
      scan_sent_q <= 1'b1;
    end
  end

  assign scan_level_o = LevelIdxBits'(keeper_q);

  // Every node of the array is streamed in child order, so the count of nodes
  // so far gives each one's row. The keeper is streamed too and has no child
  // any more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q    <= '0;
      rdata_valid_q <= 1'b0;
    end else begin
      rdata_valid_q <= scan_valid_i && state_q == RecScan;
      if (state_q == RecIdle) returned_q <= '0;
      else if (scan_valid_i && state_q == RecScan) returned_q <= returned_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_valid_i) begin
      rdata_q     <= scan_word_i;
      rdata_row_q <= array_row + MntAddrWidth'(returned_q);
    end
  end

  // Only the order of the stream is used
  logic unused_scan_pos;
  assign unused_scan_pos = ^scan_pos_i;

  // A word is not trusted with bad parity or as a free record, and a node on
  // a level below the family's last has a child when its bitmap is not zero
  assign rdata_node = gbl_node_t'(rdata_q[NodeWidth-1:0]);
  assign word_bad = ^rdata_q || &rdata_node.result_base;
  assign word_child = rdata_node.child_bitmap != '0;

  logic unused_node;
  assign unused_node = ^{rdata_node.child_base, rdata_node.child_leaf, rdata_node.internal_bitmap};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      child_seen_q <= 1'b0;
      bad_seen_q   <= 1'b0;
    end else if (state_q == RecIdle) begin
      child_seen_q <= 1'b0;
      bad_seen_q   <= 1'b0;
    end else if (rdata_valid_q) begin
      if (word_child) child_seen_q <= 1'b1;
      if (word_bad) bad_seen_q <= 1'b1;
    end
  end

  // Each bad word is reported as the engine reports every bad read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q <= '0;
    end else begin
      perr_q.valid    <= rdata_valid_q && word_bad;
      perr_q.table_id <= TblNode0 + TableIdWidth'(keeper_q);
      perr_q.addr     <= rdata_row_q;
    end
  end

  assign perr_o = perr_q;

  // ---------------------------------------------------------------------------
  // Block for the leaves
  // ---------------------------------------------------------------------------

  assign alloc_valid_o = state_q == RecAlloc;

  always_comb begin
    alloc_req_o            = '0;
    alloc_req_o.pool       = PoolIdWidth'(parent_level);
    alloc_req_o.unit_count = gbl_route_child_units(count_q, 1'b1);
    alloc_req_o.reserve    = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == RecWait && alloc_done_i) base_q <= alloc_rsp_i.base;
  end

  // The request never takes the reserve whole
  logic unused_whole;
  assign unused_whole = alloc_rsp_i.whole;

  // ---------------------------------------------------------------------------
  // Copy and commit jobs
  // ---------------------------------------------------------------------------

  // Each job is offered for one clock, and the copier is watched from the
  // clock after it took the job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_pulse_q <= 1'b0;
    end else begin
      job_pulse_q <= scan_offer || (settle_q && (state_q == RecCopy || state_q == RecCommit));
    end
  end

  always_comb begin
    commit_word            = parent_word_q;
    commit_word.child_base = NodePtrWidth'(base_q);
    commit_word.child_leaf = 1'b1;
  end

  always_comb begin
    job_valid_o = '0;
    job_o = '0;
    if (state_q == RecScan) begin
      job_valid_o[LevelIdxBits'(keeper_q)] = scan_offer;
      job_o.scan = 1'b1;
      job_o.old_base = parent_word_q.child_base;
      job_o.old_leaf = 1'b0;
      job_o.old_bits = parent_word_q.child_bitmap;
      job_o.new_bits = parent_word_q.child_bitmap;
    end else if (state_q == RecCopy) begin
      job_valid_o[LevelIdxBits'(keeper_q)] = settle_q;
      job_o.old_base = parent_word_q.child_base;
      job_o.old_leaf = 1'b0;
      job_o.old_bits = parent_word_q.child_bitmap;
      job_o.new_base = NodePtrWidth'(base_q);
      job_o.new_leaf = 1'b1;
      job_o.new_bits = parent_word_q.child_bitmap;
      job_o.new_single = count_q == ChildCountWidth'(1);
      job_o.new_valid = 1'b0;
    end else begin
      job_valid_o[LevelIdxBits'(parent_level)] = settle_q && state_q == RecCommit;
      job_o.new_base = NodePtrWidth'({parent_row_q, 1'b0});
      job_o.new_leaf = 1'b0;
      job_o.new_bits = ChildBits'(1);
      job_o.new_single = 1'b1;
      job_o.new_valid = 1'b1;
      job_o.new_word = commit_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
    end else if (state_q == RecIdle) begin
      committed_q <= 1'b0;
    end else if (commit_gnt) begin
      committed_q <= 1'b1;
    end
  end

  // The engine's next walk is repeated if it read the parent's row
  assign commit_valid_o = commit_gnt;
  assign commit_level_o = parent_level;
  assign commit_row_o   = parent_row_q;

  // ---------------------------------------------------------------------------
  // Free of the old array
  // ---------------------------------------------------------------------------

  assign free_valid_o   = state_q == RecFree;

  always_comb begin
    free_o            = '0;
    free_o.pool       = PoolIdWidth'(parent_level);
    free_o.base       = PoolAddrWidth'(parent_word_q.child_base);
    free_o.unit_count = gbl_route_child_units(count_q, 1'b0);
    free_o.now        = 1'b0;
    free_o.keep       = 1'b0;
    free_o.mark       = mark_q;
  end

endmodule
