// Route engine plan: the change a finished walk calls for
//
// We turn a walk into at most one result-array rebuild, one child-array
// rebuild and a chain of new single nodes, with the word whose rewrite commits
// the change and the blocks that the commit unlinks. A delete or prune that
// empties its node removes it, with every ancestor left bare, by a copy of the
// keeper's child array; when the back end finds no node block for that copy
// it asks for the fallback, which empties the node in place. A prune of a
// whole node copies its parent's array without it, and falls back the same
// way to emptying that node in place when the walk read it with good parity.
// The survey of the keeper's array drops its empty nodes from the copy, turns
// an array of childless full nodes into leaves, or moves the keeper up when it
// is left bare. The plan is loaded as the walk is taken, counted once the
// survey is done and its block sizes on the clock after, and then holds still
// until the next load or fallback.
module gbl_route_plan
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
#(
    parameter bit InlineWrite = InlineLeaves
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             load_i,
    input  logic                                             count_i,
    input  logic                                             order_i,
    input  logic                                             fallback_i,
    input  logic                                             survey_i,
    input  logic             [    ChildBits-1:0]             survey_empty_i,
    input  logic                                             survey_child_i,
    input  logic             [              7:0]             walk_op_i,
    input  gbl_status_e                                      walk_status_i,
    input  gbl_fwd_t                                         walk_fwd_i,
    input  logic             [   LevelWidth-1:0]             walk_target_i,
    input  logic             [   LevelWidth-1:0]             walk_end_i,
    input  logic             [   LevelWidth-1:0]             walk_depth_i,
    input  logic                                             walk_below_i,
    input  logic             [   LevelWidth-1:0]             walk_last_i,
    input  logic             [    MatchBits-1:0]             walk_cover_entries_i,
    input  logic             [    ChildBits-1:0]             walk_cover_children_i,
    input  logic                                             walk_full_i,
    input  logic             [MatchPosWidth-1:0]             walk_pos_i,
    input  logic             [       Levels-1:0][Stride-1:0] walk_chunk_i,
    input  gbl_route_path_t  [       Levels-1:0]             walk_path_i,
    input  gbl_leaf_inline_t                                 walk_inline_i,
    output gbl_route_plan_t                                  plan_o
);

  // Walk outputs read by level number, padded to a power of two
  localparam int unsigned LevelTable = 1 << LevelWidth;

  typedef logic [Stride-1:0] chunk_t;

  // Plan
  gbl_status_e                                        status_q;
  logic                                               modify_q;
  logic                                               prune_q;
  logic                                               reserve_q;
  logic                                               remove_q;
  gbl_fwd_t                                           fwd_q;
  logic             [     LevelWidth-1:0]             target_q;
  logic             [     LevelWidth-1:0]             last_q;
  logic                                               full_q;
  logic             [  MatchPosWidth-1:0]             pos_q;
  logic             [         Levels-1:0][Stride-1:0] chunk_q;

  logic                                               rj_valid_q;
  logic             [      MatchBits-1:0]             rj_old_bits_q;
  logic             [      MatchBits-1:0]             rj_new_bits_q;
  logic                                               rj_new_valid_q;
  logic             [   WordPtrWidth-1:0]             rj_old_base_q;
  logic             [EntryCountWidth-1:0]             rj_old_count_q;
  logic             [     LevelWidth-1:0]             rj_level_q;
  logic                                               rj_old_inline_q;
  logic                                               gather_q;
  gbl_leaf_inline_t                                   walk_leaf_q;

  logic                                               cj_valid_q;
  logic             [     LevelWidth-1:0]             cj_level_q;
  logic             [      ChildBits-1:0]             cj_old_bits_q;
  logic             [      ChildBits-1:0]             cj_new_bits_q;
  logic             [   NodePtrWidth-1:0]             cj_old_base_q;
  logic                                               cj_old_leaf_q;
  logic                                               cj_new_leaf_q;
  logic                                               cj_new_valid_q;
  logic             [         Stride-1:0]             cj_new_pos_q;

  logic             [      ChildBits-1:0]             e_child_q;
  logic             [   InternalBits-1:0]             e_internal_q;
  logic                                               e_rb_new_q;
  logic             [      LeafWidth-1:0]             e_prefix_q;
  logic                                               e_chain_q;
  logic                                               e_inline_q;
  logic                                               new_inline_q;

  logic             [         Levels-1:0]             chain_mask_q;
  logic             [     LevelWidth-1:0]             commit_level_q;
  gbl_node_t                                          commit_word_q;
  logic                                               commit_leaf_q;
  logic             [   MntAddrWidth-1:0]             commit_row_q;
  logic                                               commit_half_q;
  logic                                               commit_rj_q;
  logic                                               commit_cj_q;
  logic                                               commit_inline_q;
  gbl_leaf_inline_t                                   inline_word_q;
  logic             [         Levels-1:0]             free_child_q;
  logic                                               free_result_q;
  logic             [      ChildBits-1:0]             leak_bits_q;
  logic             [ ResultPtrWidth-1:0]             mod_base_q;
  logic             [      MatchBits-1:0]             mod_below_q;

  // Sibling survey of a removal: the level below which the keeper is
  // searched once a survey has emptied a keeper, and the survey's state
  logic                                               lifted_q;
  logic             [     LevelWidth-1:0]             limit_q;
  logic                                               surveyed_q;

  // Place of the emptied node, for the fallback, and what a whole-node
  // prune's node holds
  logic                                               whole_q;
  logic                                               whole_result_q;
  logic             [   NodePtrWidth-1:0]             whole_base_q;
  logic                                               whole_leaf_q;
  logic             [      ChildBits-1:0]             whole_bits_q;
  logic                                               empty_leaf_q;
  logic             [   MntAddrWidth-1:0]             empty_row_q;
  logic                                               empty_half_q;

  // Counted plan
  logic             [EntryCountWidth-1:0]             rj_new_count_q;
  logic             [ChildCountWidth-1:0]             cj_new_count_q;
  gbl_route_units_t                                   rj_units_q;
  gbl_route_units_t                                   cj_units_q;
  logic             [  PoolAddrWidth-1:0]             free_base_q     [FreeCount];
  gbl_route_units_t                                   free_units_q    [FreeCount];
  logic             [ ResultPtrWidth-1:0]             mod_entry_q;
  logic                                               unused_path;

  // Plan inputs
  logic                                               op_add;
  logic                                               op_delete;
  logic                                               op_modify;
  logic                                               op_prune;
  gbl_route_path_t                                    path_t;
  gbl_route_path_t                                    path_x;
  gbl_route_path_t                                    path_d;
  gbl_route_path_t                                    path_parent;
  logic             [      MatchBits-1:0]             entries_t;
  logic             [      MatchBits-1:0]             entries_x;
  logic             [      MatchBits-1:0]             added_t;
  logic             [      MatchBits-1:0]             remove_entries;
  logic             [      ChildBits-1:0]             remove_children;
  logic             [      MatchBits-1:0]             kept_entries;
  logic             [      ChildBits-1:0]             kept_children;
  logic             [      MatchBits-1:0]             pos_bit;
  logic             [      MatchBits-1:0]             below_pos;
  logic                                               found_t;
  logic                                               inline_add;
  logic                                               grows_full;
  logic                                               new_leaf_d;
  gbl_leaf_inline_t                                   inline_added;
  gbl_leaf_inline_t                                   inline_kept;
  gbl_leaf_inline_t                                   inline_modified;
  gbl_route_path_t  [     LevelTable-1:0]             path_table;
  chunk_t           [     LevelTable-1:0]             chunk_table;

  // Node removal
  logic             [         Levels-1:0]             bare;
  logic             [     LevelWidth-1:0]             keeper;
  gbl_route_path_t                                    path_k;
  logic             [      ChildBits-1:0]             keeper_kept;
  logic             [         Levels-1:0]             removed_arrays;
  logic             [         Levels-1:0]             remove_free;
  logic                                               end_empty;
  logic                                               remove_node;
  logic                                               whole_node;
  gbl_node_t                                          empty_word;
  logic             [     LevelWidth-1:0]             keeper_limit;
  logic             [      ChildBits-1:0]             survey_kept;
  logic                                               keeper_bare;
  logic                                               lift;
  logic                                               replan;

  // Inline leaf edits: entries stay in ascending position and unused ones zero
  function automatic gbl_leaf_inline_t inline_insert(
      input gbl_leaf_inline_t leaf, input logic [MatchPosWidth-1:0] pos, input gbl_fwd_t fwd);
    gbl_leaf_inline_t        result;
    gbl_inline_entry_t       entry;
    logic              [1:0] place;
    entry.pos = InlinePosWidth'(pos);
    entry.fwd = fwd;
    place = '0;
    for (int unsigned slot = 0; slot < InlineTypeSlots; slot++) begin
      if (slot < 32'(leaf.count) && 32'(leaf.entry[slot].pos) < 32'(pos)) place = 2'(slot + 1);
    end
    result = leaf;
    result.count = leaf.count + 1'b1;
    for (int unsigned slot = 0; slot < InlineTypeSlots; slot++) begin
      if (slot == 32'(place)) result.entry[slot] = entry;
      else if (slot > 32'(place)) result.entry[slot] = leaf.entry[slot-1];
    end
    return result;
  endfunction

  function automatic gbl_leaf_inline_t inline_remove(input gbl_leaf_inline_t leaf,
                                                     input logic [MatchBits-1:0] remove);
    gbl_leaf_inline_t       result;
    logic             [1:0] kept;
    logic                   unused_head;
    unused_head      = leaf.zero ^ leaf.is_inline;
    result           = '0;
    result.is_inline = 1'b1;
    kept             = '0;
    for (int unsigned slot = 0; slot < InlineTypeSlots; slot++) begin
      if (slot < 32'(leaf.count) && !remove[leaf.entry[slot].pos]) begin
        result.entry[kept] = leaf.entry[slot];
        kept               = kept + 1'b1;
      end
    end
    result.count = kept;
    return result;
  endfunction

  function automatic gbl_leaf_inline_t inline_modify(
      input gbl_leaf_inline_t leaf, input logic [MatchPosWidth-1:0] pos, input gbl_fwd_t fwd);
    gbl_leaf_inline_t result;
    result = leaf;
    for (int unsigned slot = 0; slot < InlineTypeSlots; slot++) begin
      if (slot < 32'(leaf.count) && 32'(leaf.entry[slot].pos) == 32'(pos)) begin
        result.entry[slot].fwd = fwd;
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Plan inputs
  // ---------------------------------------------------------------------------

  assign path_table = $bits(path_table)'(walk_path_i);
  assign chunk_table = $bits(chunk_table)'(walk_chunk_i);

  assign op_add = walk_op_i == OpRouteAdd;
  assign op_delete = walk_op_i == OpRouteDelete;
  assign op_modify = walk_op_i == OpRouteModify;
  assign op_prune = walk_op_i == OpRoutePrune;

  assign path_t = path_table[walk_target_i];
  assign path_x = path_table[walk_end_i];
  assign path_d = path_table[walk_depth_i];
  assign path_parent = path_table[(walk_depth_i!='0)?walk_depth_i-1'b1 : '0];
  assign entries_t = path_t.entries;
  assign entries_x = path_x.entries;
  assign added_t = entries_t | pos_bit;
  assign found_t = walk_depth_i == walk_target_i;
  assign unused_path = ^{path_t, path_x, path_d, path_parent, path_k};

  always_comb begin
    pos_bit = '0;
    pos_bit[walk_pos_i] = 1'b1;
    for (int unsigned idx = 0; idx < MatchBits; idx++) begin
      below_pos[idx] = idx < 32'(walk_pos_i);
    end
  end

  // An inline prefix part with room takes an add in place. A leaf whose
  // prefixes would include a full-length one and no longer fit inline must
  // become a full node, because an array leaf has no child bitmap. A new node
  // at the end of the path is a leaf unless it joins an array of full nodes.
  assign inline_add = InlineWrite && path_t.inline_part && 32'(path_t.entry_count) < InlineSlots;
  assign grows_full = added_t[MatchBits-1:InternalBits] != '0;
  assign new_leaf_d = gbl_route_nat_leaf(
      walk_depth_i + 1'b1, walk_target_i, walk_full_i, InlineWrite
  ) && (path_d.word.child_bitmap == '0 || path_d.word.child_leaf);
  assign inline_added = inline_insert(walk_inline_i, walk_pos_i, walk_fwd_i);
  assign inline_kept = inline_remove(walk_inline_i, remove_entries);
  assign inline_modified = inline_modify(walk_inline_i, walk_pos_i, walk_fwd_i);

  always_comb begin
    if (op_prune) begin
      remove_entries = walk_cover_entries_i & entries_x;
      remove_children = (walk_end_i == walk_last_i) ? '0
          : walk_cover_children_i & path_x.word.child_bitmap;
    end else begin
      remove_entries  = pos_bit & entries_x;
      remove_children = '0;
    end
    kept_entries  = entries_x & ~remove_entries;
    kept_children = path_x.word.child_bitmap & ~remove_children;
  end

  // The node at the walk's end is empty once it keeps no prefix and no child.
  // On the last level its child bitmap holds full-length prefixes, which are
  // among its entries. An ancestor is bare when it holds no prefix and only
  // the child on the path, and the keeper is the nearest ancestor that is not
  // bare, or the root entry.
  assign end_empty = kept_entries == '0 && (walk_end_i == walk_last_i || kept_children == '0);
  assign remove_node = walk_status_i == StOk && (op_delete || op_prune)
      && walk_depth_i == walk_end_i && (remove_entries != '0 || remove_children != '0)
      && end_empty && walk_end_i != '0;

  // A prune of a whole node whose parent keeps other prefixes or children.
  // The walk read the node, so a refused copy can empty it in place instead.
  assign whole_node = walk_status_i == StOk && op_prune && walk_end_i != walk_target_i
      && walk_depth_i == walk_end_i && remove_children != '0 && !end_empty && walk_below_i;

  always_comb begin
    for (int unsigned level = 0; level < Levels; level++) begin
      bare[level] = path_table[level].entry_count == '0
          && path_table[level].child_count == ChildCountWidth'(1);
    end
    keeper = '0;
    for (int unsigned level = 1; level < Levels; level++) begin
      if (LevelWidth'(level) < keeper_limit && !bare[level]) keeper = LevelWidth'(level);
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      removed_arrays[level] = LevelWidth'(level) >= keeper && LevelWidth'(level) < walk_end_i;
    end
  end

  // The keeper's old array, the one-node arrays of removed ancestors, and
  // the node's own array when a prune detached its children
  assign remove_free = removed_arrays | ((remove_children != '0) ? Levels'(1) << walk_end_i : '0);

  // A survey that finds every other child of a keeper without a prefix empty
  // removes that keeper too, so the plan is made again from the held walk
  // with the keeper searched above it, and that keeper's array is surveyed in
  // turn. The root entry is never removed.
  assign survey_kept = cj_new_bits_q & ~survey_empty_i;
  assign keeper_bare = survey_kept == '0 && path_table[commit_level_q].entry_count == '0
      && commit_level_q != '0;
  assign lift = survey_i && keeper_bare;
  assign replan = load_i || lift;
  assign keeper_limit = lift ? commit_level_q : (lifted_q ? limit_q : walk_end_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lifted_q <= 1'b0;
      limit_q  <= '0;
    end else if (load_i) begin
      lifted_q <= 1'b0;
      limit_q  <= walk_end_i;
    end else if (lift) begin
      lifted_q <= 1'b1;
      limit_q  <= commit_level_q;
    end
  end

  assign path_k = path_table[keeper];
  assign keeper_kept = path_k.word.child_bitmap & ~(ChildBits'(1) << chunk_table[keeper]);

  // Word of a node emptied in place: an empty prefix part and no children
  always_comb begin
    empty_word = '0;
    if (InlineWrite) begin
      {empty_word.internal_bitmap, empty_word.result_base} = gbl_route_empty_part();
    end
  end

  // ---------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q        <= StOk;
      modify_q        <= 1'b0;
      prune_q         <= 1'b0;
      reserve_q       <= 1'b0;
      remove_q        <= 1'b0;
      whole_q         <= 1'b0;
      whole_result_q  <= 1'b0;
      fwd_q           <= '0;
      target_q        <= '0;
      last_q          <= '0;
      full_q          <= 1'b0;
      pos_q           <= '0;
      chunk_q         <= '0;
      walk_leaf_q     <= '0;
      rj_valid_q      <= 1'b0;
      rj_old_bits_q   <= '0;
      rj_new_bits_q   <= '0;
      rj_new_valid_q  <= 1'b0;
      rj_old_base_q   <= '0;
      rj_old_count_q  <= '0;
      rj_level_q      <= '0;
      rj_old_inline_q <= 1'b0;
      gather_q        <= 1'b0;
      cj_valid_q      <= 1'b0;
      cj_level_q      <= '0;
      cj_old_bits_q   <= '0;
      cj_new_bits_q   <= '0;
      cj_old_base_q   <= '0;
      cj_old_leaf_q   <= 1'b0;
      cj_new_leaf_q   <= 1'b0;
      cj_new_valid_q  <= 1'b0;
      cj_new_pos_q    <= '0;
      e_child_q       <= '0;
      e_internal_q    <= '0;
      e_rb_new_q      <= 1'b0;
      e_prefix_q      <= '0;
      e_chain_q       <= 1'b0;
      e_inline_q      <= 1'b0;
      new_inline_q    <= 1'b0;
      chain_mask_q    <= '0;
      commit_level_q  <= '0;
      commit_rj_q     <= 1'b0;
      commit_cj_q     <= 1'b0;
      commit_inline_q <= 1'b0;
      inline_word_q   <= '0;
      free_child_q    <= '0;
      free_result_q   <= 1'b0;
      surveyed_q      <= 1'b0;
      leak_bits_q     <= '0;
      mod_base_q      <= '0;
      mod_below_q     <= '0;
    end else if (replan) begin
      status_q        <= walk_status_i;
      modify_q        <= op_modify;
      prune_q         <= op_prune;
      reserve_q       <= op_delete || op_prune;
      remove_q        <= 1'b0;
      whole_q         <= 1'b0;
      whole_result_q  <= path_t.entry_count != '0 && !path_t.inline_part;
      fwd_q           <= walk_fwd_i;
      target_q        <= walk_target_i;
      last_q          <= walk_last_i;
      full_q          <= walk_full_i;
      pos_q           <= walk_pos_i;
      chunk_q         <= walk_chunk_i;
      walk_leaf_q     <= walk_inline_i;

      rj_valid_q      <= 1'b0;
      rj_old_bits_q   <= '0;
      rj_new_bits_q   <= '0;
      rj_new_valid_q  <= 1'b0;
      rj_old_base_q   <= '0;
      rj_old_count_q  <= '0;
      rj_level_q      <= walk_target_i;
      rj_old_inline_q <= 1'b0;
      gather_q        <= 1'b0;
      cj_valid_q      <= 1'b0;
      cj_level_q      <= '0;
      cj_old_bits_q   <= '0;
      cj_new_bits_q   <= '0;
      cj_old_base_q   <= '0;
      cj_old_leaf_q   <= 1'b0;
      cj_new_leaf_q   <= 1'b0;
      cj_new_valid_q  <= 1'b0;
      cj_new_pos_q    <= '0;
      e_child_q       <= '0;
      e_internal_q    <= '0;
      e_rb_new_q      <= 1'b0;
      e_prefix_q      <= '0;
      e_chain_q       <= 1'b0;
      e_inline_q      <= 1'b0;
      new_inline_q    <= 1'b0;
      chain_mask_q    <= '0;
      commit_level_q  <= walk_target_i;
      commit_rj_q     <= 1'b0;
      commit_cj_q     <= 1'b0;
      commit_inline_q <= 1'b0;
      inline_word_q   <= '0;
      free_child_q    <= '0;
      free_result_q   <= 1'b0;
      surveyed_q      <= 1'b0;
      leak_bits_q     <= '0;
      mod_base_q      <= path_t.word.result_base;
      mod_below_q     <= entries_t & below_pos;

      if (walk_status_i == StOk && op_add) begin
        rj_valid_q     <= 1'b1;
        rj_new_valid_q <= 1'b1;
        if (found_t) begin
          rj_old_bits_q   <= entries_t;
          rj_new_bits_q   <= added_t;
          rj_old_base_q   <= WordPtrWidth'(path_t.word.result_base >> 1);
          rj_old_count_q  <= path_t.entry_count;
          rj_old_inline_q <= path_t.inline_part;
          free_result_q   <= path_t.entry_count != '0 && !path_t.inline_part;
        end else begin
          rj_new_bits_q <= pos_bit;
        end
        if (found_t && (entries_t & pos_bit) != '0) begin
          status_q <= StExists;
        end else if (found_t && inline_add) begin
          rj_valid_q      <= 1'b0;
          free_result_q   <= 1'b0;
          commit_level_q  <= walk_target_i;
          commit_inline_q <= 1'b1;
          inline_word_q   <= inline_added;
        end else if (found_t && !(path_t.leaf && grows_full)) begin
          commit_level_q <= walk_target_i;
          commit_rj_q    <= 1'b1;
        end else if (found_t) begin
          // The leaf on the last level becomes a full node in a copy of its
          // parent's array, with its full-length prefixes in the child bitmap
          cj_valid_q     <= 1'b1;
          cj_level_q     <= walk_target_i - 1'b1;
          cj_old_bits_q  <= path_parent.word.child_bitmap;
          cj_new_bits_q  <= path_parent.word.child_bitmap;
          cj_old_base_q  <= path_parent.word.child_base;
          cj_old_leaf_q  <= path_parent.word.child_leaf;
          cj_new_valid_q <= 1'b1;
          cj_new_pos_q   <= chunk_table[walk_target_i-1'b1];
          e_child_q      <= added_t[MatchBits-1:InternalBits];
          e_internal_q   <= added_t[InternalBits-1:0];
          e_rb_new_q     <= 1'b1;
          commit_level_q <= walk_target_i - 1'b1;
          commit_cj_q    <= 1'b1;
          free_child_q   <= Levels'(1) << (walk_target_i - 1'b1);
        end else if (!path_d.leaf) begin
          // New child of a node, and a chain of single nodes below it
          cj_valid_q <= 1'b1;
          cj_level_q <= walk_depth_i;
          cj_old_bits_q <= path_d.word.child_bitmap;
          cj_new_bits_q <= path_d.word.child_bitmap | (ChildBits'(1) << chunk_table[walk_depth_i]);
          cj_old_base_q <= path_d.word.child_base;
          cj_old_leaf_q <= path_d.word.child_leaf;
          cj_new_leaf_q <= new_leaf_d;
          cj_new_valid_q <= 1'b1;
          cj_new_pos_q <= chunk_table[walk_depth_i];
          rj_valid_q <= !InlineWrite;
          new_inline_q <= InlineWrite;
          if (walk_depth_i + 1'b1 == walk_target_i) begin
            e_child_q <= (walk_full_i && !InlineWrite)
                ? ChildBits'(1) << chunk_table[walk_target_i] : '0;
            e_internal_q <= (walk_full_i || InlineWrite) ? '0 : pos_bit[InternalBits-1:0];
            e_rb_new_q <= !InlineWrite;
            e_inline_q <= InlineWrite;
          end else begin
            e_child_q  <= ChildBits'(1) << chunk_table[walk_depth_i+1'b1];
            e_prefix_q <= InlineWrite ? gbl_route_empty_part() : '0;
            e_chain_q  <= 1'b1;
          end
          for (int unsigned level = 0; level < Levels; level++) begin
            chain_mask_q[level] <= LevelWidth'(level) > walk_depth_i + 1'b1
                && LevelWidth'(level) <= walk_target_i;
          end
          commit_level_q <= walk_depth_i;
          commit_cj_q    <= 1'b1;
          free_child_q   <= (path_d.child_count != '0) ? (Levels'(1) << walk_depth_i) : '0;
        end else begin
          // A leaf gains a child: its parent's array is copied as full nodes,
          // and the leaf keeps its prefix part as it is
          cj_valid_q     <= 1'b1;
          cj_level_q     <= walk_depth_i - 1'b1;
          cj_old_bits_q  <= path_parent.word.child_bitmap;
          cj_new_bits_q  <= path_parent.word.child_bitmap;
          cj_old_base_q  <= path_parent.word.child_base;
          cj_old_leaf_q  <= path_parent.word.child_leaf;
          cj_new_valid_q <= 1'b1;
          cj_new_pos_q   <= chunk_table[walk_depth_i-1'b1];
          e_child_q      <= ChildBits'(1) << chunk_table[walk_depth_i];
          e_prefix_q     <= {path_d.word.internal_bitmap, path_d.word.result_base};
          e_chain_q      <= 1'b1;
          rj_valid_q     <= !InlineWrite;
          new_inline_q   <= InlineWrite;
          for (int unsigned level = 0; level < Levels; level++) begin
            chain_mask_q[level] <= LevelWidth'(level) > walk_depth_i
                && LevelWidth'(level) <= walk_target_i;
          end
          commit_level_q <= walk_depth_i - 1'b1;
          commit_cj_q    <= 1'b1;
          free_child_q   <= Levels'(1) << (walk_depth_i - 1'b1);
        end
      end

      // A delete or prune rewrites the node's prefix part in place, and a
      // prune drops children through a copy of the node's array. One that
      // empties the node removes it instead, below.
      if (walk_status_i == StOk && (op_delete || op_prune)) begin
        leak_bits_q    <= remove_children;
        commit_level_q <= walk_end_i;
        rj_level_q     <= walk_end_i;
        if (walk_depth_i != walk_end_i || (remove_entries == '0 && remove_children == '0)) begin
          status_q <= StNotFound;
        end else if (remove_entries != '0 && path_x.inline_part) begin
          commit_inline_q <= 1'b1;
          inline_word_q   <= inline_kept;
        end else if (remove_entries != '0) begin
          // An array part left with few enough prefixes becomes inline
          rj_valid_q     <= 1'b1;
          rj_old_bits_q  <= entries_x;
          rj_new_bits_q  <= kept_entries;
          rj_old_base_q  <= WordPtrWidth'(path_x.word.result_base >> 1);
          rj_old_count_q <= path_x.entry_count;
          gather_q       <= InlineWrite;
          commit_rj_q    <= 1'b1;
          free_result_q  <= 1'b1;
        end
        if (remove_children != '0) begin
          cj_valid_q    <= 1'b1;
          cj_level_q    <= walk_end_i;
          cj_old_bits_q <= path_x.word.child_bitmap;
          cj_new_bits_q <= kept_children;
          cj_old_base_q <= path_x.word.child_base;
          cj_old_leaf_q <= path_x.word.child_leaf;
          cj_new_leaf_q <= path_x.word.child_leaf;
          commit_cj_q   <= 1'b1;
          free_child_q  <= Levels'(1) << walk_end_i;
        end
        if (remove_node) begin
          // The emptied node and its bare ancestors leave the keeper's array,
          // which is copied without them. The keeper's word commits, and the
          // node's own result array and detached children go as planned above.
          remove_q        <= 1'b1;
          rj_valid_q      <= 1'b0;
          gather_q        <= 1'b0;
          commit_rj_q     <= 1'b0;
          commit_inline_q <= 1'b0;
          cj_valid_q      <= 1'b1;
          cj_level_q      <= keeper;
          cj_old_bits_q   <= path_k.word.child_bitmap;
          cj_new_bits_q   <= keeper_kept;
          cj_old_base_q   <= path_k.word.child_base;
          cj_old_leaf_q   <= path_k.word.child_leaf;
          cj_new_leaf_q   <= path_k.word.child_leaf;
          commit_level_q  <= keeper;
          commit_cj_q     <= 1'b1;
          free_child_q    <= remove_free;
        end
        if (whole_node) begin
          remove_q   <= 1'b1;
          whole_q    <= 1'b1;
          rj_level_q <= walk_target_i;
        end
      end

      if (walk_status_i == StOk && op_modify && !(found_t && (entries_t & pos_bit) != '0)) begin
        status_q <= StNotFound;
      end else if (walk_status_i == StOk && op_modify && path_t.inline_part) begin
        // An inline prefix is changed by rewriting its prefix part
        modify_q        <= 1'b0;
        commit_inline_q <= 1'b1;
        inline_word_q   <= inline_modified;
      end
    end else if (survey_i) begin
      // The keeper stays: its empty children leave with the removed one, and
      // an array of full nodes of which none that stays has a child is
      // copied as leaves
      surveyed_q    <= 1'b1;
      cj_new_bits_q <= survey_kept;
      cj_new_leaf_q <= cj_old_leaf_q || !survey_child_i;
    end else if (fallback_i) begin
      // No node block for the copy: the node stays in its parent's array,
      // emptied in place, and only the arrays it unlinks itself are freed
      remove_q       <= 1'b0;
      whole_q        <= 1'b0;
      cj_valid_q     <= 1'b0;
      commit_cj_q    <= 1'b0;
      commit_level_q <= rj_level_q;
      for (int unsigned level = 0; level < Levels; level++) begin
        if (LevelWidth'(level) < rj_level_q) free_child_q[level] <= 1'b0;
      end
      // A whole-node prune's node gives up its own result array now and its
      // children to the reclaim walk, and stays in its parent's array
      if (whole_q) free_result_q <= whole_result_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Detached children
  // ---------------------------------------------------------------------------

  logic [  LevelWidth-1:0] detach_level_q;
  logic [NodePtrWidth-1:0] detach_base_q;
  logic                    detach_leaf_q;
  logic [   ChildBits-1:0] detach_old_bits_q;
  logic [   ChildBits-1:0] detach_bits_q;

  // Children a prune detaches at the node where its prefix ends, whatever the
  // commit. The reclaim walk frees them and the node's old child array. A
  // whole-node prune that falls back detaches the children of the node it
  // empties instead, and its parent's array stays in place.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detach_level_q    <= '0;
      detach_base_q     <= '0;
      detach_leaf_q     <= 1'b0;
      detach_old_bits_q <= '0;
      detach_bits_q     <= '0;
      whole_base_q      <= '0;
      whole_leaf_q      <= 1'b0;
      whole_bits_q      <= '0;
    end else if (load_i) begin
      detach_level_q <= walk_end_i;
      detach_base_q <= path_x.word.child_base;
      detach_leaf_q <= path_x.word.child_leaf;
      detach_old_bits_q <= path_x.word.child_bitmap;
      detach_bits_q     <= (walk_status_i == StOk && op_prune && walk_depth_i == walk_end_i)
          ? remove_children : '0;
      whole_base_q <= path_t.word.child_base;
      whole_leaf_q <= path_t.word.child_leaf;
      whole_bits_q <= (path_t.child_count != '0) ? path_t.word.child_bitmap : '0;
    end else if (fallback_i && whole_q) begin
      detach_level_q    <= rj_level_q;
      detach_base_q     <= whole_base_q;
      detach_leaf_q     <= whole_leaf_q;
      detach_old_bits_q <= whole_bits_q;
      detach_bits_q     <= whole_bits_q;
    end
  end

  // Commit word and location, not reset
  always_ff @(posedge clk_i) begin
    if (count_i) begin
      commit_word_q <= path_table[commit_level_q].word;
      commit_leaf_q <= path_table[commit_level_q].leaf;
      commit_row_q  <= path_table[commit_level_q].row;
      commit_half_q <= path_table[commit_level_q].half;
      empty_leaf_q  <= path_table[rj_level_q].leaf;
      empty_row_q   <= path_table[rj_level_q].row;
      empty_half_q  <= path_table[rj_level_q].half;
    end else if (fallback_i) begin
      commit_word_q <= empty_word;
      commit_leaf_q <= empty_leaf_q;
      commit_row_q  <= empty_row_q;
      commit_half_q <= empty_half_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Counts, sizes and blocks to free
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rj_new_count_q <= '0;
      cj_new_count_q <= '0;
      for (int unsigned slot = 0; slot < FreeCount; slot++) begin
        free_units_q[slot] <= '0;
      end
    end else if (count_i) begin
      rj_new_count_q <= gbl_route_count127(rj_new_bits_q);
      cj_new_count_q <= gbl_route_count64(cj_new_bits_q);
      for (int unsigned level = 0; level < Levels; level++) begin
        free_units_q[level] <=
            gbl_route_child_units(path_table[level].child_count, path_table[level].word.child_leaf);
      end
      free_units_q[FreeResult] <= gbl_route_result_units(path_table[rj_level_q].entry_count);
    end
  end

  // Bases to free and the modified entry, not reset
  always_ff @(posedge clk_i) begin
    if (count_i) begin
      mod_entry_q <= mod_base_q + ResultPtrWidth'(gbl_route_count127(mod_below_q));
      for (int unsigned level = 0; level < Levels; level++) begin
        free_base_q[level] <= PoolAddrWidth'(path_table[level].word.child_base);
      end
      free_base_q[FreeResult] <= PoolAddrWidth'(path_table[rj_level_q].word.result_base >> 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rj_units_q <= '0;
      cj_units_q <= '0;
    end else if (order_i) begin
      rj_units_q <= gbl_route_result_units(rj_new_count_q);
      cj_units_q <= gbl_route_child_units(cj_new_count_q, cj_new_leaf_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Plan out
  // ---------------------------------------------------------------------------

  assign plan_o.status = status_q;
  assign plan_o.modify = modify_q;
  assign plan_o.prune = prune_q;
  assign plan_o.reserve = reserve_q;
  assign plan_o.remove = remove_q;
  assign plan_o.survey = remove_q && cj_valid_q && cj_new_bits_q != '0 && !surveyed_q;
  assign plan_o.fwd = fwd_q;
  assign plan_o.target = target_q;
  assign plan_o.last = last_q;
  assign plan_o.full = full_q;
  assign plan_o.pos = pos_q;
  assign plan_o.chunk = chunk_q;
  assign plan_o.rj_valid = rj_valid_q;
  assign plan_o.rj_old_bits = rj_old_bits_q;
  assign plan_o.rj_new_bits = rj_new_bits_q;
  assign plan_o.rj_new_valid = rj_new_valid_q;
  assign plan_o.rj_old_base = rj_old_base_q;
  assign plan_o.rj_old_count = rj_old_count_q;
  assign plan_o.rj_new_count = rj_new_count_q;
  assign plan_o.rj_units = rj_units_q;
  assign plan_o.rj_old_inline = rj_old_inline_q;
  assign plan_o.rj_old_leaf = walk_leaf_q;
  assign plan_o.rj_gather = gather_q && 32'(rj_new_count_q) <= InlineSlots;
  assign plan_o.cj_valid = cj_valid_q;
  assign plan_o.cj_level = cj_level_q;
  assign plan_o.cj_old_bits = cj_old_bits_q;
  assign plan_o.cj_new_bits = cj_new_bits_q;
  assign plan_o.cj_old_base = cj_old_base_q;
  assign plan_o.cj_old_leaf = cj_old_leaf_q;
  assign plan_o.cj_new_leaf = cj_new_leaf_q;
  assign plan_o.cj_new_valid = cj_new_valid_q;
  assign plan_o.cj_new_pos = cj_new_pos_q;
  assign plan_o.cj_new_count = cj_new_count_q;
  assign plan_o.cj_units = cj_units_q;
  assign plan_o.e_child = e_child_q;
  assign plan_o.e_internal = e_internal_q;
  assign plan_o.e_rb_new = e_rb_new_q;
  assign plan_o.e_prefix = e_prefix_q;
  assign plan_o.e_chain = e_chain_q;
  assign plan_o.e_inline = e_inline_q;
  assign plan_o.inline_write = InlineWrite;
  assign plan_o.new_inline = new_inline_q;
  assign plan_o.chain_mask = chain_mask_q;
  assign plan_o.commit_level = commit_level_q;
  assign plan_o.commit_word = commit_word_q;
  assign plan_o.commit_leaf = commit_leaf_q;
  assign plan_o.commit_row = commit_row_q;
  assign plan_o.commit_half = commit_half_q;
  assign plan_o.commit_rj = commit_rj_q;
  assign plan_o.commit_cj = commit_cj_q;
  assign plan_o.commit_inline = commit_inline_q;
  assign plan_o.inline_word = inline_word_q;
  assign plan_o.leak_bits = leak_bits_q;
  assign plan_o.mod_entry = mod_entry_q;
  assign plan_o.free_mask = {free_result_q, free_child_q};
  assign plan_o.detach_level = detach_level_q;
  assign plan_o.detach_base = detach_base_q;
  assign plan_o.detach_leaf = detach_leaf_q;
  assign plan_o.detach_old_bits = detach_old_bits_q;
  assign plan_o.detach_bits = detach_bits_q;
  for (genvar slot = 0; slot < FreeCount; slot++) begin : g_free
    assign plan_o.free_base[slot]  = free_base_q[slot];
    assign plan_o.free_units[slot] = free_units_q[slot];
  end

endmodule
