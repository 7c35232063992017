// One branch of the input conditioning, from the ADC sample to the balanced sample.
// We subtract a slow per-rail DC estimate, whose time constant starts short after a reset and steps
// up to 2^16 samples, and correct the I/Q gain and phase imbalance with a blind adaptive 2x2. The
// AGC loop measures the same samples before DC removal, and the loop state can be read and loaded
// back for retention. A branch that is off takes no sample and holds, and its start loads the reset
// state into the loops and restarts the AGC from the manual word.

module msh_input_cond_branch
  import msh_pkg::*;
#(
    parameter int DATA_W = 16
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  enable,
    input  logic                                  start,
    input  logic                                  accept,
    input  logic signed      [         ADC_W-1:0] adc_i,
    input  logic signed      [         ADC_W-1:0] adc_q,
    // only the conditioning fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  cond_gain_restore,
    input  logic             [        GAIN_W-1:0] cond_gain_restore_value,
    input  logic                                  cond_loop_restore,
    input  msh_cond_retain_t                      cond_loop_restore_value,
    output msh_cond_retain_t                      cond_loop_state,
    output logic                                  balanced_valid_s5,
    output logic signed      [        DATA_W-1:0] balanced_i_s5,
    output logic signed      [        DATA_W-1:0] balanced_q_s5,
    output logic             [        GAIN_W-1:0] cond_tuner_gain,
    output logic                                  cond_tuner_gain_valid,
    output logic signed      [BRANCH_LEVEL_W-1:0] cond_reg_level
);

  localparam int DIFF_W = DATA_W + 2;
  localparam int DC_SHIFT = 16;
  localparam int DC_SHIFT_START = 10;
  localparam int DC_STAGES = DC_SHIFT - DC_SHIFT_START;
  localparam int DC_STAGE_W = COND_DC_STAGE_W;
  localparam int DC_STAGE_LOG2 = 12;
  localparam int DC_ACC_W = DATA_W + DC_SHIFT + 2;
  localparam int DC_LOW_W = DC_ACC_W / 2;
  localparam int DC_HIGH_W = DC_ACC_W - DC_LOW_W;
  localparam logic signed [DC_ACC_W-1:0] DC_ROUND = DC_ACC_W'(1) <<< (DC_SHIFT - 1);
  // The estimate stays within the input range, so the integrator's top bit only copies its sign
  // and the retained word drops it with the low bits
  localparam int DC_RETAIN_SHIFT = DC_ACC_W - 1 - COND_DC_W;
  localparam logic signed [DIFF_W-1:0] DATA_MAX = DIFF_W'((1 <<< (DATA_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] DATA_MIN = -DIFF_W'(1 <<< (DATA_W - 1));
  // identity gain of the I/Q correction in its retained Q.16 form
  localparam logic signed [COND_IQ_W-1:0] IQ_GAIN_ONE = COND_IQ_W'(1) <<< (COND_IQ_W - 3);

  logic                                 take;
  logic                                 hold;
  logic                                 gain_restore;
  logic                                 loop_restore;
  msh_cond_retain_t                     loop_restore_value;
  logic                                 valid_s0_q;
  logic                                 valid_s1_q;
  logic signed      [       DATA_W-1:0] x_i_s0_q;
  logic signed      [       DATA_W-1:0] x_q_s0_q;
  logic                                 dc_enable_s0_q;
  logic signed      [     DC_ACC_W-1:0] dc_i_acc_q;
  logic signed      [     DC_ACC_W-1:0] dc_q_acc_q;
  logic                                 dc_i_carry_q;
  logic signed      [     DC_ACC_W-1:0] dc_i_restore_acc;
  logic signed      [     DC_ACC_W-1:0] dc_q_restore_acc;
  logic signed      [     DC_ACC_W-1:0] dc_i_acc_whole;
  logic signed      [     DC_ACC_W-1:0] dc_q_acc_whole;
  logic                                 dc_q_carry_q;
  logic             [       DC_LOW_W:0] dc_i_low_sum_s0;
  logic             [       DC_LOW_W:0] dc_q_low_sum_s0;
  logic             [   DC_STAGE_W-1:0] dc_stage_q;
  logic             [DC_STAGE_LOG2-1:0] dc_stage_count_q;
  logic signed      [     DC_ACC_W-1:0] dc_i_step_s0;
  logic signed      [     DC_ACC_W-1:0] dc_q_step_s0;
  logic signed      [       DIFF_W-1:0] dc_i_s0;
  logic signed      [       DIFF_W-1:0] dc_q_s0;
  logic signed      [       DIFF_W-1:0] dc_i_s2_q;
  logic signed      [       DIFF_W-1:0] dc_q_s2_q;
  logic signed      [       DIFF_W-1:0] diff_i_s0;
  logic signed      [       DIFF_W-1:0] diff_q_s0;
  logic signed      [       DATA_W-1:0] y_i_s1_q;
  logic signed      [       DATA_W-1:0] y_q_s1_q;
  logic                                 dc_restore;
  logic             [   DC_STAGE_W-1:0] dc_restore_stage;

  // Samples and restores of a branch that is off are ignored
  assign take = accept && enable;
  assign hold = !enable;
  assign gain_restore = enable && cond_gain_restore;
  assign loop_restore = enable && (cond_loop_restore || start);

  always_comb begin
    loop_restore_value = cond_loop_restore_value;
    if (!cond_loop_restore) begin
      loop_restore_value = '0;
      loop_restore_value.iq_gain = IQ_GAIN_ONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0_q <= 1'b0;
      valid_s1_q <= 1'b0;
    end else begin
      valid_s0_q <= take;
      valid_s1_q <= valid_s0_q;
    end
  end

  // ADC samples as Q1.15, with the DC enable of their clock
  always_ff @(posedge clk) begin
    if (take) begin
      x_i_s0_q       <= {adc_i, (DATA_W - ADC_W)'(0)};
      x_q_s0_q       <= {adc_q, (DATA_W - ADC_W)'(0)};
      dc_enable_s0_q <= cfg.dc_enable;
    end
  end

  // DC removal, integrator in 2^-DC_SHIFT LSB; disabled, the estimate is cleared by samples
  assign dc_i_s0 = dc_enable_s0_q ? DIFF_W'((dc_i_acc_q + DC_ROUND) >>> DC_SHIFT) : '0;
  assign dc_q_s0 = dc_enable_s0_q ? DIFF_W'((dc_q_acc_q + DC_ROUND) >>> DC_SHIFT) : '0;

  // The rounded estimate is registered the clock after the integrator loads, which takes the
  // rounding out of the loop. Accepted samples are two clocks apart at least, so the next sample
  // always finds it current. The integrator's carry between its halves is still pending in that
  // clock and is added here, where it weighs 2 LSB. A disabled sample clears the integrator, and
  // an estimate of zero then stands for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_i_s2_q <= '0;
      dc_q_s2_q <= '0;
    end else if (dc_restore) begin
      dc_i_s2_q <= DIFF_W'((dc_i_restore_acc + DC_ROUND) >>> DC_SHIFT);
      dc_q_s2_q <= DIFF_W'((dc_q_restore_acc + DC_ROUND) >>> DC_SHIFT);
    end else if (valid_s1_q) begin
      dc_i_s2_q <= dc_i_s0 + DIFF_W'({dc_i_carry_q, 1'b0});
      dc_q_s2_q <= dc_q_s0 + DIFF_W'({dc_q_carry_q, 1'b0});
    end
  end

  assign diff_i_s0 = DIFF_W'(x_i_s0_q) - (dc_enable_s0_q ? dc_i_s2_q : '0);
  assign diff_q_s0 = DIFF_W'(x_q_s0_q) - (dc_enable_s0_q ? dc_q_s2_q : '0);

  // Stage s weighs a difference by 2^(s - DC_STAGES), a time constant of 2^(DC_SHIFT_START + s)
  assign dc_i_step_s0 = DC_ACC_W'(diff_i_s0) <<< (DC_STAGES - int'(dc_stage_q));
  assign dc_q_step_s0 = DC_ACC_W'(diff_q_s0) <<< (DC_STAGES - int'(dc_stage_q));

  // Restore, ignored while the removal is disabled; the registered estimate is loaded with it
  assign dc_restore = loop_restore && cfg.dc_enable;
  assign dc_i_restore_acc = DC_ACC_W'(loop_restore_value.dc_i) <<< DC_RETAIN_SHIFT;
  assign dc_q_restore_acc = DC_ACC_W'(loop_restore_value.dc_q) <<< DC_RETAIN_SHIFT;
  assign dc_restore_stage = int'(loop_restore_value.dc_stage) > DC_STAGES ?
      DC_STAGE_W'(DC_STAGES) : loop_restore_value.dc_stage;

  // Integrator in two halves, the carry into the upper half landing one clock behind. Accepted
  // samples are two clocks apart at least, so that carry has always landed when the next sample
  // updates the integrator.
  assign dc_i_low_sum_s0 = {1'b0, dc_i_acc_q[DC_LOW_W-1:0]} + {1'b0, dc_i_step_s0[DC_LOW_W-1:0]};
  assign dc_q_low_sum_s0 = {1'b0, dc_q_acc_q[DC_LOW_W-1:0]} + {1'b0, dc_q_step_s0[DC_LOW_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_i_acc_q   <= '0;
      dc_q_acc_q   <= '0;
      dc_i_carry_q <= 1'b0;
      dc_q_carry_q <= 1'b0;
    end else if (dc_restore) begin
      dc_i_acc_q   <= dc_i_restore_acc;
      dc_q_acc_q   <= dc_q_restore_acc;
      dc_i_carry_q <= 1'b0;
      dc_q_carry_q <= 1'b0;
    end else if (valid_s0_q) begin
      if (dc_enable_s0_q) begin
        dc_i_acc_q[DC_LOW_W-1:0] <= dc_i_low_sum_s0[DC_LOW_W-1:0];
        dc_q_acc_q[DC_LOW_W-1:0] <= dc_q_low_sum_s0[DC_LOW_W-1:0];
        dc_i_acc_q[DC_ACC_W-1:DC_LOW_W] <= dc_i_acc_q[DC_ACC_W-1:DC_LOW_W]
            + dc_i_step_s0[DC_ACC_W-1:DC_LOW_W];
        dc_q_acc_q[DC_ACC_W-1:DC_LOW_W] <= dc_q_acc_q[DC_ACC_W-1:DC_LOW_W]
            + dc_q_step_s0[DC_ACC_W-1:DC_LOW_W];
        dc_i_carry_q <= dc_i_low_sum_s0[DC_LOW_W];
        dc_q_carry_q <= dc_q_low_sum_s0[DC_LOW_W];
      end else begin
        dc_i_acc_q   <= '0;
        dc_q_acc_q   <= '0;
        dc_i_carry_q <= 1'b0;
        dc_q_carry_q <= 1'b0;
      end
    end else if (valid_s1_q) begin
      dc_i_acc_q[DC_ACC_W-1:DC_LOW_W] <= dc_i_acc_q[DC_ACC_W-1:DC_LOW_W] + DC_HIGH_W'(dc_i_carry_q);
      dc_q_acc_q[DC_ACC_W-1:DC_LOW_W] <= dc_q_acc_q[DC_ACC_W-1:DC_LOW_W] + DC_HIGH_W'(dc_q_carry_q);
      dc_i_carry_q <= 1'b0;
      dc_q_carry_q <= 1'b0;
    end
  end

  // Time constant steps up once per 2^DC_STAGE_LOG2 samples, so the tuner's DC goes within about
  // 1.5 ms of a reset and the final notch stays far below a carrier spacing. A restore resumes
  // the retained stage from its start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_stage_q       <= '0;
      dc_stage_count_q <= '0;
    end else if (dc_restore) begin
      dc_stage_q       <= dc_restore_stage;
      dc_stage_count_q <= '0;
    end else if (valid_s0_q) begin
      if (!dc_enable_s0_q) begin
        dc_stage_q       <= '0;
        dc_stage_count_q <= '0;
      end else if (int'(dc_stage_q) != DC_STAGES) begin
        dc_stage_count_q <= dc_stage_count_q + 1'b1;
        if (&dc_stage_count_q) dc_stage_q <= dc_stage_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0_q) begin
      if (diff_i_s0 > DATA_MAX) y_i_s1_q <= DATA_MAX[DATA_W-1:0];
      else if (diff_i_s0 < DATA_MIN) y_i_s1_q <= DATA_MIN[DATA_W-1:0];
      else y_i_s1_q <= diff_i_s0[DATA_W-1:0];

      if (diff_q_s0 > DATA_MAX) y_q_s1_q <= DATA_MAX[DATA_W-1:0];
      else if (diff_q_s0 < DATA_MIN) y_q_s1_q <= DATA_MIN[DATA_W-1:0];
      else y_q_s1_q <= diff_q_s0[DATA_W-1:0];
    end
  end

  // Gain and phase imbalance
  msh_iq_balance #(
      .DATA_W(DATA_W),
      .CORR_W(COND_IQ_W)
  ) u_iq_balance (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (cfg.iq_enable),
      .restore      (loop_restore),
      .restore_gain (loop_restore_value.iq_gain),
      .restore_phase(loop_restore_value.iq_phase),
      .in_valid     (valid_s1_q),
      .in_i         (y_i_s1_q),
      .in_q         (y_q_s1_q),
      .out_valid    (balanced_valid_s5),
      .out_i        (balanced_i_s5),
      .out_q        (balanced_q_s5),
      .corr_gain    (cond_loop_state.iq_gain),
      .corr_phase   (cond_loop_state.iq_phase)
  );

  // Loop state for retention, with a carry still pending between the integrator's halves
  assign dc_i_acc_whole = {
    dc_i_acc_q[DC_ACC_W-1:DC_LOW_W] + DC_HIGH_W'(dc_i_carry_q), dc_i_acc_q[DC_LOW_W-1:0]
  };
  assign dc_q_acc_whole = {
    dc_q_acc_q[DC_ACC_W-1:DC_LOW_W] + DC_HIGH_W'(dc_q_carry_q), dc_q_acc_q[DC_LOW_W-1:0]
  };
  assign cond_loop_state.dc_i = COND_DC_W'(dc_i_acc_whole >>> DC_RETAIN_SHIFT);
  assign cond_loop_state.dc_q = COND_DC_W'(dc_q_acc_whole >>> DC_RETAIN_SHIFT);
  assign cond_loop_state.dc_stage = dc_stage_q;

  // Tuner gain loop on the raw ADC samples
  msh_agc u_agc (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample_valid (take),
      .sample_i     (adc_i),
      .sample_q     (adc_q),
      .loop_enable  (cfg.agc_enable),
      .manual_gain  (cfg.agc_manual_gain),
      .target       (cfg.agc_target),
      .shift        (cfg.agc_shift),
      .restore      (gain_restore),
      .restore_value(cond_gain_restore_value),
      .hold         (hold),
      .start        (start),
      .gain         (cond_tuner_gain),
      .gain_valid   (cond_tuner_gain_valid),
      .level        (cond_reg_level)
  );

endmodule
