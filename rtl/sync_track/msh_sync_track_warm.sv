// Warm-start prediction. At a warm wake we turn the keeper's next boundary into the resampler's
// sample count, pick the first symbol whose warm check can still start in time (W+1), and send the
// acquisition its predicted window start. When the check answers we compare its corrected start
// with the prediction and hand back the window count of W+2.

module msh_sync_track_warm
  import msh_pkg::*;
#(
    // Half clocks by which the resampler's new sample grid trails the keeper's: reset release,
    // first ADC sample and resampler latency, less the window's boundary delay
    parameter int LAG_HALF_CLOCKS = 59,
    // Samples of slack kept before the check's latest start
    parameter int CHECK_MARGIN = 4
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               warm_start,
    input  msh_mode_e                          warm_mode,
    input  msh_guard_e                         warm_guard,
    input  msh_keeper_t                        warm_keeper,
    input  msh_bandwidth_e                     cfg_bandwidth,
    input  logic            [SAMPLE_CNT_W-1:0] cfg_ft_margin,
    // warm check request
    output logic                               warm_check_start,
    output msh_acq_result_t                    warm_predicted,
    // warm check answer
    input  logic                               warm_result_take,
    input  logic            [SAMPLE_CNT_W-1:0] warm_result_start,
    output logic                               warm_result_valid,
    output logic                               warm_result_ok,
    output logic            [   SYM_CNT_W-1:0] warm_count,
    output logic            [SAMPLE_CNT_W-1:0] warm_lead
);

  localparam int GATE = 8;
  localparam int LATEST_GUARD_START = GATE + CHECK_MARGIN;
  localparam int DRIFT_LIMIT = 8;

  // Whole samples from the wake clock back to resampler sample 0, rounded, per channel bandwidth
  function automatic logic [SAMPLE_CNT_W-1:0] lag_samples(input msh_bandwidth_e bandwidth);
    case (bandwidth)
      BW_8MHZ: return SAMPLE_CNT_W'(1 + (LAG_HALF_CLOCKS * 8) / 112);
      BW_7MHZ: return SAMPLE_CNT_W'(1 + (LAG_HALF_CLOCKS * 7) / 112);
      BW_6MHZ: return SAMPLE_CNT_W'(1 + (LAG_HALF_CLOCKS * 6) / 112);
      default: return SAMPLE_CNT_W'(1 + (LAG_HALF_CLOCKS * 5) / 112);
    endcase
  endfunction

  function automatic logic [SYM_CNT_W-1:0] count_step(input logic [SYM_CNT_W-1:0] count,
                                                      input logic [1:0] step);
    logic [SYM_CNT_W:0] sum;
    sum = (SYM_CNT_W + 1)'(count) + (SYM_CNT_W + 1)'(step);
    if (sum >= (SYM_CNT_W + 1)'(SYM_MOD)) begin
      sum = sum - (SYM_CNT_W + 1)'(SYM_MOD);
    end
    return sum[SYM_CNT_W-1:0];
  endfunction

  logic                           s1_q;
  logic                           s2_q;
  logic                           s3_q;
  logic        [SAMPLE_CNT_W-1:0] boundary_q;
  logic        [SAMPLE_CNT_W-1:0] guard_q;
  logic        [SAMPLE_CNT_W-1:0] length_q;
  logic        [SAMPLE_CNT_W-1:0] backoff;
  logic        [   SYM_CNT_W-1:0] keeper_count_q;
  logic        [SAMPLE_CNT_W-1:0] guard_start_q;
  logic                           late;
  logic        [SAMPLE_CNT_W-1:0] predicted_start_q;
  logic        [   SYM_CNT_W-1:0] check_count_q;
  logic        [SAMPLE_CNT_W-1:0] expected_q;
  logic signed [SAMPLE_CNT_W-1:0] drift;

  // The cold path places its first window Ng/8 before the cyclic-prefix peak, and fine timing then
  // puts the first path ft_margin into the window. We take the smaller of the two as the window's
  // lead over the acquisition's symbol start.
  assign backoff = SAMPLE_CNT_W'(1) << (fft_log2(warm_mode) - 8 + int'(warm_guard));

  // s1: keeper boundary in resampler samples, symbol geometry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= 1'b0;
      s2_q <= 1'b0;
      s3_q <= 1'b0;
      warm_check_start <= 1'b0;
    end else begin
      s1_q <= warm_start;
      s2_q <= s1_q;
      s3_q <= s2_q;
      warm_check_start <= s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (warm_start) begin
      boundary_q <= warm_keeper.samples_to_boundary - lag_samples(cfg_bandwidth);
      guard_q <= SAMPLE_CNT_W'(1) << (fft_log2(warm_mode) - 5 + int'(warm_guard));
      length_q <= (SAMPLE_CNT_W'(1) << fft_log2(
          warm_mode
      )) + (SAMPLE_CNT_W'(1) << (fft_log2(
          warm_mode
      ) - 5 + int'(warm_guard)));
      warm_lead <= (cfg_ft_margin < backoff) ? cfg_ft_margin : backoff;
      keeper_count_q <= warm_keeper.sym_count;
    end
  end

  // s2: guard start of the next symbol, shifted by the lead
  always_ff @(posedge clk) begin
    if (s1_q) begin
      guard_start_q <= boundary_q + SAMPLE_CNT_W'(1) + warm_lead;
    end
  end

  // s3: a check that could not start before the guard of W+1 takes the symbol after it
  assign late = $signed(guard_start_q) < $signed(SAMPLE_CNT_W'(LATEST_GUARD_START));

  always_ff @(posedge clk) begin
    if (s2_q) begin
      predicted_start_q <= guard_start_q + guard_q + (late ? length_q : '0);
      check_count_q <= count_step(keeper_count_q, late ? 2'd2 : 2'd1);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_q) begin
      expected_q <= predicted_start_q + length_q;
      warm_count <= count_step(check_count_q, 2'd1);
    end
  end

  assign warm_predicted = '{
          mode: warm_mode,
          guard: warm_guard,
          symbol_start: predicted_start_q,
          frac_cfo: '0,
          quality: '0
      };

  // Answer: the corrected start of W+2 must lie within the gate of the prediction
  assign drift = $signed(warm_result_start - expected_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_result_valid <= 1'b0;
      warm_result_ok <= 1'b0;
    end else begin
      warm_result_valid <= warm_result_take;
      if (warm_result_take) begin
        warm_result_ok <= (drift <= $signed(SAMPLE_CNT_W'(DRIFT_LIMIT))) &&
            (drift >= -$signed(SAMPLE_CNT_W'(DRIFT_LIMIT)));
      end
    end
  end

endmodule
