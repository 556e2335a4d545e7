// Formal harness of the trie walk: a walk across one commit write returns the walk of the memory before it or after it
//
// Three copies of the trie walk, each with a result memory read as the merge
// reads it, take the same lookups in the same clocks. The before and after
// copies read fixed memories and have no maintenance traffic, while the live
// copy takes any maintenance traffic on every node bank and on the result
// memory. Every RAM wrapper's read data is free, and we tie the copies' words
// together as one memory changed by one commit write would. A row that the
// before copy reads keeps its word in the live copy, except the commit row
// once the commit has been written. A row that the after copy reads holds its
// after word in the live copy once the commit has been written. The before
// and after memories agree on every row that both copies read, except the
// commit row. Every other row is free in every clock, which stands for any
// write of a free block, before or after the commit. The live copy's result
// must then equal the before copy's or the after copy's.
module gbl_walk_commit_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         lk_valid_i,
    input logic         [    VrfWidth-1:0]              lk_vrf_i,
    input logic                                         lk_family_i,
    input logic         [   AddrWidth-1:0]              lk_dst_i,
    input gbl_mnt_req_t [        Levels:0][MntReqs-1:0] live_mnt_req_i,
    input logic         [ LevelIdxWidth:0]              commit_level_i,
    input logic         [MntAddrWidth-1:0]              commit_row_i
);

  localparam int unsigned Copies = 3;
  localparam int unsigned CopyLive = 0;
  localparam int unsigned CopyBefore = 1;
  localparam int unsigned CopyAfter = 2;
  localparam int unsigned Tables = Levels + 1;
  localparam int unsigned TableResult = Levels;
  localparam int unsigned WalkClocks = ClkWalkOut - ClkWalkIn;
  localparam int unsigned WordAddrBits = $clog2(ResultWords);
  localparam int unsigned RowAddrBits = 6;
  localparam int unsigned WordWidth = (RowWidth > ResultWordWidth) ? RowWidth : ResultWordWidth;
  localparam int unsigned ReadLatencyMax = SramReadLatency + 1;

  typedef logic [RowAddrBits-1:0] row_addr_t;
  typedef logic [WordWidth-1:0] word_t;

  typedef struct packed {
    gbl_walk_res_t walk;
    logic          entry_perr;
    gbl_fwd_t      entry_fwd;
  } outcome_t;

  // ---------------------------------------------------------------------------
  // Reset, and the commit row held from the first clock
  // ---------------------------------------------------------------------------

  logic first_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_ni = !first_q;

  logic [ LevelIdxWidth:0] commit_level_q;
  logic [MntAddrWidth-1:0] commit_row_q;

  always_ff @(posedge clk_i) begin
    commit_level_q <= commit_level_i;
    commit_row_q   <= commit_row_i;
  end

  always_comb begin
    assume (32'(commit_level_i) < Tables);
    if (!first_q) assume (commit_level_i == commit_level_q && commit_row_i == commit_row_q);
  end

  // ---------------------------------------------------------------------------
  // Three walks and their result memories
  // ---------------------------------------------------------------------------

  // Each table's RAM port as the wrapper sees it
  logic          [Copies-1:0][Tables-1:0] sram_req;
  logic          [Copies-1:0][Tables-1:0] sram_we;
  row_addr_t     [Copies-1:0][Tables-1:0] sram_addr;
  word_t         [Copies-1:0][Tables-1:0] sram_rdata;
  logic          [Copies-1:0][Levels-1:0] bank_req;
  row_addr_t     [Copies-1:0][Levels-1:0] bank_row;
  logic          [Copies-1:0][Levels-1:0] leaf_read;
  logic          [Copies-1:0][Levels-1:0] half_read;

  logic          [Copies-1:0]             walk_valid;
  gbl_walk_res_t [Copies-1:0]             walk_res;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    gbl_mnt_req_t [Levels-1:0][MntReqs-1:0] node_mnt_req;
    logic         [Levels-1:0][MntReqs-1:0] node_mnt_gnt;
    gbl_mnt_rsp_t [Levels-1:0][MntReqs-1:0] node_mnt_rsp;
    gbl_perr_t                              walk_perr;

    // Initialization has finished before the first clock
    always_comb begin
      node_mnt_req = '0;
      if (copy == CopyLive) begin
        for (int level = 0; level < Levels; level++) begin
          node_mnt_req[level] = live_mnt_req_i[level];
          node_mnt_req[level][MntInit] = '0;
        end
      end
    end

    gbl_trie_walk u_walk (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .lk_valid_i    (lk_valid_i),
        .lk_vrf_i      (lk_vrf_i),
        .lk_family_i   (lk_family_i),
        .lk_dst_i      (lk_dst_i),
        .node_mnt_req_i(node_mnt_req),
        .node_mnt_gnt_o(node_mnt_gnt),
        .node_mnt_rsp_o(node_mnt_rsp),
        .perr_o        (walk_perr),
        .walk_valid_o  (walk_valid[copy]),
        .walk_res_o    (walk_res[copy])
    );

    for (genvar level = 0; level < Levels; level++) begin : g_port
      assign sram_req[copy][level] = u_walk.g_level[level].u_stage.u_sram.req_i;
      assign sram_we[copy][level] = u_walk.g_level[level].u_stage.u_sram.we_i;
      assign sram_addr[copy][level] = RowAddrBits'(u_walk.g_level[level].u_stage.u_sram.addr_i);
      assign sram_rdata[copy][level] = WordWidth'(u_walk.g_level[level].u_stage.u_sram.rdata_o);
      assign bank_req[copy][level] = u_walk.g_level[level].u_stage.bank_req_i;
      assign bank_row[copy][level] = RowAddrBits'(u_walk.g_level[level].u_stage.bank_row_i);
      assign leaf_read[copy][level] = u_walk.g_level[level].u_stage.u_level.active_c2
          && u_walk.g_level[level].u_stage.u_level.leaf_c2;
      assign half_read[copy][level] = u_walk.g_level[level].u_stage.u_level.half_c2;
    end

    // Result memory, read for an array hit as the merge does
    gbl_mnt_req_t [        MntReqs-1:0] result_mnt_req;
    logic         [        MntReqs-1:0] result_mnt_gnt;
    gbl_mnt_rsp_t [        MntReqs-1:0] result_mnt_rsp;
    logic                               result_sram_req;
    logic                               result_sram_we;
    logic                               result_sram_fill;
    logic         [   WordAddrBits-1:0] result_sram_addr;
    logic         [ResultWordWidth-1:0] result_sram_wdata;
    logic         [ResultWordWidth-1:0] result_sram_rdata;

    always_comb begin
      result_mnt_req = '0;
      if (copy == CopyLive) begin
        result_mnt_req = live_mnt_req_i[TableResult];
        result_mnt_req[MntInit] = '0;
      end
    end

    gbl_port_arbiter #(
        .Depth(ResultWords),
        .Width(ResultWordWidth)
    ) u_result_arbiter (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .lk_req_i    (walk_valid[copy] && walk_res[copy].hit),
        .lk_we_i     (1'b0),
        .lk_addr_i   (WordAddrBits'(walk_res[copy].result_ptr >> 1)),
        .lk_wdata_i  ('0),
        .mnt_req_i   (result_mnt_req),
        .mnt_gnt_o   (result_mnt_gnt),
        .mnt_rsp_o   (result_mnt_rsp),
        .sram_req_o  (result_sram_req),
        .sram_we_o   (result_sram_we),
        .sram_fill_o (result_sram_fill),
        .sram_addr_o (result_sram_addr),
        .sram_wdata_o(result_sram_wdata),
        .sram_rdata_i(result_sram_rdata)
    );

    gbl_sram_sp #(
        .Depth(ResultWords),
        .Width(ResultWordWidth)
    ) u_result_sram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (result_sram_req),
        .we_i   (result_sram_we),
        .fill_i (result_sram_fill),
        .addr_i (result_sram_addr),
        .wdata_i(result_sram_wdata),
        .rdata_o(result_sram_rdata)
    );

    assign sram_req[copy][TableResult]   = result_sram_req;
    assign sram_we[copy][TableResult]    = result_sram_we;
    assign sram_addr[copy][TableResult]  = RowAddrBits'(result_sram_addr);
    assign sram_rdata[copy][TableResult] = WordWidth'(result_sram_rdata);
  end

  // ---------------------------------------------------------------------------
  // Reads in flight and the commit write
  // ---------------------------------------------------------------------------

  // A node bank is asked a clock before its access, the root table and the
  // result memory in the access clock, and a word returns two clocks after it
  function automatic int unsigned read_latency(input int unsigned table_idx);
    return (table_idx > 0 && table_idx < Levels) ? SramReadLatency + 1 : SramReadLatency;
  endfunction

  logic      [Copies-1:0][Tables-1:0][ReadLatencyMax-1:0] read_q;
  row_addr_t [Copies-1:0][Tables-1:0][ReadLatencyMax-1:0] read_addr_q;
  logic      [Copies-1:0][Tables-1:0]                     read_back;
  row_addr_t [Copies-1:0][Tables-1:0]                     read_back_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= '0;
      read_addr_q <= '0;
    end else begin
      for (int copy = 0; copy < Copies; copy++) begin
        for (int table_idx = 0; table_idx < Tables; table_idx++) begin
          read_q[copy][table_idx] <= {
            read_q[copy][table_idx][ReadLatencyMax-2:0],
            sram_req[copy][table_idx] && !sram_we[copy][table_idx]
          };
          read_addr_q[copy][table_idx] <= {
            read_addr_q[copy][table_idx][ReadLatencyMax-2:0], sram_addr[copy][table_idx]
          };
        end
      end
    end
  end

  always_comb begin
    for (int copy = 0; copy < Copies; copy++) begin
      for (int table_idx = 0; table_idx < Tables; table_idx++) begin
        read_back[copy][table_idx] = read_q[copy][table_idx][read_latency(table_idx)-1];
        read_back_addr[copy][table_idx] = read_addr_q[copy][table_idx][read_latency(table_idx)-1];
      end
    end
  end

  // The commit is the live copy's first write of the commit row, and no
  // other write reaches that row. Its access comes a clock after the request
  // at a node bank.
  logic [Tables-1:0] commit_write;
  logic              commit_req_now;
  logic              commit_req_q;
  logic              commit_access;
  logic              committed_q;
  logic [       1:0] committed_past_q;
  logic              written_q;

  always_comb begin
    for (int table_idx = 0; table_idx < Tables; table_idx++) begin
      commit_write[table_idx] = sram_req[CopyLive][table_idx] && sram_we[CopyLive][table_idx]
          && (32'(commit_level_q) == table_idx)
          && (sram_addr[CopyLive][table_idx] == RowAddrBits'(commit_row_q));
    end
  end

  assign commit_req_now = commit_write != '0;

  always_comb begin
    if (rst_ni && written_q) assume (!commit_req_now);
  end

  assign commit_access = (commit_level_q > 0 && 32'(commit_level_q) < Levels)
      ? commit_req_q : commit_req_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_req_q     <= 1'b0;
      written_q        <= 1'b0;
      committed_q      <= 1'b0;
      committed_past_q <= '0;
    end else begin
      commit_req_q     <= commit_req_now;
      written_q        <= written_q || commit_req_now;
      committed_q      <= committed_q || commit_access;
      committed_past_q <= {committed_past_q[0], committed_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Words of one memory before and after the commit
  // ---------------------------------------------------------------------------

  // A read's word returns two clocks after its access, so the commit came
  // before that access when it was written three clocks before the word
  logic after_commit;
  assign after_commit = committed_past_q[1];

  // A leaf is half a row, and a walk that reads it uses that half alone. The
  // other half may be another owner's, such as an allocator record, and change
  // at any time, so for a leaf read only its own half is tied.
  function automatic word_t read_mask(input int unsigned table_idx, input logic leaf,
                                      input logic half);
    word_t mask;
    mask = '0;
    if (table_idx == TableResult) mask[ResultWordWidth-1:0] = '1;
    else if (!leaf) mask[RowWidth-1:0] = '1;
    else if (half) mask[2*HalfWidth-1:HalfWidth] = '1;
    else mask[HalfWidth-1:0] = '1;
    return mask;
  endfunction

  // Good parity as the level checks it, or the result word's own
  function automatic logic word_good(input int unsigned table_idx, input logic leaf,
                                     input logic half, input word_t word);
    if (table_idx == TableResult) return !(^word[ResultWordWidth-1:0]);
    if (!leaf) return !(^word[RowWidth-1:0]);
    if (half) return !(^word[2*HalfWidth-1:HalfWidth]);
    return !(^word[HalfWidth-1:0]);
  endfunction

  logic [Copies-1:0][Tables-1:0] table_leaf;
  logic [Copies-1:0][Tables-1:0] table_half;

  always_comb begin
    table_leaf = '0;
    table_half = '0;
    for (int copy = 0; copy < Copies; copy++) begin
      table_leaf[copy][Levels-1:0] = leaf_read[copy];
      table_half[copy][Levels-1:0] = half_read[copy];
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int table_idx = 0; table_idx < Tables; table_idx++) begin
        logic  commit_row;
        logic  same_before_after;
        logic  same_live_before;
        logic  same_live_after;
        word_t before_mask;
        word_t after_mask;
        commit_row = (32'(commit_level_q) == table_idx)
            && (read_back_addr[CopyBefore][table_idx] == RowAddrBits'(commit_row_q));
        same_before_after = read_back[CopyBefore][table_idx] && read_back[CopyAfter][table_idx]
            && (read_back_addr[CopyBefore][table_idx] == read_back_addr[CopyAfter][table_idx]);
        same_live_before = read_back[CopyLive][table_idx] && read_back[CopyBefore][table_idx]
            && (read_back_addr[CopyLive][table_idx] == read_back_addr[CopyBefore][table_idx]);
        same_live_after = read_back[CopyLive][table_idx] && read_back[CopyAfter][table_idx]
            && (read_back_addr[CopyLive][table_idx] == read_back_addr[CopyAfter][table_idx]);

        before_mask = read_mask(table_idx, table_leaf[CopyBefore][table_idx],
                                table_half[CopyBefore][table_idx]);
        after_mask = read_mask(table_idx, table_leaf[CopyAfter][table_idx],
                               table_half[CopyAfter][table_idx]);

        // Both fixed memories hold good parity in every word they give
        if (read_back[CopyBefore][table_idx]) begin
          assume (word_good(
              table_idx,
              table_leaf[CopyBefore][table_idx],
              table_half[CopyBefore][table_idx],
              sram_rdata[CopyBefore][table_idx]
          ));
        end
        if (read_back[CopyAfter][table_idx]) begin
          assume (word_good(
              table_idx,
              table_leaf[CopyAfter][table_idx],
              table_half[CopyAfter][table_idx],
              sram_rdata[CopyAfter][table_idx]
          ));
        end

        if (same_before_after && !commit_row) begin
          assume (((sram_rdata[CopyBefore][table_idx] ^ sram_rdata[CopyAfter][table_idx])
              & before_mask) == '0);
        end
        if (same_live_before && !(commit_row && after_commit)) begin
          assume (((sram_rdata[CopyLive][table_idx] ^ sram_rdata[CopyBefore][table_idx])
              & before_mask) == '0);
        end
        if (same_live_after && after_commit) begin
          assume (((sram_rdata[CopyLive][table_idx] ^ sram_rdata[CopyAfter][table_idx])
              & after_mask) == '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome of each copy, two clocks after the walk as the merge reads it
  // ---------------------------------------------------------------------------

  logic          [WalkClocks+1:0]      lk_track_q;
  logic          [WalkClocks+1:0]      lk_early_q;
  logic          [    Copies-1:0][1:0] walk_valid_q;
  gbl_walk_res_t [    Copies-1:0][1:0] walk_res_q;
  outcome_t      [    Copies-1:0]      outcome;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_track_q   <= '0;
      lk_early_q   <= '0;
      walk_valid_q <= '0;
      walk_res_q   <= '0;
    end else begin
      lk_track_q <= {lk_track_q[WalkClocks:0], lk_valid_i};
      lk_early_q <= {lk_early_q[WalkClocks:0], lk_valid_i && !committed_q};
      for (int copy = 0; copy < Copies; copy++) begin
        walk_valid_q[copy] <= {walk_valid_q[copy][0], walk_valid[copy]};
        walk_res_q[copy]   <= {walk_res_q[copy][0], walk_res[copy]};
      end
    end
  end

  always_comb begin
    for (int copy = 0; copy < Copies; copy++) begin
      gbl_walk_res_t res;
      word_t         word;
      res = walk_res_q[copy][1];
      word = sram_rdata[copy][TableResult];
      outcome[copy].walk = res;
      outcome[copy].entry_perr = res.hit && (^word[ResultWordWidth-1:0]);
      outcome[copy].entry_fwd = !res.hit ? '0 : res.result_ptr[0]
          ? gbl_fwd_t'(word[ResultEntryWidth+:FwdWidth])
          : gbl_fwd_t'(word[0+:FwdWidth]);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // A level's bank is asked for a lookup one clock before its access clock,
  // 3 * level clocks after the walk takes the key, and the root table in the
  // clock the walk takes it. The lookup owns the port in that clock.
  for (genvar level = 0; level < Levels; level++) begin : g_level_time
    localparam int unsigned AskClock = (level == 0) ? 0 : LevelClocks * level - 1;
    logic entered;
    if (level == 0) begin : g_root
      assign entered = lk_valid_i;
    end else begin : g_node
      assign entered = lk_track_q[AskClock-1];
    end
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        a_ask_time : assert (!bank_req[CopyLive][level] || entered);
        a_ask_port :
        assert (!bank_req[CopyLive][level] || (sram_req[CopyLive][level]
            && !sram_we[CopyLive][level] && sram_addr[CopyLive][level] == bank_row[CopyLive][level]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_walk_time : assert (walk_valid[CopyLive] == lk_track_q[WalkClocks-1]);
      a_result_port :
      assert (!(walk_valid[CopyLive] && walk_res[CopyLive].hit)
          || (sram_req[CopyLive][TableResult] && !sram_we[CopyLive][TableResult]));
      if (walk_valid_q[CopyLive][1]) begin
        a_old_or_new :
        assert (outcome[CopyLive] == outcome[CopyBefore] || outcome[CopyLive] == outcome[CopyAfter]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // A lookup that entered before the commit and returns the new word, and one
      // that returns the old word with the commit written before it leaves
      c_across_new :
      cover (walk_valid_q[CopyLive][1] && lk_early_q[WalkClocks+1] && outcome[CopyLive].walk.hit
          && outcome[CopyLive] == outcome[CopyAfter] && outcome[CopyLive] != outcome[CopyBefore]);
      c_across_old :
      cover (walk_valid_q[CopyLive][1] && lk_early_q[WalkClocks+1] && committed_q
          && outcome[CopyLive].walk.hit && outcome[CopyLive] == outcome[CopyBefore]
          && outcome[CopyLive] != outcome[CopyAfter]);
    end
  end

endmodule
