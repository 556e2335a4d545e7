// Assertions for gbl_trie_stage
module gbl_trie_stage_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned Level = 4,
    localparam int unsigned Rows = NodeRows[Level],
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               bank_req_i,
    input logic [RowBits-1:0] bank_row_i,
    input logic               sram_req,
    input logic               sram_we,
    input logic               sram_fill,
    input logic [RowBits-1:0] sram_addr
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // The lookup reads its row and never writes, in the clock its request is
  // chosen, which is a clock before the access at a node level
  a_lk_read_only :
  assert property (bank_req_i |-> sram_req && !sram_we && !sram_fill && (sram_addr == bank_row_i));

endmodule

bind gbl_trie_stage gbl_trie_stage_chk #(
    .Level(Level)
) u_trie_stage_chk (.*);
