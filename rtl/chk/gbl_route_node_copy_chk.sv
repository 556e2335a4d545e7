// Assertions for one node bank's copier of the route engine
module gbl_route_node_copy_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
#(
    parameter int unsigned Lanes = 1,
    localparam int unsigned LineWidth = Lanes * RowWidth
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                job_valid_i,
    input gbl_route_node_job_t                 job_i,
    input logic                                job_busy_o,
    input gbl_mnt_req_t                        mnt_req_o,
    input logic                                mnt_lock_o,
    input logic                                mnt_gnt_i,
    input logic                [LineWidth-1:0] line_wdata_o,
    input logic                                scan_valid_o,
    input logic                [   Stride-1:0] scan_pos_o,
    input gbl_route_node_job_t                 job,
    input logic                                active
);

  localparam int unsigned LaneShift = (Lanes > 1) ? $clog2(Lanes) : 0;
  localparam logic [MntAddrWidth-1:0] LaneMask = MntAddrWidth'(Lanes - 1);

  logic        [ Lanes-1:0] line_inside;
  logic                     line_access;
  logic                     granted;
  logic                     start;
  int unsigned              start_old_count;
  int unsigned              start_new_count;
  int unsigned              start_old_rows;
  int unsigned              start_new_rows;
  int unsigned              read_limit_q;
  int unsigned              write_limit_q;
  int unsigned              old_first_line_q;
  int unsigned              old_last_line_q;
  int unsigned              reads_q;
  int unsigned              writes_q;
  int unsigned              rmws_q;
  logic                     scan_seen_q;
  logic        [Stride-1:0] scan_last_q;

  assign line_access = mnt_req_o.valid && mnt_req_o.lanes != '0;
  assign granted = mnt_req_o.valid && mnt_gnt_i;
  assign start = job_valid_i && !job_busy_o;

  // Rows of the old and new arrays of a starting job
  function automatic int unsigned rows_spanned(input int unsigned base, input bit leaf,
                                               input int unsigned count);
    if (count == 0) return 0;
    if (!leaf) return count;
    return ((base + count - 1) >> 1) - (base >> 1) + 1;
  endfunction

  always_comb begin
    start_old_count = $countones(job_i.old_bits);
    start_new_count = $countones(job_i.new_bits);
    start_old_rows  = rows_spanned(32'(job_i.old_base), job_i.old_leaf, start_old_count);
    start_new_rows  = rows_spanned(32'(job_i.new_base), job_i.new_leaf, start_new_count);
  end

  // Lanes of the request's line that lie wholly inside the job's new array
  always_comb begin
    int unsigned first;
    int unsigned unit_count;
    first = 32'(job.new_base);
    unit_count = job.new_leaf ? $countones(job.new_bits) : 2 * $countones(job.new_bits);
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      int unsigned row;
      row = 32'(mnt_req_o.addr) + lane;
      line_inside[lane] = 2 * row >= first && 2 * row + 2 <= first + unit_count;
    end
  end

  // Accesses of the running job and its limits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_limit_q     <= 0;
      write_limit_q    <= 0;
      old_first_line_q <= 0;
      old_last_line_q  <= 0;
      reads_q          <= 0;
      writes_q         <= 0;
      rmws_q           <= 0;
      scan_seen_q      <= 1'b0;
      scan_last_q      <= '0;
    end else if (start) begin
      read_limit_q     <= ((start_old_rows + Lanes - 1) >> LaneShift) + 1;
      write_limit_q    <= ((start_new_rows + Lanes - 1) >> LaneShift) + 1;
      old_first_line_q <= (32'(job_i.old_base) >> 1) >> LaneShift;
      old_last_line_q  <= (((32'(job_i.old_base) >> 1) + start_old_rows) - 1) >> LaneShift;
      reads_q          <= 0;
      writes_q         <= 0;
      rmws_q           <= 0;
      scan_seen_q      <= 1'b0;
    end else begin
      if (granted && line_access && !mnt_req_o.we) reads_q <= reads_q + 1;
      if (granted && line_access && mnt_req_o.we) writes_q <= writes_q + 1;
      if (granted && !line_access && !mnt_req_o.we && mnt_lock_o) rmws_q <= rmws_q + 1;
      if (scan_valid_o) begin
        scan_seen_q <= 1'b1;
        scan_last_q <= scan_pos_o;
      end
    end
  end

  // A line write marks only rows wholly inside the job's new array, so a
  // neighbour's row or a half that the allocator owns is never written
  a_line_write_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_access && mnt_req_o.we |-> active && (mnt_req_o.lanes[Lanes-1:0] & ~line_inside) == '0);

  a_line_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_access |-> (mnt_req_o.addr & LaneMask) == '0
        && (mnt_req_o.lanes & ~MntLanes'({Lanes{1'b1}})) == '0);

  // A line read lies between the lines of the old array's first and last rows
  a_line_read_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_access && !mnt_req_o.we |-> active
        && (32'(mnt_req_o.addr) >> LaneShift) >= old_first_line_q
        && (32'(mnt_req_o.addr) >> LaneShift) <= old_last_line_q);

  // Requests, and a line write's data, are held until the grant
  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mnt_req_o.valid && !mnt_gnt_i |=> mnt_req_o.valid && $stable(
      mnt_req_o
  ));

  a_line_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_access && mnt_req_o.we && !mnt_gnt_i |=> $stable(
      line_wdata_o
  ));

  // A scan writes nothing, and its stream runs only inside it, in child order
  a_scan_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active && job.scan |-> !(mnt_req_o.valid && mnt_req_o.we));

  a_scan_stream_in_scan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_valid_o |-> active && job.scan && job.old_bits[scan_pos_o] && job.new_bits[scan_pos_o]);

  a_scan_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_valid_o && scan_seen_q |-> scan_pos_o > scan_last_q);

  // Line accesses never come under the read-modify-write's lock
  a_line_no_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_access |-> !mnt_lock_o);

  // At most ceil(n / Lanes) + 1 line reads over n old rows, as many line
  // writes over the new rows, and two read-modify-writes
  a_read_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    granted && line_access && !mnt_req_o.we |-> reads_q < read_limit_q);

  a_write_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    granted && line_access && mnt_req_o.we |-> writes_q < write_limit_q);

  a_rmw_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    granted && !line_access && !mnt_req_o.we && mnt_lock_o |-> rmws_q < 2);

  // A line write with lanes outside the mask, a read-modify-write and a scan
  if (Lanes > 1) begin : g_line_covers
    c_partial_line_write :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      granted && line_access && mnt_req_o.we && !mnt_req_o.lanes[0]
        && !mnt_req_o.lanes[Lanes-1]);
  end

  c_rmw :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    granted && !line_access && mnt_req_o.we && mnt_lock_o);

  c_scan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scan_valid_o);

endmodule

bind gbl_route_node_copy gbl_route_node_copy_chk #(
    .Lanes(Lanes)
) u_route_node_copy_chk (
    .*,
    .job   (job_q),
    .active(active_q)
);
