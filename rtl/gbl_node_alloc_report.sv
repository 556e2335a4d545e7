// Usage counters and bad record report of one node allocator pool
module gbl_node_alloc_report
  import gbl_pkg::*;
  import gbl_node_alloc_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  gbl_alloc_stat_step_t                    stat_step_i,
    output gbl_pool_stat_t                          stat_o,
    input  logic                                    perr_raise_i,
    input  logic                 [MntAddrWidth-1:0] perr_row_i,
    output logic                                    perr_valid_o,
    output logic                 [MntAddrWidth-1:0] perr_addr_o,
    input  logic                                    perr_ack_i
);

  // ---------------------------------------------------------------------------
  // Usage counters
  // ---------------------------------------------------------------------------

  gbl_alloc_stat_step_t                     stat_step_q;
  logic                 [PoolStatWidth-1:0] stat_amount;
  logic                 [PoolStatWidth-1:0] stat_allocated_q;
  logic                 [PoolStatWidth-1:0] stat_free_q;
  logic                 [PoolStatWidth-1:0] stat_leaked_q;

  // The counters follow the sequencer a clock late, because the list decision
  // that picks a step leaves no time for the add in the same clock. All three
  // lag alike, so their sum keeps its meaning. Blocks in limbo count as
  // allocated until they reach the free slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_step_q <= '0;
    end else begin
      stat_step_q <= stat_step_i;
    end
  end

  assign stat_amount = PoolStatWidth'(stat_step_q.blocks) << stat_step_q.order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_free_q <= '0;
    end else if (stat_step_q.kind != StatHold) begin
      stat_free_q <= (stat_step_q.kind == StatFreeUp) ? stat_free_q + stat_amount :
          stat_free_q - stat_amount;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_leaked_q <= '0;
    end else if (stat_step_q.kind == StatLeak) begin
      stat_leaked_q <= stat_leaked_q + stat_amount;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_allocated_q <= '0;
    end else if (stat_step_q.granted || stat_step_q.returned) begin
      stat_allocated_q <=
          stat_allocated_q + (stat_step_q.granted ? PoolStatWidth'(stat_step_q.grant_units) : '0) -
          (stat_step_q.returned ? PoolStatWidth'(stat_step_q.return_units) : '0);
    end
  end

  assign stat_o.allocated = stat_allocated_q;
  assign stat_o.free      = stat_free_q;
  assign stat_o.leaked    = stat_leaked_q;

  // ---------------------------------------------------------------------------
  // Bad record report
  // ---------------------------------------------------------------------------

  logic                    perr_valid_q;
  logic [MntAddrWidth-1:0] perr_addr_q;

  // Held until the top takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_valid_q <= 1'b0;
      perr_addr_q  <= '0;
    end else if (perr_raise_i) begin
      perr_valid_q <= 1'b1;
      perr_addr_q  <= perr_row_i;
    end else if (perr_ack_i) begin
      perr_valid_q <= 1'b0;
    end
  end

  assign perr_valid_o = perr_valid_q;
  assign perr_addr_o  = perr_addr_q;

endmodule
