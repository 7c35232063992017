// Power controller: takes the receiver into sleep between bursts and back with its state.
// On a sleep request we let three more symbols through, stop the window, wait for the FFT to
// empty, invalidate the channel estimator, drain the output FIFO, and gate every group once all
// report idle, keeping the loop and timing state. Through sleep only the wake timer and the
// symbol keeper run; at the wake time or a wake request we restore and start the warm path.
// In the two-branch build each branch also has its own front-end, FFT-lane and estimator groups
// and tuner enable, on while the branch is enabled and off once a branch that left is idle.

module msh_power_ctrl
  import msh_pkg::*;
  import msh_power_pkg::*;
#(
    parameter int TIMER_W        = 32,
    parameter int DRAIN_W        = 24,
    parameter int SETTLE_CLOCKS  = 64,
    parameter int RESTORE_CLOCKS = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the power fields and the branch mask of the shared configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // The branch states are read in the two-branch build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_branch_state_t [ANTENNAS-1:0] track_all_branch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             reg_pwr_sleep,
    input  logic                             reg_pwr_wake,
    input  logic                             win_all_boundary,
    // Only the symbol count of the tag is kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_sym_tag_t                     win_all_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  msh_rx_state_e                    track_all_state,
    input  logic                             track_pwr_locked,
    input  logic              [  RATE_W-1:0] track_pwr_rate,
    input  logic                             acq_pwr_busy,
    input  logic                             fft_pwr_busy,
    input  msh_branch_mask_t                 ce_pwr_busy,
    input  logic                             eq_pwr_busy,
    input  logic                             ft_pwr_busy,
    input  msh_retain_t                      all_pwr_retain,
    output logic                             pwr_win_stop,
    output logic                             pwr_ce_invalidate,
    output logic                             pwr_eq_flush,
    output msh_retain_t                      pwr_all_retain,
    output logic                             pwr_restore,
    output msh_keeper_t                      pwr_keeper,
    output logic                             pwr_track_warm_start,
    output logic                             pwr_track_cold_start,
    output logic                             pwr_front_enable,
    output logic                             pwr_acq_enable_allow,
    output logic                             pwr_fft_enable,
    output logic                             pwr_carrier_enable,
    output logic                             pwr_ft_enable,
    output msh_branch_mask_t                 pwr_branch_front_enable,
    output msh_branch_mask_t                 pwr_branch_fft_enable,
    output msh_branch_mask_t                 pwr_branch_ce_enable,
    output logic                             pwr_core_hold,
    output msh_branch_mask_t                 tuner_enable,
    output logic                             pwr_reg_asleep,
    output logic                             pwr_reg_sleep_discard,
    output logic                             pwr_reg_drain_timeout,
    output logic                             pwr_reg_wake
);

  localparam int SETTLE_W = $clog2(SETTLE_CLOCKS + 1);

  msh_power_state_e                state_q;
  msh_power_state_e                state_d;
  logic                            sequencer_enable;

  logic                            locked_entry_q;
  logic                            keeper_valid_q;
  logic                            wake_pending_q;
  logic             [ EXTRA_W-1:0] boundaries_q;
  logic             [ EXTRA_W-1:0] discard_left_q;
  logic             [SETTLE_W-1:0] settle_q;
  logic             [ DRAIN_W-1:0] drain_left_q;
  logic                            groups_on_q;
  logic                            core_hold_q;
  logic                            core_hold_enable;
  logic                            acq_allow_q;
  logic                            win_stop_q;
  logic                            invalidate_q;
  logic                            flush_q;
  logic                            restore_q;
  logic                            warm_start_q;
  logic                            cold_start_q;
  logic                            discard_event_q;
  logic                            wake_event_q;
  msh_keeper_t                     keeper_out_q;
  msh_retain_t                     retain_out_q;

  logic             [ TIMER_W-1:0] timer_q;
  logic             [ TIMER_W-1:0] timer_d;
  logic                            timer_enable;
  logic                            tuner_q;
  logic                            tuner_d;
  logic                            tuner_flop_enable;

  logic                            retain_capture;
  logic                            keeper_start;
  logic                            keeper_stop;
  msh_keeper_t                     keeper_position;

  logic                            in_entry;
  logic                            entry_start;
  logic                            window_running;
  logic                            stop_by_boundary;
  logic                            stop_by_state;
  logic                            window_stopped;
  logic                            may_cancel;
  logic                            wake_due;
  logic                            wake_request;
  logic                            cancel;
  logic                            wake_now;
  logic                            all_idle;
  logic                            gate_now;
  logic                            retain_valid;
  logic                            tuner_before_lead;

  // Sequencer steps
  assign in_entry = (state_q != PWR_AWAKE) && (state_q != PWR_ASLEEP);
  assign entry_start = (state_q == PWR_AWAKE) && reg_pwr_sleep && !reg_pwr_wake;

  // Window running, from RX_SET on
  assign window_running = (track_all_state != RX_IDLE) && (track_all_state != RX_ACQUIRE) &&
      (track_all_state != RX_SLEEP);

  // A boundary seen with the stop raised is the window's last one
  assign stop_by_boundary = (state_q == PWR_STOP) && win_all_boundary;

  // A window that is not running stops once acquisition can no longer place it
  assign stop_by_state = ((state_q == PWR_COUNT) || (state_q == PWR_STOP)) && !window_running &&
      !acq_allow_q;
  assign window_stopped = stop_by_boundary || stop_by_state;

  // Wake sources
  assign wake_due = (state_q != PWR_AWAKE) && (timer_q == '0);
  assign wake_request = (state_q != PWR_AWAKE) && reg_pwr_wake;

  // A wake after the window stopped cannot cancel. It waits for the entry to finish instead.
  assign may_cancel = ((state_q == PWR_COUNT) || (state_q == PWR_STOP)) && !window_stopped;
  assign cancel = may_cancel && (wake_due || wake_request);
  assign wake_now = (state_q == PWR_ASLEEP) && (wake_pending_q || wake_due || wake_request);

  assign all_idle = !acq_pwr_busy && !fft_pwr_busy && !(|ce_pwr_busy) && !eq_pwr_busy &&
      !ft_pwr_busy;
  // The gate also waits for the last discard event, because the event flop holds while asleep
  assign gate_now = (state_q == PWR_IDLE_WAIT) && all_idle && (discard_left_q == '0);
  assign retain_valid = all_pwr_retain.valid && track_pwr_locked && keeper_valid_q;
  assign retain_capture = gate_now;

  // While asleep every sequencer flop holds until the wake
  assign sequencer_enable = (state_q != PWR_ASLEEP) || wake_now;

  always_comb begin
    state_d = state_q;
    case (state_q)
      PWR_AWAKE: begin
        if (entry_start) begin
          state_d = track_pwr_locked ? PWR_COUNT : PWR_STOP;
        end
      end
      PWR_COUNT: begin
        if (window_stopped) begin
          state_d = PWR_EMPTY;
        end else if (cancel) begin
          state_d = PWR_AWAKE;
        end else if (win_all_boundary && (boundaries_q == EXTRA_W'(EXTRA_SYMBOLS - 2))) begin
          state_d = PWR_STOP;
        end
      end
      PWR_STOP: begin
        if (window_stopped) begin
          state_d = PWR_EMPTY;
        end else if (cancel) begin
          state_d = PWR_AWAKE;
        end
      end
      PWR_EMPTY: begin
        if (!fft_pwr_busy && !ft_pwr_busy) begin
          state_d = PWR_SETTLE;
        end
      end
      PWR_SETTLE: begin
        if (settle_q == '0) begin
          state_d = PWR_DRAIN;
        end
      end
      PWR_DRAIN: begin
        if (!eq_pwr_busy) begin
          state_d = PWR_IDLE_WAIT;
        end else if (drain_left_q == '0) begin
          state_d = PWR_FLUSH;
        end
      end
      PWR_FLUSH: begin
        if (!eq_pwr_busy) begin
          state_d = PWR_IDLE_WAIT;
        end
      end
      PWR_IDLE_WAIT: begin
        if (gate_now) begin
          state_d = PWR_ASLEEP;
        end
      end
      PWR_ASLEEP: begin
        if (wake_now) begin
          state_d = PWR_AWAKE;
        end
      end
      default: state_d = PWR_AWAKE;
    endcase
  end

  // Sequencer state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= PWR_AWAKE;
      locked_entry_q <= 1'b0;
      keeper_valid_q <= 1'b0;
      wake_pending_q <= 1'b0;
      boundaries_q   <= '0;
      settle_q       <= '0;
      drain_left_q   <= '0;
      discard_left_q <= '0;
    end else if (sequencer_enable) begin
      state_q <= state_d;

      if (entry_start) begin
        locked_entry_q <= track_pwr_locked;
        keeper_valid_q <= 1'b0;
        wake_pending_q <= 1'b0;
        boundaries_q   <= '0;
      end else if (((state_q == PWR_COUNT) || (state_q == PWR_STOP)) && win_all_boundary) begin
        boundaries_q <= boundaries_q + EXTRA_W'(1);
      end

      if (stop_by_boundary && locked_entry_q) begin
        keeper_valid_q <= 1'b1;
      end

      if (in_entry && !may_cancel && (wake_due || wake_request)) begin
        wake_pending_q <= 1'b1;
      end

      if (state_q == PWR_EMPTY) begin
        settle_q <= SETTLE_W'(SETTLE_CLOCKS);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SETTLE_W'(1);
      end

      // The drain time counts from the invalidate
      if (state_q == PWR_SETTLE) begin
        drain_left_q <= cfg.drain_timeout[DRAIN_W-1:0];
      end else if (drain_left_q != '0) begin
        drain_left_q <= drain_left_q - DRAIN_W'(1);
      end

      // One discard event per symbol completed after the request
      if ((state_q == PWR_SETTLE) && (settle_q == '0)) begin
        discard_left_q <= boundaries_q;
      end else if (discard_left_q != '0) begin
        discard_left_q <= discard_left_q - EXTRA_W'(1);
      end
    end
  end

  // Window stop, invalidate, flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_stop_q      <= 1'b0;
      invalidate_q    <= 1'b0;
      flush_q         <= 1'b0;
      discard_event_q <= 1'b0;
    end else if (sequencer_enable) begin
      win_stop_q      <= (state_d != PWR_AWAKE) && (state_d != PWR_COUNT);
      invalidate_q    <= (state_q == PWR_SETTLE) && (settle_q == '0);
      flush_q         <= (state_q == PWR_DRAIN) && eq_pwr_busy && (drain_left_q == '0);
      discard_event_q <= (discard_left_q != '0);
    end
  end

  // Group enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_on_q <= 1'b1;
      acq_allow_q <= 1'b1;
    end else if (sequencer_enable) begin
      if (gate_now) begin
        groups_on_q <= 1'b0;
      end else if (wake_now) begin
        groups_on_q <= 1'b1;
      end

      // Acquisition is held off once it is idle and the window no longer needs it
      if (wake_now || cancel) begin
        acq_allow_q <= 1'b1;
      end else if (in_entry && !acq_pwr_busy &&
                   (!locked_entry_q || !window_running || !may_cancel)) begin
        acq_allow_q <= 1'b0;
      end
    end
  end

  // Core reset hold, from the first gated clock to the wake pulses. It has a flop of its own
  // because it feeds a reset synchronizer.
  assign core_hold_enable = gate_now || (core_hold_q && (state_q == PWR_AWAKE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_hold_q <= 1'b0;
    end else if (core_hold_enable) begin
      core_hold_q <= gate_now;
    end
  end

  // Wake outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_q    <= 1'b0;
      warm_start_q <= 1'b0;
      cold_start_q <= 1'b0;
      wake_event_q <= 1'b0;
      keeper_out_q <= '0;
    end else if (sequencer_enable) begin
      // With WARM_START clear the restore still pulses, so the gain and the conditioning loops
      // are restored, and the core acquires from scratch
      restore_q    <= wake_now && retain_out_q.valid;
      warm_start_q <= wake_now && retain_out_q.valid && cfg.warm_start;
      cold_start_q <= wake_now && !(retain_out_q.valid && cfg.warm_start);
      wake_event_q <= wake_now || cancel;
      if (wake_now) begin
        keeper_out_q <= retain_out_q.valid ? keeper_position : '0;
      end
    end
  end

  // Retention registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retain_out_q <= '0;
    end else if (retain_capture) begin
      retain_out_q       <= all_pwr_retain;
      retain_out_q.valid <= retain_valid;
    end
  end

  // Wake timer
  always_comb begin
    timer_d = timer_q;
    timer_enable = 1'b0;
    if (entry_start) begin
      // Loaded with wake_time - 2, so it reaches zero in q + wake_time - 1 and the wake lands
      // on q + wake_time. Values below 3 all reach zero in q + 1.
      timer_enable = 1'b1;
      timer_d = (cfg.wake_time[TIMER_W-1:0] > TIMER_W'(2)) ?
          cfg.wake_time[TIMER_W-1:0] - TIMER_W'(2) : '0;
    end else if (wake_now || cancel) begin
      timer_enable = (timer_q != '0);
      timer_d = '0;
    end else if (timer_q != '0) begin
      timer_enable = 1'b1;
      timer_d = timer_q - TIMER_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (timer_enable) begin
      timer_q <= timer_d;
    end
  end

  // Tuner enable
  assign tuner_before_lead = (timer_q > TIMER_W'(cfg.tuner_lead));

  always_comb begin
    tuner_d = tuner_q;
    // Off from the gate until the lead time before the wake. A lead that already covers the
    // time left at the gate, or a pending wake, keeps the tuner on through the sleep.
    if (gate_now) begin
      tuner_d = !tuner_before_lead || wake_pending_q || wake_request;
    end else if (wake_now || ((state_q == PWR_ASLEEP) && !tuner_before_lead)) begin
      tuner_d = 1'b1;
    end
  end

  assign tuner_flop_enable = (tuner_d != tuner_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tuner_q <= 1'b1;
    end else if (tuner_flop_enable) begin
      tuner_q <= tuner_d;
    end
  end

  // Symbol keeper from the window's last boundary to the wake
  assign keeper_start = stop_by_boundary && locked_entry_q;
  assign keeper_stop  = wake_now;

  msh_power_keeper u_keeper (
      .clk            (clk),
      .rst_n          (rst_n),
      .keeper_start   (keeper_start),
      .keeper_stop    (keeper_stop),
      .start_count    (win_all_tag.count),
      .start_rate     (track_pwr_rate),
      .start_mode     (all_pwr_retain.mode),
      .start_guard    (all_pwr_retain.guard),
      .keeper_position(keeper_position)
  );

  // Branch groups and tuner enables
  if (ANTENNAS == 1) begin : g_one_branch
    assign pwr_branch_front_enable = groups_on_q;
    assign pwr_branch_fft_enable = groups_on_q;
    assign pwr_branch_ce_enable = groups_on_q;
    assign tuner_enable = tuner_q;
  end else begin : g_branches
    msh_power_branches #(
        .RESTORE_CLOCKS(RESTORE_CLOCKS)
    ) u_branches (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .branch_enable          (cfg.branch_enable),
        .track_all_branch       (track_all_branch),
        .ce_pwr_busy            (ce_pwr_busy),
        .sequencer_enable       (sequencer_enable),
        .wake_now               (wake_now),
        .groups_on              (groups_on_q),
        .tuner_on               (tuner_q),
        .pwr_branch_front_enable(pwr_branch_front_enable),
        .pwr_branch_fft_enable  (pwr_branch_fft_enable),
        .pwr_branch_ce_enable   (pwr_branch_ce_enable),
        .tuner_enable           (tuner_enable)
    );
  end

  // Outputs
  assign pwr_win_stop = win_stop_q;
  assign pwr_ce_invalidate = invalidate_q;
  assign pwr_eq_flush = flush_q;
  assign pwr_all_retain = retain_out_q;
  assign pwr_restore = restore_q;
  assign pwr_keeper = keeper_out_q;
  assign pwr_track_warm_start = warm_start_q;
  assign pwr_track_cold_start = cold_start_q;
  assign pwr_front_enable = groups_on_q;
  assign pwr_acq_enable_allow = acq_allow_q;
  assign pwr_fft_enable = groups_on_q;
  assign pwr_carrier_enable = groups_on_q;
  assign pwr_ft_enable = groups_on_q;
  assign pwr_core_hold = core_hold_q;
  assign pwr_reg_asleep = (state_q == PWR_ASLEEP);
  assign pwr_reg_sleep_discard = discard_event_q;
  assign pwr_reg_drain_timeout = flush_q;
  assign pwr_reg_wake = wake_event_q;

endmodule
