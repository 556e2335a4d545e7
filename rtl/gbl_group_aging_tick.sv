// Aging timer of each level, index 1 being the overlay
//
// Each level counts the clocks since the sequencer last took one of its steps,
// and a step is pending once that count reaches the interval. Counting from
// the step rather than from a free-running tick keeps two steps at least an
// interval apart when commands delay one of them. An interval of zero holds
// every step back. A step that opens a group yields to a command that has
// waited for it too long, and the opening goes on at the level's next step.
module gbl_group_aging_tick (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] interval_i,
    input  logic        take_i,
    input  logic        take_level_i,
    output logic [ 1:0] pending_o,
    input  logic        opening_i,
    input  logic        cmd_wait_i,
    output logic        yield_o
);

  // A command waits this long for an opening before the opening is set aside,
  // which leaves most of the remove bound's fixed allowance to the command.
  localparam int unsigned YieldClocks = 256;
  localparam int unsigned YieldWidth = $clog2(YieldClocks + 1);

  logic [1:0][31:0] since_q;
  logic [1:0][31:0] since_next;
  logic [1:0]       pending_q;

  for (genvar level = 0; level < 2; level++) begin : g_level
    // Clocks since the last step, saturating
    always_comb begin
      since_next[level] = since_q[level];
      if (take_i && (take_level_i == 1'(level))) begin
        since_next[level] = 32'd1;
      end else if (since_q[level] != '1) begin
        since_next[level] = since_q[level] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_q[level]   <= '0;
        pending_q[level] <= 1'b0;
      end else begin
        since_q[level]   <= since_next[level];
        pending_q[level] <= (interval_i != '0) && (since_next[level] >= interval_i);
      end
    end
  end

  assign pending_o = pending_q & {2{interval_i != '0}};

  // Yield of an opening to a waiting command
  logic [YieldWidth-1:0] yield_count_q;
  logic                  yield_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_count_q <= '0;
      yield_q       <= 1'b0;
    end else if (!opening_i || !cmd_wait_i) begin
      yield_count_q <= '0;
      yield_q       <= 1'b0;
    end else if (32'(yield_count_q) < YieldClocks) begin
      yield_count_q <= yield_count_q + 1'b1;
    end else begin
      yield_q <= 1'b1;
    end
  end

  assign yield_o = yield_q;

endmodule
