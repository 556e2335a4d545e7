// Formal harness of gbl_group_bucket: a bucket pass ends in time
//
// One bucket pass in the mode Mode runs on a group of the formal build, of
// any size the unit can be given, legal or not. The words that the bucket
// and member tables return, the quota map's inputs and the grants are free,
// so the proof holds for any table contents, parity errors included, and for
// any below-quota map, which may even change during the pass. A held request
// is granted within the waits that gbl_port_grant proves: 48 clocks on the
// bucket table and 49 on the member table, whose port is chosen a clock
// early. A read returns two clocks after its grant. We
// assert that the unit reports each pass done within PerBucket clocks for
// each bucket of the group plus DrainMax clocks of its start. A pass may
// start in any clock in which the unit is idle, so the proof also covers a
// pass that follows an earlier one.
//
// With Mode 4 the unit runs aging visits instead, with the activity table's
// words, the lookups' hits, the time and the scan's map inputs free as well,
// and we assert that a visit is done within ScanBound clocks. A hit hides a
// move or a mark from the port in its clock, which the lookup holds anyway,
// so we let a hit come only in a clock without a grant on that level's
// tables and count every clock in which a request is held towards its wait.
module gbl_group_bound_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter logic        [2:0] Mode      = 3'd3,
    parameter int unsigned       GrantWait = 48,
    parameter int unsigned       EarlyWait = GrantWait + 1,
    // Longest stay of one bucket in the decision stage, and of the drain
    parameter int unsigned       PerBucket = 3 * GrantWait + 3 * EarlyWait + 10,
    parameter int unsigned       DrainMax  = 2 * GrantWait + 3 * EarlyWait + 8,
    // Two reads, two member lookups, a withdrawn move and its repair, two row writes
    parameter int unsigned       ScanBound = 3 * GrantWait + 6 * EarlyWait + 30
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            start_i,
    input logic                            overlay_i,
    input logic     [  BucketPtrWidth-1:0] bucket_base_i,
    input logic     [   Log2SizeWidth-1:0] log2_size_i,
    input logic     [  BucketPtrWidth-1:0] member_base_i,
    input logic     [  MemberIdxWidth-1:0] slot_i,
    input logic                            cmd_map_clear_i,
    input logic                            cmd_map_set_i,
    input logic     [  MemberIdxWidth-1:0] cmd_map_slot_i,
    input logic                            cmd_above_load_i,
    input logic     [MemberLimitWidth-1:0] cmd_above_count_i,
    input logic                            scan_map_level_i,
    input logic                            scan_map_clear_i,
    input logic                            scan_map_set_i,
    input logic     [  MemberIdxWidth-1:0] scan_map_slot_i,
    input logic                            scan_above_load_i,
    input logic     [MemberLimitWidth-1:0] scan_above_count_i,
    input logic                            map_copy_i,
    input logic                            map_copy_level_i,
    input logic     [    ActTimeWidth-1:0] act_time_i,
    input logic     [    ActTimeWidth-1:0] idle_period_i,
    input gbl_hit_t                        ovl_hit_i,
    input gbl_hit_t                        und_hit_i,
    input logic                            bkt_gnt_i,
    input logic                            act_gnt_i,
    input logic                            mem_gnt_i,
    input logic     [    MntDataWidth-1:0] bkt_rdata_i,
    input logic     [    MntDataWidth-1:0] act_rdata_i,
    input logic     [    MntDataWidth-1:0] mem_rdata_i
);

  localparam bit Scan = (Mode == 3'd4);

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

  // Passes of any size the unit can be given, each started on an idle unit
  logic started_q;
  logic done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (start_i) begin
      started_q <= 1'b1;
    end
  end

  always_comb begin
    if (start_i) begin
      assume (u_bucket.state_q == 4'd0);
    end
  end

  // Unit under proof
  logic         [1:0] above_any;
  gbl_mnt_req_t       bkt_req;
  gbl_mnt_rsp_t       bkt_rsp;
  gbl_mnt_req_t       act_req;
  gbl_mnt_rsp_t       act_rsp;
  gbl_mnt_req_t       mem_req;
  gbl_mnt_rsp_t       mem_rsp;
  gbl_perr_t          perr;

  gbl_group_bucket u_bucket (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .mode_i            (Mode),
      .overlay_i         (overlay_i),
      .bucket_base_i     (bucket_base_i),
      .log2_size_i       (log2_size_i),
      .member_base_i     (member_base_i),
      .slot_i            (slot_i),
      .act_time_i        (act_time_i),
      .idle_period_i     (idle_period_i),
      .ovl_hit_i         (Scan ? ovl_hit_i : '0),
      .und_hit_i         (Scan ? und_hit_i : '0),
      .cmd_map_clear_i   (cmd_map_clear_i),
      .cmd_map_set_i     (cmd_map_set_i),
      .cmd_map_slot_i    (cmd_map_slot_i),
      .cmd_above_load_i  (cmd_above_load_i),
      .cmd_above_count_i (cmd_above_count_i),
      .scan_map_level_i  (scan_map_level_i),
      .scan_map_clear_i  (Scan && scan_map_clear_i),
      .scan_map_set_i    (Scan && scan_map_set_i),
      .scan_map_slot_i   (scan_map_slot_i),
      .scan_above_load_i (Scan && scan_above_load_i),
      .scan_above_count_i(scan_above_count_i),
      .map_copy_i        (Scan && map_copy_i),
      .map_copy_level_i  (map_copy_level_i),
      .above_any_o       (above_any),
      .bkt_req_o         (bkt_req),
      .bkt_gnt_i         (bkt_gnt_i),
      .bkt_rsp_i         (bkt_rsp),
      .act_req_o         (act_req),
      .act_gnt_i         (Scan && act_gnt_i),
      .act_rsp_i         (act_rsp),
      .mem_req_o         (mem_req),
      .mem_gnt_i         (mem_gnt_i),
      .mem_rsp_i         (mem_rsp),
      .done_o            (done),
      .perr_o            (perr)
  );

  logic unused_outputs;
  assign unused_outputs = ^{above_any, perr};

  // Table ports: free words, two clocks after the grant
  logic bkt_c1_q;
  logic bkt_c2_q;
  logic act_c1_q;
  logic act_c2_q;
  logic mem_c1_q;
  logic mem_c2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkt_c1_q <= 1'b0;
      bkt_c2_q <= 1'b0;
      act_c1_q <= 1'b0;
      act_c2_q <= 1'b0;
      mem_c1_q <= 1'b0;
      mem_c2_q <= 1'b0;
    end else begin
      bkt_c1_q <= bkt_gnt_i && bkt_req.valid && !bkt_req.we;
      bkt_c2_q <= bkt_c1_q;
      act_c1_q <= Scan && act_gnt_i && act_req.valid && !act_req.we;
      act_c2_q <= act_c1_q;
      mem_c1_q <= mem_gnt_i && mem_req.valid && !mem_req.we;
      mem_c2_q <= mem_c1_q;
    end
  end

  always_comb begin
    bkt_rsp        = '0;
    bkt_rsp.rvalid = bkt_c2_q;
    bkt_rsp.rdata  = bkt_rdata_i;
    mem_rsp        = '0;
    mem_rsp.rvalid = mem_c2_q;
    mem_rsp.rdata  = mem_rdata_i;
    act_rsp        = '0;
    act_rsp.rvalid = act_c2_q;
    act_rsp.rdata  = act_rdata_i;
  end

  // A grant only for a held request, and a held request waits less than its limit
  logic     [WaitWidth-1:0] bkt_wait_q;
  logic     [WaitWidth-1:0] act_wait_q;
  logic     [WaitWidth-1:0] mem_wait_q;
  logic                     bkt_waiting;
  logic                     act_waiting;
  logic                     mem_waiting;
  gbl_hit_t                 level_hit;

  assign bkt_waiting = u_bucket.u_bucket_port.bkt_req_q.valid && !bkt_gnt_i;
  assign act_waiting = u_bucket.u_activity_port.act_req_q.valid && !act_gnt_i;
  assign mem_waiting = mem_req.valid && !mem_gnt_i;
  assign level_hit   = u_bucket.overlay_q ? ovl_hit_i : und_hit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkt_wait_q <= '0;
      act_wait_q <= '0;
      mem_wait_q <= '0;
    end else begin
      bkt_wait_q <= bkt_waiting ? bkt_wait_q + 1'b1 : '0;
      act_wait_q <= act_waiting ? act_wait_q + 1'b1 : '0;
      mem_wait_q <= mem_waiting ? mem_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (!bkt_gnt_i || bkt_req.valid);
    assume (!act_gnt_i || act_req.valid);
    assume (!mem_gnt_i || mem_req.valid);
    assume (!bkt_waiting || (32'(bkt_wait_q) < GrantWait - 1));
    assume (!act_waiting || (32'(act_wait_q) < GrantWait - 1));
    assume (!mem_waiting || (32'(mem_wait_q) < EarlyWait - 1));
    assume (!level_hit.valid || (!bkt_gnt_i && !act_gnt_i));
  end

  // Clocks since the start, frozen at done
  logic [CountWidth-1:0] elapsed_q;
  logic [          31:0] size;

  assign size = 32'(u_bucket.size_q);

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
    if (rst_ni && started_q && done) begin
      if (Scan) begin
        a_visit_bound : assert (32'(elapsed_q) <= ScanBound);
      end else begin
        a_pass_bound : assert (32'(elapsed_q) <= PerBucket * size + DrainMax);
      end
    end
  end

  // A pass that ends, one of the largest size, and a visit that moved its bucket
  always_comb begin
    if (rst_ni) begin
      c_pass_done : cover (started_q && done);
      if (Scan) begin
        c_visit_commit : cover (started_q && done && u_bucket.scan_moved_q);
      end else begin
        c_pass_large : cover (started_q && done && (size == 32'd16));
      end
    end
  end

  // Induction helpers
  //
  // Rest is an upper bound on the clocks left until done, taken from the
  // state: each request's remaining grant wait, the reads in flight, the
  // member lookup's steps, a longest stay for every bucket not yet decided
  // and the drain. It falls by at least one in every clock, so elapsed plus
  // Rest never grows, which makes the bound inductive.
  localparam logic [3:0] StateIdle = 4'd0;
  localparam logic [3:0] StateNext = 4'd1;
  localparam logic [3:0] StateCursor = 4'd2;
  localparam logic [3:0] StateBackup = 4'd3;
  localparam logic [3:0] StateDrain = 4'd4;
  localparam logic [3:0] StateDone = 4'd11;
  localparam logic [1:0] LookupIdle = 2'd0;
  localparam logic [1:0] LookupRow = 2'd1;
  localparam logic [1:0] LookupAlt = 2'd2;
  localparam int unsigned LookupMax = 3 * EarlyWait + 7;

  logic [ 3:0] state;
  logic [ 1:0] lookup;
  logic        reads;
  logic [31:0] decided;
  logic [31:0] buffered;
  logic [31:0] flight;
  logic [31:0] read_next;
  logic        bkt_valid;
  logic        bkt_read;
  logic        bkt_write;
  logic [ 1:0] bkt_pipe;
  logic        bkt_pend;
  logic        mem_valid;
  logic        mem_read;
  logic [ 1:0] mem_pipe;
  logic        mem_pend;
  logic        issued;
  logic        dirty;
  logic [31:0] bkt_free;
  logic [31:0] mem_free;
  logic [31:0] head_at;
  logic [31:0] bkt_ready;
  logic [31:0] mem_ready;
  logic [31:0] ready_at;
  logic [31:0] lookup_rest;
  logic [31:0] bkt_drain;
  logic [31:0] mem_drain;
  logic [31:0] drain_rest;
  logic [31:0] rest;
  logic        lookup_due;

  assign state = u_bucket.state_q;
  assign lookup = u_bucket.u_member_port.lookup_q;
  assign reads = (Mode == 3'd2) || (Mode == 3'd3);
  assign decided = 32'(u_bucket.proc_offset_q);
  assign buffered = 32'(u_bucket.u_bucket_port.buf_count_q);
  assign flight = 32'(u_bucket.u_bucket_port.in_flight_q);
  assign read_next = 32'(u_bucket.u_bucket_port.rd_offset_q);
  assign bkt_valid = u_bucket.u_bucket_port.bkt_req_q.valid;
  assign bkt_read = bkt_valid && !u_bucket.u_bucket_port.bkt_req_q.we;
  assign bkt_write = bkt_valid && u_bucket.u_bucket_port.bkt_req_q.we;
  assign bkt_pipe = u_bucket.u_bucket_port.bkt_rd_pipe_q;
  assign bkt_pend = u_bucket.u_bucket_port.bkt_wr_pend_q;
  assign mem_valid = u_bucket.u_member_port.mem_req_q.valid;
  assign mem_read = mem_valid && !u_bucket.u_member_port.mem_req_q.we;
  assign mem_pipe = u_bucket.u_member_port.mem_rd_pipe_q;
  assign mem_pend = u_bucket.u_member_port.mem_wr_pend_q;
  assign issued = u_bucket.u_member_port.lookup_issued_q;
  assign dirty = u_bucket.cur_valid_q && u_bucket.cur_dirty_q;

  // The head bucket may still need a member lookup: for a primary while no
  // cursor member is held, or for a backup
  assign lookup_due = !u_bucket.head_valid ||
      (u_bucket.needs_primary ? !u_bucket.cur_valid_q : u_bucket.needs_backup);

  always_comb begin
    // Clock in which each port can take its next request
    bkt_free = bkt_valid ? GrantWait - 1 - 32'(bkt_wait_q) : 0;
    mem_free = mem_valid ? EarlyWait - 1 - 32'(mem_wait_q) : 0;

    // Head word in the buffer, oldest read first, a pending write ahead of a new read
    if (!reads || (buffered != 0)) head_at = 0;
    else if (bkt_pipe[1]) head_at = 1;
    else if (bkt_pipe[0]) head_at = 2;
    else if (bkt_read) head_at = bkt_free + 3;
    else head_at = bkt_free + (bkt_pend ? GrantWait : 0) + GrantWait + 3;
    bkt_ready = bkt_pend ? bkt_free + 1 : 0;
    if (head_at > bkt_ready) bkt_ready = head_at;
    mem_ready = mem_pend ? mem_free + 1 : 0;
    ready_at  = (bkt_ready > mem_ready) ? bkt_ready : mem_ready;

    // Member lookup: a row read, then its backup's row
    if (lookup == LookupIdle) lookup_rest = 0;
    else if (!issued) lookup_rest = mem_free + EarlyWait + 3;
    else if (mem_pipe[1]) lookup_rest = 1;
    else if (mem_pipe[0]) lookup_rest = 2;
    else lookup_rest = mem_free + 3;
    if (lookup == LookupRow) lookup_rest = lookup_rest + EarlyWait + 3;

    // Drain: the last bucket write, a row write pending and the cursor's row
    bkt_drain = bkt_pend ? bkt_free + GrantWait + 1 : (bkt_write ? bkt_free + 1 : 0);
    if (bkt_read && (bkt_free + 3 > bkt_drain)) bkt_drain = bkt_free + 3;
    if (bkt_pipe[0] && (bkt_drain < 2)) bkt_drain = 2;
    if (bkt_pipe[1] && (bkt_drain < 1)) bkt_drain = 1;
    mem_drain = (mem_pend ? mem_free + EarlyWait + 1 : (mem_valid ? mem_free + 1 : 0)) +
        (dirty ? EarlyWait + 2 : 0);
    drain_rest = ((bkt_drain > mem_drain) ? bkt_drain : mem_drain) + 1;

    rest = 0;
    case (state)
      StateNext: begin
        if (decided == size) rest = drain_rest + 1;
        else
          rest = ready_at + (lookup_due ? LookupMax : 0) + PerBucket * (size - decided - 1) + DrainMax;
      end
      StateCursor: begin
        rest = lookup_rest + 1 + PerBucket * (size - decided - 1) + DrainMax;
      end
      StateBackup: begin
        rest = lookup_rest + PerBucket * (size - decided - 1) + DrainMax;
      end
      StateDrain: begin
        rest = drain_rest;
      end
      default: ;
    endcase
  end

  always_comb begin
    if (rst_ni && !Scan) begin
      // Job
      h_state :
      assert (state inside {StateIdle, StateNext, StateCursor, StateBackup, StateDrain, StateDone});
      h_started : assert (started_q || (state == StateIdle));
      h_mode : assert (!started_q || (u_bucket.mode_q == Mode));
      h_size : assert (!started_q || (size inside {32'd0, 32'd1, 32'd2, 32'd4, 32'd8, 32'd16}));
      h_decided : assert (decided <= size);
      h_elapsed : assert (!started_q || (state == StateIdle) || (elapsed_q != '0));
      h_rest :
      assert (!started_q || (state inside {StateIdle, StateDone}) ||
          (32'(elapsed_q) + rest <= PerBucket * size + DrainMax));
      h_lookup_open : assert (!(state inside {StateCursor, StateBackup}) || (decided < size));
      h_pass_end :
      assert (!(state inside {StateDrain, StateDone}) || (decided == size) || (Mode == 3'd2));
      h_moves :
      assert (!u_bucket.u_bucket_port.bkt_move_q && !u_bucket.u_bucket_port.bkt_wr_move_q);
      h_aging :
      assert (!u_bucket.scan_rd_want_q && !u_bucket.act_busy &&
          !u_bucket.u_activity_port.act_req_q.valid);

      // Bucket port and read stream
      h_bkt_wait : assert (32'(bkt_wait_q) <= GrantWait - 1);
      h_bkt_wait_idle : assert (bkt_valid || (bkt_wait_q == '0));
      h_read_count : assert (!reads || (read_next == decided + buffered + flight));
      h_read_end : assert (!reads || (read_next <= (started_q ? size : 0)));
      h_buffer_room : assert (buffered + flight <= 4);
      h_flight : assert (flight == 32'(bkt_read) + 32'(bkt_pipe[0]) + 32'(bkt_pipe[1]));
      h_buffer_tail :
      assert (u_bucket.u_bucket_port.buf_tail_q ==
          u_bucket.u_bucket_port.buf_head_q + 2'(buffered));
      h_no_reads : assert (reads || ((flight == 0) && (buffered == 0)));
      h_head_held :
      assert (!(state inside {StateCursor, StateBackup}) || !reads || (buffered != 0));
      h_quiet : assert (!(state inside {StateCursor, StateBackup}) || (!bkt_pend && !mem_pend));
      h_idle_port :
      assert (!(state inside {StateIdle, StateDone}) || (!bkt_pend && !bkt_valid &&
          (flight == 0) && !mem_pend && !mem_valid && (mem_pipe == '0) &&
          (lookup == LookupIdle) && !dirty));

      // Member port and lookup
      h_mem_wait : assert (32'(mem_wait_q) <= EarlyWait - 1);
      h_mem_wait_idle : assert (mem_valid || (mem_wait_q == '0));
      h_lookup_state : assert (lookup inside {LookupIdle, LookupRow, LookupAlt});
      h_lookup_owner : assert ((lookup == LookupIdle) || (state inside {StateCursor, StateBackup}));
      h_lookup_cursor :
      assert ((state != StateCursor) || (u_bucket.needs_primary && !u_bucket.cur_valid_q));
      h_lookup_backup :
      assert ((state != StateBackup) || (!u_bucket.needs_primary && u_bucket.needs_backup));
      h_lookup_done :
      assert (!((state == StateCursor) && (lookup == LookupIdle)) ||
          u_bucket.u_member_port.lookup_busy_q);
      h_lookup_port :
      assert (!((lookup != LookupIdle) && issued) ||
          !(mem_valid && u_bucket.u_member_port.mem_req_q.we));
      h_lookup_flight :
      assert ((32'(mem_read) + 32'(mem_pipe[0]) + 32'(mem_pipe[1])) ==
          (((lookup != LookupIdle) && issued) ? 1 : 0));
    end
  end

  // Induction helpers of an aging visit
  //
  // The visit reads its activity entry and its bucket, looks up the primary's
  // row and the target's, writes the bucket and the activity mark, and after
  // a move writes the two members' rows. A move withdrawn by a hit may leave a
  // backup repair to write in its place. Its rest is built as the pass's is.
  if (Scan) begin : g_scan
    localparam logic [3:0] ScanRead = 4'd5;
    localparam logic [3:0] ScanPrimary = 4'd6;
    localparam logic [3:0] ScanTarget = 4'd7;
    localparam logic [3:0] ScanWrite = 4'd8;
    localparam logic [3:0] CommitOld = 4'd9;
    localparam logic [3:0] CommitNew = 4'd10;
    localparam int unsigned LookupStep = 2 * EarlyWait + 7;
    localparam int unsigned WriteMax = 2 * GrantWait + 4;

    logic               act_held;
    logic               act_read;
    logic               act_write;
    logic        [ 1:0] act_pipe;
    logic               act_pend;
    logic               act_back;
    logic               bkt_back;
    logic               bkt_move;
    logic        [31:0] act_free;
    logic        [31:0] act_read_at;
    logic        [31:0] bkt_read_at;
    logic        [31:0] read_at;
    logic        [31:0] bkt_write_rest;
    logic        [31:0] act_write_rest;
    logic        [31:0] write_rest;
    logic        [31:0] mem_chain;
    logic        [31:0] visit_rest;
    gbl_bucket_t        scan_old;

    assign act_held = u_bucket.u_activity_port.act_req_q.valid;
    assign act_read = act_held && !u_bucket.u_activity_port.act_req_q.we;
    assign act_write = act_held && u_bucket.u_activity_port.act_req_q.we;
    assign act_pipe = u_bucket.u_activity_port.act_rd_pipe_q;
    assign act_pend = u_bucket.u_activity_port.act_wr_pend_q;
    assign act_back = u_bucket.u_activity_port.act_back_q;
    assign bkt_back = u_bucket.bkt_back_q;
    assign bkt_move  = (bkt_pend && u_bucket.u_bucket_port.bkt_wr_move_q) ||
        (bkt_write && u_bucket.u_bucket_port.bkt_move_q);
    assign scan_old = gbl_bucket_t'(u_bucket.scan_word_q[$bits(gbl_bucket_t)-1:0]);

    always_comb begin
      act_free = act_held ? GrantWait - 1 - 32'(act_wait_q) : 0;

      // The two reads
      if (act_back) act_read_at = 0;
      else if (act_pipe[1]) act_read_at = 1;
      else if (act_pipe[0]) act_read_at = 2;
      else if (act_read) act_read_at = act_free + 3;
      else act_read_at = act_free + GrantWait + 3;
      if (bkt_back) bkt_read_at = 0;
      else if (bkt_pipe[1]) bkt_read_at = 1;
      else if (bkt_pipe[0]) bkt_read_at = 2;
      else if (bkt_read) bkt_read_at = bkt_free + 3;
      else bkt_read_at = bkt_free + GrantWait + 3;
      read_at = (act_read_at > bkt_read_at) ? act_read_at : bkt_read_at;

      // The bucket write, a repair after a withdrawn move, and the mark
      bkt_write_rest = bkt_pend ? bkt_free + GrantWait + 1 : (bkt_write ? bkt_free + 1 : 0);
      if (bkt_move) bkt_write_rest = bkt_write_rest + GrantWait + 2;
      act_write_rest = act_pend ? act_free + GrantWait + 1 : (act_write ? act_free + 1 : 0);
      write_rest = (bkt_write_rest > act_write_rest) ? bkt_write_rest : act_write_rest;

      // Row writes still to come after the bucket's, and the last grant
      mem_chain = mem_pend ? mem_free + EarlyWait + 1 : (mem_valid ? mem_free + 1 : 0);

      visit_rest = 0;
      case (state)
        ScanRead: visit_rest = read_at + 1 + 2 * LookupStep + WriteMax + 2 * EarlyWait + 6;
        ScanPrimary: visit_rest = lookup_rest + 1 + LookupStep + WriteMax + 2 * EarlyWait + 6;
        ScanTarget: visit_rest = lookup_rest + 1 + WriteMax + 2 * EarlyWait + 6;
        ScanWrite: visit_rest = write_rest + 1 + mem_chain + 2 * EarlyWait + 5;
        CommitOld: visit_rest = mem_chain + 2 * EarlyWait + 5;
        CommitNew: visit_rest = mem_chain + EarlyWait + 3;
        StateDrain: visit_rest = mem_chain + 1;
        default: ;
      endcase
    end

    always_comb begin
      if (rst_ni) begin
        h_state :
        assert (state inside {StateIdle, StateDrain, StateDone, ScanRead, ScanPrimary, ScanTarget,
            ScanWrite, CommitOld, CommitNew});
        h_started : assert (started_q || (state == StateIdle));
        h_mode : assert (!started_q || (u_bucket.mode_q == Mode));
        h_size : assert (!started_q || (size == 32'd1));
        h_elapsed : assert (!started_q || (state == StateIdle) || (elapsed_q != '0));
        h_rest :
        assert (!started_q || (state inside {StateIdle, StateDone}) ||
            (32'(elapsed_q) + visit_rest <= ScanBound));

        // Ports
        h_bkt_wait : assert (32'(bkt_wait_q) <= GrantWait - 1);
        h_act_wait : assert (32'(act_wait_q) <= GrantWait - 1);
        h_mem_wait : assert (32'(mem_wait_q) <= EarlyWait - 1);
        h_mem_wait_idle : assert (mem_valid || (mem_wait_q == '0));
        h_bkt_pipe : assert (bkt_pipe == {bkt_c2_q, bkt_c1_q});
        h_act_pipe : assert (act_pipe == {act_c2_q, act_c1_q});
        h_stream : assert ((buffered == 0) && (flight == 0));
        h_bkt_read_phase :
        assert ((state == ScanRead) || (!bkt_read && (bkt_pipe == '0) && !u_bucket.scan_rd_want_q));
        h_act_read_phase :
        assert ((state == ScanRead) || (!act_read && (act_pipe == '0) &&
            !u_bucket.u_activity_port.act_rd_want_q));
        h_reads_one :
        assert ((state != ScanRead) || (((32'(bkt_read) + 32'(bkt_pipe[0]) + 32'(bkt_pipe[1]) +
            32'(u_bucket.scan_rd_want_q) + 32'(bkt_back)) == 1) &&
            ((32'(act_read) + 32'(act_pipe[0]) + 32'(act_pipe[1]) +
            32'(u_bucket.u_activity_port.act_rd_want_q) + 32'(act_back)) == 1)));
        h_read_writes :
        assert (!(state inside {StateIdle, ScanRead, ScanPrimary, ScanTarget}) ||
            (!bkt_pend && !bkt_write && !act_pend && !act_write));
        h_read_mem :
        assert (!(state inside {StateIdle, ScanRead, ScanWrite, StateDone}) || (!mem_pend &&
            !mem_valid && (mem_pipe == '0) && (lookup == LookupIdle)));
        h_lookup_owner :
        assert ((lookup == LookupIdle) || (state inside {ScanPrimary, ScanTarget}));
        h_lookup_flight :
        assert ((32'(mem_read) + 32'(mem_pipe[0]) + 32'(mem_pipe[1])) ==
            (((lookup != LookupIdle) && issued) ? 1 : 0));
        h_lookup_port :
        assert (!(state inside {ScanPrimary, ScanTarget}) || (!mem_pend &&
            !(mem_valid && u_bucket.u_member_port.mem_req_q.we)));
        h_lookup_done :
        assert (!((state inside {ScanPrimary, ScanTarget}) && (lookup == LookupIdle)) ||
            u_bucket.u_member_port.lookup_busy_q);
        h_primary : assert ((state != ScanPrimary) || scan_old.primary.valid);
        h_after_reads :
        assert ((state inside {StateIdle, ScanRead}) || !started_q || (bkt_back && act_back));
        h_commit_idle :
        assert (!(state inside {CommitOld, CommitNew, StateDrain, StateDone}) ||
            (!bkt_pend && !bkt_valid && !act_pend && !act_held));
        h_mem_commit : assert (!(state inside {CommitOld}) || (!mem_pend && !mem_valid));
        h_mem_write :
        assert (!mem_valid || u_bucket.u_member_port.mem_req_q.we ||
            (state inside {ScanPrimary, ScanTarget}));
        h_move_flag : assert (!u_bucket.u_bucket_port.bkt_move_q || bkt_write);
        h_idle :
        assert ((state != StateIdle) || (!bkt_pend && !bkt_valid && (bkt_pipe == '0) &&
            !act_pend && !act_held && (act_pipe == '0) && !mem_pend && !mem_valid &&
            (mem_pipe == '0) && (lookup == LookupIdle) && !u_bucket.scan_rd_want_q &&
            !u_bucket.u_activity_port.act_rd_want_q));
      end
    end
  end

endmodule
