// Route engine reclaim walk: frees the subtrees a prune has detached
//
// Once the prune's commit mark has passed and the back end has sent its
// completion, we walk the detached children depth first with one array cursor
// per level, read every node once through the bank's maintenance port, free
// its result array, descend into its child array and free each array after its
// last word has been read, the pruned node's old child array last. A word with
// bad parity or holding a free record is not trusted: below it we only count
// the units of the blocks we reach into the leak count and leave them
// allocated. Arrays that cannot hold a child are read back to back, and an
// array of full nodes one word at a time, because each word may descend.
module gbl_route_reclaim
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
  import gbl_node_alloc_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  logic         [     LevelWidth-1:0] start_level_i,
    input  logic         [     LevelWidth-1:0] start_last_i,
    input  logic         [   NodePtrWidth-1:0] start_base_i,
    input  logic                               start_leaf_i,
    input  logic         [      ChildBits-1:0] start_old_bits_i,
    input  logic         [      ChildBits-1:0] start_bits_i,
    input  logic                               release_i,
    input  logic         [DrainCountWidth-1:0] admit_count_i,
    input  logic         [DrainCountWidth-1:0] retire_count_i,
    output logic                               busy_o,
    output gbl_mnt_req_t [         Levels-1:0] mnt_req_o,
    input  logic         [         Levels-1:0] mnt_gnt_i,
    input  gbl_mnt_rsp_t [         Levels-1:0] mnt_rsp_i,
    output logic                               free_valid_o,
    input  logic                               free_ready_i,
    output gbl_free_t                          free_o,
    output gbl_perr_t                          perr_o,
    output logic         [               31:0] leak_count_o
);

  // Reads in flight, from the request to the word's action
  localparam int unsigned Depth = 4;
  localparam int unsigned DepthPtrWidth = $clog2(Depth);
  localparam int unsigned DepthCountWidth = $clog2(Depth + 1);
  localparam int unsigned LevelTable = 1 << LevelIdxBits;
  localparam int unsigned PosWidth = $clog2(ChildBits);

  typedef enum logic [1:0] {
    RecIdle = 2'd0,
    RecWait = 2'd1,
    RecRun  = 2'd2
  } rec_e;

  typedef logic [LevelIdxBits-1:0] level_t;

  // Array cursor of one level
  typedef struct packed {
    logic [NodePtrWidth-1:0]    base;
    logic [ChildCountWidth-1:0] count;
    logic [ChildCountWidth-1:0] pos;
    logic                       leaf;
    logic                       bad;
  } cursor_t;

  // A read's row and half, kept in request order
  typedef struct packed {
    logic [MntAddrWidth-1:0] row;
    logic                    sel;
  } read_tag_t;

  // A word read, decoded for its action
  typedef struct packed {
    logic                       bad;
    logic                       record;
    logic [WordPtrWidth-1:0]    result_base;
    gbl_route_units_t           result_units;
    logic [NodePtrWidth-1:0]    child_base;
    logic                       child_leaf;
    logic [ChildCountWidth-1:0] child_count;
    logic [MntAddrWidth-1:0]    row;
  } word_t;

  // Node pools whose free records take a whole row round a block to whole rows
  function automatic logic [PoolCount-1:0] pair_pools();
    logic [PoolCount-1:0] pairs;
    for (int unsigned pool = 0; pool < PoolCount; pool++) begin
      pairs[pool] = gbl_alloc_pair(pool, gbl_pool_units(pool));
    end
    return pairs;
  endfunction

  localparam logic [PoolCount-1:0] PairPools = pair_pools();

  // Units a block holds in its pool, as the allocator counts them
  function automatic logic [UnitsWidth:0] held_units(input logic [PoolIdWidth-1:0] pool,
                                                     input gbl_route_units_t unit_count);
    return gbl_alloc_round(PairPools[pool], (UnitsWidth + 1)'(unit_count));
  endfunction

  rec_e                                   state_q;
  logic             [DrainCountWidth-1:0] mark_q;
  logic                                   passed_q;
  logic                                   released_q;

  // Walk position
  cursor_t          [     LevelTable-1:0] cursor_q;
  level_t                                 level_q;
  level_t                                 top_q;
  logic             [     LevelWidth-1:0] last_q;
  logic             [      ChildBits-1:0] top_mask_q;
  logic             [      ChildBits-1:0] top_bits_q;
  logic             [DepthCountWidth-1:0] inflight_q;

  // Reads
  gbl_mnt_req_t                           req_q;
  logic             [         Levels-1:0] req_bank_q;
  logic                                   req_sel_q;
  read_tag_t        [          Depth-1:0] tag_fifo_q;
  logic             [  DepthPtrWidth-1:0] tag_wr_q;
  logic             [  DepthPtrWidth-1:0] tag_rd_q;
  logic                                   rdata_valid_q;
  logic             [       RowWidth-1:0] rdata_q;
  read_tag_t                              rdata_tag_q;
  word_t            [          Depth-1:0] word_fifo_q;
  logic             [  DepthPtrWidth-1:0] word_wr_q;
  logic             [  DepthPtrWidth-1:0] word_rd_q;
  logic             [DepthCountWidth-1:0] word_count_q;

  // Frees, leaks and reports
  logic                                   free_valid_q;
  gbl_free_t                              free_q;
  logic                                   leak_add_q;
  logic             [       UnitsWidth:0] leak_units_q;
  logic             [               31:0] leak_count_q;
  gbl_perr_t                              perr_q;

  cursor_t                                cur;
  logic                                   cur_top;
  logic                                   cur_flat;
  logic             [       PosWidth-1:0] top_pos;
  logic                                   issue_more;
  logic                                   issue_read;
  logic                                   issue_room;
  logic                                   req_taken;
  logic                                   req_open;
  logic                                   issue_step;
  logic                                   issue_load;
  logic             [   NodePtrWidth-1:0] issue_half;
  logic             [   MntAddrWidth-1:0] issue_row;
  logic                                   issue_sel;
  logic                                   rsp_valid;
  logic             [       RowWidth-1:0] rsp_data;

  logic             [      HalfWidth-1:0] dec_half;
  gbl_node_t                              dec_node;
  logic                                   dec_last;
  logic                                   dec_inline;
  word_t                                  dec_word;

  word_t                                  head;
  logic                                   head_valid;
  logic                                   head_untrusted;
  logic                                   head_result;
  logic                                   head_descend;
  logic                                   free_open;
  logic                                   act_go;
  logic                                   array_done;
  logic                                   end_go;
  gbl_route_units_t                       array_units;
  logic             [    PoolIdWidth-1:0] array_pool;

  // ---------------------------------------------------------------------------
  // Start, mark and release
  // ---------------------------------------------------------------------------

  // The back end waits until the last free has been taken
  assign busy_o = state_q != RecIdle || free_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= RecIdle;
      mark_q     <= '0;
      passed_q   <= 1'b0;
      released_q <= 1'b0;
    end else begin
      unique case (state_q)
        RecIdle: begin
          if (start_i) begin
            state_q    <= RecWait;
            mark_q     <= admit_count_i;
            passed_q   <= 1'b0;
            released_q <= 1'b0;
          end
        end
        RecWait: begin
          // The mark is watched every clock, so that a wrap of the counts
          // can't make it read as ahead again
          if (gbl_mark_passed(retire_count_i, mark_q)) passed_q <= 1'b1;
          if (release_i) released_q <= 1'b1;
          if (passed_q && released_q) state_q <= RecRun;
        end
        RecRun: begin
          if (end_go && level_q == top_q) state_q <= RecIdle;
        end
        default: state_q <= RecIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Cursors
  // ---------------------------------------------------------------------------

  assign cur = cursor_q[level_q];
  assign cur_top = level_q == top_q;
  assign cur_flat = cur.leaf || LevelWidth'(level_q) == last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q   <= '0;
      level_q    <= '0;
      top_q      <= '0;
      last_q     <= '0;
      top_mask_q <= '0;
      top_bits_q <= '0;
    end else if (state_q == RecIdle && start_i) begin
      level_q <= LevelIdxBits'(start_level_i + 1'b1);
      top_q <= LevelIdxBits'(start_level_i + 1'b1);
      last_q <= start_last_i;
      top_mask_q <= start_old_bits_i;
      top_bits_q <= start_bits_i;
      cursor_q[LevelIdxBits'(start_level_i+1'b1)] <= '{
          base: start_base_i,
          count: gbl_route_count64(start_old_bits_i),
          pos: '0,
          leaf: start_leaf_i,
          bad: 1'b0
      };
    end else begin
      if (issue_step) begin
        cursor_q[level_q].pos <= cur.pos + 1'b1;
        if (cur_top) top_mask_q[top_pos] <= 1'b0;
      end
      if (act_go && head_descend) begin
        level_q <= level_q + 1'b1;
        cursor_q[level_q+1'b1] <= '{
            base: head.child_base,
            count: head.child_count,
            pos: '0,
            leaf: head.child_leaf,
            bad: head_untrusted
        };
      end else if (end_go) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  // The detached children are the marked ones of the top array, found in
  // child-bit order one a clock; every word of a deeper array is read. A word
  // of an array of full nodes may descend, so it is read alone.
  assign top_pos = PosWidth'(gbl_route_first_set(128'(top_mask_q)));
  assign issue_more = cur_top ? top_mask_q != '0 : cur.pos != cur.count;
  assign issue_read = !cur_top || top_bits_q[top_pos];
  assign issue_room = cur_flat ? inflight_q < DepthCountWidth'(Depth) : inflight_q == '0;
  assign req_taken = (req_bank_q & mnt_gnt_i) != '0;
  assign req_open = !req_q.valid || req_taken;
  assign issue_step = state_q == RecRun && issue_more && (!issue_read || (req_open && issue_room));
  assign issue_load = issue_step && issue_read;

  assign issue_half = cur.base + NodePtrWidth'(cur.pos);
  assign issue_row = cur.leaf ? MntAddrWidth'(issue_half >> 1)
                              : MntAddrWidth'(cur.base >> 1) + MntAddrWidth'(cur.pos);
  assign issue_sel = cur.leaf && issue_half[0];

  // The request's bank is held one-hot beside it, so that each bank's
  // request valid comes straight from a flop into the port shares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q      <= '0;
      req_bank_q <= '0;
      req_sel_q  <= 1'b0;
    end else if (issue_load) begin
      req_q.valid <= 1'b1;
      req_q.addr  <= issue_row;
      req_bank_q  <= Levels'(1) << level_q;
      req_sel_q   <= issue_sel;
    end else if (req_taken) begin
      req_q.valid <= 1'b0;
      req_bank_q  <= '0;
    end
  end

  for (genvar level = 0; level < Levels; level++) begin : g_req
    always_comb begin
      mnt_req_o[level]       = req_q;
      mnt_req_o[level].valid = req_bank_q[level];
    end
  end

  // Reads come back in request order, all from the current level's bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_q <= '0;
      tag_rd_q <= '0;
    end else begin
      if (req_taken) tag_wr_q <= tag_wr_q + 1'b1;
      if (rsp_valid) tag_rd_q <= tag_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_fifo_q <= '0;
    end else if (req_taken) begin
      tag_fifo_q[tag_wr_q] <= '{row: req_q.addr, sel: req_sel_q};
    end
  end

  assign rsp_valid = mnt_rsp_i[level_q].rvalid;
  assign rsp_data  = mnt_rsp_i[level_q].rdata[RowWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_valid_q <= 1'b0;
    end else begin
      rdata_valid_q <= rsp_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_tag_q <= '0;
    end else if (rsp_valid) begin
      rdata_tag_q <= tag_fifo_q[tag_rd_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid) begin
      rdata_q <= rsp_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Word decode
  // ---------------------------------------------------------------------------

  // A leaf is one half of its row, and the prefix part of a full node is laid
  // out as a leaf. On the family's last level the child bitmap marks
  // full-length prefixes, whose entries follow the internal ones.
  assign dec_half = rdata_tag_q.sel ? rdata_q[2*HalfWidth-1:HalfWidth] : rdata_q[HalfWidth-1:0];
  assign dec_last = LevelWidth'(level_q) == last_q;

  always_comb begin
    dec_node = gbl_node_t'(rdata_q[NodeWidth-1:0]);
    if (cur.leaf) begin
      dec_node = '0;
      {dec_node.internal_bitmap, dec_node.result_base} = dec_half[LeafWidth-1:0];
    end
  end

  assign dec_inline = InlineLeaves && dec_node.result_base[0];

  always_comb begin
    logic [EntryCountWidth-1:0] entries;
    entries = gbl_route_count127({(dec_last && !cur.leaf) ? dec_node.child_bitmap : ChildBits'(0),
                                  dec_node.internal_bitmap});
    dec_word.bad = cur.leaf ? ^dec_half : ^rdata_q;
    dec_word.record = &dec_node.result_base;
    dec_word.result_base = WordPtrWidth'(dec_node.result_base >> 1);
    dec_word.result_units = dec_inline ? '0 : gbl_route_result_units(entries);
    dec_word.child_base = dec_node.child_base;
    dec_word.child_leaf = dec_node.child_leaf;
    dec_word.child_count = (cur.leaf || dec_last) ? '0 : gbl_route_count64(dec_node.child_bitmap);
    dec_word.row = rdata_tag_q.row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_fifo_q <= '0;
    end else if (rdata_valid_q) begin
      word_fifo_q[word_wr_q] <= dec_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_wr_q    <= '0;
      word_rd_q    <= '0;
      word_count_q <= '0;
      inflight_q   <= '0;
    end else begin
      if (rdata_valid_q) word_wr_q <= word_wr_q + 1'b1;
      if (act_go) word_rd_q <= word_rd_q + 1'b1;
      word_count_q <= word_count_q + DepthCountWidth'(rdata_valid_q) - DepthCountWidth'(act_go);
      inflight_q   <= inflight_q + DepthCountWidth'(issue_load) - DepthCountWidth'(act_go);
    end
  end

  // ---------------------------------------------------------------------------
  // Actions
  // ---------------------------------------------------------------------------

  // A free record names nothing. A bad word, and every word under one, names
  // blocks that we count and leave allocated.
  assign head = word_fifo_q[word_rd_q];
  assign head_valid = word_count_q != '0;
  assign head_untrusted = cur.bad || head.bad || head.record;
  assign head_result = !head.record && head.result_units != '0;
  assign head_descend = !head.record && head.child_count != '0;

  assign free_open = !free_valid_q || free_ready_i;
  assign act_go = state_q == RecRun && head_valid && (!head_result || head_untrusted || free_open);

  // An array is done once its last word has been acted on
  assign array_done = state_q == RecRun && !issue_more && inflight_q == '0;
  assign end_go = array_done && (cur.bad || free_open);
  assign array_pool = PoolIdWidth'(level_q - 1'b1);
  assign array_units = gbl_route_child_units(cur.count, cur.leaf);

  // Every free skips limbo, because the prune's mark has passed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
    end else if (act_go && head_result && !head_untrusted) begin
      free_valid_q <= 1'b1;
    end else if (end_go && !cur.bad) begin
      free_valid_q <= 1'b1;
    end else if (free_ready_i) begin
      free_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else if (act_go && head_result && !head_untrusted) begin
      free_q.pool       <= PoolIdWidth'(PoolResult);
      free_q.base       <= PoolAddrWidth'(head.result_base);
      free_q.unit_count <= head.result_units;
      free_q.now        <= 1'b1;
      free_q.keep       <= 1'b0;
      free_q.mark       <= mark_q;
    end else if (end_go && !cur.bad) begin
      free_q.pool       <= array_pool;
      free_q.base       <= PoolAddrWidth'(cur.base);
      free_q.unit_count <= array_units;
      free_q.now        <= 1'b1;
      free_q.keep       <= 1'b0;
      free_q.mark       <= mark_q;
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_o = free_q;

  // The count adds a clock after the action, off the action's own path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_add_q <= 1'b0;
    end else begin
      leak_add_q <= (act_go && head_result && head_untrusted) || (end_go && cur.bad);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_units_q <= '0;
    end else if (act_go) begin
      leak_units_q <= held_units(PoolIdWidth'(PoolResult), head.result_units);
    end else if (end_go) begin
      leak_units_q <= held_units(array_pool, array_units);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_count_q <= '0;
    end else if (leak_add_q) begin
      leak_count_q <= leak_count_q + 32'(leak_units_q);
    end
  end

  assign leak_count_o = leak_count_q;

  // Untrusted words are reported as the engine reports every bad read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q <= '0;
    end else begin
      perr_q.valid    <= act_go && (head.bad || head.record);
      perr_q.table_id <= TblNode0 + TableIdWidth'(level_q);
      perr_q.addr     <= head.row;
    end
  end

  assign perr_o = perr_q;

endmodule
