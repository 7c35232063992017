// Normalized correlation 2|c|/E in 1/65536, by restoring division one quotient bit per clock.
// A zero energy gives zero, and a quotient above the output range saturates.

module msh_acq_ratio #(
    parameter int CORR_W  = 20,
    parameter int RATIO_W = 17
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic [ CORR_W-1:0] magnitude,
    input  logic [ CORR_W-1:0] energy,
    output logic               done,
    output logic [RATIO_W-1:0] ratio
);

  localparam int FRACTION_W = 17;
  localparam int DIVIDEND_W = CORR_W + FRACTION_W;
  localparam int STEPS_W = $clog2(DIVIDEND_W + 1);

  logic [   STEPS_W-1:0] steps_q;
  logic [DIVIDEND_W-1:0] dividend_q;
  logic [    CORR_W-1:0] divisor_q;
  logic [    CORR_W-1:0] remainder_q;
  logic [DIVIDEND_W-2:0] quotient_q;
  logic [DIVIDEND_W-1:0] quotient;
  logic [      CORR_W:0] remainder_shifted;
  logic                  quotient_bit;

  assign remainder_shifted = {remainder_q, dividend_q[DIVIDEND_W-1]};
  assign quotient_bit = remainder_shifted >= {1'b0, divisor_q};
  assign quotient = {quotient_q, quotient_bit};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_q     <= '0;
      dividend_q  <= '0;
      divisor_q   <= '0;
      remainder_q <= '0;
      quotient_q  <= '0;
    end else if (start) begin
      steps_q     <= STEPS_W'(DIVIDEND_W);
      dividend_q  <= {magnitude, FRACTION_W'(0)};
      divisor_q   <= energy;
      remainder_q <= '0;
      quotient_q  <= '0;
    end else if (steps_q != '0) begin
      steps_q <= steps_q - 1'b1;
      dividend_q <= dividend_q << 1;
      remainder_q <= quotient_bit ? CORR_W'(remainder_shifted - {1'b0, divisor_q})
                                  : CORR_W'(remainder_shifted);
      quotient_q <= quotient[DIVIDEND_W-2:0];
    end
  end

  // Result in the clock after the last step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done  <= 1'b0;
      ratio <= '0;
    end else begin
      done <= (steps_q == STEPS_W'(1)) && !start;
      if ((steps_q == STEPS_W'(1)) && !start) begin
        if (divisor_q == '0) begin
          ratio <= '0;
        end else if (quotient > DIVIDEND_W'({RATIO_W{1'b1}})) begin
          ratio <= '1;
        end else begin
          ratio <= RATIO_W'(quotient);
        end
      end
    end
  end

endmodule
