// Formal harness of gbl_node_alloc_pool, result pool: an allocation never returns a block in use
//
// Only the result pool is harnessed, because in the formal build a node pool's
// leaf is too narrow for its free record. The pool's table is a model of the
// result memory behind its port: empty after initialization, a write takes
// effect at its grant and a read returns two clocks after it. The solver
// allocates and frees at will, but frees only blocks that are handed out, as
// the limbo FIFO of gbl_node_alloc does once their drain marks have passed; the
// limbo itself is outside this harness. Between the pool's accesses the route
// engine may write any word into a handed-out unit, with both entries'
// reserved bits clear and good parity, as a live result word has. A shadow map
// marks every unit handed out and not yet freed, and we assert that a
// successful allocation is aligned, leaves out the pool's last unit and
// returns no marked unit, and that every request stays inside the memory.
module gbl_alloc_pool_fv
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       init_done_i,
    input logic                       alloc_valid_i,
    input logic [     OrderWidth-1:0] alloc_order_i,
    input logic                       rsp_ack_i,
    input logic                       free_valid_i,
    input logic [  PoolAddrWidth-1:0] free_base_i,
    input logic [     OrderWidth-1:0] free_order_i,
    input logic                       limbo_pending_i,
    input logic                       mnt_gnt_i,
    input logic                       perr_ack_i,
    input logic                       live_write_i,
    input logic [  PoolAddrWidth-1:0] live_addr_i,
    input logic [ResultWordWidth-1:0] live_data_i
);

  localparam int unsigned Units = ResultWords;
  localparam int unsigned UnitBits = $clog2(Units);
  localparam int unsigned EntryRsvdBit = ResultEntryWidth - 1;
  localparam int unsigned ParityBit = ResultWordWidth - 1;

  typedef logic [UnitBits-1:0] unit_t;

  // Start in reset, then stay out of it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Initialization finishes once
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (init_done_i) begin
      init_done_q <= 1'b1;
    end
  end

  always_comb begin
    assume (!init_done_q || init_done_i);
  end

  // Unit under proof
  logic                              built;
  logic                              alloc_ready;
  logic                              rsp_valid;
  gbl_alloc_rsp_t                    rsp;
  logic                              free_ready;
  gbl_mnt_req_t                      mnt_req;
  logic                              mnt_lock;
  gbl_mnt_rsp_t                      mnt_rsp;
  logic                              perr_valid;
  logic           [MntAddrWidth-1:0] perr_addr;
  gbl_pool_stat_t                    stat;

  gbl_node_alloc_pool #(
      .Pool(PoolResult)
  ) u_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .built_o        (built),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ready_o  (alloc_ready),
      .alloc_order_i  (alloc_order_i),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ack_i      (rsp_ack_i),
      .free_valid_i   (free_valid_i),
      .free_ready_o   (free_ready),
      .free_base_i    (free_base_i),
      .free_order_i   (free_order_i),
      .limbo_pending_i(limbo_pending_i),
      .mnt_req_o      (mnt_req),
      .mnt_lock_o     (mnt_lock),
      .mnt_gnt_i      (mnt_gnt_i),
      .mnt_rsp_i      (mnt_rsp),
      .perr_valid_o   (perr_valid),
      .perr_addr_o    (perr_addr),
      .perr_ack_i     (perr_ack_i),
      .stat_o         (stat)
  );

  // Result memory behind the port
  logic  [ResultWordWidth-1:0] ram_q          [Units];
  logic                        read_c1_q;
  logic                        read_c2_q;
  logic  [ResultWordWidth-1:0] read_data_c1_q;
  logic  [ResultWordWidth-1:0] read_data_c2_q;
  logic                        port_grant;
  logic                        live_write;
  logic  [ResultWordWidth-1:0] live_word;
  unit_t                       req_unit;

  assign port_grant = mnt_gnt_i && mnt_req.valid;
  assign req_unit   = unit_t'(mnt_req.addr);

  always_comb begin
    assume (!mnt_gnt_i || mnt_req.valid);
    if (rst_ni && mnt_req.valid) begin
      a_port_in_range : assert (mnt_req.addr < MntAddrWidth'(Units));
    end
  end

  // A live word has both reserved bits clear and good parity
  always_comb begin
    live_word                                = live_data_i;
    live_word[EntryRsvdBit]                  = 1'b0;
    live_word[ResultEntryWidth+EntryRsvdBit] = 1'b0;
    live_word[ParityBit]                     = 1'b0;
    live_word[ParityBit]                     = ^live_word;
  end

  // Empty after initialization; the harness starts in reset, so an initial
  // value stands for the initialization writes
  initial begin
    for (int unit = 0; unit < Units; unit++) begin
      ram_q[unit] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_grant && mnt_req.we) begin
      ram_q[req_unit] <= ResultWordWidth'(mnt_req.wdata);
    end else if (live_write) begin
      ram_q[unit_t'(live_addr_i)] <= live_word;
    end
  end

  always_ff @(posedge clk_i) begin
    read_data_c1_q <= ram_q[req_unit];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_c1_q      <= 1'b0;
      read_c2_q      <= 1'b0;
      read_data_c2_q <= '0;
    end else begin
      read_c1_q      <= port_grant && !mnt_req.we;
      read_c2_q      <= read_c1_q;
      read_data_c2_q <= read_data_c1_q;
    end
  end

  always_comb begin
    mnt_rsp        = '0;
    mnt_rsp.rvalid = read_c2_q;
    mnt_rsp.rdata  = MntDataWidth'(read_data_c2_q);
  end

  // Units handed out and not yet freed
  logic  [     Units-1:0] marked_q;
  logic  [     Units-1:0] live_base_q;
  logic  [OrderWidth-1:0] live_order_q  [Units];
  logic  [OrderWidth-1:0] req_order_q;
  logic                   handout;
  logic                   free_accept;
  logic  [     Units-1:0] handout_units;
  logic  [     Units-1:0] free_units;
  unit_t                  rsp_base;

  assign handout     = rsp_valid && rsp_ack_i && rsp.ok;
  assign free_accept = free_valid_i && free_ready;
  assign rsp_base    = unit_t'(rsp.base);

  always_comb begin
    for (int unit = 0; unit < Units; unit++) begin
      handout_units[unit] = (32'(unit) >= 32'(rsp_base)) &&
          (32'(unit) < 32'(rsp_base) + (32'(1) << req_order_q));
      free_units[unit] = (32'(unit) >= 32'(free_base_i)) &&
          (32'(unit) < 32'(free_base_i) + (32'(1) << free_order_i));
    end
  end

  // Requests as gbl_node_alloc makes them
  always_comb begin
    assume (!rsp_ack_i || rsp_valid);
    assume (32'(alloc_order_i) < UnitBits);
    assume (!free_valid_i || (live_base_q[unit_t'(free_base_i)] &&
        (live_order_q[unit_t'(free_base_i)] == free_order_i) &&
        (32'(free_base_i) < Units)));
  end

  assign live_write = live_write_i && !port_grant && !mnt_lock &&
      (32'(live_addr_i) < Units) && marked_q[unit_t'(live_addr_i)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_order_q <= '0;
    end else if (alloc_valid_i && alloc_ready) begin
      req_order_q <= alloc_order_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q    <= '0;
      live_base_q <= '0;
    end else begin
      marked_q <= (marked_q | (handout ? handout_units : '0)) & ~(free_accept ? free_units : '0);
      if (free_accept) begin
        live_base_q[unit_t'(free_base_i)] <= 1'b0;
      end
      if (handout) begin
        live_base_q[rsp_base] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (handout) begin
      live_order_q[rsp_base] <= req_order_q;
    end
  end

  // An allocation returns a free, aligned block below the last unit
  always_comb begin
    if (rst_ni && handout) begin
      a_alloc_aligned : assert ((32'(rsp_base) & ((32'(1) << req_order_q) - 1)) == 0);
      a_alloc_last_unit :
      assert (!handout_units[Units-1] && (32'(rsp_base) + (32'(1) << req_order_q) <= Units));
      a_alloc_unmarked : assert ((handout_units & marked_q) == '0);
    end
  end

  // Reachability: a block handed out while another one is in use
  always_comb begin
    c_handout : cover (rst_ni && handout);
    c_handout_beside_live : cover (rst_ni && handout && (marked_q != '0));
  end

endmodule
