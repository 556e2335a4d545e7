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

  typedef logic [LevelWidth-1:0] gbl_route_level_t;
  typedef logic [LevelIdxBits-1:0] gbl_route_level_idx_t;

  // One node-bank job: build a child array from an old one, or write one word.
  // Children are taken in child-bit order. An old child whose bit stays set is
  // copied, one whose bit is cleared is dropped unread, and the new word goes
  // in at new_pos, replacing the old child there if it had one. A lone word
  // is an array of one at its own half-row address. new_single says new_bits
  // holds one bit; it comes from a registered count so that the copier need
  // not decode the bitmap as it takes the job.
  typedef struct packed {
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

  // One result-memory job: rebuild an entry array, or rewrite one entry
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
  } gbl_route_result_job_t;

  // Path word at one level of a walk
  typedef struct packed {
    gbl_node_t                  word;
    logic                       leaf;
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
    logic [UnitsWidth-1:0]                   rj_units;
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
    logic [UnitsWidth-1:0]                   cj_units;
    logic [ChildBits-1:0]                    e_child;
    logic [InternalBits-1:0]                 e_internal;
    logic                                    e_rb_new;
    logic [ResultPtrWidth-1:0]               e_rb;
    logic                                    e_chain;
    logic [Levels-1:0]                       chain_mask;
    logic [LevelWidth-1:0]                   commit_level;
    gbl_node_t                               commit_word;
    logic                                    commit_leaf;
    logic [MntAddrWidth-1:0]                 commit_row;
    logic                                    commit_half;
    logic                                    commit_rj;
    logic                                    commit_cj;
    logic                                    sibling_check;
    logic [ChildBits-1:0]                    leak_bits;
    logic [ResultPtrWidth-1:0]               mod_entry;
    logic [FreeCount-1:0]                    free_mask;
    logic [FreeCount-1:0][PoolAddrWidth-1:0] free_base;
    logic [FreeCount-1:0][UnitsWidth-1:0]    free_units;
  } gbl_route_plan_t;

  // A new node is a leaf when it holds the target prefix and nothing below it
  function automatic logic gbl_route_nat_leaf(
      input logic [LevelWidth-1:0] level, input logic [LevelWidth-1:0] target, input logic full);
    return level == target && !full;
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
