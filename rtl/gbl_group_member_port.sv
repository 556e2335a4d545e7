// Member table port of the bucket pass
//
// We keep one request register on the member table. A pending row write goes
// out first, then the reads of a lookup, which fetches a member's row and then
// the row of its backup choice so that the caller gets the backup's target as
// a ready member reference.
module gbl_group_member_port
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic            [BucketPtrWidth-1:0] member_base_i,
    input  logic                                 wr_set_i,
    input  logic            [MemberIdxWidth-1:0] wr_slot_i,
    input  gbl_member_t                          wr_row_i,
    output logic                                 wr_pend_o,
    input  logic                                 lookup_start_i,
    input  logic            [MemberIdxWidth-1:0] lookup_slot_i,
    output logic                                 lookup_idle_o,
    output logic                                 lookup_done_o,
    output logic            [MemberIdxWidth-1:0] lookup_slot_o,
    output gbl_member_t                          lookup_row_o,
    output gbl_member_ref_t                      lookup_alt_o,
    output logic                                 rsp_back_o,
    output logic                                 rsp_bad_o,
    output logic            [MemberIdxWidth-1:0] rd_slot_o,
    output gbl_mnt_req_t                         mem_req_o,
    input  logic                                 mem_gnt_i,
    // Read data is matched to our own grants, so rvalid is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  gbl_mnt_rsp_t                         mem_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned MemberWidth = $bits(gbl_member_t);

  typedef enum logic [1:0] {
    MIdle,
    MRow,
    MAlt
  } lookup_state_e;

  lookup_state_e                      lookup_q;

  // ---------------------------------------------------------------------------
  // Member port: row writes first, then lookups
  // ---------------------------------------------------------------------------

  gbl_mnt_req_t                       mem_req_q;
  logic                               mem_port_free;
  logic                               mem_wr_pend_q;
  logic          [MemberIdxWidth-1:0] mem_wr_slot_q;
  gbl_member_t                        mem_wr_row_q;
  logic                               mem_wr_load;
  logic                               mem_rd_want;
  logic          [MemberIdxWidth-1:0] mem_rd_slot;
  logic                               mem_rd_load;
  logic          [               1:0] mem_rd_pipe_q;

  assign mem_port_free = !mem_req_q.valid || mem_gnt_i;
  assign mem_wr_load   = mem_port_free && mem_wr_pend_q;
  assign mem_rd_load   = mem_port_free && !mem_wr_pend_q && mem_rd_want;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_req_q     <= '0;
      mem_rd_pipe_q <= '0;
    end else begin
      mem_rd_pipe_q <= {mem_rd_pipe_q[0], mem_req_q.valid && !mem_req_q.we && mem_gnt_i};
      if (mem_port_free) begin
        mem_req_q.valid <= mem_wr_load || mem_rd_load;
        mem_req_q.we    <= mem_wr_load;
        if (mem_wr_load) begin
          mem_req_q.addr  <= MntAddrWidth'(member_base_i + BucketPtrWidth'(mem_wr_slot_q));
          mem_req_q.wdata <= MntDataWidth'({^mem_wr_row_q, mem_wr_row_q});
        end else begin
          mem_req_q.addr  <= MntAddrWidth'(member_base_i + BucketPtrWidth'(mem_rd_slot));
          mem_req_q.wdata <= '0;
        end
      end
    end
  end

  assign mem_req_o = mem_req_q;
  assign wr_pend_o = mem_wr_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_wr_pend_q <= 1'b0;
      mem_wr_slot_q <= '0;
      mem_wr_row_q  <= '0;
    end else if (wr_set_i) begin
      mem_wr_pend_q <= 1'b1;
      mem_wr_slot_q <= wr_slot_i;
      mem_wr_row_q  <= wr_row_i;
    end else if (mem_wr_load) begin
      mem_wr_pend_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Member lookup: a row, then the row of its backup choice for the target
  // ---------------------------------------------------------------------------

  logic                                 lookup_issued_q;
  logic            [MemberIdxWidth-1:0] lookup_slot_q;
  gbl_member_t                          lookup_row_q;
  gbl_member_ref_t                      lookup_alt_q;
  gbl_member_t                          rsp_row;
  logic                                 rsp_back;

  assign rsp_row = gbl_member_t'(mem_rsp_i.rdata[MemberWidth-1:0]);
  assign rsp_back = mem_rd_pipe_q[1];

  assign mem_rd_want = (lookup_q != MIdle) && !lookup_issued_q;
  assign mem_rd_slot = (lookup_q == MAlt) ? lookup_row_q.alt_slot : lookup_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q        <= MIdle;
      lookup_issued_q <= 1'b0;
      lookup_slot_q   <= '0;
      lookup_row_q    <= '0;
      lookup_alt_q    <= '0;
    end else begin
      if (mem_rd_load) begin
        lookup_issued_q <= 1'b1;
      end
      case (lookup_q)
        MIdle: begin
          if (lookup_start_i) begin
            lookup_q        <= MRow;
            lookup_issued_q <= 1'b0;
            lookup_slot_q   <= lookup_slot_i;
          end
        end
        MRow: begin
          if (rsp_back) begin
            lookup_row_q    <= rsp_row;
            lookup_alt_q    <= '0;
            lookup_issued_q <= 1'b0;
            lookup_q        <= (rsp_row.valid && rsp_row.alt_valid) ? MAlt : MIdle;
          end
        end
        default: begin
          if (rsp_back) begin
            if (rsp_row.valid) begin
              lookup_alt_q.valid  <= 1'b1;
              lookup_alt_q.slot   <= lookup_row_q.alt_slot;
              lookup_alt_q.target <= rsp_row.target;
            end
            lookup_issued_q <= 1'b0;
            lookup_q        <= MIdle;
          end
        end
      endcase
    end
  end

  // Ready in the clock after the last response
  logic lookup_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_busy_q <= 1'b0;
    end else begin
      lookup_busy_q <= (lookup_q != MIdle) || lookup_start_i;
    end
  end

  assign lookup_idle_o = lookup_q == MIdle;
  assign lookup_done_o = lookup_busy_q && (lookup_q == MIdle);
  assign lookup_slot_o = lookup_slot_q;
  assign lookup_row_o  = lookup_row_q;
  assign lookup_alt_o  = lookup_alt_q;
  assign rsp_back_o    = rsp_back;
  assign rsp_bad_o     = ^mem_rsp_i.rdata[MemberWidth:0];
  assign rd_slot_o     = mem_rd_slot;

endmodule
