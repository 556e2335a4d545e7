// Reads of the update engine: the route's host sets and every ternary entry
//
// The engine starts a read of any set of host ways and a scan of the ternary
// table; both run on the engine requesters until every word is back. The host
// words stay here for the engine's decision and its cuckoo walk, and each
// scanned ternary entry is folded into the first match, the first free entry
// and the first entry with bad parity as it returns.
module gbl_long_prefix_reader
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    localparam int unsigned Ways = HostTables / 2,
    localparam int unsigned WayWidth = $clog2(Ways),
    localparam int unsigned TableIdx = $clog2(HostTables + 1),
    localparam int unsigned HostWordWidth = $bits(gbl_host_way_t) + 1,
    localparam int unsigned TernaryIdxWidth = (TernaryEntries > 1) ? $clog2(TernaryEntries) : 1,
    localparam int unsigned TernaryCountWidth = $clog2(TernaryEntries + 1)
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic         [         VrfWidth-1:0]                    vrf_i,
    input  logic         [         LenWidth-1:0]                    len_i,
    input  logic         [        AddrWidth-1:0]                    mask_i,
    input  logic         [        AddrWidth-1:0]                    addr_i,
    input  logic         [       HostTables-1:0]                    read_start_i,
    input  logic                                                    read_active_i,
    input  logic         [       HostTables-1:0]                    host_gnt_i,
    input  gbl_mnt_rsp_t [       HostTables-1:0]                    host_rsp_i,
    output logic         [       HostTables-1:0]                    read_pend_o,
    output logic                                                    read_busy_o,
    output logic         [       HostTables-1:0][HostWordWidth-1:0] way_word_o,
    output logic         [       HostTables-1:0]                    way_valid_o,
    output logic         [       HostTables-1:0]                    way_bad_o,
    output logic         [                  1:0][       WayWidth:0] bank_count_o,
    output logic         [                  1:0]                    bank_free_o,
    output logic         [                  1:0][     WayWidth-1:0] bank_free_way_o,
    output logic                                                    host_found_o,
    output logic         [         TableIdx-1:0]                    host_found_table_o,
    output logic                                                    host_bad_o,
    output logic         [         TableIdx-1:0]                    host_bad_table_o,
    input  logic                                                    scan_start_i,
    input  logic                                                    scan_active_i,
    input  logic                                                    ternary_gnt_i,
    input  gbl_mnt_rsp_t                                            ternary_rsp_i,
    output logic                                                    scan_req_o,
    output logic         [TernaryCountWidth-1:0]                    scan_addr_o,
    output logic                                                    scan_done_o,
    output logic                                                    scan_found_o,
    output logic         [  TernaryIdxWidth-1:0]                    scan_found_idx_o,
    output logic                                                    scan_free_o,
    output logic         [  TernaryIdxWidth-1:0]                    scan_free_idx_o,
    output logic                                                    scan_bad_o,
    output logic         [  TernaryIdxWidth-1:0]                    scan_bad_idx_o
);

  localparam int unsigned TernaryEntryWidth = $bits(gbl_ternary_t);
  localparam int unsigned TernaryWordWidth = TernaryEntryWidth + 1;
  localparam int unsigned HostEntryWidth = HostWordWidth - 1;

  logic [HostTables-1:0] read_wait_q;

  // ---------------------------------------------------------------------------
  // Host reads
  // ---------------------------------------------------------------------------


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pend_o <= '0;
      read_wait_q <= '0;
    end else begin
      for (int table_idx = 0; table_idx < HostTables; table_idx++) begin
        if (read_start_i[table_idx]) begin
          read_pend_o[table_idx] <= 1'b1;
          read_wait_q[table_idx] <= 1'b1;
        end else begin
          if (read_active_i && host_gnt_i[table_idx]) begin
            read_pend_o[table_idx] <= 1'b0;
          end
          if (host_rsp_i[table_idx].rvalid) begin
            read_wait_q[table_idx] <= 1'b0;
          end
        end
      end
    end
  end

  // Only our own reads land here, so the route's sets survive the one-move
  // search, whose reads share these requesters
  for (genvar table_idx = 0; table_idx < HostTables; table_idx++) begin : g_way_word
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        way_word_o[table_idx] <= '0;
      end else if (host_rsp_i[table_idx].rvalid && read_wait_q[table_idx]) begin
        way_word_o[table_idx] <= host_rsp_i[table_idx].rdata[HostWordWidth-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ternary scan
  // ---------------------------------------------------------------------------

  logic         [TernaryCountWidth-1:0] scan_issue_q;
  logic         [TernaryCountWidth-1:0] scan_done_q;

  // The forwarding index of a scanned entry is not needed
  logic         [ TernaryWordWidth-1:0] scan_word;
  /* verilator lint_off UNUSEDSIGNAL */
  gbl_ternary_t                         scan_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 scan_match;
  logic         [  TernaryIdxWidth-1:0] scan_idx;

  assign scan_req_o = scan_active_i && (32'(scan_issue_q) < TernaryEntries);
  assign scan_word = ternary_rsp_i.rdata[TernaryWordWidth-1:0];
  assign scan_entry = gbl_ternary_t'(scan_word[TernaryEntryWidth-1:0]);
  assign scan_idx = TernaryIdxWidth'(scan_done_q);
  assign scan_match = scan_entry.valid && (scan_entry.vrf == vrf_i) && (scan_entry.len == len_i) &&
      ((scan_entry.addr & mask_i) == addr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_issue_q <= '0;
      scan_done_q  <= '0;
    end else if (scan_start_i) begin
      scan_issue_q <= '0;
      scan_done_q  <= '0;
    end else begin
      if (scan_req_o && ternary_gnt_i) begin
        scan_issue_q <= scan_issue_q + 1'b1;
      end
      if (ternary_rsp_i.rvalid) begin
        scan_done_q <= scan_done_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_found_o     <= 1'b0;
      scan_found_idx_o <= '0;
      scan_free_o      <= 1'b0;
      scan_free_idx_o  <= '0;
      scan_bad_o       <= 1'b0;
      scan_bad_idx_o   <= '0;
    end else if (scan_start_i) begin
      scan_found_o <= 1'b0;
      scan_free_o  <= 1'b0;
      scan_bad_o   <= 1'b0;
    end else if (ternary_rsp_i.rvalid) begin
      if (scan_match && !scan_found_o) begin
        scan_found_o     <= 1'b1;
        scan_found_idx_o <= scan_idx;
      end
      if (!scan_entry.valid && !scan_free_o) begin
        scan_free_o     <= 1'b1;
        scan_free_idx_o <= scan_idx;
      end
      if ((^scan_word) && !scan_bad_o) begin
        scan_bad_o     <= 1'b1;
        scan_bad_idx_o <= scan_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Route's sets
  // ---------------------------------------------------------------------------

  logic [HostTables-1:0] way_match;

  // Valid, VRF and address sit above the forwarding index
  for (genvar table_idx = 0; table_idx < HostTables; table_idx++) begin : g_way_check
    assign way_valid_o[table_idx] = way_word_o[table_idx][HostEntryWidth-1];
    assign way_match[table_idx] = way_word_o[table_idx][HostEntryWidth-1:FwdWidth] ==
        {1'b1, vrf_i, addr_i};
    assign way_bad_o[table_idx] = ^way_word_o[table_idx];
  end


  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_count_o[bank]    = '0;
      bank_free_o[bank]     = 1'b0;
      bank_free_way_o[bank] = '0;
      for (int way = Ways - 1; way >= 0; way--) begin
        if (way_valid_o[bank*Ways+way]) begin
          bank_count_o[bank] = bank_count_o[bank] + 1'b1;
        end else begin
          bank_free_o[bank]     = 1'b1;
          bank_free_way_o[bank] = WayWidth'(way);
        end
      end
    end
  end

  always_comb begin
    host_found_o       = 1'b0;
    host_found_table_o = '0;
    host_bad_o         = 1'b0;
    host_bad_table_o   = '0;
    for (int table_idx = HostTables - 1; table_idx >= 0; table_idx--) begin
      if (way_match[table_idx]) begin
        host_found_o       = 1'b1;
        host_found_table_o = TableIdx'(table_idx);
      end
      if (way_bad_o[table_idx]) begin
        host_bad_o       = 1'b1;
        host_bad_table_o = TableIdx'(table_idx);
      end
    end
  end

  assign read_busy_o = read_wait_q != '0;
  assign scan_addr_o = scan_issue_q;
  assign scan_done_o = 32'(scan_done_q) == TernaryEntries;

endmodule
