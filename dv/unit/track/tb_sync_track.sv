// Tracking unit testbench: plays acquisition, window, sequencer stream and TPS from a script

module tb_sync_track;
  import msh_pkg::*;

  localparam int WATCHDOG_LOG2 = 12;
  localparam int MAX_CYCLES = 3_000_000;
  localparam real PI = 3.14159265358979;

  logic clk = 1'b0;
  logic rst_n;
  msh_cfg_t cfg;
  logic acq_track_done;
  logic acq_track_fail;
  msh_acq_result_t acq_track_result;
  logic track_acq_start;
  logic track_acq_warm_start;
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WARM_GATE_W-1:0] track_acq_gate_first;
  logic signed [WARM_GATE_W-1:0] track_acq_gate_last;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDSIGNAL */
  msh_acq_result_t track_acq_predicted;
  logic track_acq_abort;
  msh_carrier_t [ANTENNAS-1:0] seq_all_carrier;
  logic seq_all_valid;
  logic seq_all_search;
  msh_sym_tag_t seq_all_tag;
  logic seq_all_sym_start;
  logic seq_all_sym_end;
  logic win_all_boundary;
  msh_sym_tag_t win_all_tag;
  logic track_win_enable;
  logic track_win_load;
  logic [SAMPLE_CNT_W-1:0] track_win_start;
  /* verilator lint_off UNUSEDSIGNAL */
  logic track_win_count_load;
  logic [SYM_CNT_W-1:0] track_win_count;
  logic [WIN_POS_W-1:0] track_win_pos;
  logic track_tps_start;
  logic track_tps_seed_valid;
  msh_carrier_t [ANTENNAS-1:0] track_tps_seed_carrier;
  logic track_tps_seed_bit;
  logic track_reg_attempt;
  msh_branch_mask_t track_seq_capture;
  msh_weight_t [ANTENNAS-1:0] track_seq_roots;
  msh_branch_mask_t track_acq_branches;
  msh_branch_mask_t track_ce_drop;
  msh_branch_retain_t track_pwr_branch;
  /* verilator lint_on UNUSEDSIGNAL */
  msh_branch_state_t [ANTENNAS-1:0] track_all_branch;
  msh_weight_t [ANTENNAS-1:0] track_seq_weights;
  msh_branch_mask_t participants;
  msh_mode_e track_win_mode;
  msh_guard_e track_win_guard;
  logic tps_track_lock;
  logic tps_track_sync_loss;
  logic [CP_MAP_ADDR_W-1:0] track_map_cp_addr;
  logic [CAR_IDX_W-1:0] map_track_cp_data;
  msh_mode_e track_all_mode;
  msh_guard_e track_all_guard;
  msh_mode_e track_fft_mode;
  logic track_fft_enable;
  logic track_ft_enable;
  msh_mode_e track_seq_mode;
  msh_guard_e track_seq_guard;
  logic track_seq_search;
  logic signed [INT_OFFSET_W-1:0] track_seq_offset;
  logic [1:0] track_seq_pilot_phase;
  logic signed [NCO_FREQ_W-1:0] track_cond_nco_freq;
  logic track_cond_nco_load;
  logic signed [RATE_W-1:0] track_rsmp_rate_corr;
  logic track_rsmp_rate_load;
  logic track_ce_invalidate;
  logic track_ce_phase_valid;
  logic signed [PHASE_W-1:0] track_ce_phase_step;
  logic track_ft_warm;
  logic track_pwr_locked;
  logic [RATE_W-1:0] track_pwr_rate;
  msh_rx_state_e track_all_state;
  msh_status_t track_reg_status;
  msh_event_t track_reg_events;

  always #5 clk = !clk;

  msh_sync_track #(
      .WATCHDOG_LOG2(WATCHDOG_LOG2)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pwr_track_warm_start   (1'b0),
      .pwr_track_retain       ('0),
      .pwr_track_keeper       ('0),
      .cfg                    (cfg),
      .acq_track_done         (acq_track_done),
      .acq_track_fail         (acq_track_fail),
      .acq_track_result       (acq_track_result),
      .track_acq_start        (track_acq_start),
      .track_acq_warm_start   (track_acq_warm_start),
      .track_acq_predicted    (track_acq_predicted),
      .track_acq_gate_first   (track_acq_gate_first),
      .track_acq_gate_last    (track_acq_gate_last),
      .track_acq_abort        (track_acq_abort),
      .seq_all_carrier        (seq_all_carrier),
      .seq_all_branch_valid   ('1),
      .seq_all_valid          (seq_all_valid),
      .seq_all_search         (seq_all_search),
      .seq_all_tag            (seq_all_tag),
      .seq_all_sym_start      (seq_all_sym_start),
      .seq_all_sym_end        (seq_all_sym_end),
      .win_all_boundary       (win_all_boundary),
      .win_all_tag            (win_all_tag),
      .track_win_enable       (track_win_enable),
      .track_win_load         (track_win_load),
      .track_win_start        (track_win_start),
      .track_win_count_load   (track_win_count_load),
      .track_win_count        (track_win_count),
      .track_win_pos          (track_win_pos),
      .track_win_mode         (track_win_mode),
      .track_win_guard        (track_win_guard),
      .tps_track_lock         (tps_track_lock),
      .tps_track_sync_loss    (tps_track_sync_loss),
      .track_tps_start        (track_tps_start),
      .track_tps_seed_valid   (track_tps_seed_valid),
      .track_tps_seed_carrier (track_tps_seed_carrier),
      .track_tps_seed_bit     (track_tps_seed_bit),
      .track_map_cp_addr      (track_map_cp_addr),
      .map_track_cp_data      (map_track_cp_data),
      .track_all_mode         (track_all_mode),
      .track_all_guard        (track_all_guard),
      .track_fft_mode         (track_fft_mode),
      .track_fft_enable       (track_fft_enable),
      .track_ft_enable        (track_ft_enable),
      .track_seq_mode         (track_seq_mode),
      .track_seq_guard        (track_seq_guard),
      .track_seq_search       (track_seq_search),
      .track_seq_offset       (track_seq_offset),
      .track_seq_pilot_phase  (track_seq_pilot_phase),
      .track_cond_nco_freq    (track_cond_nco_freq),
      .track_cond_nco_load    (track_cond_nco_load),
      .track_rsmp_rate_corr   (track_rsmp_rate_corr),
      .track_rsmp_rate_load   (track_rsmp_rate_load),
      .track_ce_invalidate    (track_ce_invalidate),
      .track_ce_phase_valid   (track_ce_phase_valid),
      .track_ce_phase_step    (track_ce_phase_step),
      .track_ft_warm          (track_ft_warm),
      .track_pwr_locked       (track_pwr_locked),
      .track_pwr_rate         (track_pwr_rate),
      .reg_track_branch_enable('1),
      .track_reg_attempt      (track_reg_attempt),
      .track_all_branch       (track_all_branch),
      .track_seq_capture      (track_seq_capture),
      .track_seq_weights      (track_seq_weights),
      .track_seq_roots        (track_seq_roots),
      .track_acq_branches     (track_acq_branches),
      .track_ce_drop          (track_ce_drop),
      .track_pwr_branch       (track_pwr_branch),
      .track_all_state        (track_all_state),
      .track_reg_status       (track_reg_status),
      .track_reg_events       (track_reg_events)
  );

  // Continual-pilot map, one clock read latency
  logic [CAR_IDX_W-1:0] cp_map[CP_MAP_DEPTH];
  logic cp_flag[SEARCH_BINS];

  always_ff @(posedge clk) begin
    map_track_cp_data <= cp_map[track_map_cp_addr];
  end

  // Counters of DUT pulses
  int cycle = 0;
  int acq_start_count = 0;
  int acq_abort_count = 0;
  int nco_load_count = 0;
  int win_load_count = 0;
  int event_acq_done = 0;
  int event_acq_fail = 0;
  int event_search_fail = 0;
  int event_lock_loss = 0;
  int measured_count = 0;
  int tps_start_count = 0;
  int slope_count = 0;
  int filter_count = 0;
  logic signed [NCO_FREQ_W-1:0] nco_word_now = '0;
  logic signed [RATE_W-1:0] rate_corr_now = '0;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
    if (rst_n) begin
      if (track_acq_start) acq_start_count <= acq_start_count + 1;
      if (track_acq_abort) acq_abort_count <= acq_abort_count + 1;
      if (track_win_load) win_load_count <= win_load_count + 1;
      if (track_cond_nco_load) begin
        nco_load_count <= nco_load_count + 1;
        nco_word_now   <= track_cond_nco_freq;
      end
      if (track_reg_events.acq_done) event_acq_done <= event_acq_done + 1;
      if (track_reg_events.acq_fail) event_acq_fail <= event_acq_fail + 1;
      if (track_reg_events.search_fail) event_search_fail <= event_search_fail + 1;
      if (track_reg_events.lock_loss) event_lock_loss <= event_lock_loss + 1;
      if (dut.loop_measured) measured_count <= measured_count + 1;
      if (track_tps_start) tps_start_count <= tps_start_count + 1;
      if (dut.loop_slope_valid) slope_count <= slope_count + 1;
      if (dut.u_loop.filter_f1_q) filter_count <= filter_count + 1;
      if (track_rsmp_rate_load) rate_corr_now <= track_rsmp_rate_corr;
    end
  end

  // Outputs for the FFT and the power controller, every clock
  logic win_enable_before = 1'b0;
  logic locked_before = 1'b0;
  int   fft_tail_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      win_enable_before <= 1'b0;
      locked_before <= 1'b0;
    end else begin
      win_enable_before <= track_win_enable;
      locked_before <= track_all_state == RX_TRACK;
      if (track_ft_enable != locked_before) begin
        $error("fine timing enable %b with the lock %b a clock before", track_ft_enable,
               locked_before);
        errors++;
      end
      if (track_fft_enable != (track_win_enable || win_enable_before)) begin
        $error("FFT enable %b with the window enable %b now and %b a clock before",
               track_fft_enable, track_win_enable, win_enable_before);
        errors++;
      end
      if (track_fft_enable && !track_win_enable) fft_tail_count <= fft_tail_count + 1;
      if (track_pwr_locked != (track_all_state == RX_TRACK)
          || track_pwr_rate != cfg.rate_nominal + RATE_W'(track_rsmp_rate_corr)) begin
        $error("power controller lock %b rate %0d, state %0d correction %0d", track_pwr_locked,
               track_pwr_rate, track_all_state, track_rsmp_rate_corr);
        errors++;
      end
    end
  end

  // Common phase step to the estimator: one clock after every measured symbol whose sum is not
  // low, the loop's angle, held until the next
  bit phase_due = 1'b0;
  logic signed [PHASE_W-1:0] phase_expected = '0;
  int phase_sent_count = 0;
  int phase_low_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_due <= 1'b0;
    end else begin
      if (track_ce_phase_valid != phase_due
          || (phase_due && track_ce_phase_step != phase_expected)) begin
        $error("estimator phase step %b %0d, expected %b %0d", track_ce_phase_valid,
               track_ce_phase_step, phase_due, phase_expected);
        errors++;
      end
      if (track_ce_phase_valid) phase_sent_count <= phase_sent_count + 1;
      phase_due <= dut.loop_measured && (dut.u_loop.low_count_q == '0);
      if (dut.loop_measured && dut.u_loop.low_count_q != '0) phase_low_count <= phase_low_count + 1;
      if (dut.loop_measured) phase_expected <= dut.loop_phase_error;
    end
  end

  // Pull-in invalidates. Of the first four resampler loads in TRACK after an acquisition, each
  // that moves the correction by 2^26 / N or more from the last load expects a pulse two clocks
  // later and one in the clock after the next tracked drain ends.
  localparam int PULL_IN_LOADS = 4;
  localparam int PULL_IN_LIMIT_LOG2 = 26;
  int pull_in_left = 0;
  longint pull_in_last = 0;
  bit pull_in_armed = 1'b0;
  bit pull_in_open = 1'b0;
  int invalidate_due[$];
  int invalidate_count = 0;
  int pull_in_drop_count = 0;

  function automatic void expect_invalidate(input int at);
    int i = 0;
    while (i < invalidate_due.size() && invalidate_due[i] < at) i++;
    if (i < invalidate_due.size() && invalidate_due[i] == at) return;
    invalidate_due.insert(i, at);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pull_in_left  = 0;
      pull_in_last  = 0;
      pull_in_armed = 1'b0;
      pull_in_open  = 1'b0;
      invalidate_due.delete();
    end else begin
      bit due;
      due = invalidate_due.size() != 0 && invalidate_due[0] == cycle;
      if (due) void'(invalidate_due.pop_front());
      if (track_ce_invalidate != due) begin
        $error("channel estimator invalidate %b at clock %0d, expected %b", track_ce_invalidate,
               cycle, due);
        errors++;
      end
      if (track_ce_invalidate) invalidate_count++;
      if (track_reg_events.acq_done) pull_in_left = PULL_IN_LOADS;
      if (track_all_state != RX_TRACK) begin
        pull_in_armed = 1'b0;
        pull_in_open  = 1'b0;
      end else begin
        if (pull_in_open && seq_all_sym_end && !seq_all_search) begin
          expect_invalidate(cycle + 1);
          pull_in_open = 1'b0;
        end
        if (pull_in_armed && seq_all_sym_start && !seq_all_search) begin
          pull_in_open  = 1'b1;
          pull_in_armed = 1'b0;
        end
      end
      if (track_rsmp_rate_load) begin
        longint step;
        step = longint'(track_rsmp_rate_corr) - pull_in_last;
        pull_in_last = longint'(track_rsmp_rate_corr);
        if (track_all_state == RX_TRACK && pull_in_left > 0) begin
          pull_in_left--;
          if (step >= (64'sd1 << (PULL_IN_LIMIT_LOG2 - mode_log2))
              || -step >= (64'sd1 << (PULL_IN_LIMIT_LOG2 - mode_log2))) begin
            expect_invalidate(cycle + 2);
            pull_in_armed = 1'b1;
            pull_in_open  = 1'b0;
            pull_in_drop_count++;
          end
        end
      end
    end
  end

  task automatic clear_counters();
    event_acq_done = 0;
    event_acq_fail = 0;
    event_search_fail = 0;
    event_lock_loss = 0;
  endtask

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
  endtask

  // Script access
  int fd;

  function automatic int read_int();
    int v;
    if ($fscanf(fd, "%d", v) != 1) $fatal(1, "script ended early");
    return v;
  endfunction

  function automatic real read_real();
    real v;
    if ($fscanf(fd, "%f", v) != 1) $fatal(1, "script ended early");
    return v;
  endfunction

  // Geometry of the running case
  int k_active;
  int mode_log2;
  int found_offset;
  int next_count;
  int current_win_pos;

  // One carrier stream symbol, one carrier per two clocks
  int carrier_re[SEARCH_BINS];
  int carrier_im[SEARCH_BINS];
  int carrier1_re[SEARCH_BINS];
  // clocks after a tracked walk; the branches' noise pass needs about 100
  int symbol_gap = 80;
  int carrier1_im[SEARCH_BINS];
  int carrier_flags[SEARCH_BINS];
  int last_end_cycle = 0;
  int last_start_cycle = 0;

  task automatic play_symbol(input int count, input int win_pos, input bit search, input int n,
                             input int reset_after);
    @(negedge clk);
    seq_all_tag = '0;
    seq_all_tag.count = SYM_CNT_W'(count);
    seq_all_tag.win_pos = WIN_POS_W'(win_pos);
    seq_all_search = search;
    seq_all_sym_start = 1'b1;
    last_start_cycle = cycle;
    @(negedge clk);
    seq_all_sym_start = 1'b0;
    repeat (6) @(negedge clk);
    for (int i = 0; i < n; i++) begin
      if (i == reset_after) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        if (track_all_state != RX_IDLE || track_win_enable || !track_seq_search) begin
          fail("outputs not at rest after reset");
        end
        // stray framing and carrier in the first cycle after reset
        seq_all_sym_start = 1'b1;
        seq_all_valid = 1'b1;
        @(negedge clk);
        seq_all_sym_start = 1'b0;
        seq_all_valid = 1'b0;
        return;
      end
      seq_all_valid   = 1'b1;
      seq_all_carrier = '0;
      for (int a = 0; a < ANTENNAS; a++) begin
        seq_all_carrier[a].index = CAR_IDX_W'(i);
        seq_all_carrier[a].bin = (BIN_W + 1)'(search ? i - (k_active - 1) / 2 - 64
                                                    : i - (k_active - 1) / 2 + found_offset);
        seq_all_carrier[a].iq.re = CE_W'(a == 0 ? carrier_re[i] : carrier1_re[i]);
        seq_all_carrier[a].iq.im = CE_W'(a == 0 ? carrier_im[i] : carrier1_im[i]);
        seq_all_carrier[a].flags = msh_carrier_flags_t'(carrier_flags[i]);
      end
      @(negedge clk);
      seq_all_valid = 1'b0;
      @(negedge clk);
    end
    @(negedge clk);
    seq_all_sym_end = 1'b1;
    last_end_cycle  = cycle;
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

  task automatic wait_state(input int state, input int limit);
    int waited = 0;
    while (int'(track_all_state) != state && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (int'(track_all_state) != state) begin
      fail($sformatf("state %0d after %0d cycles, want %0d", track_all_state, limit, state));
    end
  endtask

  // Tracked walk of the carrier loop plant
  task automatic tracked_symbol(input real theta, input real slope, input int window_shift,
                                input bit random_pilots, input real high_gain = 1.0);
    int half;
    half = (k_active - 1) / 2;
    for (int k = 0; k < k_active; k++) begin
      real angle;
      real amplitude;
      if (cp_flag[k]) begin
        // a window D samples later turns bin b by +2 pi b D / N
        angle = theta + slope * real'(k - half + found_offset)
            + 2.0 * PI * real'(k - half + found_offset) * real'(window_shift) / real'(1 << mode_log2);
        if (random_pilots) angle = 2.0 * PI * real'($urandom_range(0, 999)) / 1000.0;
        amplitude = 256.0 * 4.0 / 3.0;
        if (k - half + found_offset > 0) amplitude = amplitude * high_gain;
        carrier_flags[k] = 6'b010000;
      end else begin
        angle = 2.0 * PI * (real'($urandom_range(0, 3)) + 0.5) / 4.0;
        amplitude = 256.0;
        carrier_flags[k] = 0;
      end
      carrier_re[k] = int'($floor(amplitude * $cos(angle) + 0.5));
      carrier_im[k] = int'($floor(amplitude * $sin(angle) + 0.5));
    end
    play_symbol(next_count, current_win_pos, 1'b0, k_active, -1);
    next_count = (next_count + 1) % SYM_MOD;
    repeat (symbol_gap) @(negedge clk);
  endtask

  initial begin
    string path;
    string command;
    int base;
    int n;
    int v;
    int expected_ok;
    int expected_offset;
    int expected_phase;
    int fail_before;
    int waited;
    int symbols;
    // reset asserted by an edge so every flop sees it
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("cases=%s", path)) path = "track_cases.txt";
    fd = $fopen(path, "r");
    symbols = 0;
    if (fd == 0) $fatal(1, "cannot open %s", path);
    cfg = '0;
    acq_track_done = 1'b0;
    acq_track_fail = 1'b0;
    acq_track_result = '0;
    participants = '1;
    seq_all_carrier = '0;
    seq_all_valid = 1'b0;
    seq_all_search = 1'b1;
    seq_all_tag = '0;
    seq_all_sym_start = 1'b0;
    seq_all_sym_end = 1'b0;
    win_all_boundary = 1'b0;
    win_all_tag = '0;
    tps_track_lock = 1'b0;
    tps_track_sync_loss = 1'b0;
    for (int i = 0; i < SEARCH_BINS; i++) cp_flag[i] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      if ($fscanf(fd, "%s", command) != 1) $fatal(1, "script ended without end");
      if (command == "end") break;
      case (command)
        "cfg": begin
          v = read_int();
          acq_track_result.mode = msh_mode_e'(v);
          mode_log2 = 11 + v;
          k_active = read_int();
          cfg.carriers_2k = CAR_IDX_W'(k_active);
          cfg.carriers_4k = CAR_IDX_W'(k_active);
          cfg.carriers_8k = CAR_IDX_W'(k_active);
          base = read_int();
          n = read_int();
          cfg.cp_base_2k = CP_MAP_ADDR_W'(base);
          cfg.cp_base_4k = CP_MAP_ADDR_W'(base);
          cfg.cp_base_8k = CP_MAP_ADDR_W'(base);
          cfg.cp_len_2k = (CP_MAP_ADDR_W + 1)'(n);
          cfg.cp_len_4k = (CP_MAP_ADDR_W + 1)'(n);
          cfg.cp_len_8k = (CP_MAP_ADDR_W + 1)'(n);
          cfg.search_span = 7'(read_int());
          cfg.search_ratio = 8'(read_int());
          cfg.search_retries = 4'(read_int());
          cfg.carrier_kp_shift = 4'(read_int());
          cfg.carrier_ki_shift = 4'(read_int());
          cfg.lock_loss_count = 8'(read_int());
          cfg.bandwidth = msh_bandwidth_e'(read_int());
          cfg.sampling_kp_shift = 4'(read_int());
          cfg.sampling_ki_shift = 4'(read_int());
          cfg.rate_nominal = RATE_W'(read_int());
          cfg.search_coherence = 8'(read_int());
          clear_counters();
        end
        "cpmap": begin
          base = read_int();
          n = read_int();
          for (int i = 0; i < SEARCH_BINS; i++) cp_flag[i] = 1'b0;
          for (int i = 0; i < n; i++) begin
            v = read_int();
            cp_map[(base+i)%CP_MAP_DEPTH] = CAR_IDX_W'(v);
            cp_flag[v] = 1'b1;
          end
        end
        "run": begin
          @(negedge clk);
          cfg.run = 1'(read_int());
        end
        "expect_acq_start": begin
          waited = 0;
          while (acq_start_count == 0 && waited < 200) begin
            @(negedge clk);
            waited++;
          end
          if (acq_start_count == 0) fail("no acquisition start");
          acq_start_count = 0;
          wait_state(RX_ACQUIRE, 10);
        end
        "acq_fail": begin
          repeat (20) @(negedge clk);
          acq_track_fail = 1'b1;
          @(negedge clk);
          acq_track_fail = 1'b0;
        end
        "acq_timeout": begin
          acq_abort_count = 0;
          waited = 0;
          while (acq_abort_count == 0 && waited < (1 << WATCHDOG_LOG2) + 200) begin
            @(negedge clk);
            waited++;
          end
          if (acq_abort_count == 0) fail("no abort after the acquisition timeout");
          else $display("acquisition abort after %0d cycles without an answer", waited);
        end
        "acq_done": begin
          int expected_word;
          int start;
          repeat (30) @(negedge clk);
          acq_track_result.mode = msh_mode_e'(read_int());
          acq_track_result.guard = msh_guard_e'(read_int());
          start = read_int();
          acq_track_result.symbol_start = SAMPLE_CNT_W'(start);
          acq_track_result.frac_cfo = PHASE_W'(read_int());
          acq_track_result.branches = participants;
          expected_word = read_int();
          nco_load_count = 0;
          win_load_count = 0;
          acq_track_done = 1'b1;
          @(negedge clk);
          acq_track_done = 1'b0;
          repeat (60) @(negedge clk);
          // the first window starts Ng/8 before the acquisition's symbol start
          start -= 1 << (fft_log2(acq_track_result.mode) - 8 + int'(acq_track_result.guard));
          if (win_load_count != 1 || track_win_start != SAMPLE_CNT_W'(start)
              || track_win_mode != acq_track_result.mode || !track_win_enable) begin
            fail($sformatf(
                 "window load %0d start %0d enable %b",
                 win_load_count,
                 track_win_start,
                 track_win_enable
                 ));
          end
          if (nco_load_count != 1 || int'(nco_word_now) != expected_word) begin
            fail($sformatf(
                 "NCO loads %0d word %0d, want one of %0d",
                 nco_load_count,
                 nco_word_now,
                 expected_word
                 ));
          end
          wait_state(RX_SET, 5);
        end
        "boundary": begin
          pulse_boundary();
        end
        "boundaries": begin
          n = read_int();
          repeat (n) begin
            pulse_boundary();
            repeat (20) @(negedge clk);
          end
        end
        "set_timeout": begin
          v = event_acq_fail;
          waited = 0;
          while (event_acq_fail == v && waited < (1 << WATCHDOG_LOG2) + 200) begin
            @(negedge clk);
            waited++;
          end
          if (event_acq_fail == v) fail("window set without a boundary did not time out");
        end
        "symbol": begin
          int count;
          int win_pos;
          int search;
          count = read_int();
          win_pos = read_int();
          search = read_int();
          n = read_int();
          for (int i = 0; i < n; i++) begin
            carrier_re[i] = read_int();
            carrier_im[i] = read_int();
            carrier_flags[i] = read_int();
            carrier1_re[i] = 0;
            carrier1_im[i] = 0;
          end
          play_symbol(count, win_pos, 1'(search), n, -1);
          symbols++;
        end
        // Both branches' values of every carrier
        "symbol2": begin
          int count;
          int win_pos;
          int search;
          count = read_int();
          win_pos = read_int();
          search = read_int();
          n = read_int();
          for (int i = 0; i < n; i++) begin
            carrier_re[i] = read_int();
            carrier_im[i] = read_int();
            carrier1_re[i] = read_int();
            carrier1_im[i] = read_int();
            carrier_flags[i] = read_int();
          end
          play_symbol(count, win_pos, 1'(search), n, -1);
          symbols++;
        end
        // Averaged and qualified flags of both branches, and whether the pilot power is above zero
        "expect_branch_status": begin
          int want[2][3];
          for (int a = 0; a < 2; a++) begin
            for (int f = 0; f < 3; f++) want[a][f] = read_int();
          end
          for (int a = 0; a < ANTENNAS; a++) begin
            if (int'(track_reg_status.branch[a].averaged) != want[a][0]
                || int'(track_reg_status.branch[a].qualified) != want[a][1]
                || int'(track_reg_status.branch[a].pilot != '0) != want[a][2]) begin
              fail($sformatf(
                   "branch %0d status: averaged %0d qualified %0d pilot %0d, want %0d %0d %0d",
                   a,
                   track_reg_status.branch[a].averaged,
                   track_reg_status.branch[a].qualified,
                   track_reg_status.branch[a].pilot,
                   want[a][0],
                   want[a][1],
                   want[a][2]
                   ));
            end else begin
              $display("branches: branch %0d noise %0d pilot %0d, averaged %0d qualified %0d", a,
                       track_reg_status.branch[a].noise, track_reg_status.branch[a].pilot,
                       want[a][0], want[a][1]);
            end
          end
        end
        "symbol_gap": begin
          symbol_gap = read_int();
        end
        "participants": begin
          participants = msh_branch_mask_t'(read_int());
        end
        // States and weights of both branches
        "expect_branches": begin
          int want_state [2];
          int want_weight[2];
          for (int a = 0; a < 2; a++) begin
            want_state[a]  = read_int();
            want_weight[a] = read_int();
          end
          repeat (60) @(negedge clk);
          for (int a = 0; a < ANTENNAS; a++) begin
            if (int'(track_all_branch[a].state) != want_state[a]
                || int'(track_seq_weights[a]) != want_weight[a]
                || track_all_branch[a].disable_pending) begin
              fail($sformatf(
                   "branch %0d: state %0d weight %0d, want %0d %0d",
                   a,
                   track_all_branch[a].state,
                   track_seq_weights[a],
                   want_state[a],
                   want_weight[a]
                   ));
            end
          end
          $display("branches: branch 0 state %0d weight %0d, branch 1 state %0d weight %0d",
                   want_state[0], want_weight[0], want_state[1], want_weight[1]);
        end
        "reset_in_symbol": begin
          int reset_after;
          reset_after = read_int();
          n = read_int();
          for (int i = 0; i < n; i++) begin
            carrier_re[i] = $urandom_range(0, 400) - 200;
            carrier_im[i] = $urandom_range(0, 400) - 200;
            carrier_flags[i] = 0;
          end
          play_symbol(1, 0, 1'b1, n, reset_after);
          clear_counters();
          acq_start_count = 0;
        end
        "expect_search": begin
          expected_ok = read_int();
          expected_offset = read_int();
          expected_phase = read_int();
          fail_before = event_search_fail;
          waited = 0;
          while (track_all_state == RX_SEARCH && event_search_fail == fail_before
                 && waited < 50000) begin
            @(negedge clk);
            waited++;
          end
          repeat (2) @(negedge clk);
          if (expected_ok != 0) begin
            if (track_all_state != RX_TRACK || int'(track_seq_offset) != expected_offset
                || int'(track_seq_pilot_phase) != expected_phase || track_seq_search) begin
              fail($sformatf(
                   "search: state %0d offset %0d phase %0d, want track %0d %0d",
                   track_all_state,
                   track_seq_offset,
                   track_seq_pilot_phase,
                   expected_offset,
                   expected_phase
                   ));
            end else begin
              $display(
                  "search found %0d, pilot phase %0d: %0d clocks after the second walk, %0d after its start (%0d carriers)",
                  track_seq_offset, track_seq_pilot_phase, cycle - last_end_cycle,
                  cycle - last_start_cycle, k_active + 128);
            end
            found_offset = expected_offset;
          end else if (event_search_fail == fail_before) begin
            fail("search did not fail");
          end else begin
            $display("search failed as the model predicts");
          end
        end
        "expect_state": begin
          wait_state(read_int(), 100);
        end
        "expect_events": begin
          int want[4];
          for (int i = 0; i < 4; i++) want[i] = read_int();
          repeat (5) @(negedge clk);
          if (event_acq_done != want[0] || event_acq_fail != want[1]
              || event_search_fail != want[2] || event_lock_loss != want[3]) begin
            fail($sformatf(
                 "events %0d %0d %0d %0d, want %0d %0d %0d %0d",
                 event_acq_done,
                 event_acq_fail,
                 event_search_fail,
                 event_lock_loss,
                 want[0],
                 want[1],
                 want[2],
                 want[3]
                 ));
          end
        end
        "lock_loss_tps": begin
          @(negedge clk);
          tps_track_sync_loss = 1'b1;
          @(negedge clk);
          tps_track_sync_loss = 1'b0;
          wait_state(RX_ACQUIRE, 10);
        end
        // loop_fade adds a gain on the pilots of positive bin and a bound on the carrier residual
        // at one symbol, and applies each NCO word and rate correction one symbol later, as the
        // receiver does: a symbol's measurement comes while the next window is already sampled
        "loop", "loop_fade": begin
          real high_gain;
          real nco_used;
          real rate_used;
          real nco_previous;
          real rate_previous;
          int  early_symbol;
          real early_tolerance;
          real eps;
          real spacing_word;
          real expected_word;
          real zeta;
          real ratio_word;
          real expected_corr;
          real corr_tolerance;
          real theta;
          real slope;
          real residual;
          real zeta_residual;
          real guard_fraction;
          int  guard_log2;
          int  nsym;
          int  tolerance;
          int  move_at;
          int  move_delta;
          int  move_count;
          int  shift;
          int  measured_before;
          eps = read_real();
          spacing_word = read_real();
          guard_log2 = 5 - read_int();
          nsym = read_int();
          expected_word = read_real();
          tolerance = read_int();
          next_count = read_int();
          current_win_pos = read_int();
          move_at = read_int();
          move_delta = read_int();
          move_count = read_int();
          zeta = read_real();
          ratio_word = read_real();
          expected_corr = read_real();
          corr_tolerance = read_real();
          high_gain = 1.0;
          early_symbol = -1;
          early_tolerance = 0.0;
          if (command == "loop_fade") begin
            high_gain = read_real();
            early_symbol = read_int();
            early_tolerance = read_real();
          end
          guard_fraction = 1.0 / real'(1 << guard_log2);
          nco_previous = real'(nco_word_now);
          rate_previous = real'(rate_corr_now);
          theta = 0.0;
          slope = 0.0;
          shift = 0;
          measured_before = measured_count;
          for (int l = 0; l < nsym; l++) begin
            pulse_boundary();
            // residual offsets under the NCO word and resampler correction in force
            nco_used  = real'(nco_word_now);
            rate_used = real'(rate_corr_now);
            if (command == "loop_fade") begin
              nco_used  = nco_previous;
              rate_used = rate_previous;
            end
            nco_previous = real'(nco_word_now);
            rate_previous = real'(rate_corr_now);
            residual = eps - nco_used / spacing_word;
            zeta_residual = zeta - rate_used / ratio_word;
            theta = theta + 2.0 * PI * residual * (1.0 + guard_fraction);
            slope = slope - 2.0 * PI * zeta_residual * (1.0 + guard_fraction);
            if (l >= move_at && l < move_at + move_count) begin
              shift = shift + move_delta;
              current_win_pos = current_win_pos + move_delta;
            end
            tracked_symbol(theta, slope, shift, 1'b0, high_gain);
            if (l == early_symbol) begin
              $display("loop symbol %0d: carrier residual %f spacings, bound %f", l, residual,
                       early_tolerance);
              if (residual > early_tolerance || residual < -early_tolerance) begin
                fail($sformatf(
                     "carrier residual %f at symbol %0d, bound %f", residual, l, early_tolerance));
              end
            end
            if (l % 10 == 0 || l == nsym - 1) begin
              $display(
                  "loop symbol %0d: NCO word %0d, residual %f carrier spacings; rate correction %0d, residual %f ppm",
                  l, nco_word_now, residual, rate_corr_now, zeta_residual * 1.0e6);
            end
          end
          if (real'(nco_word_now) - expected_word > real'(tolerance)
              || expected_word - real'(nco_word_now) > real'(tolerance)) begin
            fail($sformatf(
                 "carrier loop ends at %0d, want %f within %0d",
                 nco_word_now,
                 expected_word,
                 tolerance
                 ));
          end
          if (real'(rate_corr_now) - expected_corr > corr_tolerance
              || expected_corr - real'(rate_corr_now) > corr_tolerance) begin
            fail($sformatf(
                 "sampling loop ends at %0d, want %f within %f",
                 rate_corr_now,
                 expected_corr,
                 corr_tolerance
                 ));
          end
          if (measured_count - measured_before != nsym - 1) begin
            fail($sformatf(
                 "%0d measured symbols, want %0d (every one after the first, moves included)",
                 measured_count - measured_before,
                 nsym - 1
                 ));
          end
          if (!track_reg_status.track_lock || track_all_state != RX_TRACK
              || track_reg_status.rate_corr != rate_corr_now) begin
            fail("loops not locked or status not current");
          end
        end
        "expect_invalidates": begin
          int low;
          int high;
          low  = read_int();
          high = read_int();
          repeat (5) @(negedge clk);
          if (invalidate_due.size() != 0) fail("pull-in invalidate still due");
          $display("tracking pull-in: %0d invalidates from %0d drops, want %0d to %0d",
                   invalidate_count, pull_in_drop_count, low, high);
          if (invalidate_count < low || invalidate_count > high) begin
            fail($sformatf("%0d pull-in invalidates, want %0d to %0d", invalidate_count, low, high
                 ));
          end
          invalidate_count   = 0;
          pull_in_drop_count = 0;
        end
        "corr_loss": begin
          n = read_int();
          for (int l = 0; l < n && track_all_state == RX_TRACK; l++) begin
            pulse_boundary();
            tracked_symbol(0.0, 0.0, 0, 1'b1);
          end
          wait_state(RX_ACQUIRE, 50);
        end
        "expect_track_lock": begin
          v = read_int();
          if (track_reg_status.track_lock != 1'(v)) begin
            fail($sformatf("TRACK_LOCK %b, want %0d", track_reg_status.track_lock, v));
          end
        end
        "set_lock_loss_count": begin
          @(negedge clk);
          cfg.lock_loss_count = 8'(read_int());
        end
        // Tracked walks with pilots at random angles, or with every carrier zero, or with clean
        // pilots at rest; the state must leave TRACK after exactly the given number of them (0
        // for never). Low and zero symbols send no phase step and steer neither loop.
        "low_symbols", "zero_symbols", "clean_symbols": begin
          int want;
          int played;
          int sent_before;
          int slopes_before;
          int filters_before;
          n = read_int();
          want = read_int();
          played = 0;
          sent_before = phase_sent_count;
          slopes_before = slope_count;
          filters_before = filter_count;
          for (int k = 0; k < SEARCH_BINS; k++) begin
            carrier1_re[k] = 0;
            carrier1_im[k] = 0;
          end
          for (int l = 0; l < n && track_all_state == RX_TRACK; l++) begin
            pulse_boundary();
            if (command == "zero_symbols") begin
              for (int k = 0; k < k_active; k++) begin
                carrier_re[k] = 0;
                carrier_im[k] = 0;
                carrier_flags[k] = cp_flag[k] ? 6'b010000 : 0;
              end
              play_symbol(next_count, current_win_pos, 1'b0, k_active, -1);
              next_count = (next_count + 1) % SYM_MOD;
              repeat (80) @(negedge clk);
            end else begin
              tracked_symbol(0.0, 0.0, 0, command == "low_symbols");
            end
            played++;
          end
          $display("tracking %s: state %0d after %0d, TRACK_LOCK %b, low count %0d", command,
                   track_all_state, played, track_reg_status.track_lock, dut.u_loop.low_count_q);
          if (want == 0 ? track_all_state != RX_TRACK : (track_all_state == RX_TRACK
                                                         || played != want)) begin
            fail($sformatf(
                 "%s: state %0d after %0d symbols, want a loss after %0d",
                 command,
                 track_all_state,
                 played,
                 want
                 ));
          end
          if (command != "clean_symbols" && (phase_sent_count != sent_before
              || slope_count != slopes_before || filter_count != filters_before)) begin
            fail($sformatf(
                 "%s: %0d phase steps, %0d slopes, %0d filter steps from low symbols",
                 command,
                 phase_sent_count - sent_before,
                 slope_count - slopes_before,
                 filter_count - filters_before
                 ));
          end
        end
        // The last search boundary in the clock in which the state machine takes the result
        // (early 0: the result wins), or in the clock before it, in which the search answers
        // (early 1: the stall wins and the answer is dropped)
        "race_boundary": begin
          int early;
          int tps_before;
          early = read_int();
          tps_before = tps_start_count;
          waited = 0;
          while (!(early != 0 ? dut.search_done : dut.search_done_q) && waited < 50000) begin
            @(negedge clk);
            waited++;
          end
          if (waited == 50000) fail("no search result");
          $display("search race: boundary %0d clocks after the walk, search symbols %0d", waited,
                   dut.u_state.search_symbols_q);
          win_all_boundary = 1'b1;
          @(negedge clk);
          win_all_boundary = 1'b0;
          repeat (20) @(negedge clk);
          if (early == 0 && (track_all_state != RX_TRACK || dut.search_busy
              || tps_start_count != tps_before + 1 || track_seq_search)) begin
            fail($sformatf(
                 "race: state %0d, search busy %b, %0d TPS starts, want TRACK, idle, 1",
                 track_all_state,
                 dut.search_busy,
                 tps_start_count - tps_before
                 ));
          end
          if (early != 0 && (track_all_state != RX_SEARCH || !dut.search_busy
              || tps_start_count != tps_before || !track_seq_search)) begin
            fail($sformatf(
                 "race: state %0d, search busy %b, %0d TPS starts, want SEARCH, busy, 0",
                 track_all_state,
                 dut.search_busy,
                 tps_start_count - tps_before
                 ));
          end
        end
        default: $fatal(1, "unknown command %s", command);
      endcase
    end
    $fclose(fd);
    repeat (10) @(negedge clk);
    if (fft_tail_count == 0) fail("the FFT enable never outlasted the window's");
    $display("tracking phase steps: %0d sent, %0d low symbols held back", phase_sent_count,
             phase_low_count);
    if (phase_sent_count == 0) fail("no common phase step reached the estimator");
    if (errors != 0 || symbols == 0) begin
      $error("tracking test FAILED: %0d errors", errors);
    end else begin
      $display("tracking test PASSED: %0d scripted symbols", symbols);
    end
    $finish;
  end

endmodule
