// Formal harness of the lookup path: every accepted key yields exactly one result, in order
//
// The unit under proof is gbl_top of the formal build, cut as the .sby file
// says: every table's read data and every maintenance unit's outputs are free,
// so the proof holds whatever the tables hold and whatever the engines,
// commands and registers do. What stays is the lookup path as built, from the
// key port through admission, the key delay line, the trie walk, the result
// merge, both ECMP stages and the next-hop stage into the result FIFO and the
// output register.
//
// The solver may tag one accepted key (key_id bit 0; the other key_id bits are
// zero and every other key field is free). The proof has two parts. The pipe
// part (OrderPart = 0) asserts that each key reaches the FIFO write exactly
// ClkFifoWrite clocks after its acceptance with its own tag, which is also the
// drain bound that command completions rely on, and that every table's lookup
// request leaves at least one clock in 16 free for maintenance. The order part
// (OrderPart = 1) takes the FIFO write timing and tag as assumptions and
// counts the results owed ahead of the tagged key: a result must carry the tag
// exactly when that count is zero and the tagged key is owed. Because any key
// can be the tagged one, this gives one result per key in key order. The
// order part assumes only what the pipe part proves, and the pipe part assumes
// nothing about the order part.
module gbl_lookup_order_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter bit OrderPart = 1'b0
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            key_valid_i,
    input gbl_key_t                        key_free_i,
    input logic                            tag_pick_i,
    input logic                            res_ready_i,
    input logic        [    PortCount-1:0] port_live_i,
    input logic                            cmd_tvalid_i,
    input logic        [ CmdDataWidth-1:0] cmd_tdata_i,
    input logic                            cmd_tlast_i,
    input logic                            cmd_tuser_i,
    input logic                            cpl_tready_i,
    input logic                            axil_awvalid_i,
    input logic        [AxilAddrWidth-1:0] axil_awaddr_i,
    input logic                            axil_wvalid_i,
    input logic        [AxilDataWidth-1:0] axil_wdata_i,
    input logic        [              3:0] axil_wstrb_i,
    input logic                            axil_bready_i,
    input logic                            axil_arvalid_i,
    input logic        [AxilAddrWidth-1:0] axil_araddr_i,
    input logic                            axil_rready_i
);

  localparam int unsigned StoreDepth = ResultFifoDepth - 1;
  localparam int unsigned Latency = ClkFifoWrite;
  localparam int unsigned SlotRun = 16;
  localparam int unsigned RunWidth = 5;
  localparam int unsigned LookupPorts = 1 + Levels + 1 + 3 + 3 + 2 + HostTables;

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
  logic        key_ready;
  gbl_key_t    key_data;
  logic        res_valid;
  gbl_result_t res_data;
  logic        key_tag;
  logic        tag_used_q;

  assign key_tag = tag_pick_i && !tag_used_q;

  always_comb begin
    key_data        = key_free_i;
    key_data.key_id = KeyIdWidth'(key_tag);
  end

  gbl_top u_top (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .key_valid_i     (key_valid_i),
      .key_ready_o     (key_ready),
      .key_data_i      (key_data),
      .res_valid_o     (res_valid),
      .res_ready_i     (res_ready_i),
      .res_data_o      (res_data),
      .port_live_i     (port_live_i),
      .s_axil_awvalid_i(axil_awvalid_i),
      .s_axil_awready_o(),
      .s_axil_awaddr_i (axil_awaddr_i),
      .s_axil_awprot_i ('0),
      .s_axil_wvalid_i (axil_wvalid_i),
      .s_axil_wready_o (),
      .s_axil_wdata_i  (axil_wdata_i),
      .s_axil_wstrb_i  (axil_wstrb_i),
      .s_axil_bvalid_o (),
      .s_axil_bready_i (axil_bready_i),
      .s_axil_bresp_o  (),
      .s_axil_arvalid_i(axil_arvalid_i),
      .s_axil_arready_o(),
      .s_axil_araddr_i (axil_araddr_i),
      .s_axil_arprot_i ('0),
      .s_axil_rvalid_o (),
      .s_axil_rready_i (axil_rready_i),
      .s_axil_rdata_o  (),
      .s_axil_rresp_o  (),
      .cmd_tvalid_i    (cmd_tvalid_i),
      .cmd_tready_o    (),
      .cmd_tdata_i     (cmd_tdata_i),
      .cmd_tlast_i     (cmd_tlast_i),
      .cmd_tuser_i     (cmd_tuser_i),
      .cpl_tvalid_o    (),
      .cpl_tready_i    (cpl_tready_i),
      .cpl_tdata_o     (),
      .cpl_tlast_o     (),
      .cpl_tuser_o     (),
      .irq_o           ()
  );

  // Internal reset, key register and FIFO write of the top
  logic            rst_n;
  logic            lk_valid;
  logic            lk_tag;
  logic            fifo_valid;
  gbl_fifo_entry_t fifo_entry;
  logic            key_accept;
  logic            res_fire;
  logic            res_tag;

  assign rst_n      = u_top.rst_n;
  assign lk_valid   = u_top.admit_lk_valid_c1;
  assign lk_tag     = lk_valid && u_top.admit_lk_key_c1.key_id[0];
  assign fifo_valid = u_top.nh_admit_valid_c54;
  assign fifo_entry = u_top.nh_admit_entry_c54;
  assign key_accept = key_valid_i && key_ready;
  assign res_fire   = res_valid && res_ready_i;
  assign res_tag    = res_data.key_id[0];

  // Accepted keys and the tag by age, bit 0 being the previous clock
  logic [Latency-1:0] accept_history_q;
  logic [Latency-1:0] tag_history_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      accept_history_q <= '0;
      tag_history_q    <= '0;
    end else begin
      accept_history_q <= {accept_history_q[Latency-2:0], key_accept};
      tag_history_q    <= {tag_history_q[Latency-2:0], key_accept && key_tag};
    end
  end

  // Keys between the key register and the FIFO write, and those ahead of the tag
  logic [CreditWidth-1:0] pipe_count_q;
  logic                   pipe_tag_q;
  logic [CreditWidth-1:0] pipe_ahead_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pipe_count_q <= '0;
    end else if (lk_valid != fifo_valid) begin
      pipe_count_q <= lk_valid ? pipe_count_q + 1'b1 : pipe_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  // Results owed and results ahead of the tagged key
  logic [CreditWidth-1:0] owed_q;
  logic [CreditWidth-1:0] ahead_q;
  logic                   tag_owed_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (key_accept != res_fire) begin
      owed_q <= key_accept ? owed_q + 1'b1 : owed_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  // Fixed latency and tag at the FIFO write
  logic fifo_timing_ok;
  logic fifo_tag_ok;

  assign fifo_timing_ok = fifo_valid == accept_history_q[Latency-1];
  assign fifo_tag_ok = !fifo_valid || (fifo_entry.key_id == KeyIdWidth'(tag_history_q[Latency-1]));

  if (!OrderPart) begin : g_pipe
    always_comb begin
      if (rst_n) begin
        a_fifo_write_timing : assert (fifo_timing_ok);
        a_fifo_write_tag : assert (fifo_tag_ok);
      end
    end

    // Lookup requests of every table that lookups read or write

    logic [LookupPorts-1:0] lookup_req;
    logic [   RunWidth-1:0] lookup_run_q[LookupPorts];

    assign lookup_req = {
      u_top.u_key_hash.key_arb_req_c1,
      u_top.u_trie_walk.level_lk_req,
      u_top.u_result_merge.walk_arb_req_c35,
      u_top.u_overlay.lk_group_req_c0,
      u_top.u_overlay.lk_bucket_req_c3,
      u_top.u_overlay.lk_bucket_req_c3,
      u_top.u_underlay.lk_group_req_c0,
      u_top.u_underlay.lk_bucket_req_c3,
      u_top.u_underlay.lk_bucket_req_c3,
      u_top.u_nexthop.lk_nh_req_c0,
      {HostTables{u_top.u_long_prefix.u_host.lk_req_i}}
    };

    for (genvar port = 0; port < LookupPorts; port++) begin : g_run
      always_ff @(posedge clk_i or negedge rst_n) begin
        if (!rst_n) begin
          lookup_run_q[port] <= '0;
        end else begin
          lookup_run_q[port] <= lookup_req[port] ? lookup_run_q[port] + 1'b1 : '0;
        end
      end

      always_comb begin
        if (rst_n) begin
          a_slot_free : assert (32'(lookup_run_q[port]) < SlotRun);
        end
      end
    end

    // Reachability of the last FIFO write
    always_comb begin
      c_tag_write : cover (rst_n && fifo_valid && fifo_entry.key_id[0]);
    end

    // Helper invariants for k-induction
    // Every valid flop of the lookup path holds the accept of its age, every
    // key id that rides with a valid flop holds the tag of its age, and every
    // lookup request implies the valid of its age. An accept of age a was
    // taken when the admission slot counter read slot_q - 1 - a, which is
    // never the reserved slot, and that bounds each request's run.
    localparam int unsigned CtxWidth = $bits(gbl_lk_ctx_t);
    localparam int unsigned TagBit = CtxWidth - KeyIdWidth;
    localparam int unsigned NhCtxWidth = KeyIdWidth + $bits(gbl_action_e) + $bits(gbl_reason_e) +
        CodeWidth + $bits(gbl_match_src_e) + LenWidth + 2 + 2 * NexthopIdWidth;
    localparam int unsigned NhTagBit = NhCtxWidth - KeyIdWidth;
    localparam int unsigned AgeWalkOut = ClkWalkOut - 1;
    localparam int unsigned AgeMergeOut = ClkMergeOut - 1;
    localparam int unsigned AgeOverlayOut = ClkOverlayOut - 1;
    localparam int unsigned AgeUnderlayOut = ClkUnderlayOut - 1;
    // Age of each request, indexed as lookup_req (host ways first, seed last)
    localparam int unsigned PortAge[LookupPorts] = '{
        1, 1, 1, 1, 1, 1, 1, 1,
        AgeUnderlayOut, AgeUnderlayOut,
        AgeOverlayOut + 3, AgeOverlayOut + 3, AgeOverlayOut,
        AgeMergeOut + 3, AgeMergeOut + 3, AgeMergeOut,
        AgeWalkOut,
        0, 3 * 1, 3 * 2, 3 * 3, 3 * 4, 3 * 5, 3 * 6, 3 * 7,
        0
    };

    function automatic logic tag_ok(input logic [KeyIdWidth-1:0] key_id, input int unsigned age);
      return key_id == KeyIdWidth'(tag_history_q[age]);
    endfunction

    logic [3:0] slot;

    assign slot = u_top.u_admit.slot_q;

    for (genvar age = 0; age < Latency; age++) begin : g_age
      always_comb begin
        if (rst_n) begin
          h_accept_slot : assert (!accept_history_q[age] || (4'(slot - 4'(age) - 4'd1) != 4'd15));
          h_tag_accept : assert (!tag_history_q[age] || accept_history_q[age]);
        end
      end
    end

    for (genvar port = 0; port < LookupPorts; port++) begin : g_port_age
      always_comb begin
        if (rst_n) begin
          h_req_valid : assert (!lookup_req[port] || accept_history_q[PortAge[port]]);
          h_run_slot : assert (lookup_run_q[port] <= RunWidth'(4'(slot - 4'(PortAge[port]) - 4'd1)));
        end
      end
    end

    // Admission and the key delay line
    always_comb begin
      if (rst_n) begin
        h_lk : assert (lk_valid == accept_history_q[0]);
        h_lk_tag : assert (!lk_valid || tag_ok(u_top.admit_lk_key_c1.key_id, 0));
      end
    end

    for (genvar stage = 1; stage <= AgeWalkOut; stage++) begin : g_key_delay
      always_comb begin
        if (rst_n) begin
          h_key_valid : assert (u_top.u_key_delay.stage_valid[stage] == accept_history_q[stage]);
          h_key_tag :
          assert (!accept_history_q[stage] || tag_ok(u_top.u_key_delay.stage_data[stage], stage));
        end
      end
    end

    // Trie walk, three clocks a level
    for (genvar level = 0; level < Levels; level++) begin : g_level
      always_comb begin
        if (rst_n) begin
          h_level_c1 :
          assert (u_top.u_trie_walk.g_level[level].u_stage.u_level.valid_c1 ==
              accept_history_q[3*level+1]);
          h_level_c2 :
          assert (u_top.u_trie_walk.g_level[level].u_stage.u_level.valid_c2 ==
              accept_history_q[3*level+2]);
          h_level_out :
          assert (u_top.u_trie_walk.g_level[level].u_stage.u_level.lk_valid_o ==
              accept_history_q[3*level+3]);
          h_active_c1 :
          assert (!u_top.u_trie_walk.g_level[level].u_stage.u_level.active_c1 ||
              u_top.u_trie_walk.g_level[level].u_stage.u_level.valid_c1);
          h_active_c2 :
          assert (!u_top.u_trie_walk.g_level[level].u_stage.u_level.active_c2 ||
              u_top.u_trie_walk.g_level[level].u_stage.u_level.valid_c2);
          h_active_out :
          assert (!u_top.u_trie_walk.g_level[level].u_stage.u_level.lk_active_o ||
              u_top.u_trie_walk.g_level[level].u_stage.u_level.lk_valid_o);
        end
      end
    end

    // Result merge, both ECMP stages and the next-hop stage
    always_comb begin
      if (rst_n) begin
        h_walk_out : assert (u_top.u_trie_walk.walk_valid_o == accept_history_q[AgeWalkOut]);
        h_merge_c36 : assert (u_top.u_result_merge.rank_valid_c36 == accept_history_q[AgeWalkOut+1]);
        h_merge_c37 :
        assert (u_top.u_result_merge.u_rank_delay.stage_valid[1] == accept_history_q[AgeWalkOut+2]);
        h_merge_c38 : assert (u_top.u_result_merge.read_valid_c38 == accept_history_q[AgeWalkOut+3]);
        h_merge_out : assert (u_top.u_result_merge.ctx_valid_o == accept_history_q[AgeMergeOut]);
        h_merge_c36_tag :
        assert (!accept_history_q[AgeWalkOut+1] ||
            tag_ok(u_top.u_result_merge.rank_ctx_c36.key_id, AgeWalkOut + 1));
        h_merge_c37_tag :
        assert (!accept_history_q[AgeWalkOut+2] ||
            tag_ok(u_top.u_result_merge.u_rank_delay.stage_data[1][TagBit+:KeyIdWidth],
            AgeWalkOut + 2));
        h_merge_c38_tag :
        assert (!accept_history_q[AgeWalkOut+3] ||
            tag_ok(u_top.u_result_merge.read_ctx_c38.key_id, AgeWalkOut + 3));
        h_merge_out_tag :
        assert (!accept_history_q[AgeMergeOut] ||
            tag_ok(u_top.u_result_merge.ctx_o.key_id, AgeMergeOut));
        h_host_req : assert (!u_top.u_long_prefix.v6_c2 || accept_history_q[1]);

        h_ovl_c1 : assert (u_top.u_overlay.valid_c1 == accept_history_q[AgeMergeOut+1]);
        h_ovl_c2 :
        assert (u_top.u_overlay.u_front_delay.stage_valid[1] == accept_history_q[AgeMergeOut+2]);
        h_ovl_c3 : assert (u_top.u_overlay.valid_c3 == accept_history_q[AgeMergeOut+3]);
        h_ovl_c4 :
        assert (u_top.u_overlay.u_back_delay.stage_valid[1] == accept_history_q[AgeMergeOut+4]);
        h_ovl_c5 :
        assert (u_top.u_overlay.u_back_delay.stage_valid[2] == accept_history_q[AgeMergeOut+5]);
        h_ovl_out : assert (u_top.u_overlay.ctx_valid_o == accept_history_q[AgeOverlayOut]);
        h_ovl_bucket_req : assert (!u_top.u_overlay.lk_bucket_req_c3 || u_top.u_overlay.valid_c3);
        h_ovl_c1_tag :
        assert (!accept_history_q[AgeMergeOut+1] ||
            tag_ok(u_top.u_overlay.front_c1[TagBit+:KeyIdWidth], AgeMergeOut + 1));
        h_ovl_c2_tag :
        assert (!accept_history_q[AgeMergeOut+2] ||
            tag_ok(u_top.u_overlay.u_front_delay.stage_data[1][TagBit+:KeyIdWidth],
            AgeMergeOut + 2));
        h_ovl_c3_tag :
        assert (!accept_history_q[AgeMergeOut+3] ||
            tag_ok(u_top.u_overlay.ctx_c3.key_id, AgeMergeOut + 3));
        h_ovl_c4_tag :
        assert (!accept_history_q[AgeMergeOut+4] ||
            tag_ok(u_top.u_overlay.u_back_delay.stage_data[1][TagBit+:KeyIdWidth],
            AgeMergeOut + 4));
        h_ovl_c5_tag :
        assert (!accept_history_q[AgeMergeOut+5] ||
            tag_ok(u_top.u_overlay.u_back_delay.stage_data[2][TagBit+:KeyIdWidth],
            AgeMergeOut + 5));
        h_ovl_out_tag :
        assert (!accept_history_q[AgeOverlayOut] ||
            tag_ok(u_top.u_overlay.ctx_o.key_id, AgeOverlayOut));

        h_und_c1 : assert (u_top.u_underlay.valid_c1 == accept_history_q[AgeOverlayOut+1]);
        h_und_c2 :
        assert (u_top.u_underlay.u_front_delay.stage_valid[1] ==
            accept_history_q[AgeOverlayOut+2]);
        h_und_c3 : assert (u_top.u_underlay.valid_c3 == accept_history_q[AgeOverlayOut+3]);
        h_und_c4 :
        assert (u_top.u_underlay.u_back_delay.stage_valid[1] ==
            accept_history_q[AgeOverlayOut+4]);
        h_und_c5 :
        assert (u_top.u_underlay.u_back_delay.stage_valid[2] ==
            accept_history_q[AgeOverlayOut+5]);
        h_und_out : assert (u_top.u_underlay.ctx_valid_o == accept_history_q[AgeUnderlayOut]);
        h_und_bucket_req : assert (!u_top.u_underlay.lk_bucket_req_c3 || u_top.u_underlay.valid_c3);
        h_und_c1_tag :
        assert (!accept_history_q[AgeOverlayOut+1] ||
            tag_ok(u_top.u_underlay.front_c1[TagBit+:KeyIdWidth], AgeOverlayOut + 1));
        h_und_c2_tag :
        assert (!accept_history_q[AgeOverlayOut+2] ||
            tag_ok(u_top.u_underlay.u_front_delay.stage_data[1][TagBit+:KeyIdWidth],
            AgeOverlayOut + 2));
        h_und_c3_tag :
        assert (!accept_history_q[AgeOverlayOut+3] ||
            tag_ok(u_top.u_underlay.ctx_c3.key_id, AgeOverlayOut + 3));
        h_und_c4_tag :
        assert (!accept_history_q[AgeOverlayOut+4] ||
            tag_ok(u_top.u_underlay.u_back_delay.stage_data[1][TagBit+:KeyIdWidth],
            AgeOverlayOut + 4));
        h_und_c5_tag :
        assert (!accept_history_q[AgeOverlayOut+5] ||
            tag_ok(u_top.u_underlay.u_back_delay.stage_data[2][TagBit+:KeyIdWidth],
            AgeOverlayOut + 5));
        h_und_out_tag :
        assert (!accept_history_q[AgeUnderlayOut] ||
            tag_ok(u_top.u_underlay.ctx_o.key_id, AgeUnderlayOut));

        h_nh_c1 : assert (u_top.u_nexthop.valid_c1 == accept_history_q[AgeUnderlayOut+1]);
        h_nh_c2 :
        assert (u_top.u_nexthop.u_front_delay.stage_valid[1] ==
            accept_history_q[AgeUnderlayOut+2]);
        h_nh_c1_tag :
        assert (!accept_history_q[AgeUnderlayOut+1] ||
            tag_ok(u_top.u_nexthop.front_c1[NhTagBit+:KeyIdWidth], AgeUnderlayOut + 1));
        h_nh_c2_tag :
        assert (!accept_history_q[AgeUnderlayOut+2] ||
            tag_ok(u_top.u_nexthop.u_front_delay.stage_data[1][NhTagBit+:KeyIdWidth],
            AgeUnderlayOut + 2));
      end
    end
  end else begin : g_order
    always_comb begin
      if (rst_n) begin
        assume (fifo_timing_ok);
        assume (fifo_tag_ok);
      end
    end

    // Exactly one result per key, in order
    logic order_ok;

    assign order_ok = !rst_n || !res_fire ||
        ((owed_q != '0) && (res_tag == (tag_owed_q && (ahead_q == '0))));

    a_one_result_in_order :
    assert property (@(posedge clk_i) order_ok);

    // Reachability of a tagged result
    always_comb begin
      c_tag_result : cover (rst_n && res_fire && res_tag);
    end

    // Helper invariants for k-induction
    // The first group ties the harness's pipe counts to the accepted keys by
    // age. The rest tie a counter of the admission unit to the count of keys
    // owed, or place the tagged key in exactly one spot: the key register, the
    // pipe, one FIFO slot or the output register.
    localparam int unsigned StorePtrWidth = $clog2(StoreDepth);
    localparam int unsigned SumWidth = CreditWidth + 2;

    logic [CreditWidth-1:0] pipe_keys;
    logic [CreditWidth-1:0] pipe_older;

    always_comb begin
      logic tag_seen;
      pipe_keys  = '0;
      pipe_older = '0;
      tag_seen   = 1'b0;
      for (int age = 1; age < Latency; age++) begin
        pipe_keys = pipe_keys + CreditWidth'(accept_history_q[age]);
        if (tag_seen && accept_history_q[age]) begin
          pipe_older = pipe_older + 1'b1;
        end
        tag_seen = tag_seen || tag_history_q[age];
      end
    end

    always_comb begin
      if (rst_n) begin
        h_lk_history : assert (lk_valid == accept_history_q[0]);
        h_lk_tag : assert (!lk_valid || (u_top.admit_lk_key_c1.key_id == KeyIdWidth'(tag_history_q[0])));
        h_tag_onehot : assert ((tag_history_q & (tag_history_q - 1'b1)) == '0);
        h_tag_accept : assert ((tag_history_q & ~accept_history_q) == '0);
        h_tag_history_used : assert ((tag_history_q == '0) || tag_used_q);
        h_pipe_keys : assert (pipe_count_q == pipe_keys);
        h_pipe_tag : assert (pipe_tag_q == (tag_history_q[Latency-1:1] != '0));
        h_pipe_older : assert (!pipe_tag_q || (pipe_ahead_q == pipe_older));
      end
    end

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

    assign credit_count = u_top.u_admit.credit_count_q;
    assign store_rd_ptr = u_top.u_admit.store_rd_ptr_q;
    assign store_wr_ptr = u_top.u_admit.store_wr_ptr_q;
    assign store_count  = CreditWidth'(u_top.u_admit.store_count_q);

    for (genvar idx = 0; idx < StoreDepth; idx++) begin : g_store_tag
      assign store_tag[idx] = u_top.u_admit.store_entry_q[idx].key_id[0];
    end

    assign out_tag = res_valid && res_tag;
    assign store_has_tag = tag_owed_q && !lk_tag && !pipe_tag_q && !out_tag;
    assign held_sum = SumWidth'(lk_valid) + SumWidth'(pipe_count_q) + SumWidth'(store_count) +
        SumWidth'(res_valid);
    assign wr_ptr_sum = SumWidth'(store_rd_ptr) + SumWidth'(store_count);
    assign tag_store_pos = SumWidth'(ahead_q) - SumWidth'(res_valid);

    always_comb begin
      if (rst_n) begin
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
    end

    // Slot of the tagged key in the FIFO store
    logic [StorePtrWidth-1:0] tag_slot_q;
    logic                     store_write;
    logic                     store_wraps;
    logic [     SumWidth-1:0] tag_slot_pos;

    assign store_write = u_top.u_admit.store_write;
    assign store_wraps = store_wr_ptr <= store_rd_ptr;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        tag_slot_q <= '0;
      end else if (store_write && fifo_entry.key_id[0]) begin
        tag_slot_q <= store_wr_ptr;
      end
    end

    assign tag_slot_pos = (tag_slot_q >= store_rd_ptr) ? SumWidth'(tag_slot_q - store_rd_ptr) :
        SumWidth'(tag_slot_q) + SumWidth'(StoreDepth) - SumWidth'(store_rd_ptr);

    always_comb begin
      if (rst_n) begin
        h_tag_slot_range : assert (32'(tag_slot_q) < StoreDepth);
        h_tag_slot_pos : assert (!store_has_tag || (tag_slot_pos == tag_store_pos));
      end
    end

    // Only the tagged key's slot holds the tag among the queued slots
    for (genvar idx = 0; idx < StoreDepth; idx++) begin : g_tag_slot
      logic slot_queued;

      assign slot_queued = (store_count != '0) && (store_wraps ?
          ((StorePtrWidth'(idx) >= store_rd_ptr) || (StorePtrWidth'(idx) < store_wr_ptr)) :
          ((StorePtrWidth'(idx) >= store_rd_ptr) && (StorePtrWidth'(idx) < store_wr_ptr)));

      always_comb begin
        if (rst_n) begin
          h_tag_slot :
          assert (!slot_queued ||
              (store_tag[idx] == (store_has_tag && (tag_slot_q == StorePtrWidth'(idx)))));
        end
      end
    end
  end

endmodule
