// Block reuse rule of gbl_node_alloc
// Every unit of a block handed out stays marked until the block is freed, and
// for a free through limbo until the free's drain mark has passed. A
// successful allocation must return no marked unit. The formal harness
// formal/gbl_alloc_pool_fv.sv checks the pool side of the same rule.
// verilator lint_off UNUSEDSIGNAL
module gbl_node_alloc_reuse_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_node_alloc_pkg::*;
#(
    parameter int unsigned LimboDepth = 32,
    parameter logic [PoolCount-1:0][31:0] PoolUnits = gbl_pool_units_all()
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 alloc_valid_i,
    input logic                                 alloc_ready_o,
    input gbl_alloc_req_t                       alloc_req_i,
    input logic                                 alloc_done_o,
    input gbl_alloc_rsp_t                       alloc_rsp_o,
    input logic                                 free_valid_i,
    input logic                                 free_ready_o,
    input gbl_free_t                            free_i,
    input logic           [DrainCountWidth-1:0] retire_count_i
);

  localparam int unsigned RequestDepth = 16;
  localparam int unsigned RequestPtrWidth = $clog2(RequestDepth);
  localparam int unsigned WaitDepth = LimboDepth + 4;

  function automatic int unsigned max_units();
    int unsigned largest = 0;
    for (int unsigned pool = 0; pool < PoolCount; pool++) begin
      if (PoolUnits[pool] > largest) largest = PoolUnits[pool];
    end
    return largest;
  endfunction

  localparam int unsigned MaxUnits = max_units();

  // Units a block holds, rounded to whole rows where the pool's record takes two
  function automatic int unsigned held(input logic [PoolIdWidth-1:0] pool,
                                       input logic [UnitsWidth-1:0] unit_count);
    if (32'(pool) >= PoolCount) return 0;
    return 32'(gbl_alloc_round(
        gbl_alloc_pair(32'(pool), PoolUnits[pool]), (UnitsWidth + 1)'(unit_count)
    ));
  endfunction

  logic alloc_accept;
  logic free_accept;

  // A block taken whole from the reserve holds the reserve order, and its free
  // names the new array's size, so both count the whole block
  localparam int unsigned WholeUnits = 1 << gbl_alloc_largest_order(
      PoolResult, PoolUnits[PoolResult]
  );

  logic                            whole_out_q;
  logic        [PoolAddrWidth-1:0] whole_base_q;
  logic                            whole_free;
  gbl_free_t                       free_block;
  int unsigned                     handout_units;

  assign alloc_accept = alloc_valid_i && alloc_ready_o;
  assign free_accept  = free_valid_i && free_ready_o;

  // Requests in order, to know the pool and units of each response
  gbl_alloc_req_t                       request_q    [RequestDepth];
  logic           [RequestPtrWidth-1:0] request_wr_q;
  logic           [RequestPtrWidth-1:0] request_rd_q;
  gbl_alloc_req_t                       done_req;

  assign done_req = request_q[request_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_wr_q <= '0;
      request_rd_q <= '0;
    end else begin
      if (alloc_accept) request_wr_q <= request_wr_q + 1'b1;
      if (alloc_done_o) request_rd_q <= request_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_accept) request_q[request_wr_q] <= alloc_req_i;
  end

  // Marked largest, and frees waiting for their drain marks
  logic      marked_q    [PoolCount] [MaxUnits];
  logic      wait_valid_q[WaitDepth];
  gbl_free_t wait_free_q [WaitDepth];
  logic      handout;
  logic      reuse_hit;

  assign handout = alloc_done_o && alloc_rsp_o.ok && (32'(done_req.pool) < PoolCount);
  assign handout_units = alloc_rsp_o.whole ? WholeUnits : held(done_req.pool, done_req.unit_count);

  assign whole_free = whole_out_q && (32'(free_i.pool) == PoolResult)
      && (free_i.base == whole_base_q);

  always_comb begin
    free_block = free_i;
    if (whole_free) free_block.unit_count = UnitsWidth'(WholeUnits);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_out_q  <= 1'b0;
      whole_base_q <= '0;
    end else if (handout && alloc_rsp_o.whole) begin
      whole_out_q  <= 1'b1;
      whole_base_q <= alloc_rsp_o.base;
    end else if (free_accept && whole_free) begin
      whole_out_q <= 1'b0;
    end
  end

  always_comb begin
    reuse_hit = 1'b0;
    if (handout) begin
      for (int unsigned unit = 0; unit < handout_units; unit++) begin
        if ((32'(alloc_rsp_o.base) + unit < MaxUnits) &&
            marked_q[done_req.pool][32'(alloc_rsp_o.base)+unit]) begin
          reuse_hit = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pool = 0; pool < PoolCount; pool++) begin
        for (int unit = 0; unit < MaxUnits; unit++) begin
          marked_q[pool][unit] <= 1'b0;
        end
      end
      for (int slot = 0; slot < WaitDepth; slot++) begin
        wait_valid_q[slot] <= 1'b0;
      end
    end else begin
      // Waiting frees whose mark has passed release their largest
      for (int slot = 0; slot < WaitDepth; slot++) begin
        if (wait_valid_q[slot] && gbl_mark_passed(retire_count_i, wait_free_q[slot].mark)) begin
          wait_valid_q[slot] <= 1'b0;
          for (
              int unsigned unit = 0;
              unit < held(wait_free_q[slot].pool, wait_free_q[slot].unit_count);
              unit++
          ) begin
            if (32'(wait_free_q[slot].base) + unit < MaxUnits) begin
              marked_q[wait_free_q[slot].pool][32'(wait_free_q[slot].base)+unit] <= 1'b0;
            end
          end
        end
      end
      // A free of unpublished blocks releases at once, any other waits
      if (free_accept && (32'(free_i.pool) < PoolCount)) begin
        if (free_i.now || gbl_mark_passed(retire_count_i, free_i.mark)) begin
          for (
              int unsigned unit = 0; unit < held(free_block.pool, free_block.unit_count); unit++
          ) begin
            if (32'(free_i.base) + unit < MaxUnits) begin
              marked_q[free_i.pool][32'(free_i.base)+unit] <= 1'b0;
            end
          end
        end else begin
          for (int slot = WaitDepth - 1; slot >= 0; slot--) begin
            if (!wait_valid_q[slot]) begin
              wait_valid_q[slot] <= 1'b1;
              wait_free_q[slot]  <= free_block;
              break;
            end
          end
        end
      end
      if (handout) begin
        for (int unsigned unit = 0; unit < handout_units; unit++) begin
          if (32'(alloc_rsp_o.base) + unit < MaxUnits) begin
            marked_q[done_req.pool][32'(alloc_rsp_o.base)+unit] <= 1'b1;
          end
        end
      end
    end
  end

  a_alloc_not_reachable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_done_o && alloc_rsp_o.ok && (32'(done_req.pool) < PoolCount) |-> !reuse_hit)
  else $error("allocation returned a unit that is handed out or still in limbo");

endmodule

bind gbl_node_alloc gbl_node_alloc_reuse_chk #(
    .LimboDepth(LimboDepth),
    .PoolUnits (PoolUnits)
) u_reuse_chk (.*);
