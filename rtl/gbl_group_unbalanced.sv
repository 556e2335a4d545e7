// Per-group flag and count of groups whose last aging pass ended unbalanced
module gbl_group_unbalanced
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned GroupIdxWidth = 12
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     pass_end_i,
    input  logic                     pass_level_i,
    input  logic [GroupIdxWidth-1:0] pass_group_i,
    input  logic                     pass_above_i,
    input  logic                     delete_i,
    input  logic                     delete_level_i,
    input  logic [GroupIdxWidth-1:0] delete_group_i,
    output logic [             31:0] unbalanced_o
);

  localparam int unsigned OvlIdxWidth = (OverlayGroups > 1) ? $clog2(OverlayGroups) : 1;
  localparam int unsigned UndIdxWidth = (UnderlayGroups > 1) ? $clog2(UnderlayGroups) : 1;
  localparam int unsigned CountWidth = $clog2(UnderlayGroups + OverlayGroups + 1);

  logic [UnderlayGroups-1:0] und_unbalanced_q;
  logic [ OverlayGroups-1:0] ovl_unbalanced_q;
  logic [    CountWidth-1:0] unbalanced_q;
  logic                      flag_new;
  logic                      flag_write;
  logic                      flag_level;
  logic [ GroupIdxWidth-1:0] flag_group;

  // Event stage
  logic                      event_write_q;
  logic                      event_level_q;
  logic                      event_new_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ GroupIdxWidth-1:0] event_group_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Flag stage
  logic                      flag_old;
  logic                      flag_change;
  logic                      step_valid_q;
  logic                      step_up_q;

  // A pass end and a delete never fall in the same clock
  always_comb begin
    flag_write = 1'b0;
    flag_new   = 1'b0;
    flag_level = pass_level_i;
    flag_group = pass_group_i;
    if (pass_end_i) begin
      flag_write = 1'b1;
      flag_new   = pass_above_i;
    end else if (delete_i) begin
      flag_write = 1'b1;
      flag_level = delete_level_i;
      flag_group = delete_group_i;
    end
  end

  // The event is registered before the flag look-up, and the count steps a
  // clock after the flag, to keep the group decode, the flag select and the
  // 32-bit count in separate clocks. Events are taken one per clock in order,
  // so a flag is always read after the previous event's write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_write_q <= 1'b0;
    end else begin
      event_write_q <= flag_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_level_q <= 1'b0;
      event_new_q   <= 1'b0;
      event_group_q <= '0;
    end else if (flag_write) begin
      event_level_q <= flag_level;
      event_new_q   <= flag_new;
      event_group_q <= flag_group;
    end
  end

  assign flag_old = event_level_q ? ovl_unbalanced_q[OvlIdxWidth'(event_group_q)] :
      und_unbalanced_q[UndIdxWidth'(event_group_q)];
  assign flag_change = event_write_q && (flag_old != event_new_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      und_unbalanced_q <= '0;
      ovl_unbalanced_q <= '0;
    end else if (flag_change) begin
      if (event_level_q) begin
        ovl_unbalanced_q[OvlIdxWidth'(event_group_q)] <= event_new_q;
      end else begin
        und_unbalanced_q[UndIdxWidth'(event_group_q)] <= event_new_q;
      end
    end
  end

  // Count stage
  //
  // The count holds at most one per group, so it is kept only as wide as the
  // group total, which keeps its carry chain within the clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_up_q    <= 1'b0;
    end else begin
      step_valid_q <= flag_change;
      step_up_q    <= event_new_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unbalanced_q <= '0;
    end else if (step_valid_q) begin
      unbalanced_q <= step_up_q ? unbalanced_q + 1'b1 : unbalanced_q - 1'b1;
    end
  end

  assign unbalanced_o = 32'(unbalanced_q);

endmodule
