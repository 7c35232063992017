// Warm-start prediction and the window's lead. During a sleep entry we ask the acquisition for a
// reference check on one of the last symbols and measure how far its symbol start lies after the
// window's start (the lead), which is retained. At a warm wake we turn the keeper's next boundary
// into the resampler's sample count, add the retained lead, pick the first symbol whose check can
// still start in time (W+1), and compare the check's corrected start with the prediction.

module msh_sync_track_warm
  import msh_pkg::*;
#(
    // Half clocks by which the resampler's new sample grid trails the keeper's: reset release,
    // first ADC sample and resampler latency, less the window's boundary delay
    parameter int LAG_HALF_CLOCKS = 61,
    // Samples of slack kept before the check's latest start
    parameter int CHECK_MARGIN = 4
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               warm_start,
    input  msh_mode_e                          warm_mode,
    input  msh_guard_e                         warm_guard,
    input  msh_keeper_t                        warm_keeper,
    input  logic signed     [  WIN_LEAD_W-1:0] warm_retain_lead,
    input  msh_bandwidth_e                     cfg_bandwidth,
    input  logic            [SAMPLE_CNT_W-1:0] cfg_ft_margin,
    // reference check during a sleep entry
    input  logic                               entry_start,
    input  logic                               entry_stop,
    input  msh_mode_e                          live_mode,
    input  msh_guard_e                         live_guard,
    input  logic                               win_all_boundary,
    input  logic            [SAMPLE_CNT_W-1:0] rsmp_out_count,
    input  logic                               acq_track_done,
    input  logic                               acq_track_fail,
    input  logic                               acq_start,
    output logic                               reference_active,
    output logic                               reference_abort,
    output logic signed     [  WIN_LEAD_W-1:0] live_lead,
    // check request, at a wake or for the reference
    output logic                               warm_check_start,
    output logic                               warm_check_reference,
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
  // The acquisition's reference gate, plus or minus samples around the predicted symbol end
  localparam int REFERENCE_GATE = 16;
  localparam logic signed [SAMPLE_CNT_W-1:0] REFERENCE_LIMIT = SAMPLE_CNT_W'(REFERENCE_GATE);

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

  logic                           s1_q;
  logic                           s2_q;
  logic                           s3_q;
  logic        [SAMPLE_CNT_W-1:0] boundary_q;
  logic        [SAMPLE_CNT_W-1:0] guard_q;
  logic        [SAMPLE_CNT_W-1:0] length_q;
  logic        [   SYM_CNT_W-1:0] keeper_count_q;
  logic        [SAMPLE_CNT_W-1:0] guard_start_q;
  logic                           late;
  logic        [SAMPLE_CNT_W-1:0] predicted_start_q;
  logic        [   SYM_CNT_W-1:0] check_count_q;
  logic        [SAMPLE_CNT_W-1:0] expected_q;
  logic signed [SAMPLE_CNT_W-1:0] drift;

  logic        [SAMPLE_CNT_W-1:0] live_backoff;
  logic        [SAMPLE_CNT_W-1:0] default_lead;
  logic        [SAMPLE_CNT_W-1:0] last_count_q;
  logic                           reference_pending_q;
  logic                           reference_request_q;
  logic                           predict_reference_q;
  logic        [SAMPLE_CNT_W-1:0] reference_start_q;
  logic                           reference_ok_q;
  logic        [SAMPLE_CNT_W-1:0] reference_result_q;
  logic                           reference_end;
  logic                           measure_q;
  logic                           measure_ok_q;
  logic signed [SAMPLE_CNT_W-1:0] measured_q;
  logic signed [SAMPLE_CNT_W-1:0] measured_error;
  logic                           measured_in_range;
  logic        [SAMPLE_CNT_W-1:0] last_window_first;
  logic        [SAMPLE_CNT_W-1:0] live_size;
  logic                           lead_valid_q;
  logic signed [  WIN_LEAD_W-1:0] lead_q;

  // Reference check. The cold path places its first window Ng/8 before the cyclic-prefix peak,
  // and fine timing then puts the first path ft_margin into the window, so the smaller of the two
  // is our first guess of the lead. The check's gate is wide enough for the guess to be some
  // samples off, and the acquisition moves its gate on to the first symbol it can still check.
  assign live_backoff = SAMPLE_CNT_W'(1) << (fft_log2(live_mode) - 8 + int'(live_guard));
  assign default_lead = (cfg_ft_margin < live_backoff) ? cfg_ft_margin : live_backoff;

  // Last sample of the latest window; the boundary pulses 3 clocks after the resampler presents
  // it, and the next sample comes at least 4 clocks after the last
  always_ff @(posedge clk) begin
    if (win_all_boundary) begin
      last_count_q <= rsmp_out_count;
    end
  end

  // A reference that has not answered by the window's last boundary is aborted, so it never runs
  // into the gated time
  assign reference_end = reference_pending_q && win_all_boundary && entry_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_pending_q <= 1'b0;
      reference_request_q <= 1'b0;
      reference_active <= 1'b0;
      reference_abort <= 1'b0;
      reference_ok_q <= 1'b0;
      measure_q <= 1'b0;
      measure_ok_q <= 1'b0;
    end else begin
      reference_request_q <= entry_start;
      reference_abort <= reference_end && reference_active && !acq_track_done && !acq_track_fail;
      measure_q <= reference_end;
      if (reference_end) begin
        measure_ok_q <= reference_ok_q;
      end
      if (entry_start) begin
        reference_pending_q <= 1'b1;
        reference_ok_q <= 1'b0;
      end else if (reference_end || acq_start) begin
        reference_pending_q <= 1'b0;
      end
      if (reference_request_q) begin
        reference_active <= 1'b1;
      end else if (acq_track_done || acq_track_fail || acq_start || reference_end) begin
        reference_active <= 1'b0;
      end
      if (reference_active && acq_track_done) begin
        reference_ok_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_start) begin
      reference_start_q <= last_count_q + SAMPLE_CNT_W'(1) + guard_samples(live_mode, live_guard) +
          default_lead;
    end
    if (reference_active && acq_track_done) begin
      reference_result_q <= warm_result_start;
    end
  end

  // The answer names the window that ends on the last boundary, which took no move after it, so
  // the lead is the answer less that window's first sample
  assign live_size = SAMPLE_CNT_W'(1) << fft_log2(live_mode);
  assign last_window_first = rsmp_out_count - live_size + SAMPLE_CNT_W'(1);

  always_ff @(posedge clk) begin
    if (reference_end) begin
      measured_q <= $signed(reference_result_q - last_window_first);
    end
  end

  assign measured_error = measured_q - $signed(default_lead);
  assign measured_in_range = (measured_error >= -REFERENCE_LIMIT)
      && (measured_error <= REFERENCE_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid_q <= 1'b0;
      lead_q <= '0;
    end else if (entry_start) begin
      lead_valid_q <= 1'b0;
    end else if (measure_q) begin
      lead_valid_q <= measure_ok_q && measured_in_range;
      lead_q <= WIN_LEAD_W'(measured_q);
    end
  end

  assign live_lead = lead_valid_q ? lead_q : WIN_LEAD_W'(default_lead);

  // Wake, s1: keeper boundary in resampler samples, symbol geometry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= 1'b0;
      s2_q <= 1'b0;
      s3_q <= 1'b0;
      warm_check_start <= 1'b0;
      warm_check_reference <= 1'b0;
      predict_reference_q <= 1'b0;
    end else begin
      s1_q <= warm_start;
      s2_q <= s1_q;
      s3_q <= s2_q;
      warm_check_start <= s3_q || reference_request_q;
      warm_check_reference <= reference_request_q;
      if (reference_request_q || s3_q) begin
        predict_reference_q <= reference_request_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (warm_start) begin
      boundary_q <= warm_keeper.samples_to_boundary - lag_samples(cfg_bandwidth);
      guard_q <= guard_samples(warm_mode, warm_guard);
      length_q <= (SAMPLE_CNT_W'(1) << fft_log2(warm_mode)) + guard_samples(warm_mode, warm_guard);
      warm_lead <= {
        {(SAMPLE_CNT_W - WIN_LEAD_W) {warm_retain_lead[WIN_LEAD_W-1]}}, warm_retain_lead
      };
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

  // The prediction of the last request is held
  always_comb begin
    warm_predicted = '0;
    if (predict_reference_q) begin
      warm_predicted.mode = live_mode;
      warm_predicted.guard = live_guard;
      warm_predicted.symbol_start = reference_start_q;
    end else begin
      warm_predicted.mode = warm_mode;
      warm_predicted.guard = warm_guard;
      warm_predicted.symbol_start = predicted_start_q;
    end
  end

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
