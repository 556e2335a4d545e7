// RAM wrapper for equivalence proofs only: the read data is a free input
//
// The proof exposes free_rdata as a primary input shared by both designs and
// proves every RAM input equal, which stands for two RAMs that see the same
// writes and reads. The inputs are kept so that they stay matched points.
module gbl_sram_sp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit RequestEarly = 1'b0,
    parameter bit TileCarry = 1'b0,
    parameter int unsigned Lanes = 1,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    (* keep *) input logic req_i,
    (* keep *) input logic we_i,
    (* keep *) input logic fill_i = 1'b0,
    (* keep *) input logic [AddrBits-1:0] addr_i,
    (* keep *) input logic [AddrBits-1:0] tile_addr_i = '0,
    (* keep *) input logic tile_carry_i = 1'b0,
    (* keep *) input logic [Lanes-1:0] lanes_i = '1,
    (* keep *) input logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  (* keep *) logic [Width-1:0] free_rdata;

  assign rdata_o = free_rdata;

endmodule
