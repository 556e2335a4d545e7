// Assertions for gbl_mem_init
module gbl_mem_init_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input gbl_mnt_req_t [TableCount-1:0] init_mnt_req_o,
    input logic         [TableCount-1:0] init_mnt_gnt_i,
    input logic                          init_done_o
);

  localparam int unsigned RowCountWidth = MntAddrWidth + 1;
  localparam int unsigned TileRows = 2048;

  logic [TableCount-1:0] table_complete;
  logic                  started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  for (genvar tbl = 0; tbl < TableCount; tbl++) begin : g_table
    localparam int unsigned TableRows = gbl_table_rows(TableIdWidth'(tbl));
    localparam int unsigned Rows = gbl_init_rows(TableIdWidth'(tbl));
    localparam bit Fill = Rows < TableRows;
    // RAM rows of the table and of one of its tiles: the node banks below the
    // root hold lines of NodeLanes rows in tiles of 256, the result memory
    // rows of ResultLanes words
    localparam bit NodeLine = tbl > TblNode0 && tbl < TblNode0 + Levels && NodeLanes > 1;
    localparam int unsigned Lanes = NodeLine ? NodeLanes : (tbl == TblResult) ? ResultLanes : 1;
    localparam int unsigned RamRows = (TableRows + Lanes - 1) / Lanes;
    localparam int unsigned TileRamRows = NodeLine ? 256 : TileRows;

    if (Rows == 0) begin : g_absent
      assign table_complete[tbl] = 1'b1;

      a_no_request :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !init_mnt_req_o[tbl].valid)
      else $error("table %0d: request for a table with no rows", tbl);
    end else begin : g_rows
      logic [RowCountWidth-1:0] written_q;

      // Rows written so far, counted from the grants
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          written_q <= '0;
        end else if (init_mnt_req_o[tbl].valid && init_mnt_gnt_i[tbl]) begin
          written_q <= written_q + 1'b1;
        end
      end

      assign table_complete[tbl] = 32'(written_q) == Rows;

      a_no_request_after_last :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          init_mnt_req_o[tbl].valid |-> !table_complete[tbl])
      else $error("table %0d: request beyond its %0d rows", tbl, Rows);

      a_rows_in_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          init_mnt_req_o[tbl].valid |-> init_mnt_req_o[tbl].we &&
          (init_mnt_req_o[tbl].fill == Fill) && (init_mnt_req_o[tbl].wdata == '0) &&
          (init_mnt_req_o[tbl].addr == MntAddrWidth'(written_q)))
      else $error("table %0d: request is not a zero write of the next row", tbl);

      // Fills of the first tile's rows, every lane of each, must reach every
      // row of the table
      a_rows_covered :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          Fill ? (Rows == ((RamRows < TileRamRows) ? RamRows : TileRamRows)) : (Rows == TableRows))
      else $error("table %0d: %0d rows written do not cover %0d", tbl, Rows, TableRows);

      // Sampled values come from the ports themselves, because Verilator 5.052 samples
      // a copy made in this module too late and reports a change that did not happen.
      a_request_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          init_mnt_req_o[tbl].valid && !init_mnt_gnt_i[tbl] |=> init_mnt_req_o[tbl].valid && $stable(
          init_mnt_req_o[tbl].addr
      ))
      else $error("table %0d: request withdrawn or changed before its grant", tbl);

      a_requests_until_done :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          started_q && !table_complete[tbl] |-> init_mnt_req_o[tbl].valid)
      else $error("table %0d: rows left but no request", tbl);
    end

    a_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        init_mnt_gnt_i[tbl] |-> init_mnt_req_o[tbl].valid)
    else $error("table %0d: grant without a request", tbl);
  end

  // Done flag
  a_done_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o |-> &table_complete)
  else $error("init_done before every row of every table was written");

  a_done_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &table_complete |=> init_done_o)
  else $error("init_done late after the last row");

  a_done_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o |=> init_done_o)
  else $error("init_done fell before reset");

  a_done_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !init_done_o)
  else $error("init_done high in reset");

endmodule

bind gbl_mem_init gbl_mem_init_chk u_chk (.*);
