// Assertions for gbl_group_scan_walk

// The reset is sampled by disable iff as well as used asynchronously, which
// lint reports as a mixed use.
/* verilator lint_off SYNCASYNCNET */
module gbl_group_scan_walk_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned GroupIdxWidth = 12
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 level_i,
    input logic                                 cmd_level_i,
    input logic                                 opening_i,
    input logic                                 opening_start_i,
    input logic                                 visit_i,
    input logic                                 visit_done_i,
    input logic                                 end_i,
    input logic                                 close,
    input logic                                 cmd_leave,
    input logic                                 cmd_adopt,
    input logic       [1:0]                     open_q,
    input logic       [1:0][GroupSizeWidth-1:0] offset_q,
    input gbl_group_t [1:0]                     entry_q
);

  // Turns of an opening allowed by the specification's pass bound
  function automatic int unsigned turn_bound(input gbl_group_t entry);
    return (int'(entry.member_limit) + 3) / 4 + 5;
  endfunction

  // Pass boundaries of each level
  logic [1:0] pass_over;

  for (genvar level = 0; level < 2; level++) begin : g_over
    assign pass_over[level] = (close && (level_i == 1'(level))) ||
        (cmd_leave && (cmd_level_i == 1'(level)));
  end

  // Position of the previous clock, and the visits and largest size of the pass
  logic [1:0]                     over_prev_q;
  logic [1:0]                     open_prev_q;
  logic [1:0][GroupSizeWidth-1:0] offset_prev_q;
  logic [1:0][              31:0] visits_q;
  logic [1:0][ Log2SizeWidth-1:0] log2_max_q;
  logic [1:0][ Log2SizeWidth-1:0] log2_max;
  logic                           visit_step;

  assign visit_step = (visit_i && visit_done_i) || end_i;

  for (genvar level = 0; level < 2; level++) begin : g_size
    assign log2_max[level] = (open_q[level] && (entry_q[level].log2_size > log2_max_q[level])) ?
        entry_q[level].log2_size : log2_max_q[level];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_prev_q   <= '0;
      open_prev_q   <= '0;
      offset_prev_q <= '0;
      visits_q      <= '0;
      log2_max_q    <= '0;
    end else begin
      over_prev_q   <= pass_over;
      open_prev_q   <= open_q;
      offset_prev_q <= offset_q;
      for (int level = 0; level < 2; level++) begin
        if (pass_over[level]) begin
          visits_q[level]   <= '0;
          log2_max_q[level] <= '0;
        end else begin
          log2_max_q[level] <= log2_max[level];
          if (visit_step && (level_i == 1'(level))) visits_q[level] <= visits_q[level] + 1;
        end
      end
    end
  end

  for (genvar level = 0; level < 2; level++) begin : g_level
    // No command and no step sends the scan back within a group's pass
    a_scan_forward :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !over_prev_q[level] |->
        (open_q[level] || !open_prev_q[level]) && (offset_q[level] >= offset_prev_q[level]))
    else $error("scan of level %0d went back within a group's pass", level);

    // A pass visits at most the largest region the group had during it
    a_scan_visits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        visit_step && (level_i == 1'(level)) |->
        visits_q[level] < (32'd1 << log2_max[level]))
    else
      $error(
          "scan of level %0d took %0d visits in a pass of a group of at most 2^%0d buckets",
          level,
          visits_q[level] + 1,
          log2_max[level]
      );
  end

  // Turns of the opening in progress
  logic        opening_prev_q;
  int unsigned turns_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opening_prev_q <= 1'b0;
      turns_q        <= 0;
    end else begin
      opening_prev_q <= opening_i;
      if (opening_start_i) turns_q <= 1;
      else if (opening_i && !opening_prev_q) turns_q <= turns_q + 1;
    end
  end

  a_opening_turns :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opening_i && !opening_prev_q && !opening_start_i |->
      turns_q + 1 <= turn_bound(
      entry_q[level_i]
  ))
  else
    $error(
        "opening of %0d member rows took turn %0d, bound %0d",
        entry_q[level_i].member_limit,
        turns_q + 1,
        turn_bound(
            entry_q[level_i]
        )
    );

  c_end_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni) end_i);

  c_delete_leaves :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_leave);

  c_adopt_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_adopt && open_q[cmd_level_i]);

endmodule

bind gbl_group_scan_walk gbl_group_scan_walk_chk #(
    .GroupIdxWidth(GroupIdxWidth)
) u_group_scan_walk_chk (.*);
