// Formal harness of gbl_admit: every accepted key yields exactly one result, in order
//
// The lookup pipeline is replaced by an in-order channel of free latency: a key
// leaves the key register into the channel, and the solver chooses the clock in
// which the oldest key in the channel returns its FIFO entry. The fixed
// ClkFifoWrite latency of the real pipeline is one of these choices, so the
// proof covers it, but it does not show that the pipeline itself keeps order
// or latency (the checker's a_fifo_write_timing does that in simulation).
// The solver may tag at most one accepted key (key_id bit 0), and we count the
// results that must leave ahead of it. A result may carry the tag only when
// that count is zero and the tagged key is still owed, and the first result
// after the count reaches zero must carry it. Because any key can be the
// tagged one, this gives one result per key in key order. Entry fields other
// than the tag are held at zero: the FIFO control never reads them.
module gbl_admit_order_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 init_done_i,
    input logic                 key_valid_i,
    input logic                 tag_pick_i,
    input logic                 pipe_return_i,
    input logic [PortCount-1:0] port_live_i,
    input logic                 res_ready_i
);

  localparam int unsigned StoreDepth = ResultFifoDepth - 1;

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Unit under proof
  logic                                  key_ready;
  gbl_key_t                              key_data;
  logic                                  lk_valid;
  gbl_key_t                              lk_key;
  logic                                  fifo_valid;
  gbl_fifo_entry_t                       fifo_entry;
  logic                                  res_valid;
  gbl_result_t                           res_data;
  logic            [DrainCountWidth-1:0] admit_count;
  logic            [DrainCountWidth-1:0] retire_count;

  logic                                  key_accept;
  logic                                  key_tag;
  logic                                  res_fire;
  logic                                  res_tag;

  assign key_accept = key_valid_i && key_ready;
  assign res_fire   = res_valid && res_ready_i;
  assign res_tag    = res_data.key_id[0];

  gbl_admit u_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .key_valid_i   (key_valid_i),
      .key_ready_o   (key_ready),
      .key_data_i    (key_data),
      .lk_valid_o    (lk_valid),
      .lk_key_o      (lk_key),
      .fifo_valid_i  (fifo_valid),
      .fifo_entry_i  (fifo_entry),
      .port_live_i   (port_live_i),
      .res_valid_o   (res_valid),
      .res_ready_i   (res_ready_i),
      .res_data_o    (res_data),
      .admit_count_o (admit_count),
      .retire_count_o(retire_count)
  );

  // Tagged key
  logic tag_used_q;

  assign key_tag = tag_pick_i && !tag_used_q;

  always_comb begin
    key_data        = '0;
    key_data.key_id = KeyIdWidth'(key_tag);
  end

  // In-order channel from the key register to the FIFO write
  logic [CreditWidth-1:0] pipe_count_q;
  logic                   pipe_tag_q;
  logic [CreditWidth-1:0] pipe_ahead_q;
  logic                   lk_tag;

  assign lk_tag     = lk_valid && lk_key.key_id[0];
  assign fifo_valid = pipe_return_i && (pipe_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_count_q <= '0;
    end else if (lk_valid != fifo_valid) begin
      pipe_count_q <= lk_valid ? pipe_count_q + 1'b1 : pipe_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_tag_q   <= 1'b0;
      pipe_ahead_q <= '0;
    end else if (lk_tag) begin
      pipe_tag_q   <= 1'b1;
      pipe_ahead_q <= pipe_count_q - CreditWidth'(fifo_valid);
    end else if (fifo_valid && pipe_tag_q) begin
      pipe_tag_q   <= pipe_ahead_q != '0;
      pipe_ahead_q <= pipe_ahead_q - 1'b1;
    end
  end

  always_comb begin
    fifo_entry        = '0;
    fifo_entry.key_id = KeyIdWidth'(fifo_valid && pipe_tag_q && (pipe_ahead_q == '0));
  end

  // Results owed and results ahead of the tagged key
  logic [CreditWidth-1:0] owed_q;
  logic [CreditWidth-1:0] ahead_q;
  logic                   tag_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (key_accept != res_fire) begin
      owed_q <= key_accept ? owed_q + 1'b1 : owed_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_used_q <= 1'b0;
      tag_owed_q <= 1'b0;
      ahead_q    <= '0;
    end else if (key_accept && key_tag) begin
      tag_used_q <= 1'b1;
      tag_owed_q <= 1'b1;
      ahead_q    <= owed_q - CreditWidth'(res_fire);
    end else if (res_fire && tag_owed_q) begin
      tag_owed_q <= ahead_q != '0;
      ahead_q    <= ahead_q - 1'b1;
    end
  end

  // Exactly one result per key, in order
  logic order_ok;

  assign order_ok = !rst_ni || !res_fire ||
      ((owed_q != '0) && (res_tag == (tag_owed_q && (ahead_q == '0))));

  a_one_result_in_order :
  assert property (@(posedge clk_i) order_ok);

  // Helper invariants for k-induction
  // Each ties a counter of the unit to the harness's count of keys owed, or
  // places the tagged key in exactly one spot: the key register, the channel,
  // one FIFO slot or the output register.
  localparam int unsigned StorePtrWidth = $clog2(StoreDepth);
  localparam int unsigned SumWidth = CreditWidth + 2;

  logic [  CreditWidth-1:0] credit_count;
  logic [StorePtrWidth-1:0] store_rd_ptr;
  logic [StorePtrWidth-1:0] store_wr_ptr;
  logic [  CreditWidth-1:0] store_count;
  logic [   StoreDepth-1:0] store_tag;
  logic                     out_tag;
  logic                     store_has_tag;
  logic [     SumWidth-1:0] held_sum;
  logic [     SumWidth-1:0] wr_ptr_sum;
  logic [     SumWidth-1:0] tag_store_pos;

  assign credit_count = u_admit.credit_count_q;
  assign store_rd_ptr = u_admit.store_rd_ptr_q;
  assign store_wr_ptr = u_admit.store_wr_ptr_q;
  assign store_count  = CreditWidth'(u_admit.store_count_q);

  for (genvar idx = 0; idx < StoreDepth; idx++) begin : g_store_tag
    assign store_tag[idx] = u_admit.store_entry_q[idx].key_id[0];
  end

  assign out_tag = res_valid && res_tag;
  assign store_has_tag = tag_owed_q && !lk_tag && !pipe_tag_q && !out_tag;
  assign held_sum      = SumWidth'(lk_valid) + SumWidth'(pipe_count_q) + SumWidth'(store_count) +
      SumWidth'(res_valid);
  assign wr_ptr_sum = SumWidth'(store_rd_ptr) + SumWidth'(store_count);
  assign tag_store_pos = SumWidth'(ahead_q) - SumWidth'(res_valid);

  always_comb begin
    // Counts
    h_credit : assert (credit_count == CreditWidth'(ResultFifoDepth) - owed_q);
    h_owed_range : assert (owed_q <= CreditWidth'(ResultFifoDepth));
    h_owed_held : assert (SumWidth'(owed_q) == held_sum);
    h_store_range : assert (32'(store_count) <= StoreDepth);
    h_rd_ptr_range : assert (32'(store_rd_ptr) < StoreDepth);
    h_wr_ptr :
    assert (SumWidth'(store_wr_ptr) == ((wr_ptr_sum >= SumWidth'(StoreDepth)) ?
        wr_ptr_sum - SumWidth'(StoreDepth) : wr_ptr_sum));

    // Tagged key
    h_tag_used : assert (tag_used_q || !tag_owed_q);
    h_tag_one_spot :
    assert (!(lk_tag && pipe_tag_q) && !(lk_tag && out_tag) && !(pipe_tag_q && out_tag));
    h_tag_lk :
    assert (!lk_tag || (tag_owed_q && (SumWidth'(ahead_q) == held_sum - SumWidth'(lk_valid))));
    h_tag_pipe :
    assert (!pipe_tag_q || (tag_owed_q && (pipe_ahead_q < pipe_count_q) &&
        (SumWidth'(ahead_q) == SumWidth'(pipe_ahead_q) + SumWidth'(store_count) +
        SumWidth'(res_valid))));
    h_tag_out : assert (!out_tag || (tag_owed_q && (ahead_q == '0)));
    h_tag_store_pos :
    assert (!store_has_tag ||
        ((SumWidth'(ahead_q) >= SumWidth'(res_valid)) &&
        (tag_store_pos < SumWidth'(store_count))));
  end

  // Slot of the tagged key in the FIFO store
  logic [StorePtrWidth-1:0] tag_slot_q;
  logic                     store_write;
  logic                     store_wraps;
  logic [     SumWidth-1:0] tag_slot_pos;

  assign store_write = u_admit.store_write;
  assign store_wraps = store_wr_ptr <= store_rd_ptr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_slot_q <= '0;
    end else if (store_write && fifo_entry.key_id[0]) begin
      tag_slot_q <= store_wr_ptr;
    end
  end

  assign tag_slot_pos = (tag_slot_q >= store_rd_ptr) ? SumWidth'(tag_slot_q - store_rd_ptr) :
      SumWidth'(tag_slot_q) + SumWidth'(StoreDepth) - SumWidth'(store_rd_ptr);

  always_comb begin
    h_tag_slot_range : assert (32'(tag_slot_q) < StoreDepth);
    h_tag_slot_pos : assert (!store_has_tag || (tag_slot_pos == tag_store_pos));
  end

  // Only the tagged key's slot holds the tag among the queued slots
  for (genvar idx = 0; idx < StoreDepth; idx++) begin : g_tag_slot
    logic slot_queued;

    assign slot_queued = (store_count != '0) && (store_wraps ?
        ((StorePtrWidth'(idx) >= store_rd_ptr) || (StorePtrWidth'(idx) < store_wr_ptr)) :
        ((StorePtrWidth'(idx) >= store_rd_ptr) && (StorePtrWidth'(idx) < store_wr_ptr)));

    always_comb begin
      h_tag_slot :
      assert (!slot_queued ||
          (store_tag[idx] == (store_has_tag && (tag_slot_q == StorePtrWidth'(idx)))));
    end
  end

  // Reachability of a tagged result
  always_comb begin
    c_tag_result : cover (rst_ni && res_fire && res_tag);
  end

endmodule
