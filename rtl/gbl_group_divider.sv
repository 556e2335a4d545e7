// Restoring shift-subtract divider, one quotient bit a clock
//
// The caller guarantees that the quotient fits in QuotWidth bits, so the
// numerator's bits above the low QuotWidth are less than the denominator. We
// start the partial remainder with those bits and shift in one low bit each
// clock, so the subtract is only as wide as the denominator and the quotient is
// ready QuotWidth clocks after the start.
module gbl_group_divider #(
    parameter  int unsigned NumWidth  = 40,
    parameter  int unsigned DenWidth  = 26,
    parameter  int unsigned QuotWidth = 13,
    localparam int unsigned StepWidth = $clog2(QuotWidth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic [ NumWidth-1:0] numerator_i,
    input  logic [ DenWidth-1:0] denominator_i,
    output logic                 busy_o,
    output logic                 done_o,
    output logic [QuotWidth-1:0] quotient_o
);

  logic [ DenWidth-1:0] remainder_q;
  logic [ DenWidth-1:0] divisor_q;
  logic [QuotWidth-1:0] low_bits_q;
  logic [QuotWidth-1:0] quotient_q;
  logic [StepWidth-1:0] steps_left_q;
  logic                 done_q;
  logic [   DenWidth:0] trial;
  logic [ DenWidth+1:0] difference;
  logic                 fits;

  assign trial      = {remainder_q, low_bits_q[QuotWidth-1]};
  assign difference = {1'b0, trial} - {2'b00, divisor_q};
  assign fits       = !difference[DenWidth+1];

  // Step counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steps_left_q <= '0;
      done_q       <= 1'b0;
    end else begin
      done_q <= (steps_left_q == StepWidth'(1));
      if (start_i) begin
        steps_left_q <= StepWidth'(QuotWidth);
      end else if (steps_left_q != '0) begin
        steps_left_q <= steps_left_q - 1'b1;
      end
    end
  end

  // Datapath
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remainder_q <= '0;
      divisor_q   <= '0;
      low_bits_q  <= '0;
      quotient_q  <= '0;
    end else if (start_i) begin
      remainder_q <= DenWidth'(numerator_i >> QuotWidth);
      divisor_q   <= denominator_i;
      low_bits_q  <= numerator_i[QuotWidth-1:0];
      quotient_q  <= '0;
    end else if (steps_left_q != '0) begin
      remainder_q <= fits ? difference[DenWidth-1:0] : trial[DenWidth-1:0];
      low_bits_q  <= low_bits_q << 1;
      quotient_q  <= {quotient_q[QuotWidth-2:0], fits};
    end
  end

  assign busy_o     = start_i || (steps_left_q != '0);
  assign done_o     = done_q;
  assign quotient_o = quotient_q;

endmodule
