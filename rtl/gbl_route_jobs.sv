// Route engine build and commit jobs from a plan and its allocated blocks
//
// We form the node-bank jobs (the child-array copy, the chain of new single
// nodes and the commit word) and the result-memory jobs (the array rebuild and
// a modify in place) that the back end starts. A new leaf at the end of the
// path, and a prefix part changed in place, are written inline when the plan
// says so.
module gbl_route_jobs
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
(
    input  gbl_route_plan_t                                              plan_i,
    input  gbl_leaf_inline_t                                             gather_i,
    input  logic                                                         build_i,
    input  logic                                                         commit_i,
    input  logic                  [PoolAddrWidth-1:0]                    rj_base_i,
    input  logic                  [PoolAddrWidth-1:0]                    cj_base_i,
    input  logic                  [       Levels-1:0][PoolAddrWidth-1:0] chain_base_i,
    output logic                  [       Levels-1:0]                    node_job_valid_o,
    output gbl_route_node_job_t   [       Levels-1:0]                    node_job_o,
    output logic                                                         result_job_valid_o,
    output gbl_route_result_job_t                                        result_job_o
);

  localparam int unsigned LevelTable = 1 << LevelWidth;

  typedef logic [Stride-1:0] chunk_t;
  typedef logic [PoolAddrWidth-1:0] pool_addr_t;

  logic             [ResultPtrWidth-1:0] rj_ptr;
  logic             [  NodePtrWidth-1:0] cj_base;
  gbl_leaf_inline_t                      new_leaf;
  gbl_node_t                             target_word;
  gbl_node_t                             e_word;
  gbl_node_t                             commit_word;
  logic             [     LeafWidth-1:0] chain_part;
  chunk_t           [    LevelTable-1:0] chunk_table;
  pool_addr_t       [    LevelTable-1:0] chain_table;
  logic                                  unused_plan;

  // The jobs read a part of the plan, the rest steers the back end
  assign unused_plan = ^plan_i;
  assign chunk_table = $bits(chunk_table)'(plan_i.chunk);
  assign chain_table = $bits(chain_table)'(chain_base_i);

  assign rj_ptr = (plan_i.rj_new_count != '0) ? ResultPtrWidth'(rj_base_i) << 1 : '0;
  assign cj_base = (plan_i.cj_new_count != '0) ? NodePtrWidth'(cj_base_i) : '0;

  // The added prefix alone in an inline leaf
  always_comb begin
    new_leaf              = '0;
    new_leaf.is_inline    = 1'b1;
    new_leaf.count        = 2'd1;
    new_leaf.entry[0].pos = InlinePosWidth'(plan_i.pos);
    new_leaf.entry[0].fwd = plan_i.fwd;
  end

  // Words. A new node's prefix part is the new prefix inline, an array with
  // the new result block, or the one the plan carries.
  always_comb begin
    target_word = '0;
    if (plan_i.full) target_word.child_bitmap = ChildBits'(1) << chunk_table[plan_i.target];
    else target_word.internal_bitmap = InternalBits'(1) << plan_i.pos;
    target_word.result_base = rj_ptr;
    if (plan_i.new_inline) begin
      target_word = '0;
      {target_word.internal_bitmap, target_word.result_base} = gbl_route_inline_part(new_leaf);
    end

    e_word = '0;
    e_word.child_bitmap = plan_i.e_child;
    {e_word.internal_bitmap, e_word.result_base} = plan_i.e_prefix;
    if (plan_i.e_rb_new) begin
      e_word.internal_bitmap = plan_i.e_internal;
      e_word.result_base     = rj_ptr;
    end
    if (plan_i.e_inline) begin
      {e_word.internal_bitmap, e_word.result_base} = gbl_route_inline_part(new_leaf);
    end
    if (plan_i.e_chain) begin
      e_word.child_base = NodePtrWidth'(chain_table[plan_i.cj_level+LevelWidth'(2)]);
      e_word.child_leaf = gbl_route_nat_leaf(plan_i.cj_level + LevelWidth'(2), plan_i.target,
                                             plan_i.full, plan_i.inline_write);
    end

    // A prefix part gathered into the inline form holds the last level's
    // full-length prefixes itself, so the child bitmap goes
    commit_word = plan_i.commit_word;
    if (plan_i.commit_rj) begin
      commit_word.internal_bitmap = plan_i.rj_new_bits[InternalBits-1:0];
      if (plan_i.commit_level == plan_i.last && !plan_i.commit_leaf) begin
        commit_word.child_bitmap = plan_i.rj_new_bits[MatchBits-1:InternalBits];
      end
      commit_word.result_base = rj_ptr;
    end
    if (plan_i.rj_gather) begin
      {commit_word.internal_bitmap, commit_word.result_base} = (plan_i.rj_new_count != '0)
          ? gbl_route_inline_part(gather_i) : gbl_route_empty_part();
      if (plan_i.commit_level == plan_i.last && !plan_i.commit_leaf) commit_word.child_bitmap = '0;
    end
    if (plan_i.commit_inline) begin
      {commit_word.internal_bitmap, commit_word.result_base} =
          gbl_route_inline_part(plan_i.inline_word);
    end
    if (plan_i.commit_cj) begin
      commit_word.child_bitmap = plan_i.cj_new_bits;
      commit_word.child_base   = cj_base;
      commit_word.child_leaf   = (plan_i.cj_new_count != '0) && plan_i.cj_new_leaf;
    end
  end

  // Interior nodes of a new chain hold no prefix
  always_comb begin
    chain_part = plan_i.inline_write ? gbl_route_empty_part() : '0;
  end

  // Node-bank jobs
  always_comb begin
    for (int unsigned level = 0; level < Levels; level++) begin
      node_job_valid_o[level] = 1'b0;
      node_job_o[level] = '0;
      node_job_o[level].new_valid = 1'b1;
      node_job_o[level].new_bits = ChildBits'(1);
      node_job_o[level].new_single = 1'b1;
      if (build_i && plan_i.cj_valid && plan_i.cj_new_count != '0
          && LevelWidth'(level) == plan_i.cj_level + 1'b1) begin
        node_job_valid_o[level]      = 1'b1;
        node_job_o[level].old_base   = plan_i.cj_old_base;
        node_job_o[level].old_leaf   = plan_i.cj_old_leaf;
        node_job_o[level].old_bits   = plan_i.cj_old_bits;
        node_job_o[level].new_base   = cj_base;
        node_job_o[level].new_leaf   = plan_i.cj_new_leaf;
        node_job_o[level].new_bits   = plan_i.cj_new_bits;
        node_job_o[level].new_single = plan_i.cj_new_count == ChildCountWidth'(1);
        node_job_o[level].new_valid  = plan_i.cj_new_valid;
        node_job_o[level].new_pos    = plan_i.cj_new_pos;
        node_job_o[level].new_word   = e_word;
      end else if (build_i && plan_i.chain_mask[level]) begin
        node_job_valid_o[level] = 1'b1;
        node_job_o[level].new_base = NodePtrWidth'(chain_base_i[level]);
        node_job_o[level].new_leaf =
            gbl_route_nat_leaf(LevelWidth'(level), plan_i.target, plan_i.full, plan_i.inline_write);
        if (LevelWidth'(level) == plan_i.target) begin
          node_job_o[level].new_word = target_word;
        end else begin
          node_job_o[level].new_word.child_bitmap = ChildBits'(1) << plan_i.chunk[level];
          {node_job_o[level].new_word.internal_bitmap, node_job_o[level].new_word.result_base} =
              chain_part;
          if (level + 1 < Levels) begin
            node_job_o[level].new_word.child_base = NodePtrWidth'(chain_base_i[level+1]);
          end
          node_job_o[level].new_word.child_leaf = gbl_route_nat_leaf(
              LevelWidth'(level + 1), plan_i.target, plan_i.full, plan_i.inline_write);
        end
      end else if (commit_i && !plan_i.modify && LevelWidth'(level) == plan_i.commit_level) begin
        node_job_valid_o[level] = 1'b1;
        node_job_o[level].new_base = NodePtrWidth'({
          plan_i.commit_row, plan_i.commit_half && plan_i.commit_leaf
        });
        node_job_o[level].new_leaf = plan_i.commit_leaf;
        node_job_o[level].new_word = commit_word;
      end
    end
  end

  // Result-memory jobs
  always_comb begin
    result_job_valid_o = 1'b0;
    result_job_o = '0;
    result_job_o.old_base = plan_i.rj_old_base;
    result_job_o.old_count = plan_i.rj_old_count;
    result_job_o.old_bits = plan_i.rj_old_bits;
    result_job_o.new_base = WordPtrWidth'(rj_base_i);
    result_job_o.new_bits = plan_i.rj_new_bits;
    result_job_o.new_valid = plan_i.rj_new_valid;
    result_job_o.new_pos = plan_i.pos;
    result_job_o.fwd = plan_i.fwd;
    result_job_o.entry = plan_i.mod_entry;
    result_job_o.old_inline = plan_i.rj_old_inline;
    result_job_o.old_leaf = plan_i.rj_old_leaf;
    result_job_o.gather = plan_i.rj_gather;
    if (build_i && plan_i.rj_valid && plan_i.rj_new_count != '0) begin
      result_job_valid_o = 1'b1;
    end else if (commit_i && plan_i.modify) begin
      result_job_valid_o  = 1'b1;
      result_job_o.modify = 1'b1;
    end
  end

endmodule
