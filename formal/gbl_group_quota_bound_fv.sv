// Formal harness of gbl_group_quota: a command's member passes end in time
//
// The quota unit runs the member passes of a command on a group of the formal
// build, never paused or dropped, as the sequencer runs it for a command. The
// rows that the member table returns, the next-hop words and the grants are
// free, so the proof holds for any contents, parity errors included. A held
// request is granted within the waits that gbl_port_grant proves, 49 clocks
// on the member table, whose port is chosen a clock early, and 98 on
// next-hop copy A through its share. A read returns two clocks after its
// grant. We assert that the unit is done within the bound below of its start
// for the member limit it was given, which may be any but zero. A job may
// start in any clock in which the unit is idle. With a limit of zero the
// first pass never ends, so no bound holds there.
//
// With ZeroLimit set one job starts with a member limit of zero, and we assert
// that the unit is never done: the first pass makes no read, so it never
// ends. With Paused set the pause and drop are free, as for the scan's quota unit,
// and we assert instead that the unit is quiet, with no request held, once
// the pause has lasted NexthopWait + 1 clocks.
module gbl_group_quota_bound_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned EarlyWait   = 49,
    parameter int unsigned NexthopWait = 98,
    // Longest stay of a row in each pass, and of the last write
    parameter int unsigned ReadRow     = EarlyWait + NexthopWait + 7,
    parameter int unsigned WriteRow    = 3 * EarlyWait + NexthopWait + GroupSizeWidth + 12,
    parameter int unsigned TailMax     = 3 * EarlyWait + 6,
    parameter bit          Paused      = 1'b0,
    parameter bit          ZeroLimit   = 1'b0
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        start_i,
    input logic                        clear_i,
    input logic [                 1:0] subst_i,
    input logic                        reset_counts_i,
    input logic                        overlay_i,
    input logic [  BucketPtrWidth-1:0] member_base_i,
    input logic [MemberLimitWidth-1:0] member_limit_i,
    input logic [   Log2SizeWidth-1:0] log2_size_i,
    input logic [  MemberIdxWidth-1:0] slot_i,
    input logic [                15:0] target_i,
    input logic [     WeightWidth-1:0] weight_i,
    input logic                        pause_i,
    input logic                        drop_i,
    input logic                        mem_gnt_i,
    input logic                        nh_gnt_i,
    input logic [    MntDataWidth-1:0] mem_rdata_i,
    input logic [    MntDataWidth-1:0] nh_rdata_i
);

  localparam int unsigned CountWidth = 14;
  localparam int unsigned WaitWidth = 8;

  // Start in reset, then stay out of it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Jobs on an idle unit, for any member limit but zero
  logic started_q;
  logic clear_q;
  logic done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      clear_q   <= 1'b0;
    end else if (start_i) begin
      started_q <= 1'b1;
      clear_q   <= clear_i;
    end
  end

  always_comb begin
    if (start_i) begin
      assume (u_quota.state_q == 3'd0);
      if (ZeroLimit) begin
        assume (!started_q && (member_limit_i == '0) && !clear_i);
      end else begin
        assume (member_limit_i != '0);
      end
    end
  end

  // Unit under proof
  gbl_mnt_req_t                        mem_req;
  gbl_mnt_rsp_t                        mem_rsp;
  gbl_mnt_req_t                        nh_req;
  gbl_mnt_rsp_t                        nh_rsp;
  logic                                map_clear;
  logic                                map_set;
  logic         [  MemberIdxWidth-1:0] map_slot;
  logic                                quiet;
  logic                                parity;
  logic                                slot_valid;
  logic                                any_before;
  logic                                any_after;
  logic         [MemberLimitWidth-1:0] above_count;
  gbl_perr_t                           perr;

  gbl_group_quota u_quota (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .clear_i       (clear_i),
      .pause_i       (Paused && pause_i),
      .drop_i        (Paused && drop_i),
      .subst_i       (subst_i),
      .ports_i       (1'b1),
      .reset_counts_i(reset_counts_i),
      .overlay_i     (overlay_i),
      .member_base_i (member_base_i),
      .member_limit_i(member_limit_i),
      .log2_size_i   (log2_size_i),
      .slot_i        (slot_i),
      .target_i      (target_i),
      .weight_i      (weight_i),
      .mem_req_o     (mem_req),
      .mem_gnt_i     (mem_gnt_i),
      .mem_rsp_i     (mem_rsp),
      .nh_req_o      (nh_req),
      .nh_gnt_i      (nh_gnt_i),
      .nh_rsp_i      (nh_rsp),
      .map_clear_o   (map_clear),
      .map_set_o     (map_set),
      .map_slot_o    (map_slot),
      .quiet_o       (quiet),
      .done_o        (done),
      .parity_o      (parity),
      .slot_valid_o  (slot_valid),
      .any_before_o  (any_before),
      .any_after_o   (any_after),
      .above_count_o (above_count),
      .perr_o        (perr)
  );

  logic unused_outputs;
  assign unused_outputs = ^{map_clear, map_set, map_slot, quiet, parity, slot_valid, any_before,
                            any_after, above_count, perr};

  // Table ports: free words, two clocks after the grant
  logic [1:0] mem_pipe_q;
  logic [1:0] nh_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_pipe_q <= '0;
      nh_pipe_q  <= '0;
    end else begin
      mem_pipe_q <= {mem_pipe_q[0], mem_gnt_i && mem_req.valid && !mem_req.we};
      nh_pipe_q  <= {nh_pipe_q[0], nh_gnt_i && nh_req.valid && !nh_req.we};
    end
  end

  always_comb begin
    mem_rsp        = '0;
    mem_rsp.rvalid = mem_pipe_q[1];
    mem_rsp.rdata  = mem_rdata_i;
    nh_rsp         = '0;
    nh_rsp.rvalid  = nh_pipe_q[1];
    nh_rsp.rdata   = nh_rdata_i;
  end

  // A grant only for a held request, and a held request waits less than its limit
  logic [WaitWidth-1:0] mem_wait_q;
  logic [WaitWidth-1:0] nh_wait_q;
  logic                 mem_waiting;
  logic                 nh_waiting;

  assign mem_waiting = mem_req.valid && !mem_gnt_i;
  assign nh_waiting  = nh_req.valid && !nh_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_wait_q <= '0;
      nh_wait_q  <= '0;
    end else begin
      mem_wait_q <= mem_waiting ? mem_wait_q + 1'b1 : '0;
      nh_wait_q  <= nh_waiting ? nh_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (!mem_gnt_i || mem_req.valid);
    assume (!nh_gnt_i || nh_req.valid);
    assume (!mem_waiting || (32'(mem_wait_q) < EarlyWait - 1));
    assume (!nh_waiting || (32'(nh_wait_q) < NexthopWait - 1));
  end

  // Clocks since the start, frozen at done
  logic [CountWidth-1:0] elapsed_q;
  logic [          31:0] limit;
  logic [          31:0] bound;

  assign limit = 32'(u_quota.member_limit_q);
  assign bound = clear_q ? TailMax + (EarlyWait + 2) * limit :
      ReadRow * limit + WriteRow * limit + TailMax;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
    end else if (start_i) begin
      elapsed_q <= CountWidth'(1);
    end else if (started_q && !done && (elapsed_q != '1)) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && started_q && done && !Paused && !ZeroLimit) begin
      a_quota_bound : assert (32'(elapsed_q) <= bound);
    end
  end

  // Clocks of an unbroken pause; no request is made while paused, so a held
  // request was made before the pause and has waited since
  logic [WaitWidth-1:0] paused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paused_q <= '0;
    end else if (!pause_i) begin
      paused_q <= '0;
    end else if (paused_q != '1) begin
      paused_q <= paused_q + 1'b1;
    end
  end

  if (ZeroLimit) begin : g_zero
    always_comb begin
      if (rst_ni && !started_q) begin
        h_zero_before :
        assert ((u_quota.state_q == 3'd0) && !u_quota.u_fetch.rd_out_q &&
            !u_quota.u_fetch.row_valid_q && !u_quota.u_fetch.item_valid_q &&
            !u_quota.u_fetch.item_wait_q);
      end
      if (rst_ni && started_q) begin
        a_zero_never_done : assert (!done);
        h_zero_walk :
        assert ((u_quota.state_q == 3'd1) && (u_quota.u_fetch.rd_left_q == '0) &&
            !u_quota.u_fetch.rd_out_q && !u_quota.u_fetch.row_valid_q &&
            !u_quota.u_fetch.item_valid_q && !u_quota.u_fetch.item_wait_q);
      end
    end
  end

  if (Paused) begin : g_paused
    always_comb begin
      if (rst_ni) begin
        a_quiet : assert ((32'(paused_q) <= NexthopWait) || quiet);
        h_mem_paused :
        assert (!u_quota.u_fetch.mem_req_q.valid || (paused_q == '0) ||
            (32'(mem_wait_q) + 1 >= 32'(paused_q)));
        h_nh_paused :
        assert (!u_quota.u_fetch.nh_req_q.valid || (paused_q == '0) ||
            (32'(nh_wait_q) + 1 >= 32'(paused_q)));
        h_mem_wait : assert (32'(mem_wait_q) <= EarlyWait - 1);
        h_nh_wait : assert (32'(nh_wait_q) <= NexthopWait - 1);
      end
    end
  end

  // Induction helpers
  //
  // Rest is an upper bound on the clocks left until done, taken from the
  // state: the remaining grant waits, the reads in flight, the next row's
  // path through the fetch, a longest stay for every row not yet taken and
  // the last write. It falls by at least one in every clock.
  localparam logic [2:0] QuotaIdle = 3'd0;
  localparam logic [2:0] QuotaRead = 3'd1;
  localparam logic [2:0] QuotaWrite = 3'd2;
  localparam logic [2:0] QuotaLast = 3'd3;
  localparam logic [2:0] QuotaClear = 3'd4;
  localparam logic [2:0] QuotaFinish = 3'd5;
  localparam logic [1:0] StepTake = 2'd0;
  localparam logic [1:0] StepDivide = 2'd1;
  localparam logic [1:0] StepWrite = 2'd2;
  localparam int unsigned DivideMax = GroupSizeWidth + 1;

  logic [ 2:0] state;
  logic [ 1:0] step;
  logic [31:0] items_left;
  logic [31:0] reads_left;
  logic [31:0] clears_left;
  logic [31:0] steps_left;
  logic        mem_valid;
  logic        mem_read;
  logic        wr_pend;
  logic        read_out;
  logic        row_valid;
  logic        item_valid;
  logic        item_wait;
  logic        nh_valid;
  logic [ 1:0] nh_out;
  logic        held_valid;
  logic        stop;
  logic [31:0] in_pipe;
  logic [31:0] mem_free;
  logic [31:0] nh_free;
  logic [31:0] read_free;
  logic [31:0] item_at;
  logic [31:0] write_clear;
  logic [31:0] take_at;
  logic [31:0] last_rest;
  logic [31:0] rest;

  assign state       = u_quota.state_q;
  assign step        = u_quota.step_q;
  assign items_left  = 32'(u_quota.items_left_q);
  assign reads_left  = 32'(u_quota.u_fetch.rd_left_q);
  assign clears_left = 32'(u_quota.clear_left_q);
  assign steps_left  = 32'(u_quota.u_divider.steps_left_q);
  assign mem_valid   = u_quota.u_fetch.mem_req_q.valid;
  assign mem_read    = mem_valid && !u_quota.u_fetch.mem_req_q.we;
  assign wr_pend     = u_quota.u_fetch.wr_pend_q;
  assign read_out    = u_quota.u_fetch.rd_out_q;
  assign row_valid   = u_quota.u_fetch.row_valid_q;
  assign item_valid  = u_quota.u_fetch.item_valid_q;
  assign item_wait   = u_quota.u_fetch.item_wait_q;
  assign nh_valid    = u_quota.u_fetch.nh_req_q.valid;
  assign nh_out      = u_quota.u_fetch.nh_out_q;
  assign held_valid  = u_quota.held_valid_q;
  assign stop        = u_quota.stop_after_read;
  assign in_pipe     = 32'(item_valid || item_wait) + 32'(row_valid) + 32'(read_out);

  always_comb begin
    mem_free    = mem_valid ? EarlyWait - 1 - 32'(mem_wait_q) : 0;
    nh_free     = nh_valid ? NexthopWait - 1 - 32'(nh_wait_q) : 0;
    write_clear = wr_pend ? mem_free + 1 : 0;
    read_free   = wr_pend ? mem_free + EarlyWait : mem_free;

    // Next item: its next-hop read, its row, its member read, or a read not yet made
    if (item_valid) item_at = 0;
    else if (item_wait) item_at = nh_valid ? nh_free + 3 : (nh_out[1] ? 1 : 2);
    else if (row_valid) item_at = NexthopWait + 3;
    else if (read_out) begin
      if (mem_pipe_q[1]) item_at = NexthopWait + 4;
      else if (mem_pipe_q[0]) item_at = NexthopWait + 5;
      else item_at = mem_free + NexthopWait + 6;
    end else item_at = read_free + EarlyWait + NexthopWait + 6;
    take_at = (item_at > write_clear) ? item_at : write_clear;

    // Last row write and the port's last grant
    if (held_valid) last_rest = wr_pend ? mem_free + 2 * EarlyWait + 3 : mem_free + EarlyWait + 3;
    else if (wr_pend) last_rest = mem_free + EarlyWait + 2;
    else last_rest = mem_valid ? mem_free + 2 : 1;

    rest = 0;
    case (state)
      QuotaRead: rest = item_at + ReadRow * (items_left - 1) + WriteRow * limit + TailMax;
      QuotaWrite: begin
        if (stop) rest = 1;
        else if (step == StepTake)
          rest = take_at + DivideMax + 2 + WriteRow * (items_left - 1) + TailMax;
        else if (step == StepDivide) rest = steps_left + 2 + WriteRow * items_left + TailMax;
        else rest = 1 + WriteRow * items_left + TailMax;
      end
      QuotaLast: rest = last_rest;
      QuotaClear:
      rest = clears_left * (EarlyWait + 2) +
          (wr_pend ? mem_free + EarlyWait + 2 : (mem_valid ? mem_free + 2 : 1));
      default: ;
    endcase
  end

  always_comb begin
    if (rst_ni && !Paused && !ZeroLimit) begin
      // Job
      h_state :
      assert (state inside {QuotaIdle, QuotaRead, QuotaWrite, QuotaLast, QuotaClear, QuotaFinish});
      h_step : assert (step inside {StepTake, StepDivide, StepWrite});
      h_step_take : assert ((state == QuotaWrite) || (step == StepTake));
      h_started : assert (started_q || (state == QuotaIdle));
      h_limit : assert (!started_q || (limit != 0));
      h_clear : assert (!(state inside {QuotaRead, QuotaWrite, QuotaLast}) || !clear_q);
      h_clear_state : assert ((state != QuotaClear) || clear_q);
      h_clears : assert (clears_left <= limit);
      h_elapsed : assert (!started_q || (state == QuotaIdle) || (elapsed_q != '0));
      h_rest :
      assert (!started_q || (state inside {QuotaIdle, QuotaFinish}) ||
          (32'(elapsed_q) + rest <= bound));

      // Member port and fetch
      h_mem_wait : assert (32'(mem_wait_q) <= EarlyWait - 1);
      h_mem_wait_idle : assert (mem_valid || (mem_wait_q == '0));
      h_nh_wait : assert (32'(nh_wait_q) <= NexthopWait - 1);
      h_nh_wait_idle : assert (nh_valid || (nh_wait_q == '0));
      h_read_flight :
      assert ((32'(mem_read) + 32'(mem_pipe_q[0]) + 32'(mem_pipe_q[1])) == 32'(read_out));
      h_read_row : assert (!(read_out && row_valid));
      h_nh_pipe : assert (nh_pipe_q == nh_out);
      h_nh_flight : assert ((32'(nh_valid) + 32'(nh_out[0]) + 32'(nh_out[1])) == 32'(item_wait));
      h_item : assert (!(item_valid && item_wait));
      h_nh_write : assert (!nh_valid || !u_quota.u_fetch.nh_req_q.we);
      h_items :
      assert (!(state inside {QuotaRead, QuotaWrite}) || (items_left == reads_left + in_pipe));
      h_items_left : assert (!(state inside {QuotaRead, QuotaWrite}) || (items_left <= limit));
      h_items_open :
      assert (!((state == QuotaRead) || ((state == QuotaWrite) && (step == StepTake))) ||
          (items_left != 0));
      h_quiet_clear : assert ((state != QuotaClear) || ((in_pipe == 0) && !nh_valid));
      h_quiet_last : assert ((state != QuotaLast) || ((in_pipe == 0) && !mem_read && !nh_valid));
      h_quiet_idle :
      assert (!(state inside {QuotaIdle, QuotaFinish}) ||
          ((in_pipe == 0) && !mem_valid && !wr_pend && !nh_valid));
      h_quiet_stop :
      assert (!((state == QuotaWrite) && stop) || ((in_pipe == 0) && !mem_valid && !wr_pend &&
          !nh_valid && (step == StepTake) && !held_valid));
      h_step_pend : assert ((step == StepTake) || !wr_pend);
      h_divide : assert ((step != StepDivide) || (steps_left <= GroupSizeWidth));
      h_held : assert ((state inside {QuotaWrite, QuotaLast}) || !held_valid);
      h_read_pass :
      assert ((state != QuotaRead) || (!wr_pend && !held_valid &&
          !(mem_valid && u_quota.u_fetch.mem_req_q.we)));
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_quota_done : cover (started_q && done && !clear_q && (limit == 32'd2));
    end
  end

endmodule
