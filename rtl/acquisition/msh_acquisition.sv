// Acquisition of mode, guard, coarse timing and fractional carrier offset from the cyclic prefix.
// A cold attempt finds the mode from threshold crossings one symbol apart, then the guard from the
// peaks of four guard-matched sums over 5N/4 samples and the spacings of the crossing pairs. A
// gate one symbol later refines timing and offset, with a sharpened sum taking over when an echo
// has spread the matched peak. A warm check only tests the matched peak inside the gate it is
// given. With two branches the attempt takes the branches whose own mode correlator found the
// mode, and a warm check the branches whose own matched peak passes, and the sums of those
// branches stand for the one branch of the release.

module msh_acquisition
  import msh_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  msh_sample_t      [    ANTENNAS-1:0] rsmp_out_sample,
    input  logic                                rsmp_out_valid,
    input  logic             [SAMPLE_CNT_W-1:0] rsmp_out_count,
    // Only the unit's own fields of the configuration and of the prediction are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                track_acq_start,
    input  logic                                track_acq_warm_start,
    input  logic signed      [ WARM_GATE_W-1:0] track_acq_gate_first,
    input  logic signed      [ WARM_GATE_W-1:0] track_acq_gate_last,
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_acq_result_t                     track_acq_predicted,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                track_acq_abort,
    input  msh_branch_mask_t                    track_acq_branches,
    output logic                                acq_track_done,
    output logic                                acq_track_fail,
    output msh_acq_result_t                     acq_track_result,
    output logic                                acq_pwr_busy
);

  localparam int CORR_W = 20;
  localparam int LAGS = MAX_FFT_LOG2 - 10;
  localparam int ALIGN_MARGIN = 2;
  localparam int FUTURE_MARGIN = 4;
  localparam int DELTA_W = 16;
  localparam int TICK_W = MAX_FFT_LOG2 + 1;
  localparam int RATIO_W = 17;
  localparam int QUALITY_W = 16;
  localparam int GUARD_SUMS = 4;
  localparam int THRESHOLD_W = $bits(cfg.acq_guard_threshold);
  localparam int TIMEOUT_W = $bits(cfg.acq_timeout);
  localparam int AGREE_SHIFT = 4;
  localparam int BRANCH_W = (ANTENNAS > 1) ? $clog2(ANTENNAS) : 1;
  // A warm check of two branches waits for the own sums, which trail the shared one on the lane
  localparam int SETTLE_CLOCKS = 5;
  localparam logic signed [SAMPLE_CNT_W-1:0] ALIGN_LEAD_MIN = SAMPLE_CNT_W'(ALIGN_MARGIN);
  localparam logic signed [SAMPLE_CNT_W-1:0] FUTURE_LEAD_MIN = SAMPLE_CNT_W'(FUTURE_MARGIN);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_MODE,
    ST_FILL,
    ST_SPAN,
    ST_RATIO,
    ST_DECIDE,
    ST_ALIGN,
    ST_GATE,
    ST_MEASURE,
    ST_FINISH,
    ST_FUTURE,
    ST_QUALITY,
    ST_JOIN,
    ST_SETTLE
  } state_e;

  // Geometry
  function automatic msh_mode_e build_mode(input msh_mode_e mode);
    if (fft_log2(mode) > MAX_FFT_LOG2) return msh_mode_e'(LAGS - 1);
    return mode;
  endfunction

  function automatic logic [SAMPLE_CNT_W-1:0] fft_size(input msh_mode_e mode);
    return SAMPLE_CNT_W'(1) << fft_log2(build_mode(mode));
  endfunction

  function automatic logic [SAMPLE_CNT_W-1:0] guard_size(input logic [SAMPLE_CNT_W-1:0] size,
                                                         input msh_guard_e guard);
    return size >> (5 - int'(guard));
  endfunction

  state_e                              state_q;
  logic                                warm_q;
  msh_mode_e                           mode_q;
  msh_guard_e                          guard_q;
  logic                                second_span_q;
  logic                                single_span_q;
  logic                                guard_clear_q;
  logic                                restart_q;
  logic                                gate_failed_q;
  logic                                start;
  logic                                flush;
  logic                                mode_stage;
  msh_branch_mask_t                    enabled_q;
  msh_branch_mask_t                    members_q;
  msh_branch_mask_t                    own;
  logic                                own_sums;
  logic             [SAMPLE_CNT_W-1:0] join_count_q;
  logic             [             2:0] settle_q;
  logic             [SAMPLE_CNT_W-1:0] mode_size;
  logic             [SAMPLE_CNT_W-1:0] guard_length;

  logic                                corr_accept;
  logic             [SAMPLE_CNT_W-1:0] corr_accept_count;
  logic             [SAMPLE_CNT_W-1:0] corr_latest_count;
  logic                                corr_guard_full;
  logic                                lane_valid;
  logic             [             1:0] lane_index;
  logic             [    BRANCH_W-1:0] lane_branch;
  logic                                lane_mode;
  logic                                lane_ready;
  logic signed      [      CORR_W-1:0] lane_re;
  logic signed      [      CORR_W-1:0] lane_im;
  logic             [      CORR_W-1:0] lane_energy;
  logic             [SAMPLE_CNT_W-1:0] lane_pos;

  logic                                peak_clear_q;
  logic             [  GUARD_SUMS-1:0] peak_track_q;
  logic             [SAMPLE_CNT_W-1:0] gate_first_q;
  logic             [SAMPLE_CNT_W-1:0] gate_last_q;
  logic             [ THRESHOLD_W-1:0] threshold;
  logic                                entry_valid;
  logic             [             1:0] entry_index;
  logic             [    BRANCH_W-1:0] entry_branch;
  logic                                entry_mode;
  logic                                entry_ready;
  logic                                entry_above;
  logic                                entry_strong;
  logic             [SAMPLE_CNT_W-1:0] entry_pos;
  logic             [             3:0] peak_pass;
  logic             [      CORR_W-1:0] peak_magnitude    [4];
  logic             [      CORR_W-1:0] peak_energy       [4];
  logic             [SAMPLE_CNT_W-1:0] peak_pos          [4];
  logic signed      [     PHASE_W-1:0] peak_angle        [4];

  assign mode_size = fft_size(mode_q);
  assign guard_length = guard_size(mode_size, guard_q);
  assign start = track_acq_start || track_acq_warm_start;
  assign flush = start || restart_q;
  assign mode_stage = (state_q == ST_MODE) || (state_q == ST_JOIN);
  assign threshold = mode_stage ? cfg.acq_mode_threshold : cfg.acq_guard_threshold;

  msh_acq_corr #(
      .CORR_W  (CORR_W),
      .BRANCH_W(BRANCH_W)
  ) u_corr (
      .clk              (clk),
      .rst_n            (rst_n),
      .rsmp_out_sample  (rsmp_out_sample),
      .rsmp_out_valid   (rsmp_out_valid),
      .rsmp_out_count   (rsmp_out_count),
      .ctrl_start       (flush),
      .ctrl_run         (state_q != ST_IDLE),
      .ctrl_mode_stage  (mode_stage),
      .ctrl_guard_stage ((state_q != ST_IDLE) && !mode_stage),
      .ctrl_guard_clear (guard_clear_q),
      .ctrl_sharpen     ((state_q == ST_ALIGN) || (state_q == ST_GATE)),
      .ctrl_guard       (guard_q),
      .ctrl_mode        (mode_q),
      .ctrl_members     (members_q),
      .ctrl_own         (own),
      .corr_accept      (corr_accept),
      .corr_accept_count(corr_accept_count),
      .corr_latest_count(corr_latest_count),
      .corr_guard_full  (corr_guard_full),
      .lane_valid       (lane_valid),
      .lane_index       (lane_index),
      .lane_branch      (lane_branch),
      .lane_mode        (lane_mode),
      .lane_ready       (lane_ready),
      .lane_re          (lane_re),
      .lane_im          (lane_im),
      .lane_energy      (lane_energy),
      .lane_pos         (lane_pos)
  );

  msh_acq_peak #(
      .CORR_W  (CORR_W),
      .BRANCH_W(BRANCH_W)
  ) u_peak (
      .clk            (clk),
      .rst_n          (rst_n),
      .lane_valid     (lane_valid),
      .lane_index     (lane_index),
      .lane_branch    (lane_branch),
      .lane_mode      (lane_mode),
      .lane_ready     (lane_ready),
      .lane_re        (lane_re),
      .lane_im        (lane_im),
      .lane_energy    (lane_energy),
      .lane_pos       (lane_pos),
      .ctrl_threshold (threshold),
      .ctrl_flush     (flush),
      .ctrl_clear     (peak_clear_q),
      .ctrl_track     (peak_track_q),
      .ctrl_gate_first(gate_first_q),
      .ctrl_gate_last (gate_last_q),
      .entry_valid    (entry_valid),
      .entry_index    (entry_index),
      .entry_branch   (entry_branch),
      .entry_mode     (entry_mode),
      .entry_ready    (entry_ready),
      .entry_above    (entry_above),
      .entry_strong   (entry_strong),
      .entry_pos      (entry_pos),
      .peak_pass      (peak_pass),
      .peak_magnitude (peak_magnitude),
      .peak_energy    (peak_energy),
      .peak_pos       (peak_pos),
      .peak_angle     (peak_angle)
  );

  // Crossing pairs
  logic             [LAGS-1:0] mode_hit;
  msh_branch_mask_t            mode_hit_branches;
  msh_branch_mask_t [LAGS-1:0] mode_paired;
  logic             [LAGS-1:0] mode_lags;
  logic                        single_branch;
  logic                        mode_pair_valid;
  msh_guard_e                  mode_pair_guard;
  logic                        span_pair_valid;
  msh_guard_e                  span_pair_guard;

  assign single_branch = $countones(enabled_q) <= 1;

  // With two branches and the mode programmed, only its correlators may take it
  assign mode_lags = cfg.mode_auto ? '1 : LAGS'(1) << build_mode(cfg.mode);

  msh_acq_pairs #(
      .BRANCH_W(BRANCH_W)
  ) u_pairs (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_flush       (flush),
      .ctrl_mode_stage  (mode_stage),
      .ctrl_mode_take   (state_q == ST_MODE),
      .ctrl_guard_stage (!warm_q && (state_q != ST_IDLE) && !mode_stage),
      .ctrl_guard_clear (guard_clear_q),
      .ctrl_branches    (enabled_q),
      .ctrl_lags        (mode_lags),
      .ctrl_mode        (mode_q),
      .entry_valid      (entry_valid),
      .entry_index      (entry_index),
      .entry_branch     (entry_branch),
      .entry_mode       (entry_mode),
      .entry_ready      (entry_ready),
      .entry_above      (entry_above),
      .entry_strong     (entry_strong),
      .entry_pos        (entry_pos),
      .mode_hit         (mode_hit),
      .mode_hit_branches(mode_hit_branches),
      .mode_paired      (mode_paired),
      .mode_pair_valid  (mode_pair_valid),
      .mode_pair_guard  (mode_pair_guard),
      .span_pair_valid  (span_pair_valid),
      .span_pair_guard  (span_pair_guard)
  );

  // Normalized peaks of the span, then of the final gate
  logic [        1:0] ratio_index_q;
  logic               ratio_start_q;
  logic [ CORR_W-1:0] ratio_magnitude;
  logic [ CORR_W-1:0] ratio_energy;
  logic               ratio_done;
  logic [RATIO_W-1:0] ratio;
  logic [RATIO_W-1:0] peak_ratio_q        [4];
  logic [ CORR_W-1:0] quality_magnitude_q;
  logic [ CORR_W-1:0] quality_energy_q;

  assign ratio_magnitude = (state_q == ST_QUALITY) ? quality_magnitude_q
                                                   : peak_magnitude[ratio_index_q];
  assign ratio_energy = (state_q == ST_QUALITY) ? quality_energy_q : peak_energy[ratio_index_q];

  msh_acq_ratio #(
      .CORR_W (CORR_W),
      .RATIO_W(RATIO_W)
  ) u_ratio (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (ratio_start_q),
      .magnitude(ratio_magnitude),
      .energy   (ratio_energy),
      .done     (ratio_done),
      .ratio    (ratio)
  );

  // Guard choice, whose registers hold the vote after three decide clocks
  localparam int DECIDE_WAIT = 3;
  localparam int DECIDE_WAIT_W = $clog2(DECIDE_WAIT + 1);

  msh_guard_e                     decided_guard_q;
  logic                           decided_pass_q;
  logic                           decided_close_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           decided_pairs_agree_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ SAMPLE_CNT_W-1:0] decided_symbol;
  logic       [DECIDE_WAIT_W-1:0] decide_wait_q;

  msh_acq_guard #(
      .RATIO_W    (RATIO_W),
      .THRESHOLD_W(THRESHOLD_W)
  ) u_guard (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_decide      (state_q == ST_DECIDE),
      .ctrl_second_span (second_span_q),
      .ctrl_guard_auto  (cfg.guard_auto),
      .ctrl_guard       (cfg.guard),
      .ctrl_threshold   (cfg.acq_guard_threshold),
      .peak_ratio       (peak_ratio_q),
      .pair_mode_valid  (mode_pair_valid),
      .pair_mode_guard  (mode_pair_guard),
      .pair_span_valid  (span_pair_valid),
      .pair_span_guard  (span_pair_guard),
      .guard_decided    (decided_guard_q),
      .guard_pass       (decided_pass_q),
      .guard_close      (decided_close_q),
      .guard_pairs_agree(decided_pairs_agree_q)
  );

  assign decided_symbol = mode_size + guard_size(mode_size, decided_guard_q);

  // Current symbol geometry and gate extent. The cold gate reaches one guard further back, where a
  // peak spread by echoes begins.
  logic [SAMPLE_CNT_W-1:0] symbol_length;
  logic [SAMPLE_CNT_W-1:0] gate_half;
  logic [SAMPLE_CNT_W-1:0] gate_early;
  logic [SAMPLE_CNT_W-1:0] tick_length;

  assign symbol_length = mode_size + guard_length;
  assign gate_half = mode_size >> 6;
  assign gate_early = gate_half + guard_length;
  assign tick_length = (state_q == ST_MODE) ? SAMPLE_CNT_W'(MAX_FFT + MAX_FFT / 4)
                                             : mode_size + (mode_size >> 2);

  // Attempt state
  logic             [SAMPLE_CNT_W-1:0] predicted_q;
  logic             [SAMPLE_CNT_W-1:0] valid_from_q;
  logic                                have_first_q;
  logic signed      [     PHASE_W-1:0] angle_first_q;
  logic signed      [     PHASE_W-1:0] angle_early_q;
  logic signed      [     PHASE_W-1:0] span_angle_q    [4];
  logic             [SAMPLE_CNT_W-1:0] final_pos_q;
  logic signed      [     PHASE_W-1:0] final_angle_q;
  logic             [SAMPLE_CNT_W-1:0] symbol_start_q;
  logic             [      TICK_W-1:0] tick_q;
  logic             [   TIMEOUT_W-1:0] symbols_q;
  logic                                timeout;
  logic                                result_final;

  logic signed      [SAMPLE_CNT_W-1:0] align_lead;
  logic signed      [SAMPLE_CNT_W-1:0] align_late_lead;
  logic             [SAMPLE_CNT_W-1:0] align_first;
  logic                                align_step;
  logic signed      [SAMPLE_CNT_W-1:0] future_lead;
  logic signed      [SAMPLE_CNT_W-1:0] delivery_lead;
  logic             [SAMPLE_CNT_W-1:0] delivery_start;
  logic signed      [     DELTA_W-1:0] delta;
  logic signed      [     DELTA_W-1:0] delta_taken;
  logic signed      [     PHASE_W-1:0] estimate_angle;
  logic                                gate_end;
  logic             [             1:0] gate_end_index;
  logic             [             1:0] gate_index;
  logic                                sharpened;
  logic signed      [ WARM_GATE_W-1:0] warm_first_q;
  logic signed      [ WARM_GATE_W-1:0] warm_last_q;
  logic             [SAMPLE_CNT_W-1:0] warm_gate_first;
  logic             [SAMPLE_CNT_W-1:0] warm_gate_last;
  logic                                warm_late;
  logic                                warm_pass;
  msh_branch_mask_t                    qualified;
  msh_branch_mask_t                    qualified_q;
  logic             [             1:0] measure_index;
  logic             [             3:0] warm_track;

  msh_acq_warm #(
      .ALIGN_MARGIN(ALIGN_MARGIN)
  ) u_warm (
      .warm              (warm_q),
      .guard             (guard_q),
      .members           (members_q),
      .peak_pass         (peak_pass),
      .predicted         (predicted_q),
      .gate_first        (warm_first_q),
      .gate_last         (warm_last_q),
      .latest_count      (corr_latest_count),
      .valid_from        (valid_from_q),
      .warm_own_sums     (own_sums),
      .warm_own          (own),
      .warm_qualified    (qualified),
      .warm_measure_index(measure_index),
      .warm_track        (warm_track),
      .warm_gate_first   (warm_gate_first),
      .warm_gate_last    (warm_gate_last),
      .warm_late         (warm_late)
  );

  // The gate moves on by a symbol when its matched part has begun. When only the early reach of a
  // cold gate has passed, the gate starts at the next sample instead, which saves a symbol.
  assign align_lead = $signed(predicted_q - gate_early - corr_latest_count);
  assign align_late_lead = $signed(predicted_q - gate_half - corr_latest_count);
  assign align_step = align_late_lead <= ALIGN_LEAD_MIN;
  assign align_first = (align_lead <= ALIGN_LEAD_MIN)
      ? corr_latest_count + SAMPLE_CNT_W'(ALIGN_MARGIN + 1) : predicted_q - gate_early;
  assign future_lead = $signed(symbol_start_q - corr_latest_count);

  // The quality divide takes about 40 clocks, up to six samples at the 8 MHz rate, so a start
  // that passed the future test can fall behind before delivery. We test it again against the
  // sample that is newest in the clock of the result.
  assign delivery_lead = $signed(
      symbol_start_q - (rsmp_out_valid ? rsmp_out_count : corr_latest_count)
  );
  assign delivery_start = (delivery_lead <= FUTURE_LEAD_MIN)
      ? symbol_start_q + symbol_length : symbol_start_q;

  msh_acq_estimate #(
      .DELTA_W    (DELTA_W),
      .CORR_W     (CORR_W),
      .AGREE_SHIFT(AGREE_SHIFT)
  ) u_estimate (
      .guard          (guard_q),
      .guard_length   (guard_length),
      .measure_index  (measure_index),
      .predicted      (predicted_q),
      .single_span    (single_span_q),
      .angle_first    (angle_first_q),
      .angle_early    (angle_early_q),
      .peak_pos       (peak_pos),
      .peak_angle     (peak_angle),
      .peak_magnitude (peak_magnitude),
      .est_sharpened  (sharpened),
      .est_gate_index (gate_index),
      .est_delta      (delta),
      .est_delta_taken(delta_taken),
      .est_angle      (estimate_angle)
  );

  assign gate_end_index = (state_q == ST_SPAN) ? 2'd3 : (own_sums ? 2'(guard_q) : gate_index);
  assign gate_end = entry_valid && (entry_index == gate_end_index) && ($signed(
      entry_pos - gate_last_q
  ) >= 0);

  assign warm_pass = (qualified != '0) && peak_pass[measure_index]
      && (delta >= DELTA_W'(warm_first_q)) && (delta <= DELTA_W'(warm_last_q));

  assign timeout = corr_accept && (tick_q >= TICK_W'(tick_length - 1'b1))
      && (cfg.acq_timeout != '0) && (symbols_q + 1'b1 >= cfg.acq_timeout);

  // A result is final once the last gate has passed its test, and a timeout tick in the clocks
  // left to deliver it (the quality divide takes about 37) must not turn it into a failure
  assign result_final = (state_q == ST_FINISH) || (state_q == ST_FUTURE)
      || (state_q == ST_QUALITY)
      || ((state_q == ST_MEASURE) && (warm_q ? warm_pass : peak_pass[guard_q]));

  // Timeout in symbols of 5N/4 samples, counted over the whole attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q    <= '0;
      symbols_q <= '0;
    end else if (start) begin
      tick_q    <= '0;
      symbols_q <= '0;
    end else if (corr_accept) begin
      if (tick_q >= TICK_W'(tick_length - 1'b1)) begin
        tick_q <= '0;
        if (symbols_q != '1) symbols_q <= symbols_q + 1'b1;
      end else begin
        tick_q <= tick_q + 1'b1;
      end
    end
  end

  // First position whose matched sum holds only samples of this attempt, for the warm gate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_first_q <= 1'b0;
      valid_from_q <= '0;
    end else if (start) begin
      have_first_q <= 1'b0;
    end else if (corr_accept && !have_first_q) begin
      have_first_q <= 1'b1;
      valid_from_q <= corr_accept_count + symbol_length - 1'b1;
    end
  end

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q             <= ST_IDLE;
      warm_q              <= 1'b0;
      warm_first_q        <= '0;
      warm_last_q         <= '0;
      mode_q              <= MODE_2K;
      guard_q             <= GUARD_1_32;
      second_span_q       <= 1'b0;
      single_span_q       <= 1'b0;
      guard_clear_q       <= 1'b0;
      restart_q           <= 1'b0;
      gate_failed_q       <= 1'b0;
      peak_clear_q        <= 1'b0;
      peak_track_q        <= '0;
      gate_first_q        <= '0;
      gate_last_q         <= '0;
      ratio_index_q       <= '0;
      ratio_start_q       <= 1'b0;
      decide_wait_q       <= '0;
      predicted_q         <= '0;
      angle_first_q       <= '0;
      angle_early_q       <= '0;
      final_pos_q         <= '0;
      final_angle_q       <= '0;
      symbol_start_q      <= '0;
      quality_magnitude_q <= '0;
      quality_energy_q    <= '0;
      acq_track_done      <= 1'b0;
      acq_track_fail      <= 1'b0;
      acq_track_result    <= '0;
      enabled_q           <= '0;
      members_q           <= '0;
      qualified_q         <= '0;
      join_count_q        <= '0;
      settle_q            <= '0;
      for (int index = 0; index < 4; index++) begin
        peak_ratio_q[index] <= '0;
        span_angle_q[index] <= '0;
      end
    end else begin
      guard_clear_q  <= 1'b0;
      restart_q      <= 1'b0;
      peak_clear_q   <= 1'b0;
      ratio_start_q  <= 1'b0;
      acq_track_done <= 1'b0;
      acq_track_fail <= 1'b0;
      if (restart_q || track_acq_start) gate_failed_q <= 1'b0;

      if (track_acq_abort) begin
        state_q <= ST_IDLE;
      end else if (track_acq_start) begin
        warm_q       <= 1'b0;
        peak_track_q <= '0;
        enabled_q    <= track_acq_branches;
        members_q    <= track_acq_branches;
        if (cfg.mode_auto) begin
          state_q <= ST_MODE;
          mode_q  <= MODE_2K;
        end else if ($countones(track_acq_branches) > 1) begin
          state_q <= ST_MODE;
          mode_q  <= build_mode(cfg.mode);
        end else begin
          state_q <= ST_FILL;
          mode_q  <= build_mode(cfg.mode);
        end
      end else if (track_acq_warm_start) begin
        state_q <= ST_ALIGN;
        warm_q <= 1'b1;
        members_q <= track_acq_branches;
        warm_first_q <= track_acq_gate_first;
        warm_last_q <= track_acq_gate_last;
        mode_q <= build_mode(track_acq_predicted.mode);
        guard_q <= track_acq_predicted.guard;
        peak_track_q <= '0;
        predicted_q <= track_acq_predicted.symbol_start + fft_size(track_acq_predicted.mode) - 1'b1;
      end else if (timeout && (state_q != ST_IDLE) && !result_final) begin
        state_q        <= ST_IDLE;
        acq_track_fail <= 1'b1;
      end else begin
        unique case (state_q)
          // With one branch the guard step starts at once. With more, it starts N/16 samples
          // later, so a branch whose prefix reads a little later on its own channel still joins.
          ST_MODE: begin
            for (int lag = 0; lag < LAGS; lag++) begin
              if (mode_hit[lag]) begin
                mode_q <= msh_mode_e'(lag);
                if (single_branch) begin
                  state_q       <= ST_FILL;
                  guard_clear_q <= 1'b1;
                  members_q     <= mode_hit_branches;
                end else begin
                  state_q      <= ST_JOIN;
                  join_count_q <= '0;
                end
              end
            end
          end

          ST_JOIN: begin
            if (join_count_q >= (mode_size >> 4)) begin
              state_q       <= ST_FILL;
              guard_clear_q <= 1'b1;
              for (int lag = 0; lag < LAGS; lag++) begin
                if (int'(mode_q) == lag) members_q <= mode_paired[lag];
              end
            end else if (corr_accept) begin
              join_count_q <= join_count_q + 1'b1;
            end
          end

          ST_FILL: begin
            if (corr_guard_full) begin
              state_q       <= ST_SPAN;
              second_span_q <= 1'b0;
              peak_clear_q  <= 1'b1;
              peak_track_q  <= '1;
              gate_first_q  <= corr_latest_count + 1'b1;
              gate_last_q   <= corr_latest_count + mode_size + (mode_size >> 2);
            end
          end

          ST_SPAN: begin
            if (gate_end) begin
              state_q       <= ST_RATIO;
              ratio_index_q <= '0;
              ratio_start_q <= 1'b1;
            end
          end

          // The first span's ratios are kept, the second span's are averaged into them
          ST_RATIO: begin
            if (ratio_done) begin
              if (second_span_q) begin
                peak_ratio_q[ratio_index_q] <= RATIO_W'(((RATIO_W + 1)'(peak_ratio_q[ratio_index_q])
                    + (RATIO_W + 1)'(ratio)) >> 1);
              end else begin
                peak_ratio_q[ratio_index_q] <= ratio;
              end
              if (ratio_index_q == 2'd3) begin
                state_q       <= ST_DECIDE;
                decide_wait_q <= '0;
              end else begin
                ratio_index_q <= ratio_index_q + 1'b1;
                ratio_start_q <= 1'b1;
              end
            end
          end

          // A span without a clear guard means no symbol of this mode, so we start over
          ST_DECIDE: begin
            if (decide_wait_q != DECIDE_WAIT_W'(DECIDE_WAIT)) begin
              decide_wait_q <= decide_wait_q + 1'b1;
            end else if (decided_close_q && !second_span_q) begin
              state_q       <= ST_SPAN;
              second_span_q <= 1'b1;
              span_angle_q  <= peak_angle;
              peak_clear_q  <= 1'b1;
              gate_first_q  <= corr_latest_count + 1'b1;
              gate_last_q   <= corr_latest_count + mode_size + (mode_size >> 2);
            end else if (decided_pass_q) begin
              state_q <= ST_ALIGN;
              guard_q <= decided_guard_q;
              predicted_q <= peak_pos[decided_guard_q] + decided_symbol;
              angle_first_q <= peak_angle[decided_guard_q];
              angle_early_q <= second_span_q ? span_angle_q[decided_guard_q]
                                             : peak_angle[decided_guard_q];
              single_span_q <= !second_span_q;
            end else if (cfg.mode_auto) begin
              state_q   <= ST_MODE;
              restart_q <= 1'b1;
            end else begin
              state_q <= ST_FILL;
            end
          end

          ST_ALIGN: begin
            if (!have_first_q) begin
              state_q <= ST_ALIGN;
            end else if (warm_q) begin
              if (warm_late) begin
                state_q        <= ST_IDLE;
                acq_track_fail <= 1'b1;
              end else begin
                state_q      <= ST_GATE;
                peak_clear_q <= 1'b1;
                peak_track_q <= warm_track;
                gate_first_q <= warm_gate_first;
                gate_last_q  <= warm_gate_last;
              end
            end else if (align_step) begin
              predicted_q <= predicted_q + symbol_length;
            end else begin
              state_q      <= ST_GATE;
              peak_clear_q <= 1'b1;
              peak_track_q <= GUARD_SUMS'(sharpened ? 3 : 1) << guard_q;
              gate_first_q <= align_first;
              gate_last_q  <= predicted_q + gate_half;
            end
          end

          ST_GATE: begin
            if (gate_end) begin
              state_q  <= own_sums ? ST_SETTLE : ST_MEASURE;
              settle_q <= '0;
            end
          end

          ST_SETTLE: begin
            if (settle_q == 3'(SETTLE_CLOCKS - 1)) state_q <= ST_MEASURE;
            else settle_q <= settle_q + 1'b1;
          end

          ST_MEASURE: begin
            quality_magnitude_q <= peak_magnitude[measure_index];
            quality_energy_q    <= peak_energy[measure_index];
            qualified_q         <= qualified;
            if (warm_q) begin
              if (warm_pass) begin
                state_q       <= ST_FINISH;
                final_pos_q   <= peak_pos[measure_index];
                final_angle_q <= peak_angle[measure_index];
              end else begin
                state_q        <= ST_IDLE;
                acq_track_fail <= 1'b1;
              end
            end else if (!peak_pass[guard_q] && cfg.mode_auto && gate_failed_q) begin
              // A strong echo leaves the matched gate peak near the threshold, so one failed gate
              // keeps the mode. A second one in a row means a mode taken from stray crossings.
              state_q   <= ST_MODE;
              restart_q <= 1'b1;
            end else if (!peak_pass[guard_q]) begin
              state_q       <= ST_FILL;
              gate_failed_q <= 1'b1;
            end else begin
              state_q       <= ST_FINISH;
              final_pos_q   <= predicted_q + SAMPLE_CNT_W'(delta_taken);
              final_angle_q <= estimate_angle;
            end
          end

          ST_FINISH: begin
            state_q        <= ST_FUTURE;
            symbol_start_q <= final_pos_q + 1'b1 + guard_length;
          end

          ST_FUTURE: begin
            if (future_lead <= FUTURE_LEAD_MIN) begin
              symbol_start_q <= symbol_start_q + symbol_length;
            end else begin
              state_q       <= ST_QUALITY;
              ratio_start_q <= 1'b1;
            end
          end

          ST_QUALITY: begin
            if (ratio_done) begin
              state_q <= ST_IDLE;
              acq_track_done <= 1'b1;
              acq_track_result.mode <= mode_q;
              acq_track_result.guard <= guard_q;
              acq_track_result.symbol_start <= delivery_start;
              acq_track_result.branches <= warm_q ? qualified_q : members_q;
              acq_track_result.frac_cfo <= final_angle_q;
              acq_track_result.quality      <= (ratio > RATIO_W'({QUALITY_W{1'b1}}))
                  ? {QUALITY_W{1'b1}} : ratio[QUALITY_W-1:0];
            end
          end

          default: ;
        endcase
      end
    end
  end

  assign acq_pwr_busy = (state_q != ST_IDLE);

endmodule
