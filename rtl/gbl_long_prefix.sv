// Long-prefix unit: host table for IPv6 /128 routes and ternary table for /65 to /127
//
// An IPv6 key hashes to one set in each host bank in clock 1 and reads both
// sets and compares every ternary entry in clock 2. Both tables answer in
// clock 6, where a /128 found in either becomes the host hit, and the result
// waits in a delay line until the trie walk finishes in clock 35. IPv4 keys
// leave both tables alone and get an empty result. The update engine owns the
// engine requester of all nine tables.
module gbl_long_prefix
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            lk_valid_i,
    input  logic         [       VrfWidth-1:0]              lk_vrf_i,
    input  logic                                            lk_family_i,
    input  logic         [      AddrWidth-1:0]              lk_dst_i,
    output logic                                            lp_valid_o,
    output gbl_lp_res_t                                     lp_res_o,
    input  logic                                            cmd_valid_i,
    output logic                                            cmd_ready_o,
    input  gbl_eng_cmd_t                                    cmd_i,
    output logic                                            cpl_valid_o,
    input  logic                                            cpl_ready_i,
    output gbl_eng_cpl_t                                    cpl_o,
    input  logic         [DrainCountWidth-1:0]              admit_count_i,
    input  logic         [DrainCountWidth-1:0]              retire_count_i,
    input  gbl_mnt_req_t [       HostTables:0][MntReqs-1:0] mnt_req_i,
    output logic         [       HostTables:0][MntReqs-1:0] mnt_gnt_o,
    output gbl_mnt_rsp_t [       HostTables:0][MntReqs-1:0] mnt_rsp_o,
    output gbl_perr_t                                       lk_perr_o,
    output gbl_perr_t                                       eng_perr_o
);

  localparam int unsigned SetWidth = (HostSets > 1) ? $clog2(HostSets) : 1;
  localparam int unsigned WayIdxWidth = $clog2(HostTables);
  localparam int unsigned TernaryIdxWidth = (TernaryEntries > 1) ? $clog2(TernaryEntries) : 1;
  localparam int unsigned TernarySlot = HostTables;
  localparam int unsigned ResWidth = $bits(gbl_lp_res_t);
  localparam int unsigned ClkResult = 7;

  // ---------------------------------------------------------------------------
  // Clock 1: set indexes
  // ---------------------------------------------------------------------------

  logic [SetWidth-1:0] lk_set0_c1;
  logic [SetWidth-1:0] lk_set1_c1;

  gbl_host_hash u_lookup_hash (
      .vrf_i (lk_vrf_i),
      .addr_i(lk_dst_i),
      .set0_o(lk_set0_c1),
      .set1_o(lk_set1_c1)
  );

  logic                               valid_c2;
  logic                               v6_c2;
  logic [          1:0][SetWidth-1:0] set_c2;
  logic [ VrfWidth-1:0]               vrf_c2;
  logic [AddrWidth-1:0]               addr_c2;

  // The host table asks for its sets in this clock
  logic                               v6_c1;
  logic [          1:0][SetWidth-1:0] set_c1;

  assign v6_c1  = lk_valid_i && (lk_family_i == FamilyV6);
  assign set_c1 = {lk_set1_c1, lk_set0_c1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c2 <= 1'b0;
      v6_c2    <= 1'b0;
    end else begin
      valid_c2 <= lk_valid_i;
      v6_c2    <= v6_c1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_c2  <= '0;
      vrf_c2  <= '0;
      addr_c2 <= '0;
    end else if (lk_valid_i) begin
      set_c2  <= set_c1;
      vrf_c2  <= lk_vrf_i;
      addr_c2 <= lk_dst_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance ports, engine slot taken over from inside
  // ---------------------------------------------------------------------------

  gbl_mnt_req_t [HostTables-1:0]              eng_host_req;
  logic         [HostTables-1:0]              eng_host_gnt;
  gbl_mnt_rsp_t [HostTables-1:0]              eng_host_rsp;
  gbl_mnt_req_t                               eng_ternary_req;
  logic                                       eng_ternary_gnt;
  gbl_mnt_rsp_t                               eng_ternary_rsp;
  gbl_mnt_req_t [  HostTables:0][MntReqs-1:0] table_mnt_req;
  logic         [  HostTables:0][MntReqs-1:0] table_mnt_gnt;
  gbl_mnt_rsp_t [  HostTables:0][MntReqs-1:0] table_mnt_rsp;

  always_comb begin
    table_mnt_req = mnt_req_i;
    mnt_gnt_o     = table_mnt_gnt;
    mnt_rsp_o     = table_mnt_rsp;
    for (int slot = 0; slot <= HostTables; slot++) begin
      mnt_gnt_o[slot][MntEngine] = 1'b0;
      mnt_rsp_o[slot][MntEngine] = '0;
    end
    for (int slot = 0; slot < HostTables; slot++) begin
      table_mnt_req[slot][MntEngine] = eng_host_req[slot];
      eng_host_gnt[slot]             = table_mnt_gnt[slot][MntEngine];
      eng_host_rsp[slot]             = table_mnt_rsp[slot][MntEngine];
    end
    table_mnt_req[TernarySlot][MntEngine] = eng_ternary_req;
    eng_ternary_gnt = table_mnt_gnt[TernarySlot][MntEngine];
    eng_ternary_rsp = table_mnt_rsp[TernarySlot][MntEngine];
  end

  // The engine slot from the top is tied off and the engine below drives it
  logic unused_top_engine_slot;
  always_comb begin
    unused_top_engine_slot = 1'b0;
    for (int slot = 0; slot <= HostTables; slot++) begin
      unused_top_engine_slot = unused_top_engine_slot ^ (^mnt_req_i[slot][MntEngine]);
    end
  end

  // ---------------------------------------------------------------------------
  // Clocks 2 to 6: both tables
  // ---------------------------------------------------------------------------

  logic                       host_hit_c6;
  gbl_fwd_t                   host_fwd_c6;
  logic                       host_perr_c6;
  logic     [WayIdxWidth-1:0] host_perr_way_c6;
  logic     [   SetWidth-1:0] host_perr_set_c6;

  gbl_host_table u_host (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lk_req_early_i(v6_c1),
      .lk_set_early_i(set_c1),
      .lk_req_i      (v6_c2),
      .lk_set_i      (set_c2),
      .lk_vrf_i      (vrf_c2),
      .lk_addr_i     (addr_c2),
      .mnt_req_i     (table_mnt_req[HostTables-1:0]),
      .mnt_gnt_o     (table_mnt_gnt[HostTables-1:0]),
      .mnt_rsp_o     (table_mnt_rsp[HostTables-1:0]),
      .hit_o         (host_hit_c6),
      .fwd_o         (host_fwd_c6),
      .perr_o        (host_perr_c6),
      .perr_way_o    (host_perr_way_c6),
      .perr_set_o    (host_perr_set_c6)
  );

  logic                           tern_long_hit_c6;
  logic     [       LenWidth-1:0] tern_long_len_c6;
  gbl_fwd_t                       tern_long_fwd_c6;
  logic                           tern_host_hit_c6;
  gbl_fwd_t                       tern_host_fwd_c6;
  logic                           tern_perr_c6;
  logic     [TernaryIdxWidth-1:0] tern_perr_idx_c6;

  gbl_ternary_table u_ternary (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lk_valid_i(v6_c2),
      .lk_vrf_i  (vrf_c2),
      .lk_addr_i (addr_c2),
      .mnt_req_i (table_mnt_req[TernarySlot]),
      .mnt_gnt_o (table_mnt_gnt[TernarySlot]),
      .mnt_rsp_o (table_mnt_rsp[TernarySlot]),
      .long_hit_o(tern_long_hit_c6),
      .long_len_o(tern_long_len_c6),
      .long_fwd_o(tern_long_fwd_c6),
      .host_hit_o(tern_host_hit_c6),
      .host_fwd_o(tern_host_fwd_c6),
      .perr_o    (tern_perr_c6),
      .perr_idx_o(tern_perr_idx_c6)
  );

  // ---------------------------------------------------------------------------
  // Clock 6: one result and one parity report
  // ---------------------------------------------------------------------------

  logic        [3:0] valid_hist_q;
  logic              valid_c6;
  gbl_lp_res_t       res_c6;
  gbl_perr_t         perr_c6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_hist_q <= '0;
    end else begin
      valid_hist_q <= {valid_hist_q[2:0], valid_c2};
    end
  end

  assign valid_c6 = valid_hist_q[3];

  // A /128 in the host table wins over a copy that a raw write left in the ternary table
  always_comb begin
    res_c6             = '0;
    res_c6.perr        = host_perr_c6 || tern_perr_c6;
    res_c6.host_hit    = host_hit_c6 || tern_host_hit_c6;
    res_c6.ternary_hit = tern_long_hit_c6;
    if (host_hit_c6) begin
      res_c6.host_fwd = host_fwd_c6;
    end else if (tern_host_hit_c6) begin
      res_c6.host_fwd = tern_host_fwd_c6;
    end
    if (tern_long_hit_c6) begin
      res_c6.ternary_len = tern_long_len_c6;
      res_c6.ternary_fwd = tern_long_fwd_c6;
    end
  end

  always_comb begin
    perr_c6 = '0;
    if (host_perr_c6) begin
      perr_c6.valid    = 1'b1;
      perr_c6.table_id = TblHost0 + TableIdWidth'(host_perr_way_c6);
      perr_c6.addr     = MntAddrWidth'(host_perr_set_c6);
    end else if (tern_perr_c6) begin
      perr_c6.valid    = 1'b1;
      perr_c6.table_id = TblTernary;
      perr_c6.addr     = MntAddrWidth'(tern_perr_idx_c6);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_perr_o.valid <= 1'b0;
    end else begin
      lk_perr_o.valid <= perr_c6.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_perr_o.table_id <= '0;
      lk_perr_o.addr     <= '0;
    end else if (perr_c6.valid) begin
      lk_perr_o.table_id <= perr_c6.table_id;
      lk_perr_o.addr     <= perr_c6.addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Clocks 7 to 35: wait for the walk
  // ---------------------------------------------------------------------------

  logic                       valid_c7;
  gbl_lp_res_t                res_c7;
  logic        [ResWidth-1:0] res_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c7 <= 1'b0;
    end else begin
      valid_c7 <= valid_c6;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_c7 <= '0;
    end else if (valid_c6) begin
      res_c7 <= res_c6;
    end
  end

  gbl_delay #(
      .Width (ResWidth),
      .Stages(ClkWalkOut - ClkResult)
  ) u_result_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_c7),
      .data_i (res_c7),
      .valid_o(lp_valid_o),
      .data_o (res_out)
  );

  assign lp_res_o = gbl_lp_res_t'(res_out);

  // ---------------------------------------------------------------------------
  // Update engine
  // ---------------------------------------------------------------------------

  // Our writes never wait on a drain mark: a lookup reads each word once, in
  // one clock, so no write depends on older state being unreachable.
  logic unused_retire_count;
  assign unused_retire_count = ^retire_count_i;

  gbl_long_prefix_engine u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready_o),
      .cmd_i        (cmd_i),
      .cpl_valid_o  (cpl_valid_o),
      .cpl_ready_i  (cpl_ready_i),
      .cpl_o        (cpl_o),
      .admit_count_i(admit_count_i),
      .host_req_o   (eng_host_req),
      .host_gnt_i   (eng_host_gnt),
      .host_rsp_i   (eng_host_rsp),
      .ternary_req_o(eng_ternary_req),
      .ternary_gnt_i(eng_ternary_gnt),
      .ternary_rsp_i(eng_ternary_rsp),
      .perr_o       (eng_perr_o)
  );

endmodule
