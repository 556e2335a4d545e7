// Completion bounds of the group commands on gbl_group_engine
// A group command presented while no other command runs must offer its
// completion within the bound of its kind, counted from the first clock it
// was presented, plus every clock in which a request of the engine waits
// longer than the grant proofs allow (48 clocks on the group, bucket and
// activity tables, 49 on the member table, 98 on next-hop copy A) or a
// drain mark has not passed L + 1 clocks after it was set. The formal harness
// formal/gbl_group_engine_bound_fv.sv proves the bounds on the formal build
// with those waits, from the bounds of the engine's units.

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
// verilator lint_off UNUSEDSIGNAL
module gbl_group_engine_bound_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned GrantWait = 48,
    parameter int unsigned EarlyWait = GrantWait + 1,
    parameter int unsigned NexthopWait = 98,
    parameter int unsigned DrainClocks = ClkFifoWrite + 1,
    // A bucket, a member row, a cleared row, the units' fixed parts, one
    // occupancy record operation, and one aging step with the group read
    localparam int unsigned PerBucket = 3 * GrantWait + 3 * EarlyWait + 10,
    localparam int unsigned MemberRow = 4 * EarlyWait + 2 * NexthopWait + GroupSizeWidth + 19,
    localparam int unsigned ClearRow = EarlyWait + 2,
    localparam int unsigned UnitsFixed = 2 * GrantWait + 6 * EarlyWait + 14,
    localparam int unsigned RegionMax = 13,
    localparam int unsigned ScanBound = 3 * GrantWait + 6 * EarlyWait + 30,
    localparam int unsigned TurnMax = 256 + NexthopWait + 3,
    localparam int unsigned OpenMax = GrantWait + 3 + TurnMax,
    localparam int unsigned StepFirst = 1 + ((ScanBound + 1 > OpenMax) ? ScanBound + 1 : OpenMax),
    localparam int unsigned PreBase = StepFirst + GrantWait + 4,
    localparam int unsigned MemberFixed = PreBase + DrainClocks + 4 + UnitsFixed,
    localparam int unsigned CreateFixed = PreBase + 2 * RegionMax + DrainClocks + GrantWait + 7 +
        UnitsFixed,
    localparam int unsigned DeleteFixed = PreBase + RegionMax + DrainClocks + GrantWait + 4,
    localparam int unsigned SwapFixed = PreBase + 3 * RegionMax + DrainClocks + GrantWait + 8 +
        UnitsFixed
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                cmd_valid_i,
    input gbl_eng_cmd_t                        cmd_i,
    input logic                                cpl_valid_o,
    input gbl_mnt_req_t [     GroupTables-1:0] mnt_req_o,
    input logic         [     GroupTables-1:0] mnt_gnt_i,
    input logic         [                 4:0] control_state,
    input logic                                step_scan,
    input gbl_group_t                          entry,
    input logic         [   Log2SizeWidth-1:0] pay_log2_size,
    input logic         [MemberLimitWidth-1:0] pay_member_limit,
    input logic                                free_pending,
    input logic                                free_passed,
    input logic                                bkt_held,
    input logic                                bkt_gnt,
    input logic                                act_held,
    input logic                                act_gnt,
    input logic                                mem_held,
    input logic                                mem_gnt
);

  localparam int unsigned CountWidth = 32;
  localparam int unsigned WaitWidth = 16;
  localparam logic [4:0] ControlIdle = 5'd0;

  // Waits of every request, and clocks past the proved waits
  logic [WaitWidth-1:0] grp_wait_q;
  logic [WaitWidth-1:0] bkt_wait_q;
  logic [WaitWidth-1:0] act_wait_q;
  logic [WaitWidth-1:0] mem_wait_q;
  logic [WaitWidth-1:0] nh_wait_q;
  logic [WaitWidth-1:0] free_age_q;
  logic                 grp_held;
  logic                 grp_gnt;
  logic                 nh_held;
  logic                 nh_gnt;
  logic                 over_limit;

  assign grp_held = mnt_req_o[GrpOvlGroup].valid || mnt_req_o[GrpUndGroup].valid;
  assign grp_gnt  = (mnt_req_o[GrpOvlGroup].valid && mnt_gnt_i[GrpOvlGroup]) ||
      (mnt_req_o[GrpUndGroup].valid && mnt_gnt_i[GrpUndGroup]);
  assign nh_held = mnt_req_o[GrpNexthop].valid;
  assign nh_gnt = mnt_gnt_i[GrpNexthop];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_wait_q <= '0;
      bkt_wait_q <= '0;
      act_wait_q <= '0;
      mem_wait_q <= '0;
      nh_wait_q  <= '0;
      free_age_q <= '0;
    end else begin
      grp_wait_q <= (grp_held && !grp_gnt) ? grp_wait_q + 1'b1 : '0;
      bkt_wait_q <= (bkt_held && !bkt_gnt) ? bkt_wait_q + 1'b1 : '0;
      act_wait_q <= (act_held && !act_gnt) ? act_wait_q + 1'b1 : '0;
      mem_wait_q <= (mem_held && !mem_gnt) ? mem_wait_q + 1'b1 : '0;
      nh_wait_q  <= (nh_held && !nh_gnt) ? nh_wait_q + 1'b1 : '0;
      free_age_q <= (free_pending && !free_passed) ? free_age_q + 1'b1 : '0;
    end
  end

  assign over_limit = (grp_held && !grp_gnt && (32'(grp_wait_q) >= GrantWait - 1)) ||
      (bkt_held && !bkt_gnt && (32'(bkt_wait_q) >= GrantWait - 1)) ||
      (act_held && !act_gnt && (32'(act_wait_q) >= GrantWait - 1)) ||
      (mem_held && !mem_gnt && (32'(mem_wait_q) >= EarlyWait - 1)) ||
      (nh_held && !nh_gnt && (32'(nh_wait_q) >= NexthopWait - 1)) ||
      (free_pending && !free_passed && (32'(free_age_q) >= DrainClocks));

  // Clocks from the first clock a command is presented, with no command running
  logic                        busy_q;
  logic   [    CountWidth-1:0] elapsed_q;
  logic   [    CountWidth-1:0] excess_q;
  logic   [GroupSizeWidth-1:0] group_size;
  logic   [GroupSizeWidth-1:0] new_size;
  logic   [               7:0] opcode_q;
  logic                        is_group;
  longint                      command_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      opcode_q  <= '0;
      elapsed_q <= '0;
      excess_q  <= '0;
    end else if (!busy_q) begin
      if (cmd_valid_i && ((control_state == ControlIdle) || step_scan)) begin
        busy_q    <= 1'b1;
        opcode_q  <= cmd_i.hdr.opcode;
        elapsed_q <= CountWidth'(1);
        excess_q  <= over_limit ? CountWidth'(1) : '0;
      end
    end else if (cpl_valid_o) begin
      busy_q <= 1'b0;
    end else begin
      elapsed_q <= elapsed_q + 1'b1;
      if (over_limit) begin
        excess_q <= excess_q + 1'b1;
      end
    end
  end

  // The bucket unit keeps the size in GroupSizeWidth bits
  assign group_size = GroupSizeWidth'(1) << entry.log2_size;
  assign new_size   = GroupSizeWidth'(1) << pay_log2_size;

  always_comb begin
    is_group = 1'b1;
    case (opcode_q)
      OpMemberAdd, OpMemberRemove, OpMemberWeight: begin
        command_bound = longint'(MemberFixed) + longint'(PerBucket) * longint'(group_size) +
            longint'(MemberRow) * longint'(entry.member_limit);
      end
      OpGroupCreate: begin
        command_bound = longint'(CreateFixed) + longint'(PerBucket) * longint'(new_size) +
            longint'(ClearRow) * longint'(pay_member_limit);
      end
      OpGroupDelete: command_bound = longint'(DeleteFixed);
      OpGroupSwap: begin
        command_bound = longint'(SwapFixed) + longint'(PerBucket) * longint'(new_size) +
            longint'(MemberRow) * longint'(entry.member_limit);
      end
      default: begin
        is_group = 1'b0;
        command_bound = 0;
      end
    endcase
    command_bound = command_bound + longint'(excess_q);
  end

  a_group_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && cpl_valid_o && is_group |-> longint'(elapsed_q) <= command_bound)
  else
    $error(
        "group command 0x%02x completed after %0d clocks, over its bound %0d",
        opcode_q,
        elapsed_q,
        command_bound
    );

endmodule

bind gbl_group_engine gbl_group_engine_bound_chk u_bound_chk (
    .*,
    .control_state   (u_control.state_q),
    .step_scan       (u_control.step_scan),
    .entry           (u_control.entry_q),
    .pay_log2_size   (u_control.pay_log2_size),
    .pay_member_limit(u_control.pay_member_limit),
    .free_pending    (u_control.free_pending_q),
    .free_passed     (u_control.free_clear),
    .bkt_held        (u_bucket.u_bucket_port.bkt_req_q.valid),
    .bkt_gnt         (bucket_bkt_gnt),
    .act_held        (u_bucket.u_activity_port.act_req_q.valid),
    .act_gnt         (bucket_act_gnt),
    .mem_held        (engine_mem_req.valid),
    .mem_gnt         (engine_mem_gnt)
);
