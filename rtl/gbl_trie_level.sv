// One level stage of the trie walk
//
// A lookup spends three clocks here: its read goes to the level's bank in the
// request clock (c0), the key's bit masks for this level are built in c1, and
// in c2 the row comes back and we check parity, update the best match and
// compute the next level's row. Only the child count and base add sit in c2's
// long path, and the next bank's row enables wait only on the add's carry. The
// best match's bitmap is kept masked to the bits below its position, so the end
// of the walk only counts it. A node's or leaf's prefix
// part in the inline form has its entries compared with path positions built in
// c1, and its hit carries the forwarding index in the bitmap's place.
module gbl_trie_level
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned Level = 0,
    localparam int unsigned Rows = NodeRows[Level],
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned NextRows = NodeRows[(Level+1<Levels)?Level+1 : Level],
    localparam int unsigned NextRowBits = (NextRows > 1) ? $clog2(NextRows) : 1,
    localparam int unsigned KeyWidth = (Levels - Level) * Stride,
    localparam int unsigned KeyOutWidth = (Level + 1 < Levels) ? KeyWidth - Stride : 1,
    localparam int unsigned MatchBits = ChildBits + InternalBits,
    localparam int unsigned PosWidth = $clog2(MatchBits),
    localparam int unsigned InternalIdxWidth = $clog2(InternalBits),
    localparam int unsigned CountWidth = $clog2(ChildBits + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup in this level's request clock
    input logic                      lk_valid_i,
    input logic                      lk_active_i,
    input logic                      lk_family_i,
    input logic                      lk_bad_vrf_i,
    input logic                      lk_perr_i,
    input logic                      lk_leaf_i,
    input logic                      lk_half_i,
    input logic [       RowBits-1:0] lk_row_i,
    input logic [      KeyWidth-1:0] lk_key_i,
    input logic                      best_hit_i,
    input logic                      best_inline_i,
    input logic [      LenWidth-1:0] best_len_i,
    input logic [     MatchBits-1:0] best_bitmap_i,
    input logic [ResultPtrWidth-1:0] best_base_i,

    // Bank word, two clocks after the request
    input logic [RowWidth-1:0] sram_rdata_i,

    // Parity error found in the compute clock
    output logic               perr_valid_o,
    output logic [RowBits-1:0] perr_row_o,

    // Next level's bank request, asked for one clock early, with the row's
    // tile-row bits as the child base gives them and the count's carry into them
    output logic                   lk_active_next_o,
    output logic [NextRowBits-1:0] lk_row_next_o,
    output logic [NextRowBits-1:0] lk_tile_row_next_o,
    output logic                   lk_tile_carry_next_o,

    // Lookup in the next level's request clock
    output logic                      lk_valid_o,
    output logic                      lk_active_o,
    output logic                      lk_family_o,
    output logic                      lk_bad_vrf_o,
    output logic                      lk_perr_o,
    output logic                      lk_leaf_o,
    output logic                      lk_half_o,
    output logic [   NextRowBits-1:0] lk_row_o,
    output logic [   KeyOutWidth-1:0] lk_key_o,
    output logic                      best_hit_o,
    output logic                      best_inline_o,
    output logic [      LenWidth-1:0] best_len_o,
    output logic [     MatchBits-1:0] best_bitmap_o,
    output logic [ResultPtrWidth-1:0] best_base_o
);

  localparam logic [LenWidth-1:0] V4LevelLen = LenWidth'(Level * Stride - V4Pad);
  localparam logic [LenWidth-1:0] V6LevelLen = LenWidth'(Level * Stride - V6Pad);
  localparam bit V4Last = (Level == V4Levels - 1);
  localparam bit V6Last = (Level == V6Levels - 1);
  localparam int unsigned PathPositions = Stride + 1;

  // State that rides with every lookup
  typedef struct packed {
    logic                      family;
    logic                      bad_vrf;
    logic                      perr;
    logic                      hit;
    logic                      is_inline;
    logic [LenWidth-1:0]       len;
    logic [MatchBits-1:0]      bitmap;
    logic [ResultPtrWidth-1:0] base;
  } lookup_t;

  // Internal-bitmap position of the first len bits of a chunk
  function automatic logic [PosWidth-1:0] path_position(input int unsigned len,
                                                        input logic [Stride-1:0] chunk);
    return PosWidth'((1 << len) - 1) + PosWidth'(chunk >> (Stride - len));
  endfunction

  lookup_t                        lookup_c0;
  lookup_t                        lookup_c1;
  lookup_t                        lookup_c2;
  lookup_t                        lookup_next_c2;
  lookup_t                        lookup_c3;

  logic                           valid_c1;
  logic                           active_c1;
  logic                           leaf_c1;
  logic                           half_c1;
  logic      [       RowBits-1:0] row_c1;
  logic      [      KeyWidth-1:0] key_c1;
  logic      [        Stride-1:0] chunk_c1;
  logic      [     ChildBits-1:0] below_mask_c1;
  logic      [     ChildBits-1:0] child_mask_c1;
  logic      [  InternalBits-1:0] path_mask_c1;
  logic      [  InternalBits-1:0] path_below_c1;

  logic                           valid_c2;
  logic                           active_c2;
  logic                           leaf_c2;
  logic                           half_c2;
  logic      [       RowBits-1:0] row_c2;
  logic      [     ChildBits-1:0] below_mask_c2;
  logic      [     ChildBits-1:0] child_mask_c2;
  logic      [  InternalBits-1:0] path_mask_c2;
  logic      [  InternalBits-1:0] path_below_c2;

  gbl_node_t                      node_c2;
  logic      [     LeafWidth-1:0] half_word_c2;
  logic      [     LeafWidth-1:0] prefix_word_c2;
  gbl_leaf_t                      prefix_c2;
  logic                           parity_bad_c2;
  logic                           last_c2;
  logic      [  InternalBits-1:0] internal_c2;
  logic      [ResultPtrWidth-1:0] result_base_c2;
  logic      [  InternalBits-1:0] path_hits_c2;
  logic      [        Stride-1:0] segment_hit_c2;
  logic      [        Stride-1:0] longer_hit_c2;
  logic      [  InternalBits-1:0] inner_count_c2;
  logic      [      LenWidth-1:0] inner_len_c2;
  logic                           child_hit_c2;
  logic                           full_hit_c2;
  logic                           inline_c2;
  logic                           inline_hit_c2;
  logic      [      LenWidth-1:0] inline_len_c2;
  logic      [     MatchBits-1:0] inline_bitmap_c2;
  logic                           array_match_c2;
  logic                           match_c2;
  logic                           request_c2;
  logic                           descend_c2;
  logic      [     ChildBits-1:0] child_count_bits_c2;
  logic      [  NodePtrWidth-1:0] child_addend_c2;
  logic      [      CountWidth:0] child_low_c2;
  logic      [  NodePtrWidth-1:0] child_high_c2;
  logic      [  NodePtrWidth-1:0] child_high_step_c2;
  logic      [  NodePtrWidth-1:0] child_sum_c2;
  logic      [   NextRowBits-1:0] child_row_c2;
  logic      [   NextRowBits-1:0] tile_row_c2;
  logic                           tile_carry_c2;

  // ---------------------------------------------------------------------------
  // Request clock
  // ---------------------------------------------------------------------------

  always_comb begin
    lookup_c0.family    = lk_family_i;
    lookup_c0.bad_vrf   = lk_bad_vrf_i;
    lookup_c0.perr      = lk_perr_i;
    lookup_c0.hit       = best_hit_i;
    lookup_c0.is_inline = best_inline_i;
    lookup_c0.len       = best_len_i;
    lookup_c0.bitmap    = best_bitmap_i;
    lookup_c0.base      = best_base_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c1  <= 1'b0;
      active_c1 <= 1'b0;
    end else begin
      valid_c1  <= lk_valid_i;
      active_c1 <= lk_active_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_valid_i) begin
      lookup_c1 <= lookup_c0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_active_i) begin
      leaf_c1 <= lk_leaf_i;
      half_c1 <= lk_half_i;
      row_c1  <= lk_row_i;
      key_c1  <= lk_key_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Mask clock
  // ---------------------------------------------------------------------------

  assign chunk_c1 = key_c1[KeyWidth-1-:Stride];

  always_comb begin
    below_mask_c1 = '0;
    child_mask_c1 = '0;
    path_mask_c1  = '0;
    path_below_c1 = '0;
    for (int unsigned child = 0; child < ChildBits; child++) begin
      below_mask_c1[child] = child < 32'(chunk_c1);
      child_mask_c1[child] = child == 32'(chunk_c1);
    end
    for (int unsigned len = 0; len < Stride; len++) begin
      path_mask_c1[InternalIdxWidth'(path_position(len, chunk_c1))] = 1'b1;
      for (int unsigned offset = 0; offset < (1 << len); offset++) begin
        path_below_c1[(1<<len)-1+offset] = offset < 32'(chunk_c1 >> (Stride - len));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c2  <= 1'b0;
      active_c2 <= 1'b0;
    end else begin
      valid_c2  <= valid_c1;
      active_c2 <= active_c1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_c1) begin
      lookup_c2 <= lookup_c1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_c1) begin
      leaf_c2       <= leaf_c1;
      half_c2       <= half_c1;
      row_c2        <= row_c1;
      below_mask_c2 <= below_mask_c1;
      child_mask_c2 <= child_mask_c1;
      path_mask_c2  <= path_mask_c1;
      path_below_c2 <= path_below_c1;
    end
  end

  // ---------------------------------------------------------------------------
  // Compute clock
  // ---------------------------------------------------------------------------

  // Row decode and parity
  assign node_c2 = gbl_node_t'(sram_rdata_i[NodeWidth-1:0]);
  assign half_word_c2 = half_c2 ? sram_rdata_i[HalfWidth+LeafWidth-1:HalfWidth]
                                : sram_rdata_i[LeafWidth-1:0];
  assign prefix_word_c2 = leaf_c2 ? half_word_c2 : {node_c2.internal_bitmap, node_c2.result_base};
  assign prefix_c2 = gbl_leaf_t'(prefix_word_c2);

  // Each half's parity comes from the word as it arrives and the half flag
  // picks at the end, which keeps the flag's fanout off the tree ahead of the
  // next bank's request
  logic parity_low_c2;
  logic parity_high_c2;

  assign parity_low_c2 = ^sram_rdata_i[HalfWidth-1:0];
  assign parity_high_c2 = ^sram_rdata_i[2*HalfWidth-1:HalfWidth];
  assign parity_bad_c2 = leaf_c2 ? (half_c2 ? parity_high_c2 : parity_low_c2) :
      (parity_low_c2 ^ parity_high_c2);

  assign last_c2 = lookup_c2.family ? V6Last : V4Last;
  assign internal_c2 = prefix_c2.internal_bitmap;
  assign result_base_c2 = prefix_c2.result_base;

  // Longest prefix inside the node
  assign path_hits_c2 = internal_c2 & path_mask_c2;

  for (genvar len = 0; len < Stride; len++) begin : g_segment
    assign segment_hit_c2[len] = |path_hits_c2[(2**len)-1+:2**len];
  end

  always_comb begin
    inner_len_c2 = '0;
    for (int unsigned len = 0; len < Stride; len++) begin
      if (segment_hit_c2[len]) begin
        inner_len_c2 = (lookup_c2.family ? V6LevelLen : V4LevelLen) + LenWidth'(len);
      end
    end
  end

  // Internal bits counted for the longest hit: all of every shorter segment
  // and, in its own segment, those below the key's position
  for (genvar len = 0; len < Stride; len++) begin : g_count_mask
    if (len + 1 < Stride) begin : g_below_top
      assign longer_hit_c2[len] = |segment_hit_c2[Stride-1:len+1];
    end else begin : g_top
      assign longer_hit_c2[len] = 1'b0;
    end
    assign inner_count_c2[(2**len)-1+:2**len] = internal_c2[(2**len)-1+:2**len] &
        ({(2 ** len) {longer_hit_c2[len]}} |
         ({(2 ** len) {segment_hit_c2[len]}} & path_below_c2[(2**len)-1+:2**len]));
  end

  // Child bit, which is a full-length prefix at the family's last level
  // unless the prefix part is inline
  assign child_hit_c2 = |(node_c2.child_bitmap & child_mask_c2);
  assign full_hit_c2  = last_c2 && !leaf_c2 && !inline_c2 && child_hit_c2;

  // Inline prefix part: every entry is compared with the path position of
  // each length, and the last entry that matches is the longest
  if (InlineLeaves) begin : g_inline
    logic             [PathPositions-1:0][InlinePosWidth-1:0] path_pos_c1;
    logic             [PathPositions-1:0][InlinePosWidth-1:0] path_pos_c2;
    gbl_leaf_inline_t                                         inline_word_c2;
    logic             [     LenWidth-1:0]                     level_len_c2;
    logic             [     LenWidth-1:0]                     full_len_c2;
    logic             [  InlineSlots-1:0]                     entry_hit_c2;
    logic             [  InlineSlots-1:0][      LenWidth-1:0] entry_len_c2;
    logic                                                     unused_zero_bit;

    always_comb begin
      for (int unsigned len = 0; len < Stride; len++) begin
        path_pos_c1[len] = InlinePosWidth'(path_position(len, chunk_c1));
      end
      path_pos_c1[Stride] = InlinePosWidth'(InlineFullPos) + InlinePosWidth'(chunk_c1);
    end

    always_ff @(posedge clk_i) begin
      if (active_c1) begin
        path_pos_c2 <= path_pos_c1;
      end
    end

    assign inline_word_c2 = gbl_leaf_inline_t'(prefix_word_c2[LeafInlineWidth-1:0]);
    assign inline_c2 = inline_word_c2.is_inline;

    // Bit 1 only keeps the word apart from an allocator free record
    assign unused_zero_bit = inline_word_c2.zero;

    assign level_len_c2 = lookup_c2.family ? V6LevelLen : V4LevelLen;
    assign full_len_c2 = lookup_c2.family ? LenWidth'(V6AddrWidth) : LenWidth'(V4AddrWidth);

    // A full-length position counts only on the family's last level
    for (genvar slot = 0; slot < InlineSlots; slot++) begin : g_slot
      logic [PathPositions-1:0] same_c2;

      for (genvar len = 0; len < PathPositions; len++) begin : g_len
        assign same_c2[len] = inline_word_c2.entry[slot].pos == path_pos_c2[len];
      end

      assign entry_hit_c2[slot] = (32'(inline_word_c2.count) > slot) &&
          ((|same_c2[Stride-1:0]) || (last_c2 && same_c2[Stride]));

      always_comb begin
        entry_len_c2[slot] = full_len_c2;
        for (int unsigned len = 0; len < Stride; len++) begin
          if (same_c2[len]) entry_len_c2[slot] = level_len_c2 + LenWidth'(len);
        end
      end
    end

    always_comb begin
      inline_hit_c2 = 1'b0;
      inline_len_c2 = '0;
      inline_bitmap_c2 = '0;
      for (int unsigned slot = 0; slot < InlineSlots; slot++) begin
        if (entry_hit_c2[slot]) begin
          inline_hit_c2 = inline_c2;
          inline_len_c2 = entry_len_c2[slot];
          inline_bitmap_c2 = MatchBits'(inline_word_c2.entry[slot].fwd);
        end
      end
    end
  end else begin : g_array_only
    assign inline_c2 = 1'b0;
    assign inline_hit_c2 = 1'b0;
    assign inline_len_c2 = '0;
    assign inline_bitmap_c2 = '0;
  end

  // A bad word may still update the best match, because the parity flag that
  // rides beside it traps the lookup. That keeps the parity tree off the
  // select of the best-match lanes.
  assign array_match_c2 = !inline_c2 && (full_hit_c2 || (|segment_hit_c2));
  assign match_c2 = active_c2 && (array_match_c2 || inline_hit_c2);
  assign request_c2 = active_c2 && !leaf_c2 && !last_c2 && child_hit_c2;
  assign descend_c2 = request_c2 && !parity_bad_c2;

  always_comb begin
    lookup_next_c2      = lookup_c2;
    lookup_next_c2.perr = lookup_c2.perr || (active_c2 && parity_bad_c2);
    if (match_c2) begin
      lookup_next_c2.hit       = 1'b1;
      lookup_next_c2.is_inline = inline_c2;
      lookup_next_c2.base      = result_base_c2;
      if (inline_c2) begin
        lookup_next_c2.len    = inline_len_c2;
        lookup_next_c2.bitmap = inline_bitmap_c2;
      end else if (full_hit_c2) begin
        lookup_next_c2.len = lookup_c2.family ? LenWidth'(V6AddrWidth) : LenWidth'(V4AddrWidth);
        lookup_next_c2.bitmap = {node_c2.child_bitmap & below_mask_c2, internal_c2};
      end else begin
        lookup_next_c2.len = inner_len_c2;
        lookup_next_c2.bitmap = {ChildBits'(0), inner_count_c2};
      end
    end
  end

  // Next row: the child base's low bits are an operand of the count tree, and
  // its carry picks the high bits or their increment, both made from the word.
  // A full-node array starts on an even half-row, so its base is halved first.
  assign child_count_bits_c2 = node_c2.child_bitmap & below_mask_c2;
  assign child_addend_c2 = node_c2.child_leaf ? node_c2.child_base : (node_c2.child_base >> 1);

  gbl_trie_csa_sum #(
      .Bits (ChildBits),
      .Width(CountWidth + 1)
  ) u_child_sum (
      .bits_i  (child_count_bits_c2),
      .addend_i({1'b0, child_addend_c2[CountWidth-1:0]}),
      .sum_o   (child_low_c2)
  );

  assign child_high_c2 = (child_addend_c2 >> CountWidth) << CountWidth;
  assign child_high_step_c2 = child_high_c2 + (NodePtrWidth'(1) << CountWidth);
  assign child_sum_c2 = (child_low_c2[CountWidth] ? child_high_step_c2 : child_high_c2) |
      NodePtrWidth'(child_low_c2[CountWidth-1:0]);

  assign child_row_c2 = NextRowBits'(node_c2.child_leaf ? (child_sum_c2 >> 1) : child_sum_c2);

  // Next bank's row without the count, which is the halved base for either
  // kind of array, and the carry that the count brings into its tile-row bits.
  // The count is below a tile's rows, so at most one carry arrives.
  localparam int unsigned TileBit = $clog2(SramTileDepth);

  assign tile_row_c2 = NextRowBits'(node_c2.child_base >> 1);

  if (NextRowBits > TileBit) begin : g_tile_carry
    assign tile_carry_c2 = child_low_c2[CountWidth] && (node_c2.child_leaf ?
        (&tile_row_c2[TileBit-1:CountWidth-1]) : (&tile_row_c2[TileBit-1:CountWidth]));
  end else begin : g_one_tile
    assign tile_carry_c2 = 1'b0;
  end

  assign perr_valid_o         = active_c2 && parity_bad_c2;
  assign perr_row_o           = row_c2;

  // ---------------------------------------------------------------------------
  // Next level's request clock
  // ---------------------------------------------------------------------------

  // The next bank is asked before the parity tree settles. A bad word's
  // request reads a row that the next level drops, because the lookup reaches
  // it inactive, and takes only that clock from maintenance.
  assign lk_active_next_o     = request_c2;
  assign lk_row_next_o        = child_row_c2;
  assign lk_tile_row_next_o   = tile_row_c2;
  assign lk_tile_carry_next_o = tile_carry_c2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_o  <= 1'b0;
      lk_active_o <= 1'b0;
    end else begin
      lk_valid_o  <= valid_c2;
      lk_active_o <= descend_c2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_c2) begin
      lookup_c3 <= lookup_next_c2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_c2) begin
      lk_leaf_o <= node_c2.child_leaf;
      lk_half_o <= child_sum_c2[0];
      lk_row_o  <= child_row_c2;
    end
  end

  if (Level + 1 < Levels) begin : g_key_rest
    logic [KeyOutWidth-1:0] key_c2;

    always_ff @(posedge clk_i) begin
      if (active_c1) begin
        key_c2 <= key_c1[KeyOutWidth-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      if (active_c2) begin
        lk_key_o <= key_c2;
      end
    end
  end else begin : g_key_done
    assign lk_key_o = '0;
  end

  assign lk_family_o   = lookup_c3.family;
  assign lk_bad_vrf_o  = lookup_c3.bad_vrf;
  assign lk_perr_o     = lookup_c3.perr;
  assign best_hit_o    = lookup_c3.hit;
  assign best_inline_o = lookup_c3.is_inline;
  assign best_len_o    = lookup_c3.len;
  assign best_bitmap_o = lookup_c3.bitmap;
  assign best_base_o   = lookup_c3.base;

  // The stages above are built for the wrapper's read latency
  if (SramReadLatency != 2) begin : g_read_latency
    $error("the read stages are built for a read latency of two clocks");
  end

  // The parity halves cover the whole row
  if (RowWidth != 2 * HalfWidth) begin : g_row_halves
    $error("a row is two half rows");
  end

endmodule
