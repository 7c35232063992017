// Tracking unit. The receiver state machine runs the cold start: acquisition, window and NCO set
// from its result, integer offset and pilot phase search on the first two clean symbols, then
// tracking with the carrier loop until the lock is lost or the run bit drops. The search store,
// the offset scan and the carrier loop are submodules. The warm path and the sampling loop are
// not part of this build, so their outputs stay at rest.

module msh_sync_track
  import msh_pkg::*;
#(
    parameter int WATCHDOG_LOG2 = 22,
    parameter int SEARCH_SYMBOL_LIMIT = 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // tracking reads the run, search, loop and layout fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // acquisition
    input  logic                                acq_track_done,
    input  logic                                acq_track_fail,
    input  msh_acq_result_t                     acq_track_result,
    output logic                                track_acq_start,
    output logic                                track_acq_warm_start,
    output msh_acq_result_t                     track_acq_predicted,
    output logic                                track_acq_abort,
    // carrier stream
    input  msh_carrier_t                        seq_all_carrier,
    input  logic                                seq_all_valid,
    input  logic                                seq_all_search,
    input  msh_sym_tag_t                        seq_all_tag,
    input  logic                                seq_all_sym_start,
    input  logic                                seq_all_sym_end,
    // symbol window
    input  logic                                win_all_boundary,
    // the boundary alone marks symbol time here
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_sym_tag_t                        win_all_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                track_win_enable,
    output logic                                track_win_load,
    output logic            [ SAMPLE_CNT_W-1:0] track_win_start,
    output msh_mode_e                           track_win_mode,
    output msh_guard_e                          track_win_guard,
    // TPS decoder
    input  logic                                tps_track_lock,
    input  logic                                tps_track_sync_loss,
    // continual-pilot list
    output logic            [CP_MAP_ADDR_W-1:0] track_map_cp_addr,
    input  logic            [    CAR_IDX_W-1:0] map_track_cp_data,
    // mode, FFT and sequencer
    output msh_mode_e                           track_all_mode,
    output msh_guard_e                          track_all_guard,
    output msh_mode_e                           track_fft_mode,
    output msh_mode_e                           track_seq_mode,
    output msh_guard_e                          track_seq_guard,
    output logic                                track_seq_search,
    output logic signed     [ INT_OFFSET_W-1:0] track_seq_offset,
    output logic            [              1:0] track_seq_pilot_phase,
    // loops
    output logic signed     [   NCO_FREQ_W-1:0] track_cond_nco_freq,
    output logic                                track_cond_nco_load,
    output logic signed     [       RATE_W-1:0] track_rsmp_rate_corr,
    output logic                                track_rsmp_rate_load,
    // state, status and events
    output msh_rx_state_e                       track_all_state,
    output msh_status_t                         track_reg_status,
    output msh_event_t                          track_reg_events
);

  localparam int VALUE_W = 8;
  localparam int POWER_ACC_W = 28;
  localparam int BANK_ADDR_W = $clog2((SEARCH_BINS + 3) / 4);
  localparam int PRODUCT_W = 2 * VALUE_W + 1;
  localparam logic [1:0] STORE_PILOTS = 2'd3;

  msh_rx_state_e state_q;
  logic [WATCHDOG_LOG2:0] watchdog_q;
  logic watchdog_expired;
  logic restart_q;
  logic [3:0] search_failures_q;
  logic [3:0] search_symbols_q;
  msh_acq_result_t result_q;
  logic result_valid_q;
  logic search_done_q;
  logic pilots_q;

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
  assign search_stalled = (state_q == RX_SEARCH) && win_all_boundary
      && (search_symbols_q == 4'(SEARCH_SYMBOL_LIMIT - 1));
  assign search_exhausted = (search_failures_q >= cfg.search_retries);
  assign set_timeout = (state_q == RX_SET) && !win_all_boundary && watchdog_expired;
  assign lock_lost = (state_q == RX_TRACK) && (loop_lock_loss || tps_track_sync_loss);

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
          state_q   <= RX_ACQUIRE;
          restart_q <= 1'b1;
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

  // Watchdog of acquisition and window set, restarted on every state change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_q <= '0;
    end else if (restart_q || !(state_q == RX_ACQUIRE || state_q == RX_SET)
        || (state_q == RX_ACQUIRE && acq_track_done)) begin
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
      track_acq_abort <= (state_q == RX_ACQUIRE) && !restart_q
          && ((!run) || (watchdog_expired && !acq_track_fail && !acq_track_done));
    end
  end

  assign track_acq_warm_start = 1'b0;
  assign track_acq_predicted  = '0;

  // Acquisition result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
      result_valid_q <= 1'b0;
    end else if (acquire_done) begin
      result_q <= acq_track_result;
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
      track_win_enable <= run && (acquire_done || state_q == RX_SET || state_q == RX_SEARCH
          || state_q == RX_TRACK) && !restart_q;
      track_win_load <= acquire_done;
    end
  end

  // The cyclic-prefix peak sits later than the first path when echoes trail it, so A and A+1 of
  // the search would take intersymbol interference from the next symbol. We start the first
  // window Ng/8 early, and fine timing places it once tracking runs.
  assign win_backoff = SAMPLE_CNT_W'(1) << (fft_log2(result_q.mode) - 8 + int'(result_q.guard));
  assign track_win_start = result_q.symbol_start - win_backoff;
  assign track_win_mode = result_q.mode;
  assign track_win_guard = result_q.guard;
  assign track_all_mode = result_q.mode;
  assign track_all_guard = result_q.guard;
  assign track_fft_mode = result_q.mode;
  assign track_seq_mode = result_q.mode;
  assign track_seq_guard = result_q.guard;
  assign track_all_state = state_q;

  // Search
  assign search_start = run && ((state_q == RX_SET && win_all_boundary)
      || (state_q == RX_SEARCH && ((search_done_q && !search_success) || search_stalled)
      && !search_exhausted));
  assign search_clear = !run || restart_q || search_stalled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_done_q <= 1'b0;
    end else begin
      search_done_q <= search_done && state_q == RX_SEARCH;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_seq_search <= 1'b1;
      track_seq_offset <= '0;
      track_seq_pilot_phase <= '0;
    end else begin
      track_seq_search <= !(state_q == RX_TRACK && run && !lock_lost);
      if (state_q == RX_SEARCH && search_done_q && search_success) begin
        track_seq_offset <= search_offset;
        track_seq_pilot_phase <= search_pilot_phase;
      end
    end
  end

  always_comb begin
    case (result_q.mode)
      MODE_2K: begin
        cp_base = cfg.cp_base_2k;
        cp_len  = cfg.cp_len_2k;
      end
      MODE_4K: begin
        cp_base = cfg.cp_base_4k;
        cp_len  = cfg.cp_len_4k;
      end
      default: begin
        cp_base = cfg.cp_base_8k;
        cp_len  = cfg.cp_len_8k;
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
      .store_loop_valid     (store_loop_valid),
      .store_loop_product_re(store_loop_product_re),
      .store_loop_product_im(store_loop_product_im),
      .store_loop_power     (store_loop_power),
      .store_loop_side      (store_loop_side)
  );

  // Carrier loop: NCO to zero for acquisition, to the fractional offset at set
  assign loop_init = acquire_done || (restart_q && run);
  assign loop_init_cfo = acquire_done ? acq_track_result.frac_cfo : '0;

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
      .track_cond_nco_freq  (track_cond_nco_freq),
      .track_cond_nco_load  (track_cond_nco_load),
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
      .track_rsmp_rate_corr(track_rsmp_rate_corr),
      .track_rsmp_rate_load(track_rsmp_rate_load)
  );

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
    end
  end

endmodule
