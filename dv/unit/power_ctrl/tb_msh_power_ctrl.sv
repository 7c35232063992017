// Unit testbench of the power controller. A behavioural model of the receiver around it (window,
// FFT, delay ring, output FIFO with AXI4-Stream handshake, acquisition) freezes whatever group is
// gated, and every expected time and value is computed here from the documented contract.

module tb_msh_power_ctrl;
  import msh_pkg::*;

  localparam int RANDOM_CYCLES = 100;

  localparam int SETTLE_CLOCKS = 64;
  localparam int BEATS_PER_SYMBOL = 8;
  localparam int RING_SYMBOLS = 3;
  localparam int ONE_Q30 = 1 << RATE_FRAC_W;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  msh_cfg_t                         cfg;
  logic                             reg_pwr_sleep = 1'b0;
  logic                             reg_pwr_wake = 1'b0;
  logic                             win_all_boundary;
  msh_sym_tag_t                     win_all_tag;
  msh_rx_state_e                    track_all_state;
  logic                             track_pwr_locked;
  logic              [  RATE_W-1:0] track_pwr_rate;
  logic                             acq_pwr_busy;
  logic                             fft_pwr_busy;
  msh_branch_mask_t                 ce_pwr_busy;
  msh_branch_state_t [ANTENNAS-1:0] track_all_branch;
  msh_branch_mask_t                 pwr_branch_front_enable;
  msh_branch_mask_t                 pwr_branch_fft_enable;
  msh_branch_mask_t                 pwr_branch_ce_enable;
  msh_branch_mask_t                 tuner_enables;
  logic                             eq_pwr_busy;
  logic                             ft_pwr_busy;
  msh_retain_t                      all_pwr_retain;
  logic                             pwr_win_stop;
  logic                             pwr_ce_invalidate;
  logic                             pwr_eq_flush;
  msh_retain_t                      pwr_all_retain;
  logic                             pwr_restore;
  msh_keeper_t                      pwr_keeper;
  logic                             pwr_track_warm_start;
  logic                             pwr_track_cold_start;
  logic                             pwr_front_enable;
  logic                             pwr_acq_enable_allow;
  logic                             pwr_fft_enable;
  logic                             pwr_carrier_enable;
  logic                             pwr_ft_enable;
  logic                             pwr_core_hold;
  logic                             tuner_enable;
  logic                             pwr_reg_asleep;
  logic                             pwr_reg_sleep_discard;
  logic                             pwr_reg_drain_timeout;
  logic                             pwr_reg_wake;

  always #5 clk = ~clk;

  msh_power_ctrl #(
      .SETTLE_CLOCKS(SETTLE_CLOCKS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .reg_pwr_sleep          (reg_pwr_sleep),
      .reg_pwr_wake           (reg_pwr_wake),
      .win_all_boundary       (win_all_boundary),
      .win_all_tag            (win_all_tag),
      .track_all_state        (track_all_state),
      .track_all_branch       (track_all_branch),
      .track_pwr_locked       (track_pwr_locked),
      .track_pwr_rate         (track_pwr_rate),
      .acq_pwr_busy           (acq_pwr_busy),
      .fft_pwr_busy           (fft_pwr_busy),
      .ce_pwr_busy            (ce_pwr_busy),
      .eq_pwr_busy            (eq_pwr_busy),
      .ft_pwr_busy            (ft_pwr_busy),
      .all_pwr_retain         (all_pwr_retain),
      .pwr_win_stop           (pwr_win_stop),
      .pwr_ce_invalidate      (pwr_ce_invalidate),
      .pwr_eq_flush           (pwr_eq_flush),
      .pwr_all_retain         (pwr_all_retain),
      .pwr_restore            (pwr_restore),
      .pwr_keeper             (pwr_keeper),
      .pwr_track_warm_start   (pwr_track_warm_start),
      .pwr_track_cold_start   (pwr_track_cold_start),
      .pwr_front_enable       (pwr_front_enable),
      .pwr_acq_enable_allow   (pwr_acq_enable_allow),
      .pwr_fft_enable         (pwr_fft_enable),
      .pwr_carrier_enable     (pwr_carrier_enable),
      .pwr_ft_enable          (pwr_ft_enable),
      .pwr_branch_front_enable(pwr_branch_front_enable),
      .pwr_branch_fft_enable  (pwr_branch_fft_enable),
      .pwr_branch_ce_enable   (pwr_branch_ce_enable),
      .pwr_core_hold          (pwr_core_hold),
      .tuner_enable           (tuner_enables),
      .pwr_reg_asleep         (pwr_reg_asleep),
      .pwr_reg_sleep_discard  (pwr_reg_sleep_discard),
      .pwr_reg_drain_timeout  (pwr_reg_drain_timeout),
      .pwr_reg_wake           (pwr_reg_wake)
  );

  // Checks
  int errors = 0;
  int checks = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // Cycle count as seen at the sampling edge
  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // Receiver model settings
  int                     sym_clocks = 400;
  int                     fft_clocks = 250;
  int                     ce_lag = 20;
  int                     ft_clocks = 60;
  int                     acq_clocks = 30;
  bit                     env_locked = 1'b1;
  bit                     env_window = 1'b1;
  bit                     env_acquire = 1'b0;
  bit                     tready_low = 1'b0;
  int                     ready_period = 1;

  // Window: a boundary every sym_clocks; it ends at the first boundary seen with the stop high
  int                     win_phase = 0;
  int                     sym_id = 0;
  logic   [SYM_CNT_W-1:0] sym_count = '0;
  bit                     win_stopped = 1'b0;
  longint                 stop_cycle = -1;
  longint                 request_cycle = -1;
  int                     boundaries_after_request = 0;
  logic   [SYM_CNT_W-1:0] stop_count;
  int                     stop_id = -1;

  // FFT job, then the carrier path, then fine timing
  int                     fft_left = 0;
  int                     fft_id = 0;
  int                     lag_left = 0;
  int                     lag_id = 0;
  int                     ft_left = 0;

  // Delay ring of symbol ids, and the output FIFO of beats
  typedef struct {
    int id;
    int index;
    bit last;
    bit truncated;
  } beat_t;

  int                               ring                    [$];
  beat_t                            fifo                    [$];
  beat_t                            sink                    [$];
  int                               ring_at_invalidate = -1;

  // Acquisition attempts
  int                               acq_left = 0;
  int                               acq_gap = 0;

  bit                               ready_now;

  // Branches: the tracking unit's states, which read off while the model core is in reset
  // (from the gate to R+3, the core's first clock loading the retained states)
  msh_branch_state_t [ANTENNAS-1:0] branch_states;
  msh_branch_mask_t                 branch_busy = '0;
  int                               ring_branch = 0;
  logic              [         2:0] hold_delay = '0;
  logic                             core_reset_model;

  always @(posedge clk) hold_delay <= {hold_delay[1:0], pwr_core_hold};
  assign core_reset_model = pwr_core_hold || (hold_delay != '0);
  assign track_all_branch = core_reset_model ? '0 : branch_states;

  assign track_all_state = env_locked ? RX_TRACK : (env_window ? RX_SEARCH : RX_ACQUIRE);
  assign track_pwr_locked = env_locked;
  assign fft_pwr_busy = (fft_left != 0);
  // The ring's busy flag is that of one branch's estimator (ring_branch), and branch_busy adds
  // a branch's drain after it left
  assign ce_pwr_busy = branch_busy |
      (ANTENNAS'((ring.size() != 0) || (lag_left != 0)) << ring_branch);
  assign tuner_enable = tuner_enables[0];
  assign eq_pwr_busy = (fifo.size() != 0);
  assign ft_pwr_busy = (ft_left != 0);
  assign acq_pwr_busy = (acq_left != 0);
  assign ready_now = !tready_low && ((cyc % longint'(ready_period)) == 0);

  task automatic env_clear();
    win_phase = 0;
    win_stopped = 1'b0;
    stop_cycle = -1;
    stop_id = -1;
    fft_left = 0;
    lag_left = 0;
    ft_left = 0;
    ring.delete();
    fifo.delete();
    acq_left = 0;
    acq_gap = 0;
    ring_at_invalidate = -1;
  endtask

  // The model reacts between clock edges, so it never races the controller's flops
  always @(negedge clk) begin
    win_all_boundary <= 1'b0;
    if (!rst_n) begin
      env_clear();
    end else begin
      // Window, frozen with the FFT group
      if (pwr_fft_enable && env_window && !win_stopped) begin
        if (win_phase == sym_clocks - 1) begin
          win_phase = 0;
          win_all_boundary <= 1'b1;
          win_all_tag.count <= sym_count;
          win_all_tag.win_pos <= '0;
          win_all_tag.frame_known <= 1'b0;
          win_all_tag.sym_in_frame <= '0;
          win_all_tag.frame <= '0;
          if (fft_left != 0) begin
            $display("ERROR %0t: model FFT overrun", $time);
            errors++;
          end
          fft_left = fft_clocks;
          fft_id   = sym_id;
          if (request_cycle >= 0 && cyc > request_cycle) boundaries_after_request++;

          // Stop contract: the boundary seen with the stop high is the last
          if (pwr_win_stop) begin
            win_stopped = 1'b1;
            stop_cycle = cyc;
            stop_count = sym_count;
            stop_id = sym_id;
          end
          sym_id++;
          sym_count = (sym_count == SYM_CNT_W'(SYM_MOD - 1)) ? '0 : sym_count + 1'b1;
        end else begin
          win_phase++;
        end
      end

      // Stop contract, seen on the boundary the controller samples
      if (pwr_fft_enable && fft_left != 0) begin
        fft_left--;
        if (fft_left == 0) begin
          lag_left = ce_lag;
          lag_id   = fft_id;
        end
      end
      if (pwr_ft_enable && pwr_fft_enable && lag_left == ce_lag && ft_left == 0) begin
        ft_left = ft_clocks;
      end else if (pwr_ft_enable && ft_left != 0) begin
        ft_left--;
      end

      // Carrier path: the drained symbol enters the ring and the oldest leaves for the FIFO
      if (pwr_carrier_enable && lag_left != 0) begin
        lag_left--;
        if (lag_left == 0 && env_locked) begin
          ring.push_back(lag_id);
          if (ring.size() > RING_SYMBOLS) begin
            int out_id;
            out_id = ring.pop_front();
            for (int k = 0; k < BEATS_PER_SYMBOL; k++) begin
              fifo.push_back('{id: out_id, index: k, last: (k == BEATS_PER_SYMBOL - 1),
                             truncated: 1'b0});
            end
          end
        end
      end
      if (pwr_carrier_enable && pwr_ce_invalidate) begin
        ring_at_invalidate = ring.size();
        ring.delete();
      end

      // Output stage: the presented beat stays until taken
      if (pwr_carrier_enable && fifo.size() != 0 && ready_now) begin
        sink.push_back(fifo.pop_front());
      end
      if (pwr_carrier_enable && pwr_eq_flush && fifo.size() != 0) begin
        beat_t head;
        head = fifo[0];
        fifo.delete();
        fifo.push_back(head);
        if (!head.last) begin
          fifo.push_back('{id: head.id, index: -1, last: 1'b1, truncated: 1'b1});
        end
      end

      // Acquisition attempts while allowed
      if (env_acquire && pwr_acq_enable_allow) begin
        if (acq_left != 0) begin
          acq_left--;
        end else if (acq_gap != 0) begin
          acq_gap--;
        end else begin
          acq_left = acq_clocks;
          acq_gap  = 3;
        end
      end
    end
  end

  // Event log
  int          discard_count = 0;
  int          drain_events = 0;
  int          wake_events = 0;
  int          invalidate_count = 0;
  int          flush_count = 0;
  longint      invalidate_cycle = -1;
  longint      flush_cycle = -1;
  longint      restore_cycle = -1;
  longint      warm_cycle = -1;
  longint      cold_cycle = -1;
  longint      asleep_cycle = -1;
  longint      tuner_rise_cycle = -1;
  longint      tuner_fall_cycle = -1;
  longint      gate_cycle = -1;
  int          sink_at_gate = -1;
  msh_retain_t retain_at_gate;
  msh_retain_t retain_at_restore;
  msh_keeper_t keeper_at_restore;
  logic        tuner_prev = 1'b1;
  logic        carrier_prev = 1'b1;
  bit          asleep_low_at_restore = 1'b0;
  logic        hold_prev = 1'b0;
  longint      hold_rise_cycle = -1;
  longint      hold_fall_cycle = -1;
  longint      wake_event_cycle = -1;
  longint      stop_rise_cycle = -1;
  longint      stop_fall_cycle = -1;
  logic        stop_prev = 1'b0;
  logic        asleep_prev = 1'b0;

  // Gate expected from the entry rule, independent of the design's state. The drain ends in the
  // clock after the first clock from the invalidate i on with eq_pwr_busy low. The gate g is then
  // the first clock, from that one and no earlier than the last discard event (i + n for n symbols
  // completed after the request, at least i + 1), in which every busy flag is low.
  typedef enum int {
    GATE_NONE,
    GATE_DRAIN,
    GATE_IDLE
  } gate_phase_e;

  gate_phase_e gate_phase = GATE_NONE;
  longint      entry_boundaries = 0;
  longint      expected_discards = 0;
  longint      discards_seen = 0;
  longint      gate_earliest = -1;
  longint      expected_gate = -1;

  task automatic log_clear();
    discard_count = 0;
    drain_events = 0;
    wake_events = 0;
    invalidate_count = 0;
    flush_count = 0;
    invalidate_cycle = -1;
    flush_cycle = -1;
    restore_cycle = -1;
    warm_cycle = -1;
    cold_cycle = -1;
    asleep_cycle = -1;
    hold_rise_cycle = -1;
    hold_fall_cycle = -1;
    tuner_rise_cycle = -1;
    tuner_fall_cycle = -1;
    gate_cycle = -1;
    boundaries_after_request = 0;
    sink_at_gate = -1;
    wake_event_cycle = -1;
    stop_rise_cycle = -1;
    stop_fall_cycle = -1;
    expected_gate = -1;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (pwr_reg_sleep_discard) discard_count++;
      if (pwr_reg_drain_timeout) drain_events++;
      if (pwr_reg_wake) begin
        wake_events++;
        wake_event_cycle = cyc;
      end
      if (pwr_ce_invalidate) begin
        invalidate_count++;
        invalidate_cycle = cyc;
      end
      if (pwr_eq_flush) begin
        flush_count++;
        flush_cycle = cyc;
      end
      if (pwr_restore) begin
        restore_cycle = cyc;
        retain_at_restore = pwr_all_retain;
        keeper_at_restore = pwr_keeper;
        asleep_low_at_restore = !pwr_reg_asleep;
      end
      if (pwr_track_warm_start) warm_cycle = cyc;
      if (pwr_track_cold_start) cold_cycle = cyc;
      if (pwr_reg_asleep && asleep_cycle < 0) asleep_cycle = cyc;
      if (pwr_core_hold && !hold_prev) hold_rise_cycle = cyc;
      if (!pwr_core_hold && hold_prev) hold_fall_cycle = cyc;
      hold_prev = pwr_core_hold;
      if (tuner_enable && !tuner_prev) tuner_rise_cycle = cyc;
      if (!tuner_enable && tuner_prev) tuner_fall_cycle = cyc;
      if (!pwr_carrier_enable && carrier_prev) begin
        gate_cycle   = cyc;
        sink_at_gate = sink.size();
        if (eq_pwr_busy || ce_pwr_busy) begin
          $display("ERROR %0t: carrier group gated with data in flight", $time);
          errors++;
        end
      end
      if (pwr_win_stop && !stop_prev) stop_rise_cycle = cyc;
      if (!pwr_win_stop && stop_prev) stop_fall_cycle = cyc;

      // Symbols completed after the request, each one discard event from i + 1 on
      if (reg_pwr_sleep) begin
        entry_boundaries = 0;
      end else if (win_all_boundary) begin
        entry_boundaries++;
      end
      if (pwr_ce_invalidate) begin
        expected_discards = entry_boundaries;
        discards_seen = 0;
        gate_phase = GATE_DRAIN;
      end
      if (pwr_reg_sleep_discard) begin
        discards_seen++;
        check(
            invalidate_cycle >= 0 && discards_seen <= expected_discards &&
                cyc == invalidate_cycle + discards_seen,
            $sformatf(
            "discard event %0d at i + %0d, want one in each clock from i + 1 to i + %0d",
            discards_seen,
            cyc - invalidate_cycle,
            expected_discards
            ));
      end

      // Expected gate, and all_pwr_retain as it is in that clock
      if (gate_phase == GATE_DRAIN && !eq_pwr_busy) begin
        gate_earliest = invalidate_cycle + ((expected_discards > 1) ? expected_discards : 1);
        if (gate_earliest < cyc + 1) gate_earliest = cyc + 1;
        gate_phase = GATE_IDLE;
      end else if (gate_phase == GATE_IDLE && cyc >= gate_earliest && !acq_pwr_busy && !fft_pwr_busy &&
                   !ce_pwr_busy && !eq_pwr_busy && !ft_pwr_busy) begin
        expected_gate = cyc;
        retain_at_gate = all_pwr_retain;
        gate_phase = GATE_NONE;
      end
      if (pwr_reg_asleep && !asleep_prev) begin
        check(expected_gate >= 0 && cyc == expected_gate + 1, $sformatf(
              "asleep from i + %0d, the rule gives the gate at i + %0d",
              cyc - invalidate_cycle,
              expected_gate - invalidate_cycle
              ));
      end

      asleep_prev  = pwr_reg_asleep;
      stop_prev    = pwr_win_stop;
      tuner_prev   = tuner_enable;
      carrier_prev = pwr_carrier_enable;
    end else begin
      gate_phase   = GATE_NONE;
      asleep_prev  = 1'b0;
      stop_prev    = 1'b0;
      tuner_prev   = 1'b1;
      carrier_prev = 1'b1;
    end
  end

  // Stimulus helpers
  // Stimulus changes 1 ns after the edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic pulse_sleep();
    reg_pwr_sleep = 1'b1;
    step();
    request_cycle = cyc - 1;
    reg_pwr_sleep = 1'b0;
  endtask

  task automatic pulse_wake();
    reg_pwr_wake = 1'b1;
    step();
    reg_pwr_wake = 1'b0;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) step();
  endtask

  // Waits without waking every clock, so long sleeps simulate fast
  task automatic wait_until_awake(input int limit);
    bit awake;
    awake = 1'b0;
    fork
      begin
        wait (pwr_fft_enable && !pwr_reg_asleep && u_dut.state_q == 0);
        awake = 1'b1;
      end
      /* verilator lint_off ZERODLY */
      #(longint'(limit) * 10);
      /* verilator lint_on ZERODLY */
    join_any
    disable fork;
    @(negedge clk);
    step();
    check(awake, "controller did not return awake within the cycle limit");
    // Let the log see the wake pulses
    wait_cycles(2);
  endtask

  task automatic wait_asleep(input int limit);
    int n;
    n = 0;
    while (!pwr_reg_asleep && n < limit) begin
      step();
      n++;
    end
    check(n < limit, "controller did not reach sleep within the cycle limit");
    wait_cycles(2);
  endtask

  function automatic msh_retain_t random_retain(input msh_mode_e mode, input msh_guard_e guard);
    msh_retain_t value;
    value = '0;
    value.valid = 1'b1;
    value.nco_freq = NCO_FREQ_W'($urandom);
    value.rate_corr = RATE_W'($urandom);
    for (int a = 0; a < ANTENNAS; a++) begin
      value.tuner_gain[a] = GAIN_W'($urandom);
      value.cond[a] = random_cond();
      value.branch.state[a].state = msh_branch_e'($urandom);
      value.branch.state[a].disable_pending = 1'($urandom);
      value.branch.weight[a] = msh_weight_t'($urandom);
      value.branch.root[a] = msh_weight_t'($urandom);
    end
    value.branch.enable = msh_branch_mask_t'($urandom);
    value.mode = mode;
    value.guard = guard;
    value.int_offset = INT_OFFSET_W'($urandom);
    value.pilot_phase = 2'($urandom);
    value.win_pos = WIN_POS_W'($urandom);
    value.tps_word = {4'($urandom), $urandom, $urandom};
    value.tps_lock = 1'b1;
    value.frame_offset = SYM_CNT_W'($urandom_range(0, SYM_MOD - 1));
    value.ft_profile = random_profile();
    return value;
  endfunction

  function automatic msh_ft_profile_t random_profile();
    msh_ft_profile_t value;
    value.valid  = 1'($urandom);
    value.first  = FT_PATH_W'($urandom);
    value.spread = FT_PATH_W'($urandom);
    return value;
  endfunction

  function automatic msh_cond_retain_t random_cond();
    msh_cond_retain_t value;
    value.dc_i = COND_DC_W'($urandom);
    value.dc_q = COND_DC_W'($urandom);
    value.dc_stage = COND_DC_STAGE_W'($urandom);
    value.iq_gain = COND_IQ_W'($urandom);
    value.iq_phase = COND_IQ_W'($urandom);
    return value;
  endfunction

  // Live input conditioning state and channel profile: new values in every clock, awake or
  // asleep, so only a capture in the gate clock gives the retained value
  bit retain_live = 1'b1;

  initial begin
    forever begin
      @(posedge clk);
      #1;
      if (retain_live) begin
        all_pwr_retain.ft_profile = random_profile();
        for (int a = 0; a < ANTENNAS; a++) all_pwr_retain.cond[a] = random_cond();
      end
    end
  end

  // State handed over at the last restore: every field as in the gate clock, valid as given
  task automatic check_retained(input bit valid, input string what);
    check(restore_cycle >= 0, $sformatf("%s: no restore", what));
    check(retain_at_restore.cond == retain_at_gate.cond, $sformatf(
          "%s: conditioning state %h at the restore, %h in the gate clock",
          what,
          retain_at_restore.cond,
          retain_at_gate.cond
          ));
    check(retain_at_restore.ft_profile == retain_at_gate.ft_profile, $sformatf(
          "%s: channel profile %h at the restore, %h in the gate clock",
          what,
          retain_at_restore.ft_profile,
          retain_at_gate.ft_profile
          ));
    check(retain_at_restore == {valid, retain_at_gate[$bits(msh_retain_t)-2:0]}, $sformatf(
          "%s: retained state differs from the state in the gate clock", what));
  endtask

  // Reference keeper from the stated arithmetic: E clocks after the last boundary are
  // floor(E / (4 rate)) elementary samples, rate exact in its fixed-point value
  function automatic int unsigned symbol_samples(input msh_mode_e mode, input msh_guard_e guard);
    int unsigned size;
    size = 2048 << int'(mode);
    return size + (size >> (5 - int'(guard)));
  endfunction

  task automatic check_keeper(input longint elapsed, input logic [RATE_W-1:0] rate,
                              input msh_mode_e mode, input msh_guard_e guard,
                              input logic [SYM_CNT_W-1:0] last_count, input real ideal_rate);
    longint unsigned samples;
    longint unsigned symbols;
    int unsigned length;
    int unsigned expected_count;
    int unsigned expected_to_boundary;
    real ideal_samples;
    real phase_error;
    length = symbol_samples(mode, guard);
    samples = (longint'(elapsed) << RATE_FRAC_W) / (longint'(rate) * 4);
    symbols = samples / longint'(length);
    expected_count = (int'(last_count) + 1 + int'(symbols % longint'(SYM_MOD))) % SYM_MOD;
    expected_to_boundary = length - int'(samples % longint'(length));
    check(keeper_at_restore.sym_count == SYM_CNT_W'(expected_count), $sformatf(
          "keeper count %0d, model %0d", keeper_at_restore.sym_count, expected_count));
    check(keeper_at_restore.samples_to_boundary == SAMPLE_CNT_W'(expected_to_boundary), $sformatf(
          "keeper samples to boundary %0d, model %0d",
          keeper_at_restore.samples_to_boundary,
          expected_to_boundary
          ));
    ideal_samples = real'(elapsed) / (4.0 * ideal_rate);
    phase_error   = real'(samples) - ideal_samples;
    check(phase_error > -1.0 && phase_error <= 0.001, $sformatf(
          "keeper phase error %f samples against the ideal rate", phase_error));
    $display("keeper: %0d clocks, %0d samples, %0d symbols, count %0d, to boundary %0d, error %f",
             elapsed, samples, symbols, keeper_at_restore.sym_count,
             keeper_at_restore.samples_to_boundary, phase_error);
  endtask

  // Fresh start of the controller and the model
  task automatic start_run(input bit locked);
    rst_n = 1'b0;
    reg_pwr_sleep = 1'b0;
    reg_pwr_wake = 1'b0;
    env_locked = locked;
    env_window = locked;
    env_acquire = !locked;
    tready_low = 1'b0;
    ready_period = 1;
    request_cycle = -1;
    sink.delete();
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    log_clear();
  endtask

  // Every symbol completed before the request left the output whole, in order
  task automatic check_symbols_out(input int last_before);
    int expected[$];
    int beats[int];
    foreach (sink[i]) begin
      if (!beats.exists(sink[i].id)) beats[sink[i].id] = 0;
      beats[sink[i].id]++;
      check(!sink[i].truncated, $sformatf("symbol %0d truncated", sink[i].id));
      if (i > 0) begin
        check(
            sink[i].id > sink[i-1].id ||
              (sink[i].id == sink[i-1].id && sink[i].index == sink[i-1].index + 1),
            "output order");
      end
    end
    for (int id = 0; id <= last_before; id++) begin
      check(beats.exists(id) && beats[id] == BEATS_PER_SYMBOL, $sformatf(
            "symbol %0d before the request not fully output", id));
    end
    check(!beats.exists(last_before + 1), "symbol after the request was output");
  endtask

  // Tests

  // Sleep request in the middle of a symbol while locked, wake at the wake time
  task automatic test_burst();
    int last_before;
    longint wake_time;
    start_run(1'b1);
    all_pwr_retain = random_retain(MODE_8K, GUARD_1_32);
    track_pwr_rate = RATE_W'(longint'(1.75 * (2.0 ** RATE_FRAC_W)));
    wake_time = 20000;
    cfg.wake_time = 32'(wake_time);
    cfg.tuner_lead = 24'd3000;
    cfg.drain_timeout = 24'd5000;
    wait_cycles(sym_clocks * 6 + 137);
    pulse_sleep();
    last_before = sym_id - 1;
    wait_asleep(20 * sym_clocks);
    check(boundaries_after_request == 3, $sformatf(
          "%0d boundaries between request and stop, want 3", boundaries_after_request));
    check(stop_id == last_before + 3, "window did not stop on the third symbol");
    check(ring_at_invalidate == 3, $sformatf(
          "ring held %0d symbols at invalidate, want 3", ring_at_invalidate));
    check(invalidate_count == 1, "one invalidate per entry");
    check(flush_count == 0 && drain_events == 0, "no flush without a timeout");
    check_symbols_out(last_before);
    all_pwr_retain = random_retain(MODE_2K, GUARD_1_4);
    wait_until_awake(int'(wake_time) + 100);
    check(discard_count == 3, $sformatf("%0d discard events, want 3", discard_count));
    check(restore_cycle == request_cycle + wake_time, $sformatf(
          "restore at %0d clocks after the request, want %0d",
          restore_cycle - request_cycle,
          wake_time
          ));
    check(warm_cycle == restore_cycle && cold_cycle < 0, "warm start with the restore");
    check_retained(1'b1, "burst");
    check(pwr_all_retain == retain_at_restore, "retained state changed after the restore");
    check(wake_events == 1, "one wake event");
    check(asleep_cycle == gate_cycle, "asleep flag rises with the gated groups");
    check(asleep_low_at_restore, "asleep flag still high in the restore clock");
    check(hold_rise_cycle == gate_cycle && hold_fall_cycle == restore_cycle + 1,
          "core reset hold not from the gated clock to the clock after the restore");
    check_keeper(restore_cycle - stop_cycle, track_pwr_rate, MODE_8K, GUARD_1_32, stop_count, 1.75);
    // Reception resumes
    env_clear();
    wait_cycles(sym_clocks * 2);
    check(
        pwr_front_enable && pwr_fft_enable && pwr_carrier_enable && pwr_ft_enable &&
          pwr_acq_enable_allow && tuner_enable && !pwr_win_stop,
        "enables back after the wake");
  endtask

  // Output held off by tready low: drains late but within the timeout
  task automatic test_drain_slow();
    int last_before;
    start_run(1'b1);
    all_pwr_retain = random_retain(MODE_2K, GUARD_1_8);
    track_pwr_rate = RATE_W'(longint'(2.0 * (2.0 ** RATE_FRAC_W)));
    cfg.wake_time = 32'd40000;
    cfg.tuner_lead = 24'd100;
    cfg.drain_timeout = 24'd3000;
    ready_period = 3;
    wait_cycles(sym_clocks * 5 + 11);
    tready_low = 1'b1;
    pulse_sleep();
    last_before = sym_id - 1;
    while (!pwr_ce_invalidate) step();
    wait_cycles(1000);
    check(eq_pwr_busy && !pwr_reg_asleep, "entry waits for the FIFO");
    tready_low = 1'b0;
    wait_asleep(4000);
    check(flush_count == 0 && drain_events == 0, "no flush when drained within the timeout");
    check_symbols_out(last_before);
    wait_until_awake(50000);
  endtask

  // Drain timeout with tready low: the presented beat stays, the rest goes, the symbol closes
  task automatic test_drain_timeout();
    beat_t head;
    int sink_before;
    longint timeout;
    start_run(1'b1);
    all_pwr_retain = random_retain(MODE_2K, GUARD_1_8);
    track_pwr_rate = RATE_W'(longint'(2.0 * (2.0 ** RATE_FRAC_W)));
    timeout = 700;
    cfg.wake_time = 32'd60000;
    cfg.tuner_lead = 24'd100;
    cfg.drain_timeout = 24'(timeout);
    wait_cycles(sym_clocks * 5 + 203);
    // Stop the output mid-symbol before the request
    while (!(fifo.size() > 3 && fifo[0].index == 2)) step();
    tready_low = 1'b1;
    pulse_sleep();
    while (!pwr_eq_flush) begin
      step();
      check(pwr_carrier_enable, "carrier group gated before the flush");
    end
    head = fifo[0];
    sink_before = sink.size();
    step();
    check(flush_cycle == invalidate_cycle + timeout + 1, $sformatf(
          "flush %0d clocks after invalidate, want %0d", flush_cycle - invalidate_cycle, timeout + 1
          ));
    check(fifo.size() == 2, $sformatf("FIFO holds %0d beats after the flush, want 2", fifo.size()));
    check(fifo[0].id == head.id && fifo[0].index == head.index, "presented beat withdrawn");
    check(fifo[1].last && fifo[1].truncated && fifo[1].id == head.id, "no truncated closing beat");
    wait_cycles(200);
    check(!pwr_reg_asleep && pwr_carrier_enable, "gated before the two beats were taken");
    tready_low = 1'b0;
    wait_asleep(1000);
    check(sink.size() == sink_before + 2, "two beats after the flush");
    check(sink[sink_before].id == head.id && sink[sink_before].index == head.index,
          "kept beat accepted");
    check(sink[sink_before+1].last && sink[sink_before+1].truncated, "closing beat accepted last");
    check(sink_at_gate == sink.size(), "carrier group gated before both beats were accepted");
    check(drain_events == 1 && flush_count == 1, "one drain timeout event and one flush");
    wait_until_awake(70000);
    check(warm_cycle >= 0, "warm start after a drain timeout");
  endtask

  // Wake request while the three symbols are still coming in: the entry is cancelled
  task automatic test_cancel_before_stop();
    int ids_before;
    start_run(1'b1);
    all_pwr_retain = random_retain(MODE_8K, GUARD_1_4);
    track_pwr_rate = RATE_W'(longint'(1.75 * (2.0 ** RATE_FRAC_W)));
    cfg.wake_time = 32'd100000;
    cfg.tuner_lead = 24'd10;
    cfg.drain_timeout = 24'd5000;
    wait_cycles(sym_clocks * 5 + 50);
    pulse_sleep();
    while (boundaries_after_request < 2) step();
    wait_cycles(10);
    check(pwr_win_stop, "stop raised after the second boundary");
    pulse_wake();
    wait_cycles(3);
    check(!pwr_win_stop, "stop dropped on cancel");
    check(wake_events == 1, "cancel gives a wake event");
    ids_before = sym_id;
    wait_cycles(sym_clocks * 6);
    check(!win_stopped && sym_id == ids_before + 6, "window kept running after the cancel");
    check(invalidate_count == 0 && discard_count == 0 && gate_cycle < 0 && restore_cycle < 0,
          "cancelled entry left no trace");
    check(tuner_fall_cycle < 0, "tuner stayed on");
    // The same by the wake time
    cfg.wake_time = 32'(sym_clocks + 40);
    log_clear();
    pulse_sleep();
    wait_cycles(sym_clocks + 60);
    check(wake_events == 1 && !pwr_win_stop && !win_stopped && invalidate_count == 0,
          "wake time before the window stopped cancels");
    wait_cycles(sym_clocks * 4);
    check(!win_stopped, "window still running");
  endtask

  // Wake request after the window stopped: the entry finishes and the warm path starts at once
  task automatic test_wake_after_stop();
    longint wake_cycle;
    start_run(1'b1);
    all_pwr_retain = random_retain(MODE_4K, GUARD_1_16);
    track_pwr_rate = RATE_W'(longint'(1.75 * (1.0 + 31e-6) * (2.0 ** RATE_FRAC_W)));
    cfg.wake_time = 32'd900000;
    cfg.tuner_lead = 24'd1000;
    cfg.drain_timeout = 24'd5000;
    wait_cycles(sym_clocks * 5 + 77);
    pulse_sleep();
    while (!win_stopped) step();
    wait_cycles(30);
    check(u_dut.state_q != 0, "entry in progress");
    pulse_wake();
    wake_cycle = cyc;
    wait_until_awake(5000);
    check(invalidate_count == 1 && discard_count == 3, "entry finished after a late wake");
    check(expected_gate >= 0 && restore_cycle == expected_gate + 2,
          "warm path did not start in the clock after the entry finished");
    check(warm_cycle == restore_cycle, "warm start with the restore");
    check_retained(1'b1, "late wake");
    check(hold_rise_cycle == asleep_cycle && hold_fall_cycle == restore_cycle + 1,
          "core reset not held from the one asleep clock to the clock after the restore");
    check(tuner_fall_cycle < 0, "tuner stayed on through a pending wake");
    check(wake_events == 1, "one wake event");
    check_keeper(restore_cycle - stop_cycle, track_pwr_rate, MODE_4K, GUARD_1_16, stop_count,
                 1.75 * (1.0 + 31e-6));
  endtask

  // Wake at the programmed time with the tuner lead
  task automatic test_wake_time();
    longint wake_time;
    longint lead;
    start_run(1'b1);
    all_pwr_retain = random_retain(MODE_2K, GUARD_1_32);
    track_pwr_rate = RATE_W'(longint'(2.8 * (2.0 ** RATE_FRAC_W)));
    wake_time = 31234;
    lead = 4321;
    cfg.wake_time = 32'(wake_time);
    cfg.tuner_lead = 24'(lead);
    cfg.drain_timeout = 24'd5000;
    wait_cycles(sym_clocks * 4 + 5);
    pulse_sleep();
    wait_asleep(20 * sym_clocks);
    check(tuner_fall_cycle == expected_gate + 1, "tuner drops with the sleep");
    wait_until_awake(int'(wake_time) + 10);
    check(tuner_rise_cycle == request_cycle + wake_time - lead, $sformatf(
          "tuner rose %0d clocks before the wake, want %0d",
          request_cycle + wake_time - tuner_rise_cycle,
          lead
          ));
    check(restore_cycle == request_cycle + wake_time, "restore at the wake time");
    check_keeper(restore_cycle - stop_cycle, track_pwr_rate, MODE_2K, GUARD_1_32, stop_count, 2.8);
  endtask

  // Keeper over a long sleep at plus and minus 50 ppm
  task automatic keeper_case(input msh_mode_e mode, input msh_guard_e guard, input real ppm,
                             input real symbols_off);
    real rate;
    longint wake_time;
    longint clocks_per_symbol;
    start_run(1'b1);
    rate = 1.75 * (1.0 + ppm * 1e-6);
    all_pwr_retain = random_retain(mode, guard);
    track_pwr_rate = RATE_W'(longint'(rate * (2.0 ** RATE_FRAC_W) + 0.5));
    clocks_per_symbol = longint'(real'(symbol_samples(mode, guard)) * 4.0 * rate);
    wake_time = longint'(symbols_off * real'(clocks_per_symbol));
    cfg.wake_time = 32'(wake_time);
    cfg.tuner_lead = 24'd64000;
    cfg.drain_timeout = 24'd5000;
    sym_count = SYM_CNT_W'($urandom_range(0, SYM_MOD - 1));
    wait_cycles(sym_clocks * 4 + 99);
    pulse_sleep();
    wait_asleep(20 * sym_clocks);
    wait_until_awake(int'(wake_time) + 10);
    check(restore_cycle == request_cycle + wake_time, "restore at the wake time");
    check_keeper(restore_cycle - stop_cycle, track_pwr_rate, mode, guard, stop_count,
                 real'(track_pwr_rate) / (2.0 ** RATE_FRAC_W));
    $display(
        "keeper against the unquantized rate: %f samples",
        real'((longint'(restore_cycle - stop_cycle) << RATE_FRAC_W) / (longint'(track_pwr_rate) * 4)) - real'(restore_cycle - stop_cycle) / (4.0 * rate));
  endtask

  task automatic test_keeper();
    keeper_case(MODE_8K, GUARD_1_32, 50.0, 21.37);
    keeper_case(MODE_8K, GUARD_1_4, -50.0, 13.61);
    keeper_case(MODE_2K, GUARD_1_32, -50.0, 290.5);
    keeper_case(MODE_2K, GUARD_1_8, 50.0, 97.83);
    // Consecutive wake clocks catch any off-by-one in the elapsed count
    for (int k = 0; k < 16; k++) begin
      keeper_case(MODE_2K, GUARD_1_32, 50.0, 2.0 + real'(k) / 14784.0);
    end
  endtask

  // Sleep before lock: acquisition is let finish its attempt, nothing valid is kept
  task automatic test_cold();
    start_run(1'b0);
    all_pwr_retain = random_retain(MODE_8K, GUARD_1_32);
    track_pwr_rate = RATE_W'(longint'(1.75 * (2.0 ** RATE_FRAC_W)));
    cfg.wake_time = 32'd5000;
    cfg.tuner_lead = 24'd100;
    cfg.drain_timeout = 24'd1000;
    wait_cycles(45);
    check(acq_pwr_busy, "acquisition attempt in progress");
    pulse_sleep();
    wait_asleep(2000);
    check(!acq_pwr_busy, "acquisition gated while busy");
    wait_until_awake(6000);
    check(cold_cycle == request_cycle + 5000 && restore_cycle < 0 && warm_cycle < 0,
          "cold start at the wake time without a restore");
    check(!pwr_all_retain.valid, "retained state marked valid before lock");
    check(pwr_all_retain == {1'b0, retain_at_gate[$bits(msh_retain_t)-2:0]},
          "state before lock not taken in the gate clock");
    check(discard_count == 0, "no discard before lock");
    check(pwr_keeper == '0, "keeper given without a lock");
  endtask

  // Lock lost after the first boundary of a locked entry: the count ends once acquisition can no
  // longer place a window, nothing valid is retained and the wake is a cold start
  task automatic test_lock_lost();
    start_run(1'b1);
    all_pwr_retain = random_retain(MODE_2K, GUARD_1_8);
    track_pwr_rate = RATE_W'(longint'(2.0 * (2.0 ** RATE_FRAC_W)));
    cfg.wake_time = 32'd20000;
    cfg.tuner_lead = 24'd100;
    cfg.drain_timeout = 24'd3000;
    wait_cycles(sym_clocks * 5 + 37);
    pulse_sleep();
    while (boundaries_after_request < 1) step();
    wait_cycles(7);
    check(u_dut.state_q == msh_power_pkg::PWR_COUNT, "entry still counting its boundaries");
    env_locked  = 1'b0;
    env_window  = 1'b0;
    env_acquire = 1'b1;
    wait_asleep(20 * sym_clocks);
    check(!pwr_all_retain.valid, "retained state valid after the lock was lost");
    wait_until_awake(25000);
    check(cold_cycle == request_cycle + 20000 && warm_cycle < 0, "cold start at the wake time");
  endtask

  // WARM_START cleared: a locked entry wakes cold with the restore (for the gain) and its keeper;
  // the bit is read in the wake clock, so setting it during the next sleep makes that wake warm
  task automatic test_warm_off();
    start_run(1'b1);
    all_pwr_retain = random_retain(MODE_2K, GUARD_1_8);
    track_pwr_rate = RATE_W'(longint'(2.0 * (2.0 ** RATE_FRAC_W)));
    cfg.wake_time = 32'd20000;
    cfg.tuner_lead = 24'd100;
    cfg.drain_timeout = 24'd3000;
    cfg.warm_start = 1'b0;
    wait_cycles(sym_clocks * 5 + 71);
    pulse_sleep();
    wait_asleep(20 * sym_clocks);
    check(discard_count == 3 && invalidate_count == 1, "locked entry runs whole");
    check(pwr_all_retain.valid, "locked entry retained nothing");
    wait_until_awake(25000);
    check(cold_cycle == request_cycle + 20000 && restore_cycle == cold_cycle && warm_cycle < 0,
          "cold start with the restore at the wake time");
    check_retained(1'b1, "cold wake after a locked entry");
    check_keeper(restore_cycle - stop_cycle, track_pwr_rate, MODE_2K, GUARD_1_8, stop_count, 2.0);
    env_clear();
    wait_cycles(sym_clocks * 5 + 13);
    log_clear();
    pulse_sleep();
    wait_asleep(20 * sym_clocks);
    cfg.warm_start = 1'b1;
    wait_until_awake(25000);
    check(warm_cycle == request_cycle + 20000 && restore_cycle == warm_cycle && cold_cycle < 0,
          "warm start with WARM_START set in the wake clock");
    check_retained(1'b1, "second entry");
  endtask

  // WAKE_TIME 0 to 3: the wake time is reached in q + max(WAKE_TIME - 1, 1), so a locked entry is
  // cancelled there and the WAKE event follows in the next clock
  task automatic test_short_wake();
    longint due;
    start_run(1'b1);
    all_pwr_retain = random_retain(MODE_2K, GUARD_1_8);
    track_pwr_rate = RATE_W'(longint'(2.0 * (2.0 ** RATE_FRAC_W)));
    cfg.tuner_lead = 24'd64000;
    cfg.drain_timeout = 24'd3000;
    wait_cycles(sym_clocks * 5 + 29);
    for (longint wake_time = 0; wake_time <= 3; wake_time++) begin
      cfg.wake_time = 32'(wake_time);
      log_clear();
      pulse_sleep();
      due = request_cycle + ((wake_time > 2) ? wake_time - 1 : 1);
      wait_cycles(8);
      check(wake_events == 1 && wake_event_cycle == due + 1, $sformatf(
            "WAKE_TIME %0d: %0d wake events, the last at q + %0d, want one at q + %0d",
            wake_time,
            wake_events,
            wake_event_cycle - request_cycle,
            due + 1 - request_cycle
            ));
      check(stop_rise_cycle < 0 && invalidate_count == 0 && asleep_cycle < 0 && !win_stopped,
            $sformatf("WAKE_TIME %0d: entry not cancelled", wake_time));
      check(tuner_fall_cycle < 0 && pwr_acq_enable_allow && pwr_fft_enable, $sformatf(
            "WAKE_TIME %0d: enables not kept through the cancel", wake_time));
      wait_cycles(sym_clocks + 17);
    end

    // Before lock the stop rises in q + 1 and the cancel in the same clock drops it again
    start_run(1'b0);
    cfg.wake_time = 32'd0;
    wait_cycles(40);
    pulse_sleep();
    wait_cycles(8);
    check(stop_rise_cycle == request_cycle + 1 && stop_fall_cycle == request_cycle + 2,
          "stop before lock not raised in q + 1 and dropped in q + 2");
    check(
        wake_events == 1 && wake_event_cycle == request_cycle + 2 && invalidate_count == 0 &&
            asleep_cycle < 0,
        "entry before lock not cancelled with WAKE_TIME 0");
    check(pwr_acq_enable_allow, "acquisition not allowed after the cancel");
  endtask

  // Tuner lead against the time left at the gate g. The tuner rises in q + WAKE_TIME - TUNER_LEAD,
  // and when that clock is g + 1 or earlier it stays on through the sleep.
  task automatic tuner_case(input longint wake_time, input longint lead, input longint gate_offset);
    longint rise;
    start_run(1'b1);
    all_pwr_retain = random_retain(MODE_2K, GUARD_1_32);
    track_pwr_rate = RATE_W'(longint'(2.0 * (2.0 ** RATE_FRAC_W)));
    cfg.wake_time = 32'(wake_time);
    cfg.tuner_lead = 24'(lead);
    cfg.drain_timeout = 24'd5000;
    wait_cycles(sym_clocks * 4 + 5);
    pulse_sleep();
    wait_asleep(20 * sym_clocks);
    wait_until_awake(int'(wake_time) + 10);
    if (gate_offset >= 0) begin
      check(expected_gate - request_cycle == gate_offset, $sformatf(
            "gate at q + %0d, the case was set up for q + %0d",
            expected_gate - request_cycle,
            gate_offset
            ));
    end
    check(restore_cycle == request_cycle + wake_time, "restore at the wake time");
    rise = request_cycle + wake_time - lead;
    if (rise <= expected_gate + 1) begin
      check(tuner_fall_cycle < 0 && tuner_enable, $sformatf(
            "lead %0d, %0d clocks left at the gate: tuner not kept on",
            lead,
            request_cycle + wake_time - expected_gate
            ));
    end else begin
      check(tuner_fall_cycle == expected_gate + 1 && tuner_rise_cycle == rise, $sformatf(
            "lead %0d: tuner off at g + %0d and on at q + %0d, want g + 1 and q + %0d",
            lead,
            tuner_fall_cycle - expected_gate,
            tuner_rise_cycle - request_cycle,
            rise - request_cycle
            ));
    end
    if (tuner_fall_cycle < 0) begin
      $display("tuner: wake time %0d, lead %0d, gate at q + %0d, tuner on throughout", wake_time,
               lead, expected_gate - request_cycle);
    end else begin
      $display("tuner: wake time %0d, lead %0d, gate at q + %0d, tuner off q + %0d to q + %0d",
               wake_time, lead, expected_gate - request_cycle, tuner_fall_cycle - request_cycle,
               tuner_rise_cycle - request_cycle - 1);
    end
  endtask

  task automatic test_tuner_lead();
    longint gate_offset;
    // A lead shorter than the sleep locates the gate for the cases at its edge
    tuner_case(20000, 1000, -1);
    gate_offset = expected_gate - request_cycle;
    check(tuner_fall_cycle == expected_gate + 1, "tuner not off from the first gated clock");
    tuner_case(20000, 20000 - gate_offset - 2, gate_offset);
    tuner_case(20000, 20000 - gate_offset - 1, gate_offset);
    tuner_case(20000, 20000, gate_offset);
    tuner_case(20000, 64000, gate_offset);
    tuner_case(20000, 0, gate_offset);
  endtask

  // Reset in the middle of an entry, then a request in the first clock after reset
  task automatic test_reset();
    start_run(1'b1);
    all_pwr_retain = random_retain(MODE_8K, GUARD_1_32);
    track_pwr_rate = RATE_W'(longint'(1.75 * (2.0 ** RATE_FRAC_W)));
    cfg.wake_time = 32'd30000;
    cfg.tuner_lead = 24'd100;
    cfg.drain_timeout = 24'd2000;
    wait_cycles(sym_clocks * 5 + 33);
    pulse_sleep();
    while (!win_stopped) step();
    wait_cycles(5);
    // Whole receiver reset: the model comes back unlocked and acquiring
    rst_n = 1'b0;
    env_locked = 1'b0;
    env_window = 1'b0;
    env_acquire = 1'b1;
    step();
    step();
    check(
        pwr_front_enable && pwr_fft_enable && pwr_carrier_enable && pwr_ft_enable &&
          pwr_acq_enable_allow && tuner_enable && !pwr_win_stop && !pwr_reg_asleep &&
          !pwr_ce_invalidate && !pwr_eq_flush && !pwr_restore && !pwr_reg_wake,
        "outputs at their reset values during reset");
    check(pwr_all_retain == '0, "retained state not cleared by the reset");
    wait_cycles(3);
    rst_n = 1'b1;
    log_clear();
    pulse_sleep();
    step();
    check(pwr_win_stop, "request in the first clock after reset not taken");
    wait_asleep(4000);
    wait_until_awake(31000);
    check(cold_cycle == request_cycle + 30000, "cold start at the wake time after the reset");
  endtask

  // Framing of everything output: a symbol starts at carrier 0, runs in order and ends with
  // tlast, either on its last carrier or on a truncated closing beat (the stream is still running,
  // so the last symbol may be open)
  task automatic check_framing();
    bit open;
    int open_id;
    int next_index;
    open = 1'b0;
    foreach (sink[i]) begin
      if (!open) begin
        check(sink[i].index == 0 && !sink[i].truncated, $sformatf(
              "symbol %0d does not start at its first carrier", sink[i].id));
        open_id = sink[i].id;
        next_index = 0;
        open = 1'b1;
      end
      if (sink[i].truncated) begin
        check(sink[i].id == open_id && sink[i].last, "closing beat outside its symbol");
      end else begin
        check(sink[i].id == open_id && sink[i].index == next_index, $sformatf(
              "beat %0d of symbol %0d out of order", sink[i].index, sink[i].id));
        next_index++;
      end
      if (sink[i].last) open = 1'b0;
    end
  endtask

  // Symbols first_id to last_id left whole
  task automatic check_range_out(input int first_id, input int last_id);
    int beats[int];
    foreach (sink[i]) begin
      if (!beats.exists(sink[i].id)) beats[sink[i].id] = 0;
      if (!sink[i].truncated) beats[sink[i].id]++;
    end
    for (int id = first_id; id <= last_id; id++) begin
      check(beats.exists(id) && beats[id] == BEATS_PER_SYMBOL, $sformatf(
            "symbol %0d before the request not fully output", id));
    end
  endtask

  // Random sleep cycles: request phase, wake by time or request (before or after the stop),
  // backpressure and drain timeouts, with the outcome predicted from the rules
  task automatic test_random();
    int         first_id;
    int         last_before;
    int         stall_clocks;
    bit         by_request;
    longint     wake_time;
    longint     wake_delay;
    longint     wake_clock;
    longint     expected_restore;
    bit         cancelled;
    int         warm_wakes;
    int         cancels;
    int         timeouts;
    int         late_wakes;
    msh_mode_e  mode;
    msh_guard_e guard;
    real        rate;
    start_run(1'b1);
    first_id = 0;
    warm_wakes = 0;
    cancels = 0;
    timeouts = 0;
    late_wakes = 0;
    // Enough cycles that every outcome comes several times, whatever the seed's draws
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      mode = msh_mode_e'($urandom_range(0, 2));
      guard = msh_guard_e'($urandom_range(0, 3));
      rate = (1.75 + 0.35 * real'($urandom_range(0, 3))) *
          (1.0 + real'($urandom_range(0, 100)) * 1e-6 - 50e-6);
      all_pwr_retain = random_retain(mode, guard);
      track_pwr_rate = RATE_W'(longint'(rate * (2.0 ** RATE_FRAC_W)));
      cfg.drain_timeout = 24'($urandom_range(40, 1500));
      cfg.tuner_lead = 24'($urandom_range(0, 3000));
      ready_period = $urandom_range(1, 4);
      stall_clocks = ($urandom_range(0, 2) == 0) ? $urandom_range(1200, 5000) : 0;
      by_request = $urandom_range(0, 1);
      wake_time = by_request ? 64'd4000000 : longint'($urandom_range(300, 30000));
      wake_delay = longint'($urandom_range(10, 3000));

      // Let the ring fill, then request at a random phase
      wait_cycles(sym_clocks * 4 + $urandom_range(0, sym_clocks - 1));
      cfg.wake_time = 32'(wake_time);
      log_clear();
      tready_low = (stall_clocks != 0);
      pulse_sleep();
      last_before = sym_id - 1;
      wake_clock  = request_cycle + wake_time - 1;
      fork
        begin
          if (stall_clocks != 0) begin
            wait_cycles(stall_clocks);
            tready_low = 1'b0;
          end
        end
        begin
          if (by_request) begin
            wait_cycles(int'(wake_delay) - 1);
            wake_clock = cyc;
            pulse_wake();
          end
        end
      join
      wait_until_awake(int'(wake_time) + 20000);
      tready_low = 1'b0;

      cancelled  = !win_stopped || stop_cycle < request_cycle || wake_clock < stop_cycle;
      if (cancelled) begin
        cancels++;
        check(!win_stopped && invalidate_count == 0 && gate_cycle < 0 && restore_cycle < 0,
              $sformatf("cycle %0d: cancel expected", cycle));
        check(wake_events == 1, "cancel gives one wake event");
      end else begin
        warm_wakes++;
        if (wake_clock <= expected_gate) late_wakes++;
        expected_restore = ((wake_clock > expected_gate) ? wake_clock : expected_gate + 1) + 1;
        check(restore_cycle == expected_restore, $sformatf(
              "cycle %0d: restore at %0d, want %0d", cycle, restore_cycle, expected_restore));
        check(warm_cycle == restore_cycle && cold_cycle < 0 && wake_events == 1,
              "warm start with the restore");
        check_retained(1'b1, $sformatf("cycle %0d", cycle));
        check(discard_count == 3 && invalidate_count == 1, "three symbols discarded");
        check(stop_id == last_before + 3, "window stopped on the third symbol");
        check_keeper(restore_cycle - stop_cycle, track_pwr_rate, mode, guard, stop_count,
                     real'(track_pwr_rate) / (2.0 ** RATE_FRAC_W));
        if (drain_events == 0) begin
          check(flush_count == 0, "flush without a timeout event");
          check_range_out(first_id, last_before);
        end else begin
          timeouts++;
          check(flush_count == 1 && drain_events == 1, "one flush per timeout");
        end
        // Reception restarts with an empty ring
        first_id = sym_id;
        win_stopped = 1'b0;
        win_phase = 0;
      end
    end
    check_framing();
    $display("random: %0d warm wakes (%0d late), %0d cancels, %0d drain timeouts", warm_wakes,
             late_wakes, cancels, timeouts);
    check(warm_wakes > 5 && late_wakes > 0 && cancels > 2 && timeouts > 2,
          "random cycles covered every outcome");
  endtask

  // Branch groups and tuner enables of the two-branch build. B1 is the second branch, and the
  // tests are only run with two branches.
  localparam int B1 = ANTENNAS - 1;

  bit record_branches = 1'b0;
  msh_branch_mask_t front_hist[longint];
  msh_branch_mask_t tuner_hist[longint];

  always @(posedge clk) begin
    if (rst_n && record_branches) begin
      front_hist[cyc] = pwr_branch_front_enable;
      tuner_hist[cyc] = tuner_enables;
      check(
          pwr_branch_fft_enable == pwr_branch_front_enable &&
                pwr_branch_ce_enable == pwr_branch_front_enable,
          $sformatf(
          "branch groups differ: front %b, FFT lane %b, estimator %b",
          pwr_branch_front_enable,
          pwr_branch_fft_enable,
          pwr_branch_ce_enable
          ));
    end
  end

  function automatic msh_branch_mask_t mask_of(input int bits);
    return msh_branch_mask_t'(bits);
  endfunction

  // Outputs of the current clock, after the stimulus of this clock settled
  task automatic expect_branches(input int groups, input int tuners, input string what);
    #1;
    check(pwr_branch_front_enable == mask_of(groups) && pwr_branch_fft_enable == mask_of(groups
          ) && pwr_branch_ce_enable == mask_of(groups), $sformatf(
          "%s: branch groups %b %b %b, want %b",
          what,
          pwr_branch_front_enable,
          pwr_branch_fft_enable,
          pwr_branch_ce_enable,
          mask_of(
              groups
          )
          ));
    check(tuner_enables == mask_of(tuners), $sformatf(
          "%s: tuner enables %b, want %b", what, tuner_enables, mask_of(tuners)));
    check(
        pwr_front_enable && pwr_fft_enable && pwr_carrier_enable && pwr_ft_enable &&
              pwr_acq_enable_allow,
        $sformatf("%s: a shared group is off while awake", what));
  endtask

  task automatic hold_branches(input int clocks, input int groups, input int tuners,
                               input string what);
    repeat (clocks) begin
      step();
      expect_branches(groups, tuners, what);
    end
  endtask

  task automatic set_branch(input int branch, input msh_branch_e state, input bit pending);
    branch_states[branch].state = state;
    branch_states[branch].disable_pending = pending;
  endtask

  task automatic test_branches();
    int boundaries;
    start_run(1'b1);
    cfg.branch_enable = mask_of(1);
    set_branch(0, BRANCH_IN_SERVICE, 1'b0);
    set_branch(B1, BRANCH_OFF, 1'b0);
    wait_cycles(sym_clocks * 3);
    expect_branches(1, 1, "branch 0 alone");

    // Join: on in the clock the mask is applied
    cfg.branch_enable = mask_of(3);
    set_branch(B1, BRANCH_SETTLING, 1'b0);
    expect_branches(3, 3, "join");
    hold_branches(20, 3, 3, "settling");
    set_branch(B1, BRANCH_IN_SERVICE, 1'b0);
    hold_branches(20, 3, 3, "in service");

    // A pending disable counts as enabled
    cfg.branch_enable = mask_of(1);
    set_branch(B1, BRANCH_IN_SERVICE, 1'b1);
    hold_branches(sym_clocks, 3, 3, "disable pending");

    // Leave: on while the estimator drains, off in the clock after its busy flag falls
    step();
    set_branch(B1, BRANCH_OFF, 1'b0);
    branch_busy[B1] = 1'b1;
    expect_branches(3, 3, "leave clock");
    hold_branches(6, 3, 3, "estimator draining");
    step();
    branch_busy[B1] = 1'b0;
    expect_branches(3, 3, "estimator busy falls");
    step();
    expect_branches(1, 1, "clock after the estimator's busy fell");
    hold_branches(20, 1, 1, "branch 1 off");

    // A settling branch that leaves with an idle estimator is off in the next clock
    cfg.branch_enable = mask_of(3);
    set_branch(B1, BRANCH_SETTLING, 1'b0);
    expect_branches(3, 3, "second join");
    hold_branches(5, 3, 3, "second settling");
    step();
    cfg.branch_enable = mask_of(1);
    set_branch(B1, BRANCH_OFF, 1'b0);
    expect_branches(3, 3, "leave while settling");
    step();
    expect_branches(1, 1, "clock after a leave with an idle estimator");

    // Enabled again while the estimator drains: never off
    cfg.branch_enable = mask_of(3);
    set_branch(B1, BRANCH_IN_SERVICE, 1'b0);
    hold_branches(10, 3, 3, "third join");
    step();
    cfg.branch_enable = mask_of(1);
    set_branch(B1, BRANCH_OFF, 1'b0);
    branch_busy[B1] = 1'b1;
    hold_branches(3, 3, 3, "draining before the new enable");
    cfg.branch_enable = mask_of(3);
    set_branch(B1, BRANCH_SETTLING, 1'b0);
    hold_branches(2, 3, 3, "enabled while draining");
    branch_busy[B1] = 1'b0;
    hold_branches(10, 3, 3, "drain over, branch enabled");
    set_branch(B1, BRANCH_IN_SERVICE, 1'b0);

    // Branch 0 alone disabled: its groups go, the shared groups and the window keep running
    cfg.branch_enable = mask_of(2);
    set_branch(0, BRANCH_IN_SERVICE, 1'b1);
    hold_branches(50, 3, 3, "branch 0 disable pending");
    step();
    set_branch(0, BRANCH_OFF, 1'b0);
    ring_branch = B1;
    branch_busy[0] = 1'b1;
    hold_branches(3, 3, 3, "branch 0 estimator draining");
    step();
    branch_busy[0] = 1'b0;
    expect_branches(3, 3, "branch 0 estimator busy falls");
    boundaries = 0;
    repeat (sym_clocks * 3) begin
      step();
      expect_branches(2, 2, "branch 1 alone");
      if (win_all_boundary) boundaries++;
    end
    check(boundaries == 3, $sformatf(
          "%0d boundaries in three symbols with branch 0 off, want 3", boundaries));

    // Branch 0 back
    cfg.branch_enable = mask_of(3);
    set_branch(0, BRANCH_SETTLING, 1'b0);
    ring_branch = 0;
    expect_branches(3, 3, "branch 0 joins again");
  endtask

  // Sleep with the two branches: everything off through the off-time, tuners by the release rule
  // for the branches on at the gate, and the gate's set kept across the wake until the tracking
  // unit shows its states again (R+4)
  task automatic branch_sleep_case(input int mask, input bit pending, input bit warm,
                                   input longint lead, input string what);
    longint wake_time;
    longint g;
    longint r;
    msh_branch_mask_t on_at_gate;
    start_run(1'b1);
    cfg.branch_enable = mask_of(3);
    set_branch(0, BRANCH_IN_SERVICE, 1'b0);
    set_branch(B1, BRANCH_IN_SERVICE, 1'b0);
    cfg.warm_start = warm;
    wait_cycles(sym_clocks * 3 + 17);
    cfg.branch_enable = mask_of(mask);
    if (!mask_of(mask) [0]) begin
      set_branch(0, BRANCH_OFF, 1'b0);
      ring_branch = B1;
    end
    if (!mask_of(mask) [B1]) set_branch(B1, pending ? BRANCH_IN_SERVICE : BRANCH_OFF, pending);
    on_at_gate = mask_of(mask) | (pending ? mask_of(2) : mask_of(0));
    all_pwr_retain = random_retain(MODE_2K, GUARD_1_4);
    track_pwr_rate = RATE_W'(longint'(1.75 * (2.0 ** RATE_FRAC_W)));
    wake_time = 12000;
    cfg.wake_time = 32'(wake_time);
    cfg.tuner_lead = 24'(lead);
    cfg.drain_timeout = 24'd5000;
    front_hist.delete();
    tuner_hist.delete();
    wait_cycles(5);
    record_branches = 1'b1;
    pulse_sleep();
    wait_asleep(20 * sym_clocks);
    // A cold wake ends every pending disable, so the tracking unit comes back with it off
    if (!warm && pending) set_branch(B1, BRANCH_OFF, 1'b0);
    wait_until_awake(int'(wake_time) + 100);
    wait_cycles(20);
    record_branches = 1'b0;
    g = gate_cycle - 1;
    r = restore_cycle;
    check(r > g + 1, $sformatf("%s: no restore after the gate", what));
    check(front_hist[g] == on_at_gate && tuner_hist[g] == on_at_gate, $sformatf(
          "%s: in the gate clock groups %b and tuners %b, want %b",
          what,
          front_hist[g],
          tuner_hist[g],
          on_at_gate
          ));
    for (longint c = g + 1; c < r; c++) begin
      check(front_hist[c] == '0, $sformatf(
            "%s: branch group on %0d clocks into the sleep", what, c - g));
      // Off from g+1 and on again lead clocks before the restore, for the gate's branches only
      check(tuner_hist[c] == ((c >= r - lead) ? on_at_gate : mask_of(0)), $sformatf(
            "%s: tuners %b %0d clocks into the sleep, want %b",
            what,
            tuner_hist[c],
            c - g,
            (c >= r - lead) ? on_at_gate : mask_of(
                0
            )
            ));
    end
    for (longint c = r; c <= r + 4; c++) begin
      check(front_hist[c] == on_at_gate && tuner_hist[c] == on_at_gate, $sformatf(
            "%s: at R+%0d groups %b and tuners %b, want the gate's %b",
            what,
            c - r,
            front_hist[c],
            tuner_hist[c],
            on_at_gate
            ));
    end
    for (longint c = r + 5; c <= r + 20; c++) begin
      check(front_hist[c] == (mask_of(mask) | ((pending && warm) ? mask_of(2) : mask_of(0))),
            $sformatf("%s: at R+%0d groups %b after the states are back", what, c - r, front_hist[c]
            ));
    end
    check_retained(1'b1, what);
    ring_branch = 0;
  endtask

  task automatic test_branch_sleep();
    branch_sleep_case(3, 1'b0, 1'b1, 3000, "both branches");
    branch_sleep_case(1, 1'b1, 1'b1, 3000, "branch 1 pending");
    branch_sleep_case(1, 1'b0, 1'b1, 64000, "branch 1 off, long lead");
    branch_sleep_case(1, 1'b1, 1'b0, 0, "branch 1 pending, cold wake");
    branch_sleep_case(2, 1'b0, 1'b1, 0, "branch 0 off");
  endtask

  string test_name;

  initial begin
    cfg = '0;
    cfg.warm_start = 1'b1;
    cfg.branch_enable = msh_branch_mask_t'(1);
    branch_states = '0;
    branch_states[0].state = BRANCH_IN_SERVICE;
    all_pwr_retain = '0;
    track_pwr_rate = '0;
    win_all_tag = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "burst";
    case (test_name)
      "burst": test_burst();
      "drain_slow": test_drain_slow();
      "drain_timeout": test_drain_timeout();
      "cancel": test_cancel_before_stop();
      "wake_after_stop": test_wake_after_stop();
      "wake_time": test_wake_time();
      "keeper": test_keeper();
      "cold": test_cold();
      "reset": test_reset();
      "warm_off": test_warm_off();
      "lock_lost": test_lock_lost();
      "short_wake": test_short_wake();
      "tuner_lead": test_tuner_lead();
      "random": test_random();
      "branches", "branch_sleep": begin
        if (ANTENNAS < 2) begin
          $display("ERROR test %s needs the two-branch build", test_name);
          errors++;
        end else if (test_name == "branches") begin
          test_branches();
        end else begin
          test_branch_sleep();
        end
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase
    wait_cycles(10);
    $display("checks %0d errors %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("PASS tb_msh_power_ctrl %s", test_name);
    else $display("FAIL tb_msh_power_ctrl %s", test_name);
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 200_000_000;
    wait (cyc > limit);
    $display("FAIL tb_msh_power_ctrl watchdog after %0d cycles", limit);
    $finish;
  end

endmodule
