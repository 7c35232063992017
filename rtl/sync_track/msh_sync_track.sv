// Tracking unit. The receiver state machine runs the cold start (acquisition, window and NCO set
// from its result, integer offset and pilot phase search on the first two clean symbols) or, after
// a warm wake, restores the retained state, checks the timing with the acquisition unit and
// verifies the retained integer offset. It then tracks with the carrier and sampling loops until
// the lock is lost or the run bit drops. A failed warm path falls back to a cold start.

module msh_sync_track
  import msh_pkg::*;
#(
    parameter int WATCHDOG_LOG2 = 22,
    parameter int SEARCH_SYMBOL_LIMIT = 8,
    parameter int WAKE_LAG_HALF_CLOCKS = 61
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // warm start: retained state and the keeper's next boundary
    input  logic                                    pwr_track_warm_start,
    // the gain and TPS fields are restored elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_retain_t                             pwr_track_retain,
    /* verilator lint_on UNUSEDSIGNAL */
    input  msh_keeper_t                             pwr_track_keeper,
    // tracking reads the run, search, loop, layout and nominal rate fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // acquisition
    input  logic                                    acq_track_done,
    input  logic                                    acq_track_fail,
    input  msh_acq_result_t                         acq_track_result,
    output logic                                    track_acq_start,
    output logic                                    track_acq_warm_start,
    output msh_acq_result_t                         track_acq_predicted,
    output logic signed        [   WARM_GATE_W-1:0] track_acq_gate_first,
    output logic signed        [   WARM_GATE_W-1:0] track_acq_gate_last,
    output logic                                    track_acq_abort,
    // carrier stream
    input  msh_carrier_t       [      ANTENNAS-1:0] seq_all_carrier,
    input  msh_branch_mask_t                        seq_all_branch_valid,
    input  logic                                    seq_all_valid,
    input  logic                                    seq_all_search,
    input  msh_sym_tag_t                            seq_all_tag,
    input  logic                                    seq_all_sym_start,
    input  logic                                    seq_all_sym_end,
    // symbol window
    input  logic                                    win_all_boundary,
    // the boundary alone marks symbol time here
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_sym_tag_t                            win_all_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    track_win_enable,
    output logic                                    track_win_load,
    output logic               [  SAMPLE_CNT_W-1:0] track_win_start,
    output logic                                    track_win_count_load,
    output logic               [     SYM_CNT_W-1:0] track_win_count,
    output logic               [     WIN_POS_W-1:0] track_win_pos,
    output msh_mode_e                               track_win_mode,
    output msh_guard_e                              track_win_guard,
    // TPS decoder
    input  logic                                    tps_track_lock,
    input  logic                                    tps_track_sync_loss,
    output logic                                    track_tps_start,
    output logic                                    track_tps_seed_valid,
    output msh_carrier_t       [      ANTENNAS-1:0] track_tps_seed_carrier,
    output logic                                    track_tps_seed_bit,
    // continual-pilot and TPS lists
    output logic               [ CP_MAP_ADDR_W-1:0] track_map_cp_addr,
    input  logic               [     CAR_IDX_W-1:0] map_track_cp_data,
    output logic               [TPS_MAP_ADDR_W-1:0] track_map_tps_addr,
    input  logic               [     CAR_IDX_W-1:0] map_track_tps_data,
    // mode, FFT and sequencer
    output msh_mode_e                               track_all_mode,
    output msh_guard_e                              track_all_guard,
    output msh_mode_e                               track_fft_mode,
    output logic                                    track_fft_enable,
    output logic                                    track_ft_enable,
    output msh_mode_e                               track_seq_mode,
    output msh_guard_e                              track_seq_guard,
    output logic                                    track_seq_search,
    output logic signed        [  INT_OFFSET_W-1:0] track_seq_offset,
    output logic               [               1:0] track_seq_pilot_phase,
    // loops
    output logic signed        [    NCO_FREQ_W-1:0] track_cond_nco_freq,
    output logic                                    track_cond_nco_load,
    output logic signed        [        RATE_W-1:0] track_rsmp_rate_corr,
    output logic                                    track_rsmp_rate_load,
    // channel estimator and power controller
    output logic                                    track_ce_invalidate,
    output logic                                    track_ce_phase_valid,
    output logic signed        [       PHASE_W-1:0] track_ce_phase_step,
    output logic signed        [       PHASE_W-1:0] track_ce_phase_slope,
    output logic                                    track_pwr_locked,
    output logic               [        RATE_W-1:0] track_pwr_rate,
    // fine timing: warm wake in force
    output logic                                    track_ft_warm,
    // diversity branches
    input  msh_branch_mask_t                        reg_track_branch_enable,
    output logic                                    track_reg_attempt,
    output msh_branch_state_t  [      ANTENNAS-1:0] track_all_branch,
    output msh_branch_mask_t                        track_seq_capture,
    output msh_weight_t        [      ANTENNAS-1:0] track_seq_weights,
    output msh_weight_t        [      ANTENNAS-1:0] track_seq_roots,
    output msh_branch_mask_t                        track_acq_branches,
    output msh_branch_mask_t                        track_ce_drop,
    output msh_branch_retain_t                      track_pwr_branch,
    // state, status and events
    output msh_rx_state_e                           track_all_state,
    output msh_status_t                             track_reg_status,
    output msh_event_t                              track_reg_events
);

  localparam int VALUE_W = 8;
  localparam int POWER_ACC_W = 28;
  localparam int BANK_ADDR_W = $clog2((SEARCH_BINS + 3) / 4);
  localparam int PRODUCT_W = 2 * VALUE_W + 1;
  localparam int SUM_PRODUCT_W = PRODUCT_W + $clog2(ANTENNAS);
  localparam logic [1:0] STORE_PILOTS = 2'd3;

  msh_rx_state_e state_q;
  logic watchdog_expired;
  logic tps_start_q;
  logic restart_q;
  msh_acq_result_t result_q;
  logic result_valid_q;
  logic search_done_q;
  logic pilots_q;
  logic warm_q;
  logic warm_begin;
  logic warm_accept;
  logic warm_answer_q;
  logic warm_window_load;
  logic warm_window_q;
  logic warm_fail;
  logic warm_fail_q;
  logic warm_restore_q;
  logic search_state;
  logic [CAR_IDX_W-1:0] mode_carriers;
  logic [TPS_MAP_ADDR_W-1:0] tps_base;
  logic [TPS_MAP_ADDR_W:0] tps_len;
  logic seed_abort;
  logic seed_store_rd;
  logic [BANK_ADDR_W-1:0] seed_store_addr;
  logic [1:0] seed_store_bank;
  logic [ANTENNAS-1:0][3:0][2*VALUE_W-1:0] store_seed_value;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic seed_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SAMPLE_CNT_W-1:0] warm_window_start;
  logic [SYM_CNT_W-1:0] warm_count;
  logic signed [NCO_FREQ_W-1:0] loop_nco_word;
  logic loop_nco_load;
  logic signed [RATE_W-1:0] rate_corr;
  logic rate_load;

  // submodule wiring
  logic search_start;
  logic search_clear;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic search_busy;
  logic signed [PHASE_W-1:0] loop_phase_error;
  logic loop_measured;
  /* verilator lint_on UNUSEDSIGNAL */
  logic search_done;
  logic search_success;
  logic signed [INT_OFFSET_W-1:0] search_offset;
  logic [1:0] search_pilot_phase;
  logic [15:0] search_metric;
  logic [1:0] search_store_mode;
  logic [1:0] store_mode;
  logic [3:0] scan_store_rd;
  logic [3:0][BANK_ADDR_W-1:0] scan_store_addr;
  logic [3:0][2*VALUE_W-1:0] store_scan_data;
  logic [11:0][POWER_ACC_W-1:0] store_scan_power;
  logic store_loop_valid;
  logic signed [SUM_PRODUCT_W-1:0] store_loop_product_re;
  logic signed [SUM_PRODUCT_W-1:0] store_loop_product_im;
  logic [SUM_PRODUCT_W-1:0] store_loop_power;
  msh_branch_mask_t store_service;
  logic signed [ANTENNAS-1:0][PRODUCT_W-1:0] store_noise_product_re;
  logic signed [ANTENNAS-1:0][PRODUCT_W-1:0] store_noise_product_im;
  logic [ANTENNAS-1:0][PRODUCT_W-1:0] store_noise_power;
  logic [ANTENNAS-1:0][PRODUCT_W-1:0] store_noise_previous_power;
  logic signed [BIN_W:0] store_noise_bin;
  logic loop_measure;
  logic signed [WIN_POS_W-1:0] loop_move;
  msh_status_t core_status;
  logic [1:0] store_loop_side;
  logic loop_init;
  logic signed [PHASE_W-1:0] loop_init_cfo;
  logic loop_locked;
  logic loop_slope_valid;
  logic signed [PHASE_W-1:0] loop_slope;
  logic rate_clear;
  logic loop_lock_loss;
  logic [CP_MAP_ADDR_W-1:0] cp_base;
  logic [CP_MAP_ADDR_W:0] cp_len;

  logic [SAMPLE_CNT_W-1:0] win_backoff;
  logic run;
  logic acquire_done;
  logic lock_lost;

  assign run = cfg.run;

  // Receiver state
  msh_sync_track_state #(
      .WATCHDOG_LOG2      (WATCHDOG_LOG2),
      .SEARCH_SYMBOL_LIMIT(SEARCH_SYMBOL_LIMIT)
  ) u_state (
      .clk                 (clk),
      .rst_n               (rst_n),
      .run                 (run),
      .cfg_search_retries  (cfg.search_retries),
      .pwr_track_warm_start(pwr_track_warm_start),
      .acq_track_done      (acq_track_done),
      .acq_track_fail      (acq_track_fail),
      .win_all_boundary    (win_all_boundary),
      .tps_track_sync_loss (tps_track_sync_loss),
      .warm_answer         (warm_answer_q),
      .search_done         (search_done),
      .search_success      (search_success),
      .search_offset       (search_offset),
      .verify_offset       (track_seq_offset),
      .loop_lock_loss      (loop_lock_loss),
      .state               (state_q),
      .restart             (restart_q),
      .watchdog_expired    (watchdog_expired),
      .acquire_done        (acquire_done),
      .search_state        (search_state),
      .search_finished     (search_done_q),
      .search_start        (search_start),
      .search_clear        (search_clear),
      .lock_lost           (lock_lost),
      .warm_accept         (warm_accept),
      .warm_fail           (warm_fail),
      .track_reg_events    (track_reg_events)
  );

  // Acquisition control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_acq_start <= 1'b0;
      track_acq_abort <= 1'b0;
    end else begin
      track_acq_start <= run && restart_q;
      track_acq_abort <= ((((state_q == RX_ACQUIRE) && !restart_q) || state_q == RX_WARM_CHECK)
          && ((!run) || (watchdog_expired && !acq_track_fail && !acq_track_done)));
    end
  end

  // Warm start: prediction of W+1 for the acquisition's warm check, and the window of W+2
  assign warm_begin = pwr_track_warm_start && run && (state_q == RX_IDLE);

  msh_sync_track_warm #(
      .LAG_HALF_CLOCKS(WAKE_LAG_HALF_CLOCKS)
  ) u_warm (
      .clk              (clk),
      .rst_n            (rst_n),
      .warm_start       (warm_begin),
      .warm_mode        (pwr_track_retain.mode),
      .warm_guard       (pwr_track_retain.guard),
      .warm_keeper      (pwr_track_keeper),
      .warm_profile     (pwr_track_retain.ft_profile),
      .cfg_bandwidth    (cfg.bandwidth),
      .warm_check_start (warm_window_load),
      .warm_predicted   (track_acq_predicted),
      .warm_gate_first  (track_acq_gate_first),
      .warm_gate_last   (track_acq_gate_last),
      .warm_window_start(warm_window_start),
      .warm_count       (warm_count)
  );

  assign track_acq_warm_start = warm_window_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q <= 1'b0;
      warm_restore_q <= 1'b0;
      warm_fail_q <= 1'b0;
      warm_answer_q <= 1'b0;
      warm_window_q <= 1'b0;
    end else begin
      warm_restore_q <= warm_begin;
      warm_fail_q <= warm_fail;
      warm_answer_q <= (state_q == RX_WARM_CHECK) && acq_track_done;
      if (warm_restore_q) begin
        warm_q <= 1'b1;
      end else if (restart_q || !run) begin
        warm_q <= 1'b0;
      end
      if (warm_window_load) begin
        warm_window_q <= 1'b1;
      end else if (state_q != RX_WARM_CHECK) begin
        warm_window_q <= 1'b0;
      end
    end
  end

  // TPS start: a cold decode begins with the search result, a failed warm path drops the resumed
  // word at once, and a lost lock drops the TPS lock as the receiver goes back to acquisition. A
  // verified warm path keeps the decoder running.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tps_start_q <= 1'b0;
    end else begin
      tps_start_q <= run && (state_q == RX_SEARCH) && search_done_q && search_success;
    end
  end

  assign track_tps_start = tps_start_q || warm_fail_q || lock_lost;

  // TPS seed of a cold decode, from A+1 in the search store, before the first tracked walk
  assign seed_abort = !run || restart_q || (seq_all_sym_start && !seq_all_search);

  msh_sync_track_seed #(
      .VALUE_W(VALUE_W)
  ) u_seed (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seed_start            (tps_start_q),
      .seed_abort            (seed_abort),
      .seed_offset           (track_seq_offset),
      .seed_guard            (result_q.guard),
      .seed_carriers         (mode_carriers),
      .tps_base              (tps_base),
      .tps_len               (tps_len),
      .cfg_prbs_seed         (cfg.prbs_seed),
      .cfg_prbs_poly         (cfg.prbs_poly),
      .track_map_tps_addr    (track_map_tps_addr),
      .map_track_tps_data    (map_track_tps_data),
      .seed_store_rd         (seed_store_rd),
      .seed_store_addr       (seed_store_addr),
      .seed_store_bank       (seed_store_bank),
      .store_seed_value      (store_seed_value),
      .store_seed_product    (store_scan_data),
      .seed_busy             (seed_busy),
      .track_tps_seed_valid  (track_tps_seed_valid),
      .track_tps_seed_carrier(track_tps_seed_carrier),
      .track_tps_seed_bit    (track_tps_seed_bit)
  );

  // Acquisition result, or the retained mode and guard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (acquire_done || ((state_q == RX_WARM_CHECK) && acq_track_done)) begin
      result_q <= acq_track_result;
    end else if (warm_restore_q) begin
      result_q.mode  <= pwr_track_retain.mode;
      result_q.guard <= pwr_track_retain.guard;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else if (acquire_done || warm_accept) begin
      result_valid_q <= 1'b1;
    end else if (restart_q) begin
      result_valid_q <= 1'b0;
    end
  end

  // The cyclic-prefix peak sits later than the first path when echoes trail it, so A and A+1 of
  // the search would take intersymbol interference from the next symbol. We start the first
  // window Ng/8 early, and fine timing places it once tracking runs. A warm window continues the
  // keeper's grid, where fine timing had placed it before sleep.
  assign win_backoff = SAMPLE_CNT_W'(1) << (fft_log2(result_q.mode) - 8 + int'(result_q.guard));
  assign track_ft_warm = warm_q;
  assign track_win_start = warm_q ? warm_window_start : result_q.symbol_start - win_backoff;
  assign track_win_mode = result_q.mode;
  assign track_win_guard = result_q.guard;
  assign track_all_mode = result_q.mode;
  assign track_all_guard = result_q.guard;
  assign track_fft_mode = result_q.mode;
  assign track_seq_mode = result_q.mode;
  assign track_seq_guard = result_q.guard;
  assign track_all_state = state_q;

  // Walks are tracked from the verification on, so W+2 and W+3 are equalized
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_seq_search <= 1'b1;
      track_seq_offset <= '0;
      track_seq_pilot_phase <= '0;
    end else begin
      track_seq_search <= !(run && ((state_q == RX_TRACK && !lock_lost)
          || (state_q == RX_VERIFY && !warm_fail)));
      if (state_q == RX_SEARCH && search_done_q && search_success) begin
        track_seq_offset <= search_offset;
        track_seq_pilot_phase <= search_pilot_phase;
      end else if (warm_restore_q) begin
        track_seq_offset <= pwr_track_retain.int_offset;
        track_seq_pilot_phase <= pwr_track_retain.pilot_phase;
      end
    end
  end

  always_comb begin
    case (result_q.mode)
      MODE_2K: begin
        cp_base = cfg.cp_base_2k;
        cp_len = cfg.cp_len_2k;
        tps_base = cfg.tps_base_2k;
        tps_len = cfg.tps_len_2k;
        mode_carriers = cfg.carriers_2k;
      end
      MODE_4K: begin
        cp_base = cfg.cp_base_4k;
        cp_len = cfg.cp_len_4k;
        tps_base = cfg.tps_base_4k;
        tps_len = cfg.tps_len_4k;
        mode_carriers = cfg.carriers_4k;
      end
      default: begin
        cp_base = cfg.cp_base_8k;
        cp_len = cfg.cp_len_8k;
        tps_base = cfg.tps_base_8k;
        tps_len = cfg.tps_len_8k;
        mode_carriers = cfg.carriers_8k;
      end
    endcase
  end

  msh_sync_track_search #(
      .VALUE_W    (VALUE_W),
      .POWER_ACC_W(POWER_ACC_W)
  ) u_search (
      .clk               (clk),
      .rst_n             (rst_n),
      .search_start      (search_start),
      .search_clear      (search_clear),
      .search_verify     (state_q == RX_VERIFY),
      .verify_offset     (track_seq_offset),
      .verify_carriers   (mode_carriers),
      .cfg_span          (cfg.search_span),
      .cfg_ratio         (cfg.search_ratio),
      .cfg_coherence     (cfg.search_coherence),
      .cp_base           (cp_base),
      .cp_len            (cp_len),
      .seq_all_search    (seq_all_search),
      .seq_all_tag       (seq_all_tag),
      .seq_all_sym_start (seq_all_sym_start),
      .seq_all_sym_end   (seq_all_sym_end),
      .search_store_mode (search_store_mode),
      .scan_store_rd     (scan_store_rd),
      .scan_store_addr   (scan_store_addr),
      .store_scan_data   (store_scan_data),
      .store_scan_power  (store_scan_power),
      .track_map_cp_addr (track_map_cp_addr),
      .map_track_cp_data (map_track_cp_data),
      .search_busy       (search_busy),
      .search_done       (search_done),
      .search_success    (search_success),
      .search_offset     (search_offset),
      .search_pilot_phase(search_pilot_phase),
      .search_metric     (search_metric)
  );

  // Store: search pair, or the continual pilots of tracked symbols
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilots_q <= 1'b0;
    end else if (seq_all_sym_start) begin
      pilots_q <= (state_q == RX_TRACK) && !seq_all_search;
    end
  end

  assign store_mode = pilots_q ? STORE_PILOTS : search_store_mode;

  msh_sync_track_store #(
      .VALUE_W    (VALUE_W),
      .POWER_ACC_W(POWER_ACC_W)
  ) u_store (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .store_mode                (store_mode),
      .seq_all_carrier           (seq_all_carrier),
      .seq_all_valid             (seq_all_valid),
      .seq_all_sym_start         (seq_all_sym_start),
      .store_service             (store_service),
      .scan_store_rd             (scan_store_rd),
      .scan_store_addr           (scan_store_addr),
      .store_scan_data           (store_scan_data),
      .store_scan_power          (store_scan_power),
      .seed_store_rd             (seed_store_rd),
      .seed_store_addr           (seed_store_addr),
      .seed_store_bank           (seed_store_bank),
      .store_seed_value          (store_seed_value),
      .store_loop_valid          (store_loop_valid),
      .store_loop_product_re     (store_loop_product_re),
      .store_loop_product_im     (store_loop_product_im),
      .store_loop_power          (store_loop_power),
      .store_loop_side           (store_loop_side),
      .store_noise_product_re    (store_noise_product_re),
      .store_noise_product_im    (store_noise_product_im),
      .store_noise_power         (store_noise_power),
      .store_noise_previous_power(store_noise_previous_power),
      .store_noise_bin           (store_noise_bin)
  );

  // Carrier loop: NCO to zero for acquisition, to the fractional offset at set. After a warm wake
  // the loop runs on top of the retained NCO word from the warm check's residual offset on.
  assign loop_init = acquire_done || warm_accept || (restart_q && run);
  assign loop_init_cfo = acquire_done ? acq_track_result.frac_cfo
      : (warm_accept ? result_q.frac_cfo : '0);

  msh_sync_track_loop #(
      .PRODUCT_W(SUM_PRODUCT_W),
      .POWER_W  (SUM_PRODUCT_W)
  ) u_loop (
      .clk                  (clk),
      .rst_n                (rst_n),
      .loop_init            (loop_init),
      .loop_init_cfo        (loop_init_cfo),
      .loop_enable          (state_q == RX_TRACK),
      .cfg_kp_shift         (cfg.carrier_kp_shift),
      .cfg_ki_shift         (cfg.carrier_ki_shift),
      .cfg_lock_loss_count  (cfg.lock_loss_count),
      .cfg_bandwidth        (cfg.bandwidth),
      .loop_mode            (result_q.mode),
      .seq_all_carrier      (seq_all_carrier[0]),
      .seq_all_valid        (seq_all_valid),
      .seq_all_search       (seq_all_search),
      .seq_all_tag          (seq_all_tag),
      .seq_all_sym_start    (seq_all_sym_start),
      .seq_all_sym_end      (seq_all_sym_end),
      .store_loop_valid     (store_loop_valid),
      .store_loop_product_re(store_loop_product_re),
      .store_loop_product_im(store_loop_product_im),
      .store_loop_power     (store_loop_power),
      .store_loop_side      (store_loop_side),
      .win_all_boundary     (win_all_boundary),
      .track_cond_nco_freq  (loop_nco_word),
      .track_cond_nco_load  (loop_nco_load),
      .loop_phase_error     (loop_phase_error),
      .loop_measured        (loop_measured),
      .loop_locked          (loop_locked),
      .loop_lock_loss       (loop_lock_loss),
      .loop_slope_valid     (loop_slope_valid),
      .loop_slope           (loop_slope),
      .loop_measure         (loop_measure),
      .loop_move            (loop_move)
  );

  // Sampling loop, kept through restarts and cleared when the run bit drops
  assign rate_clear = (state_q != RX_IDLE) && !run;

  msh_sync_track_rate u_rate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rate_clear          (rate_clear),
      .rate_enable         (state_q == RX_TRACK),
      .cfg_kp_shift        (cfg.sampling_kp_shift),
      .cfg_ki_shift        (cfg.sampling_ki_shift),
      .cfg_bandwidth       (cfg.bandwidth),
      .rate_mode           (result_q.mode),
      .loop_slope_valid    (loop_slope_valid),
      .loop_slope          (loop_slope),
      .win_all_boundary    (win_all_boundary),
      .track_rsmp_rate_corr(rate_corr),
      .track_rsmp_rate_load(rate_load)
  );

  // Pull-in of the sampling loop after an acquisition from scratch
  msh_sync_track_pull_in u_pull_in (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pull_in_start       (acquire_done),
      .pull_in_enable      (state_q == RX_TRACK),
      .pull_in_mode        (result_q.mode),
      .track_rsmp_rate_corr(track_rsmp_rate_corr),
      .track_rsmp_rate_load(track_rsmp_rate_load),
      .seq_all_search      (seq_all_search),
      .seq_all_sym_start   (seq_all_sym_start),
      .seq_all_sym_end     (seq_all_sym_end),
      .track_ce_invalidate (track_ce_invalidate)
  );

  // Output registers
  msh_sync_track_outputs u_outputs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .run                  (run),
      .cfg_rate_nominal     (cfg.rate_nominal),
      .state                (state_q),
      .restart              (restart_q),
      .acquire_done         (acquire_done),
      .search_state         (search_state),
      .warm_begin           (warm_begin),
      .warm_restore         (warm_restore_q),
      .warm_window_load     (warm_window_load),
      .warm_window_held     (warm_window_q),
      .warm_fail            (warm_fail),
      .warm_count           (warm_count),
      .retain_win_pos       (pwr_track_retain.win_pos),
      .retain_nco_freq      (pwr_track_retain.nco_freq),
      .retain_rate_corr     (pwr_track_retain.rate_corr),
      .loop_nco_word        (loop_nco_word),
      .loop_nco_load        (loop_nco_load),
      .loop_measured        (loop_measured),
      .loop_locked          (loop_locked),
      .loop_phase_error     (loop_phase_error),
      .loop_slope           (loop_slope),
      .rate_corr            (rate_corr),
      .rate_load            (rate_load),
      .rate_clear           (rate_clear),
      .result_valid         (result_valid_q),
      .result               (result_q),
      .tps_track_lock       (tps_track_lock),
      .track_seq_offset     (track_seq_offset),
      .track_seq_pilot_phase(track_seq_pilot_phase),
      .search_metric        (search_metric),
      .track_win_enable     (track_win_enable),
      .track_win_load       (track_win_load),
      .track_win_count_load (track_win_count_load),
      .track_win_count      (track_win_count),
      .track_win_pos        (track_win_pos),
      .track_fft_enable     (track_fft_enable),
      .track_ft_enable      (track_ft_enable),
      .track_cond_nco_freq  (track_cond_nco_freq),
      .track_cond_nco_load  (track_cond_nco_load),
      .track_rsmp_rate_corr (track_rsmp_rate_corr),
      .track_rsmp_rate_load (track_rsmp_rate_load),
      .track_ce_phase_valid (track_ce_phase_valid),
      .track_ce_phase_step  (track_ce_phase_step),
      .track_ce_phase_slope (track_ce_phase_slope),
      .track_pwr_locked     (track_pwr_locked),
      .track_pwr_rate       (track_pwr_rate),
      .track_reg_status     (core_status)
  );

  // Diversity branches
  msh_sync_track_diversity #(
      .PRODUCT_W(PRODUCT_W)
  ) u_diversity (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .reg_track_branch_enable   (reg_track_branch_enable),
      .diversity_mode            (result_q.mode),
      .diversity_apply           (run && restart_q),
      .diversity_attempt         (track_acq_start),
      .diversity_acquired        (acquire_done),
      .diversity_warm_restore    (warm_restore_q),
      .diversity_warm_accept     (warm_accept),
      .diversity_warm_fail       (warm_fail),
      .diversity_participants    (acq_track_result.branches),
      .diversity_retain          (pwr_track_retain.branch),
      .win_all_boundary          (win_all_boundary),
      .seq_all_branch_valid      (seq_all_branch_valid),
      .seq_all_valid             (seq_all_valid),
      .seq_all_sym_start         (seq_all_sym_start),
      .store_loop_valid          (store_loop_valid),
      .store_noise_product_re    (store_noise_product_re),
      .store_noise_product_im    (store_noise_product_im),
      .store_noise_power         (store_noise_power),
      .store_noise_previous_power(store_noise_previous_power),
      .store_noise_bin           (store_noise_bin),
      .loop_measure              (loop_measure),
      .loop_move                 (loop_move),
      .loop_slope_valid          (loop_slope_valid),
      .loop_phase_error          (loop_phase_error),
      .loop_slope                (loop_slope),
      .store_service             (store_service),
      .track_reg_attempt         (track_reg_attempt),
      .track_all_branch          (track_all_branch),
      .track_seq_capture         (track_seq_capture),
      .track_seq_weights         (track_seq_weights),
      .track_seq_roots           (track_seq_roots),
      .track_acq_branches        (track_acq_branches),
      .track_ce_drop             (track_ce_drop),
      .track_pwr_branch          (track_pwr_branch),
      .core_status               (core_status),
      .track_reg_status          (track_reg_status)
  );

endmodule
