// CORDIC vectoring: magnitude and angle of a complex value, one result per clock.
// We first rotate the input by a quarter turn into the right half plane, then run ITERATIONS
// micro-rotations that drive the imaginary part to zero, two per pipeline stage, while the angle
// accumulates in turns. The real part is finally multiplied by the inverse CORDIC gain.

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

  localparam int STAGES = (ITERATIONS + 1) / 2;
  localparam int GUARD_W = $clog2(ITERATIONS) + 4;
  localparam int XY_W = IN_W + 2 + GUARD_W;
  localparam int ANGLE_GUARD_W = 6;
  localparam int Z_W = PHASE_W + ANGLE_GUARD_W;
  localparam int GAIN_W = IN_W + 4;
  localparam int PRODUCT_W = XY_W + GAIN_W;
  localparam int MAGNITUDE_SHIFT = GAIN_W + GUARD_W;
  localparam logic [GAIN_W-1:0] GAIN_INVERSE = GAIN_W'((64'(cordic_gain_inverse(
      ITERATIONS
  )) + (64'd1 << (GAIN_FRAC_W - GAIN_W - 1))) >> (GAIN_FRAC_W - GAIN_W));
  localparam logic [Z_W-1:0] QUARTER_TURN = Z_W'(1) << (Z_W - 2);
  localparam logic [PRODUCT_W-1:0] MAGNITUDE_ROUND = PRODUCT_W'(1) << (MAGNITUDE_SHIFT - 1);
  localparam int ROUNDED_W = PRODUCT_W - MAGNITUDE_SHIFT;
  localparam logic [ROUNDED_W-1:0] MAGNITUDE_MAX = ROUNDED_W'({IN_W{1'b1}});

  if (ITERATIONS < 2 || ITERATIONS > ATAN_ENTRIES) begin : g_bad_iterations
    $error("msh_cordic_vec: ITERATIONS must lie in 2 .. 32");
  end
  if (Z_W >= ATAN_FRAC_W || GAIN_W >= GAIN_FRAC_W) begin : g_bad_width
    $error("msh_cordic_vec: PHASE_W must not exceed 25 and IN_W must not exceed 27");
  end

  // Arctangent of 2^-i in turns at Z_W fractional bits, rounded
  function automatic logic [Z_W-1:0] atan_step(input int iteration);
    logic [ATAN_FRAC_W:0] rounded;
    rounded = {1'b0, atan_turns(iteration)} + ((ATAN_FRAC_W + 1)'(1) << (ATAN_FRAC_W - Z_W - 1));
    return Z_W'(rounded >> (ATAN_FRAC_W - Z_W));
  endfunction

  logic                        valid_q           [STAGES+1];
  logic signed [     XY_W-1:0] x_q               [STAGES+1];
  logic signed [     XY_W-1:0] y_q               [STAGES+1];
  logic        [      Z_W-1:0] z_q               [STAGES+1];
  logic signed [     XY_W-1:0] x_in_s0;
  logic signed [     XY_W-1:0] y_in_s0;
  logic                        product_valid_q;
  logic        [PRODUCT_W-1:0] product_q;
  logic        [      Z_W-1:0] angle_q;
  logic        [ROUNDED_W-1:0] magnitude_rounded;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= STAGES; stage++) begin
        valid_q[stage] <= 1'b0;
      end
      product_valid_q <= 1'b0;
      out_valid       <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
      for (int stage = 1; stage <= STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
      product_valid_q <= valid_q[STAGES];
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

  // Micro-rotations, two per stage
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int FIRST = 2 * stage;
    localparam int SECOND = 2 * stage + 1;

    logic signed [XY_W-1:0] x_mid;
    logic signed [XY_W-1:0] y_mid;
    logic        [ Z_W-1:0] z_mid;
    logic signed [XY_W-1:0] x_next;
    logic signed [XY_W-1:0] y_next;
    logic        [ Z_W-1:0] z_next;

    always_comb begin
      if (!y_q[stage][XY_W-1]) begin
        x_mid = x_q[stage] + (y_q[stage] >>> FIRST);
        y_mid = y_q[stage] - (x_q[stage] >>> FIRST);
        z_mid = z_q[stage] + atan_step(FIRST);
      end else begin
        x_mid = x_q[stage] - (y_q[stage] >>> FIRST);
        y_mid = y_q[stage] + (x_q[stage] >>> FIRST);
        z_mid = z_q[stage] - atan_step(FIRST);
      end

      if (SECOND >= ITERATIONS) begin
        x_next = x_mid;
        y_next = y_mid;
        z_next = z_mid;
      end else if (!y_mid[XY_W-1]) begin
        x_next = x_mid + (y_mid >>> SECOND);
        y_next = y_mid - (x_mid >>> SECOND);
        z_next = z_mid + atan_step(SECOND);
      end else begin
        x_next = x_mid - (y_mid >>> SECOND);
        y_next = y_mid + (x_mid >>> SECOND);
        z_next = z_mid - atan_step(SECOND);
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[stage]) begin
        x_q[stage+1] <= x_next;
        y_q[stage+1] <= y_next;
        z_q[stage+1] <= z_next;
      end
    end
  end

  // Gain compensation
  always_ff @(posedge clk) begin
    if (valid_q[STAGES]) begin
      product_q <= PRODUCT_W'(unsigned'(x_q[STAGES])) * PRODUCT_W'(GAIN_INVERSE);
      angle_q   <= z_q[STAGES];
    end
  end

  // Rounding
  assign magnitude_rounded = ROUNDED_W'((product_q + MAGNITUDE_ROUND) >> MAGNITUDE_SHIFT);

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
