// Route engine port on one node bank: walk reads, child-array copies and words
//
// We take one job at a time and stream it: a read iterator walks the old
// child bits and reads every child that survives, a consume iterator walks old
// and new bits together, drops or copies each old child and puts the new word
// in its place, and the words go out through a small write queue. Reads are
// pipelined, so a job runs at one port access per free cycle. A leaf that goes
// alone into a row, a lone leaf or the last of an odd leaf array, is merged
// into the row by a read-modify-write under the table lock, because the other
// half belongs to someone else. A leaf copied
// into an array of full nodes becomes the prefix part of a childless node, and
// a childless node copied into an array of leaves keeps only its prefix part.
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

  // Line accesses and scans are not yet made: every access is a row access
  logic unused_line_rdata;

  assign unused_line_rdata = ^line_rdata_i;
  assign line_wdata_o      = '0;
  assign scan_valid_o      = 1'b0;
  assign scan_pos_o        = '0;
  assign scan_word_o       = '0;

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrWidth = $clog2(FifoDepth);
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned PosWidth = $clog2(ChildBits);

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

  typedef struct packed {
    logic [MntAddrWidth-1:0] row;
    logic [RowWidth-1:0]     data;
    logic                    half_only;
    logic                    sel;
  } out_t;

  typedef struct packed {
    logic valid;
    tag_e tag;
    logic sel;
  } read_tag_t;

  gbl_route_node_job_t                       job_q;
  logic                                      active_q;

  logic                [      ChildBits-1:0] rd_mask_q;
  logic                [ChildCountWidth-1:0] rd_index_q;
  logic                [      ChildBits-1:0] cs_mask_q;
  logic                [ChildCountWidth-1:0] out_index_q;
  logic                                      lo_valid_q;
  logic                [      HalfWidth-1:0] lo_half_q;

  logic                [       RowWidth-1:0] fifo_data_q      [ FifoDepth];
  logic                [      FifoDepth-1:0] fifo_sel_q;
  logic                [   FifoPtrWidth-1:0] fifo_wr_q;
  logic                [   FifoPtrWidth-1:0] fifo_rd_q;
  logic                [ FifoCountWidth-1:0] fifo_count_q;
  logic                [ FifoCountWidth-1:0] rd_pending_q;

  out_t                                      queue_q          [QueueDepth];
  logic                                      queue_wr_q;
  logic                                      queue_rd_q;
  logic                [                1:0] queue_count_q;

  rmw_e                                      rmw_state_q;
  logic                [       RowWidth-1:0] rmw_row_q;
  logic                                      lock_q;

  gbl_mnt_req_t                              req_q;
  tag_e                                      req_tag_q;
  logic                                      req_sel_q;
  read_tag_t                                 tag_c1;
  read_tag_t                                 tag_c2;

  logic                                      slot_free;
  logic                                      req_granted;
  logic                                      load_rmw_read;
  logic                                      load_rmw_write;
  logic                                      load_write;
  logic                                      load_walk;
  logic                                      load_copy;

  logic                [       PosWidth-1:0] rd_pos;
  logic                                      rd_any;
  logic                                      rd_kept;
  logic                                      rd_step;
  logic                [   NodePtrWidth-1:0] rd_half_addr;
  logic                [   MntAddrWidth-1:0] rd_row;
  logic                                      rd_sel;

  logic                [       PosWidth-1:0] cs_pos;
  logic                                      cs_any;
  logic                                      cs_is_new;
  logic                                      cs_copy;
  logic                                      cs_emit;
  logic                                      cs_step;
  logic                                      fifo_pop;
  logic                                      fifo_push;
  logic                [       RowWidth-1:0] fifo_row;
  logic                                      fifo_sel;
  logic                [      HalfWidth-1:0] fifo_half;

  logic                [       RowWidth-1:0] emit_row;
  logic                [      HalfWidth-1:0] emit_half;
  logic                                      queue_space;
  logic                                      queue_push;
  out_t                                      queue_push_entry;
  logic                                      queue_pop;
  logic                                      flush_lo;
  logic                [   MntAddrWidth-1:0] new_row_base;
  logic                                      job_done;
  logic                                      rsp_walk;
  logic                                      rsp_copy;
  logic                                      rsp_rmw;

  // ---------------------------------------------------------------------------
  // Iterators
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

  assign rd_pos = PosWidth'(gbl_route_first_set(128'(rd_mask_q)));
  assign rd_any = |rd_mask_q;
  assign rd_kept = job_q.new_bits[rd_pos] && !(job_q.new_valid && rd_pos == job_q.new_pos);
  assign rd_half_addr = job_q.old_base + NodePtrWidth'(rd_index_q);
  assign rd_row = job_q.old_leaf ? MntAddrWidth'(rd_half_addr >> 1)
                                 : MntAddrWidth'(job_q.old_base >> 1) + MntAddrWidth'(rd_index_q);
  assign rd_sel = job_q.old_leaf && rd_half_addr[0];
  assign rd_step = active_q && rd_any && (!rd_kept || load_copy);

  assign cs_pos = PosWidth'(gbl_route_first_set(128'(cs_mask_q)));
  assign cs_any = |cs_mask_q;
  assign cs_is_new = job_q.new_valid && cs_pos == job_q.new_pos;
  assign cs_copy = !cs_is_new && job_q.old_bits[cs_pos] && job_q.new_bits[cs_pos];
  assign cs_emit = cs_is_new || cs_copy;
  assign queue_space = queue_count_q < 2'(QueueDepth);
  assign cs_step = active_q && cs_any
      && (!cs_emit || (queue_space && (!cs_copy || fifo_count_q != 0)));
  assign fifo_pop = cs_step && cs_copy;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  assign rsp_walk = mnt_rsp_i.rvalid && tag_c2.valid && tag_c2.tag == TagWalk;
  assign rsp_copy = mnt_rsp_i.rvalid && tag_c2.valid && tag_c2.tag == TagCopy;
  assign rsp_rmw = mnt_rsp_i.rvalid && tag_c2.valid && tag_c2.tag == TagRmw;

  assign walk_rvalid_o = rsp_walk;
  assign walk_rdata_o = mnt_rsp_i.rdata[RowWidth-1:0];
  assign fifo_push = rsp_copy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_sel_q <= '0;
    end else if (fifo_push) begin
      fifo_sel_q[fifo_wr_q] <= tag_c2.sel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_push) begin
      fifo_data_q[fifo_wr_q] <= mnt_rsp_i.rdata[RowWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
      fifo_count_q <= '0;
      rd_pending_q <= '0;
    end else begin
      if (fifo_push) fifo_wr_q <= fifo_wr_q + 1'b1;
      if (fifo_pop) fifo_rd_q <= fifo_rd_q + 1'b1;
      fifo_count_q <= fifo_count_q + FifoCountWidth'(fifo_push) - FifoCountWidth'(fifo_pop);
      rd_pending_q <= rd_pending_q + FifoCountWidth'(load_copy) - FifoCountWidth'(fifo_push);
    end
  end

  assign fifo_row  = fifo_data_q[fifo_rd_q];
  assign fifo_sel  = fifo_sel_q[fifo_rd_q];
  assign fifo_half = fifo_sel ? fifo_row[2*HalfWidth-1:HalfWidth] : fifo_row[HalfWidth-1:0];
  // ---------------------------------------------------------------------------
  // Output words
  // ---------------------------------------------------------------------------

  always_comb begin
    if (cs_is_new) begin
      emit_row = node_row(job_q.new_word, 1'b0);
    end else if (job_q.old_leaf) begin
      emit_row = leaf_to_row(fifo_half);
    end else begin
      emit_row = fifo_row;
    end
    if (cs_is_new) begin
      emit_half = node_half(job_q.new_word.internal_bitmap, job_q.new_word.result_base);
    end else if (!job_q.old_leaf) begin
      emit_half = row_to_leaf(fifo_row);
    end else begin
      emit_half = fifo_half;
    end
  end

  assign new_row_base = MntAddrWidth'(job_q.new_base >> 1);
  assign flush_lo = active_q && !cs_any && lo_valid_q && queue_space;

  always_comb begin
    queue_push                 = 1'b0;
    queue_push_entry           = '0;
    queue_push_entry.row       = new_row_base;
    queue_push_entry.sel       = job_q.new_base[0];
    queue_push_entry.half_only = 1'b0;
    if (cs_step && cs_emit) begin
      if (!job_q.new_leaf) begin
        queue_push            = 1'b1;
        queue_push_entry.row  = new_row_base + MntAddrWidth'(out_index_q);
        queue_push_entry.data = emit_row;
      end else if (job_q.new_single) begin
        queue_push                 = 1'b1;
        queue_push_entry.half_only = 1'b1;
        queue_push_entry.data      = RowWidth'(emit_half);
      end else if (out_index_q[0]) begin
        queue_push            = 1'b1;
        queue_push_entry.row  = new_row_base + MntAddrWidth'(out_index_q >> 1);
        queue_push_entry.data = {emit_half, lo_half_q};
      end
    end else if (flush_lo) begin
      // The row's upper half lies past the block, on a free list or in another block
      queue_push                 = 1'b1;
      queue_push_entry.row       = new_row_base + MntAddrWidth'(out_index_q >> 1);
      queue_push_entry.sel       = 1'b0;
      queue_push_entry.half_only = 1'b1;
      queue_push_entry.data      = RowWidth'(lo_half_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
        queue_q[entry] <= '0;
      end
    end else if (queue_push) begin
      queue_q[queue_wr_q] <= queue_push_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= 1'b0;
      queue_rd_q    <= 1'b0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) queue_wr_q <= !queue_wr_q;
      if (queue_pop) queue_rd_q <= !queue_rd_q;
      queue_count_q <= queue_count_q + 2'(queue_push) - 2'(queue_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Port requests
  // ---------------------------------------------------------------------------

  // Read-modify-write first, then queued writes, then the walk, then copy reads
  assign req_granted = req_q.valid && mnt_gnt_i;
  assign slot_free = !req_q.valid || mnt_gnt_i;
  assign load_rmw_read = slot_free && rmw_state_q == RmwIdle && queue_count_q != 0
      && queue_q[queue_rd_q].half_only;
  assign load_rmw_write = slot_free && rmw_state_q == RmwWrite;
  assign load_write = slot_free && rmw_state_q == RmwIdle && queue_count_q != 0
      && !queue_q[queue_rd_q].half_only;
  assign load_walk = slot_free && rmw_state_q == RmwIdle && queue_count_q == 0 && walk_req_i;
  assign load_copy = slot_free && rmw_state_q == RmwIdle && queue_count_q == 0 && !walk_req_i
      && active_q && rd_any && rd_kept
      && (rd_pending_q + fifo_count_q) < FifoCountWidth'(FifoDepth);
  assign queue_pop = load_write || (rmw_state_q == RmwGrant && req_granted);

  assign walk_gnt_o = load_walk;
  assign write_gnt_o = req_granted && req_q.we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q     <= '0;
      req_tag_q <= TagWalk;
      req_sel_q <= 1'b0;
    end else if (slot_free) begin
      req_q.valid <= load_rmw_read || load_rmw_write || load_write || load_walk || load_copy;
      req_q.we    <= load_rmw_write || load_write;
      req_sel_q   <= rd_sel;
      if (load_rmw_read) begin
        req_q.addr <= queue_q[queue_rd_q].row;
        req_tag_q  <= TagRmw;
      end else if (load_rmw_write) begin
        req_q.addr  <= queue_q[queue_rd_q].row;
        req_q.wdata <= MntDataWidth'(rmw_row_q);
      end else if (load_write) begin
        req_q.addr  <= queue_q[queue_rd_q].row;
        req_q.wdata <= MntDataWidth'(queue_q[queue_rd_q].data);
        req_tag_q   <= TagCopy;
      end else if (load_walk) begin
        req_q.addr <= walk_row_i;
        req_tag_q  <= TagWalk;
      end else if (load_copy) begin
        req_q.addr <= rd_row;
        req_tag_q  <= TagCopy;
      end
    end
  end

  assign mnt_req_o  = req_q;
  assign mnt_lock_o = lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_c1 <= '0;
      tag_c2 <= '0;
    end else begin
      tag_c1.valid <= req_granted && !req_q.we;
      tag_c1.tag   <= req_tag_q;
      tag_c1.sel   <= req_sel_q;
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

  always_ff @(posedge clk_i) begin
    if (rsp_rmw) begin
      rmw_row_q <= mnt_rsp_i.rdata[RowWidth-1:0];
      if (queue_q[queue_rd_q].sel) begin
        rmw_row_q[2*HalfWidth-1:HalfWidth] <= queue_q[queue_rd_q].data[HalfWidth-1:0];
      end else begin
        rmw_row_q[HalfWidth-1:0] <= queue_q[queue_rd_q].data[HalfWidth-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------

  assign job_done = active_q && !cs_any && !lo_valid_q && queue_count_q == 0
      && rmw_state_q == RmwIdle && !(req_q.valid && req_tag_q != TagWalk);
  assign job_busy_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (job_valid_i && !active_q) begin
      active_q <= 1'b1;
    end else if (job_done) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (job_valid_i && !active_q) begin
      job_q <= job_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_mask_q   <= '0;
      rd_index_q  <= '0;
      cs_mask_q   <= '0;
      out_index_q <= '0;
      lo_valid_q  <= 1'b0;
    end else if (job_valid_i && !active_q) begin
      rd_mask_q   <= job_i.old_bits;
      rd_index_q  <= '0;
      cs_mask_q   <= job_i.old_bits | job_i.new_bits;
      out_index_q <= '0;
      lo_valid_q  <= 1'b0;
    end else begin
      if (rd_step) begin
        rd_mask_q[rd_pos] <= 1'b0;
        rd_index_q        <= rd_index_q + 1'b1;
      end else if (job_done) begin
        rd_mask_q <= '0;
      end
      if (cs_step) begin
        cs_mask_q[cs_pos] <= 1'b0;
      end
      if (cs_step && cs_emit) begin
        out_index_q <= out_index_q + 1'b1;
      end
      if (cs_step && cs_emit && job_q.new_leaf && !job_q.new_single) begin
        lo_valid_q <= !out_index_q[0];
      end else if (flush_lo) begin
        lo_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cs_step && cs_emit && job_q.new_leaf && !out_index_q[0]) begin
      lo_half_q <= emit_half;
    end
  end

endmodule
