// Blind I/Q gain and phase imbalance correction.
// We take I as the reference and correct Q in two steps, Q1 = Q - eps*I and Qout = g*Q1. Two loop
// integrators drive E[I*Qout] and E[I^2 - Qout^2] to zero (a sign-free LMS step of 2^-STEP_SHIFT),
// so eps and g converge to the tuner's phase and gain error. With enable low the multipliers take
// eps = 0 and g = 1, so the path is transparent, and the integrators are cleared by the samples.
// A restore loads both integrators and coefficients from retained coefficients, and the loops go
// on from there.

module msh_iq_balance #(
    parameter int DATA_W = 16,
    parameter int CORR_W = 19
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     enable,
    input  logic                     restore,
    input  logic signed [CORR_W-1:0] restore_gain,
    input  logic signed [CORR_W-1:0] restore_phase,
    input  logic                     in_valid,
    input  logic signed [DATA_W-1:0] in_i,
    input  logic signed [DATA_W-1:0] in_q,
    output logic                     out_valid,
    output logic signed [DATA_W-1:0] out_i,
    output logic signed [DATA_W-1:0] out_q,
    output logic signed [CORR_W-1:0] corr_gain,
    output logic signed [CORR_W-1:0] corr_phase
);

  // Loop integrators in Q.30, multiplier operands and retained values in Q.16
  localparam int ACC_FRAC = 2 * (DATA_W - 1);
  localparam int ACC_W = ACC_FRAC + 3;
  localparam int COEF_FRAC = CORR_W - 3;
  localparam int COEF_W = CORR_W;
  // A step of 2^-8 settles 16 times faster but its jitter cost 0.55 dB of MER at 25 dB SNR
  localparam int STEP_SHIFT = 12;
  localparam logic signed [ACC_W-1:0] ACC_ONE = ACC_W'(1) <<< ACC_FRAC;
  localparam logic [COEF_FRAC:0] GAIN_ONE = (COEF_FRAC + 1)'(1) << COEF_FRAC;
  localparam logic signed [ACC_W-1:0] EPS_MAX = ACC_ONE >>> 1;
  localparam logic signed [ACC_W-1:0] EPS_MIN = -(ACC_ONE >>> 1);
  localparam logic signed [ACC_W-1:0] GAIN_MAX = (ACC_ONE <<< 1) - ACC_W'(1);
  localparam logic signed [ACC_W-1:0] GAIN_MIN = ACC_ONE >>> 1;
  localparam logic signed [COEF_W-1:0] EPS_MAX_COEF = COEF_W'(EPS_MAX >>> (ACC_FRAC - COEF_FRAC));
  localparam logic signed [COEF_W-1:0] EPS_MIN_COEF = COEF_W'(EPS_MIN >>> (ACC_FRAC - COEF_FRAC));
  localparam logic signed [COEF_W-1:0] GAIN_MAX_COEF = COEF_W'(GAIN_MAX >>> (ACC_FRAC - COEF_FRAC));
  localparam logic signed [COEF_W-1:0] GAIN_MIN_COEF = COEF_W'(GAIN_MIN >>> (ACC_FRAC - COEF_FRAC));

  localparam int EPS_PRODUCT_W = COEF_W + DATA_W;
  // |Q1| <= 3/2 full scale, because |eps| <= 1/2
  localparam int Q1_W = DATA_W + 1;
  localparam int GAIN_PRODUCT_W = COEF_W + Q1_W;
  localparam int Q2_W = GAIN_PRODUCT_W - COEF_FRAC;
  localparam int GAIN_LOW_W = (COEF_FRAC + 1) / 2;
  localparam int GAIN_HIGH_W = COEF_FRAC + 1 - GAIN_LOW_W;
  localparam int GAIN_PART_LOW_W = Q1_W + GAIN_LOW_W + 1;
  localparam int GAIN_PART_HIGH_W = Q1_W + GAIN_HIGH_W + 1;
  localparam int ERROR_W = 2 * (DATA_W + 1);
  localparam int TERM_W = DATA_W + 1;
  localparam int SPLIT = TERM_W / 2;
  localparam int PARTIAL_W = 2 * TERM_W - SPLIT + 1;
  localparam int ACC_LOW_W = ACC_W / 2;
  localparam int ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam logic signed [EPS_PRODUCT_W-1:0] EPS_ROUND = EPS_PRODUCT_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [GAIN_PRODUCT_W-1:0] GAIN_ROUND = GAIN_PRODUCT_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [Q2_W-1:0] DATA_MAX = Q2_W'((1 <<< (DATA_W - 1)) - 1);
  localparam logic signed [Q2_W-1:0] DATA_MIN = -Q2_W'(1 <<< (DATA_W - 1));

  logic                               valid_a_q;
  logic                               valid_b_q;
  logic                               valid_c_q;
  logic                               valid_d_q;
  logic                               valid_e_q;
  logic                               valid_f_q;
  logic signed [           ACC_W-1:0] eps_acc_q;
  logic signed [           ACC_W-1:0] gain_acc_q;
  logic signed [          COEF_W-1:0] eps_q;
  logic        [         COEF_FRAC:0] gain_q;
  logic signed [   EPS_PRODUCT_W-1:0] eps_product_a_q;
  logic signed [          DATA_W-1:0] i_a_q;
  logic signed [          DATA_W-1:0] q_a_q;
  logic signed [            Q1_W-1:0] q1_b_q;
  logic signed [          DATA_W-1:0] i_b_q;
  logic signed [ GAIN_PART_LOW_W-1:0] gain_low_c_q;
  logic signed [GAIN_PART_HIGH_W-1:0] gain_high_c_q;
  logic signed [  GAIN_PRODUCT_W-1:0] gain_product_c;
  logic signed [          DATA_W-1:0] i_c_q;
  logic signed [            Q2_W-1:0] q2_c;
  logic signed [          TERM_W-1:0] i_d_q;
  logic signed [          TERM_W-1:0] q_d_q;
  logic signed [          TERM_W-1:0] sum_d_q;
  logic signed [          TERM_W-1:0] difference_d_q;
  logic signed [       PARTIAL_W-1:0] phase_low_e_q;
  logic signed [       PARTIAL_W-1:0] phase_high_e_q;
  logic signed [       PARTIAL_W-1:0] gain_low_e_q;
  logic signed [       PARTIAL_W-1:0] gain_high_e_q;
  logic signed [         ERROR_W-1:0] phase_error_f_q;
  logic signed [         ERROR_W-1:0] gain_error_f_q;
  logic signed [           ACC_W-1:0] eps_next;
  logic signed [           ACC_W-1:0] gain_next;
  logic                               load;
  logic signed [          COEF_W-1:0] restore_eps;
  logic signed [          COEF_W-1:0] restore_gain_clamped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a_q <= 1'b0;
      valid_b_q <= 1'b0;
      valid_c_q <= 1'b0;
      out_valid <= 1'b0;
      valid_d_q <= 1'b0;
      valid_e_q <= 1'b0;
      valid_f_q <= 1'b0;
    end else begin
      valid_a_q <= in_valid;
      valid_b_q <= valid_a_q;
      valid_c_q <= valid_b_q;
      out_valid <= valid_c_q;
      valid_d_q <= out_valid;
      valid_e_q <= valid_d_q;
      valid_f_q <= valid_e_q;
    end
  end

  // Retained values, clamped as the integrators are
  assign restore_eps = restore_phase > EPS_MAX_COEF ? EPS_MAX_COEF
                     : restore_phase < EPS_MIN_COEF ? EPS_MIN_COEF : restore_phase;
  assign restore_gain_clamped = restore_gain > GAIN_MAX_COEF ? GAIN_MAX_COEF
                              : restore_gain < GAIN_MIN_COEF ? GAIN_MIN_COEF : restore_gain;
  assign load = restore && enable;

  // Coefficients one clock behind the integrators, or loaded with them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eps_q  <= '0;
      gain_q <= GAIN_ONE;
    end else if (load) begin
      eps_q  <= restore_eps;
      gain_q <= restore_gain_clamped[COEF_FRAC:0];
    end else if (enable) begin
      eps_q  <= COEF_W'(eps_acc_q >>> (ACC_FRAC - COEF_FRAC));
      gain_q <= (COEF_FRAC + 1)'(gain_acc_q >>> (ACC_FRAC - COEF_FRAC));
    end else begin
      eps_q  <= '0;
      gain_q <= GAIN_ONE;
    end
  end

  assign corr_phase = eps_q;
  assign corr_gain  = COEF_W'($signed({1'b0, gain_q}));

  // Phase term
  always_ff @(posedge clk) begin
    if (in_valid) begin
      eps_product_a_q <= eps_q * in_i;
      i_a_q           <= in_i;
      q_a_q           <= in_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a_q) begin
      q1_b_q <= Q1_W'(q_a_q) - Q1_W'((eps_product_a_q + EPS_ROUND) >>> COEF_FRAC);
      i_b_q  <= i_a_q;
    end
  end

  // Gain on Q as two partial products on the gain's bits, summed with the rounding in the next
  // clock, because one full product per clock missed 64 MHz. The gain lies in [1/2, 2), so it is
  // taken unsigned.
  always_ff @(posedge clk) begin
    if (valid_b_q) begin
      gain_low_c_q  <= $signed({1'b0, gain_q[GAIN_LOW_W-1:0]}) * q1_b_q;
      gain_high_c_q <= $signed({1'b0, gain_q[COEF_FRAC:GAIN_LOW_W]}) * q1_b_q;
      i_c_q         <= i_b_q;
    end
  end

  assign gain_product_c = (GAIN_PRODUCT_W'(gain_high_c_q) <<< GAIN_LOW_W)
      + GAIN_PRODUCT_W'(gain_low_c_q);
  assign q2_c = Q2_W'((gain_product_c + GAIN_ROUND) >>> COEF_FRAC);

  always_ff @(posedge clk) begin
    if (valid_c_q) begin
      out_i <= i_c_q;
      if (q2_c > DATA_MAX) out_q <= DATA_MAX[DATA_W-1:0];
      else if (q2_c < DATA_MIN) out_q <= DATA_MIN[DATA_W-1:0];
      else out_q <= q2_c[DATA_W-1:0];
    end
  end

  // Error terms, I^2 - Q^2 as (I + Q)(I - Q), each product from two partial products
  always_ff @(posedge clk) begin
    if (out_valid) begin
      i_d_q          <= TERM_W'(out_i);
      q_d_q          <= TERM_W'(out_q);
      sum_d_q        <= TERM_W'(out_i) + TERM_W'(out_q);
      difference_d_q <= TERM_W'(out_i) - TERM_W'(out_q);
    end
    if (valid_d_q) begin
      phase_low_e_q <= PARTIAL_W'(i_d_q) * PARTIAL_W'($signed({1'b0, q_d_q[SPLIT-1:0]}));
      phase_high_e_q <= PARTIAL_W'(i_d_q) * PARTIAL_W'(q_d_q >>> SPLIT);
      gain_low_e_q <= PARTIAL_W'(sum_d_q) * PARTIAL_W'($signed({1'b0, difference_d_q[SPLIT-1:0]}));
      gain_high_e_q <= PARTIAL_W'(sum_d_q) * PARTIAL_W'(difference_d_q >>> SPLIT);
    end
    if (valid_e_q) begin
      phase_error_f_q <= (ERROR_W'(phase_high_e_q) <<< SPLIT) + ERROR_W'(phase_low_e_q);
      gain_error_f_q  <= (ERROR_W'(gain_high_e_q) <<< SPLIT) + ERROR_W'(gain_low_e_q);
    end
  end

  // Carry-select add; the two upper sums use different forms so they stay apart
  function automatic logic [ACC_W-1:0] add_select(input logic [ACC_W-1:0] augend,
                                                  input logic [ACC_W-1:0] addend);
    logic [ACC_LOW_W:0] low;
    logic [ACC_HIGH_W-1:0] high_plain;
    logic [ACC_HIGH_W-1:0] high_carry;
    low = {1'b0, augend[ACC_LOW_W-1:0]} + {1'b0, addend[ACC_LOW_W-1:0]};
    high_plain = augend[ACC_W-1:ACC_LOW_W] + addend[ACC_W-1:ACC_LOW_W];
    high_carry = augend[ACC_W-1:ACC_LOW_W] - ~addend[ACC_W-1:ACC_LOW_W];
    return {low[ACC_LOW_W] ? high_carry : high_plain, low[ACC_LOW_W-1:0]};
  endfunction

  // Loop integrators, clamped to |eps| <= 1/2 and 1/2 <= g < 2
  assign eps_next  = add_select(eps_acc_q, ACC_W'(phase_error_f_q >>> STEP_SHIFT));
  assign gain_next = add_select(gain_acc_q, ACC_W'(gain_error_f_q >>> STEP_SHIFT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eps_acc_q  <= '0;
      gain_acc_q <= ACC_ONE;
    end else if (load) begin
      eps_acc_q  <= ACC_W'(restore_eps) <<< (ACC_FRAC - COEF_FRAC);
      gain_acc_q <= ACC_W'(restore_gain_clamped) <<< (ACC_FRAC - COEF_FRAC);
    end else if (valid_f_q) begin
      if (!enable) begin
        eps_acc_q  <= '0;
        gain_acc_q <= ACC_ONE;
      end else begin
        if (eps_next > EPS_MAX) eps_acc_q <= EPS_MAX;
        else if (eps_next < EPS_MIN) eps_acc_q <= EPS_MIN;
        else eps_acc_q <= eps_next;

        if (gain_next > GAIN_MAX) gain_acc_q <= GAIN_MAX;
        else if (gain_next < GAIN_MIN) gain_acc_q <= GAIN_MIN;
        else gain_acc_q <= gain_next;
      end
    end
  end

endmodule
