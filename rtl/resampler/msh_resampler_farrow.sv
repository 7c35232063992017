// Cubic interpolator in Farrow form with its rate accumulator.
// The accumulator holds the distance from the centre sample x0 of the current four-sample window to
// the next output time, in input samples. Each new window moves x0 on by one; when the distance is
// below one we emit an output at mu = distance and add the step, so at most one output leaves per
// input because the step is above one. The polynomial is evaluated by Horner's rule on the rail
// stream, so three multipliers serve both rails. The coefficients are not Lagrange's, because a
// cubic Lagrange interpolator loses up to 0.9 dB at the edge of an 8 MHz channel depending on mu, and
// the mu pattern spreads that error onto other carriers. The table is a least-squares fit to an
// ideal delay over the 8 MHz occupied band, exact at mu = 0, and serves every narrower channel.
// Each Horner product is taken as two partial products on the coefficient split at COEF_LOW_W,
// then summed with its rounding, then added to the next coefficient, one clock each. The weighted
// taps are split the same way, at WEIGHT_LOW_W: the two halves are taken from the window as it is
// registered and added in the next clock, because one constant product per clock missed 64 MHz.
// Each lane has its own window and datapath on the one decision and mu, so every lane is sampled at
// the same instants. A lane that is off keeps its window and sends zeros, and its clear empties the
// window. Each lane runs on its own clock, which stops while the lane is off, so the zeros come from
// a mask on the shared clock that is loaded with the lane's output.

module msh_resampler_farrow
  import msh_pkg::*;
