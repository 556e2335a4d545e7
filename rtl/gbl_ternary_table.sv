// Ternary table of long prefixes in flops
//
// Every IPv6 lookup compares its key with all entries in clock 2 and keeps
// each entry's outcome, length and forwarding index, so a write that lands
// later cannot mix two words into one answer. Clocks 3 to 5 reduce the
// entries to the longest /65 to /127 hit (lowest index among equal lengths),
// the lowest /128 hit and the first entry with bad parity. Maintenance reaches
// the entries through an ordinary port arbiter with a two-clock read, and
// lookups never use that port.
module gbl_ternary_table
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    localparam int unsigned IdxWidth = (TernaryEntries > 1) ? $clog2(TernaryEntries) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         lk_valid_i,
    input  logic         [ VrfWidth-1:0] lk_vrf_i,
    input  logic         [AddrWidth-1:0] lk_addr_i,
    input  gbl_mnt_req_t [  MntReqs-1:0] mnt_req_i,
    output logic         [  MntReqs-1:0] mnt_gnt_o,
    output gbl_mnt_rsp_t [  MntReqs-1:0] mnt_rsp_o,
    output logic                         long_hit_o,
    output logic         [ LenWidth-1:0] long_len_o,
    output gbl_fwd_t                     long_fwd_o,
    output logic                         host_hit_o,
    output gbl_fwd_t                     host_fwd_o,
    output logic                         perr_o,
    output logic         [ IdxWidth-1:0] perr_idx_o
);

  localparam int unsigned EntryWidth = $bits(gbl_ternary_t);
  localparam int unsigned WordWidth = EntryWidth + 1;
  localparam logic [LenWidth-1:0] MinLen = LenWidth'(65);
  localparam logic [LenWidth-1:0] HostLen = LenWidth'(128);

  // Address bits 127 to 63 are inside every legal length
  localparam int unsigned MaskedBits = 63;

  // Reduction tree, four to one in each of clocks 3 and 4, the rest in clock 5
  localparam int unsigned Leaves = 2 ** $clog2(TernaryEntries);
  localparam int unsigned Nodes3 = (Leaves + 3) / 4;
  localparam int unsigned Nodes4 = (Nodes3 + 3) / 4;

  typedef struct packed {
    logic                long_hit;
    logic [LenWidth-1:0] long_len;
    gbl_fwd_t            long_fwd;
    logic                host_hit;
    gbl_fwd_t            host_fwd;
    logic                bad;
    logic [IdxWidth-1:0] bad_idx;
  } pick_t;

  // Lower index first; ties in length go to the lower index
  function automatic pick_t pick_join(input pick_t low, input pick_t high);
    pick_t joined;
    joined = low;
    if (high.long_hit && (!low.long_hit || high.long_len > low.long_len)) begin
      joined.long_hit = 1'b1;
      joined.long_len = high.long_len;
      joined.long_fwd = high.long_fwd;
    end
    if (!low.host_hit) begin
      joined.host_hit = high.host_hit;
      joined.host_fwd = high.host_fwd;
    end
    if (!low.bad) begin
      joined.bad     = high.bad;
      joined.bad_idx = high.bad_idx;
    end
    return joined;
  endfunction

  function automatic pick_t pick_join4(input pick_t pick0, input pick_t pick1, input pick_t pick2,
                                       input pick_t pick3);
    return pick_join(pick_join(pick0, pick1), pick_join(pick2, pick3));
  endfunction

  // ---------------------------------------------------------------------------
  // Entries and maintenance port
  // ---------------------------------------------------------------------------

  logic                 arb_array_req;
  logic                 arb_array_we;
  logic                 unused_arb_array_fill;
  logic [ IdxWidth-1:0] arb_array_addr;
  logic [WordWidth-1:0] arb_array_wdata;
  logic [WordWidth-1:0] array_arb_rdata;
  logic                 unused_arb_array_lanes;
  logic                 unused_arb_array_lane;
  logic [WordWidth-1:0] unused_arb_row_rdata;

  gbl_port_arbiter #(
      .Depth(TernaryEntries),
      .Width(WordWidth)
  ) u_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_req_i       (1'b0),
      .lk_we_i        (1'b0),
      .lk_addr_i      ('0),
      .lk_wdata_i     ('0),
      .mnt_req_i      (mnt_req_i),
      .mnt_gnt_o      (mnt_gnt_o),
      .mnt_rsp_o      (mnt_rsp_o),
      .mnt_row_rdata_o(unused_arb_row_rdata),
      .sram_req_o     (arb_array_req),
      .sram_we_o      (arb_array_we),
      .sram_fill_o    (unused_arb_array_fill),
      .sram_addr_o    (arb_array_addr),
      .sram_lanes_o   (unused_arb_array_lanes),
      .sram_lane_o    (unused_arb_array_lane),
      .sram_wdata_o   (arb_array_wdata),
      .sram_rdata_i   (array_arb_rdata)
  );

  // The entries are not reset; like every table they are written by
  // initialization before the first key or command is accepted. Each entry is
  // its own register, because lookups read all of them in every clock.
  logic [TernaryEntries-1:0][WordWidth-1:0] entry_q;
  logic [     WordWidth-1:0]                entry_rdata_c1;
  logic                                     entry_read_c1;

  for (genvar idx = 0; idx < TernaryEntries; idx++) begin : g_store
    always_ff @(posedge clk_i) begin
      if (arb_array_req && arb_array_we && (arb_array_addr == IdxWidth'(idx))) begin
        entry_q[idx] <= arb_array_wdata;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_array_req && !arb_array_we) begin
      entry_rdata_c1 <= entry_q[arb_array_addr];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_read_c1 <= 1'b0;
    end else begin
      entry_read_c1 <= arb_array_req && !arb_array_we;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      array_arb_rdata <= '0;
    end else if (entry_read_c1) begin
      array_arb_rdata <= entry_rdata_c1;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock 2: compare every entry
  // ---------------------------------------------------------------------------

  pick_t [Leaves-1:0] leaf_c2;
  pick_t [Leaves-1:0] leaf_c3;
  logic               valid_c3;

  for (genvar idx = 0; idx < Leaves; idx++) begin : g_entry
    if (idx < TernaryEntries) begin : g_used
      gbl_ternary_t                  entry;
      logic                          len_legal;
      logic         [MaskedBits-1:0] low_mask;
      logic                          hit;

      assign entry = gbl_ternary_t'(entry_q[idx][EntryWidth-1:0]);
      assign len_legal = (entry.len >= MinLen) && (entry.len <= HostLen);

      // Bit b of the low part is inside the prefix when len > 127 - b
      for (genvar low_bit = 0; low_bit < MaskedBits; low_bit++) begin : g_mask
        assign low_mask[low_bit] = entry.len > LenWidth'(AddrWidth - 1 - low_bit);
      end

      assign hit = lk_valid_i && entry.valid && len_legal && (entry.vrf == lk_vrf_i) &&
          (entry.addr[AddrWidth-1:MaskedBits] == lk_addr_i[AddrWidth-1:MaskedBits]) &&
          (((entry.addr[MaskedBits-1:0] ^ lk_addr_i[MaskedBits-1:0]) & low_mask) == '0);

      assign leaf_c2[idx].long_hit = hit && (entry.len != HostLen);
      assign leaf_c2[idx].long_len = (hit && (entry.len != HostLen)) ? entry.len : '0;
      assign leaf_c2[idx].long_fwd = (hit && (entry.len != HostLen)) ? entry.fwd : '0;
      assign leaf_c2[idx].host_hit = hit && (entry.len == HostLen);
      assign leaf_c2[idx].host_fwd = (hit && (entry.len == HostLen)) ? entry.fwd : '0;
      assign leaf_c2[idx].bad = lk_valid_i && (^entry_q[idx]);
      assign leaf_c2[idx].bad_idx = IdxWidth'(idx);
    end else begin : g_pad
      assign leaf_c2[idx] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c3 <= 1'b0;
    end else begin
      valid_c3 <= lk_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_c3 <= '0;
    end else if (lk_valid_i) begin
      leaf_c3 <= leaf_c2;
    end
  end

  // ---------------------------------------------------------------------------
  // Clocks 3 to 5: longest hit and first bad entry
  // ---------------------------------------------------------------------------

  pick_t [Nodes3-1:0] node_c3;
  pick_t [Nodes3-1:0] node_c4;
  pick_t [Nodes4-1:0] node_c4_next;
  pick_t [Nodes4-1:0] node_c5;
  pick_t              root_c5;
  logic               valid_c4;
  logic               valid_c5;

  for (genvar node = 0; node < Nodes3; node++) begin : g_level3
    pick_t [3:0] kid;
    for (genvar kid_idx = 0; kid_idx < 4; kid_idx++) begin : g_kid
      if (4 * node + kid_idx < Leaves) begin : g_real
        assign kid[kid_idx] = leaf_c3[4*node+kid_idx];
      end else begin : g_none
        assign kid[kid_idx] = '0;
      end
    end
    assign node_c3[node] = pick_join4(kid[0], kid[1], kid[2], kid[3]);
  end

  for (genvar node = 0; node < Nodes4; node++) begin : g_level4
    pick_t [3:0] kid;
    for (genvar kid_idx = 0; kid_idx < 4; kid_idx++) begin : g_kid
      if (4 * node + kid_idx < Nodes3) begin : g_real
        assign kid[kid_idx] = node_c4[4*node+kid_idx];
      end else begin : g_none
        assign kid[kid_idx] = '0;
      end
    end
    assign node_c4_next[node] = pick_join4(kid[0], kid[1], kid[2], kid[3]);
  end

  always_comb begin
    root_c5 = '0;
    for (int node = Nodes4 - 1; node >= 0; node--) begin
      root_c5 = pick_join(node_c5[node], root_c5);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c4 <= 1'b0;
      valid_c5 <= 1'b0;
    end else begin
      valid_c4 <= valid_c3;
      valid_c5 <= valid_c4;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_c4 <= '0;
    end else if (valid_c3) begin
      node_c4 <= node_c3;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_c5 <= '0;
    end else if (valid_c4) begin
      node_c5 <= node_c4_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock 6: outputs
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_hit_o <= 1'b0;
      host_hit_o <= 1'b0;
      perr_o     <= 1'b0;
    end else begin
      long_hit_o <= valid_c5 && root_c5.long_hit;
      host_hit_o <= valid_c5 && root_c5.host_hit;
      perr_o     <= valid_c5 && root_c5.bad;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_len_o <= '0;
      long_fwd_o <= '0;
      host_fwd_o <= '0;
      perr_idx_o <= '0;
    end else if (valid_c5) begin
      long_len_o <= root_c5.long_len;
      long_fwd_o <= root_c5.long_fwd;
      host_fwd_o <= root_c5.host_fwd;
      perr_idx_o <= root_c5.bad_idx;
    end
  end

endmodule
