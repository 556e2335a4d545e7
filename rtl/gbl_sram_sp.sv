// Single-port RAM wrapper with a two-clock registered read
//
// Data read in cycle t is on rdata_o in cycle t+2. Arrays above 4,096 bits map
// to ASAP7 fakeram macro tiles in synthesis (SYNTHESIS defined); every other
// case, and simulation, uses the behavioural array. No reset on the array:
// every word is written by the initialization engine before first use. A fill
// write puts wdata_i into row addr_i of every 2,048-row tile in one clock, so
// initialization of a deep array takes 2,048 clocks at most.
module gbl_sram_sp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                req_i,
    input  logic                we_i,
    input  logic                fill_i = 1'b0,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

  logic [Width-1:0] array_out_rdata_c1;
  logic             read_out_en_c1;

  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned FlopBitsMax = 4096;
`ifdef SYNTHESIS
  localparam bit MacroMapping = 1'b1;
`else
  localparam bit MacroMapping = 1'b0;
`endif
  localparam bit UseMacro = MacroMapping && ((Depth * Width) > FlopBitsMax);

  if (UseMacro) begin : g_macro
    localparam int unsigned TileCols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned TileRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowBits = (TileRows > 1) ? $clog2(TileRows) : 1;
    localparam int unsigned PadWidth = TileCols * MacroWidth;

    localparam int unsigned MacroAddrBits = $clog2(MacroDepth);

    logic [PadWidth-1:0] tile_wdata;
    logic [TileRows-1:0][PadWidth-1:0] tile_rdata;
    logic [RowBits-1:0] tile_row_sel;
    logic [MacroAddrBits-1:0] tile_addr;

    assign tile_wdata = PadWidth'(wdata_i);

    if (AddrBits > MacroAddrBits) begin : g_deep
      assign tile_addr    = addr_i[MacroAddrBits-1:0];
      assign tile_row_sel = RowBits'(addr_i[AddrBits-1:MacroAddrBits]);
    end else begin : g_shallow
      assign tile_addr    = MacroAddrBits'(addr_i);
      assign tile_row_sel = '0;
    end

    for (genvar row = 0; row < TileRows; row++) begin : g_row
      logic tile_ce;
      assign tile_ce = req_i && (fill_i || (tile_row_sel == RowBits'(row)));
      for (genvar col = 0; col < TileCols; col++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_ce),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[col*MacroWidth+:MacroWidth]),
            .rd_out (tile_rdata[row][col*MacroWidth+:MacroWidth])
        );
      end
    end

    if (TileRows > 1) begin : g_row_sel
      localparam int unsigned RowSlots = 1 << RowBits;

      logic [RowBits-1:0] tile_row_sel_c1;
      logic [RowSlots-1:0][PadWidth-1:0] tile_rdata_all;

      // Rows padded to a power of two, so the select never reads past the tiles
      assign tile_rdata_all = $bits(tile_rdata_all)'(tile_rdata);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tile_row_sel_c1 <= '0;
        end else if (req_i && !we_i) begin
          tile_row_sel_c1 <= tile_row_sel;
        end
      end

      assign array_out_rdata_c1 = tile_rdata_all[tile_row_sel_c1][Width-1:0];
    end else begin : g_one_row
      assign array_out_rdata_c1 = tile_rdata[0][Width-1:0];
    end
  end else begin : g_flop
    localparam int unsigned TileRows = (Depth + MacroDepth - 1) / MacroDepth;

    logic [Width-1:0] mem[Depth];

    if (TileRows > 1) begin : g_fill
      localparam int unsigned TileAddrBits = $clog2(MacroDepth);
      localparam int unsigned RowBits = AddrBits - TileAddrBits;

      always_ff @(posedge clk_i) begin
        if (req_i && we_i && fill_i) begin
          for (int row = 0; row < TileRows; row++) begin
            if (32'({RowBits'(row), addr_i[TileAddrBits-1:0]}) < Depth) begin
              mem[{RowBits'(row), addr_i[TileAddrBits-1:0]}] <= wdata_i;
            end
          end
        end else if (req_i && we_i) begin
          mem[addr_i] <= wdata_i;
        end
      end
    end else begin : g_single
      logic unused_fill;

      assign unused_fill = fill_i;

      always_ff @(posedge clk_i) begin
        if (req_i && we_i) begin
          mem[addr_i] <= wdata_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        array_out_rdata_c1 <= mem[addr_i];
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_out_en_c1 <= 1'b0;
    end else begin
      read_out_en_c1 <= req_i && !we_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_o <= '0;
    end else if (read_out_en_c1) begin
      rdata_o <= array_out_rdata_c1;
    end
  end

endmodule
