// CORDIC vectoring: magnitude and angle of a complex value, one result per clock.
// We first rotate the input by a quarter turn into the right half plane, then run ITERATIONS
// micro-rotations that drive the imaginary part to zero, one per pipeline stage, while the angle
// accumulates in turns. The real part is finally multiplied by the inverse CORDIC gain as four
// partial products of its halves and the gain halves, summed over two clocks, low bits first.
// Every add here is a carry-select or a narrow one, because the wide ripple adds miss the clock.

module msh_cordic_vec #(
    parameter int IN_W = 16,
    parameter int PHASE_W = msh_pkg::PHASE_W,
    parameter int ITERATIONS = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_re,
    input  logic signed [   IN_W-1:0] in_im,
    output logic                      out_valid,
    output logic        [   IN_W-1:0] out_magnitude,
    output logic signed [PHASE_W-1:0] out_angle
);

  import msh_trig_table_pkg::*;

  localparam int STAGES = ITERATIONS;
  localparam int GUARD_W = $clog2(ITERATIONS) + 4;
  localparam int XY_W = IN_W + 2 + GUARD_W;
  localparam int ANGLE_GUARD_W = 6;
  localparam int Z_W = PHASE_W + ANGLE_GUARD_W;
  localparam int GAIN_W = IN_W + 4;
  localparam int PRODUCT_W = XY_W + GAIN_W;
  localparam int MAGNITUDE_SHIFT = GAIN_W + GUARD_W;
  localparam int SEGMENT_LOW_W = XY_W / 3;
  localparam int SEGMENT_MID_W = XY_W / 3;
  localparam int SEGMENT_HIGH_W = XY_W - SEGMENT_LOW_W - SEGMENT_MID_W;
  localparam int XY_LOW_W = XY_W / 2;
  localparam int XY_HIGH_W = XY_W - XY_LOW_W;
  localparam int GAIN_LOW_W = GAIN_W / 2;
  localparam int GAIN_HIGH_W = GAIN_W - GAIN_LOW_W;
  localparam int LOW_GROUP_W = XY_LOW_W + GAIN_LOW_W;
  localparam int HIGH_GROUP_W = PRODUCT_W - LOW_GROUP_W;
  localparam int HIGH_SHIFT = MAGNITUDE_SHIFT - LOW_GROUP_W;
  localparam logic [GAIN_W-1:0] GAIN_INVERSE = GAIN_W'((64'(cordic_gain_inverse(
      ITERATIONS
  )) + (64'd1 << (GAIN_FRAC_W - GAIN_W - 1))) >> (GAIN_FRAC_W - GAIN_W));
  localparam logic [Z_W-1:0] QUARTER_TURN = Z_W'(1) << (Z_W - 2);
  localparam logic [GAIN_LOW_W-1:0] GAIN_LOW = GAIN_INVERSE[GAIN_LOW_W-1:0];
  localparam logic [GAIN_HIGH_W-1:0] GAIN_HIGH = GAIN_INVERSE[GAIN_W-1:GAIN_LOW_W];
  localparam logic [HIGH_GROUP_W-1:0] MAGNITUDE_ROUND = HIGH_GROUP_W'(1) << (HIGH_SHIFT - 1);
  localparam int ROUNDED_W = PRODUCT_W - MAGNITUDE_SHIFT;
  localparam logic [ROUNDED_W-1:0] MAGNITUDE_MAX = ROUNDED_W'({IN_W{1'b1}});

  if (ITERATIONS < 2 || ITERATIONS > ATAN_ENTRIES) begin : g_bad_iterations
    $error("msh_cordic_vec: ITERATIONS must lie in 2 .. 32");
  end
  if (Z_W >= ATAN_FRAC_W || GAIN_W >= GAIN_FRAC_W) begin : g_bad_width
    $error("msh_cordic_vec: PHASE_W must not exceed 25 and IN_W must not exceed 27");
  end
  if (HIGH_SHIFT < 1) begin : g_bad_split
    $error("msh_cordic_vec: the rounding bit must lie above the low product group");
  end

  // Carry-select add or subtract in three segments; the two sums of a segment use different
  // forms so they stay apart
  function automatic logic [XY_W-1:0] add_select(
      input logic [XY_W-1:0] augend, input logic [XY_W-1:0] addend, input logic subtract);
    logic [XY_W-1:0] operand;
    logic [SEGMENT_MID_W-1:0] augend_mid;
    logic [SEGMENT_MID_W-1:0] operand_mid;
    logic [SEGMENT_HIGH_W-1:0] augend_high;
    logic [SEGMENT_HIGH_W-1:0] operand_high;
    logic [SEGMENT_LOW_W:0] low;
    logic [SEGMENT_MID_W:0] mid_plain;
    logic [SEGMENT_MID_W:0] mid_carry;
    logic [SEGMENT_MID_W:0] mid;
    logic [SEGMENT_HIGH_W-1:0] high_plain;
    logic [SEGMENT_HIGH_W-1:0] high_carry;
    operand = subtract ? ~addend : addend;
    augend_mid = augend[SEGMENT_LOW_W+:SEGMENT_MID_W];
    operand_mid = operand[SEGMENT_LOW_W+:SEGMENT_MID_W];
    augend_high = augend[XY_W-1-:SEGMENT_HIGH_W];
    operand_high = operand[XY_W-1-:SEGMENT_HIGH_W];
    low = {1'b0, augend[SEGMENT_LOW_W-1:0]} + {1'b0, operand[SEGMENT_LOW_W-1:0]}
        + (SEGMENT_LOW_W + 1)'(subtract);
    mid_plain = {1'b0, augend_mid} + {1'b0, operand_mid};
    mid_carry = {1'b0, augend_mid} - {1'b1, ~operand_mid};
    high_plain = augend_high + operand_high;
    high_carry = augend_high - ~operand_high;
    mid = low[SEGMENT_LOW_W] ? mid_carry : mid_plain;
    return {
      mid[SEGMENT_MID_W] ? high_carry : high_plain, mid[SEGMENT_MID_W-1:0], low[SEGMENT_LOW_W-1:0]
    };
  endfunction

  // Arctangent of 2^-i in turns at Z_W fractional bits, rounded
  function automatic logic [Z_W-1:0] atan_step(input int iteration);
    logic [ATAN_FRAC_W:0] rounded;
    rounded = {1'b0, atan_turns(iteration)} + ((ATAN_FRAC_W + 1)'(1) << (ATAN_FRAC_W - Z_W - 1));
    return Z_W'(rounded >> (ATAN_FRAC_W - Z_W));
  endfunction

  logic                                    valid_q           [STAGES+1];
  logic signed [                 XY_W-1:0] x_q               [STAGES+1];
  logic signed [                 XY_W-1:0] y_q               [STAGES+1];
  logic        [                  Z_W-1:0] z_q               [STAGES+1];
  logic signed [                 XY_W-1:0] x_in_s0;
  logic signed [                 XY_W-1:0] y_in_s0;
  logic                                    partial_valid_q;
  logic        [  XY_LOW_W+GAIN_LOW_W-1:0] partial_ll_q;
  logic        [ XY_LOW_W+GAIN_HIGH_W-1:0] partial_lh_q;
  logic        [ XY_HIGH_W+GAIN_LOW_W-1:0] partial_hl_q;
  logic        [XY_HIGH_W+GAIN_HIGH_W-1:0] partial_hh_q;
  logic        [                  Z_W-1:0] partial_angle_q;
  logic                                    low_valid_q;
  // Only the carries of the low group reach the magnitude
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [          LOW_GROUP_W+1:0] low_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [                      1:0] low_carry_q;
  logic        [          GAIN_HIGH_W-1:0] lh_top_q;
  logic        [            XY_HIGH_W-1:0] hl_top_q;
  logic        [XY_HIGH_W+GAIN_HIGH_W-1:0] hh_low_q;
  logic        [                  Z_W-1:0] low_angle_q;
  logic                                    product_valid_q;
  logic        [         HIGH_GROUP_W-1:0] product_high_q;
  logic        [                  Z_W-1:0] angle_q;
  logic        [            ROUNDED_W-1:0] magnitude_rounded;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= STAGES; stage++) begin
        valid_q[stage] <= 1'b0;
      end
      partial_valid_q <= 1'b0;
      low_valid_q     <= 1'b0;
      product_valid_q <= 1'b0;
      out_valid       <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
      for (int stage = 1; stage <= STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
      partial_valid_q <= valid_q[STAGES];
      low_valid_q     <= partial_valid_q;
      product_valid_q <= low_valid_q;
      out_valid       <= product_valid_q;
    end
  end

  // Quarter-turn pre-rotation into the right half plane
  assign x_in_s0 = XY_W'(in_re) <<< GUARD_W;
  assign y_in_s0 = XY_W'(in_im) <<< GUARD_W;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (!in_re[IN_W-1]) begin
        x_q[0] <= x_in_s0;
        y_q[0] <= y_in_s0;
        z_q[0] <= '0;
      end else if (!in_im[IN_W-1]) begin
        x_q[0] <= y_in_s0;
        y_q[0] <= -x_in_s0;
        z_q[0] <= QUARTER_TURN;
      end else begin
        x_q[0] <= -y_in_s0;
        y_q[0] <= x_in_s0;
        z_q[0] <= -QUARTER_TURN;
      end
    end
  end

  // Micro-rotations. Both directions are added and the sign of y selects after the adds, so that
  // its fanout does not sit in front of the carry chains.
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [XY_W-1:0] x_sum;
    logic [XY_W-1:0] x_difference;
    logic [XY_W-1:0] y_sum;
    logic [XY_W-1:0] y_difference;

    assign x_sum        = add_select(x_q[stage], y_q[stage] >>> stage, 1'b0);
    assign x_difference = add_select(x_q[stage], y_q[stage] >>> stage, 1'b1);
    assign y_sum        = add_select(y_q[stage], x_q[stage] >>> stage, 1'b0);
    assign y_difference = add_select(y_q[stage], x_q[stage] >>> stage, 1'b1);

    always_ff @(posedge clk) begin
      if (valid_q[stage]) begin
        x_q[stage+1] <= y_q[stage][XY_W-1] ? x_difference : x_sum;
        y_q[stage+1] <= y_q[stage][XY_W-1] ? y_sum : y_difference;
        if (!y_q[stage][XY_W-1]) begin
          z_q[stage+1] <= z_q[stage] + atan_step(stage);
        end else begin
          z_q[stage+1] <= z_q[stage] - atan_step(stage);
        end
      end
    end
  end

  // Gain compensation: partial products, low group carries, high group with the rounding bit
  assign low_sum = (LOW_GROUP_W + 2)'(partial_ll_q)
      + (LOW_GROUP_W + 2)'({partial_lh_q[XY_LOW_W-1:0], GAIN_LOW_W'(0)})
      + (LOW_GROUP_W + 2)'({partial_hl_q[GAIN_LOW_W-1:0], XY_LOW_W'(0)});

  always_ff @(posedge clk) begin
    if (valid_q[STAGES]) begin
      partial_ll_q    <= x_q[STAGES][XY_LOW_W-1:0] * GAIN_LOW;
      partial_lh_q    <= x_q[STAGES][XY_LOW_W-1:0] * GAIN_HIGH;
      partial_hl_q    <= x_q[STAGES][XY_W-1:XY_LOW_W] * GAIN_LOW;
      partial_hh_q    <= x_q[STAGES][XY_W-1:XY_LOW_W] * GAIN_HIGH;
      partial_angle_q <= z_q[STAGES];
    end
    if (partial_valid_q) begin
      low_carry_q <= low_sum[LOW_GROUP_W+1:LOW_GROUP_W];
      lh_top_q    <= partial_lh_q[XY_LOW_W+GAIN_HIGH_W-1:XY_LOW_W];
      hl_top_q    <= partial_hl_q[XY_HIGH_W+GAIN_LOW_W-1:GAIN_LOW_W];
      hh_low_q    <= partial_hh_q;
      low_angle_q <= partial_angle_q;
    end
    if (low_valid_q) begin
      product_high_q <= HIGH_GROUP_W'(hh_low_q) + HIGH_GROUP_W'(lh_top_q) + HIGH_GROUP_W'(hl_top_q)
          + HIGH_GROUP_W'(low_carry_q) + MAGNITUDE_ROUND;
      angle_q <= low_angle_q;
    end
  end

  // Saturation
  assign magnitude_rounded = ROUNDED_W'(product_high_q >> HIGH_SHIFT);

  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      if (magnitude_rounded > MAGNITUDE_MAX) begin
        out_magnitude <= MAGNITUDE_MAX[IN_W-1:0];
      end else begin
        out_magnitude <= magnitude_rounded[IN_W-1:0];
      end
      out_angle <= PHASE_W'((angle_q + (Z_W'(1) << (ANGLE_GUARD_W - 1))) >> ANGLE_GUARD_W);
    end
  end

endmodule
