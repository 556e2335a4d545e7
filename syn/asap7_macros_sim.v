// Simulation models of the ASAP7 RAM macros, for netlists of the RAM wrapper

// A clock with the chip enable high reads or writes one row. A read puts the
// row on rd_out after the edge and rd_out holds it until the next read.
module fakeram7_2048x39 (
    output reg [38:0] rd_out,
    input      [10:0] addr_in,
    input             we_in,
    input      [38:0] wd_in,
    input             clk,
    input             ce_in
);

  reg [38:0] mem[0:2047];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// The 256-row macro of the node bank lines, with the same access rules
module fakeram7_256x34 (
    output reg [33:0] rd_out,
    input      [ 7:0] addr_in,
    input             we_in,
    input      [33:0] wd_in,
    input             clk,
    input             ce_in
);

  reg [33:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
