// Tracking unit warm-path testbench: restore, keeper conversion, warm check, offset verification,
// and the TPS seed of a cold decode

module tb_sync_track_warm;
  import msh_pkg::*;

  localparam int WATCHDOG_LOG2 = 12;
  localparam int MAX_CYCLES = 2_000_000;
  localparam real PI = 3.14159265358979;
  localparam int K_2K = 1705;
  localparam int CP_COUNT = 45;
  localparam int CP_BASE = 3;
  localparam int RATIO = 8'h30;
  localparam int TPS_COUNT = 17;
  localparam int TPS_BASE = 5;
  localparam int PRBS_POLY = 16'h002D;
  localparam int PRBS_SEED = 16'hACE1;

  logic clk = 1'b0;
  logic rst_n;
  msh_cfg_t cfg;
  logic pwr_track_warm_start;
  msh_retain_t pwr_track_retain;
  msh_keeper_t pwr_track_keeper;
  logic acq_track_done;
  logic acq_track_fail;
  msh_acq_result_t acq_track_result;
  logic track_acq_start;
  logic track_acq_warm_start;
  msh_acq_result_t track_acq_predicted;
  logic signed [WARM_GATE_W-1:0] track_acq_gate_first;
  logic signed [WARM_GATE_W-1:0] track_acq_gate_last;
  logic track_acq_abort;
  msh_carrier_t seq_all_carrier;
  logic seq_all_valid;
  logic seq_all_search;
  msh_sym_tag_t seq_all_tag;
  logic seq_all_sym_start;
  logic seq_all_sym_end;
  logic win_all_boundary;
  logic track_win_enable;
  logic track_win_load;
  logic [SAMPLE_CNT_W-1:0] track_win_start;
  logic track_win_count_load;
  logic [SYM_CNT_W-1:0] track_win_count;
  logic [WIN_POS_W-1:0] track_win_pos;
  logic [TPS_MAP_ADDR_W-1:0] track_map_tps_addr;
  logic [CAR_IDX_W-1:0] map_track_tps_data;
  /* verilator lint_off UNUSEDSIGNAL */
  msh_mode_e track_win_mode;
  msh_guard_e track_win_guard;
  msh_mode_e track_all_mode;
  msh_guard_e track_all_guard;
  msh_mode_e track_fft_mode;
  msh_mode_e track_seq_mode;
  msh_guard_e track_seq_guard;
  msh_status_t track_reg_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic track_tps_seed_valid;
  msh_carrier_t track_tps_seed_carrier;
  logic track_tps_seed_bit;
  logic track_tps_start;
  logic [CP_MAP_ADDR_W-1:0] track_map_cp_addr;
  logic [CAR_IDX_W-1:0] map_track_cp_data;
  logic track_seq_search;
  logic signed [INT_OFFSET_W-1:0] track_seq_offset;
  logic [1:0] track_seq_pilot_phase;
  logic signed [NCO_FREQ_W-1:0] track_cond_nco_freq;
  logic track_cond_nco_load;
  logic signed [RATE_W-1:0] track_rsmp_rate_corr;
  logic track_rsmp_rate_load;
  logic track_ft_warm;
  msh_rx_state_e track_all_state;
  msh_event_t track_reg_events;

  always #5 clk = !clk;

  msh_sync_track #(
      .WATCHDOG_LOG2(WATCHDOG_LOG2)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pwr_track_warm_start  (pwr_track_warm_start),
      .pwr_track_retain      (pwr_track_retain),
      .pwr_track_keeper      (pwr_track_keeper),
      .cfg                   (cfg),
      .acq_track_done        (acq_track_done),
      .acq_track_fail        (acq_track_fail),
      .acq_track_result      (acq_track_result),
      .track_acq_start       (track_acq_start),
      .track_acq_warm_start  (track_acq_warm_start),
      .track_acq_predicted   (track_acq_predicted),
      .track_acq_gate_first  (track_acq_gate_first),
      .track_acq_gate_last   (track_acq_gate_last),
      .track_acq_abort       (track_acq_abort),
      .seq_all_carrier       (seq_all_carrier),
      .seq_all_valid         (seq_all_valid),
      .seq_all_search        (seq_all_search),
      .seq_all_tag           (seq_all_tag),
      .seq_all_sym_start     (seq_all_sym_start),
      .seq_all_sym_end       (seq_all_sym_end),
      .win_all_boundary      (win_all_boundary),
      .win_all_tag           ('0),
      .track_win_enable      (track_win_enable),
      .track_win_load        (track_win_load),
      .track_win_start       (track_win_start),
      .track_win_count_load  (track_win_count_load),
      .track_win_count       (track_win_count),
      .track_win_pos         (track_win_pos),
      .track_win_mode        (track_win_mode),
      .track_win_guard       (track_win_guard),
      .tps_track_lock        (1'b0),
      .tps_track_sync_loss   (1'b0),
      .track_tps_start       (track_tps_start),
      .track_tps_seed_valid  (track_tps_seed_valid),
      .track_tps_seed_carrier(track_tps_seed_carrier),
      .track_tps_seed_bit    (track_tps_seed_bit),
      .track_map_cp_addr     (track_map_cp_addr),
      .map_track_cp_data     (map_track_cp_data),
      .track_map_tps_addr    (track_map_tps_addr),
      .map_track_tps_data    (map_track_tps_data),
      .track_all_mode        (track_all_mode),
      .track_all_guard       (track_all_guard),
      .track_fft_mode        (track_fft_mode),
      .track_seq_mode        (track_seq_mode),
      .track_seq_guard       (track_seq_guard),
      .track_seq_search      (track_seq_search),
      .track_seq_offset      (track_seq_offset),
      .track_seq_pilot_phase (track_seq_pilot_phase),
      .track_cond_nco_freq   (track_cond_nco_freq),
      .track_cond_nco_load   (track_cond_nco_load),
      .track_rsmp_rate_corr  (track_rsmp_rate_corr),
      .track_rsmp_rate_load  (track_rsmp_rate_load),
      .track_ft_warm         (track_ft_warm),
      .track_all_state       (track_all_state),
      .track_reg_status      (track_reg_status),
      .track_reg_events      (track_reg_events)
  );

  // Continual-pilot map, one clock read latency
  logic [CAR_IDX_W-1:0] cp_map[CP_MAP_DEPTH];
  bit cp_flag[K_2K];

  // static rural channel with the continual pilots in the weak parts of the band
  bit selective = 1'b0;
  real channel_gain[K_2K];
  real channel_angle[K_2K];

  always_ff @(posedge clk) begin
    map_track_cp_data <= cp_map[track_map_cp_addr];
  end

  // TPS list, one clock read latency
  logic [CAR_IDX_W-1:0] tps_map[TPS_MAP_DEPTH];
  int tps_list[TPS_COUNT];

  always_ff @(posedge clk) begin
    map_track_tps_data <= tps_map[track_map_tps_addr];
  end

  // Seed log
  int seed_count = 0;
  int seed_first_cycle = -1;
  int seed_last_cycle = -1;
  int seed_min_gap = 1000;
  int seed_re[TPS_COUNT];
  int seed_im[TPS_COUNT];
  int seed_bin[TPS_COUNT];
  int seed_index[TPS_COUNT];
  bit seed_prbs[TPS_COUNT];
  bit seed_last[TPS_COUNT];
  bit seed_bit_seen;

  always @(posedge clk) begin
    if (rst_n && track_tps_seed_valid) begin
      if (seed_count < TPS_COUNT) begin
        seed_re[seed_count] <= int'(track_tps_seed_carrier.iq.re);
        seed_im[seed_count] <= int'(track_tps_seed_carrier.iq.im);
        seed_bin[seed_count] <= int'(track_tps_seed_carrier.bin);
        seed_index[seed_count] <= int'(track_tps_seed_carrier.index);
        seed_prbs[seed_count] <= track_tps_seed_carrier.flags.prbs;
        seed_last[seed_count] <= track_tps_seed_carrier.flags.last;
      end
      if (seed_count == 0) seed_first_cycle <= cycle - t0;
      else if (cycle - t0 - seed_last_cycle < seed_min_gap)
        seed_min_gap <= cycle - t0 - seed_last_cycle;
      seed_last_cycle <= cycle - t0;
      seed_count <= seed_count + 1;
      if (track_tps_seed_carrier.flags.last) seed_bit_seen <= track_tps_seed_bit;
    end
  end

  // Pulse log, in clocks from the warm start
  int cycle = 0;
  int t0 = 0;
  int errors = 0;
  int checks = 0;
  int warm_check_count = 0;
  int warm_check_cycle = -1;
  int acq_start_count = 0;
  int acq_abort_count = 0;
  int tps_start_count = 0;
  int tps_start_cycle = -1;
  int warm_fail_count = 0;
  int win_load_count = 0;
  int win_load_cycle = -1;
  int count_load_count = 0;
  int count_load_cycle = -1;
  int nco_load_count = 0;
  int nco_load_cycle = -1;
  int rate_load_count = 0;
  int rate_load_cycle = -1;
  int track_cycle = -1;
  int done_cycle = -1;
  logic signed [NCO_FREQ_W-1:0] nco_word_now;
  logic signed [RATE_W-1:0] rate_corr_now;
  logic [SAMPLE_CNT_W-1:0] win_start_seen;
  logic [SYM_CNT_W-1:0] win_count_seen;
  logic [WIN_POS_W-1:0] win_pos_seen;
  msh_acq_result_t predicted_seen;
  int gate_first_seen;
  int gate_last_seen;
  int enable_cycle = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
    if (rst_n) begin
      if (track_acq_warm_start) begin
        warm_check_count <= warm_check_count + 1;
        warm_check_cycle <= cycle - t0;
        predicted_seen   <= track_acq_predicted;
        gate_first_seen  <= int'(track_acq_gate_first);
        gate_last_seen   <= int'(track_acq_gate_last);
      end
      if (track_acq_start) acq_start_count <= acq_start_count + 1;
      if (track_acq_abort) acq_abort_count <= acq_abort_count + 1;
      if (track_tps_start) begin
        tps_start_count <= tps_start_count + 1;
        tps_start_cycle <= cycle - t0;
      end
      if (track_reg_events.warm_fail) warm_fail_count <= warm_fail_count + 1;
      if (track_win_load) begin
        win_load_count <= win_load_count + 1;
        win_load_cycle <= cycle - t0;
        win_start_seen <= track_win_start;
      end
      if (track_win_count_load) begin
        count_load_count <= count_load_count + 1;
        count_load_cycle <= cycle - t0;
        win_count_seen   <= track_win_count;
        win_pos_seen     <= track_win_pos;
      end
      if (track_cond_nco_load) begin
        nco_load_count <= nco_load_count + 1;
        nco_load_cycle <= cycle - t0;
        nco_word_now   <= track_cond_nco_freq;
      end
      if (track_rsmp_rate_load) begin
        rate_load_count <= rate_load_count + 1;
        rate_load_cycle <= cycle - t0;
        rate_corr_now   <= track_rsmp_rate_corr;
      end
      if (track_all_state == RX_TRACK && track_cycle < 0) track_cycle <= cycle - t0;
      if (track_win_enable && enable_cycle < 0) enable_cycle <= cycle - t0;
    end
  end

  task automatic clear_log();
    warm_check_count = 0;
    warm_check_cycle = -1;
    acq_start_count = 0;
    acq_abort_count = 0;
    tps_start_count = 0;
    tps_start_cycle = -1;
    warm_fail_count = 0;
    win_load_count = 0;
    win_load_cycle = -1;
    count_load_count = 0;
    count_load_cycle = -1;
    nco_load_count = 0;
    nco_load_cycle = -1;
    rate_load_count = 0;
    rate_load_cycle = -1;
    track_cycle = -1;
    enable_cycle = -1;
  endtask

  task automatic check(input bit ok, input string message);
    checks++;
    if (!ok) begin
      $display("ERROR at %0t: %s", $time, message);
      errors++;
    end
  endtask

  // Expected values, from the rules of doc/tracking.rst
  function automatic int bandwidth_mhz(input msh_bandwidth_e bandwidth);
    return 8 - int'(bandwidth);
  endfunction

  function automatic int lag_samples(input msh_bandwidth_e bandwidth);
    return 1 + (61 * bandwidth_mhz(bandwidth)) / 112;
  endfunction

  function automatic int guard_length(input msh_mode_e mode, input msh_guard_e guard);
    return (1 << fft_log2(mode)) >> (5 - int'(guard));
  endfunction

  typedef struct {
    int start;
    int check_count;
    int gate_first;
    int gate_last;
  } prediction_t;

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic prediction_t predict(
      input msh_mode_e mode, input msh_guard_e guard, input msh_bandwidth_e bandwidth,
      input msh_ft_profile_t profile, input int sym_count, input int samples_to_boundary);
    prediction_t p;
    int guard_start;
    int n;
    int ng;
    n  = 1 << fft_log2(mode);
    ng = guard_length(mode, guard);
    // gate: the profile plus 3 samples of drift, one of noise, clipped at a first path on the
    // window start and ending 32 samples before the guard's end; without a profile the guard
    if (profile.valid) begin
      p.gate_first = max_int(int'(profile.first) - 3, 0) - 1;
      p.gate_last  = min_int(int'(profile.first) + int'(profile.spread) + 4, ng - 32);
    end else begin
      p.gate_first = -1;
      p.gate_last  = ng - 32;
    end
    // first sample after the keeper's boundary
    guard_start = samples_to_boundary - lag_samples(bandwidth) + 1;
    if (guard_start < 12) begin
      p.start = guard_start + ng + n + ng;
      p.check_count = (sym_count + 2) % SYM_MOD;
    end else begin
      p.start = guard_start + ng;
      p.check_count = (sym_count + 1) % SYM_MOD;
    end
    return p;
  endfunction

  // NCO word of a fractional offset in carrier spacings, 2^24 turns per ADC sample
  function automatic real nco_word_of(input real carriers, input msh_bandwidth_e bandwidth,
                                      input msh_mode_e mode);
    return carriers * real'(bandwidth_mhz(bandwidth)) * 16777216.0 / 14.0 /
        real'(1 << fft_log2(mode));
  endfunction

  // Tracked walk of the carrier stream: the retained offset m and the true one differ by delta,
  // so transmitted carrier k sits at walk index k + delta
  int pilot_phase_deg[K_2K];
  bit tps_flag[K_2K];
  int walk_re[K_2K];
  int walk_im[K_2K];

  task automatic play_walk(input int count, input int win_pos, input int delta, input real common,
                           input bit scrambled, input int reset_after = -1);
    @(negedge clk);
    seq_all_tag = '0;
    seq_all_tag.count = SYM_CNT_W'(count);
    seq_all_tag.win_pos = WIN_POS_W'(win_pos);
    seq_all_search = track_seq_search;
    seq_all_sym_start = 1'b1;
    @(negedge clk);
    seq_all_sym_start = 1'b0;
    repeat (6) @(negedge clk);
    for (int j = 0; j < K_2K; j++) begin
      int  k;
      real angle;
      real amplitude;
      k = j - delta;
      if (j == reset_after) begin
        // reset in mid-walk, then a stray carrier and framing in the first clock after it
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        check(
            track_all_state == RX_IDLE && !track_win_enable && track_seq_search
              && !track_acq_warm_start && !track_win_load && !track_tps_seed_valid,
            "outputs not at rest in reset");
        clear_log();
        rst_n = 1'b1;
        t0 = cycle;
        seq_all_sym_start = 1'b1;
        seq_all_valid = 1'b1;
        @(negedge clk);
        seq_all_sym_start = 1'b0;
        seq_all_valid = 1'b0;
        return;
      end
      if (k >= 0 && k < K_2K && cp_flag[k]) begin
        angle = 2.0 * PI * real'(pilot_phase_deg[k]) / 360.0 + common;
        if (scrambled) angle = 2.0 * PI * real'($urandom_range(0, 359)) / 360.0;
        amplitude = 256.0 * 4.0 / 3.0;
      end else begin
        angle = 2.0 * PI * (real'($urandom_range(0, 3)) + 0.5) / 4.0;
        amplitude = 256.0;
      end
      if (selective && k >= 0 && k < K_2K) begin
        amplitude = amplitude * 0.5 * real'(1 << CE_W) / 4096.0 * channel_gain[k];
        angle = angle + channel_angle[k];
      end
      seq_all_valid = 1'b1;
      seq_all_carrier = '0;
      seq_all_carrier.index = CAR_IDX_W'(j);
      seq_all_carrier.bin = (BIN_W + 1)'(j - (K_2K - 1) / 2 + int'(track_seq_offset));
      seq_all_carrier.iq.re = CE_W'(int'($floor(amplitude * $cos(angle) + 0.5)));
      seq_all_carrier.iq.im = CE_W'(int'($floor(amplitude * $sin(angle) + 0.5)));
      seq_all_carrier.flags.continual = k >= 0 && k < K_2K && cp_flag[k];
      @(negedge clk);
      seq_all_valid = 1'b0;
      @(negedge clk);
    end
    @(negedge clk);
    seq_all_sym_end = 1'b1;
    @(negedge clk);
    seq_all_sym_end = 1'b0;
  endtask

  // Carrier response of paths at 0 to 0.5 us (2K, 8 MHz), unit mean power over the band
  task automatic set_selective_channel();
    real delay_us[6] = '{0.0, 0.1, 0.2, 0.3, 0.4, 0.5};
    real gain_re[6] = '{-0.374, 0.752, -0.419, 0.041, 0.030, 0.092};
    real gain_im[6] = '{-0.163, 0.034, 0.169, -0.213, 0.083, -0.011};
    real re[K_2K];
    real im[K_2K];
    real power;
    power = 0.0;
    for (int k = 0; k < K_2K; k++) begin
      real turns;
      re[k] = 0.0;
      im[k] = 0.0;
      for (int p = 0; p < 6; p++) begin
        turns = -real'(k - (K_2K - 1) / 2) * delay_us[p] / 224.0;
        re[k] += gain_re[p] * $cos(2.0 * PI * turns) - gain_im[p] * $sin(2.0 * PI * turns);
        im[k] += gain_re[p] * $sin(2.0 * PI * turns) + gain_im[p] * $cos(2.0 * PI * turns);
      end
      power += re[k] * re[k] + im[k] * im[k];
    end
    power = power / real'(K_2K);
    for (int k = 0; k < K_2K; k++) begin
      channel_gain[k]  = $sqrt((re[k] * re[k] + im[k] * im[k]) / power);
      channel_angle[k] = $atan2(im[k], re[k]);
    end
  endtask

  // Search walk of K + 128 bins at true offset m: raw symbols grow by the offset's phase step
  // 2 pi m Ng / N per symbol, TPS carriers flip with their differential bit. The level follows
  // the carrier width, so the 8-bit store sees the same values at every width; at a fixed level
  // the store of CE_W 14 keeps 4 or 5 LSB and the ratio test passes or fails with the draw.
  task automatic play_search_walk(input int count, input int offset, input int symbol,
                                  input real step, input bit tps_bit);
    @(negedge clk);
    seq_all_tag = '0;
    seq_all_tag.count = SYM_CNT_W'(count);
    seq_all_search = 1'b1;
    seq_all_sym_start = 1'b1;
    @(negedge clk);
    seq_all_sym_start = 1'b0;
    repeat (6) @(negedge clk);
    for (int j = 0; j < K_2K + 128; j++) begin
      int  k;
      real angle;
      real amplitude;
      k = j - 64 - offset;
      amplitude = 256.0 * real'(1 << CE_W) / 4096.0;
      angle = 2.0 * PI * (real'($urandom_range(0, 3)) + 0.5) / 4.0;
      if (k >= 0 && k < K_2K && cp_flag[k]) begin
        amplitude = amplitude * 4.0 / 3.0;
        angle = 2.0 * PI * real'(pilot_phase_deg[k]) / 360.0 + step * real'(symbol);
      end else if (k >= 0 && k < K_2K && tps_flag[k]) begin
        angle = 2.0 * PI * real'(pilot_phase_deg[k]) / 360.0 + step * real'(symbol)
            + ((symbol == 1 && tps_bit) ? PI : 0.0);
      end else if (k < 0 || k >= K_2K) begin
        amplitude = 0.0;
      end
      seq_all_valid = 1'b1;
      seq_all_carrier = '0;
      seq_all_carrier.index = CAR_IDX_W'(j);
      seq_all_carrier.bin = (BIN_W + 1)'(j - (K_2K - 1) / 2 - 64);
      seq_all_carrier.iq.re = CE_W'(int'($floor(amplitude * $cos(angle) + 0.5)));
      seq_all_carrier.iq.im = CE_W'(int'($floor(amplitude * $sin(angle) + 0.5)));
      if (symbol == 1 && k >= 0 && k < K_2K) begin
        walk_re[k] = int'(seq_all_carrier.iq.re);
        walk_im[k] = int'(seq_all_carrier.iq.im);
      end
      @(negedge clk);
      seq_all_valid = 1'b0;
      @(negedge clk);
    end
    @(negedge clk);
    seq_all_sym_end = 1'b1;
    @(negedge clk);
    seq_all_sym_end = 1'b0;
  endtask

  task automatic pulse_boundary();
    @(negedge clk);
    win_all_boundary = 1'b1;
    @(negedge clk);
    win_all_boundary = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // Reset, then the warm start in the first clock out of reset, as the top gives it
  task automatic warm_wake(input msh_retain_t retain, input msh_keeper_t keeper);
    @(negedge clk);
    rst_n = 1'b0;
    pwr_track_retain = retain;
    pwr_track_keeper = keeper;
    repeat (3) @(negedge clk);
    clear_log();
    rst_n = 1'b1;
    pwr_track_warm_start = 1'b1;
    t0 = cycle;
    @(negedge clk);
    pwr_track_warm_start = 1'b0;
  endtask

  task automatic wait_warm_check();
    int waited = 0;
    while (warm_check_count == 0 && waited < 100) begin
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic answer_done(input msh_acq_result_t result, input bit at_expiry);
    if (at_expiry) begin
      while (!dut.u_state.watchdog_expired) @(negedge clk);
    end else begin
      repeat (200) @(negedge clk);
    end
    acq_track_result = result;
    acq_track_done = 1'b1;
    done_cycle = cycle - t0;
    @(negedge clk);
    acq_track_done   = 1'b0;
    acq_track_result = '0;
    repeat (40) @(negedge clk);
  endtask

  task automatic answer_fail();
    repeat (200) @(negedge clk);
    acq_track_fail = 1'b1;
    @(negedge clk);
    acq_track_fail = 1'b0;
    repeat (10) @(negedge clk);
  endtask

  task automatic expect_cold_fallback(input string name);
    repeat (10) @(negedge clk);
    check(warm_fail_count == 1, $sformatf("%s: %0d warm_fail events, want 1", name, warm_fail_count
          ));
    check(acq_start_count == 1 && track_all_state == RX_ACQUIRE, $sformatf(
          "%s: %0d cold starts, state %0d, want one start in ACQUIRE",
          name,
          acq_start_count,
          track_all_state
          ));
    check(tps_start_count == 1, $sformatf("%s: %0d TPS starts, want 1", name, tps_start_count));
    check(!track_ft_warm, $sformatf("%s: fine timing still told of a warm wake", name));
    check(!track_win_enable && track_seq_search, $sformatf(
          "%s: window enable %b, search walks %b after the fallback",
          name,
          track_win_enable,
          track_seq_search
          ));
  endtask

  function automatic msh_ft_profile_t profile_of(input bit valid, input int first,
                                                 input int spread);
    msh_ft_profile_t profile;
    profile.valid  = valid;
    profile.first  = FT_PATH_W'(first);
    profile.spread = FT_PATH_W'(spread);
    return profile;
  endfunction

  // One warm wake: restore, prediction, gate and window of W+2, and the check's answer (0 a pass
  // with the peak that many samples after the predicted symbol end, 1 a failure, 2 none, 3 a pass
  // given in the clock in which the watchdog expires)
  task automatic warm_case(input string name, input msh_mode_e mode, input msh_guard_e guard,
                           input msh_bandwidth_e bandwidth, input msh_ft_profile_t profile,
                           input int sym_count, input int samples_to_boundary, input int offset,
                           input int win_pos, input int answer, input int peak, input real residual,
                           output prediction_t p);
    msh_retain_t retain;
    msh_keeper_t keeper;
    msh_acq_result_t result;
    int n;
    int ng;
    real expected_word;
    n = 1 << fft_log2(mode);
    ng = guard_length(mode, guard);
    cfg.bandwidth = bandwidth;
    cfg.ft_margin = SAMPLE_CNT_W'(5);
    retain = '0;
    retain.valid = 1'b1;
    retain.nco_freq = NCO_FREQ_W'(-3217);
    retain.rate_corr = RATE_W'(93_501);
    retain.mode = mode;
    retain.guard = guard;
    retain.int_offset = INT_OFFSET_W'(offset);
    retain.pilot_phase = 2'd2;
    retain.win_pos = WIN_POS_W'(win_pos);
    retain.ft_profile = profile;
    keeper.sym_count = SYM_CNT_W'(sym_count);
    keeper.samples_to_boundary = SAMPLE_CNT_W'(samples_to_boundary);
    p = predict(mode, guard, bandwidth, profile, sym_count, samples_to_boundary);
    warm_wake(retain, keeper);
    wait_warm_check();
    repeat (60) @(negedge clk);

    // restore
    check(track_all_state == RX_WARM_CHECK, $sformatf(
          "%s: state %0d after the warm start", name, track_all_state));
    check(
        warm_check_count == 1 && predicted_seen.mode == mode && predicted_seen.guard == guard
          && int'(predicted_seen.symbol_start) == p.start && gate_first_seen == p.gate_first
          && gate_last_seen == p.gate_last,
        $sformatf(
        "%s: %0d warm checks, predicted start %0d gate %0d..%0d, want %0d gate %0d..%0d",
        name,
        warm_check_count,
        predicted_seen.symbol_start,
        gate_first_seen,
        gate_last_seen,
        p.start,
        p.gate_first,
        p.gate_last
        ));
    check(nco_load_count == 1 && nco_word_now == retain.nco_freq, $sformatf(
          "%s: %0d NCO loads, word %0d, want the retained %0d",
          name,
          nco_load_count,
          nco_word_now,
          retain.nco_freq
          ));
    check(rate_load_count == 1 && rate_corr_now == retain.rate_corr, $sformatf(
          "%s: %0d rate loads, correction %0d, want the retained %0d",
          name,
          rate_load_count,
          rate_corr_now,
          retain.rate_corr
          ));
    check(
        track_seq_offset == retain.int_offset && track_seq_pilot_phase == retain.pilot_phase
          && track_all_mode == mode && track_all_guard == guard,
        $sformatf(
        "%s: offset %0d phase %0d mode %0d guard %0d not restored",
        name,
        track_seq_offset,
        track_seq_pilot_phase,
        track_all_mode,
        track_all_guard
        ));

    // window of W+2 on the keeper's grid, loaded with its count and position in the clock after
    // the check's request, before any answer
    check(
        win_load_count == 1 && count_load_count == 1 && win_load_cycle == count_load_cycle
          && win_load_cycle == warm_check_cycle + 1 && enable_cycle == win_load_cycle,
        $sformatf(
        "%s: %0d window loads at +%0d, %0d count loads at +%0d, enable at +%0d, check at +%0d",
        name,
        win_load_count,
        win_load_cycle,
        count_load_count,
        count_load_cycle,
        enable_cycle,
        warm_check_cycle
        ));
    check(
        int'(win_start_seen) == p.start + n + ng && int'(win_count_seen)
          == (p.check_count + 1) % SYM_MOD && int'(win_pos_seen) == win_pos,
        $sformatf(
        "%s: window start %0d count %0d pos %0d, want %0d %0d %0d",
        name,
        win_start_seen,
        win_count_seen,
        win_pos_seen,
        p.start + n + ng,
        (p.check_count + 1) % SYM_MOD,
        win_pos
        ));
    check(track_win_enable && track_seq_search && acq_start_count == 0 && tps_start_count == 0,
          $sformatf(
          "%s: window enable %b, search walks %b, %0d cold starts, %0d TPS starts in the check",
          name,
          track_win_enable,
          track_seq_search,
          acq_start_count,
          tps_start_count
          ));
    $display(
        "%s: restore NCO at +%0d, rate at +%0d, check and window at +%0d clocks, predicted %0d, gate %0d..%0d",
        name, nco_load_cycle, rate_load_cycle, warm_check_cycle, p.start, p.gate_first,
        p.gate_last);

    // answer per the acquisition's contract
    case (answer)
      0, 3: begin
        result = '0;
        result.mode = mode;
        result.guard = guard;
        result.symbol_start = SAMPLE_CNT_W'(p.start + n + ng + peak);
        result.frac_cfo = PHASE_W'(int'($floor(residual * 65536.0 + 0.5)));
        result.quality = 16'h4000;
        nco_load_count = 0;
        win_load_count = 0;
        answer_done(result, answer == 3);
        check(warm_fail_count == 0, $sformatf(
              "%s: %0d warm_fail events, want none", name, warm_fail_count));
        expected_word = real'(retain.nco_freq) + nco_word_of(residual, bandwidth, mode);
        check(
            win_load_count == 0 && track_win_enable && track_all_state == RX_VERIFY
              && !track_seq_search,
            $sformatf(
            "%s: %0d window loads, enable %b state %0d search walks %b after the check",
            name,
            win_load_count,
            track_win_enable,
            track_all_state,
            track_seq_search
            ));
        check(
            nco_load_count == 1 && real'(nco_word_now) - expected_word <= 1.0
              && expected_word - real'(nco_word_now) <= 1.0,
            $sformatf(
            "%s: %0d NCO loads, word %0d, want %f within 1",
            name,
            nco_load_count,
            nco_word_now,
            expected_word
            ));
        $display("%s: NCO %0d clocks after done", name, nco_load_cycle - done_cycle);
      end
      1: begin
        answer_fail();
        expect_cold_fallback(name);
      end
      default: begin
        // no answer: the watchdog aborts the check
        repeat ((1 << WATCHDOG_LOG2) + 50) @(negedge clk);
        check(acq_abort_count == 1, $sformatf("%s: %0d aborts, want 1", name, acq_abort_count));
        expect_cold_fallback(name);
      end
    endcase
  endtask

  // Verification on W+2 and W+3 of a case that passed its check
  task automatic verify_walks(input string name, input prediction_t p, input int win_pos,
                              input int delta, input bit scrambled, input bit expect_pass);
    int count;
    int walk_end;
    count = (p.check_count + 1) % SYM_MOD;
    tps_start_count = 0;
    pulse_boundary();
    play_walk(count, win_pos, delta, 0.3, scrambled);
    pulse_boundary();
    play_walk((count + 1) % SYM_MOD, win_pos, delta, 0.3 + 2.0 * PI * 0.17, scrambled);
    walk_end = cycle - t0;
    repeat (600) @(negedge clk);
    if (expect_pass) begin
      check(
          track_all_state == RX_TRACK && warm_fail_count == 0 && tps_start_count == 0
            && acq_start_count == 0 && !track_seq_search && track_ft_warm,
          $sformatf(
          "%s: state %0d, %0d warm_fail, %0d TPS starts, %0d cold starts, warm flag %b after W+3",
          name,
          track_all_state,
          warm_fail_count,
          tps_start_count,
          acq_start_count,
          track_ft_warm
          ));
      $display("%s: verified, tracking %0d clocks after the W+3 walk", name,
               track_cycle - walk_end);
    end else begin
      expect_cold_fallback(name);
    end
  endtask

  // Verification whose result meets the eighth boundary since the check passed. Seven
  // boundaries come first, then W+2 and W+3 back to back. With early clear, the eighth boundary
  // comes in the clock in which the state machine takes the passing result, and the result wins:
  // TRACK, no warm_fail, no TPS start, the window enable never low. With early set, it comes one
  // clock before, in the clock the search answers, and the stall wins: a clean fallback.
  task automatic verify_race(input string name, input prediction_t p, input int win_pos,
                             input bit early);
    int count;
    int waited;
    int enable_low;
    count = (p.check_count + 1) % SYM_MOD;
    tps_start_count = 0;
    repeat (7) pulse_boundary();
    play_walk(count, win_pos, 0, 0.3, 1'b0);
    play_walk((count + 1) % SYM_MOD, win_pos, 0, 0.3 + 2.0 * PI * 0.17, 1'b0);
    waited = 0;
    while (!(early ? dut.search_done : dut.search_done_q) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 20000, $sformatf("%s: no verification result", name));
    $display("%s: result %0d clocks after W+3, search symbols %0d", name, waited,
             dut.u_state.search_symbols_q);
    win_all_boundary = 1'b1;
    @(negedge clk);
    win_all_boundary = 1'b0;
    if (early) begin
      expect_cold_fallback(name);
      check(!dut.search_busy, $sformatf("%s: search engine still busy after the fallback", name));
    end else begin
      enable_low = 0;
      repeat (20) begin
        if (!track_win_enable) enable_low++;
        @(negedge clk);
      end
      $display("%s: state %0d, %0d warm_fail, %0d TPS starts, window enable low %0d clocks", name,
               track_all_state, warm_fail_count, tps_start_count, enable_low);
      check(
          track_all_state == RX_TRACK && warm_fail_count == 0 && tps_start_count == 0
            && enable_low == 0 && !dut.search_busy && !track_seq_search,
          $sformatf("%s: verified offset not taken alone at the last boundary", name));
    end
  endtask

  // Store value: rounded half up after the right shift to 8 bits, saturated
  function automatic int store_value(input int value);
    int rounded;
    rounded = (value + (1 << (CE_W - 9))) >>> (CE_W - 8);
    if (rounded > 127) rounded = 127;
    if (rounded < -128) rounded = -128;
    return rounded;
  endfunction

  // Cold start with a TPS seed: the decode starts at A+1 from the search store
  task automatic seed_case(input string name, input msh_guard_e guard, input int offset,
                           input bit tps_bit);
    msh_acq_result_t result;
    int ng_turns;
    int phase32;
    real step;
    int prbs;
    int position;
    int search_end;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    clear_log();
    seed_count = 0;
    seed_min_gap = 1000;
    rst_n = 1'b1;
    t0 = cycle;
    repeat (20) @(negedge clk);
    check(acq_start_count == 1 && track_all_state == RX_ACQUIRE, $sformatf("%s: no cold start", name
          ));
    result = '0;
    result.mode = MODE_2K;
    result.guard = guard;
    result.symbol_start = SAMPLE_CNT_W'(5000);
    answer_done(result, 1'b0);
    pulse_boundary();
    // one offset step per symbol, m Ng / N turns
    ng_turns = 1 << int'(guard);
    phase32  = (offset * ng_turns) % 32;
    if (phase32 < 0) phase32 += 32;
    step = 2.0 * PI * real'(phase32) / 32.0;
    play_search_walk(40, offset, 0, step, tps_bit);
    pulse_boundary();
    play_search_walk(41, offset, 1, step, tps_bit);
    search_end = cycle - t0;
    repeat (6000) @(negedge clk);
    check(track_all_state == RX_TRACK && int'(track_seq_offset) == offset, $sformatf(
          "%s: state %0d offset %0d after the search, want tracking at %0d",
          name,
          track_all_state,
          track_seq_offset,
          offset
          ));
    check(tps_start_count == 1 && seed_first_cycle > tps_start_cycle, $sformatf(
          "%s: %0d TPS starts at %0d, first seed at %0d",
          name,
          tps_start_count,
          tps_start_cycle,
          seed_first_cycle
          ));
    check(seed_count == TPS_COUNT && seed_min_gap >= 2, $sformatf(
          "%s: %0d seed carriers, closest %0d clocks apart, want %0d at least 2 apart",
          name,
          seed_count,
          seed_min_gap,
          TPS_COUNT
          ));
    // expected values: list order, PRBS bit, value of A+1 turned on by one offset step
    prbs = PRBS_SEED;
    position = 0;
    for (int i = 0; i < TPS_COUNT && i < seed_count; i++) begin
      real want_re;
      real want_im;
      int  value_re;
      int  value_im;
      int  scale;
      while (position < tps_list[i]) begin
        prbs = {^(prbs[15:0] & PRBS_POLY), prbs[15:1]};
        position++;
      end
      value_re = store_value(walk_re[tps_list[i]]);
      value_im = store_value(walk_im[tps_list[i]]);
      scale = 1 << (CE_W - 8);
      want_re = real'(scale) * (real'(value_re) * $cos(step) - real'(value_im) * $sin(step));
      want_im = real'(scale) * (real'(value_re) * $sin(step) + real'(value_im) * $cos(step));
      check(
          seed_index[i] == tps_list[i] && seed_bin[i] == tps_list[i] - (K_2K - 1) / 2 + offset
            && seed_prbs[i] == prbs[0] && seed_last[i] == (i == TPS_COUNT - 1)
            && real'(seed_re[i]) - want_re <= 1.5 && want_re - real'(seed_re[i]) <= 1.5
            && real'(seed_im[i]) - want_im <= 1.5 && want_im - real'(seed_im[i]) <= 1.5,
          $sformatf(
          "%s: seed %0d carrier %0d bin %0d prbs %b last %b value %0d %0d, want %0d %0d %b %b %f %f",
          name,
          i,
          seed_index[i],
          seed_bin[i],
          seed_prbs[i],
          seed_last[i],
          seed_re[i],
          seed_im[i],
          tps_list[i],
          tps_list[i] - (K_2K - 1) / 2 + offset,
          prbs[0],
          i == TPS_COUNT - 1,
          want_re,
          want_im
          ));
    end
    check(seed_bit_seen == tps_bit, $sformatf(
          "%s: seed bit %b, want %b", name, seed_bit_seen, tps_bit));
    $display(
        "%s: TPS start %0d clocks after the A+1 walk, seed from +%0d to +%0d clocks, %0d apart at least",
        name, tps_start_cycle - search_end, seed_first_cycle - tps_start_cycle,
        seed_last_cycle - tps_start_cycle, seed_min_gap);
  endtask

  // Reset in the middle of W+2: the unit restarts cold, and the next warm wake passes
  task automatic reset_in_verify(input string name, input prediction_t p, input int win_pos);
    pulse_boundary();
    play_walk((p.check_count + 1) % SYM_MOD, win_pos, 0, 0.3, 1'b0, 700);
    repeat (20) @(negedge clk);
    check(
        acq_start_count == 1 && track_all_state == RX_ACQUIRE && warm_fail_count == 0
          && tps_start_count == 0,
        $sformatf(
        "%s: %0d cold starts, state %0d, %0d warm_fail, %0d TPS starts after the reset",
        name,
        acq_start_count,
        track_all_state,
        warm_fail_count,
        tps_start_count
        ));
    $display("%s: reset in the W+2 walk, cold start after it", name);
  endtask

  initial begin
    prediction_t p;
    msh_ft_profile_t urban;
    msh_ft_profile_t rural;
    msh_ft_profile_t none;
    // fine timing's reading of the urban and rural channels in 2K at 8 MHz
    urban = profile_of(1'b1, 6, 50);
    rural = profile_of(1'b1, 6, 9);
    none  = profile_of(1'b0, 0, 0);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cfg = '0;
    cfg.run = 1'b1;
    cfg.carriers_2k = CAR_IDX_W'(K_2K);
    cfg.cp_base_2k = CP_MAP_ADDR_W'(CP_BASE);
    cfg.cp_len_2k = (CP_MAP_ADDR_W + 1)'(CP_COUNT);
    cfg.search_span = 7'd64;
    cfg.search_ratio = 8'(RATIO);
    cfg.search_retries = 4'd2;
    cfg.carrier_kp_shift = 4'd2;
    cfg.carrier_ki_shift = 4'd3;
    cfg.sampling_kp_shift = 4'd2;
    cfg.sampling_ki_shift = 4'd3;
    cfg.lock_loss_count = 8'd3;
    pwr_track_warm_start = 1'b0;
    pwr_track_retain = '0;
    pwr_track_keeper = '0;
    acq_track_done = 1'b0;
    acq_track_fail = 1'b0;
    acq_track_result = '0;
    seq_all_carrier = '0;
    seq_all_valid = 1'b0;
    seq_all_search = 1'b1;
    seq_all_tag = '0;
    seq_all_sym_start = 1'b0;
    seq_all_sym_end = 1'b0;
    win_all_boundary = 1'b0;

    // continual pilots: both band edges and random positions between them
    for (int k = 0; k < K_2K; k++) begin
      cp_flag[k] = 1'b0;
      pilot_phase_deg[k] = $urandom_range(0, 359);
    end
    cp_flag[0] = 1'b1;
    cp_flag[K_2K-1] = 1'b1;
    for (int i = 2; i < CP_COUNT; i++) begin
      int k;
      do k = $urandom_range(1, K_2K - 2); while (cp_flag[k]);
      cp_flag[k] = 1'b1;
    end
    begin
      int i = 0;
      for (int k = 0; k < K_2K; k++) begin
        if (cp_flag[k]) begin
          cp_map[CP_BASE+i] = CAR_IDX_W'(k);
          i++;
        end
      end
    end
    // TPS carriers apart from the continual pilots, the last one near the top edge
    for (int k = 0; k < K_2K; k++) tps_flag[k] = 1'b0;
    tps_flag[K_2K-3] = 1'b1;
    for (int i = 1; i < TPS_COUNT; i++) begin
      int k;
      do k = $urandom_range(1, K_2K - 4); while (cp_flag[k] || tps_flag[k]);
      tps_flag[k] = 1'b1;
    end
    begin
      int i = 0;
      for (int k = 0; k < K_2K; k++) begin
        if (tps_flag[k]) begin
          tps_list[i] = k;
          tps_map[TPS_BASE+i] = CAR_IDX_W'(k);
          i++;
        end
      end
    end
    cfg.tps_base_2k = TPS_MAP_ADDR_W'(TPS_BASE);
    cfg.tps_len_2k  = (TPS_MAP_ADDR_W + 1)'(TPS_COUNT);
    cfg.prbs_poly   = 16'(PRBS_POLY);
    cfg.prbs_seed   = 16'(PRBS_SEED);
    repeat (3) @(negedge clk);

    // keeper conversion over bandwidths, modes, guards and the late case, and the gate from
    // profiles as fine timing reads the urban and rural channels, a long one, a first path near
    // the window start, a spread beyond the guard and none
    warm_case("convert_8mhz", MODE_2K, GUARD_1_32, BW_8MHZ, urban, 100, 1200, 5, 17, 1, 0, 0.0, p);
    warm_case("convert_7mhz", MODE_2K, GUARD_1_4, BW_7MHZ, rural, 271, 2000, -3, 0, 1, 0, 0.0, p);
    warm_case("convert_6mhz", MODE_8K, GUARD_1_8, BW_6MHZ, profile_of(1'b1, 40, 300), 3, 9000, 0, 9,
              1, 0, 0.0, p);
    warm_case("convert_5mhz", MODE_4K, GUARD_1_16, BW_5MHZ, none, 40, 4000, 1, 3, 1, 0, 0.0, p);
    warm_case("convert_late", MODE_2K, GUARD_1_32, BW_8MHZ, profile_of(1'b1, 2, 10), 270, 7, 2, 5,
              1, 0, 0.0, p);
    warm_case("convert_edge", MODE_2K, GUARD_1_32, BW_8MHZ, profile_of(1'b1, 3, 70), 271, 8, 2, 5,
              1, 0, 0.0, p);
    warm_case("convert_first", MODE_2K, GUARD_1_32, BW_8MHZ, none, 5, 1, 2, 5, 1, 0, 0.0, p);

    // no answer at all
    warm_case("check_timeout", MODE_2K, GUARD_1_32, BW_8MHZ, urban, 11, 1500, 4, 0, 2, 0, 0.0, p);

    // warm wake across the 272 wrap on the urban channel, a peak 12 samples after the symbol end
    // and a residual of 0.08 carrier, offset verified
    warm_case("warm_pass", MODE_2K, GUARD_1_32, BW_8MHZ, urban, 270, 1500, 5, 17, 0, 12, 0.08, p);
    verify_walks("warm_pass", p, 17, 0, 1'b0, 1'b1);

    // the rural channel with the peak early in its gate and a negative offset, and a wake
    // without a retained profile
    warm_case("warm_pass_neg", MODE_2K, GUARD_1_8, BW_7MHZ, rural, 93, 800, -20, 4, 0, 5, -0.1, p);
    verify_walks("warm_pass_neg", p, 4, 0, 1'b0, 1'b1);
    warm_case("warm_noprofile", MODE_2K, GUARD_1_32, BW_8MHZ, none, 94, 700, 3, 8, 0, 0, 0.1, p);
    verify_walks("warm_noprofile", p, 8, 0, 1'b0, 1'b1);

    // the retained offset verified on the selective rural channel
    set_selective_channel();
    warm_case("warm_selective", MODE_2K, GUARD_1_32, BW_8MHZ, rural, 95, 700, 2, 8, 0, 5, 0.0, p);
    selective = 1'b1;
    verify_walks("warm_selective", p, 8, 0, 1'b0, 1'b1);
    selective = 1'b0;

    // stale offsets: the carrier drifted by a whole spacing either way during sleep
    warm_case("stale_plus", MODE_2K, GUARD_1_32, BW_8MHZ, urban, 60, 1500, 7, 2, 0, 9, -0.2, p);
    verify_walks("stale_plus", p, 2, 1, 1'b0, 1'b0);
    warm_case("stale_minus", MODE_2K, GUARD_1_32, BW_8MHZ, urban, 61, 1500, -64, 2, 0, 8, 0.2, p);
    verify_walks("stale_minus", p, 2, -1, 1'b0, 1'b0);

    // no pilot correlation at all: an ambiguous verification
    warm_case("ambiguous", MODE_2K, GUARD_1_32, BW_8MHZ, urban, 62, 1500, 0, 2, 0, 10, 0.0, p);
    verify_walks("ambiguous", p, 2, 0, 1'b1, 1'b0);

    // reset during the verification, then a warm wake that passes
    warm_case("reset_verify", MODE_2K, GUARD_1_32, BW_8MHZ, urban, 200, 900, 3, 6, 0, 11, 0.0, p);
    reset_in_verify("reset_verify", p, 6);
    warm_case("after_reset", MODE_2K, GUARD_1_32, BW_8MHZ, urban, 201, 900, 3, 6, 0, 7, 0.0, p);
    verify_walks("after_reset", p, 6, 0, 1'b0, 1'b1);

    warm_case("verify_race", MODE_2K, GUARD_1_32, BW_8MHZ, urban, 120, 1500, 3, 6, 0, 9, 0.0, p);
    verify_race("verify_race", p, 6, 1'b0);
    warm_case("verify_race_early", MODE_2K, GUARD_1_32, BW_8MHZ, urban, 120, 1500, 3, 6, 0, 9, 0.0,
              p);
    verify_race("verify_race_early", p, 6, 1'b1);

    // a passing answer in the clock in which the check's watchdog expires
    warm_case("warm_at_watchdog", MODE_2K, GUARD_1_32, BW_8MHZ, urban, 95, 1500, 3, 6, 3, 9, 0.0,
              p);
    verify_walks("warm_at_watchdog", p, 6, 0, 1'b0, 1'b1);

    // TPS seed of cold decodes, with the offset's phase step at 21/32 and 1/4 turn
    seed_case("seed_m21", GUARD_1_32, 21, 1'b1);
    seed_case("seed_m-9", GUARD_1_8, -9, 1'b0);

    repeat (10) @(negedge clk);
    if (errors != 0) begin
      $error("warm path test FAILED: %0d of %0d checks", errors, checks);
    end else begin
      $display("warm path test PASSED: %0d checks", checks);
    end
    $finish;
  end

endmodule
