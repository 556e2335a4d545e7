// Route engine sibling survey: the keeper's array read before a removal's copy
//
// A delete or prune that removes a node copies its keeper's child array
// without it. Before the blocks are asked for, we read every node of that
// array through the bank's second maintenance port and report which of the
// nodes that stay hold no prefix and no child, so the copy drops them too,
// and whether any node that stays has a child, so an array of full nodes can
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
    input  logic             [ NodePtrWidth-1:0]    base_i,
    input  logic                                    leaf_i,
    input  logic             [    ChildBits-1:0]    old_bits_i,
    input  logic             [    ChildBits-1:0]    kept_bits_i,
    output logic                                    busy_o,
    output logic                                    done_o,
    output logic             [    ChildBits-1:0]    empty_bits_o,
    output logic                                    child_seen_o,
    output gbl_mnt_req_t     [       Levels-1:0]    mnt_req_o,
    input  logic             [       Levels-1:0]    mnt_gnt_i,
    input  gbl_mnt_rsp_t     [       Levels-1:0]    mnt_rsp_i
);

  localparam int unsigned PosWidth = $clog2(ChildBits);

  typedef enum logic [1:0] {
    SurIdle = 2'd0,
    SurRead = 2'd1,
    SurDone = 2'd2
  } sur_e;

  sur_e                             state_q;

  // Array under survey
  gbl_route_level_idx_t             level_q;
  logic      [ NodePtrWidth-1:0]    base_q;
  logic                             leaf_q;
  logic      [    ChildBits-1:0]    kept_q;

  // Read and return iterators
  logic      [    ChildBits-1:0]    req_mask_q;
  logic      [ChildCountWidth-1:0]  req_index_q;
  logic                             req_valid_q;
  logic      [ MntAddrWidth-1:0]    req_row_q;
  logic      [    ChildBits-1:0]    ret_mask_q;
  logic      [ChildCountWidth-1:0]  ret_index_q;

  // Returned word
  logic                             rdata_valid_q;
  logic      [     RowWidth-1:0]    rdata_q;
  logic      [     PosWidth-1:0]    rdata_pos_q;
  logic                             rdata_sel_q;

  logic      [    ChildBits-1:0]    empty_q;
  logic                             child_seen_q;

  logic                             req_taken;
  logic                             rsp_valid;
  logic      [     PosWidth-1:0]    req_pos;
  logic      [     PosWidth-1:0]    ret_pos;
  logic      [ NodePtrWidth-1:0]    req_half_addr;
  logic                             ret_sel;
  logic      [    HalfWidth-1:0]    rdata_half;
  gbl_node_t                        word;
  logic                             word_bad;
  logic                             word_free;
  logic                             word_inline;
  logic                             part_empty;
  logic                             word_empty;
  logic                             word_child;

  assign req_pos = PosWidth'(gbl_route_first_set(128'(req_mask_q)));
  assign ret_pos = PosWidth'(gbl_route_first_set(128'(ret_mask_q)));
  assign req_half_addr = base_q + NodePtrWidth'(req_index_q);
  assign ret_sel = base_q[0] ^ ret_index_q[0];

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SurIdle;
    end else begin
      unique case (state_q)
        SurIdle: begin
          if (start_i) state_q <= SurRead;
        end
        SurRead: begin
          if (ret_mask_q == '0 && !rdata_valid_q && !req_valid_q) state_q <= SurDone;
        end
        SurDone: begin
          state_q <= SurIdle;
        end
        default: state_q <= SurIdle;
      endcase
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
      kept_q  <= '0;
    end else if (state_q == SurIdle && start_i) begin
      level_q <= level_i;
      base_q  <= base_i;
      leaf_q  <= leaf_i;
      kept_q  <= kept_bits_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  // Every node of the old array is read in child order, one row each
  assign req_taken = req_valid_q && mnt_gnt_i[level_q];
  assign rsp_valid = mnt_rsp_i[level_q].rvalid && state_q == SurRead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_mask_q  <= '0;
      req_index_q <= '0;
      req_valid_q <= 1'b0;
      req_row_q   <= '0;
    end else if (state_q == SurIdle) begin
      req_mask_q  <= start_i ? old_bits_i : '0;
      req_index_q <= '0;
      req_valid_q <= 1'b0;
    end else if (state_q == SurRead && (!req_valid_q || req_taken)) begin
      req_valid_q <= req_mask_q != '0;
      req_row_q   <= leaf_q ? MntAddrWidth'(req_half_addr >> 1)
                            : MntAddrWidth'(base_q >> 1) + MntAddrWidth'(req_index_q);
      if (req_mask_q != '0) begin
        req_mask_q[req_pos] <= 1'b0;
        req_index_q         <= req_index_q + 1'b1;
      end
    end
  end

  for (genvar level = 0; level < Levels; level++) begin : g_req
    always_comb begin
      mnt_req_o[level]       = '0;
      mnt_req_o[level].valid = req_valid_q && LevelIdxBits'(level) == level_q;
      mnt_req_o[level].addr  = req_row_q;
    end
  end

  // Rows return in request order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_mask_q    <= '0;
      ret_index_q   <= '0;
      rdata_valid_q <= 1'b0;
    end else begin
      rdata_valid_q <= rsp_valid;
      if (state_q == SurIdle) begin
        ret_mask_q  <= start_i ? old_bits_i : '0;
        ret_index_q <= '0;
      end else if (rsp_valid) begin
        ret_mask_q[ret_pos] <= 1'b0;
        ret_index_q         <= ret_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_pos_q <= '0;
      rdata_sel_q <= 1'b0;
    end else if (rsp_valid) begin
      rdata_pos_q <= ret_pos;
      rdata_sel_q <= leaf_q && ret_sel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid) begin
      rdata_q <= mnt_rsp_i[level_q].rdata[RowWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Node checks
  // ---------------------------------------------------------------------------

  // A leaf is the prefix part of a node with no child bitmap. On the family's
  // last level the child bitmap holds full-length prefixes, which also keep
  // a node and its array full.
  assign rdata_half = rdata_sel_q ? rdata_q[2*HalfWidth-1:HalfWidth] : rdata_q[HalfWidth-1:0];

  always_comb begin
    word = gbl_node_t'(rdata_q[NodeWidth-1:0]);
    if (leaf_q) begin
      word = '0;
      {word.internal_bitmap, word.result_base} = rdata_half[LeafWidth-1:0];
    end
  end

  assign word_bad = leaf_q ? ^rdata_half : ^rdata_q;
  assign word_free = &word.result_base;
  assign word_inline = InlineLeaves && word.result_base[0];
  assign part_empty = word_inline
      ? gbl_route_leaf_inline({word.internal_bitmap, word.result_base}).count == '0
      : word.internal_bitmap == '0;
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
    end else if (rdata_valid_q && kept_q[rdata_pos_q]) begin
      if (word_empty) empty_q[rdata_pos_q] <= 1'b1;
      if (word_child) child_seen_q <= 1'b1;
    end
  end

endmodule
