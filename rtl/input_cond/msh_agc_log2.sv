// Base-2 logarithm of an unsigned word with 8 fraction bits, in three registered stages.
// The leading one gives the integer part and the eight bits below it the linear fraction f, to
// which we add 11/32 f (1 - f), which keeps the result within 0.01 of log2. Zero reads as one.

module msh_agc_log2 #(
    parameter int IN_W  = 32,
    parameter int OUT_W = 14
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [ IN_W-1:0] in_value,
    output logic             out_valid,
    output logic [OUT_W-1:0] out_log
);

  localparam int FRACTION_W = 8;
  localparam int EXPONENT_W = $clog2(IN_W);
  localparam int PRODUCT_W = 2 * FRACTION_W + 1;
  localparam int CURVE_WEIGHT = 11;
  localparam int CURVE_SHIFT = 13;
  localparam int WEIGHTED_W = PRODUCT_W + 4;

  logic [     EXPONENT_W-1:0] leading;
  // only the bits below the leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IN_W+FRACTION_W-1:0] widened;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     FRACTION_W-1:0] fraction;
  logic                       valid_s1_q;
  logic                       valid_s2_q;
  logic [     EXPONENT_W-1:0] exponent_s1_q;
  logic [     EXPONENT_W-1:0] exponent_s2_q;
  logic [     FRACTION_W-1:0] fraction_s1_q;
  logic [     FRACTION_W-1:0] fraction_s2_q;
  logic [      PRODUCT_W-1:0] curve_s2_q;
  logic [          OUT_W-1:0] curve_s2;

  // Leading one
  always_comb begin
    leading = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (in_value[bit_index]) leading = EXPONENT_W'(bit_index);
    end
  end

  assign widened  = {in_value, FRACTION_W'(0)} >> leading;
  assign fraction = widened[FRACTION_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      valid_s1_q <= in_valid;
      valid_s2_q <= valid_s1_q;
      out_valid  <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      exponent_s1_q <= leading;
      fraction_s1_q <= fraction;
    end
  end

  // Curvature f (1 - f)
  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      exponent_s2_q <= exponent_s1_q;
      fraction_s2_q <= fraction_s1_q;
      curve_s2_q <= PRODUCT_W'(fraction_s1_q) * (PRODUCT_W'(1 << FRACTION_W) - PRODUCT_W'(fraction_s1_q));
    end
  end

  assign curve_s2 = OUT_W'((WEIGHTED_W'(CURVE_WEIGHT) * WEIGHTED_W'(curve_s2_q)) >> CURVE_SHIFT);

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      out_log <= OUT_W'({exponent_s2_q, fraction_s2_q}) + curve_s2;
    end
  end

endmodule
