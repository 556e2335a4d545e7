// Assertions for gbl_mnt_share
module gbl_mnt_share_chk
  import gbl_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input gbl_mnt_req_t [1:0] req_i,
    input logic         [1:0] lock_i,
    input logic         [1:0] gnt_o,
    input gbl_mnt_rsp_t [1:0] rsp_o,
    input gbl_mnt_req_t       req_o,
    input logic               gnt_i,
    input gbl_mnt_rsp_t       rsp_i,
    input logic               held_q,
    input logic               holder_q
);

  // Grants and read data go to one requester at a time
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(gnt_o[0] && gnt_o[1]))
  else $error("both requesters granted");

  a_one_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rsp_o[0].rvalid && rsp_o[1].rvalid))
  else $error("read data returned to both requesters");

  a_rsp_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_i.rvalid |-> (rsp_o[0].rvalid || rsp_o[1].rvalid))
  else $error("read data dropped");

  for (genvar side = 0; side < 2; side++) begin : g_side
    a_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o[side] |-> req_i[side].valid)
    else $error("requester %0d granted without a request", side);

    // Requester rules
    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (req_i[side].valid && !gnt_o[side]) |=> (req_i[side] == $past(
        req_i[side]
    )))
    else $error("requester %0d changed its request before the grant", side);

    a_lock_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (held_q && (holder_q != side)) |-> !gnt_o[side])
    else $error("requester %0d granted while the other holds the lock", side);
  end

  // The lock holder gets its request through unchanged
  a_holder_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (held_q && req_i[holder_q].valid) |-> (req_o == req_i[holder_q]))
  else $error("lock holder's request not passed on");

  // Without a lock, a waiting request sees at most one grant of the other
  // side, the one already passed on, so its table wait is two arbiter turns.
  for (genvar side = 0; side < 2; side++) begin : g_turn
    logic [1:0] other_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        other_q <= '0;
      end else if (!req_i[side].valid || gnt_o[side] || held_q) begin
        other_q <= '0;
      end else if (gnt_o[!side] && (other_q != '1)) begin
        other_q <= other_q + 1'b1;
      end
    end

    a_one_turn :
    assert property (@(posedge clk_i) disable iff (!rst_ni) other_q <= 2'd1)
    else $error("requester %0d passed over twice", side);
  end

  // A read-modify-write is open from its locked read's grant until its lock
  // drops. Two open on the table at once would let one write back a row the
  // other has changed, so the other side's record or leaf would be lost.
  logic [1:0] rmw_open_q;

  for (genvar side = 0; side < 2; side++) begin : g_rmw
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rmw_open_q[side] <= 1'b0;
      end else begin
        rmw_open_q[side] <= lock_i[side] && (rmw_open_q[side] || (gnt_o[side] && !req_i[side].we));
      end
    end
  end

  a_one_rmw_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&rmw_open_q))
  else $error("two read-modify-writes open on one table");

endmodule

bind gbl_mnt_share gbl_mnt_share_chk u_chk (.*);
