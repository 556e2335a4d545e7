// Table initialization after reset
//
// Every table that exists in the build gets its own row counter, and all of
// them write the all-zero word through their port arbiters in parallel, one row
// per grant. A table of more than one tile, or of lanes, is written with
// fills, which clear every lane of the same RAM row in every tile at once, so
// its counter stops at a tile's depth (gbl_init_rows gives each table's count).
// init_done_o
// rises once every table has been written and stays high until the next reset.
module gbl_mem_init
  import gbl_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output gbl_mnt_req_t [TableCount-1:0] init_mnt_req_o,
    input  logic         [TableCount-1:0] init_mnt_gnt_i,
    output logic                          init_done_o
);

  logic [TableCount-1:0] table_done;
  logic                  running_q;
  logic                  init_done_q;

  // Writes start one clock after reset so that no SRAM is written while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  for (genvar tbl = 0; tbl < TableCount; tbl++) begin : g_table
    localparam logic [TableIdWidth-1:0] TableId = TableIdWidth'(tbl);
    localparam int unsigned Rows = gbl_init_rows(TableId);
    localparam bit Fill = Rows < gbl_table_rows(TableId);

    if (Rows == 0) begin : g_absent
      logic unused_gnt;

      assign init_mnt_req_o[tbl] = '0;
      assign table_done[tbl]     = 1'b1;
      assign unused_gnt          = init_mnt_gnt_i[tbl];
    end else begin : g_rows
      localparam logic [MntAddrWidth-1:0] RowLast = MntAddrWidth'(Rows - 1);

      logic [MntAddrWidth-1:0] row_q;
      logic                    done_q;
      logic                    row_written;

      assign row_written = init_mnt_gnt_i[tbl] && running_q && !done_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          row_q <= '0;
        end else if (row_written && (row_q != RowLast)) begin
          row_q <= row_q + 1'b1;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          done_q <= 1'b0;
        end else if (row_written && (row_q == RowLast)) begin
          done_q <= 1'b1;
        end
      end

      always_comb begin
        init_mnt_req_o[tbl]       = '0;
        init_mnt_req_o[tbl].valid = running_q && !done_q;
        init_mnt_req_o[tbl].we    = 1'b1;
        init_mnt_req_o[tbl].fill  = Fill;
        init_mnt_req_o[tbl].addr  = row_q;
      end

      assign table_done[tbl] = done_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (&table_done) begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

endmodule
