// Assertions for gbl_long_prefix

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
module gbl_long_prefix_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       lk_valid_i,
    input logic                                       lk_family_i,
    input logic                                       lp_valid_o,
    input gbl_lp_res_t                                lp_res_o,
    input logic                                       cmd_valid_i,
    input logic                                       cmd_ready_o,
    input gbl_eng_cmd_t                               cmd_i,
    input logic                                       cpl_valid_o,
    input logic                                       cpl_ready_i,
    input gbl_eng_cpl_t                               cpl_o,
    input logic         [  HostTables:0][MntReqs-1:0] mnt_gnt_o,
    input gbl_perr_t                                  lk_perr_o,
    input gbl_perr_t                                  eng_perr_o,
    input gbl_mnt_req_t [HostTables-1:0]              eng_host_req,
    input logic         [HostTables-1:0]              eng_host_gnt,
    input gbl_mnt_req_t                               eng_ternary_req,
    input logic                                       eng_ternary_gnt
);

  localparam int unsigned Latency = ClkWalkOut - ClkWalkIn;
  localparam int unsigned PerrClock = 6;

  // Host sets are selected by the low bits of the hash
  if ((HostSets & (HostSets - 1)) != 0 || HostSets > 2 ** 16) begin : g_sets_check
    $error("HostSets must be a power of two up to 65,536");
  end

  // Key history, index k holding the key of k clocks ago
  logic [Latency:1] valid_hist_q;
  logic [Latency:1] v6_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_hist_q <= '0;
      v6_hist_q    <= '0;
    end else begin
      valid_hist_q <= {valid_hist_q[Latency-1:1], lk_valid_i};
      v6_hist_q    <= {v6_hist_q[Latency-1:1], lk_valid_i && (lk_family_i == FamilyV6)};
    end
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lp_valid_o == valid_hist_q[Latency])
  else $error("long-prefix result not exactly %0d clocks after its key", Latency);

  a_ipv4_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lp_valid_o && !v6_hist_q[Latency] |-> lp_res_o == '0)
  else $error("IPv4 key with a long-prefix result");

  a_lookup_perr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_perr_o.valid |-> v6_hist_q[PerrClock] &&
      ((32'(lk_perr_o.table_id) >= 32'(TblHost0) &&
        32'(lk_perr_o.table_id) < 32'(TblHost0) + HostTables &&
        32'(lk_perr_o.addr) < HostSets) ||
       (lk_perr_o.table_id == TblTernary && 32'(lk_perr_o.addr) < TernaryEntries)))
  else $error("lookup parity report without an IPv6 key or outside the tables");

  // Command and completion streams
  logic cmd_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_open_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_open_q <= 1'b1;
    end else if (cpl_valid_o && cpl_ready_i) begin
      cmd_open_q <= 1'b0;
    end
  end

  a_cmd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("command withdrawn or changed before cmd_ready_o");

  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ready_o |-> !cmd_open_q)
  else $error("engine ready with a command still open");

  a_one_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> cmd_open_q)
  else $error("completion without an open command");

  a_cpl_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ))
  else $error("completion withdrawn or changed before cpl_ready_i");

  a_cpl_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o |-> cpl_o.mark_valid == (cpl_o.status == StOk) && cpl_o.info == '0)
  else $error("completion mark or info does not match its status");

  a_eng_perr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_perr_o.valid |-> cpl_valid_o && cpl_o.status == StParity &&
      ((32'(eng_perr_o.table_id) >= 32'(TblHost0) &&
        32'(eng_perr_o.table_id) < 32'(TblHost0) + HostTables &&
        32'(eng_perr_o.addr) < HostSets) ||
       (eng_perr_o.table_id == TblTernary && 32'(eng_perr_o.addr) < TernaryEntries)))
  else $error("engine parity report without a parity completion or outside the tables");

  // Engine requesters hold until granted, and write one word at a time
  logic [HostTables:0] eng_valid;
  logic [HostTables:0] eng_write;
  logic [HostTables:0] eng_gnt;
  logic [HostTables:0] eng_waiting_q;
  logic [HostTables:0] eng_changed;
  gbl_mnt_req_t [HostTables:0] eng_req;
  gbl_mnt_req_t [HostTables:0] eng_req_q;
  logic [HostTables:0] outer_engine_gnt;

  always_comb begin
    for (int slot = 0; slot < HostTables; slot++) begin
      eng_req[slot] = eng_host_req[slot];
      eng_gnt[slot] = eng_host_gnt[slot];
    end
    eng_req[HostTables] = eng_ternary_req;
    eng_gnt[HostTables] = eng_ternary_gnt;
    for (int slot = 0; slot <= HostTables; slot++) begin
      eng_valid[slot]        = eng_req[slot].valid;
      eng_write[slot]        = eng_req[slot].valid && eng_req[slot].we;
      eng_changed[slot]      = eng_req[slot] != eng_req_q[slot];
      outer_engine_gnt[slot] = mnt_gnt_o[slot][MntEngine];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_waiting_q <= '0;
      eng_req_q     <= '0;
    end else begin
      eng_waiting_q <= eng_valid & ~eng_gnt;
      eng_req_q     <= eng_req;
    end
  end

  a_eng_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (eng_waiting_q & eng_changed) == '0)
  else $error("engine request changed before its grant");

  a_eng_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(eng_write))
  else $error("engine writes two tables at once");

  a_outer_engine_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outer_engine_gnt == '0)
  else $error("grant on the engine slot that the unit drives itself");

endmodule

bind gbl_long_prefix gbl_long_prefix_chk u_chk (.*);
