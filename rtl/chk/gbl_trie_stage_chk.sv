// Assertions for gbl_trie_stage
module gbl_trie_stage_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned Level = 4,
    localparam int unsigned Rows = NodeRows[Level],
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned Lanes = gbl_node_lanes(Level),
    localparam int unsigned Lines = (Rows + Lanes - 1) / Lanes,
    localparam int unsigned LineBits = (Lines > 1) ? $clog2(Lines) : 1,
    localparam int unsigned LaneBits = (Lanes > 1) ? $clog2(Lanes) : 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               bank_req_i,
    input logic [RowBits-1:0] bank_row_i,
    input logic               sram_req,
    input logic               sram_we,
    input logic               sram_fill,
    input logic [LineBits-1:0] sram_addr,
    input logic [LineBits-1:0] sram_tile_addr,
    input logic [LaneBits-1:0] sram_lane,
    input logic                sram_tile_carry
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // The lookup reads the line and lane of its row and never writes, in the
  // clock its request is chosen, which is a clock before the access at a node
  // level
  localparam int unsigned LaneShift = (Lanes > 1) ? LaneBits : 0;

  a_lk_read_only :
  assert property (bank_req_i |-> sram_req && !sram_we && !sram_fill &&
      (sram_addr == LineBits'(bank_row_i >> LaneShift)) &&
      ((Lanes == 1) || (sram_lane == LaneBits'(bank_row_i))));

  // The tile-row bits given apart, with their carry, are the address's own
  localparam int unsigned TileBit = $clog2((Lanes > 1) ? SramLineTileDepth : SramTileDepth);

  if (LineBits > TileBit) begin : g_tile
    logic [LineBits-1:0] tile_addr_sum;

    assign tile_addr_sum = sram_tile_addr + (LineBits'(sram_tile_carry) << TileBit);

    a_tile_row :
    assert property (sram_req |-> (tile_addr_sum >> TileBit) == (sram_addr >> TileBit));

    c_tile_carry :
    cover property (sram_req && sram_tile_carry);
  end

endmodule

bind gbl_trie_stage gbl_trie_stage_chk #(.Level(Level)) u_trie_stage_chk (.*);
