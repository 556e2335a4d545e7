// Port-only declarations of the ASAP7 RAM macros that the RAM wrapper tiles
module fakeram7_2048x39 (
    output [38:0] rd_out,
    input  [10:0] addr_in,
    input         we_in,
    input  [38:0] wd_in,
    input         clk,
    input         ce_in
);
endmodule

module fakeram7_256x34 (
    output [33:0] rd_out,
    input  [ 7:0] addr_in,
    input         we_in,
    input  [33:0] wd_in,
    input         clk,
    input         ce_in
);
endmodule
