// Allocation trace of one node allocator pool, written with +ALLOC_TRACE=name
// into the run's build folder as name.pool<N>
//
// One line per event in clock order. "R clock units held reserve" is a request
// taken into the slot, with the units the pool holds for it, "S clock" the
// sequencer starting it, "X clock" its refusal and "G clock base" its grant.
// "B clock base units held" is a free taken into the slot, "Q clock base order"
// a piece of it taken by the sequencer, and "L clock pending" a change of the
// pool's limbo flag. dv/scripts/alloc_replay.py replays such a trace under
// other placement rules.
module tb_alloc_trace
  import gbl_pkg::*;
  import gbl_node_alloc_pkg::*;
#(
    parameter int unsigned Pool     = 0,
    parameter int unsigned UnitBits = 8
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input gbl_alloc_seq_e                     state_q,
    input gbl_alloc_seq_e                     state_d,
    input logic                               alloc_valid_i,
    input logic                               alloc_ready_o,
    input logic                               alloc_reserve_i,
    input logic           [PoolAddrWidth-1:0] free_base_i,
    input logic                               free_valid_i,
    input logic                               free_ready_o,
    input logic           [   UnitsWidth-1:0] free_units_i,
    input logic           [     UnitsWidth:0] alloc_units,
    input logic           [     UnitsWidth:0] free_return_units,
    input logic                               rsp_grant,
    input logic                               rsp_refuse,
    input logic                               rsp_late_q,
    input logic           [     UnitBits-1:0] block_base,
    input logic           [     UnitBits-1:0] op_base_q,
    input logic                               free_take,
    input logic           [     UnitBits-1:0] free_base,
    input logic           [   OrderWidth-1:0] free_order,
    input logic                               limbo_pending_i,
    input logic           [   UnitsWidth-1:0] alloc_units_i
);

  int                      trace_file;
  longint                  clock_count;
  logic                    pending_q;
  logic                    taken_q;
  logic                    reserve_q;
  logic   [UnitsWidth-1:0] units_q;

  initial begin
    string name;
    string folder;
    string path;
    trace_file = 0;
    if ($value$plusargs("ALLOC_TRACE=%s", name)) begin
      if (!$value$plusargs("BUILD_DIR=%s", folder)) folder = ".";
      path = $sformatf("%s/%s.pool%0d", folder, name, Pool);
      trace_file = $fopen(path, "w");
      if (trace_file == 0) $fatal(1, "alloc trace: cannot open %s", path);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_count <= 0;
      pending_q   <= 1'b0;
      taken_q     <= 1'b0;
      reserve_q   <= 1'b0;
      units_q     <= '0;
    end else begin
      clock_count <= clock_count + 1;
      pending_q   <= limbo_pending_i;
      taken_q     <= alloc_valid_i && alloc_ready_o;
      reserve_q   <= alloc_reserve_i;
      units_q     <= alloc_units_i;
      if (trace_file != 0) begin
        if (limbo_pending_i != pending_q) begin
          $fdisplay(trace_file, "L %0d %0d", clock_count, limbo_pending_i);
        end
        // The slot rounds the units a clock after it takes them
        if (taken_q) begin
          $fdisplay(trace_file, "R %0d %0d %0d %0d", clock_count, units_q, alloc_units, reserve_q);
        end
        if ((state_q == SeqIdle) && (state_d == SeqPopRead)) begin
          $fdisplay(trace_file, "S %0d", clock_count);
        end
        if (rsp_refuse) $fdisplay(trace_file, "X %0d", clock_count);
        if (rsp_grant) begin
          $fdisplay(trace_file, "G %0d %0d", clock_count, rsp_late_q ? block_base : op_base_q);
        end
        if (free_valid_i && free_ready_o) begin
          $fdisplay(trace_file, "B %0d %0d %0d %0d", clock_count, free_base_i, free_units_i,
                    free_return_units);
        end
        if (free_take) $fdisplay(trace_file, "Q %0d %0d %0d", clock_count, free_base, free_order);
      end
    end
  end

  final if (trace_file != 0) $fclose(trace_file);

endmodule

bind gbl_node_alloc_pool tb_alloc_trace #(
    .Pool    (Pool),
    .UnitBits(UnitBits)
) u_alloc_trace (.*);
