// Owner stability rule of gbl_group_bucket
// In a member add, remove or weight pass, a bucket whose word has good parity
// and a valid primary keeps that primary, unless a remove pass takes out that
// primary's slot. The formal harness formal/gbl_group_keep_fv.sv proves the
// same rule against the stored words. The buffer's parity verdict must match
// the head word it stands for.
// verilator lint_off UNUSEDSIGNAL
module gbl_group_bucket_keep_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    localparam int unsigned BucketWidth = $bits(gbl_bucket_t)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic        [               2:0] mode_q,
    input logic        [MemberIdxWidth-1:0] slot_q,
    input logic                             bkt_wr_set,
    input gbl_bucket_t                      bkt_wr_set_word,
    input logic        [     BucketWidth:0] head_word,
    input logic                             reads_bucket,
    input logic                             head_bad
);

  localparam logic [2:0] ModeAdd = 3'd2;
  localparam logic [2:0] ModeRemove = 3'd3;

  gbl_bucket_t old_bucket;
  logic        owner_survives;

  assign old_bucket = gbl_bucket_t'(head_word[BucketWidth-1:0]);
  assign owner_survives = ((mode_q == ModeAdd) || (mode_q == ModeRemove)) && !(^head_word) &&
      old_bucket.primary.valid &&
      !((mode_q == ModeRemove) && (old_bucket.primary.slot == slot_q));

  a_owner_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bkt_wr_set && owner_survives |-> bkt_wr_set_word.primary == old_bucket.primary)
  else $error("member pass moved a bucket whose owner survives");

  // Parity verdict taken as the word entered the buffer
  a_head_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_bad == (reads_bucket && ^head_word))
  else $error("buffered parity verdict differs from the head word's parity");

endmodule

bind gbl_group_bucket gbl_group_bucket_keep_chk u_keep_chk (.*);
