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
    input  logic                                 clk,
    input  logic                                 rst_n,
    // warm start: retained state and the keeper's next boundary
    input  logic                                 pwr_track_warm_start,
    // the gain and TPS fields are restored elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_retain_t                          pwr_track_retain,
    /* verilator lint_on UNUSEDSIGNAL */
    input  msh_keeper_t                          pwr_track_keeper,
    // tracking reads the run, search, loop, layout and nominal rate fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // acquisition
    input  logic                                 acq_track_done,
    input  logic                                 acq_track_fail,
    input  msh_acq_result_t                      acq_track_result,
    output logic                                 track_acq_start,
    output logic                                 track_acq_warm_start,
    output msh_acq_result_t                      track_acq_predicted,
    output logic signed     [   WARM_GATE_W-1:0] track_acq_gate_first,
    output logic signed     [   WARM_GATE_W-1:0] track_acq_gate_last,
    output logic                                 track_acq_abort,
    // carrier stream
    input  msh_carrier_t                         seq_all_carrier,
    input  logic                                 seq_all_valid,
    input  logic                                 seq_all_search,
    input  msh_sym_tag_t                         seq_all_tag,
    input  logic                                 seq_all_sym_start,
    input  logic                                 seq_all_sym_end,
    // symbol window
    input  logic                                 win_all_boundary,
    // the boundary alone marks symbol time here
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_sym_tag_t                         win_all_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 track_win_enable,
    output logic                                 track_win_load,
    output logic            [  SAMPLE_CNT_W-1:0] track_win_start,
    output logic                                 track_win_count_load,
    output logic            [     SYM_CNT_W-1:0] track_win_count,
    output logic            [     WIN_POS_W-1:0] track_win_pos,
    output msh_mode_e                            track_win_mode,
    output msh_guard_e                           track_win_guard,
    // TPS decoder
    input  logic                                 tps_track_lock,
    input  logic                                 tps_track_sync_loss,
    output logic                                 track_tps_start,
    output logic                                 track_tps_seed_valid,
    output msh_carrier_t                         track_tps_seed_carrier,
    output logic                                 track_tps_seed_bit,
    // continual-pilot and TPS lists
    output logic            [ CP_MAP_ADDR_W-1:0] track_map_cp_addr,
    input  logic            [     CAR_IDX_W-1:0] map_track_cp_data,
    output logic            [TPS_MAP_ADDR_W-1:0] track_map_tps_addr,
    input  logic            [     CAR_IDX_W-1:0] map_track_tps_data,
    // mode, FFT and sequencer
    output msh_mode_e                            track_all_mode,
    output msh_guard_e                           track_all_guard,
    output msh_mode_e                            track_fft_mode,
    output logic                                 track_fft_enable,
    output msh_mode_e                            track_seq_mode,
    output msh_guard_e                           track_seq_guard,
    output logic                                 track_seq_search,
    output logic signed     [  INT_OFFSET_W-1:0] track_seq_offset,
    output logic            [               1:0] track_seq_pilot_phase,
    // loops
    output logic signed     [    NCO_FREQ_W-1:0] track_cond_nco_freq,
    output logic                                 track_cond_nco_load,
    output logic signed     [        RATE_W-1:0] track_rsmp_rate_corr,
    output logic                                 track_rsmp_rate_load,
    // channel estimator and power controller
    output logic                                 track_ce_invalidate,
    output logic                                 track_ce_phase_valid,
    output logic signed     [       PHASE_W-1:0] track_ce_phase_step,
    output logic signed     [       PHASE_W-1:0] track_ce_phase_slope,
    output logic                                 track_pwr_locked,
    output logic            [        RATE_W-1:0] track_pwr_rate,
    // fine timing: warm wake in force
    output logic                                 track_ft_warm,
    // state, status and events
    output msh_rx_state_e                        track_all_state,
    output msh_status_t                          track_reg_status,
    output msh_event_t                           track_reg_events
);

  localparam int VALUE_W = 8;
  localparam int POWER_ACC_W = 28;
  localparam int BANK_ADDR_W = $clog2((SEARCH_BINS + 3) / 4);
  localparam int PRODUCT_W = 2 * VALUE_W + 1;
  localparam logic [1:0] STORE_PILOTS = 2'd3;

  msh_rx_state_e state_q;
  logic [WATCHDOG_LOG2:0] watchdog_q;
  logic watchdog_expired;
  logic tps_start_q;
  logic restart_q;
  logic [3:0] search_failures_q;
  logic [3:0] search_symbols_q;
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
  logic verify_pass;
  logic search_state;
  logic [CAR_IDX_W-1:0] mode_carriers;
  logic [TPS_MAP_ADDR_W-1:0] tps_base;
  logic [TPS_MAP_ADDR_W:0] tps_len;
  logic seed_abort;
  logic seed_store_rd;
  logic [BANK_ADDR_W-1:0] seed_store_addr;
  logic [1:0] seed_store_bank;
  logic [3:0][2*VALUE_W-1:0] store_seed_value;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic seed_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SAMPLE_CNT_W-1:0] warm_window_start;
  logic [SYM_CNT_W-1:0] warm_count;
  logic signed [NCO_FREQ_W-1:0] nco_base_q;
  logic signed [RATE_W-1:0] rate_base_q;
  logic signed [NCO_FREQ_W-1:0] loop_nco_word;
  logic loop_nco_load;
  logic signed [RATE_W-1:0] rate_corr;
  logic rate_load;
  logic win_enable_q;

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
  logic signed [PRODUCT_W-1:0] store_loop_product_re;
  logic signed [PRODUCT_W-1:0] store_loop_product_im;
  logic [PRODUCT_W-1:0] store_loop_power;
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
  logic acquire_fail;
  logic lock_lost;
  logic search_exhausted;
  logic search_stalled;
  logic set_timeout;

  assign run = cfg.run;
  assign watchdog_expired = watchdog_q[WATCHDOG_LOG2];
  assign acquire_done = (state_q == RX_ACQUIRE) && !restart_q && acq_track_done;
  assign acquire_fail = (state_q == RX_ACQUIRE) && !restart_q && !acq_track_done
      && (acq_track_fail || watchdog_expired);
  assign search_state = (state_q == RX_SEARCH) || (state_q == RX_VERIFY);
  assign search_stalled = search_state && win_all_boundary
      && (search_symbols_q == 4'(SEARCH_SYMBOL_LIMIT - 1));
  assign search_exhausted = (search_failures_q >= cfg.search_retries);
  assign set_timeout = (state_q == RX_SET) && !win_all_boundary && watchdog_expired;
  assign lock_lost = (state_q == RX_TRACK) && (loop_lock_loss || tps_track_sync_loss);

  // Warm path decisions: the check passed in its gate, and the search datapath found the retained
  // offset again
  assign warm_accept = (state_q == RX_WARM_CHECK) && warm_answer_q;
  assign verify_pass = search_success && (search_offset == track_seq_offset);
  assign warm_fail = run && (((state_q == RX_WARM_CHECK) && !warm_answer_q
      && (acq_track_fail || watchdog_expired))
      || ((state_q == RX_VERIFY) && ((search_done_q && !verify_pass) || search_stalled)));

  // Receiver state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RX_IDLE;
      restart_q <= 1'b0;
      search_failures_q <= '0;
      search_symbols_q <= '0;
    end else if (!run) begin
      state_q   <= RX_IDLE;
      restart_q <= 1'b0;
    end else begin
      restart_q <= 1'b0;
      case (state_q)
        RX_IDLE: begin
          if (pwr_track_warm_start) begin
            state_q <= RX_WARM_CHECK;
          end else begin
            state_q   <= RX_ACQUIRE;
            restart_q <= 1'b1;
          end
        end
        RX_WARM_CHECK: begin
          if (warm_accept) begin
            state_q <= RX_VERIFY;
            search_symbols_q <= '0;
          end else if (warm_fail) begin
            state_q   <= RX_ACQUIRE;
            restart_q <= 1'b1;
          end
        end
        RX_VERIFY: begin
          if (win_all_boundary) begin
            search_symbols_q <= search_symbols_q + 1'b1;
          end
          if (search_done_q && verify_pass) begin
            state_q <= RX_TRACK;
          end else if (warm_fail) begin
            state_q   <= RX_ACQUIRE;
            restart_q <= 1'b1;
          end
        end
        RX_ACQUIRE: begin
          if (acquire_done) begin
            state_q <= RX_SET;
          end else if (acquire_fail) begin
            restart_q <= 1'b1;
          end
        end
        RX_SET: begin
          if (win_all_boundary) begin
            state_q <= RX_SEARCH;
            search_failures_q <= '0;
            search_symbols_q <= '0;
          end else if (set_timeout) begin
            state_q   <= RX_ACQUIRE;
            restart_q <= 1'b1;
          end
        end
        RX_SEARCH: begin
          if (win_all_boundary) begin
            search_symbols_q <= search_symbols_q + 1'b1;
          end
          if (search_done_q && search_success) begin
            state_q <= RX_TRACK;
          end else if ((search_done_q && !search_success) || search_stalled) begin
            search_symbols_q <= '0;
            if (search_exhausted) begin
              state_q   <= RX_ACQUIRE;
              restart_q <= 1'b1;
            end else begin
              search_failures_q <= search_failures_q + 1'b1;
            end
          end
        end
        RX_TRACK: begin
          if (lock_lost) begin
            state_q   <= RX_ACQUIRE;
            restart_q <= 1'b1;
          end
        end
        default: begin
          state_q <= RX_IDLE;
        end
      endcase
    end
  end

  // Watchdog of acquisition, warm check and window set, restarted on every state change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_q <= '0;
    end else if (restart_q
        || !(state_q == RX_ACQUIRE || state_q == RX_SET || state_q == RX_WARM_CHECK)
        || ((state_q == RX_ACQUIRE || state_q == RX_WARM_CHECK) && acq_track_done)) begin
      watchdog_q <= '0;
    end else if (!watchdog_expired) begin
      watchdog_q <= watchdog_q + 1'b1;
    end
  end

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

  // TPS start: a cold decode begins with the search result, and a failed warm path drops the
  // resumed word at once. A verified warm path keeps the decoder running.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tps_start_q <= 1'b0;
    end else begin
      tps_start_q <= (state_q == RX_SEARCH) && search_done_q && search_success;
    end
  end

  assign track_tps_start = tps_start_q || warm_fail_q;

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
      track_win_pos   <= pwr_track_retain.win_pos;
    end
  end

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

  // Window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_win_enable <= 1'b0;
      track_win_load   <= 1'b0;
    end else begin
      // The enable rises with the load, which the window ignores while disabled
      track_win_enable <= run && (acquire_done || warm_window_load || warm_window_q
          || state_q == RX_SET || search_state || state_q == RX_TRACK) && !restart_q && !warm_fail;
      track_win_load <= acquire_done || warm_window_load;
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

  // Search, or verification of the retained offset on tracked walks
  assign search_start = run && ((state_q == RX_SET && win_all_boundary) || warm_accept
      || (state_q == RX_SEARCH && ((search_done_q && !search_success) || search_stalled)
      && !search_exhausted));
  assign search_clear = !run || restart_q || search_stalled || warm_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_done_q <= 1'b0;
    end else begin
      search_done_q <= search_done && search_state;
    end
  end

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
      .clk                  (clk),
      .rst_n                (rst_n),
      .store_mode           (store_mode),
      .seq_all_carrier      (seq_all_carrier),
      .seq_all_valid        (seq_all_valid),
      .seq_all_sym_start    (seq_all_sym_start),
      .scan_store_rd        (scan_store_rd),
      .scan_store_addr      (scan_store_addr),
      .store_scan_data      (store_scan_data),
      .store_scan_power     (store_scan_power),
      .seed_store_rd        (seed_store_rd),
      .seed_store_addr      (seed_store_addr),
      .seed_store_bank      (seed_store_bank),
      .store_seed_value     (store_seed_value),
      .store_loop_valid     (store_loop_valid),
      .store_loop_product_re(store_loop_product_re),
      .store_loop_product_im(store_loop_product_im),
      .store_loop_power     (store_loop_power),
      .store_loop_side      (store_loop_side)
  );

  // Carrier loop: NCO to zero for acquisition, to the fractional offset at set. After a warm wake
  // the loop runs on top of the retained NCO word from the warm check's residual offset on.
  assign loop_init = acquire_done || warm_accept || (restart_q && run);
  assign loop_init_cfo = acquire_done ? acq_track_result.frac_cfo
      : (warm_accept ? result_q.frac_cfo : '0);

  msh_sync_track_loop #(
      .PRODUCT_W(PRODUCT_W),
      .POWER_W  (PRODUCT_W)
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
      .seq_all_carrier      (seq_all_carrier),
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
      .loop_slope           (loop_slope)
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

  // Retained loop state: the NCO word and the rate correction at sleep are bases under the loops'
  // own outputs. A PI loop restarted on its last output as a base behaves as the restored loop,
  // so no integrator is retained.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_base_q <= '0;
    end else if (warm_begin) begin
      nco_base_q <= pwr_track_retain.nco_freq;
    end else if (restart_q) begin
      nco_base_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_base_q <= '0;
    end else if (warm_begin) begin
      rate_base_q <= pwr_track_retain.rate_corr;
    end else if (rate_clear) begin
      rate_base_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_cond_nco_freq  <= '0;
      track_cond_nco_load  <= 1'b0;
      track_rsmp_rate_corr <= '0;
      track_rsmp_rate_load <= 1'b0;
    end else begin
      track_cond_nco_load  <= loop_nco_load || warm_restore_q;
      track_rsmp_rate_load <= rate_load || warm_restore_q;
      if (loop_nco_load || warm_restore_q) begin
        track_cond_nco_freq <= nco_base_q + (loop_nco_load ? loop_nco_word : '0);
      end
      if (rate_load || warm_restore_q) begin
        track_rsmp_rate_corr <= rate_base_q + rate_corr;
      end
    end
  end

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
  assign track_pwr_locked = (state_q == RX_TRACK);
  assign track_pwr_rate   = cfg.rate_nominal + RATE_W'(track_rsmp_rate_corr);

  // Status
  always_comb begin
    track_reg_status = '0;
    track_reg_status.rx_state = state_q;
    track_reg_status.acq_done = result_valid_q;
    track_reg_status.search_done = (state_q == RX_TRACK);
    track_reg_status.track_lock = (state_q == RX_TRACK) && loop_locked;
    track_reg_status.tps_lock = tps_track_lock;
    track_reg_status.acq = result_q;
    track_reg_status.int_offset = track_seq_offset;
    track_reg_status.pilot_phase = track_seq_pilot_phase;
    track_reg_status.nco_freq = track_cond_nco_freq;
    track_reg_status.rate_corr = track_rsmp_rate_corr;
    track_reg_status.search_metric = search_metric;
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_reg_events <= '0;
    end else begin
      track_reg_events <= '0;
      track_reg_events.acq_done <= acquire_done;
      track_reg_events.acq_fail <= acquire_fail || set_timeout;
      track_reg_events.search_fail <= (state_q == RX_SEARCH)
          && ((search_done_q && !search_success) || search_stalled);
      track_reg_events.lock_loss <= lock_lost;
      track_reg_events.warm_fail <= warm_fail;
    end
  end

endmodule