#(
    parameter int IN_W  = SAMPLE_W + 2,
    parameter int LANES = 1
) (
    input  logic                                     clk,
    input  logic        [       LANES-1:0]           lane_clk,
    input  logic                                     rst_n,
    input  logic                                     in_valid,
    input  logic                                     in_rail,
    input  logic        [       LANES-1:0][IN_W-1:0] in_value,
    input  logic        [       LANES-1:0]           lane_enable,
    input  logic        [       LANES-1:0]           lane_clear,
    input  logic        [      RATE_W-1:0]           step,
    output logic                                     out_valid,
    output msh_sample_t [       LANES-1:0]           out_sample,
    output logic        [SAMPLE_CNT_W-1:0]           out_count
);

  localparam int IN_FRAC = IN_W - SAMPLE_W;
  localparam int GUARD = 3;
  localparam int COEF_FULL_W = IN_W + GUARD + 6;
  localparam int MU_W = 16;
  localparam int FARROW_COEF_W = 17;
  localparam int FARROW_COEF_FRAC = 14;
  localparam int TAP_PRODUCT_W = IN_W + FARROW_COEF_W;
  localparam int WEIGHT_LOW_W = 8;
  localparam int WEIGHT_HIGH_W = FARROW_COEF_W - WEIGHT_LOW_W;
  localparam int TAP_HALF_W = IN_W + WEIGHT_HIGH_W;
  localparam int TAP_SUM_W = TAP_PRODUCT_W + 2;
  localparam int HORNER_PRODUCT_W = COEF_FULL_W + MU_W + 1;
  localparam int OUT_SHIFT = MU_W + IN_FRAC + GUARD;
  localparam int OUT_FULL_W = HORNER_PRODUCT_W + 1;

  // c * mu = high 2^COEF_LOW_W + low, with the low part of c unsigned
  localparam int COEF_LOW_W = 12;
  localparam int PART_LOW_W = COEF_LOW_W + MU_W;
  localparam int PART_HIGH_W = COEF_FULL_W - COEF_LOW_W + MU_W + 1;
  localparam int PART_SUM_W = PART_HIGH_W + 1;
  localparam int FINAL_W = OUT_FULL_W - COEF_LOW_W;

  // Stage of each result, counted as the valid_q index that marks it
  localparam int STEP3_STAGE = 3;
  localparam int STEP2_STAGE = STEP3_STAGE + 3;
  localparam int STEP1_STAGE = STEP2_STAGE + 3;
  localparam int FINAL_STAGE = STEP1_STAGE + 1;
  localparam int STAGES = FINAL_STAGE + 1;

  // Weight of window sample x[i-1] in the coefficient of mu^(p+1), Q2.14, from
  // dv/unit/frontend/farrow_design.py
  localparam logic signed [FARROW_COEF_W-1:0] FARROW_COEF[4][3] = '{
      '{-17'sd7592, 17'sd11083, -17'sd3475},
      '{-17'sd5736, -17'sd20953, 17'sd10294},
      '{17'sd16655, 17'sd10194, -17'sd10482},
      '{-17'sd4003, 17'sd310, 17'sd3711}
  };
  typedef logic signed [FARROW_COEF_W-1:0] weight_t;

  function automatic logic signed [WEIGHT_HIGH_W:0] weight_low(input weight_t weight);
    return (WEIGHT_HIGH_W + 1)'(weight & weight_t'((1 << WEIGHT_LOW_W) - 1));
  endfunction

  function automatic logic signed [WEIGHT_HIGH_W:0] weight_high(input weight_t weight);
    return (WEIGHT_HIGH_W + 1)'(weight >>> WEIGHT_LOW_W);
  endfunction

  localparam logic signed [TAP_SUM_W-1:0] TAP_ROUND = TAP_SUM_W'(1) <<<
      (FARROW_COEF_FRAC - GUARD - 1);
  localparam logic signed [PART_SUM_W-1:0] MU_ROUND = PART_SUM_W'(1) <<< (MU_W - COEF_LOW_W - 1);
  localparam logic signed [FINAL_W-1:0] OUT_ROUND = FINAL_W'(1) <<< (OUT_SHIFT - COEF_LOW_W - 1);
  localparam logic signed [OUT_FULL_W-OUT_SHIFT-1:0] OUT_MAX = (OUT_FULL_W - OUT_SHIFT)'(
      (1 <<< (SAMPLE_W - 1)) - 1);
  localparam logic signed [OUT_FULL_W-OUT_SHIFT-1:0] OUT_MIN = -(OUT_FULL_W - OUT_SHIFT)'(
      1 <<< (SAMPLE_W - 1));
  localparam logic [RATE_W-1:0] ONE = RATE_W'(1) << RATE_FRAC_W;

  typedef logic signed [COEF_FULL_W-1:0] coef_t;

  typedef struct packed {
    logic [PART_LOW_W-1:0]         low;
    logic signed [PART_HIGH_W-1:0] high;
  } partial_t;

  function automatic partial_t partial_products(input coef_t coef, input logic [MU_W-1:0] mu);
    partial_t part;
    part.low  = coef[COEF_LOW_W-1:0] * mu;
    part.high = PART_HIGH_W'($signed(coef[COEF_FULL_W-1:COEF_LOW_W])) * $signed({1'b0, mu});
    return part;
  endfunction

  // (c * mu + 2^(MU_W-1)) >>> MU_W
  function automatic coef_t rounded_product(input partial_t part);
    logic signed [PART_SUM_W-1:0] sum;
    sum = PART_SUM_W'(part.high) + PART_SUM_W'($signed({1'b0, part.low[PART_LOW_W-1:COEF_LOW_W]})) +
        MU_ROUND;
    return coef_t'(sum >>> (MU_W - COEF_LOW_W));
  endfunction

  // Rate accumulator
  logic [      RATE_W-1:0] remain_q;
  logic [      RATE_W-1:0] remain_next;
  logic                    decide;
  logic                    emit_now;
  logic                    emit_q;
  logic [        MU_W-1:0] mu_now;
  logic [        MU_W-1:0] mu_hold_q;
  logic                    emit_rail;
  logic [        MU_W-1:0] mu_rail;

  // Pipeline
  logic [      STAGES-1:0] valid_q;
  logic [      STAGES-1:0] rail_q;
  logic [        MU_W-1:0] mu_q        [STEP1_STAGE];
  logic [SAMPLE_CNT_W-1:0] count_q;
  logic [       LANES-1:0] lane_live_q;

  // Decision on the real rail of each window
  assign decide = in_valid && !in_rail;
  assign emit_now = remain_q[RATE_W-1:RATE_FRAC_W] == '0;
  assign mu_now = remain_q[RATE_FRAC_W-1-:MU_W];
  assign remain_next = emit_now ? remain_q + step - ONE : remain_q - ONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remain_q <= '0;
      emit_q   <= 1'b0;
    end else if (decide) begin
      remain_q <= remain_next;
      emit_q   <= emit_now;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      mu_hold_q <= mu_now;
    end
  end

  assign emit_rail = in_rail ? emit_q : emit_now;
  assign mu_rail   = in_rail ? mu_hold_q : mu_now;

  // Valid and rail pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid && emit_rail};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && emit_rail) begin
      rail_q[0] <= in_rail;
      mu_q[0]   <= mu_rail;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) rail_q[stage] <= rail_q[stage-1];
    end
    for (int stage = 1; stage < STEP1_STAGE; stage++) begin
      if (valid_q[stage-1]) mu_q[stage] <= mu_q[stage-1];
    end
  end

  // Datapath per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Window history per rail, oldest first
    logic signed [                IN_W-1:0] lane_value;
    logic signed [                IN_W-1:0] history_q       [              2] [3];
    logic signed [                IN_W-1:0] x_m1;
    logic signed [                IN_W-1:0] x_0;
    logic signed [                IN_W-1:0] x_1;
    logic signed [                IN_W-1:0] x_2;

    logic signed [          TAP_HALF_W-1:0] tap_low_f0_q    [              4] [3];
    logic signed [          TAP_HALF_W-1:0] tap_high_f0_q   [              4] [3];
    logic signed [                IN_W-1:0] window          [              4];
    logic signed [                IN_W-1:0] c0_f0_q;
    logic signed [       TAP_PRODUCT_W-1:0] tap_product_f1_q[              4] [3];
    logic signed [           TAP_SUM_W-1:0] tap_sum_f1      [              3];
    logic signed [                IN_W-1:0] c0_f1_q;
    coef_t                                  c3_f2_q;
    coef_t                                  c2_q            [2:STEP3_STAGE+1];
    coef_t                                  c1_q            [2:STEP2_STAGE+1];
    coef_t                                  c0_q            [  2:STEP1_STAGE];
    partial_t                               m3_part_q;
    coef_t                                  m3_rounded_q;
    coef_t                                  a2_q;
    partial_t                               m2_part_q;
    coef_t                                  m2_rounded_q;
    coef_t                                  a1_q;
    partial_t                               m1_part_q;
    logic signed [             FINAL_W-1:0] y_sum_q;
    logic signed [OUT_FULL_W-OUT_SHIFT-1:0] y_final;
    logic signed [            SAMPLE_W-1:0] y_saturated;
    logic signed [            SAMPLE_W-1:0] re_hold_q;
    msh_sample_t                            sample_q;

    // Window, emptied by a clear as by the reset
    assign lane_value = $signed(in_value[lane]);

    always_ff @(posedge lane_clk[lane] or negedge rst_n) begin
      if (!rst_n) begin
        for (int rail = 0; rail < 2; rail++) begin
          for (int age = 0; age < 3; age++) history_q[rail][age] <= '0;
        end
      end else if (lane_clear[lane]) begin
        for (int rail = 0; rail < 2; rail++) begin
          for (int age = 0; age < 3; age++) history_q[rail][age] <= '0;
        end
      end else if (in_valid && lane_enable[lane]) begin
        history_q[in_rail][0] <= history_q[in_rail][1];
        history_q[in_rail][1] <= history_q[in_rail][2];
        history_q[in_rail][2] <= lane_value;
      end
    end

    assign x_m1 = history_q[in_rail][0];
    assign x_0 = history_q[in_rail][1];
    assign x_1 = history_q[in_rail][2];
    assign x_2 = lane_value;

    // f0: window and the two halves of each weighted tap
    assign window[0] = x_m1;
    assign window[1] = x_0;
    assign window[2] = x_1;
    assign window[3] = x_2;

    always_ff @(posedge lane_clk[lane]) begin
      if (in_valid && emit_rail) begin
        for (int tap = 0; tap < 4; tap++) begin
          for (int power = 0; power < 3; power++) begin
            tap_low_f0_q[tap][power] <= TAP_HALF_W'(window[tap]) * TAP_HALF_W'(weight_low(
                FARROW_COEF[tap][power]
            ));
            tap_high_f0_q[tap][power] <= TAP_HALF_W'(window[tap]) * TAP_HALF_W'(weight_high(
                FARROW_COEF[tap][power]
            ));
          end
        end
        c0_f0_q <= x_0;
      end
    end

    // f1: weighted taps
    always_ff @(posedge lane_clk[lane]) begin
      if (valid_q[0]) begin
        for (int tap = 0; tap < 4; tap++) begin
          for (int power = 0; power < 3; power++) begin
            tap_product_f1_q[tap][power] <= (TAP_PRODUCT_W'(tap_high_f0_q[tap][power])
                <<< WEIGHT_LOW_W) + TAP_PRODUCT_W'(tap_low_f0_q[tap][power]);
          end
        end
        c0_f1_q <= c0_f0_q;
      end
    end

    always_comb begin
      for (int power = 0; power < 3; power++) begin
        tap_sum_f1[power] = TAP_ROUND;
        for (int tap = 0; tap < 4; tap++) begin
          tap_sum_f1[power] += TAP_SUM_W'(tap_product_f1_q[tap][power]);
        end
      end
    end

    // f2: coefficients with GUARD extra fraction bits, then delayed to their Horner step
    always_ff @(posedge lane_clk[lane]) begin
      if (valid_q[1]) begin
        c3_f2_q <= coef_t'(tap_sum_f1[2] >>> (FARROW_COEF_FRAC - GUARD));
        c2_q[2] <= coef_t'(tap_sum_f1[1] >>> (FARROW_COEF_FRAC - GUARD));
        c1_q[2] <= coef_t'(tap_sum_f1[0] >>> (FARROW_COEF_FRAC - GUARD));
        c0_q[2] <= coef_t'(c0_f1_q) <<< GUARD;
      end
      for (int stage = 3; stage <= STEP3_STAGE + 1; stage++) begin
        if (valid_q[stage-1]) c2_q[stage] <= c2_q[stage-1];
      end
      for (int stage = 3; stage <= STEP2_STAGE + 1; stage++) begin
        if (valid_q[stage-1]) c1_q[stage] <= c1_q[stage-1];
      end
      for (int stage = 3; stage <= STEP1_STAGE; stage++) begin
        if (valid_q[stage-1]) c0_q[stage] <= c0_q[stage-1];
      end
    end

    // Horner steps: partial products, rounded product, add
    always_ff @(posedge lane_clk[lane]) begin
      if (valid_q[STEP3_STAGE-1]) m3_part_q <= partial_products(c3_f2_q, mu_q[STEP3_STAGE-1]);
      if (valid_q[STEP3_STAGE]) m3_rounded_q <= rounded_product(m3_part_q);
      if (valid_q[STEP3_STAGE+1]) a2_q <= c2_q[STEP3_STAGE+1] + m3_rounded_q;
      if (valid_q[STEP2_STAGE-1]) m2_part_q <= partial_products(a2_q, mu_q[STEP2_STAGE-1]);
      if (valid_q[STEP2_STAGE]) m2_rounded_q <= rounded_product(m2_part_q);
      if (valid_q[STEP2_STAGE+1]) a1_q <= c1_q[STEP2_STAGE+1] + m2_rounded_q;
      if (valid_q[STEP1_STAGE-1]) m1_part_q <= partial_products(a1_q, mu_q[STEP1_STAGE-1]);
    end

    // Last add with the rounding constant, at 2^-COEF_LOW_W of the full scale
    always_ff @(posedge lane_clk[lane]) begin
      if (valid_q[STEP1_STAGE]) begin
        y_sum_q <= (FINAL_W'(c0_q[STEP1_STAGE]) <<< (MU_W - COEF_LOW_W)) + FINAL_W'(m1_part_q.high)
            + FINAL_W'($signed({1'b0, m1_part_q.low[PART_LOW_W-1:COEF_LOW_W]})) + OUT_ROUND;
      end
    end

    // Round to SAMPLE_W and saturate
    assign y_final = (OUT_FULL_W - OUT_SHIFT)'(y_sum_q >>> (OUT_SHIFT - COEF_LOW_W));

    always_comb begin
      if (y_final > OUT_MAX) y_saturated = OUT_MAX[SAMPLE_W-1:0];
      else if (y_final < OUT_MIN) y_saturated = OUT_MIN[SAMPLE_W-1:0];
      else y_saturated = y_final[SAMPLE_W-1:0];
    end

    // Pair the rails into one sample
    always_ff @(posedge lane_clk[lane]) begin
      if (valid_q[FINAL_STAGE] && !rail_q[FINAL_STAGE]) begin
        re_hold_q <= y_saturated;
      end
    end

    always_ff @(posedge lane_clk[lane]) begin
      if (valid_q[FINAL_STAGE] && rail_q[FINAL_STAGE]) begin
        sample_q.re <= re_hold_q;
        sample_q.im <= y_saturated;
      end
    end

    assign out_sample[lane] = lane_live_q[lane] ? sample_q : '0;
  end

  // Lane masks, loaded with the outputs
  always_ff @(posedge clk) begin
    if (valid_q[FINAL_STAGE] && rail_q[FINAL_STAGE]) begin
      lane_live_q <= lane_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[FINAL_STAGE] && rail_q[FINAL_STAGE]) begin
      out_count <= count_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      count_q   <= '0;
    end else begin
      out_valid <= valid_q[FINAL_STAGE] && rail_q[FINAL_STAGE];
      if (valid_q[FINAL_STAGE] && rail_q[FINAL_STAGE]) count_q <= count_q + 1'b1;
    end
  end

endmodule
