// Output registers of the tracking unit: the window and FFT enables, the fine-timing enable, the
// NCO word and rate correction on top of their retained bases, the estimator's common phase step
// and the status word. The loops restart on their last output as a base, so a restored loop needs
// no retained integrator.

module msh_sync_track_outputs
  import msh_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               run,
    input  logic            [      RATE_W-1:0] cfg_rate_nominal,
    input  msh_rx_state_e                      state,
    input  logic                               restart,
    input  logic                               acquire_done,
    input  logic                               search_state,
    input  logic                               warm_begin,
    input  logic                               warm_restore,
    input  logic                               warm_window_load,
    input  logic                               warm_window_held,
    input  logic                               warm_fail,
    input  logic            [   SYM_CNT_W-1:0] warm_count,
    input  logic            [   WIN_POS_W-1:0] retain_win_pos,
    input  logic signed     [  NCO_FREQ_W-1:0] retain_nco_freq,
    input  logic signed     [      RATE_W-1:0] retain_rate_corr,
    input  logic signed     [  NCO_FREQ_W-1:0] loop_nco_word,
    input  logic                               loop_nco_load,
    input  logic                               loop_measured,
    input  logic                               loop_locked,
    input  logic signed     [     PHASE_W-1:0] loop_phase_error,
    input  logic signed     [     PHASE_W-1:0] loop_slope,
    input  logic signed     [      RATE_W-1:0] rate_corr,
    input  logic                               rate_load,
    input  logic                               rate_clear,
    input  logic                               result_valid,
    input  msh_acq_result_t                    result,
    input  logic                               tps_track_lock,
    input  logic signed     [INT_OFFSET_W-1:0] track_seq_offset,
    input  logic            [             1:0] track_seq_pilot_phase,
    input  logic            [            15:0] search_metric,
    output logic                               track_win_enable,
    output logic                               track_win_load,
    output logic                               track_win_count_load,
    output logic            [   SYM_CNT_W-1:0] track_win_count,
    output logic            [   WIN_POS_W-1:0] track_win_pos,
    output logic                               track_fft_enable,
    output logic                               track_ft_enable,
    output logic signed     [  NCO_FREQ_W-1:0] track_cond_nco_freq,
    output logic                               track_cond_nco_load,
    output logic signed     [      RATE_W-1:0] track_rsmp_rate_corr,
    output logic                               track_rsmp_rate_load,
    output logic                               track_ce_phase_valid,
    output logic signed     [     PHASE_W-1:0] track_ce_phase_step,
    output logic signed     [     PHASE_W-1:0] track_ce_phase_slope,
    output logic                               track_pwr_locked,
    output logic            [      RATE_W-1:0] track_pwr_rate,
    output msh_status_t                        track_reg_status
);

  logic win_enable_q;
  logic signed [NCO_FREQ_W-1:0] nco_base_q;
  logic signed [RATE_W-1:0] rate_base_q;

  // Window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_win_enable <= 1'b0;
      track_win_load   <= 1'b0;
    end else begin
      // The enable rises with the load, which the window ignores while disabled
      track_win_enable <= run && (acquire_done || warm_window_load || warm_window_held
          || state == RX_SET || search_state || state == RX_TRACK) && !restart && !warm_fail;
      track_win_load <= acquire_done || warm_window_load;
    end
  end

  // Window count and position from the keeper, loaded with the warm window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_win_count_load <= 1'b0;
    end else begin
      track_win_count_load <= warm_window_load;
    end
  end

  always_ff @(posedge clk) begin
    if (warm_window_load) begin
      track_win_count <= warm_count;
      track_win_pos   <= retain_win_pos;
    end
  end

  // The window's last fill write reaches the FFT two clocks after the window's enable drops, so
  // the FFT keeps its banks one clock longer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_enable_q <= 1'b0;
    end else begin
      win_enable_q <= track_win_enable;
    end
  end

  assign track_fft_enable = track_win_enable || win_enable_q;

  // Fine timing moves the window only while the receiver tracks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_ft_enable <= 1'b0;
    end else if (track_ft_enable != track_pwr_locked) begin
      track_ft_enable <= track_pwr_locked;
    end
  end

  // Retained bases of the NCO word and the rate correction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_base_q <= '0;
    end else if (warm_begin) begin
      nco_base_q <= retain_nco_freq;
    end else if (restart) begin
      nco_base_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_base_q <= '0;
    end else if (warm_begin) begin
      rate_base_q <= retain_rate_corr;
    end else if (rate_clear) begin
      rate_base_q <= '0;
    end
  end

  // Loop outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_cond_nco_freq  <= '0;
      track_cond_nco_load  <= 1'b0;
      track_rsmp_rate_corr <= '0;
      track_rsmp_rate_load <= 1'b0;
    end else begin
      track_cond_nco_load  <= loop_nco_load || warm_restore;
      track_rsmp_rate_load <= rate_load || warm_restore;
      if (loop_nco_load || warm_restore) begin
        track_cond_nco_freq <= nco_base_q + (loop_nco_load ? loop_nco_word : '0);
      end
      if (rate_load || warm_restore) begin
        track_rsmp_rate_corr <= rate_base_q + rate_corr;
      end
    end
  end

  // Common phase step and phase slope of the last trusted symbol, for the estimator's held pilots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_ce_phase_valid <= 1'b0;
      track_ce_phase_step  <= '0;
      track_ce_phase_slope <= '0;
    end else begin
      track_ce_phase_valid <= loop_measured && loop_locked;
      if (loop_measured && loop_locked) begin
        track_ce_phase_step  <= loop_phase_error;
        track_ce_phase_slope <= loop_slope;
      end
    end
  end

  // Power controller: lock and the resampler step in force
  assign track_pwr_locked = (state == RX_TRACK);
  assign track_pwr_rate   = cfg_rate_nominal + RATE_W'(track_rsmp_rate_corr);

  // Status
  always_comb begin
    track_reg_status = '0;
    track_reg_status.rx_state = state;
    track_reg_status.acq_done = result_valid;
    track_reg_status.search_done = (state == RX_TRACK);
    track_reg_status.track_lock = (state == RX_TRACK) && loop_locked;
    track_reg_status.tps_lock = tps_track_lock;
    track_reg_status.acq = result;
    track_reg_status.int_offset = track_seq_offset;
    track_reg_status.pilot_phase = track_seq_pilot_phase;
    track_reg_status.nco_freq = track_cond_nco_freq;
    track_reg_status.rate_corr = track_rsmp_rate_corr;
    track_reg_status.search_metric = search_metric;
  end

endmodule
