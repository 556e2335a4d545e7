// Background parity scrubber
//
// We walk every row of every table in a fixed order and raise the next read once
// scrub_interval_i clocks have passed since the last grant, so at interval 1 a
// read can be granted every clock. Each word that comes back with odd parity is
// reported on perr_o for one clock with its table and row. A table whose word
// returns a clock later is followed by no grant in the next clock, so that two
// words never return together. A table chosen a clock early grants a clock after
// the choice, so a request to it is raised a clock sooner.
module gbl_scrubber
  import gbl_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_done_i,
    input  logic         [          15:0] scrub_interval_i,
    output gbl_mnt_req_t [TableCount-1:0] scrub_mnt_req_o,
    input  logic         [TableCount-1:0] scrub_mnt_gnt_i,
    input  gbl_mnt_rsp_t [TableCount-1:0] scrub_mnt_rsp_i,
    output gbl_perr_t                     perr_o
);

  localparam int unsigned IntervalWidth = 16;

  typedef logic [TableCount-1:0][MntAddrWidth-1:0] row_table_t;
  typedef logic [TableCount-1:0][TableIdWidth-1:0] id_table_t;

  // Walk order, built at elaboration
  function automatic row_table_t last_rows();
    row_table_t rows;
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      int unsigned count;
      count     = gbl_table_rows(TableIdWidth'(tbl));
      rows[tbl] = (count == 0) ? '0 : MntAddrWidth'(count - 1);
    end
    return rows;
  endfunction

  function automatic id_table_t next_tables();
    id_table_t next;
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      next[tbl] = TableIdWidth'(tbl);
      for (int step = TableCount; step >= 1; step--) begin
        logic [TableIdWidth-1:0] cand;
        cand = TableIdWidth'((tbl + step) % TableCount);
        if (gbl_table_rows(cand) != 0) next[tbl] = cand;
      end
    end
    return next;
  endfunction

  // Tables whose word returns a clock after the others'
  function automatic logic [TableCount-1:0] late_tables();
    logic [TableCount-1:0] late;
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      late[tbl] = gbl_response_latency(TableIdWidth'(tbl)) > SramReadLatency;
    end
    return late;
  endfunction

  function automatic logic [TableCount-1:0] early_tables();
    logic [TableCount-1:0] early;
    for (int tbl = 0; tbl < TableCount; tbl++) early[tbl] = gbl_request_early(TableIdWidth'(tbl));
    return early;
  endfunction

  localparam logic [TableCount-1:0] LateReturn = late_tables();
  localparam logic [TableCount-1:0] EarlyChoice = early_tables();
  localparam row_table_t RowLast = last_rows();
  localparam id_table_t TableNext = next_tables();
  localparam logic [TableIdWidth-1:0] TableFirst = TableNext[TableCount-1];

  // Read in flight, one stage per clock until its word returns
  typedef struct packed {
    logic                    valid;
    logic [TableIdWidth-1:0] table_id;
    logic [MntAddrWidth-1:0] row;
  } read_t;

  logic         [ TableIdWidth-1:0] table_q;
  logic         [ MntAddrWidth-1:0] row_q;
  logic                             req_valid_q;
  logic                             req_granted;
  logic                             req_hold;
  logic                             req_due;
  logic                             pace_open;
  logic                             due_if_held;
  logic                             due_if_granted;
  logic         [IntervalWidth-1:0] elapsed_held;
  logic         [ TableIdWidth-1:0] table_after_grant;
  logic         [IntervalWidth-1:0] elapsed_q;
  logic         [IntervalWidth-1:0] elapsed_d;
  logic         [ MntAddrWidth-1:0] row_last;
  logic         [ TableIdWidth-1:0] table_next;
  read_t                            read_c1;
  read_t                            read_c2;
  read_t                            read_c3;
  logic                             rsp_from_c2;
  logic                             rsp_from_c3;
  read_t                            rsp_read;
  logic                             req_blocked;
  gbl_mnt_rsp_t                     rsp_word;
  logic                             rsp_arrived;
  gbl_perr_t                        perr_q;

  // Only the table being read sees a request, so any grant is ours
  assign req_granted = req_valid_q && !req_blocked && (scrub_mnt_gnt_i != '0);

  // No grant right after a late-returning read, unless it returns late too
  assign req_blocked = read_c1.valid && LateReturn[read_c1.table_id] && !LateReturn[table_q];

  // The read whose word returns in this clock
  assign rsp_from_c2 = read_c2.valid && !LateReturn[read_c2.table_id];
  assign rsp_from_c3 = read_c3.valid && LateReturn[read_c3.table_id];

  always_comb begin
    rsp_read       = rsp_from_c3 ? read_c3 : read_c2;
    rsp_read.valid = rsp_from_c2 || rsp_from_c3;
  end

  // Selects by table. Codes of absent tables select nothing.
  always_comb begin
    rsp_word   = '0;
    row_last   = '0;
    table_next = TableFirst;
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      if (rsp_read.table_id == TableIdWidth'(tbl)) begin
        rsp_word = scrub_mnt_rsp_i[tbl];
      end
      if (table_q == TableIdWidth'(tbl)) begin
        row_last   = RowLast[tbl];
        table_next = TableNext[tbl];
      end
    end
  end

  // Pacing
  // A request is raised for the clock in which scrub_interval_i clocks have passed since the
  // last grant, compared with the interval of that moment.
  assign elapsed_held = (elapsed_q != '1) ? elapsed_q + 1'b1 : elapsed_q;
  assign elapsed_d = req_granted ? IntervalWidth'(1) : elapsed_held;

  // The compare is made twice from registered state, once as if granted and once as if not,
  // and the grant only picks one. The grant arrives late from the lookup request through the
  // port arbiter, and in the carry chain it would set the block's worst path.
  assign table_after_grant = (row_q == row_last) ? table_next : table_q;
  assign pace_open = init_done_i && (scrub_interval_i != '0);

  assign due_if_held = pace_open &&
      ({1'b0, elapsed_held} + (IntervalWidth + 1)'(EarlyChoice[table_q]) >=
       {1'b0, scrub_interval_i});
  assign due_if_granted = pace_open && (scrub_interval_i <= (EarlyChoice[table_after_grant] ?
      IntervalWidth'(2) : IntervalWidth'(1)));

  assign req_hold = req_valid_q && !req_granted;
  assign req_due = req_granted ? due_if_granted : due_if_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
    end else begin
      elapsed_q <= elapsed_d;
    end
  end

  // Request, held until granted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= req_hold || req_due;
    end
  end

  always_comb begin
    for (int tbl = 0; tbl < TableCount; tbl++) begin
      scrub_mnt_req_o[tbl]       = '0;
      scrub_mnt_req_o[tbl].valid = req_valid_q && !req_blocked && (table_q == TableIdWidth'(tbl));
      scrub_mnt_req_o[tbl].addr  = row_q;
    end
  end

  // Walk position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= TableFirst;
      row_q   <= '0;
    end else if (req_granted) begin
      if (row_q == row_last) begin
        table_q <= table_next;
        row_q   <= '0;
      end else begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  // Reads in flight, the word returning two or three clocks after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_c1.valid <= 1'b0;
      read_c2.valid <= 1'b0;
      read_c3.valid <= 1'b0;
    end else begin
      read_c1.valid <= req_granted;
      read_c2.valid <= read_c1.valid;
      read_c3.valid <= read_c2.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_c3.table_id <= '0;
      read_c3.row      <= '0;
    end else if (read_c2.valid) begin
      read_c3.table_id <= read_c2.table_id;
      read_c3.row      <= read_c2.row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_c1.table_id <= '0;
      read_c1.row      <= '0;
    end else if (req_granted) begin
      read_c1.table_id <= table_q;
      read_c1.row      <= row_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_c2.table_id <= '0;
      read_c2.row      <= '0;
    end else if (read_c1.valid) begin
      read_c2.table_id <= read_c1.table_id;
      read_c2.row      <= read_c1.row;
    end
  end

  assign rsp_arrived = rsp_read.valid && rsp_word.rvalid;

  // Parity check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q.valid <= 1'b0;
    end else begin
      perr_q.valid <= rsp_arrived && gbl_parity(rsp_word.rdata);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q.table_id <= '0;
      perr_q.addr     <= '0;
    end else if (rsp_arrived) begin
      perr_q.table_id <= rsp_read.table_id;
      perr_q.addr     <= rsp_read.row;
    end
  end

  assign perr_o = perr_q;

endmodule
