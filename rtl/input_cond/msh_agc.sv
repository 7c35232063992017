// Digital AGC loop that drives the tuner gain word from the power of the raw ADC samples.
// After each gain change we skip a few samples for the tuner to settle, sum |x|^2 over one block
// and compare its logarithm with that of the target, so the step is a fixed multiple of the dB
// error shifted down by agc_shift. Clipped samples in the block force a large step down.
// A branch that is off holds every register, and its start restarts the loop from the manual word.

module msh_agc
  import msh_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             sample_valid,
    input  logic signed [         ADC_W-1:0] sample_i,
    input  logic signed [         ADC_W-1:0] sample_q,
    input  logic                             loop_enable,
    input  logic        [        GAIN_W-1:0] manual_gain,
    input  logic        [              15:0] target,
    input  logic        [               3:0] shift,
    input  logic                             restore,
    input  logic        [        GAIN_W-1:0] restore_value,
    input  logic                             hold,
    input  logic                             start,
    output logic        [        GAIN_W-1:0] gain,
    output logic                             gain_valid,
    output logic signed [BRANCH_LEVEL_W-1:0] level
);

  localparam int BLOCK_LOG2 = 8;
  localparam int BLOCK = 1 << BLOCK_LOG2;
  localparam int HOLDOFF = 32;
  localparam int COUNT_W = BLOCK_LOG2;
  localparam int SATURATION_LIMIT = 4;
  localparam int SATURATION_STEP = 96;
  localparam int TARGET_W = 16;
  localparam int SQUARE_W = 2 * ADC_W - 1;
  localparam int POWER_W = SQUARE_W + 1;
  localparam int ACC_W = POWER_W + BLOCK_LOG2;
  localparam int LOG_W = 14;
  localparam int LOG_FRACTION_W = 8;
  localparam int ERROR_W = LOG_W + 2;
  // acc / (BLOCK * 2^(2 ADC_W - 2)) against target / 2^16, in log2 with 8 fraction bits
  localparam int LOG_OFFSET = (BLOCK_LOG2 + 2 * ADC_W - 2 - TARGET_W) << LOG_FRACTION_W;
  // 16 words per dB: 10 log10(2) * 16 / 2^8 = 12,330 / 2^16 words per log LSB
  localparam int WORDS_PER_LOG = 12330;
  localparam int WORDS_SHIFT = 16;
  localparam int PRODUCT_W = ERROR_W + 14;
  localparam int STEP_W = PRODUCT_W - WORDS_SHIFT;
  localparam int SUM_W = STEP_W + 2;
  localparam logic signed [ADC_W-1:0] ADC_MAX = ADC_W'((1 << (ADC_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] GAIN_MAX = SUM_W'((1 << GAIN_W) - 1);

  typedef enum logic [1:0] {
    AGC_HOLDOFF,
    AGC_MEASURE,
    AGC_WAIT
  } msh_agc_state_e;

  msh_agc_state_e                 state_q;
  logic           [  COUNT_W-1:0] count_q;
  logic                           restart;
  logic                           measure;
  logic                           clipped;
  logic                           measure_a1_q;
  logic                           measure_a2_q;
  logic                           first_a1_q;
  logic                           first_a2_q;
  logic                           last_a1_q;
  logic                           last_a2_q;
  logic                           last_a3_q;
  logic                           clipped_a1_q;
  logic                           clipped_a2_q;
  logic signed    [    ADC_W-1:0] i_a1_q;
  logic signed    [    ADC_W-1:0] q_a1_q;
  logic           [ SQUARE_W-1:0] square_i_a2_q;
  logic           [ SQUARE_W-1:0] square_q_a2_q;
  logic           [  POWER_W-1:0] power_a2;
  logic           [    ACC_W-1:0] acc_q;
  logic           [    COUNT_W:0] clipped_count_q;
  logic                           update;
  logic                           power_log_valid;
  logic                           log_valid;
  logic                           target_log_valid;
  logic           [    LOG_W-1:0] power_log;
  logic           [    LOG_W-1:0] target_log;
  logic                           error_valid_q;
  logic signed    [  ERROR_W-1:0] error_q;
  logic                           saturated_e_q;
  logic           [  ERROR_W-1:0] magnitude;
  logic                           step_valid_q;
  logic           [PRODUCT_W-1:0] product_q;
  logic                           negative_q;
  logic                           saturated_q;
  logic           [   STEP_W-1:0] step_full;
  logic           [   STEP_W-1:0] step_shifted;
  logic           [   STEP_W-1:0] step_down;
  logic signed    [    SUM_W-1:0] gain_sum;
  logic           [   GAIN_W-1:0] gain_next;
  logic           [   GAIN_W-1:0] reload_value;

  // Block sequencing over accepted samples
  assign restart = restore || !loop_enable;
  assign measure = sample_valid && !restart && !start && state_q == AGC_MEASURE;
  assign update  = step_valid_q && !restart && !start && !hold && state_q == AGC_WAIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AGC_HOLDOFF;
      count_q <= '0;
    end else if (restart || update) begin
      state_q <= AGC_HOLDOFF;
      count_q <= '0;
    end else if (start) begin
      // as after a reset, the sample of the first clock counts
      state_q <= AGC_HOLDOFF;
      count_q <= COUNT_W'(sample_valid);
    end else if (sample_valid && state_q != AGC_WAIT) begin
      if (state_q == AGC_HOLDOFF && count_q == COUNT_W'(HOLDOFF - 1)) begin
        state_q <= AGC_MEASURE;
        count_q <= '0;
      end else if (state_q == AGC_MEASURE && count_q == COUNT_W'(BLOCK - 1)) begin
        state_q <= AGC_WAIT;
        count_q <= '0;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Power and clipping per sample
  assign clipped = sample_i >= ADC_MAX || sample_i <= -ADC_MAX || sample_q >= ADC_MAX ||
      sample_q <= -ADC_MAX;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measure_a1_q <= 1'b0;
      measure_a2_q <= 1'b0;
      last_a1_q    <= 1'b0;
      last_a2_q    <= 1'b0;
      last_a3_q    <= 1'b0;
    end else begin
      measure_a1_q <= measure;
      measure_a2_q <= measure_a1_q;
      last_a1_q    <= measure && count_q == COUNT_W'(BLOCK - 1);
      last_a2_q    <= last_a1_q;
      last_a3_q    <= last_a2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (measure) begin
      i_a1_q       <= sample_i;
      q_a1_q       <= sample_q;
      first_a1_q   <= count_q == '0;
      clipped_a1_q <= clipped;
    end
  end

  always_ff @(posedge clk) begin
    if (measure_a1_q) begin
      square_i_a2_q <= SQUARE_W'(i_a1_q * i_a1_q);
      square_q_a2_q <= SQUARE_W'(q_a1_q * q_a1_q);
      first_a2_q    <= first_a1_q;
      clipped_a2_q  <= clipped_a1_q;
    end
  end

  assign power_a2 = POWER_W'(square_i_a2_q) + POWER_W'(square_q_a2_q);

  always_ff @(posedge clk) begin
    if (measure_a2_q) begin
      if (first_a2_q) begin
        acc_q           <= ACC_W'(power_a2);
        clipped_count_q <= (COUNT_W + 1)'(clipped_a2_q);
      end else begin
        acc_q           <= acc_q + ACC_W'(power_a2);
        clipped_count_q <= clipped_count_q + (COUNT_W + 1)'(clipped_a2_q);
      end
    end
  end

  // Logarithms of the block power and the target
  msh_agc_log2 #(
      .IN_W (ACC_W),
      .OUT_W(LOG_W)
  ) u_power_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (last_a3_q),
      .in_value (acc_q),
      .out_valid(power_log_valid),
      .out_log  (power_log)
  );

  msh_agc_log2 #(
      .IN_W (TARGET_W),
      .OUT_W(LOG_W)
  ) u_target_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (last_a3_q),
      .in_value (target),
      .out_valid(target_log_valid),
      .out_log  (target_log)
  );

  // Error in log2 units, then in gain words
  assign log_valid = power_log_valid && target_log_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
      step_valid_q  <= 1'b0;
    end else begin
      error_valid_q <= log_valid;
      step_valid_q  <= error_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (log_valid) begin
      error_q <= ERROR_W'(target_log) + ERROR_W'(LOG_OFFSET) - ERROR_W'(power_log);
      saturated_e_q <= clipped_count_q >= (COUNT_W + 1)'(SATURATION_LIMIT);
    end
  end

  assign magnitude = error_q < 0 ? -error_q : error_q;

  always_ff @(posedge clk) begin
    if (error_valid_q) begin
      negative_q  <= error_q < 0;
      saturated_q <= saturated_e_q;
      product_q   <= PRODUCT_W'(magnitude) * PRODUCT_W'(WORDS_PER_LOG);
    end
  end

  // Step, truncated towards zero, and the clamped word
  assign step_full = STEP_W'(product_q >> WORDS_SHIFT);
  assign step_shifted = step_full >> shift;

  always_comb begin
    step_down = STEP_W'(SATURATION_STEP);
    if (negative_q && step_full > step_down) step_down = step_full;
    if (saturated_q) gain_sum = SUM_W'(gain) - SUM_W'(step_down);
    else if (negative_q) gain_sum = SUM_W'(gain) - SUM_W'(step_shifted);
    else gain_sum = SUM_W'(gain) + SUM_W'(step_shifted);

    if (gain_sum < 0) gain_next = '0;
    else if (gain_sum > GAIN_MAX) gain_next = GAIN_MAX[GAIN_W-1:0];
    else gain_next = gain_sum[GAIN_W-1:0];
  end

  // Gain word; the first clock after reset loads the manual or restored word. A start goes back
  // to the manual word unless a restore comes with it.
  assign reload_value = restore ? restore_value : manual_gain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain       <= '0;
      gain_valid <= 1'b0;
    end else if (!hold) begin
      if (!gain_valid) begin
        gain       <= restore && loop_enable ? restore_value : manual_gain;
        gain_valid <= 1'b1;
      end else if (!loop_enable) begin
        if (gain != manual_gain) gain <= manual_gain;
      end else if (restore || start) begin
        gain <= reload_value;
      end else if (update) begin
        gain <= gain_next;
      end
    end
  end

  // Level of the last block, taken where the word would change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else if (start) begin
      level <= '0;
    end else if (update) begin
      level <= BRANCH_LEVEL_W'(power_log) - BRANCH_LEVEL_W'(LOG_OFFSET);
    end
  end

endmodule
