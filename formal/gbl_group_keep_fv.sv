// Formal harness of gbl_group_bucket: member passes keep surviving owners, and aging moves idle buckets
//
// One bucket pass in member add (also used for a weight change) or member
// remove mode, or one aging visit, runs over a group of the formal build. The bucket and member tables are models behind their
// ports, with free contents at the start, a write taking effect at its grant
// and a read returning two clocks after it. The quota maps, the member rows
// and the grants are free, so any quota state the member passes could leave
// is covered. We assert, at every bucket write, that a bucket whose stored
// word has good parity and a valid primary keeps that primary, unless the pass
// removes that primary's slot. A word with bad parity may be rebuilt, as the
// specification allows. For an aging visit we assert that a write that moves
// a bucket's primary follows an activity read of that bucket that found it
// idle at some clock up to the write and that no lookup hit the
// bucket from that read until the clock before the write's grant; a second
// assertion also counts a hit in the grant clock itself.
//
// With MemberOnly set the solver starts member passes only, and with ScanOnly
// set aging visits only. The helper invariants at the end then make the
// assertions of that kind of job inductive, so the keep and aging tasks prove
// them without a depth limit. Each covers one job after reset, and the free
// table contents at its start stand for whatever earlier jobs left.
module gbl_group_keep_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter bit ScanOnly   = 1'b0,
    parameter bit MemberOnly = 1'b0
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            start_i,
    input logic                            remove_i,
    input logic                            scan_i,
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
    input logic                            time_step_i,
    input logic     [    ActTimeWidth-1:0] idle_period_i,
    input gbl_hit_t                        ovl_hit_i,
    input gbl_hit_t                        und_hit_i,
    input logic                            bkt_gnt_i,
    input logic                            act_gnt_i,
    input logic                            mem_gnt_i
);

  localparam logic [2:0] ModeAdd = 3'd2;
  localparam logic [2:0] ModeRemove = 3'd3;
  localparam logic [2:0] ModeScan = 3'd4;
  localparam int unsigned ActivityWidth = $bits(gbl_activity_t);
  localparam int unsigned BucketWidth = $bits(gbl_bucket_t);
  localparam int unsigned MemberWidth = $bits(gbl_member_t);
  localparam int unsigned Rows = UnderlayBuckets;
  localparam int unsigned RowBits = $clog2(Rows);

  typedef logic [RowBits-1:0] row_t;

  // Start in reset, then stay out of it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // One pass or visit, on a group that fits the tables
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
      assume (!started_q);
      assume (!ScanOnly || scan_i);
      assume (!MemberOnly || !scan_i);
      assume ((log2_size_i >= Log2SizeWidth'(GroupLog2Min)) &&
          (log2_size_i <= Log2SizeWidth'(GroupLog2Max)));
      assume (scan_i || (32'(bucket_base_i) + (32'(1) << log2_size_i) <= Rows));
      assume (32'(member_base_i) + MemberCount <= Rows);
    end
  end

  // Unit under proof
  logic         [             1:0] above_any;
  gbl_mnt_req_t                    bkt_req;
  gbl_mnt_rsp_t                    bkt_rsp;
  gbl_mnt_req_t                    act_req;
  gbl_mnt_rsp_t                    act_rsp;
  gbl_mnt_req_t                    mem_req;
  gbl_mnt_rsp_t                    mem_rsp;
  gbl_perr_t                       perr;

  // Activity time steps by at most one a clock, and the idle period holds
  logic         [ActTimeWidth-1:0] act_time_q;
  logic         [ActTimeWidth-1:0] idle_period_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_time_q <= '0;
    end else begin
      act_time_q <= act_time_q + ActTimeWidth'(time_step_i);
    end
  end

  // Not reset, so that the period chosen in the reset clock holds
  always_ff @(posedge clk_i) begin
    idle_period_q <= idle_period_i;
  end

  always_comb begin
    if (!first_q) begin
      assume (idle_period_i == idle_period_q);
    end
  end

  gbl_group_bucket u_bucket (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .mode_i            (scan_i ? ModeScan : (remove_i ? ModeRemove : ModeAdd)),
      .overlay_i         (overlay_i),
      .bucket_base_i     (bucket_base_i),
      .log2_size_i       (log2_size_i),
      .member_base_i     (member_base_i),
      .slot_i            (slot_i),
      .act_time_i        (act_time_q),
      .idle_period_i     (idle_period_i),
      .ovl_hit_i         (ovl_hit_i),
      .und_hit_i         (und_hit_i),
      .cmd_map_clear_i   (cmd_map_clear_i),
      .cmd_map_set_i     (cmd_map_set_i),
      .cmd_map_slot_i    (cmd_map_slot_i),
      .cmd_above_load_i  (cmd_above_load_i),
      .cmd_above_count_i (cmd_above_count_i),
      .scan_map_level_i  (scan_map_level_i),
      .scan_map_clear_i  (scan_map_clear_i),
      .scan_map_set_i    (scan_map_set_i),
      .scan_map_slot_i   (scan_map_slot_i),
      .scan_above_load_i (scan_above_load_i),
      .scan_above_count_i(scan_above_count_i),
      .map_copy_i        (map_copy_i),
      .map_copy_level_i  (map_copy_level_i),
      .above_any_o       (above_any),
      .bkt_req_o         (bkt_req),
      .bkt_gnt_i         (bkt_gnt_i),
      .bkt_rsp_i         (bkt_rsp),
      .act_req_o         (act_req),
      .act_gnt_i         (act_gnt_i),
      .act_rsp_i         (act_rsp),
      .mem_req_o         (mem_req),
      .mem_gnt_i         (mem_gnt_i),
      .mem_rsp_i         (mem_rsp),
      .done_o            (done),
      .perr_o            (perr)
  );

  // Grants only for requests; the requests stay within the tables
  logic bkt_grant;
  logic mem_grant;

  assign bkt_grant = bkt_gnt_i && bkt_req.valid;
  assign mem_grant = mem_gnt_i && mem_req.valid;

  always_comb begin
    assume (!bkt_gnt_i || bkt_req.valid);
    assume (!act_gnt_i || act_req.valid);
    assume (!mem_gnt_i || mem_req.valid);
    if (rst_ni) begin
      a_bucket_in_range : assert (!bkt_req.valid || (bkt_req.addr < MntAddrWidth'(Rows)));
    end
    if (rst_ni) begin
      a_member_in_range : assert (!mem_req.valid || (mem_req.addr < MntAddrWidth'(Rows)));
    end
    if (rst_ni && (MemberOnly || ScanOnly)) begin
      h_member_base : assert (32'(u_bucket.member_base_q) + MemberCount <= Rows);
    end
  end

  // Bucket and member tables; free contents at the start
  logic [  BucketWidth:0] bkt_ram_q     [Rows];
  logic [  MemberWidth:0] mem_ram_q     [Rows];
  logic [  BucketWidth:0] bkt_data_c1_q;
  logic [  BucketWidth:0] bkt_data_c2_q;
  logic [  MemberWidth:0] mem_data_c1_q;
  logic [  MemberWidth:0] mem_data_c2_q;
  logic [ActivityWidth:0] act_ram_q     [Rows];
  logic [ActivityWidth:0] act_data_c1_q;
  logic [ActivityWidth:0] act_data_c2_q;
  logic                   bkt_read_c1_q;
  logic                   bkt_read_c2_q;
  logic                   mem_read_c1_q;
  logic                   mem_read_c2_q;
  logic                   act_read_c1_q;
  logic                   act_read_c2_q;

  always_ff @(posedge clk_i) begin
    if (bkt_grant && bkt_req.we) begin
      bkt_ram_q[row_t'(bkt_req.addr)] <= bkt_req.wdata[BucketWidth:0];
    end
    if (mem_grant && mem_req.we) begin
      mem_ram_q[row_t'(mem_req.addr)] <= mem_req.wdata[MemberWidth:0];
    end
    bkt_data_c1_q <= bkt_ram_q[row_t'(bkt_req.addr)];
    bkt_data_c2_q <= bkt_data_c1_q;
    mem_data_c1_q <= mem_ram_q[row_t'(mem_req.addr)];
    mem_data_c2_q <= mem_data_c1_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bkt_read_c1_q <= 1'b0;
      bkt_read_c2_q <= 1'b0;
      mem_read_c1_q <= 1'b0;
      mem_read_c2_q <= 1'b0;
      act_read_c1_q <= 1'b0;
      act_read_c2_q <= 1'b0;
    end else begin
      bkt_read_c1_q <= bkt_grant && !bkt_req.we;
      bkt_read_c2_q <= bkt_read_c1_q;
      mem_read_c1_q <= mem_grant && !mem_req.we;
      mem_read_c2_q <= mem_read_c1_q;
      act_read_c1_q <= act_gnt_i && act_req.valid && !act_req.we;
      act_read_c2_q <= act_read_c1_q;
    end
  end

  always_comb begin
    bkt_rsp        = '0;
    bkt_rsp.rvalid = bkt_read_c2_q;
    bkt_rsp.rdata  = MntDataWidth'(bkt_data_c2_q);
    mem_rsp        = '0;
    mem_rsp.rvalid = mem_read_c2_q;
    mem_rsp.rdata  = MntDataWidth'(mem_data_c2_q);
    act_rsp        = '0;
    act_rsp.rvalid = act_read_c2_q;
    act_rsp.rdata  = MntDataWidth'(act_data_c2_q);
  end

  // Activity table; lookups' own stamps are not modelled, their hits are
  logic act_grant;

  assign act_grant = act_gnt_i && act_req.valid;

  always_comb begin
    if (rst_ni) begin
      a_activity_in_range : assert (!act_req.valid || (act_req.addr < MntAddrWidth'(Rows)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_grant && act_req.we) begin
      act_ram_q[row_t'(act_req.addr)] <= act_req.wdata[ActivityWidth:0];
    end
    act_data_c1_q <= act_ram_q[row_t'(act_req.addr)];
    act_data_c2_q <= act_data_c1_q;
  end

  // The aging visit: the activity word it read, and hits on its bucket since
  logic          scan_read;
  row_t          scan_row_q;
  logic          scan_word_valid_q;
  gbl_activity_t scan_word_q;
  logic          scan_hit_q;
  logic          scan_idle_seen_q;
  logic          level_hit_now;
  gbl_activity_t act_back;

  assign scan_read = act_grant && !act_req.we;
  assign act_back = gbl_activity_t'(act_data_c2_q[ActivityWidth-1:0]);
  assign level_hit_now = (u_bucket.overlay_q ? ovl_hit_i.valid : und_hit_i.valid) &&
      ((u_bucket.overlay_q ? ovl_hit_i.bucket : und_hit_i.bucket) == BucketPtrWidth'(scan_row_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_row_q        <= '0;
      scan_word_valid_q <= 1'b0;
      scan_word_q       <= '0;
      scan_hit_q        <= 1'b0;
      scan_idle_seen_q  <= 1'b0;
    end else begin
      if (scan_read) begin
        scan_row_q        <= row_t'(act_req.addr);
        scan_word_valid_q <= 1'b0;
        scan_idle_seen_q  <= 1'b0;
        scan_hit_q        <= 1'b0;
      end else if (level_hit_now) begin
        scan_hit_q <= 1'b1;
      end
      if (scan_word_valid_q && word_idle(scan_word_q, act_time_q)) begin
        scan_idle_seen_q <= 1'b1;
      end
      if (act_read_c2_q) begin
        scan_idle_seen_q  <= 1'b0;
        scan_word_valid_q <= 1'b1;
        scan_word_q       <= act_back;
      end
    end
  end

  function automatic logic word_idle(gbl_activity_t word, logic [ActTimeWidth-1:0] now);
    return word.idle_mark || ((now - word.stamp) >= idle_period_i);
  endfunction

  // Surviving owners keep their buckets
  logic        [BucketWidth:0] old_word;
  gbl_bucket_t                 old_bucket;
  gbl_bucket_t                 new_bucket;
  logic                        old_good;
  logic                        owner_survives;

  assign old_word = bkt_ram_q[row_t'(bkt_req.addr)];
  assign old_bucket = gbl_bucket_t'(old_word[BucketWidth-1:0]);
  assign new_bucket = gbl_bucket_t'(bkt_req.wdata[BucketWidth-1:0]);
  assign old_good = !(^old_word);
  assign owner_survives = old_good && old_bucket.primary.valid &&
      !(u_bucket.mode_q == ModeRemove && old_bucket.primary.slot == u_bucket.slot_q);

  logic owner_member_pass;
  logic owner_moved;

  assign owner_member_pass = (u_bucket.mode_q == ModeAdd) || (u_bucket.mode_q == ModeRemove);
  assign owner_moved = old_good && old_bucket.primary.valid &&
      (new_bucket.primary != old_bucket.primary);

  always_comb begin
    if (rst_ni && bkt_grant && bkt_req.we && owner_member_pass) begin
      a_owner_kept : assert (!owner_survives || (new_bucket.primary == old_bucket.primary));
    end
    if (rst_ni && bkt_grant && bkt_req.we && (u_bucket.mode_q == ModeScan) && owner_moved) begin
      a_scan_moves_idle :
      assert (scan_word_valid_q && (row_t'(bkt_req.addr) == scan_row_q) && (scan_idle_seen_q || word_idle(
          scan_word_q, act_time_q
      )) && !scan_hit_q);
      a_scan_hit_at_grant : assert (!level_hit_now);
    end
  end

  // Helper invariants for k-induction of a member pass
  // A pass reads its buckets in ascending order into the port's buffer and
  // writes each one once, after its read, so every word read and not yet
  // written is still the table's word at its row, and a write waiting for its
  // grant keeps the primary of the word at its row when that owner survives.
  // Rows are offsets from the pass's bucket base: P has been decided, the
  // buffer holds the next ones, and the reads in flight follow.
  if (MemberOnly) begin : g_member_inductive
    localparam logic [3:0] StateIdle = 4'd0;
    localparam logic [3:0] StateNext = 4'd1;
    localparam logic [3:0] StateCursor = 4'd2;
    localparam logic [3:0] StateBackup = 4'd3;
    localparam logic [3:0] StateDrain = 4'd4;
    localparam logic [3:0] StateDone = 4'd11;

    row_t bkt_addr_c1_q;
    row_t bkt_addr_c2_q;

    always_ff @(posedge clk_i) begin
      bkt_addr_c1_q <= row_t'(bkt_req.addr);
      bkt_addr_c2_q <= bkt_addr_c1_q;
    end

    function automatic logic keeps(input logic [BucketWidth:0] old_word_in,
                                   input gbl_bucket_t new_word_in);
      gbl_bucket_t old_value;
      old_value = gbl_bucket_t'(old_word_in[BucketWidth-1:0]);
      return (^old_word_in) || !old_value.primary.valid ||
          ((u_bucket.mode_q == ModeRemove) && (old_value.primary.slot == u_bucket.slot_q)) ||
          (new_word_in.primary == old_value.primary);
    endfunction

    logic [31:0] base;
    logic [31:0] size;
    logic [31:0] decided;
    logic [31:0] buffered;
    logic [31:0] flight;
    logic [31:0] read_next;
    logic [ 3:0] state;
    logic        req_read;
    logic        req_write;
    logic [ 1:0] head;

    assign base      = 32'(u_bucket.bucket_base_q);
    assign size      = 32'(u_bucket.size_q);
    assign decided   = 32'(u_bucket.proc_offset_q);
    assign buffered  = 32'(u_bucket.u_bucket_port.buf_count_q);
    assign flight    = 32'(u_bucket.u_bucket_port.in_flight_q);
    assign read_next = 32'(u_bucket.u_bucket_port.rd_offset_q);
    assign state     = u_bucket.state_q;
    assign req_read  = u_bucket.u_bucket_port.bkt_req_q.valid && !u_bucket.u_bucket_port.bkt_req_q.we;
    assign req_write = u_bucket.u_bucket_port.bkt_req_q.valid && u_bucket.u_bucket_port.bkt_req_q.we;
    assign head      = u_bucket.u_bucket_port.buf_head_q;

    always_comb begin
      if (rst_ni) begin
        h_state : assert (state inside {StateIdle, StateNext, StateCursor, StateBackup,
            StateDrain, StateDone});
        h_started : assert (started_q || (state == StateIdle));
        h_mode : assert (!started_q || (u_bucket.mode_q inside {ModeAdd, ModeRemove}));
        h_no_move :
        assert (!u_bucket.u_bucket_port.bkt_move_q && !u_bucket.u_bucket_port.bkt_wr_move_q);
        h_size : assert (!started_q || ((size >= 4) && (size <= 16) && ((size & (size - 1)) == 0) &&
            (base + size <= Rows)));
        h_read_count : assert (read_next == decided + buffered + flight);
        h_head_held : assert (!(state inside {StateCursor, StateBackup}) || (buffered != 0));
        h_pass_end :
        assert (!((state inside {StateDrain, StateDone}) || (started_q && (state == StateIdle))) ||
            (decided == size) || (u_bucket.mode_q == ModeAdd));
        h_decided : assert (decided <= read_next);
        h_buffer_tail : assert (u_bucket.u_bucket_port.buf_tail_q == head + 2'(buffered));
        h_no_scan_read : assert (!u_bucket.scan_rd_want_q);
        h_read_end : assert (read_next <= (started_q ? size : 0));
        h_buffer_room : assert (buffered + flight <= 4);
        h_flight :
        assert (flight == 32'(req_read) + 32'(u_bucket.u_bucket_port.bkt_rd_pipe_q[0]) +
            32'(u_bucket.u_bucket_port.bkt_rd_pipe_q[1]));
        h_read_valid :
        assert ((bkt_read_c1_q == u_bucket.u_bucket_port.bkt_rd_pipe_q[0]) &&
            (bkt_read_c2_q == u_bucket.u_bucket_port.bkt_rd_pipe_q[1]));
        h_idle_port :
        assert ((state != StateIdle) || (!u_bucket.u_bucket_port.bkt_wr_pend_q &&
            !u_bucket.u_bucket_port.bkt_req_q.valid && (flight == 0) &&
            ((buffered == 0) || (u_bucket.mode_q == ModeAdd))));
        h_req_read_addr :
        assert (!req_read || (32'(u_bucket.u_bucket_port.bkt_req_q.addr) == base + read_next - 1));
        h_pipe_c1 :
        assert (!bkt_read_c1_q || ((32'(bkt_addr_c1_q) == base + decided + buffered +
            32'(bkt_read_c2_q)) && (bkt_data_c1_q == bkt_ram_q[bkt_addr_c1_q])));
        h_pipe_c2 :
        assert (!bkt_read_c2_q || ((32'(bkt_addr_c2_q) == base + decided + buffered) &&
            (bkt_data_c2_q == bkt_ram_q[bkt_addr_c2_q])));
        h_pend_below :
        assert (!u_bucket.u_bucket_port.bkt_wr_pend_q ||
            ((32'(u_bucket.u_bucket_port.bkt_wr_addr_q) >= base) &&
            (32'(u_bucket.u_bucket_port.bkt_wr_addr_q) < base + decided)));
        h_req_write_below :
        assert (!req_write || ((32'(u_bucket.u_bucket_port.bkt_req_q.addr) >= base) &&
            (32'(u_bucket.u_bucket_port.bkt_req_q.addr) < base + decided)));
        h_writes_apart :
        assert (!(req_write && u_bucket.u_bucket_port.bkt_wr_pend_q) ||
            (u_bucket.u_bucket_port.bkt_req_q.addr !=
            MntAddrWidth'(u_bucket.u_bucket_port.bkt_wr_addr_q)));
        h_pend_keeps :
        assert (!u_bucket.u_bucket_port.bkt_wr_pend_q ||
            keeps(bkt_ram_q[row_t'(u_bucket.u_bucket_port.bkt_wr_addr_q)],
            u_bucket.u_bucket_port.bkt_wr_word_q));
        h_req_keeps :
        assert (!req_write || keeps(bkt_ram_q[row_t'(u_bucket.u_bucket_port.bkt_req_q.addr)],
            gbl_bucket_t'(u_bucket.u_bucket_port.bkt_req_q.wdata[BucketWidth-1:0])));
      end
    end

    for (genvar idx = 0; idx < 4; idx++) begin : g_buffer
      always_comb begin
        if (rst_ni && (32'(idx) < buffered)) begin
          h_buffer_word :
          assert (u_bucket.u_bucket_port.buf_word_q[head+2'(idx)] ==
              bkt_ram_q[row_t'(base + decided + 32'(idx))]);
          h_buffer_bad :
          assert (u_bucket.u_bucket_port.buf_bad_q[head+2'(idx)] ==
              ^u_bucket.u_bucket_port.buf_word_q[head+2'(idx)]);
        end
      end
    end
  end

  // Helper invariants for k-induction of an aging visit
  // A visit reads its activity entry and its bucket once each, decides, and
  // writes the bucket at most once. The unit's copies of both words equal the
  // harness's, its cancel flag equals the harness's hit flag once the read
  // has armed it, a decided move has seen the bucket idle, and any write
  // other than a move keeps the primary of the word in the table.
  if (ScanOnly) begin : g_scan_inductive
    localparam logic [3:0] StateIdle = 4'd0;
    localparam logic [3:0] StateDrain = 4'd4;
    localparam logic [3:0] StateScanRead = 4'd5;
    localparam logic [3:0] StateScanPrimary = 4'd6;
    localparam logic [3:0] StateScanTarget = 4'd7;
    localparam logic [3:0] StateScanWrite = 4'd8;
    localparam logic [3:0] StateCommitOld = 4'd9;
    localparam logic [3:0] StateCommitNew = 4'd10;
    localparam logic [3:0] StateDone = 4'd11;

    logic bkt_written_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bkt_written_q <= 1'b0;
      end else if (bkt_grant && bkt_req.we) begin
        bkt_written_q <= 1'b1;
      end
    end

    logic [BucketWidth:0] table_word;
    gbl_bucket_t          table_bucket;
    gbl_bucket_t          unit_bucket;
    logic                 table_owned;
    logic [          3:0] state;
    logic                 act_req_read;
    logic                 act_req_write;
    logic                 bkt_req_read;
    logic                 bkt_req_write;
    logic                 wr_pend;
    logic                 wr_move;
    logic                 req_move;
    gbl_bucket_t          pend_word;
    gbl_bucket_t          req_word;
    logic                 act_in_flight;
    logic                 bkt_in_flight;

    assign table_word = bkt_ram_q[row_t'(u_bucket.bucket_base_q)];
    assign table_bucket = gbl_bucket_t'(table_word[BucketWidth-1:0]);
    assign unit_bucket = gbl_bucket_t'(u_bucket.scan_word_q[BucketWidth-1:0]);
    assign table_owned = !(^table_word) && table_bucket.primary.valid;
    assign state = u_bucket.state_q;
    assign act_req_read = u_bucket.u_activity_port.act_req_q.valid &&
        !u_bucket.u_activity_port.act_req_q.we;
    assign act_req_write = u_bucket.u_activity_port.act_req_q.valid &&
        u_bucket.u_activity_port.act_req_q.we;
    assign bkt_req_read = u_bucket.u_bucket_port.bkt_req_q.valid &&
        !u_bucket.u_bucket_port.bkt_req_q.we;
    assign bkt_req_write = u_bucket.u_bucket_port.bkt_req_q.valid &&
        u_bucket.u_bucket_port.bkt_req_q.we;
    assign wr_pend = u_bucket.u_bucket_port.bkt_wr_pend_q;
    assign wr_move = u_bucket.u_bucket_port.bkt_wr_move_q;
    assign req_move = u_bucket.u_bucket_port.bkt_move_q;
    assign pend_word = u_bucket.u_bucket_port.bkt_wr_word_q;
    assign req_word = gbl_bucket_t'(u_bucket.u_bucket_port.bkt_req_q.wdata[BucketWidth-1:0]);
    assign act_in_flight = act_req_read || (u_bucket.u_activity_port.act_rd_pipe_q != '0);
    assign bkt_in_flight = bkt_req_read || (u_bucket.u_bucket_port.bkt_rd_pipe_q != '0);

    always_comb begin
      if (rst_ni) begin
        // Job and phase
        h_state :
        assert (state inside {StateIdle, StateDrain, StateScanRead, StateScanPrimary,
            StateScanTarget, StateScanWrite, StateCommitOld, StateCommitNew, StateDone});
        h_started : assert (started_q || (state == StateIdle));
        h_mode : assert (!started_q || (u_bucket.mode_q == ModeScan));
        h_offset : assert (u_bucket.proc_offset_q == '0);
        h_before :
        assert (started_q || (!u_bucket.u_activity_port.act_rd_want_q &&
            !u_bucket.u_activity_port.act_req_q.valid && !u_bucket.scan_rd_want_q &&
            !u_bucket.u_bucket_port.bkt_req_q.valid && !wr_pend && !act_in_flight &&
            !bkt_in_flight && !u_bucket.u_activity_port.cand_armed_q &&
            !u_bucket.u_activity_port.act_back_q && !u_bucket.bkt_back_q && !scan_word_valid_q &&
            !bkt_written_q && !u_bucket.u_activity_port.act_wr_pend_q));
        h_after :
        assert (!(started_q && (state inside {StateIdle, StateDone, StateDrain})) ||
            (!wr_pend && !bkt_req_write && !bkt_in_flight && !act_in_flight &&
            !u_bucket.scan_rd_want_q && !u_bucket.u_activity_port.act_rd_want_q));

        // Activity read, once
        h_act_pipe :
        assert (u_bucket.u_activity_port.act_rd_pipe_q == {act_read_c2_q, act_read_c1_q});
        h_act_pipe_one : assert (!(act_read_c1_q && act_read_c2_q));
        h_act_addr :
        assert (!u_bucket.u_activity_port.act_req_q.valid ||
            (u_bucket.u_activity_port.act_req_q.addr == MntAddrWidth'(u_bucket.bucket_base_q)));
        h_act_want :
        assert (!u_bucket.u_activity_port.act_rd_want_q || (!act_in_flight &&
            !u_bucket.u_activity_port.cand_armed_q && !u_bucket.u_activity_port.act_back_q &&
            !scan_word_valid_q && (state == StateScanRead)));
        h_act_req :
        assert (!act_req_read || (!(u_bucket.u_activity_port.act_rd_pipe_q != '0) &&
            !u_bucket.u_activity_port.cand_armed_q && !u_bucket.u_activity_port.act_back_q &&
            !scan_word_valid_q && (state == StateScanRead)));
        h_act_flight :
        assert ((u_bucket.u_activity_port.act_rd_pipe_q == '0) ||
            (u_bucket.u_activity_port.cand_armed_q && !u_bucket.u_activity_port.act_back_q &&
            !scan_word_valid_q && (state == StateScanRead)));
        h_armed :
        assert (!u_bucket.u_activity_port.cand_armed_q ||
            ((u_bucket.u_activity_port.cand_bucket_q == u_bucket.bucket_base_q) &&
            (scan_row_q == row_t'(u_bucket.bucket_base_q)) &&
            (u_bucket.u_activity_port.cancel_q == scan_hit_q)));
        h_cancel :
        assert (!u_bucket.u_activity_port.cancel_q || u_bucket.u_activity_port.cand_armed_q ||
            (state inside {StateIdle, StateDone}));
        h_back :
        assert (u_bucket.u_activity_port.act_back_q == scan_word_valid_q);
        h_back_word :
        assert (!scan_word_valid_q ||
            (u_bucket.u_activity_port.act_word_q[ActivityWidth-1:0] == scan_word_q));
        h_back_armed :
        assert (!scan_word_valid_q || u_bucket.u_activity_port.cand_armed_q ||
            (state inside {StateIdle, StateDone}));
        h_move_idle :
        assert (!u_bucket.scan_move_q || (scan_idle_seen_q && scan_word_valid_q && started_q &&
            !(state inside {StateScanRead, StateScanPrimary})));

        // Bucket read, once, of the table's word
        h_bkt_pipe :
        assert (u_bucket.u_bucket_port.bkt_rd_pipe_q == {bkt_read_c2_q, bkt_read_c1_q});
        h_bkt_pipe_one : assert (!(bkt_read_c1_q && bkt_read_c2_q));
        h_bkt_req_one : assert (!bkt_req_read || (u_bucket.u_bucket_port.bkt_rd_pipe_q == '0));
        h_bkt_want :
        assert (!u_bucket.scan_rd_want_q || (!bkt_in_flight && !u_bucket.bkt_back_q &&
            (state == StateScanRead)));
        h_bkt_flight :
        assert (!bkt_in_flight || (!u_bucket.scan_rd_want_q && !u_bucket.bkt_back_q &&
            !wr_pend && !bkt_req_write && !bkt_written_q && (state == StateScanRead)));
        h_bkt_read_addr :
        assert (!bkt_req_read ||
            (u_bucket.u_bucket_port.bkt_req_q.addr == MntAddrWidth'(u_bucket.bucket_base_q)));
        h_bkt_c1 : assert (!bkt_read_c1_q || (bkt_data_c1_q == table_word));
        h_bkt_c2 : assert (!bkt_read_c2_q || (bkt_data_c2_q == table_word));
        h_bkt_word :
        assert (!u_bucket.bkt_back_q || bkt_written_q || (u_bucket.scan_word_q == table_word));
        h_buffer_empty : assert (u_bucket.u_bucket_port.buf_count_q == '0);

        // Bucket write, at most once, after both reads
        h_write_after :
        assert (!(wr_pend || bkt_req_write) || (u_bucket.bkt_back_q &&
            u_bucket.u_activity_port.act_back_q && !bkt_written_q));
        h_write_one : assert (!(wr_pend && bkt_req_write));
        h_target_move :
        assert (!((state == StateScanTarget) && unit_bucket.primary.valid) || u_bucket.scan_move_q);
        h_repair_primary :
        assert (!u_bucket.scan_move_q || (u_bucket.scan_repair_q.primary == unit_bucket.primary));
        h_commit_idle :
        assert (!(state inside {StateCommitOld, StateCommitNew}) || (!wr_pend && !bkt_req_write));
        h_reads_done :
        assert (!(state inside {StateScanPrimary, StateScanTarget, StateScanWrite, StateCommitOld,
            StateCommitNew}) || (u_bucket.bkt_back_q && u_bucket.u_activity_port.act_back_q));
        h_write_state :
        assert (!(wr_pend || bkt_req_write || bkt_written_q) || (state inside {StateScanWrite,
            StateCommitOld, StateCommitNew, StateDrain, StateDone, StateIdle}));
        h_write_addr :
        assert ((!(wr_pend || bkt_req_write) ||
            (u_bucket.u_bucket_port.bkt_wr_addr_q == u_bucket.bucket_base_q)) &&
            (!bkt_req_write ||
            (u_bucket.u_bucket_port.bkt_req_q.addr == MntAddrWidth'(u_bucket.bucket_base_q))));
        h_pend_keep :
        assert (!(wr_pend && !wr_move && table_owned) ||
            (pend_word.primary == table_bucket.primary));
        h_pend_move :
        assert (!(wr_pend && wr_move && table_owned) || (u_bucket.scan_move_q &&
            (u_bucket.scan_repair_q.primary == table_bucket.primary)));
        h_req_keep :
        assert (!(bkt_req_write && !req_move && table_owned) ||
            (req_word.primary == table_bucket.primary));
        h_req_move :
        assert (!(bkt_req_write && req_move) || (!u_bucket.u_activity_port.cancel_q &&
            u_bucket.u_activity_port.cand_armed_q && (!table_owned || u_bucket.scan_move_q)));
        h_move_flag : assert (!req_move || bkt_req_write);
        h_unit_word : assert (!u_bucket.bkt_back_q || !(^u_bucket.scan_word_q) ||
            (state inside {StateScanRead, StateIdle, StateDone}));
      end
    end
  end

  // Reachability
  always_comb begin
    c_write_kept : cover (rst_ni && bkt_grant && bkt_req.we && owner_survives);
    c_write_moved :
    cover (rst_ni && bkt_grant && bkt_req.we && old_good &&
        old_bucket.primary.valid && !owner_survives);
    c_pass_done : cover (rst_ni && started_q && done);
    c_scan_move :
    cover (rst_ni && bkt_grant && bkt_req.we && (u_bucket.mode_q == ModeScan) && owner_moved);
  end

endmodule
