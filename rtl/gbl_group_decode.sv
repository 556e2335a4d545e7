// Field decode and static range checks of a group command
module gbl_group_decode
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned GroupIdxWidth = 12,
    parameter int unsigned FieldWidth = 20
) (
    // Only the header and the first payload beat carry group fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  gbl_eng_cmd_t                        cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gbl_group_t                          entry_i,
    output logic                                is_create_o,
    output logic                                is_delete_o,
    output logic                                is_add_o,
    output logic                                is_remove_o,
    output logic                                is_weight_o,
    output logic                                is_swap_o,
    output logic                                is_member_o,
    output logic         [   GroupIdxWidth-1:0] group_o,
    output logic         [  BucketPtrWidth-1:0] bucket_base_o,
    output logic         [  BucketPtrWidth-1:0] member_base_o,
    output logic         [MemberLimitWidth-1:0] member_limit_o,
    output logic         [   Log2SizeWidth-1:0] log2_size_o,
    output logic         [                15:0] target_o,
    output logic         [     WeightWidth-1:0] weight_o,
    output logic         [  MemberIdxWidth-1:0] slot_o,
    output logic                                group_in_range_o,
    output logic                                create_in_range_o,
    output logic                                swap_in_range_o,
    output logic                                member_in_range_o,
    output gbl_group_t                          entry_new_o
);

  logic [           7:0] op;
  logic                  is_create;
  logic                  is_swap;
  logic                  is_add;
  logic                  overlay;
  logic [FieldWidth-1:0] bucket_base;
  logic [FieldWidth-1:0] member_base;
  logic [           9:0] member_limit;
  logic [           8:0] slot;
  logic [           1:0] hash_sel;
  logic                  resilient;

  assign op             = cmd_i.hdr.opcode;
  assign is_create      = op == OpGroupCreate;
  assign is_swap        = op == OpGroupSwap;
  assign is_add         = op == OpMemberAdd;
  assign is_create_o    = is_create;
  assign is_delete_o    = op == OpGroupDelete;
  assign is_add_o       = is_add;
  assign is_remove_o    = op == OpMemberRemove;
  assign is_weight_o    = op == OpMemberWeight;
  assign is_swap_o      = is_swap;
  assign is_member_o    = is_add || is_remove_o || is_weight_o;

  // Header and payload fields
  assign overlay        = cmd_i.hdr.arg[16];
  assign group_o        = cmd_i.hdr.arg[GroupIdxWidth-1:0];
  assign bucket_base    = cmd_i.payload[0][19:0];
  assign member_base    = cmd_i.payload[0][39:20];
  assign member_limit   = cmd_i.payload[0][49:40];
  assign log2_size_o    = is_swap ? cmd_i.payload[0][23:20] : cmd_i.payload[0][53:50];
  assign hash_sel       = cmd_i.payload[0][55:54];
  assign resilient      = cmd_i.payload[0][56];
  assign target_o       = cmd_i.payload[0][15:0];
  assign weight_o       = cmd_i.payload[0][31:16];
  assign slot           = cmd_i.payload[0][40:32];
  assign bucket_base_o  = BucketPtrWidth'(bucket_base);
  assign member_base_o  = BucketPtrWidth'(member_base);
  assign member_limit_o = MemberLimitWidth'(member_limit);
  assign slot_o         = MemberIdxWidth'(slot);

  // Level sizes
  logic [31:0] level_groups;
  logic [31:0] level_buckets;
  logic [31:0] target_limit;

  assign level_groups  = overlay ? OverlayGroups : UnderlayGroups;
  assign level_buckets = overlay ? OverlayBuckets : UnderlayBuckets;
  assign target_limit  = overlay ? UnderlayGroups : NexthopCount;

  // Range checks
  logic        size_in_range;
  logic [31:0] bucket_span;
  logic [31:0] member_span;

  assign group_in_range_o = 32'(group_o) < level_groups;
  assign size_in_range = (32'(log2_size_o) >= GroupLog2Min) && (32'(log2_size_o) <= GroupLog2Max);
  assign bucket_span = 32'(bucket_base) + (32'd1 << log2_size_o);
  assign member_span = 32'(member_base) + 32'(member_limit);
  assign create_in_range_o = size_in_range && (bucket_span <= level_buckets) &&
      (member_limit != '0) && (32'(member_limit) <= MemberCount) && (member_span <= level_buckets);
  // A member limit of zero, which only a raw write leaves, is refused here
  // because the member passes of the swap would have no row to end on
  assign swap_in_range_o = size_in_range && (bucket_span <= level_buckets) &&
      (entry_i.member_limit != '0);
  assign member_in_range_o = (32'(slot) < 32'(entry_i.member_limit)) &&
      !(is_add && (32'(target_o) >= target_limit));

  // New entry written by create and swap
  always_comb begin
    entry_new_o = entry_i;
    if (is_create) begin
      entry_new_o.valid        = 1'b1;
      entry_new_o.resilient    = resilient;
      entry_new_o.hash_sel     = gbl_hash_sel_e'(hash_sel);
      entry_new_o.log2_size    = log2_size_o;
      entry_new_o.bucket_base  = bucket_base_o;
      entry_new_o.member_base  = member_base_o;
      entry_new_o.member_limit = member_limit_o;
    end else if (is_swap) begin
      entry_new_o.log2_size   = log2_size_o;
      entry_new_o.bucket_base = bucket_base_o;
    end else begin
      entry_new_o = '0;
    end
  end

endmodule
