// Assertions for gbl_ecmp_select

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
module gbl_ecmp_select_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter bit Overlay = 1'b0,
    parameter int unsigned GroupCount = UnderlayGroups,
    parameter int unsigned BucketCount = UnderlayBuckets,
    parameter logic [TableIdWidth-1:0] TblGroup = TblUndGroup,
    parameter logic [TableIdWidth-1:0] TblBucket = TblUndBucket,
    localparam int unsigned GroupWidth = $bits(gbl_group_t) + 1,
    localparam int unsigned BucketWidth = $bits(gbl_bucket_t) + 1,
    localparam int unsigned ActivityWidth = $bits(gbl_activity_t) + 1,
    localparam int unsigned GroupAddrWidth = (GroupCount > 1) ? $clog2(GroupCount) : 1,
    localparam int unsigned BucketAddrWidth = (BucketCount > 1) ? $clog2(BucketCount) : 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              ctx_valid_i,
    input gbl_lk_ctx_t                       ctx_i,
    input logic        [   ActTimeWidth-1:0] act_time_i,
    input logic        [        MntReqs-1:0] group_mnt_gnt_o,
    input logic        [        MntReqs-1:0] bucket_mnt_gnt_o,
    input logic        [        MntReqs-1:0] activity_mnt_gnt_o,
    input gbl_hit_t                          hit_o,
    input gbl_perr_t                         perr_o,
    input logic                              ctx_valid_o,
    input gbl_lk_ctx_t                       ctx_o,
    input logic                              lk_group_req_c0,
    input logic        [ GroupAddrWidth-1:0] lk_group_addr_c0,
    input logic                              lk_bucket_req_c3,
    input logic        [BucketAddrWidth-1:0] lk_bucket_addr_c3,
    input logic                              group_arb_ram_req,
    input logic                              group_arb_ram_we,
    input logic        [ GroupAddrWidth-1:0] group_arb_ram_addr,
    input logic        [     GroupWidth-1:0] group_ram_rdata,
    input logic                              bucket_arb_ram_req,
    input logic                              bucket_arb_ram_we,
    input logic        [BucketAddrWidth-1:0] bucket_arb_ram_addr,
    input logic        [    BucketWidth-1:0] bucket_ram_rdata,
    input logic                              activity_arb_ram_req,
    input logic                              activity_arb_ram_we,
    input logic        [BucketAddrWidth-1:0] activity_arb_ram_addr,
    input logic        [  ActivityWidth-1:0] activity_arb_ram_wdata
);

  localparam gbl_fwd_type_e LevelType = Overlay ? FwdOverlay : FwdUnderlay;
  localparam int unsigned Latency = 6;

  logic act_c0;
  logic group_in_range_c0;

  assign act_c0 = ctx_valid_i && (ctx_i.action == ActForward) && (ctx_i.fwd.type_sel == LevelType);
  assign group_in_range_c0 = 32'(ctx_i.fwd.index) < GroupCount;

  // History of inputs and reads
  // Index k holds the value of k clocks ago. It is reset with the unit, so a
  // lookup lost to a reset is never looked for at the output.
  logic        [Latency:1]                      valid_hist_q;
  logic        [Latency:1]                      act_hist_q;
  gbl_lk_ctx_t [Latency:1]                      ctx_hist_q;
  logic        [Latency:1]                      group_req_hist_q;
  logic        [      4:1]                      group_bad_hist_q;
  logic        [      3:1]                      bucket_req_hist_q;
  logic        [      3:1][BucketAddrWidth-1:0] bucket_addr_hist_q;
  logic                                         bucket_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_hist_q       <= '0;
      act_hist_q         <= '0;
      ctx_hist_q         <= '0;
      group_req_hist_q   <= '0;
      group_bad_hist_q   <= '0;
      bucket_req_hist_q  <= '0;
      bucket_addr_hist_q <= '0;
      bucket_bad_q       <= 1'b0;
    end else begin
      valid_hist_q       <= {valid_hist_q[Latency-1:1], ctx_valid_i};
      act_hist_q         <= {act_hist_q[Latency-1:1], act_c0};
      ctx_hist_q         <= {ctx_hist_q[Latency-1:1], ctx_i};
      group_req_hist_q   <= {group_req_hist_q[Latency-1:1], lk_group_req_c0};
      group_bad_hist_q   <= {group_bad_hist_q[3:1], ^group_ram_rdata};
      bucket_req_hist_q  <= {bucket_req_hist_q[2:1], lk_bucket_req_c3};
      bucket_addr_hist_q <= {bucket_addr_hist_q[2:1], lk_bucket_addr_c3};
      bucket_bad_q       <= ^bucket_ram_rdata;
    end
  end

  gbl_lk_ctx_t ctx_in;
  logic        group_perr_due;
  logic        bucket_perr_due;

  assign ctx_in = ctx_hist_q[Latency];
  assign group_perr_due = group_req_hist_q[6] && group_bad_hist_q[4];
  assign bucket_perr_due = bucket_req_hist_q[3] && bucket_bad_q;

  // Latency, one output per input
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_valid_o == valid_hist_q[Latency]);

  a_identity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_o |->
      ctx_o.key_id == ctx_in.key_id && ctx_o.hash == ctx_in.hash && ctx_o.code == ctx_in.code &&
      ctx_o.match_src == ctx_in.match_src && ctx_o.match_len == ctx_in.match_len);

  a_pass_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_o && !act_hist_q[Latency] |-> ctx_o == ctx_in);

  a_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_o && act_hist_q[Latency] |->
      (ctx_o.action == ActTrap &&
       ctx_o.reason inside {RsnParity, RsnGroupInval, RsnNoMember, RsnBadIndex}) ||
      (ctx_o.action == ActForward && Overlay && ctx_o.fwd.type_sel == FwdUnderlay) ||
      (ctx_o.action == ActForward && !Overlay && !ctx_o.direct));

  a_bad_group_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_o && act_hist_q[Latency] && 32'(ctx_in.fwd.index) >= GroupCount |->
      ctx_o.action == ActTrap && ctx_o.reason == RsnBadIndex);

  // Table reads only for this level's forward lookups
  a_group_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_group_req_c0 == (act_c0 && group_in_range_c0));

  a_group_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_group_req_c0 |-> 32'(lk_group_addr_c0) == 32'(ctx_i.fwd.index));

  a_bucket_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_bucket_req_c3 |-> group_req_hist_q[3] && !group_bad_hist_q[1]);

  a_bucket_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_bucket_req_c3 |-> 32'(lk_bucket_addr_c3) < BucketCount);

  // One access per table and clock, and the lookup's goes to the RAM
  a_group_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {lk_group_req_c0, group_mnt_gnt_o}
  ));

  a_bucket_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {lk_bucket_req_c3, bucket_mnt_gnt_o}
  ));

  a_activity_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {lk_bucket_req_c3, activity_mnt_gnt_o}
  ));

  a_group_ram :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_group_req_c0 |->
      group_arb_ram_req && !group_arb_ram_we && group_arb_ram_addr == lk_group_addr_c0);

  a_bucket_ram :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_bucket_req_c3 |->
      bucket_arb_ram_req && !bucket_arb_ram_we && bucket_arb_ram_addr == lk_bucket_addr_c3);

  // Activity stamp and hit with every bucket read
  a_activity_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_bucket_req_c3 |->
      activity_arb_ram_req && activity_arb_ram_we &&
      activity_arb_ram_addr == lk_bucket_addr_c3 && !(^activity_arb_ram_wdata) &&
      activity_arb_ram_wdata[ActivityWidth-2:0] == {1'b0, act_time_i});

  a_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_o.valid == lk_bucket_req_c3);

  a_hit_bucket :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit_o.valid |-> 32'(hit_o.bucket) == 32'(lk_bucket_addr_c3));

  // Parity reports, one clock for each bad word a lookup read
  a_perr_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      perr_o.valid |->
      (group_perr_due && perr_o.table_id == TblGroup &&
       perr_o.addr == MntAddrWidth'(ctx_in.fwd.index)) ||
      (bucket_perr_due && perr_o.table_id == TblBucket &&
       perr_o.addr == MntAddrWidth'(bucket_addr_hist_q[3])));

  a_perr_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_perr_due |->
      perr_o.valid && perr_o.table_id == TblGroup &&
      ctx_o.action == ActTrap && ctx_o.reason == RsnParity);

  a_perr_bucket :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bucket_perr_due |->
      perr_o.valid && perr_o.table_id == TblBucket &&
      ctx_o.action == ActTrap && ctx_o.reason == RsnParity);

  c_group_perr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      perr_o.valid && perr_o.table_id == TblGroup);

  c_bucket_perr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      perr_o.valid && perr_o.table_id == TblBucket);

  c_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lk_bucket_req_c3 && bucket_req_hist_q[1]);

endmodule

bind gbl_ecmp_select gbl_ecmp_select_chk #(
    .Overlay    (Overlay),
    .GroupCount (GroupCount),
    .BucketCount(BucketCount),
    .TblGroup   (TblGroup),
    .TblBucket  (TblBucket)
) u_ecmp_select_chk (.*);
