// Sine and cosine of a phase word in turns, one result per clock.
// We fold the phase into the first octant, look up sine and cosine at the start of one of 64
// segments and correct them with a second-order Taylor step over the fine angle d:
// sin(a+d) = S + C*d - S*d^2/2 and cos(a+d) = C - S*d - C*d^2/2. The result is scaled to
// 2^(OUT_W-1)-1, rounded, and unfolded with the octant's swap and signs.

module msh_sincos #(
    parameter int PHASE_W = msh_pkg::PHASE_W,
    parameter int OUT_W   = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic        [PHASE_W-1:0] in_phase,
    output logic                      out_valid,
    output logic signed [  OUT_W-1:0] out_sin,
    output logic signed [  OUT_W-1:0] out_cos
);

  import msh_trig_table_pkg::*;

  localparam int OCTANT_W = 3;
  localparam int REMAINDER_W = PHASE_W - OCTANT_W;
  localparam int FINE_W = REMAINDER_W - SINCOS_COARSE_W;
  localparam int FRAC_W = SINCOS_FRAC_W;
  localparam int VALUE_W = SINCOS_VALUE_W;

  // Fine angle d and d^2/2 in radians, kept at FRAC_W fractional bits
  localparam int DELTA_PRODUCT_W = FINE_W + 28;
  localparam int DELTA_SHIFT = SINCOS_CONST_FRAC_W + PHASE_W - FRAC_W;
  localparam int DELTA_W = FRAC_W - 5;
  localparam int EPSILON_PRODUCT_W = 2 * FINE_W + 30;
  localparam int EPSILON_SHIFT = SINCOS_CONST_FRAC_W + 2 * PHASE_W - FRAC_W;
  localparam int EPSILON_W = FRAC_W - 11;
  localparam int TERM1_W = VALUE_W + DELTA_W;
  localparam int TERM2_W = VALUE_W + EPSILON_W;
  localparam int SUM_W = VALUE_W + 1;
  localparam int SCALED_W = SUM_W + OUT_W;
  localparam logic [DELTA_PRODUCT_W-1:0] TWO_PI = DELTA_PRODUCT_W'(TWO_PI_Q);
  localparam logic [EPSILON_PRODUCT_W-1:0] TWO_PI_SQUARED = EPSILON_PRODUCT_W'(TWO_PI_SQUARED_Q);
  localparam logic [SCALED_W-1:0] ROUND_HALF = SCALED_W'(1) << (FRAC_W - 1);

  if (FINE_W < 1 || PHASE_W > 24) begin : g_bad_phase
    $error("msh_sincos: PHASE_W must lie in 10 .. 24");
  end
  if (OUT_W < 4 || OUT_W > 18) begin : g_bad_out
    $error("msh_sincos: OUT_W must lie in 4 .. 18");
  end

  logic                                  valid_s1_q;
  logic                                  valid_s2_q;
  logic                                  valid_s3_q;
  logic                                  valid_s4_q;
  logic          [         OCTANT_W-1:0] octant_s1_q;
  logic          [         OCTANT_W-1:0] octant_s2_q;
  logic          [         OCTANT_W-1:0] octant_s3_q;
  logic          [         OCTANT_W-1:0] octant_s4_q;
  logic          [        REMAINDER_W:0] folded_s0;
  logic          [   SINCOS_INDEX_W-1:0] coarse_s1_q;
  logic          [           FINE_W-1:0] fine_s1_q;
  sincos_entry_t                         entry_s2_q;
  logic          [  DELTA_PRODUCT_W-1:0] delta_product_s2_q;
  logic          [EPSILON_PRODUCT_W-1:0] epsilon_product_s2_q;
  logic          [          DELTA_W-1:0] delta_s2;
  logic          [        EPSILON_W-1:0] epsilon_s2;
  logic          [          VALUE_W-1:0] sin_s3_q;
  logic          [          VALUE_W-1:0] cos_s3_q;
  logic          [          TERM1_W-1:0] sin_term1_s3_q;
  logic          [          TERM1_W-1:0] cos_term1_s3_q;
  logic          [          TERM2_W-1:0] sin_term2_s3_q;
  logic          [          TERM2_W-1:0] cos_term2_s3_q;
  logic          [            SUM_W-1:0] sin_sum_s4_q;
  logic          [            SUM_W-1:0] cos_sum_s4_q;
  logic          [            OUT_W-2:0] sin_magnitude_s4;
  logic          [            OUT_W-2:0] cos_magnitude_s4;
  logic                                  swap_s4;
  logic                                  sin_negative_s4;
  logic                                  cos_negative_s4;
  logic signed   [            OUT_W-1:0] sin_signed_s4;
  logic signed   [            OUT_W-1:0] cos_signed_s4;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      valid_s1_q <= in_valid;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
      out_valid  <= valid_s4_q;
    end
  end

  // Octant fold; odd octants count back from the octant's end, which can reach index 64
  always_comb begin
    if (in_phase[REMAINDER_W]) begin
      folded_s0 = (REMAINDER_W + 1)'(1) << REMAINDER_W;
      folded_s0 = folded_s0 - {1'b0, in_phase[REMAINDER_W-1:0]};
    end else begin
      folded_s0 = {1'b0, in_phase[REMAINDER_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      octant_s1_q <= in_phase[PHASE_W-1-:OCTANT_W];
      coarse_s1_q <= folded_s0[REMAINDER_W-:SINCOS_INDEX_W];
      fine_s1_q   <= folded_s0[FINE_W-1:0];
    end
  end

  // Coarse table and fine angle
  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      octant_s2_q          <= octant_s1_q;
      entry_s2_q           <= sincos_coarse(coarse_s1_q);
      delta_product_s2_q   <= DELTA_PRODUCT_W'(fine_s1_q) * TWO_PI;
      epsilon_product_s2_q <= EPSILON_PRODUCT_W'(fine_s1_q * fine_s1_q) * TWO_PI_SQUARED;
    end
  end

  assign delta_s2   = DELTA_W'(delta_product_s2_q >> DELTA_SHIFT);
  assign epsilon_s2 = EPSILON_W'(epsilon_product_s2_q >> EPSILON_SHIFT);

  // Correction products
  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      octant_s3_q    <= octant_s2_q;
      sin_s3_q       <= entry_s2_q.sin;
      cos_s3_q       <= entry_s2_q.cos;
      sin_term1_s3_q <= TERM1_W'(entry_s2_q.cos) * TERM1_W'(delta_s2);
      cos_term1_s3_q <= TERM1_W'(entry_s2_q.sin) * TERM1_W'(delta_s2);
      sin_term2_s3_q <= TERM2_W'(entry_s2_q.sin) * TERM2_W'(epsilon_s2);
      cos_term2_s3_q <= TERM2_W'(entry_s2_q.cos) * TERM2_W'(epsilon_s2);
    end
  end

  // Sums; every term is positive in the first octant
  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      octant_s4_q <= octant_s3_q;
      sin_sum_s4_q <= SUM_W'(sin_s3_q) + SUM_W'(sin_term1_s3_q >> FRAC_W)
          - SUM_W'(sin_term2_s3_q >> FRAC_W);
      cos_sum_s4_q <= SUM_W'(cos_s3_q) - SUM_W'(cos_term1_s3_q >> FRAC_W)
          - SUM_W'(cos_term2_s3_q >> FRAC_W);
    end
  end

  // Scale to 2^(OUT_W-1)-1, round and unfold
  assign sin_magnitude_s4 = (OUT_W - 1)'(((SCALED_W'(sin_sum_s4_q) << (OUT_W - 1))
      - SCALED_W'(sin_sum_s4_q) + ROUND_HALF) >> FRAC_W);
  assign cos_magnitude_s4 = (OUT_W - 1)'(((SCALED_W'(cos_sum_s4_q) << (OUT_W - 1))
      - SCALED_W'(cos_sum_s4_q) + ROUND_HALF) >> FRAC_W);

  assign swap_s4 = octant_s4_q[0] ^ octant_s4_q[1];
  assign sin_negative_s4 = octant_s4_q[2];
  assign cos_negative_s4 = octant_s4_q[1] ^ octant_s4_q[2];

  always_comb begin
    if (swap_s4) begin
      sin_signed_s4 = {1'b0, cos_magnitude_s4};
      cos_signed_s4 = {1'b0, sin_magnitude_s4};
    end else begin
      sin_signed_s4 = {1'b0, sin_magnitude_s4};
      cos_signed_s4 = {1'b0, cos_magnitude_s4};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4_q) begin
      out_sin <= sin_negative_s4 ? -sin_signed_s4 : sin_signed_s4;
      out_cos <= cos_negative_s4 ? -cos_signed_s4 : cos_signed_s4;
    end
  end

endmodule
