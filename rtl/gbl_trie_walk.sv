// Trie walk: longest-prefix match over the per-VRF tree-bitmap tries
//
// There is one level stage and one node bank per level, level 0 being the
// root table indexed by family and VRF. A lookup enters in clock 1, spends
// three clocks on each level and leaves 3 * Levels + 1 clocks later, so a new
// one can enter every clock. The best match so far rides along as its result
// base and the bitmap bits below its position, and its result index is counted
// once, after the last level. A hit in an inline prefix part carries its
// forwarding index in the bitmap's place instead.
module gbl_trie_walk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       lk_valid_i,
    input  logic          [ VrfWidth-1:0]              lk_vrf_i,
    input  logic                                       lk_family_i,
    input  logic          [AddrWidth-1:0]              lk_dst_i,
    input  gbl_mnt_req_t  [   Levels-1:0][MntReqs-1:0] node_mnt_req_i,
    output logic          [   Levels-1:0][MntReqs-1:0] node_mnt_gnt_o,
    output gbl_mnt_rsp_t  [   Levels-1:0][MntReqs-1:0] node_mnt_rsp_o,
    input  gbl_node_line_t [  Levels-1:0]              node_line_wdata_i,
    output gbl_node_line_t [  Levels-1:0]              node_line_rdata_o,
    output gbl_perr_t                                  perr_o,
    output logic                                       walk_valid_o,
    output gbl_walk_res_t                              walk_res_o
);

  localparam int unsigned MatchBits = ChildBits + InternalBits;
  localparam int unsigned RootRowBits = (NodeRows[0] > 1) ? $clog2(NodeRows[0]) : 1;
  localparam int unsigned V4KeyShift = TrieKeyWidth - V4Levels * Stride;
  localparam int unsigned V6KeyShift = TrieKeyWidth - V6Levels * Stride;

  logic                                                 vrf_ok_c1;
  logic          [   RootRowBits-1:0]                   root_row_c1;
  logic          [  TrieKeyWidth-1:0]                   trie_key_c1;
  logic                                                 unused_dst_bits;

  // Each level's lookup read in its request clock. The node levels asked for
  // it a clock earlier, so only the testbench reads their bits.
  logic          [        Levels-1:0]                   level_lk_req;
  logic                                                 unused_level_lk_req;

  logic          [        Levels-1:0]                   level_perr_valid;
  logic          [        Levels-1:0][MntAddrWidth-1:0] level_perr_addr;

  gbl_perr_t                                            perr_next;

  logic          [ResultPtrWidth-1:0]                   result_ptr_c34;
  gbl_fwd_t                                             inline_fwd_c34;
  gbl_walk_res_t                                        walk_res_c34;

  // ---------------------------------------------------------------------------
  // Root row and trie key
  // ---------------------------------------------------------------------------

  assign vrf_ok_c1 = 32'(lk_vrf_i) < VrfCount;
  assign root_row_c1 = (lk_family_i ? RootRowBits'(VrfCount) : '0) + RootRowBits'(lk_vrf_i);

  // Each family's key is right-aligned in its own levels, under its pad bits.
  // We left-align it here so that level l takes the chunk l * Stride bits from
  // the top for either family.
  assign trie_key_c1 = lk_family_i
      ? (TrieKeyWidth'(lk_dst_i[AddrWidth-1-:V6AddrWidth]) << V6KeyShift)
      : (TrieKeyWidth'(lk_dst_i[31-:V4AddrWidth]) << V4KeyShift);

  // Only the family's own address bits reach the key
  assign unused_dst_bits = ^lk_dst_i;

  // ---------------------------------------------------------------------------
  // Level stages
  // ---------------------------------------------------------------------------

  // Names in a level block count clocks from its request clock, c0, which is
  // clock 1 + 3 * level of the lookup.
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Rows = NodeRows[level];
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned NextRows = NodeRows[(level+1<Levels)?level+1 : level];
    localparam int unsigned NextRowBits = (NextRows > 1) ? $clog2(NextRows) : 1;
    localparam int unsigned KeyWidth = (Levels - level) * Stride;
    localparam int unsigned KeyNextWidth = (level + 1 < Levels) ? KeyWidth - Stride : 1;

    logic                      lk_valid_c0;
    logic                      lk_active_c0;
    logic                      lk_family_c0;
    logic                      lk_bad_vrf_c0;
    logic                      lk_perr_c0;
    logic                      lk_leaf_c0;
    logic                      lk_half_c0;
    logic [       RowBits-1:0] lk_row_c0;
    logic [      KeyWidth-1:0] lk_key_c0;
    logic                      best_hit_c0;
    logic                      best_inline_c0;
    logic [      LenWidth-1:0] best_len_c0;
    logic [     MatchBits-1:0] best_bitmap_c0;
    logic [ResultPtrWidth-1:0] best_base_c0;

    logic                      early_active;
    logic [   NextRowBits-1:0] early_row;
    logic [   NextRowBits-1:0] early_tile_row;
    logic                      early_tile_carry;
    logic                      bank_req;
    logic [       RowBits-1:0] bank_row;
    logic [       RowBits-1:0] bank_tile_row;
    logic                      bank_tile_carry;
    logic                      next_valid;
    logic                      next_active;
    logic                      next_family;
    logic                      next_bad_vrf;
    logic                      next_perr;
    logic                      next_leaf;
    logic                      next_half;
    logic [   NextRowBits-1:0] next_row;
    logic [  KeyNextWidth-1:0] next_key;
    logic                      next_best_hit;
    logic                      next_best_inline;
    logic [      LenWidth-1:0] next_best_len;
    logic [     MatchBits-1:0] next_best_bitmap;
    logic [ResultPtrWidth-1:0] next_best_base;

    logic                      perr_valid;
    logic [       RowBits-1:0] perr_row;

    if (level == 0) begin : g_root
      assign lk_valid_c0    = lk_valid_i;
      assign lk_active_c0   = lk_valid_i && vrf_ok_c1;
      assign lk_family_c0   = lk_family_i;
      assign lk_bad_vrf_c0  = !vrf_ok_c1;
      assign lk_perr_c0     = 1'b0;
      assign lk_leaf_c0     = 1'b0;
      assign lk_half_c0     = 1'b0;
      assign lk_row_c0      = root_row_c1;
      assign lk_key_c0      = trie_key_c1;
      assign best_hit_c0    = 1'b0;
      assign best_inline_c0 = 1'b0;
      assign best_len_c0    = '0;
      assign best_bitmap_c0 = '0;
      assign best_base_c0   = '0;
    end else begin : g_inner
      assign lk_valid_c0    = g_level[level-1].next_valid;
      assign lk_active_c0   = g_level[level-1].next_active;
      assign lk_family_c0   = g_level[level-1].next_family;
      assign lk_bad_vrf_c0  = g_level[level-1].next_bad_vrf;
      assign lk_perr_c0     = g_level[level-1].next_perr;
      assign lk_leaf_c0     = g_level[level-1].next_leaf;
      assign lk_half_c0     = g_level[level-1].next_half;
      assign lk_row_c0      = g_level[level-1].next_row;
      assign lk_key_c0      = g_level[level-1].next_key;
      assign best_hit_c0    = g_level[level-1].next_best_hit;
      assign best_inline_c0 = g_level[level-1].next_best_inline;
      assign best_len_c0    = g_level[level-1].next_best_len;
      assign best_bitmap_c0 = g_level[level-1].next_best_bitmap;
      assign best_base_c0   = g_level[level-1].next_best_base;
    end


    // A node level's bank is asked one clock early, in the previous level's
    // compute clock. The root table is one tile row and is asked in its own
    // request clock.
    assign level_lk_req[level] = lk_active_c0;

    if (level == 0) begin : g_root_req
      assign bank_req        = level_lk_req[level];
      assign bank_row        = lk_row_c0;
      assign bank_tile_row   = lk_row_c0;
      assign bank_tile_carry = 1'b0;
    end else begin : g_early_req
      assign bank_req        = g_level[level-1].early_active;
      assign bank_row        = g_level[level-1].early_row;
      assign bank_tile_row   = g_level[level-1].early_tile_row;
      assign bank_tile_carry = g_level[level-1].early_tile_carry;
    end

    // The root table keeps one row a line
    localparam int unsigned LineWidth = gbl_node_lanes(level) * RowWidth;

    logic [LineWidth-1:0] line_rdata;

    assign node_line_rdata_o[level] = NodeLineWidth'(line_rdata);

    gbl_trie_stage #(
        .Level(level)
    ) u_stage (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .bank_req_i          (bank_req),
        .bank_row_i          (bank_row),
        .bank_tile_row_i     (bank_tile_row),
        .bank_tile_carry_i   (bank_tile_carry),
        .mnt_req_i           (node_mnt_req_i[level]),
        .mnt_gnt_o           (node_mnt_gnt_o[level]),
        .mnt_rsp_o           (node_mnt_rsp_o[level]),
        .mnt_line_wdata_i    (node_line_wdata_i[level][LineWidth-1:0]),
        .mnt_line_rdata_o    (line_rdata),
        .lk_valid_i          (lk_valid_c0),
        .lk_active_i         (lk_active_c0),
        .lk_family_i         (lk_family_c0),
        .lk_bad_vrf_i        (lk_bad_vrf_c0),
        .lk_perr_i           (lk_perr_c0),
        .lk_leaf_i           (lk_leaf_c0),
        .lk_half_i           (lk_half_c0),
        .lk_row_i            (lk_row_c0),
        .lk_key_i            (lk_key_c0),
        .best_hit_i          (best_hit_c0),
        .best_inline_i       (best_inline_c0),
        .best_len_i          (best_len_c0),
        .best_bitmap_i       (best_bitmap_c0),
        .best_base_i         (best_base_c0),
        .perr_valid_o        (perr_valid),
        .perr_row_o          (perr_row),
        .lk_active_next_o    (early_active),
        .lk_row_next_o       (early_row),
        .lk_tile_row_next_o  (early_tile_row),
        .lk_tile_carry_next_o(early_tile_carry),
        .lk_valid_o          (next_valid),
        .lk_active_o         (next_active),
        .lk_family_o         (next_family),
        .lk_bad_vrf_o        (next_bad_vrf),
        .lk_perr_o           (next_perr),
        .lk_leaf_o           (next_leaf),
        .lk_half_o           (next_half),
        .lk_row_o            (next_row),
        .lk_key_o            (next_key),
        .best_hit_o          (next_best_hit),
        .best_inline_o       (next_best_inline),
        .best_len_o          (next_best_len),
        .best_bitmap_o       (next_best_bitmap),
        .best_base_o         (next_best_base)
    );

    assign level_perr_valid[level] = perr_valid;
    assign level_perr_addr[level]  = MntAddrWidth'(perr_row);

    // The last level has no next row to address
    if (level == Levels - 1) begin : g_last
      logic unused_next_walk;
      assign unused_next_walk = ^{
        next_active,
        next_family,
        next_leaf,
        next_half,
        next_row,
        next_key,
        early_active,
        early_row,
        early_tile_row,
        early_tile_carry
      };
    end
  end

  assign unused_level_lk_req = ^level_lk_req[Levels-1:1];

  // ---------------------------------------------------------------------------
  // Parity report
  // ---------------------------------------------------------------------------

  // Lookups at several levels can read bad words in the same clock. We report
  // the lowest level and the others are still trapped by their own results.
  always_comb begin
    perr_next = '0;
    for (int level = Levels - 1; level >= 0; level--) begin
      if (level_perr_valid[level]) begin
        perr_next.valid    = 1'b1;
        perr_next.table_id = TblNode0 + TableIdWidth'(level);
        perr_next.addr     = level_perr_addr[level];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_o <= '0;
    end else begin
      perr_o <= perr_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Result index of the best match
  // ---------------------------------------------------------------------------

  gbl_trie_csa_sum #(
      .Bits (MatchBits),
      .Width(ResultPtrWidth)
  ) u_result_sum (
      .bits_i  (g_level[Levels-1].next_best_bitmap),
      .addend_i(g_level[Levels-1].next_best_base),
      .sum_o   (result_ptr_c34)
  );

  // An inline hit's forwarding index rides in the low bits of the bitmap
  if (InlineLeaves) begin : g_inline_fwd
    if (MatchBits < FwdWidth) begin : g_too_narrow
      $error("the match bitmap is too narrow to carry a forwarding index");
    end
    assign inline_fwd_c34 = gbl_fwd_t'(g_level[Levels-1].next_best_bitmap[FwdWidth-1:0]);
  end else begin : g_no_inline_fwd
    assign inline_fwd_c34 = '0;
  end

  always_comb begin
    walk_res_c34.bad_vrf = g_level[Levels-1].next_bad_vrf;
    walk_res_c34.perr = g_level[Levels-1].next_perr;
    walk_res_c34.hit = g_level[Levels-1].next_best_hit && !g_level[Levels-1].next_best_inline;
    walk_res_c34.inline_hit = g_level[Levels-1].next_best_hit && g_level[Levels-1].next_best_inline;
    walk_res_c34.match_len = g_level[Levels-1].next_best_len;
    walk_res_c34.result_ptr = result_ptr_c34;
    walk_res_c34.fwd = inline_fwd_c34;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_o <= 1'b0;
    end else begin
      walk_valid_o <= g_level[Levels-1].next_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_res_o <= '0;
    end else if (g_level[Levels-1].next_valid) begin
      walk_res_o <= walk_res_c34;
    end
  end

endmodule
