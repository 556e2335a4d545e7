// Route engine port on one node bank: walk reads, child-array copies, scans and words
//
// We take one job at a time and walk its old and new child bits together, one
// child a clock, reading the old array a line at a time into a one-line buffer
// when the walk first needs a child of a line, and packing the new rows into a
// line register that is written with a lane mask. A leaf that goes alone into
// a row is merged into it by a read-modify-write under the table lock, because
// the other half belongs to another block or a free record. A scan job writes
// nothing and passes the nodes it names on the scan stream instead.
module gbl_route_node_copy
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_route_pkg::*;
#(
    parameter int unsigned Lanes = 1,
    localparam int unsigned LineWidth = Lanes * RowWidth
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   walk_req_i,
    input  logic                [MntAddrWidth-1:0] walk_row_i,
    output logic                                   walk_gnt_o,
    output logic                                   walk_rvalid_o,
    output logic                [    RowWidth-1:0] walk_rdata_o,
    input  logic                                   job_valid_i,
    input  gbl_route_node_job_t                    job_i,
    output logic                                   job_busy_o,
    output logic                                   write_gnt_o,
    output gbl_mnt_req_t                           mnt_req_o,
    output logic                                   mnt_lock_o,
    input  logic                                   mnt_gnt_i,
    input  gbl_mnt_rsp_t                           mnt_rsp_i,
    output logic                [   LineWidth-1:0] line_wdata_o,
    input  logic                [   LineWidth-1:0] line_rdata_i,
    output logic                                   scan_valid_o,
    output logic                [      Stride-1:0] scan_pos_o,
    output logic                [    RowWidth-1:0] scan_word_o
);

  localparam int unsigned LaneShift = (Lanes > 1) ? $clog2(Lanes) : 0;
  localparam int unsigned LaneBits = (Lanes > 1) ? LaneShift : 1;
  localparam logic [LaneBits-1:0] LastLane = LaneBits'(Lanes - 1);
  localparam logic [MntAddrWidth-1:0] LaneMask = MntAddrWidth'(Lanes - 1);
  localparam logic [MntLanes-1:0] LineLanes = MntLanes'({Lanes{1'b1}});
  localparam int unsigned LoneDepth = 2;
  localparam int unsigned LoneCountWidth = $clog2(LoneDepth + 1);
  localparam int unsigned PosWidth = $clog2(ChildBits);

  if ((Lanes == 0) || ((1 << LaneShift) != Lanes) || (Lanes > MntLanes)) begin : g_lane_count
    $error("a line holds a power of two of rows, no more than a request's lane mask");
  end

  if (RowWidth != 2 * HalfWidth) begin : g_row_halves
    $error("a row must hold exactly two half rows");
  end

  typedef enum logic [1:0] {
    TagWalk = 2'd0,
    TagCopy = 2'd1,
    TagRmw  = 2'd2
  } tag_e;

  typedef enum logic [1:0] {
    RmwIdle  = 2'd0,
    RmwWait  = 2'd1,
    RmwWrite = 2'd2,
    RmwGrant = 2'd3
  } rmw_e;

  // A leaf that goes alone into a row, in the half that sel names
  typedef struct packed {
    logic [MntAddrWidth-1:0] row;
    logic                    sel;
    logic [HalfWidth-1:0]    half;
  } lone_t;

  typedef struct packed {
    logic valid;
    tag_e tag;
  } read_tag_t;

  typedef logic [Lanes-1:0][RowWidth-1:0] line_rows_t;

  gbl_route_node_job_t                      job_q;
  logic                                     active_q;

  logic                [     ChildBits-1:0] cs_mask_q;
  logic                [  NodePtrWidth-1:0] old_half_q;
  logic                [  NodePtrWidth-1:0] new_half_q;
  logic                                     lo_valid_q;
  logic                [     HalfWidth-1:0] lo_half_q;

  line_rows_t                               buf_rows_q;
  logic                [  MntAddrWidth-1:0] buf_line_q;
  logic                                     buf_valid_q;
  logic                                     read_open_q;
  logic                [  MntAddrWidth-1:0] read_line_q;

  line_rows_t                               pack_rows_q;
  logic                [         Lanes-1:0] pack_mask_q;
  logic                [  MntAddrWidth-1:0] pack_line_q;
  logic                                     pack_full_q;

  lone_t                                    lone_q          [LoneDepth];
  logic                                     lone_wr_q;
  logic                                     lone_rd_q;
  logic                [LoneCountWidth-1:0] lone_count_q;

  rmw_e                                     rmw_state_q;
  logic                [      RowWidth-1:0] rmw_row_q;
  logic                                     lock_q;

  gbl_mnt_req_t                             req_q;
  tag_e                                     req_tag_q;
  line_rows_t                               req_line_q;
  read_tag_t                                tag_c1;
  read_tag_t                                tag_c2;

  logic                                     scan_valid_q;
  logic                [        Stride-1:0] scan_pos_q;
  logic                [      RowWidth-1:0] scan_word_q;

  logic                                     job_start;
  logic                                     job_done;

  logic                [      PosWidth-1:0] cs_pos;
  logic                                     cs_any;
  logic                                     cs_old;
  logic                                     cs_is_new;
  logic                                     cs_take;
  logic                                     cs_write;
  logic                                     cs_step;

  logic                [  MntAddrWidth-1:0] old_row;
  logic                [  MntAddrWidth-1:0] old_line;
  logic                [      LaneBits-1:0] old_lane;
  logic                                     buf_hit;
  logic                [      RowWidth-1:0] take_row;
  logic                [     HalfWidth-1:0] take_half;
  logic                                     line_need;

  logic                [  MntAddrWidth-1:0] new_row;
  logic                [      LaneBits-1:0] new_lane;
  logic                                     to_pack;
  logic                                     to_lone;
  logic                                     to_lo;
  logic                                     write_ready;
  logic                [      RowWidth-1:0] emit_row;
  logic                [     HalfWidth-1:0] emit_half;
  logic                [      RowWidth-1:0] pack_data;
  logic                                     pack_push;
  logic                                     pack_go;
  logic                                     lone_push;
  logic                                     flush_lo;
  lone_t                                    lone_push_entry;
  lone_t                                    lone_head;
  logic                                     lone_pop;

  logic                                     slot_free;
  logic                                     req_granted;
  logic                                     rmw_idle;
  logic                                     load_rmw_read;
  logic                                     load_rmw_write;
  logic                                     load_write;
  logic                                     load_walk;
  logic                                     load_read;
  logic                                     rsp_walk;
  logic                                     rsp_copy;
  logic                                     rsp_rmw;
  logic                                     unused_job;

  // ---------------------------------------------------------------------------
  // Word forms
  // ---------------------------------------------------------------------------

  function automatic logic [RowWidth-1:0] node_row(input gbl_node_t node, input logic bad);
    return {^node ^ bad, node};
  endfunction

  function automatic logic [HalfWidth-1:0] node_half(input logic [InternalBits-1:0] internal,
                                                     input logic [ResultPtrWidth-1:0] result_base);
    gbl_leaf_t leaf;
    leaf.internal_bitmap = internal;
    leaf.result_base     = result_base;
    return {^leaf, leaf};
  endfunction

  // A leaf becomes the prefix part of a node with no children, whichever its
  // form; a bad half stays bad
  function automatic logic [RowWidth-1:0] leaf_to_row(input logic [HalfWidth-1:0] half);
    gbl_node_t node;
    node = '0;
    {node.internal_bitmap, node.result_base} = half[LeafWidth-1:0];
    return node_row(node, ^half);
  endfunction

  // A childless full node becomes a leaf of its prefix part; a bad row stays bad
  function automatic logic [HalfWidth-1:0] row_to_leaf(input logic [RowWidth-1:0] row);
    logic [LeafWidth-1:0] leaf;
    leaf = row[LeafWidth-1:0];
    return {^leaf ^ ^row, leaf};
  endfunction

  // ---------------------------------------------------------------------------
  // Rows, lines and lanes
  // ---------------------------------------------------------------------------

  function automatic logic [MntAddrWidth-1:0] row_of(input logic [NodePtrWidth-1:0] half_addr);
    return MntAddrWidth'(half_addr >> 1);
  endfunction

  // A line is named by the row of its lane 0
  function automatic logic [MntAddrWidth-1:0] line_of(input logic [MntAddrWidth-1:0] row);
    return row & ~LaneMask;
  endfunction

  function automatic logic [LaneBits-1:0] lane_of(input logic [MntAddrWidth-1:0] row);
    return (Lanes > 1) ? LaneBits'(row & LaneMask) : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Child walk
  // ---------------------------------------------------------------------------

  assign job_start = job_valid_i && !active_q;

  // A copy steps over old and new bits, a scan over the old ones alone
  assign cs_pos = PosWidth'(gbl_route_first_set(128'(cs_mask_q)));
  assign cs_any = |cs_mask_q;
  assign cs_old = job_q.old_bits[cs_pos];
  assign cs_is_new = !job_q.scan && job_q.new_valid && cs_pos == job_q.new_pos;
  assign cs_take = cs_old && job_q.new_bits[cs_pos] && !cs_is_new;
  assign cs_write = !job_q.scan && (cs_is_new || cs_take);

  // Old child in the buffer
  assign old_row = row_of(old_half_q);
  assign old_line = line_of(old_row);
  assign old_lane = lane_of(old_row);
  assign buf_hit = buf_valid_q && buf_line_q == old_line;
  // A line of one row has no lane to select
  if (Lanes > 1) begin : g_take_lane
    assign take_row = buf_rows_q[old_lane];
  end else begin : g_take_row
    logic unused_old_lane;

    assign unused_old_lane = ^old_lane;
    assign take_row        = buf_rows_q[0];
  end
  assign take_half = old_half_q[0] ? take_row[2*HalfWidth-1:HalfWidth] : take_row[HalfWidth-1:0];
  assign line_need = active_q && cs_any && cs_take && !buf_hit && !read_open_q;

  // Where the new child goes. A leaf at an even half waits in the low-half
  // register for its pair, a leaf at an odd half joins it, and an odd leaf
  // with no pair is the first of an array that starts on an odd half.
  assign new_row = row_of(new_half_q);
  assign new_lane = lane_of(new_row);
  assign to_pack = !job_q.new_leaf || (new_half_q[0] && lo_valid_q);
  assign to_lone = job_q.new_leaf && new_half_q[0] && !lo_valid_q;
  assign to_lo = job_q.new_leaf && !new_half_q[0];
  assign write_ready = to_pack ? !pack_full_q
      : to_lone ? lone_count_q != LoneCountWidth'(LoneDepth) : 1'b1;

  assign cs_step = active_q && cs_any && (!cs_take || buf_hit) && (!cs_write || write_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cs_mask_q  <= '0;
      old_half_q <= '0;
      new_half_q <= '0;
      lo_valid_q <= 1'b0;
    end else if (job_start) begin
      cs_mask_q  <= job_i.scan ? job_i.old_bits : (job_i.old_bits | job_i.new_bits);
      old_half_q <= job_i.old_base;
      new_half_q <= job_i.new_base;
      lo_valid_q <= 1'b0;
    end else begin
      if (cs_step) begin
        cs_mask_q[cs_pos] <= 1'b0;
      end
      if (cs_step && cs_old) begin
        old_half_q <= old_half_q + (job_q.old_leaf ? NodePtrWidth'(1) : NodePtrWidth'(2));
      end
      if (cs_step && cs_write) begin
        new_half_q <= new_half_q + (job_q.new_leaf ? NodePtrWidth'(1) : NodePtrWidth'(2));
      end
      if (cs_step && cs_write && to_lo) begin
        lo_valid_q <= 1'b1;
      end else if ((cs_step && cs_write && to_pack) || flush_lo) begin
        lo_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cs_step && cs_write && to_lo) begin
      lo_half_q <= emit_half;
    end
  end

  // ---------------------------------------------------------------------------
  // Line buffer
  // ---------------------------------------------------------------------------

  assign rsp_walk = mnt_rsp_i.rvalid && tag_c2.valid && tag_c2.tag == TagWalk;
  assign rsp_copy = mnt_rsp_i.rvalid && tag_c2.valid && tag_c2.tag == TagCopy;
  assign rsp_rmw = mnt_rsp_i.rvalid && tag_c2.valid && tag_c2.tag == TagRmw;

  assign walk_rvalid_o = rsp_walk;
  assign walk_rdata_o = mnt_rsp_i.rdata[RowWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= 1'b0;
      buf_line_q  <= '0;
      read_open_q <= 1'b0;
      read_line_q <= '0;
    end else begin
      if (job_start) begin
        buf_valid_q <= 1'b0;
      end else if (rsp_copy) begin
        buf_valid_q <= 1'b1;
        buf_line_q  <= read_line_q;
      end
      if (load_read) begin
        read_open_q <= 1'b1;
        read_line_q <= old_line;
      end else if (rsp_copy) begin
        read_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_copy) begin
      buf_rows_q <= line_rows_t'(line_rdata_i);
    end
  end

  // ---------------------------------------------------------------------------
  // New rows
  // ---------------------------------------------------------------------------

  always_comb begin
    if (cs_is_new) begin
      emit_row = node_row(job_q.new_word, 1'b0);
    end else if (job_q.old_leaf) begin
      emit_row = leaf_to_row(take_half);
    end else begin
      emit_row = take_row;
    end
    if (cs_is_new) begin
      emit_half = node_half(job_q.new_word.internal_bitmap, job_q.new_word.result_base);
    end else if (!job_q.old_leaf) begin
      emit_half = row_to_leaf(take_row);
    end else begin
      emit_half = take_half;
    end
  end

  assign pack_data = job_q.new_leaf ? {emit_half, lo_half_q} : emit_row;
  assign pack_push = cs_step && cs_write && to_pack;

  // The line register goes out when its last lane is filled, and after the
  // walk has ended
  assign pack_go   = pack_mask_q != '0 && (pack_full_q || !cs_any);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_mask_q <= '0;
      pack_line_q <= '0;
      pack_full_q <= 1'b0;
    end else if (job_start || load_write) begin
      pack_mask_q <= '0;
      pack_full_q <= 1'b0;
    end else if (pack_push) begin
      pack_mask_q[new_lane] <= 1'b1;
      pack_line_q           <= line_of(new_row);
      pack_full_q           <= new_lane == LastLane;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_push) begin
      pack_rows_q[new_lane] <= pack_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Lone leaves
  // ---------------------------------------------------------------------------

  // The last leaf of an array that ends on an even half has no pair
  assign flush_lo = active_q && !cs_any && lo_valid_q && lone_count_q != LoneCountWidth'(LoneDepth);
  assign lone_push = (cs_step && cs_write && to_lone) || flush_lo;

  always_comb begin
    lone_push_entry.row  = new_row;
    lone_push_entry.sel  = !flush_lo;
    lone_push_entry.half = flush_lo ? lo_half_q : emit_half;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < LoneDepth; entry++) begin
        lone_q[entry] <= '0;
      end
    end else if (lone_push) begin
      lone_q[lone_wr_q] <= lone_push_entry;
    end
  end

  assign lone_head = lone_q[lone_rd_q];
  assign lone_pop  = rmw_state_q == RmwGrant && req_granted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lone_wr_q    <= 1'b0;
      lone_rd_q    <= 1'b0;
      lone_count_q <= '0;
    end else begin
      if (lone_push) lone_wr_q <= !lone_wr_q;
      if (lone_pop) lone_rd_q <= !lone_rd_q;
      lone_count_q <= lone_count_q + LoneCountWidth'(lone_push) - LoneCountWidth'(lone_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Port requests
  // ---------------------------------------------------------------------------

  // Read-modify-write first, then line writes, then the walk, then line reads
  assign req_granted = req_q.valid && mnt_gnt_i;
  assign slot_free = !req_q.valid || mnt_gnt_i;
  assign rmw_idle = rmw_state_q == RmwIdle;
  assign load_rmw_read = slot_free && rmw_idle && lone_count_q != '0;
  assign load_rmw_write = slot_free && rmw_state_q == RmwWrite;
  assign load_write = slot_free && rmw_idle && lone_count_q == '0 && pack_go;
  assign load_walk = slot_free && rmw_idle && lone_count_q == '0 && !pack_go && walk_req_i;
  assign load_read = slot_free && rmw_idle && lone_count_q == '0 && !pack_go && !walk_req_i
      && line_need;

  assign walk_gnt_o = load_walk;
  assign write_gnt_o = req_granted && req_q.we;

  // A line access names the row of its lane 0 with a mask that is not zero;
  // the walk and the read-modify-write are row accesses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q     <= '0;
      req_tag_q <= TagWalk;
    end else if (slot_free) begin
      req_q.valid <= load_rmw_read || load_rmw_write || load_write || load_walk || load_read;
      req_q.we    <= load_rmw_write || load_write;
      if (load_rmw_read) begin
        req_q.lanes <= '0;
        req_q.addr  <= lone_head.row;
        req_tag_q   <= TagRmw;
      end else if (load_rmw_write) begin
        req_q.lanes <= '0;
        req_q.addr  <= lone_head.row;
        req_q.wdata <= MntDataWidth'(rmw_row_q);
      end else if (load_write) begin
        req_q.lanes <= MntLanes'(pack_mask_q);
        req_q.addr  <= pack_line_q;
        req_tag_q   <= TagCopy;
      end else if (load_walk) begin
        req_q.lanes <= '0;
        req_q.addr  <= walk_row_i;
        req_tag_q   <= TagWalk;
      end else if (load_read) begin
        req_q.lanes <= LineLanes;
        req_q.addr  <= old_line;
        req_tag_q   <= TagCopy;
      end
    end
  end

  // Line data beside the request, held with it until the grant
  always_ff @(posedge clk_i) begin
    if (load_write) begin
      req_line_q <= pack_rows_q;
    end
  end

  assign mnt_req_o    = req_q;
  assign mnt_lock_o   = lock_q;
  assign line_wdata_o = LineWidth'(req_line_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_c1 <= '0;
      tag_c2 <= '0;
    end else begin
      tag_c1.valid <= req_granted && !req_q.we;
      tag_c1.tag   <= req_tag_q;
      tag_c2       <= tag_c1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-modify-write of a lone leaf
  // ---------------------------------------------------------------------------

  // The lock rises with the read request and falls after the write is granted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_state_q <= RmwIdle;
      lock_q      <= 1'b0;
    end else begin
      unique case (rmw_state_q)
        RmwIdle: begin
          if (load_rmw_read) begin
            rmw_state_q <= RmwWait;
            lock_q      <= 1'b1;
          end
        end
        RmwWait: begin
          if (rsp_rmw) rmw_state_q <= RmwWrite;
        end
        RmwWrite: begin
          if (load_rmw_write) rmw_state_q <= RmwGrant;
        end
        RmwGrant: begin
          if (req_granted) begin
            rmw_state_q <= RmwIdle;
            lock_q      <= 1'b0;
          end
        end
        default: rmw_state_q <= RmwIdle;
      endcase
    end
  end

  // The other half goes back as it was read, its parity bit with it, so a bad
  // other half leaves the merged row's parity inverted and the error in view
  always_ff @(posedge clk_i) begin
    if (rsp_rmw) begin
      rmw_row_q <= mnt_rsp_i.rdata[RowWidth-1:0];
      if (lone_head.sel) begin
        rmw_row_q[2*HalfWidth-1:HalfWidth] <= lone_head.half;
      end else begin
        rmw_row_q[HalfWidth-1:0] <= lone_head.half;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scan stream
  // ---------------------------------------------------------------------------

  // A leaf comes in the low half with its own parity, the high half zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_q <= 1'b0;
      scan_pos_q   <= '0;
    end else begin
      scan_valid_q <= cs_step && job_q.scan && cs_take;
      if (cs_step && job_q.scan && cs_take) begin
        scan_pos_q <= Stride'(cs_pos);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cs_step && job_q.scan && cs_take) begin
      scan_word_q <= job_q.old_leaf ? RowWidth'(take_half) : take_row;
    end
  end

  assign scan_valid_o = scan_valid_q;
  assign scan_pos_o = scan_pos_q;
  assign scan_word_o = scan_word_q;

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------

  // The cursors take the bases as the job starts, and a lone leaf goes
  // wherever the half cursor stands, so the count of new children is not needed
  assign unused_job = ^{job_q.old_base, job_q.new_base, job_q.new_single};

  assign job_done = active_q && !cs_any && !lo_valid_q && pack_mask_q == '0
      && lone_count_q == '0 && rmw_idle && !(req_q.valid && req_tag_q != TagWalk);
  assign job_busy_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (job_start) begin
      active_q <= 1'b1;
    end else if (job_done) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (job_start) begin
      job_q <= job_i;
    end
  end

endmodule
