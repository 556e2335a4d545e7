// Assertions for gbl_scrubber
module gbl_scrubber_chk
  import gbl_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            init_done_i,
    input logic         [            15:0] scrub_interval_i,
    input gbl_mnt_req_t [  TableCount-1:0] scrub_mnt_req_o,
    input logic         [  TableCount-1:0] scrub_mnt_gnt_i,
    input logic                            req_valid_q,
    input logic                            req_granted,
    input logic                            req_blocked,
    input logic         [TableIdWidth-1:0] table_q,
    input logic         [TableIdWidth-1:0] table_next,
    input logic         [MntAddrWidth-1:0] row_q,
    input logic         [MntAddrWidth-1:0] row_last
);

  localparam int unsigned IntervalWidth = 16;
  localparam int unsigned CountWidth = IntervalWidth + 1;

  logic [IntervalWidth-1:0] since_grant_q;
  logic [IntervalWidth-1:0] since_grant_next;
  logic [ TableIdWidth-1:0] table_asked;
  logic                     early_asked;
  logic                     due_expected;
  logic                     valid_expected_q;

  // Clocks since the last grant, counted here from the grant itself
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_grant_q <= '0;
    end else begin
      since_grant_q <= since_grant_next;
    end
  end

  always_comb begin
    since_grant_next = since_grant_q;
    if (req_granted) begin
      since_grant_next = IntervalWidth'(1);
    end else if (since_grant_q != '1) begin
      since_grant_next = since_grant_q + 1'b1;
    end
  end

  // The request for the next row is raised a clock sooner to a table that chooses early
  assign table_asked = (req_granted && (row_q == row_last)) ? table_next : table_q;
  assign early_asked = gbl_request_early(table_asked);
  assign due_expected = init_done_i && (scrub_interval_i != '0) &&
      (CountWidth'(since_grant_next) + CountWidth'(early_asked) >= CountWidth'(scrub_interval_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_expected_q <= 1'b0;
    end else begin
      valid_expected_q <= (req_valid_q && !req_granted) || due_expected;
    end
  end

  // Pacing and hold, from the interval register and the grants alone
  a_request_paced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_q == valid_expected_q)
  else
    $error(
        "scrub request %0b, expected %0b from %0d clocks since the last grant",
        req_valid_q,
        valid_expected_q,
        since_grant_q
    );

  // Requests and grants
  function automatic logic [TableCount-1:0] requested_tables();
    logic [TableCount-1:0] valid;
    for (int tbl = 0; tbl < TableCount; tbl++) valid[tbl] = scrub_mnt_req_o[tbl].valid;
    return valid;
  endfunction

  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(requested_tables()))
  else $error("scrub requests to more than one table");

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (scrub_mnt_gnt_i != '0) && !req_blocked |-> req_valid_q)
  else $error("scrub grant without a request");

endmodule

bind gbl_scrubber gbl_scrubber_chk u_chk (.*);
