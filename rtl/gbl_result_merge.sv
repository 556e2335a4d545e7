// Result merge: picks the winning match and decodes its forwarding index
//
// In clock 35 we rank the walk, the long-prefix results and the earlier trap
// state, and ask the result memory, a clock ahead of its access in clock 36,
// only when the trie's match will be used and is in the array form. An inline
// match carries its own forwarding index. The memory returns the row of the
// word with the word in lane 0, and in clock 38 the word is checked, its
// entry is chosen and decoded, and the context leaves registered in clock 39.
module gbl_result_merge
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          walk_valid_i,
    input  gbl_walk_res_t                 walk_res_i,
    input  gbl_lp_res_t                   lp_res_i,
    input  gbl_lk_ctx_t                   ctx_i,
    input  logic                          miss_trap_i,
    input  logic            [        7:0] miss_code_i,
    input  gbl_mnt_req_t    [MntReqs-1:0] result_mnt_req_i,
    output logic            [MntReqs-1:0] result_mnt_gnt_o,
    output gbl_mnt_rsp_t    [MntReqs-1:0] result_mnt_rsp_o,
    input  gbl_result_row_t               result_row_wdata_i,
    output gbl_result_row_t               result_row_rdata_o,
    output gbl_perr_t                     perr_o,
    output logic                          ctx_valid_o,
    output gbl_lk_ctx_t                   ctx_o
);

  localparam int unsigned WordAddrBits = (ResultWords > 1) ? $clog2(ResultWords) : 1;
  localparam int unsigned RowAddrBits = (ResultRows > 1) ? $clog2(ResultRows) : 1;
  localparam logic [LenWidth-1:0] HostLen = LenWidth'(128);

  // Route outcome from a forwarding index
  function automatic gbl_lk_ctx_t route_ctx(input gbl_lk_ctx_t ctx, input gbl_fwd_t fwd,
                                            input gbl_match_src_e match_src,
                                            input logic [LenWidth-1:0] match_len);
    gbl_lk_ctx_t route;
    route              = ctx;
    route.match_src    = match_src;
    route.match_len    = match_len;
    route.fwd          = fwd;
    route.direct       = 1'b0;
    route.backup_valid = 1'b0;
    route.nh_primary   = '0;
    route.nh_backup    = '0;
    unique case (fwd.type_sel)
      FwdSpecial: begin
        route.action = fwd.index[SpecialTrapBit] ? ActTrap : ActDrop;
        route.reason = RsnRoute;
        route.code   = fwd.index[CodeWidth-1:0];
      end
      FwdNexthop: begin
        route.action     = ActForward;
        route.direct     = 1'b1;
        route.nh_primary = fwd.index;
      end
      FwdUnderlay, FwdOverlay: begin
        route.action = ActForward;
      end
    endcase
    return route;
  endfunction

  // ---------------------------------------------------------------------------
  // Result memory
  // ---------------------------------------------------------------------------

  logic                               walk_arb_req_c35;
  logic            [WordAddrBits-1:0] walk_arb_addr_c35;
  logic                               arb_sram_req;
  logic                               arb_sram_we;
  logic                               arb_sram_fill;
  logic            [ RowAddrBits-1:0] arb_sram_addr;
  logic            [ ResultLanes-1:0] arb_sram_lanes;
  logic            [ResultLaneBits-1:0] arb_sram_lane;
  gbl_result_row_t                    arb_sram_wdata;
  gbl_result_row_t                    sram_arb_rdata;

  // The trie's entry is needed only when nothing ranked above it applies. An
  // inline hit reads nothing, so a bad word it does not use can't trap it.
  assign walk_arb_req_c35 = walk_valid_i && (ctx_i.action == ActForward) &&
      !walk_res_i.bad_vrf && !walk_res_i.perr && !lp_res_i.perr &&
      !lp_res_i.host_hit && !lp_res_i.ternary_hit && walk_res_i.hit;
  assign walk_arb_addr_c35 = WordAddrBits'(walk_res_i.result_ptr >> 1);

  gbl_port_arbiter #(
      .Depth       (ResultWords),
      .Width       (ResultWordWidth),
      .RequestEarly(1'b1),
      .Lanes       (ResultLanes)
  ) u_result_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_req_i       (walk_arb_req_c35),
      .lk_we_i        (1'b0),
      .lk_addr_i      (walk_arb_addr_c35),
      .lk_wdata_i     ('0),
      .mnt_req_i      (result_mnt_req_i),
      .mnt_gnt_o      (result_mnt_gnt_o),
      .mnt_rsp_o      (result_mnt_rsp_o),
      .mnt_row_wdata_i(result_row_wdata_i),
      .mnt_row_rdata_o(result_row_rdata_o),
      .sram_req_o     (arb_sram_req),
      .sram_we_o      (arb_sram_we),
      .sram_fill_o    (arb_sram_fill),
      .sram_addr_o    (arb_sram_addr),
      .sram_lanes_o   (arb_sram_lanes),
      .sram_lane_o    (arb_sram_lane),
      .sram_wdata_o   (arb_sram_wdata),
      .sram_rdata_i   (sram_arb_rdata)
  );

  gbl_sram_sp #(
      .Depth       (ResultRows),
      .Width       (ResultRowWidth),
      .RequestEarly(1'b1),
      .Lanes       (ResultLanes)
  ) u_result_sram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (arb_sram_req),
      .we_i   (arb_sram_we),
      .fill_i (arb_sram_fill),
      .addr_i (arb_sram_addr),
      .lanes_i(arb_sram_lanes),
      .lane_i (arb_sram_lane),
      .wdata_i(arb_sram_wdata),
      .rdata_o(sram_arb_rdata)
  );

  // ---------------------------------------------------------------------------
  // Clock 35: ranking
  // ---------------------------------------------------------------------------

  gbl_lk_ctx_t                    rank_ctx_c35;
  logic                           rank_valid_c36;
  logic                           rank_trie_c36;
  logic                           rank_entry_c36;
  logic        [WordAddrBits-1:0] rank_word_c36;
  gbl_lk_ctx_t                    rank_ctx_c36;

  always_comb begin
    rank_ctx_c35 = ctx_i;
    if (ctx_i.action != ActForward) begin
      rank_ctx_c35 = ctx_i;
    end else if (walk_res_i.bad_vrf) begin
      rank_ctx_c35.action = ActTrap;
      rank_ctx_c35.reason = RsnBadVrf;
    end else if (walk_res_i.perr || lp_res_i.perr) begin
      rank_ctx_c35.action = ActTrap;
      rank_ctx_c35.reason = RsnParity;
    end else if (lp_res_i.host_hit) begin
      rank_ctx_c35 = route_ctx(ctx_i, lp_res_i.host_fwd, SrcHost, HostLen);
    end else if (lp_res_i.ternary_hit) begin
      rank_ctx_c35 = route_ctx(ctx_i, lp_res_i.ternary_fwd, SrcTernary, lp_res_i.ternary_len);
    end else if (walk_res_i.inline_hit) begin
      rank_ctx_c35 = route_ctx(ctx_i, walk_res_i.fwd, SrcTrie, walk_res_i.match_len);
    end else if (walk_res_i.hit) begin
      // The index arrives in clock 38, only the match is known here
      rank_ctx_c35.match_src = SrcTrie;
      rank_ctx_c35.match_len = walk_res_i.match_len;
    end else begin
      rank_ctx_c35.action    = miss_trap_i ? ActTrap : ActDrop;
      rank_ctx_c35.reason    = RsnNoRoute;
      rank_ctx_c35.code      = miss_code_i;
      rank_ctx_c35.match_src = SrcNone;
      rank_ctx_c35.match_len = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_c36 <= 1'b0;
      rank_trie_c36  <= 1'b0;
    end else begin
      rank_valid_c36 <= walk_valid_i;
      rank_trie_c36  <= walk_arb_req_c35;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_entry_c36 <= 1'b0;
      rank_word_c36  <= '0;
      rank_ctx_c36   <= '0;
    end else if (walk_valid_i) begin
      rank_entry_c36 <= walk_res_i.result_ptr[0];
      rank_word_c36  <= walk_arb_addr_c35;
      rank_ctx_c36   <= rank_ctx_c35;
    end
  end

  // ---------------------------------------------------------------------------
  // Clocks 36 and 37: access, and wait for the word
  // ---------------------------------------------------------------------------

  localparam int unsigned RankWidth = 2 + WordAddrBits + $bits(gbl_lk_ctx_t);

  logic                           read_valid_c38;
  logic        [   RankWidth-1:0] read_rank_c38;
  logic                           read_trie_c38;
  logic                           read_entry_c38;
  logic        [WordAddrBits-1:0] read_word_c38;
  gbl_lk_ctx_t                    read_ctx_c38;

  gbl_delay #(
      .Width (RankWidth),
      .Stages(SramReadLatency)
  ) u_rank_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rank_valid_c36),
      .data_i ({rank_trie_c36, rank_entry_c36, rank_word_c36, rank_ctx_c36}),
      .valid_o(read_valid_c38),
      .data_o (read_rank_c38)
  );

  logic read_trie_held_c38;

  // The line holds its last payload while no lookup passes, so the read flag is
  // qualified by the valid bit
  assign {read_trie_held_c38, read_entry_c38, read_word_c38, read_ctx_c38} = read_rank_c38;
  assign read_trie_c38 = read_valid_c38 && read_trie_held_c38;

  // ---------------------------------------------------------------------------
  // Clock 38: check, select and decode
  // ---------------------------------------------------------------------------

  logic [ResultWordWidth-1:0] result_word_c38;

  assign result_word_c38 = sram_arb_rdata[ResultWordWidth-1:0];

  gbl_fwd_t                       result_fwd_c38;
  logic                           result_perr_c38;
  gbl_lk_ctx_t                    result_ctx_c38;
  logic                           perr_valid_c39;
  logic        [WordAddrBits-1:0] perr_word_c39;

  // Entry 1 sits above entry 0, and the reserved bit above each index is not decoded
  assign result_fwd_c38 = read_entry_c38 ? result_word_c38[ResultEntryWidth+:FwdWidth] :
      result_word_c38[0+:FwdWidth];
  assign result_perr_c38 = read_trie_c38 && (^result_word_c38);

  always_comb begin
    result_ctx_c38 = read_ctx_c38;
    if (result_perr_c38) begin
      result_ctx_c38.action = ActTrap;
      result_ctx_c38.reason = RsnParity;
    end else if (read_trie_c38) begin
      result_ctx_c38 = route_ctx(read_ctx_c38, result_fwd_c38, SrcTrie, read_ctx_c38.match_len);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_o    <= 1'b0;
      perr_valid_c39 <= 1'b0;
    end else begin
      ctx_valid_o    <= read_valid_c38;
      perr_valid_c39 <= result_perr_c38;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_o <= '0;
    end else if (read_valid_c38) begin
      ctx_o <= result_ctx_c38;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_word_c39 <= '0;
    end else if (result_perr_c38) begin
      perr_word_c39 <= read_word_c38;
    end
  end

  assign perr_o.valid    = perr_valid_c39;
  assign perr_o.table_id = TblResult;
  assign perr_o.addr     = MntAddrWidth'(perr_word_c39);

endmodule
