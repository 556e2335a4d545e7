// Assertions for gbl_nexthop

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
module gbl_nexthop_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    localparam int unsigned NexthopWidth = $bits(gbl_nexthop_t) + 1,
    localparam int unsigned NexthopAddrWidth = (NexthopCount > 1) ? $clog2(NexthopCount) : 1
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        ctx_valid_i,
    input gbl_lk_ctx_t                                 ctx_i,
    input logic            [1:0][         MntReqs-1:0] nh_mnt_gnt_o,
    input gbl_perr_t                                   perr_o,
    input logic                                        fifo_valid_o,
    input gbl_fifo_entry_t                             fifo_entry_o,
    input logic            [1:0]                       lk_nh_req_c0,
    input logic            [1:0][NexthopAddrWidth-1:0] lk_nh_addr_c0,
    input logic            [1:0]                       nh_arb_ram_req,
    input logic            [1:0]                       nh_arb_ram_we,
    input logic            [1:0][NexthopAddrWidth-1:0] nh_arb_ram_addr,
    input logic            [1:0][    NexthopWidth-1:0] nh_ram_rdata
);

  localparam int unsigned Latency = SramReadLatency + 2;
  localparam int unsigned CopyA = 0;
  localparam int unsigned CopyB = 1;

  logic act_c0;
  logic index_ok_c0;

  assign act_c0 = ctx_valid_i && (ctx_i.action == ActForward);
  assign index_ok_c0 = (32'(ctx_i.nh_primary) < NexthopCount) &&
      (!ctx_i.backup_valid || (32'(ctx_i.nh_backup) < NexthopCount));

  // History of inputs and reads
  // Index k holds the value of k clocks ago. It is reset with the unit, so a
  // lookup lost to a reset is never looked for at the output.
  logic        [Latency:1]            valid_hist_q;
  logic        [Latency:1]            act_hist_q;
  logic        [Latency:1]            bad_index_hist_q;
  gbl_lk_ctx_t [Latency:1]            ctx_hist_q;
  logic        [      1:0][Latency:1] req_hist_q;
  logic        [      1:0]            bad_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_hist_q     <= '0;
      act_hist_q       <= '0;
      bad_index_hist_q <= '0;
      ctx_hist_q       <= '0;
      req_hist_q       <= '0;
      bad_word_q       <= '0;
    end else begin
      valid_hist_q     <= {valid_hist_q[Latency-1:1], ctx_valid_i};
      act_hist_q       <= {act_hist_q[Latency-1:1], act_c0};
      bad_index_hist_q <= {bad_index_hist_q[Latency-1:1], act_c0 && !index_ok_c0};
      ctx_hist_q       <= {ctx_hist_q[Latency-1:1], ctx_i};
      for (int copy = 0; copy < 2; copy++) begin
        req_hist_q[copy] <= {req_hist_q[copy][Latency-1:1], lk_nh_req_c0[copy]};
        bad_word_q[copy] <= ^nh_ram_rdata[copy];
      end
    end
  end

  // The hash and forwarding index are not looked at
  /* verilator lint_off UNUSEDSIGNAL */
  gbl_lk_ctx_t ctx_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] perr_due;

  assign ctx_in = ctx_hist_q[Latency];
  assign perr_due[CopyA] = req_hist_q[CopyA][Latency] && bad_word_q[CopyA];
  assign perr_due[CopyB] = req_hist_q[CopyB][Latency] && bad_word_q[CopyB];

  // Latency, one output per input
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_valid_o == valid_hist_q[Latency]);

  a_identity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_valid_o |->
      fifo_entry_o.key_id == ctx_in.key_id && fifo_entry_o.code == ctx_in.code &&
      fifo_entry_o.match_src == ctx_in.match_src && fifo_entry_o.match_len == ctx_in.match_len);

  a_pass_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_valid_o && !act_hist_q[Latency] |->
      fifo_entry_o.action == ctx_in.action && fifo_entry_o.reason == ctx_in.reason);

  a_bad_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_valid_o && bad_index_hist_q[Latency] |->
      fifo_entry_o.action == ActTrap && fifo_entry_o.reason == RsnBadIndex);

  // Drops and traps carry no next hop
  a_no_hop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_valid_o && fifo_entry_o.action != ActForward |->
      !fifo_entry_o.direct && !fifo_entry_o.backup_valid &&
      fifo_entry_o.nh_primary == '0 && fifo_entry_o.nh_backup == '0 &&
      fifo_entry_o.hop_primary == '0 && fifo_entry_o.hop_backup == '0);

  a_no_backup_hop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_valid_o && !fifo_entry_o.backup_valid |-> fifo_entry_o.hop_backup == '0);

  // Table reads only for forward lookups with good indexes
  a_primary_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_nh_req_c0[CopyA] == (act_c0 && index_ok_c0));

  a_backup_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_nh_req_c0[CopyB] == (lk_nh_req_c0[CopyA] && ctx_i.backup_valid));

  a_primary_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_nh_req_c0[CopyA] |-> 32'(lk_nh_addr_c0[CopyA]) == 32'(ctx_i.nh_primary));

  a_backup_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_nh_req_c0[CopyB] |-> 32'(lk_nh_addr_c0[CopyB]) == 32'(ctx_i.nh_backup));

  // One access per table and clock, and the lookup's goes to the RAM. The
  // lookup asks a clock ahead of its access, and a grant comes in the access.
  logic [1:0] lk_nh_req_c1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_nh_req_c1 <= '0;
    end else begin
      lk_nh_req_c1 <= lk_nh_req_c0;
    end
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    a_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {lk_nh_req_c1[copy], nh_mnt_gnt_o[copy]}
    ));

    a_ram :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lk_nh_req_c0[copy] |->
        nh_arb_ram_req[copy] && !nh_arb_ram_we[copy] &&
        nh_arb_ram_addr[copy] == lk_nh_addr_c0[copy]);

    a_parity_trap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        perr_due[copy] |->
        perr_o.valid && fifo_entry_o.action == ActTrap && fifo_entry_o.reason == RsnParity);
  end

  // Parity reports, copy A first
  a_perr_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      perr_o.valid |->
      (perr_due[CopyA] && perr_o.table_id == TblNexthopA &&
       perr_o.addr == MntAddrWidth'(ctx_in.nh_primary)) ||
      (perr_due[CopyB] && !perr_due[CopyA] && perr_o.table_id == TblNexthopB &&
       perr_o.addr == MntAddrWidth'(ctx_in.nh_backup)));

  c_perr_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      perr_o.valid && perr_o.table_id == TblNexthopA);

  c_perr_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      perr_o.valid && perr_o.table_id == TblNexthopB);

  c_backup_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lk_nh_req_c0[CopyB]);

endmodule

bind gbl_nexthop gbl_nexthop_chk u_nexthop_chk (.*);
