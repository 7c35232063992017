// Warm-start prediction and the warm check's gate. We turn the keeper's next boundary into the
// resampler's new sample count and pick the first symbol whose check can still start in time (W+1).
// The window of the symbol after it (W+2) is placed on the keeper's grid, which followed the window
// through sleep. The gate around the end of W+1 comes from fine timing's retained channel profile.

module msh_sync_track_warm
  import msh_pkg::*;
#(
    // Half clocks by which the resampler's new sample grid trails the keeper's: reset release,
    // first ADC sample and resampler latency, less the window's boundary delay
    parameter int LAG_HALF_CLOCKS = 61,
    // Samples of slack kept before the check's latest start
    parameter int CHECK_MARGIN = 4,
    // Samples of drift and prediction error the gate allows beyond the channel's spread
    parameter int DRIFT_REACH = 3,
    // Samples by which the gate ends before the window of W+2 starts, so the check's offset is in
    // force for that window
    parameter int LATE_MARGIN = 32
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               warm_start,
    input  msh_mode_e                          warm_mode,
    input  msh_guard_e                         warm_guard,
    input  msh_keeper_t                        warm_keeper,
    input  msh_ft_profile_t                    warm_profile,
    input  msh_bandwidth_e                     cfg_bandwidth,
    // check request and window of W+2, in the same clock
    output logic                               warm_check_start,
    output msh_acq_result_t                    warm_predicted,
    output logic signed     [ WARM_GATE_W-1:0] warm_gate_first,
    output logic signed     [ WARM_GATE_W-1:0] warm_gate_last,
    output logic            [SAMPLE_CNT_W-1:0] warm_window_start,
    output logic            [   SYM_CNT_W-1:0] warm_count
);

  localparam int LATEST_GUARD_START = 8 + CHECK_MARGIN;
  localparam int PATH_SUM_W = FT_PATH_W + 1;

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

  function automatic logic [SAMPLE_CNT_W-1:0] guard_samples(input msh_mode_e mode,
                                                            input msh_guard_e guard);
    return SAMPLE_CNT_W'(1) << (fft_log2(mode) - 5 + int'(guard));
  endfunction

  logic                               s1_q;
  logic                               s2_q;
  logic                               s3_q;
  logic            [SAMPLE_CNT_W-1:0] boundary_q;
  logic            [SAMPLE_CNT_W-1:0] guard_q;
  logic            [SAMPLE_CNT_W-1:0] length_q;
  logic            [   SYM_CNT_W-1:0] keeper_count_q;
  msh_ft_profile_t                    profile_q;
  logic            [SAMPLE_CNT_W-1:0] guard_start_q;
  logic                               late;
  logic            [SAMPLE_CNT_W-1:0] predicted_start_q;
  logic            [   SYM_CNT_W-1:0] check_count_q;
  logic            [  PATH_SUM_W-1:0] reach_early_q;
  logic            [  PATH_SUM_W-1:0] reach_late_q;
  logic            [ WARM_GATE_W-1:0] late_cap_q;
  logic signed     [ WARM_GATE_W-1:0] gate_first;
  logic signed     [ WARM_GATE_W-1:0] gate_last;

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
      guard_q <= guard_samples(warm_mode, warm_guard);
      length_q <= (SAMPLE_CNT_W'(1) << fft_log2(warm_mode)) + guard_samples(warm_mode, warm_guard);
      keeper_count_q <= warm_keeper.sym_count;
      profile_q <= warm_profile;
    end
  end

  // s2: guard start of the next symbol, and the gate's reach on either side of the profile. The
  // cyclic-prefix peak lies anywhere between the first and the last path, so the gate spans the
  // whole profile plus the allowed drift, but never earlier than a first path at the window start.
  always_ff @(posedge clk) begin
    if (s1_q) begin
      guard_start_q <= boundary_q + SAMPLE_CNT_W'(1);
      reach_early_q <= (profile_q.first > FT_PATH_W'(DRIFT_REACH))
          ? PATH_SUM_W'(profile_q.first - FT_PATH_W'(DRIFT_REACH)) : '0;
      reach_late_q <= PATH_SUM_W'(profile_q.first) + PATH_SUM_W'(profile_q.spread)
          + PATH_SUM_W'(DRIFT_REACH);
      late_cap_q <= WARM_GATE_W'(guard_q - SAMPLE_CNT_W'(LATE_MARGIN));
    end
  end

  // Gate in samples from the predicted end of W+1, with one sample for the peak's own noise. Without
  // a profile the gate holds every peak of a window free of intersymbol interference.
  logic [PATH_SUM_W:0] reach_last;

  assign reach_last = (PATH_SUM_W + 1)'(reach_late_q) + 1'b1;

  always_comb begin
    gate_last = $signed(late_cap_q);
    if (profile_q.valid) begin
      gate_first = $signed(WARM_GATE_W'(reach_early_q)) - $signed(WARM_GATE_W'(1));
      if (reach_last < (PATH_SUM_W + 1)'(late_cap_q)) begin
        gate_last = $signed(WARM_GATE_W'(reach_last));
      end
    end else begin
      gate_first = -$signed(WARM_GATE_W'(1));
    end
  end

  // s3: a check that could not start before the guard of W+1 takes the symbol after it
  assign late = $signed(guard_start_q) < $signed(SAMPLE_CNT_W'(LATEST_GUARD_START));

  always_ff @(posedge clk) begin
    if (s2_q) begin
      predicted_start_q <= guard_start_q + guard_q + (late ? length_q : '0);
      check_count_q <= count_step(keeper_count_q, late ? 2'd2 : 2'd1);
      warm_gate_first <= gate_first;
      warm_gate_last <= gate_last;
    end
  end

  // s4: window of W+2, one symbol after the checked one
  always_ff @(posedge clk) begin
    if (s3_q) begin
      warm_window_start <= predicted_start_q + length_q;
      warm_count <= count_step(check_count_q, 2'd1);
    end
  end

  // The prediction is held
  always_comb begin
    warm_predicted = '0;
    warm_predicted.mode = warm_mode;
    warm_predicted.guard = warm_guard;
    warm_predicted.symbol_start = predicted_start_q;
  end

endmodule
