// Two maintenance requesters sharing one requester slot of a table
//
// Requests are passed on round-robin. A requester that raises its lock bit
// with a read keeps the slot until it drops the bit, so its read-modify-write
// of a row cannot be split by the other requester's write. Read data returns
// two cycles after the grant, and a small shift register remembers whose it is.
module gbl_mnt_share
  import gbl_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  gbl_mnt_req_t [1:0] req_i,
    input  logic         [1:0] lock_i,
    output logic         [1:0] gnt_o,
    output gbl_mnt_rsp_t [1:0] rsp_o,
    output gbl_mnt_req_t       req_o,
    input  logic               gnt_i,
    input  gbl_mnt_rsp_t       rsp_i
);

  logic pick;
  logic last_q;
  logic held_q;
  logic holder_q;
  logic waiting_q;
  logic waiter_q;
  logic read_owner_c1;
  logic read_owner_c2;

  // Round-robin, or the lock holder alone. A request passed on stays passed on
  // until its grant, so the table's arbiter sees a steady requester.
  always_comb begin
    if (held_q) begin
      pick = holder_q;
    end else if (waiting_q && req_i[waiter_q].valid) begin
      pick = waiter_q;
    end else if (req_i[0].valid && req_i[1].valid) begin
      pick = !last_q;
    end else begin
      pick = req_i[1].valid;
    end
  end

  assign req_o    = (held_q && !req_i[holder_q].valid) ? '0 : req_i[pick];
  assign gnt_o[0] = gnt_i && (pick == 1'b0) && req_o.valid;
  assign gnt_o[1] = gnt_i && (pick == 1'b1) && req_o.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b1;
    end else if (gnt_i && req_o.valid) begin
      last_q <= pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waiter_q  <= 1'b0;
    end else begin
      waiting_q <= req_o.valid && !gnt_i;
      waiter_q  <= pick;
    end
  end

  // Lock from a granted request until the holder drops it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= 1'b0;
      holder_q <= 1'b0;
    end else if (held_q) begin
      held_q <= lock_i[holder_q];
    end else if (gnt_i && req_o.valid && lock_i[pick]) begin
      held_q   <= 1'b1;
      holder_q <= pick;
    end
  end

  // Read return routing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_owner_c1 <= 1'b0;
      read_owner_c2 <= 1'b0;
    end else begin
      read_owner_c1 <= pick;
      read_owner_c2 <= read_owner_c1;
    end
  end

  always_comb begin
    rsp_o                = '0;
    rsp_o[read_owner_c2] = rsp_i;
  end

endmodule
