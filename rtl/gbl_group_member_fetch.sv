// Member-row fetch of the quota passes
//
// We read a group's member rows from the highest slot down, one read in
// flight, and apply the command's change to its own slot as each row arrives.
// For an underlay member whose port rule B needs, the item waits for its
// next-hop read. Row writes of the passes share the member port and go first.
// A pause lets the requests already made be granted and makes no new ones. A
// drop ends the walk at once: requests not yet granted and a pending row write
// are discarded, and reads already granted return to nobody.
module gbl_group_member_fetch
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned KeyWidth = 9
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  logic                                clear_i,
    input  logic         [MemberLimitWidth-1:0] start_limit_i,
    input  logic                                walking_i,
    input  logic                                reread_i,
    input  logic                                hold_i,
    input  logic                                pause_i,
    input  logic                                drop_i,
    input  logic         [                 1:0] subst_i,
    input  logic                                ports_i,
    input  logic                                overlay_i,
    input  logic         [  BucketPtrWidth-1:0] member_base_i,
    input  logic         [MemberLimitWidth-1:0] member_limit_i,
    input  logic         [  MemberIdxWidth-1:0] slot_i,
    input  logic         [                15:0] target_i,
    input  logic         [     WeightWidth-1:0] weight_i,
    input  logic                                wr_set_i,
    input  logic         [  BucketPtrWidth-1:0] wr_addr_i,
    input  gbl_member_t                         wr_row_i,
    output logic                                wr_pend_o,
    output logic                                port_idle_o,
    output logic                                quiet_o,
    input  logic                                item_take_i,
    output logic                                item_valid_o,
    output logic         [  MemberIdxWidth-1:0] item_slot_o,
    output gbl_member_t                         item_row_o,
    output logic                                item_before_o,
    output logic                                item_bad_o,
    output logic         [        KeyWidth-1:0] item_key_o,
    output gbl_mnt_req_t                        mem_req_o,
    input  logic                                mem_gnt_i,
    input  gbl_mnt_rsp_t                        mem_rsp_i,
    output gbl_mnt_req_t                        nh_req_o,
    input  logic                                nh_gnt_i,
    // Read data is matched to our own grants, and only the port is needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  gbl_mnt_rsp_t                        nh_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output gbl_perr_t                           perr_o
);

  localparam logic [1:0] SubstAdd = 2'd1;
  localparam logic [1:0] SubstRemove = 2'd2;
  localparam logic [1:0] SubstWeight = 2'd3;

  localparam int unsigned MemberWidth = $bits(gbl_member_t);
  localparam int unsigned NexthopWidth = $bits(gbl_nexthop_t);
  localparam int unsigned SlotCountWidth = MemberLimitWidth;

  // Member port: one request register, writes first

  gbl_mnt_req_t                      mem_req_q;
  logic                              mem_port_free;
  logic                              wr_pend_q;
  logic         [BucketPtrWidth-1:0] wr_addr_q;
  gbl_member_t                       wr_row_q;
  logic                              wr_load;
  logic                              rd_want;
  logic                              rd_load;
  logic                              rd_out_q;
  logic         [SlotCountWidth-1:0] rd_left_q;
  logic         [MemberIdxWidth-1:0] rd_slot_q;
  logic         [MemberIdxWidth-1:0] rd_slot_out_q;
  logic                              row_valid_q;
  logic         [MemberIdxWidth-1:0] row_slot_q;
  logic         [     MemberWidth:0] row_word_q;
  logic                              item_busy;
  logic                              item_load;

  assign mem_port_free = !mem_req_q.valid || mem_gnt_i;
  assign wr_load       = mem_port_free && wr_pend_q && !pause_i;
  assign rd_want       = walking_i && (rd_left_q != '0) && !rd_out_q && !row_valid_q && !hold_i;
  assign rd_load       = mem_port_free && !wr_pend_q && rd_want && !pause_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_req_q <= '0;
    end else if (drop_i) begin
      mem_req_q.valid <= 1'b0;
    end else if (mem_port_free) begin
      mem_req_q.valid <= wr_load || rd_load;
      mem_req_q.we    <= wr_load;
      if (wr_load) begin
        mem_req_q.addr  <= MntAddrWidth'(wr_addr_q);
        mem_req_q.wdata <= MntDataWidth'({^wr_row_q, wr_row_q});
      end else begin
        mem_req_q.addr  <= MntAddrWidth'(member_base_i + BucketPtrWidth'(rd_slot_q));
        mem_req_q.wdata <= '0;
      end
    end
  end

  assign mem_req_o = mem_req_q;

  // Reads, highest slot first, one in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q      <= 1'b0;
      rd_left_q     <= '0;
      rd_slot_q     <= '0;
      rd_slot_out_q <= '0;
    end else if (drop_i) begin
      rd_out_q  <= 1'b0;
      rd_left_q <= '0;
    end else begin
      if (start_i || (reread_i && rd_left_q == '0)) begin
        rd_left_q <= start_i ? (clear_i ? '0 : start_limit_i) : member_limit_i;
        rd_slot_q <= start_i ? MemberIdxWidth'(start_limit_i - 1'b1) :
            MemberIdxWidth'(member_limit_i - 1'b1);
      end else if (rd_load) begin
        rd_left_q <= rd_left_q - 1'b1;
        rd_slot_q <= rd_slot_q - 1'b1;
      end
      if (rd_load) begin
        rd_out_q      <= 1'b1;
        rd_slot_out_q <= rd_slot_q;
      end else if (mem_rsp_i.rvalid) begin
        rd_out_q <= 1'b0;
      end
    end
  end

  // Row register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_slot_q  <= '0;
      row_word_q  <= '0;
    end else begin
      if (drop_i) begin
        row_valid_q <= 1'b0;
      end else if (mem_rsp_i.rvalid && rd_out_q) begin
        row_valid_q <= 1'b1;
        row_slot_q  <= rd_slot_out_q;
        row_word_q  <= mem_rsp_i.rdata[MemberWidth:0];
      end else if (item_load) begin
        row_valid_q <= 1'b0;
      end
    end
  end

  // Item: the row as the command sees it, and its port

  gbl_member_t row_raw;
  gbl_member_t row_view;
  logic        row_bad;
  logic        row_needs_port;

  assign row_raw = gbl_member_t'(row_word_q[MemberWidth-1:0]);
  assign row_bad = ^row_word_q;

  always_comb begin
    row_view = row_raw;
    if (row_slot_q == slot_i) begin
      case (subst_i)
        SubstAdd: begin
          row_view        = '0;
          row_view.valid  = 1'b1;
          row_view.target = target_i;
          row_view.weight = weight_i;
        end
        SubstRemove: row_view = '0;
        SubstWeight: row_view.weight = weight_i;
        default: row_view = row_raw;
      endcase
    end
  end

  assign row_needs_port = ports_i && !overlay_i && row_view.valid;

  logic                              item_valid_q;
  logic                              item_wait_q;
  logic         [MemberIdxWidth-1:0] item_slot_q;
  gbl_member_t                       item_row_q;
  logic                              item_before_q;
  logic                              item_bad_q;
  logic         [      KeyWidth-1:0] item_key_q;
  gbl_mnt_req_t                      nh_req_q;
  logic         [               1:0] nh_out_q;
  logic                              nh_back;
  logic                              nh_bad;
  /* verilator lint_off UNUSEDSIGNAL */
  gbl_nexthop_t                      nh_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign item_busy = item_valid_q || item_wait_q;
  assign item_load = row_valid_q && !item_busy && !pause_i && !drop_i;
  assign nh_back   = item_wait_q && nh_out_q[1];
  assign nh_word   = gbl_nexthop_t'(nh_rsp_i.rdata[NexthopWidth-1:0]);
  assign nh_bad    = ^nh_rsp_i.rdata[NexthopWidth:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q  <= 1'b0;
      item_wait_q   <= 1'b0;
      item_slot_q   <= '0;
      item_row_q    <= '0;
      item_before_q <= 1'b0;
      item_bad_q    <= 1'b0;
      item_key_q    <= '0;
    end else begin
      if (drop_i) begin
        item_valid_q <= 1'b0;
        item_wait_q  <= 1'b0;
      end else if (item_load) begin
        item_slot_q   <= row_slot_q;
        item_row_q    <= row_view;
        item_before_q <= row_raw.valid && !row_bad;
        item_bad_q    <= row_bad;
        item_key_q    <= KeyWidth'(row_slot_q);
        item_wait_q   <= row_needs_port && !row_bad;
        item_valid_q  <= !(row_needs_port && !row_bad);
      end else if (nh_back) begin
        item_wait_q  <= 1'b0;
        item_valid_q <= 1'b1;
        item_key_q   <= KeyWidth'(nh_word.port);
        item_bad_q   <= nh_bad;
      end else if (item_take_i) begin
        item_valid_q <= 1'b0;
      end
    end
  end

  // Next-hop read for the member's port, held until granted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nh_req_q <= '0;
      nh_out_q <= 2'b00;
    end else if (drop_i) begin
      nh_req_q.valid <= 1'b0;
      nh_out_q       <= 2'b00;
    end else begin
      nh_out_q <= {nh_out_q[0], nh_req_q.valid && nh_gnt_i};
      if (item_load && row_needs_port && !row_bad) begin
        nh_req_q.valid <= 1'b1;
        nh_req_q.we    <= 1'b0;
        nh_req_q.addr  <= MntAddrWidth'(row_view.target);
        nh_req_q.wdata <= '0;
      end else if (nh_gnt_i) begin
        nh_req_q.valid <= 1'b0;
      end
    end
  end

  assign nh_req_o = nh_req_q;

  // Parity reports
  gbl_perr_t perr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q <= '0;
    end else begin
      perr_q.valid <= 1'b0;
      if (item_load && row_bad) begin
        perr_q.valid    <= 1'b1;
        perr_q.table_id <= overlay_i ? TblOvlMember : TblUndMember;
        perr_q.addr     <= MntAddrWidth'(member_base_i + BucketPtrWidth'(row_slot_q));
      end else if (nh_back && nh_bad) begin
        perr_q.valid    <= 1'b1;
        perr_q.table_id <= TblNexthopA;
        perr_q.addr     <= MntAddrWidth'(item_row_q.target);
      end
    end
  end

  assign perr_o = perr_q;

  // Pending row write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pend_q <= 1'b0;
      wr_addr_q <= '0;
      wr_row_q  <= '0;
    end else if (drop_i) begin
      wr_pend_q <= 1'b0;
    end else if (wr_set_i) begin
      wr_pend_q <= 1'b1;
      wr_addr_q <= wr_addr_i;
      wr_row_q  <= wr_row_i;
    end else if (wr_load) begin
      wr_pend_q <= 1'b0;
    end
  end

  assign wr_pend_o     = wr_pend_q;
  assign port_idle_o   = !mem_req_q.valid;
  assign quiet_o       = !mem_req_q.valid && !nh_req_q.valid;
  assign item_valid_o  = item_valid_q;
  assign item_slot_o   = item_slot_q;
  assign item_row_o    = item_row_q;
  assign item_before_o = item_before_q;
  assign item_bad_o    = item_bad_q;
  assign item_key_o    = item_key_q;

endmodule
