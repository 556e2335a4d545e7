// Job formats shared by the route engine's units
package gbl_route_pkg;

  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

  localparam int unsigned MatchBits = ChildBits + InternalBits;
  localparam int unsigned MatchPosWidth = $clog2(MatchBits);
  localparam int unsigned WordPtrWidth = ResultPtrWidth - 1;
  localparam int unsigned EntryCountWidth = $clog2(MatchBits + 1);
  localparam int unsigned ChildCountWidth = $clog2(ChildBits + 1);
  localparam int unsigned LevelWidth = $clog2(Levels + 1);
  localparam int unsigned LevelIdxBits = $clog2(Levels);
  localparam int unsigned UnitCountWidth = UnitsWidth;

  typedef logic [LevelWidth-1:0] gbl_route_level_t;
  typedef logic [LevelIdxBits-1:0] gbl_route_level_idx_t;
  typedef logic [UnitCountWidth-1:0] gbl_route_units_t;

  // One node-bank job: build a child array from an old one, or write one word.
  // Children are taken in child-bit order. An old child whose bit stays set is
  // copied, one whose bit is cleared is dropped unread, and the new word goes
  // in at new_pos, replacing the old child there if it had one. A lone word
  // is an array of one at its own half-row address. new_single says new_bits
  // holds one bit; it comes from a registered count so that the copier need
  // not decode the bitmap as it takes the job. A scan job writes nothing: it
  // reads the old array and passes every old child whose bit is set in
  // new_bits on the copier's scan stream, in child-bit order, and the fields
  // of the new array are ignored.
  typedef struct packed {
    logic                    scan;
    logic [NodePtrWidth-1:0] old_base;
    logic                    old_leaf;
    logic [ChildBits-1:0]    old_bits;
    logic [NodePtrWidth-1:0] new_base;
    logic                    new_leaf;
    logic [ChildBits-1:0]    new_bits;
    logic                    new_single;
    logic                    new_valid;
    logic [Stride-1:0]       new_pos;
    gbl_node_t               new_word;
  } gbl_route_node_job_t;

  // One result-memory job: rebuild an entry array, or rewrite one entry. The
  // old entries of an array built from an inline leaf come from old_leaf, and
  // a gather collects the surviving entries into an inline leaf instead of
  // writing them.
  typedef struct packed {
    logic                       modify;
    logic [WordPtrWidth-1:0]    old_base;
    logic [EntryCountWidth-1:0] old_count;
    logic [MatchBits-1:0]       old_bits;
    logic [WordPtrWidth-1:0]    new_base;
    logic [MatchBits-1:0]       new_bits;
    logic                       new_valid;
    logic [MatchPosWidth-1:0]   new_pos;
    gbl_fwd_t                   fwd;
    logic [ResultPtrWidth-1:0]  entry;
    logic                       old_inline;
    gbl_leaf_inline_t           old_leaf;
    logic                       gather;
  } gbl_route_result_job_t;

  // Path word at one level of a walk: the word as stored (a leaf in the low
  // part), and its prefixes as entry bits whatever the form of its prefix part
  typedef struct packed {
    gbl_node_t                  word;
    logic [MatchBits-1:0]       entries;
    logic                       leaf;
    logic                       inline_part;
    logic [MntAddrWidth-1:0]    row;
    logic                       half;
    logic [ChildCountWidth-1:0] child_count;
    logic [EntryCountWidth-1:0] entry_count;
  } gbl_route_path_t;

  // Blocks a command can free: the child array of each level, then its result array
  localparam int unsigned FreeCount = Levels + 1;
  localparam int unsigned FreeResult = Levels;

  // A planned change, as the back end builds and commits it
  typedef struct packed {
    gbl_status_e                             status;
    logic                                    modify;
    logic                                    prune;
    logic                                    reserve;
    logic                                    remove;
    logic                                    survey;
    gbl_fwd_t                                fwd;
    logic [LevelWidth-1:0]                   target;
    logic [LevelWidth-1:0]                   last;
    logic                                    full;
    logic [MatchPosWidth-1:0]                pos;
    logic [Levels-1:0][Stride-1:0]           chunk;
    logic                                    rj_valid;
    logic [MatchBits-1:0]                    rj_old_bits;
    logic [MatchBits-1:0]                    rj_new_bits;
    logic                                    rj_new_valid;
    logic [WordPtrWidth-1:0]                 rj_old_base;
    logic [EntryCountWidth-1:0]              rj_old_count;
    logic [EntryCountWidth-1:0]              rj_new_count;
    gbl_route_units_t                        rj_units;
    logic                                    cj_valid;
    logic [LevelWidth-1:0]                   cj_level;
    logic [ChildBits-1:0]                    cj_old_bits;
    logic [ChildBits-1:0]                    cj_new_bits;
    logic [NodePtrWidth-1:0]                 cj_old_base;
    logic                                    cj_old_leaf;
    logic                                    cj_new_leaf;
    logic                                    cj_new_valid;
    logic [Stride-1:0]                       cj_new_pos;
    logic [ChildCountWidth-1:0]              cj_new_count;
    gbl_route_units_t                        cj_units;
    logic [ChildBits-1:0]                    e_child;
    logic [InternalBits-1:0]                 e_internal;
    logic                                    e_rb_new;
    logic [LeafWidth-1:0]                    e_prefix;
    logic                                    e_chain;
    logic [Levels-1:0]                       chain_mask;
    logic [LevelWidth-1:0]                   commit_level;
    gbl_node_t                               commit_word;
    logic                                    commit_leaf;
    logic [MntAddrWidth-1:0]                 commit_row;
    logic                                    commit_half;
    logic                                    commit_rj;
    logic                                    commit_cj;
    logic                                    inline_write;
    logic                                    new_inline;
    logic                                    e_inline;
    logic                                    commit_inline;
    gbl_leaf_inline_t                        inline_word;
    logic                                    rj_old_inline;
    logic                                    rj_gather;
    gbl_leaf_inline_t                        rj_old_leaf;
    logic [ChildBits-1:0]                    leak_bits;
    logic [ResultPtrWidth-1:0]               mod_entry;
    logic [FreeCount-1:0]                    free_mask;
    logic [FreeCount-1:0][PoolAddrWidth-1:0] free_base;
    gbl_route_units_t [FreeCount-1:0]         free_units;
    // Children a prune detaches, for the reclaim walk
    logic [LevelWidth-1:0]                   detach_level;
    logic [NodePtrWidth-1:0]                 detach_base;
    logic                                    detach_leaf;
    logic [ChildBits-1:0]                    detach_old_bits;
    logic [ChildBits-1:0]                    detach_bits;
  } gbl_route_plan_t;

  // Units of a block: result words of an entry array, half rows of a child array
  function automatic gbl_route_units_t gbl_route_result_units(
      input logic [EntryCountWidth-1:0] count);
    return (UnitCountWidth'(count) + 1'b1) >> 1;
  endfunction

  function automatic gbl_route_units_t gbl_route_child_units(
      input logic [ChildCountWidth-1:0] count, input logic leaf);
    return leaf ? UnitCountWidth'(count) : UnitCountWidth'(count) << 1;
  endfunction


  // A new node is a leaf when it holds the target prefix and nothing below it.
  // A full-length prefix needs a full node unless it can sit in an inline leaf.
  function automatic logic gbl_route_nat_leaf(
      input logic [LevelWidth-1:0] level, input logic [LevelWidth-1:0] target, input logic full,
      input logic inline_write);
    return level == target && (!full || inline_write);
  endfunction

  // Positions of an inline leaf's prefixes, as entry bits of a node
  function automatic logic [MatchBits-1:0] gbl_route_inline_bits(input gbl_leaf_inline_t leaf);
    logic [MatchBits-1:0] bits;
    logic                 unused_head;
    unused_head = leaf.zero ^ leaf.is_inline;
    bits = '0;
    for (int unsigned slot = 0; slot < InlineTypeSlots; slot++) begin
      if (slot < 32'(leaf.count)) bits[leaf.entry[slot].pos] = 1'b1;
    end
    return bits;
  endfunction

  // Inline leaf of a leaf's bits. The formal build's leaf is narrower than
  // the type, which it never uses.
  function automatic gbl_leaf_inline_t gbl_route_leaf_inline(input logic [LeafWidth-1:0] leaf);
    logic unused_spare;
    unused_spare = ^leaf;
    return gbl_leaf_inline_t'(LeafInlineWidth'(leaf));
  endfunction

  // Prefix part in inline form, as the low bits of a node or a leaf
  function automatic logic [LeafWidth-1:0] gbl_route_inline_part(input gbl_leaf_inline_t leaf);
    logic unused_leaf;
    unused_leaf = ^leaf;
    return LeafWidth'(leaf);
  endfunction

  // Inline prefix part holding nothing
  function automatic logic [LeafWidth-1:0] gbl_route_empty_part();
    gbl_leaf_inline_t leaf;
    leaf           = '0;
    leaf.is_inline = 1'b1;
    return gbl_route_inline_part(leaf);
  endfunction

  // Lowest set bit of up to 128, zero when none is set. Groups of eight find
  // their own lowest bit beside the choice of the lowest busy group, because a
  // plain priority chain over 128 bits does not fit in a clock.
  function automatic logic [6:0] gbl_route_first_set(input logic [127:0] bits);
    logic [15:0]      group_any;
    logic [15:0][2:0] group_pos;
    logic [ 3:0]      group;
    for (int unsigned grp = 0; grp < 16; grp++) begin
      group_any[grp] = |bits[8*grp+:8];
      group_pos[grp] = '0;
      for (int idx = 7; idx >= 0; idx--) begin
        if (bits[8*grp+idx]) group_pos[grp] = 3'(idx);
      end
    end
    group = '0;
    for (int grp = 15; grp >= 0; grp--) begin
      if (group_any[grp]) group = 4'(grp);
    end
    return {group, group_pos[group]};
  endfunction

  function automatic logic [ChildCountWidth-1:0] gbl_route_count64(
      input logic [ChildBits-1:0] bits);
    logic [ChildCountWidth-1:0] count;
    count = '0;
    for (int unsigned idx = 0; idx < ChildBits; idx++) count += ChildCountWidth'(bits[idx]);
    return count;
  endfunction

  function automatic logic [EntryCountWidth-1:0] gbl_route_count127(
      input logic [MatchBits-1:0] bits);
    logic [EntryCountWidth-1:0] count;
    count = '0;
    for (int unsigned idx = 0; idx < MatchBits; idx++) count += EntryCountWidth'(bits[idx]);
    return count;
  endfunction

endpackage
