// Route engine sibling survey: the keeper's array judged before a removal's copy
//
// A delete or prune that removes a node copies its keeper's child array
// without it. Before the blocks are asked for, we hand the bank's copier a
// scan job over that array and judge every node that stays as the copier
// streams it. We report which of them hold no prefix and no child, so the copy
// drops them too, and whether any has a child, so an array of full nodes can
// be copied as leaves. A word with bad parity or a free record counts as a
// node with a child, so it is copied as it is and keeps the array full.
module gbl_route_survey
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  gbl_route_level_idx_t                    level_i,
    input  logic                 [NodePtrWidth-1:0] base_i,
    input  logic                                    leaf_i,
    input  logic                 [   ChildBits-1:0] old_bits_i,
    input  logic                 [   ChildBits-1:0] kept_bits_i,
    output logic                                    busy_o,
    output logic                                    done_o,
    output logic                 [   ChildBits-1:0] empty_bits_o,
    output logic                                    child_seen_o,
    output logic                 [      Levels-1:0] job_valid_o,
    output gbl_route_node_job_t                     job_o,
    input  logic                 [      Levels-1:0] job_busy_i,
    output gbl_route_level_idx_t                    scan_level_o,
    input  logic                                    scan_valid_i,
    input  logic                 [      Stride-1:0] scan_pos_i,
    input  logic                 [    RowWidth-1:0] scan_word_i
);

  localparam int unsigned LevelTable = 1 << LevelIdxBits;

  typedef enum logic [1:0] {
    SurIdle  = 2'd0,
    SurOffer = 2'd1,
    SurScan  = 2'd2,
    SurDone  = 2'd3
  } sur_e;

  sur_e                                    state_q;

  // Array under survey
  gbl_route_level_idx_t                    level_q;
  logic                 [NodePtrWidth-1:0] base_q;
  logic                                    leaf_q;
  logic                 [   ChildBits-1:0] old_q;
  logic                 [   ChildBits-1:0] kept_q;
  logic                                    job_pulse_q;

  // Streamed node
  logic                                    node_valid_q;
  logic                 [      Stride-1:0] node_pos_q;
  logic                 [    RowWidth-1:0] node_row_q;

  logic                 [   ChildBits-1:0] empty_q;
  logic                                    child_seen_q;

  logic                 [  LevelTable-1:0] busy_table;
  logic                                    copier_busy;
  logic                                    job_offer;
  logic                                    scan_end;
  logic                 [   HalfWidth-1:0] node_half;
  gbl_node_t                               word;
  logic                                    word_bad;
  logic                                    word_free;
  logic                                    word_inline;
  logic                                    part_empty;
  logic                                    word_empty;
  logic                                    word_child;

  assign busy_table = $bits(busy_table)'(job_busy_i);
  assign copier_busy = busy_table[level_q];

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  // The job is offered for one clock to an idle copier, and the copier is
  // watched from the clock after it took the job. The scan has ended once the
  // copier is idle again and its last node has been judged.
  assign job_offer = state_q == SurOffer && !copier_busy;
  assign scan_end = state_q == SurScan && !job_pulse_q && !copier_busy && !scan_valid_i
      && !node_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SurIdle;
    end else begin
      unique case (state_q)
        SurIdle: begin
          if (start_i) state_q <= SurOffer;
        end
        SurOffer: begin
          if (job_offer) state_q <= SurScan;
        end
        SurScan: begin
          if (scan_end) state_q <= SurDone;
        end
        SurDone: begin
          state_q <= SurIdle;
        end
        default: state_q <= SurIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_pulse_q <= 1'b0;
    end else begin
      job_pulse_q <= job_offer;
    end
  end

  assign busy_o = state_q != SurIdle;
  assign done_o = state_q == SurDone;
  assign empty_bits_o = empty_q;
  assign child_seen_o = child_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      base_q  <= '0;
      leaf_q  <= 1'b0;
      old_q   <= '0;
      kept_q  <= '0;
    end else if (state_q == SurIdle && start_i) begin
      level_q <= level_i;
      base_q  <= base_i;
      leaf_q  <= leaf_i;
      old_q   <= old_bits_i;
      kept_q  <= kept_bits_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Scan job
  // ---------------------------------------------------------------------------

  // Only the nodes that stay are streamed, so the removed child is not read
  for (genvar level = 0; level < Levels; level++) begin : g_job
    assign job_valid_o[level] = job_offer && LevelIdxBits'(level) == level_q;
  end

  always_comb begin
    job_o          = '0;
    job_o.scan     = 1'b1;
    job_o.old_base = base_q;
    job_o.old_leaf = leaf_q;
    job_o.old_bits = old_q;
    job_o.new_bits = old_q & kept_q;
  end

  assign scan_level_o = level_q;

  // ---------------------------------------------------------------------------
  // Node checks
  // ---------------------------------------------------------------------------

  // The stream is registered before any check, because it comes through the
  // engine's select between levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_valid_q <= 1'b0;
      node_pos_q   <= '0;
    end else begin
      node_valid_q <= scan_valid_i && state_q == SurScan;
      if (scan_valid_i) node_pos_q <= scan_pos_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_valid_i) begin
      node_row_q <= scan_word_i;
    end
  end

  // A leaf is the prefix part of a node with no child bitmap, in the low half
  // of the streamed word. On the family's last level the child bitmap holds
  // full-length prefixes, which also keep a node and its array full.
  assign node_half = node_row_q[HalfWidth-1:0];

  always_comb begin
    word = gbl_node_t'(node_row_q[NodeWidth-1:0]);
    if (leaf_q) begin
      word = '0;
      {word.internal_bitmap, word.result_base} = node_half[LeafWidth-1:0];
    end
  end

  assign word_bad = leaf_q ? ^node_half : ^node_row_q;
  assign word_free = &word.result_base;
  assign word_inline = InlineLeaves && word.result_base[0];
  assign part_empty = word_inline ? gbl_route_leaf_inline(
      {word.internal_bitmap, word.result_base}
  ).count == '0 : word.internal_bitmap == '0;
  assign word_empty = !word_bad && !word_free && part_empty && word.child_bitmap == '0;
  assign word_child = word_bad || word_free || word.child_bitmap != '0;

  logic unused_word;
  assign unused_word = ^{word.child_base, word.child_leaf};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q      <= '0;
      child_seen_q <= 1'b0;
    end else if (state_q == SurIdle && start_i) begin
      empty_q      <= '0;
      child_seen_q <= 1'b0;
    end else if (node_valid_q && kept_q[node_pos_q]) begin
      if (word_empty) empty_q[node_pos_q] <= 1'b1;
      if (word_child) child_seen_q <= 1'b1;
    end
  end

endmodule
