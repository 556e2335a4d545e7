// Route engine front end: command checks and the walk to the changed node
//
// We take a route command, check its ranges and walk its trie from the root
// towards the prefix's node, one word per level, keeping every word on the
// path. The walk stops at the prefix's level or where the path ends. It runs
// while the back end still copies and commits the previous command, and is
// repeated if that commit rewrote a row on the path. A prune of a whole node
// ends at its parent, and we read the node below as well for the back end's
// fallback, with its parity left to the reclaim walk.
module gbl_route_walk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               cmd_valid_i,
    output logic                                               cmd_ready_o,
    input  gbl_eng_cmd_t                                       cmd_i,
    output logic             [       Levels-1:0]               walk_req_o,
    output logic             [ MntAddrWidth-1:0]               walk_row_o,
    input  logic             [       Levels-1:0]               walk_gnt_i,
    input  logic             [       Levels-1:0]               walk_rvalid_i,
    input  logic             [       Levels-1:0][RowWidth-1:0] walk_rdata_i,
    input  logic                                               commit_valid_i,
    input  logic             [   LevelWidth-1:0]               commit_level_i,
    input  logic             [ MntAddrWidth-1:0]               commit_row_i,
    output logic                                               ready_o,
    input  logic                                               take_i,
    output logic             [              7:0]               op_o,
    output gbl_status_e                                        status_o,
    output gbl_fwd_t                                           fwd_o,
    output logic             [   LevelWidth-1:0]               target_o,
    output logic             [   LevelWidth-1:0]               walk_end_o,
    output logic             [   LevelWidth-1:0]               depth_o,
    output logic                                               below_o,
    output logic             [   LevelWidth-1:0]               last_o,
    output logic             [    MatchBits-1:0]               cover_entries_o,
    output logic             [    ChildBits-1:0]               cover_children_o,
    output logic                                               full_o,
    output logic             [MatchPosWidth-1:0]               pos_o,
    output logic             [       Levels-1:0][  Stride-1:0] chunk_o,
    output gbl_route_path_t  [       Levels-1:0]               path_o,
    output gbl_leaf_inline_t                                   inline_o,
    output gbl_perr_t                                          perr_o
);

  localparam int unsigned V4KeyShift = TrieKeyWidth - V4Levels * Stride;
  localparam int unsigned V6KeyShift = TrieKeyWidth - V6Levels * Stride;
  localparam int unsigned RootRowBits = (NodeRows[0] > 1) ? $clog2(NodeRows[0]) : 1;
  localparam int unsigned KeyLenWidth = $clog2(TrieKeyWidth + 1);
  // Per-level signals read by level number are padded to a power of two
  localparam int unsigned LevelTable = 1 << LevelIdxBits;

  typedef enum logic [2:0] {
    WalkIdle   = 3'd0,
    WalkDecode = 3'd1,
    WalkIssue  = 3'd2,
    WalkWait   = 3'd3,
    WalkCheck  = 3'd4,
    WalkStep   = 3'd5,
    WalkReady  = 3'd6
  } walk_e;

  typedef logic [Stride-1:0] chunk_t;
  typedef logic [RowWidth-1:0] row_data_t;
  typedef logic [MntAddrWidth-1:0] row_addr_t;

  walk_e                                  state_q;
  gbl_eng_cmd_t                           cmd_q;
  gbl_status_e                            check_status_q;
  logic             [     LevelWidth-1:0] level_q;
  logic                                   leaf_q;
  logic                                   half_q;
  logic             [   MntAddrWidth-1:0] row_q;
  logic             [       RowWidth-1:0] rdata_q;
  logic                                   stale_q;
  gbl_perr_t                              perr_pending_q;
  logic                                   out_of_reset_q;
  logic             [   LevelIdxBits-1:0] level_idx;
  logic                                   unused_cmd_bits;

  logic             [     LevelWidth-1:0] levels_family;
  logic             [       VrfWidth-1:0] cmd_vrf;
  logic                                   cmd_family;
  logic             [       LenWidth-1:0] cmd_len;
  logic             [      AddrWidth-1:0] cmd_addr;
  gbl_fwd_t                               cmd_fwd;
  logic             [    KeyLenWidth-1:0] key_len;
  logic             [   TrieKeyWidth-1:0] key_raw;
  logic             [   TrieKeyWidth-1:0] key_mask;
  logic             [   TrieKeyWidth-1:0] key;
  logic             [     LevelWidth-1:0] target;
  logic                                   full;
  logic             [     LevelWidth-1:0] inner_len;
  chunk_t           [     LevelTable-1:0] key_chunk;
  logic             [         Stride-1:0] target_chunk;
  logic             [  MatchPosWidth-1:0] pos;
  logic             [     LevelWidth-1:0] walk_end;
  logic             [         Stride-1:0] end_chunk;
  logic             [     LevelWidth-1:0] end_inner_len;
  logic             [      MatchBits-1:0] cover_entries;
  logic             [      ChildBits-1:0] cover_children;
  logic                                   range_bad;
  logic             [    RootRowBits-1:0] root_row;

  gbl_node_t                              check_word;
  logic             [      HalfWidth-1:0] check_half;
  logic                                   check_bad;
  logic                                   check_inline;
  gbl_leaf_inline_t                       check_leaf_inline;
  logic             [     LevelWidth-1:0] check_last;
  logic             [         Stride-1:0] check_chunk;
  logic             [      ChildBits-1:0] below_mask;
  logic             [      MatchBits-1:0] entry_bits;
  logic             [   NodePtrWidth-1:0] step_child_base_q;
  logic                                   step_child_leaf_q;
  logic                                   step_bad_q;
  logic                                   step_record_q;
  logic                                   step_descend_q;
  logic             [ChildCountWidth-1:0] step_index_q;
  logic             [   NodePtrWidth-1:0] next_half;
  logic                                   stop;
  logic                                   past_end;
  chunk_t           [     LevelTable-1:0] chunk_table;
  logic             [     LevelTable-1:0] gnt_table;
  logic             [     LevelTable-1:0] rvalid_table;
  row_data_t        [     LevelTable-1:0] rdata_table;
  row_addr_t        [     LevelTable-1:0] path_row_table;

  // ---------------------------------------------------------------------------
  // Command fields
  // ---------------------------------------------------------------------------

  assign cmd_vrf = cmd_q.hdr.arg[RouteArgVrfLsb+:VrfWidth];
  assign cmd_family = cmd_q.hdr.arg[RouteArgFamilyBit];
  assign cmd_len = cmd_q.hdr.arg[RouteArgLenLsb+:LenWidth];
  assign cmd_addr = {cmd_q.payload[0], cmd_q.payload[1]};
  assign cmd_fwd = gbl_fwd_t'(cmd_q.payload[2][FwdWidth-1:0]);
  assign level_idx = LevelIdxBits'(level_q);
  assign unused_cmd_bits = ^{cmd_addr, cmd_q.payload[2][CmdDataWidth-1:FwdWidth]};
  assign levels_family = cmd_family ? LevelWidth'(V6Levels) : LevelWidth'(V4Levels);

  // Padded tables
  assign chunk_table = $bits(chunk_table)'(chunk_o);
  assign gnt_table = $bits(gnt_table)'(walk_gnt_i);
  assign rvalid_table = $bits(rvalid_table)'(walk_rvalid_i);
  assign rdata_table = $bits(rdata_table)'(walk_rdata_i);
  always_comb begin
    path_row_table = '0;
    for (int unsigned level = 0; level < Levels; level++) begin
      path_row_table[level] = path_o[level].row;
    end
  end

  // Range checks, and a special action with reserved index bits
  always_comb begin
    range_bad = 32'(cmd_vrf) >= VrfCount;
    if (cmd_family) range_bad |= 32'(cmd_len) > V6AddrWidth;
    else range_bad |= 32'(cmd_len) > V4AddrWidth;
    if (cmd_q.hdr.opcode == OpRouteAdd || cmd_q.hdr.opcode == OpRouteModify) begin
      range_bad |= cmd_fwd.type_sel == FwdSpecial
          && cmd_fwd.index[SpecialTrapBit-1:CodeWidth] != '0;
    end
  end

  // Key bits left-aligned as the lookup sees them, cut to the prefix length
  assign key_len = cmd_family ? KeyLenWidth'(cmd_len) + KeyLenWidth'(V6Pad)
                              : KeyLenWidth'(cmd_len) + KeyLenWidth'(V4Pad);
  assign key_raw = cmd_family
      ? (TrieKeyWidth'(cmd_addr[AddrWidth-1-:V6AddrWidth]) << V6KeyShift)
      : (TrieKeyWidth'(cmd_addr[31-:V4AddrWidth]) << V4KeyShift);
  always_comb begin
    for (int unsigned idx = 0; idx < TrieKeyWidth; idx++) begin
      key_mask[TrieKeyWidth-1-idx] = idx < 32'(key_len);
    end
  end
  assign key = key_raw & key_mask;

  // Prefix level and length inside the node
  always_comb begin
    target    = '0;
    inner_len = LevelWidth'(key_len);
    for (int unsigned level = 1; level < Levels; level++) begin
      if (32'(key_len) >= level * Stride) begin
        target    = LevelWidth'(level);
        inner_len = LevelWidth'(32'(key_len) - level * Stride);
      end
    end
    full = 32'(key_len) == 32'(levels_family) * Stride;
    if (full) begin
      target    = levels_family - 1'b1;
      inner_len = LevelWidth'(Stride);
    end
  end

  always_comb begin
    key_chunk = '0;
    for (int unsigned level = 0; level < Levels; level++) begin
      key_chunk[level] = key[TrieKeyWidth-1-level*Stride-:Stride];
    end
  end

  assign target_chunk = key_chunk[LevelIdxBits'(target)];

  always_comb begin
    pos = MatchPosWidth'(InternalBits) + MatchPosWidth'(target_chunk);
    if (!full) begin
      pos = MatchPosWidth'((1 << inner_len) - 1)
          + MatchPosWidth'(target_chunk >> (LevelWidth'(Stride) - inner_len));
    end
  end

  // Prefixes and children under a pruned prefix, at the node where it ends.
  // They are decoded here and held with the walk, which keeps the chunk
  // select off the plan's load.
  assign walk_end = (cmd_q.hdr.opcode == OpRoutePrune && inner_len == '0 && target != '0)
      ? target - 1'b1 : target;
  assign end_chunk = key_chunk[LevelIdxBits'(walk_end)];
  assign end_inner_len = (walk_end == target) ? inner_len : LevelWidth'(Stride);

  always_comb begin
    logic        [Stride-1:0] top_mask;
    int unsigned              position;
    for (int unsigned idx = 0; idx < Stride; idx++) begin
      top_mask[idx] = idx + 32'(end_inner_len) >= Stride;
    end
    cover_entries = '0;
    position      = 0;
    for (int unsigned len = 0; len < Stride; len++) begin
      for (int unsigned value = 0; value < (1 << len); value++) begin
        logic [Stride-1:0] aligned;
        aligned = Stride'(value << (Stride - len));
        cover_entries[position] = len >= 32'(end_inner_len)
            && ((aligned ^ end_chunk) & top_mask) == '0;
        position++;
      end
    end
    for (int unsigned child = 0; child < ChildBits; child++) begin
      cover_children[child] = ((Stride'(child) ^ end_chunk) & top_mask) == '0;
      if (walk_end == levels_family - 1'b1) begin
        cover_entries[InternalBits+child] = cover_children[child];
      end
    end
  end

  assign root_row = (cmd_family ? RootRowBits'(VrfCount) : '0) + RootRowBits'(cmd_vrf);

  // ---------------------------------------------------------------------------
  // Walk step
  // ---------------------------------------------------------------------------

  assign check_half = half_q ? rdata_q[2*HalfWidth-1:HalfWidth] : rdata_q[HalfWidth-1:0];
  assign check_bad = leaf_q ? ^check_half : ^rdata_q;
  assign check_last = levels_family - 1'b1;
  assign check_chunk = chunk_table[level_idx];

  // The prefix part is the low half of a leaf or of a full node. An inline one
  // is told apart by its bit 0, which an array part's result base has clear.
  always_comb begin
    check_word = gbl_node_t'(rdata_q[NodeWidth-1:0]);
    if (leaf_q) begin
      check_word = '0;
      {check_word.internal_bitmap, check_word.result_base} = check_half[LeafWidth-1:0];
    end
  end

  assign check_leaf_inline = gbl_route_leaf_inline(
      {check_word.internal_bitmap, check_word.result_base}
  );
  assign check_inline = InlineLeaves && check_word.result_base[0];

  always_comb begin
    for (int unsigned child = 0; child < ChildBits; child++) begin
      below_mask[child] = child < 32'(check_chunk);
    end
  end

  assign entry_bits = check_inline ? gbl_route_inline_bits(
      check_leaf_inline
  ) : {(level_q == check_last) ? check_word.child_bitmap : ChildBits'(0),
       check_word.internal_bitmap};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_child_base_q <= '0;
      step_child_leaf_q <= 1'b0;
      step_bad_q        <= 1'b0;
      step_record_q     <= 1'b0;
      step_descend_q    <= 1'b0;
      step_index_q      <= '0;
      path_o            <= '0;
      inline_o          <= '0;
    end else if (state_q == WalkCheck) begin
      step_child_base_q <= check_word.child_base;
      step_child_leaf_q <= check_word.child_leaf;
      step_bad_q <= check_bad;
      step_record_q <= &check_word.result_base;
      step_descend_q <= !leaf_q && level_q != check_last && check_word.child_bitmap[check_chunk];
      step_index_q <= gbl_route_count64(check_word.child_bitmap & below_mask);
      path_o[level_idx].word <= check_word;
      path_o[level_idx].entries <= entry_bits;
      path_o[level_idx].inline_part <= check_inline;
      path_o[level_idx].child_count <= (level_q == check_last || leaf_q) ? '0 : gbl_route_count64(
          check_word.child_bitmap
      );
      path_o[level_idx].entry_count <= check_inline ? EntryCountWidth'(check_leaf_inline.count)
          : gbl_route_count127(
          entry_bits
      );
      inline_o <= check_leaf_inline;
    end else if (state_q == WalkIssue && gnt_table[level_idx]) begin
      path_o[level_idx].leaf <= leaf_q;
      path_o[level_idx].row  <= row_q;
      path_o[level_idx].half <= half_q;
    end
  end

  // A whole-node prune reads one level past its end, the node it detaches
  assign stop = step_bad_q || !step_descend_q || level_q == target_o;
  assign past_end = level_q > walk_end_o;
  assign next_half = step_child_base_q + NodePtrWidth'(step_index_q);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= WalkIdle;
      level_q        <= '0;
      leaf_q         <= 1'b0;
      half_q         <= 1'b0;
      row_q          <= '0;
      check_status_q <= StOk;
      status_o       <= StOk;
      depth_o        <= '0;
      below_o        <= 1'b0;
    end else begin
      unique case (state_q)
        WalkIdle: begin
          if (cmd_valid_i && out_of_reset_q) state_q <= WalkDecode;
        end
        WalkDecode: begin
          below_o        <= 1'b0;
          check_status_q <= range_bad ? StRange : StOk;
          status_o       <= range_bad ? StRange : StOk;
          level_q        <= '0;
          leaf_q         <= 1'b0;
          half_q         <= 1'b0;
          row_q          <= MntAddrWidth'(root_row);
          state_q        <= range_bad ? WalkReady : WalkIssue;
        end
        WalkIssue: begin
          if (gnt_table[level_idx]) state_q <= WalkWait;
        end
        WalkWait: begin
          if (rvalid_table[level_idx]) state_q <= WalkCheck;
        end
        WalkCheck: begin
          state_q <= WalkStep;
        end
        WalkStep: begin
          if (step_bad_q && !past_end) status_o <= StParity;
          if (stop) begin
            depth_o <= past_end ? walk_end_o : level_q;
            below_o <= past_end && !step_bad_q && !step_record_q;
            state_q <= WalkReady;
          end else begin
            level_q <= level_q + 1'b1;
            leaf_q <= step_child_leaf_q;
            half_q <= step_child_leaf_q && next_half[0];
            row_q   <= step_child_leaf_q ? MntAddrWidth'(next_half >> 1)
                : MntAddrWidth'(step_child_base_q >> 1) + MntAddrWidth'(step_index_q);
            state_q <= WalkIssue;
          end
        end
        WalkReady: begin
          if (stale_q && check_status_q == StOk) begin
            status_o <= StOk;
            below_o  <= 1'b0;
            level_q  <= '0;
            leaf_q   <= 1'b0;
            half_q   <= 1'b0;
            row_q    <= MntAddrWidth'(root_row);
            state_q  <= WalkIssue;
          end else if (take_i) begin
            state_q <= WalkIdle;
          end
        end
        default: state_q <= WalkIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_q <= cmd_i;
    end
  end

  // A commit on a row of the path makes the walk stale
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (state_q == WalkDecode || (state_q == WalkReady && stale_q)) begin
      stale_q <= 1'b0;
    end else if (commit_valid_i && state_q != WalkIdle && commit_level_i <= level_q
                 && path_row_table[LevelIdxBits'(commit_level_i)] == commit_row_i) begin
      stale_q <= 1'b1;
    end
  end

  // Not ready in reset nor in the clock it ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign cmd_ready_o = out_of_reset_q && state_q == WalkIdle;
  assign ready_o = state_q == WalkReady && !stale_q;
  assign walk_row_o = row_q;

  for (genvar level = 0; level < Levels; level++) begin : g_walk_req
    assign walk_req_o[level] = state_q == WalkIssue && level_q == LevelWidth'(level);
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WalkWait && rvalid_table[level_idx]) begin
      rdata_q <= rdata_table[level_idx];
    end
  end

  // Outputs held while the back end plans
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_o             <= '0;
      fwd_o            <= '0;
      target_o         <= '0;
      full_o           <= 1'b0;
      cover_entries_o  <= '0;
      cover_children_o <= '0;
      pos_o            <= '0;
      chunk_o          <= '0;
      last_o           <= '0;
      walk_end_o       <= '0;
    end else if (state_q == WalkDecode) begin
      op_o <= cmd_q.hdr.opcode;
      fwd_o <= cmd_fwd;
      target_o <= target;
      full_o <= full;
      cover_entries_o <= cover_entries;
      cover_children_o <= cover_children;
      pos_o <= pos;
      chunk_o <= key_chunk[Levels-1:0];
      last_o <= levels_family - 1'b1;
      walk_end_o <= walk_end;
    end
  end

  // Parity report. A pass that a commit makes stale may have read a word that
  // the commit has just unlinked, so the bad word is held and reported only
  // when the walk is taken, and a repeated pass drops it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_pending_q <= '0;
    end else if (state_q == WalkDecode || (state_q == WalkReady && stale_q)) begin
      perr_pending_q <= '0;
    end else if (state_q == WalkStep && step_bad_q && !past_end) begin
      perr_pending_q.valid    <= 1'b1;
      perr_pending_q.table_id <= TblNode0 + TableIdWidth'(level_q);
      perr_pending_q.addr     <= row_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_o <= '0;
    end else begin
      perr_o       <= perr_pending_q;
      perr_o.valid <= perr_pending_q.valid && ready_o && take_i;
    end
  end

endmodule
