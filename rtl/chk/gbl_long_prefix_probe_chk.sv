// Assertions for gbl_long_prefix_probe

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
module gbl_long_prefix_probe_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    localparam int unsigned Ways = HostTables / 2,
    localparam int unsigned WayWidth = $clog2(Ways),
    localparam int unsigned ResidentWidth = $clog2(HostTables),
    localparam int unsigned CountWidth = WayWidth + 1
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input gbl_mnt_req_t [   HostTables-1:0]                 host_req_o,
    input logic                                             done_o,
    input logic                                             found_o,
    input logic         [ResidentWidth-1:0]                 resident_o,
    input logic         [     WayWidth-1:0]                 target_way_o,
    input logic         [   HostTables-1:0][CountWidth-1:0] issue_q,
    input logic         [   HostTables-1:0][CountWidth-1:0] return_q,
    input logic         [   HostTables-1:0][      Ways-1:0] other_free_q,
    input logic         [   HostTables-1:0][      Ways-1:0] other_bad_q
);

  logic [HostTables-1:0] req_write;
  logic [HostTables-1:0] count_bad;

  always_comb begin
    for (int table_idx = 0; table_idx < HostTables; table_idx++) begin
      req_write[table_idx] = host_req_o[table_idx].valid && host_req_o[table_idx].we;
      count_bad[table_idx] = (32'(issue_q[table_idx]) > Ways) ||
          (return_q[table_idx] > issue_q[table_idx]);
    end
  end

  a_probe_reads_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_write == '0)
  else $error("one-move search writes a host table");

  a_probe_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_bad == '0)
  else $error("one-move search reads more than one set per resident, or gets more words back");

  a_probe_found_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && found_o |-> other_free_q[resident_o][target_way_o] &&
      other_bad_q[resident_o] == '0)
  else $error("one-move search picks a way that is not free, or a set with a bad word");

endmodule

bind gbl_long_prefix_probe gbl_long_prefix_probe_chk u_chk (.*);
