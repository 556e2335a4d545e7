// One level of the trie walk with its node bank
//
// The bank's port arbiter and RAM wrapper sit beside the level's compute
// stage. A node level's bank is asked one clock early, in the previous level's
// compute clock, with the row's tile-row bits before that level's carry and
// the carry apart, and the root table in its own request clock. A node bank
// holds its rows NodeLanes to a line, and the wrapper gives the lookup's row in
// lane 0. The default level is the large build's largest bank, which the
// layout takes as its top.
module gbl_trie_stage
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned Level = 4,
    localparam int unsigned Rows = NodeRows[Level],
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned Lanes = gbl_node_lanes(Level),
    localparam int unsigned LineWidth = Lanes * RowWidth,
    localparam int unsigned NextRows = NodeRows[(Level+1<Levels)?Level+1 : Level],
    localparam int unsigned NextRowBits = (NextRows > 1) ? $clog2(NextRows) : 1,
    localparam int unsigned KeyWidth = (Levels - Level) * Stride,
    localparam int unsigned KeyOutWidth = (Level + 1 < Levels) ? KeyWidth - Stride : 1,
    localparam int unsigned MatchBits = ChildBits + InternalBits
) (
    input logic clk_i,
    input logic rst_ni,

    // Bank request, one clock before the access at a node level
    input logic               bank_req_i,
    input logic [RowBits-1:0] bank_row_i,
    input logic [RowBits-1:0] bank_tile_row_i,
    input logic               bank_tile_carry_i,

    // Maintenance port
    input  gbl_mnt_req_t [MntReqs-1:0] mnt_req_i,
    output logic         [MntReqs-1:0] mnt_gnt_o,
    output gbl_mnt_rsp_t [MntReqs-1:0] mnt_rsp_o,
    input  logic         [LineWidth-1:0] mnt_line_wdata_i,
    output logic         [LineWidth-1:0] mnt_line_rdata_o,

    // Lookup in this level's request clock
    input logic                      lk_valid_i,
    input logic                      lk_active_i,
    input logic                      lk_family_i,
    input logic                      lk_bad_vrf_i,
    input logic                      lk_perr_i,
    input logic                      lk_leaf_i,
    input logic                      lk_half_i,
    input logic [       RowBits-1:0] lk_row_i,
    input logic [      KeyWidth-1:0] lk_key_i,
    input logic                      best_hit_i,
    input logic                      best_inline_i,
    input logic [      LenWidth-1:0] best_len_i,
    input logic [     MatchBits-1:0] best_bitmap_i,
    input logic [ResultPtrWidth-1:0] best_base_i,

    // Parity error found in the compute clock
    output logic               perr_valid_o,
    output logic [RowBits-1:0] perr_row_o,

    // Next level's bank request
    output logic                   lk_active_next_o,
    output logic [NextRowBits-1:0] lk_row_next_o,
    output logic [NextRowBits-1:0] lk_tile_row_next_o,
    output logic                   lk_tile_carry_next_o,

    // Lookup in the next level's request clock
    output logic                      lk_valid_o,
    output logic                      lk_active_o,
    output logic                      lk_family_o,
    output logic                      lk_bad_vrf_o,
    output logic                      lk_perr_o,
    output logic                      lk_leaf_o,
    output logic                      lk_half_o,
    output logic [   NextRowBits-1:0] lk_row_o,
    output logic [   KeyOutWidth-1:0] lk_key_o,
    output logic                      best_hit_o,
    output logic                      best_inline_o,
    output logic [      LenWidth-1:0] best_len_o,
    output logic [     MatchBits-1:0] best_bitmap_o,
    output logic [ResultPtrWidth-1:0] best_base_o
);

  localparam bit RequestEarly = (Level > 0);
  localparam int unsigned Lines = (Rows + Lanes - 1) / Lanes;
  localparam int unsigned LineBits = (Lines > 1) ? $clog2(Lines) : 1;
  localparam int unsigned LaneBits = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned LaneShift = (Lanes > 1) ? LaneBits : 0;
  localparam int unsigned MacroRows = (Lanes > 1) ? SramLineTileDepth : SramTileDepth;

  logic                 sram_req;
  logic                 sram_we;
  logic                 sram_fill;
  logic [LineBits-1:0]  sram_addr;
  logic [LineBits-1:0]  sram_tile_addr;
  logic                 sram_tile_carry;
  logic [   Lanes-1:0]  sram_lanes;
  logic [LaneBits-1:0]  sram_lane;
  logic [LaneBits-1:0]  arb_sram_lane;
  logic [LineWidth-1:0] sram_wdata;
  logic [LineWidth-1:0] sram_rdata;

  gbl_port_arbiter #(
      .Depth       (Rows),
      .Width       (RowWidth),
      .RequestEarly(RequestEarly),
      .Lanes       (Lanes)
  ) u_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_req_i       (bank_req_i),
      .lk_we_i        (1'b0),
      .lk_addr_i      (bank_tile_row_i),
      .lk_wdata_i     ('0),
      .mnt_req_i      (mnt_req_i),
      .mnt_gnt_o      (mnt_gnt_o),
      .mnt_rsp_o      (mnt_rsp_o),
      .mnt_row_wdata_i(mnt_line_wdata_i),
      .mnt_row_rdata_o(mnt_line_rdata_o),
      .sram_req_o     (sram_req),
      .sram_we_o      (sram_we),
      .sram_fill_o    (sram_fill),
      .sram_addr_o    (sram_tile_addr),
      .sram_lanes_o   (sram_lanes),
      .sram_lane_o    (arb_sram_lane),
      .sram_wdata_o   (sram_wdata),
      .sram_rdata_i   (sram_rdata)
  );

  // The arbiter passes the lookup's row without the previous level's carry,
  // whose tile-row bits the wrapper decodes, and the whole row, with its lane,
  // joins after its mux. The lookup's add is then on no path through the
  // arbiter.
  assign sram_addr       = bank_req_i ? LineBits'(bank_row_i >> LaneShift) : sram_tile_addr;
  assign sram_lane       = bank_req_i ? LaneBits'(bank_row_i) : arb_sram_lane;
  assign sram_tile_carry = bank_req_i && bank_tile_carry_i;

  gbl_sram_sp #(
      .Depth       (Lines),
      .Width       (LineWidth),
      .RequestEarly(RequestEarly),
      .TileCarry   (RequestEarly),
      .Lanes       (Lanes),
      .MacroRows   (MacroRows)
  ) u_sram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (sram_req),
      .we_i        (sram_we),
      .fill_i      (sram_fill),
      .addr_i      (sram_addr),
      .tile_addr_i (sram_tile_addr),
      .tile_carry_i(sram_tile_carry),
      .lanes_i     (sram_lanes),
      .lane_i      (sram_lane),
      .wdata_i     (sram_wdata),
      .rdata_o     (sram_rdata)
  );

  gbl_trie_level #(
      .Level(Level)
  ) u_level (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lk_valid_i          (lk_valid_i),
      .lk_active_i         (lk_active_i),
      .lk_family_i         (lk_family_i),
      .lk_bad_vrf_i        (lk_bad_vrf_i),
      .lk_perr_i           (lk_perr_i),
      .lk_leaf_i           (lk_leaf_i),
      .lk_half_i           (lk_half_i),
      .lk_row_i            (lk_row_i),
      .lk_key_i            (lk_key_i),
      .best_hit_i          (best_hit_i),
      .best_inline_i       (best_inline_i),
      .best_len_i          (best_len_i),
      .best_bitmap_i       (best_bitmap_i),
      .best_base_i         (best_base_i),
      .sram_rdata_i        (sram_rdata[RowWidth-1:0]),
      .perr_valid_o        (perr_valid_o),
      .perr_row_o          (perr_row_o),
      .lk_active_next_o    (lk_active_next_o),
      .lk_row_next_o       (lk_row_next_o),
      .lk_tile_row_next_o  (lk_tile_row_next_o),
      .lk_tile_carry_next_o(lk_tile_carry_next_o),
      .lk_valid_o          (lk_valid_o),
      .lk_active_o         (lk_active_o),
      .lk_family_o         (lk_family_o),
      .lk_bad_vrf_o        (lk_bad_vrf_o),
      .lk_perr_o           (lk_perr_o),
      .lk_leaf_o           (lk_leaf_o),
      .lk_half_o           (lk_half_o),
      .lk_row_o            (lk_row_o),
      .lk_key_o            (lk_key_o),
      .best_hit_o          (best_hit_o),
      .best_inline_o       (best_inline_o),
      .best_len_o          (best_len_o),
      .best_bitmap_o       (best_bitmap_o),
      .best_base_o         (best_base_o)
  );

endmodule
