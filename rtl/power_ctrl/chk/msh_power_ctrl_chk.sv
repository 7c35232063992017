// Assertions of the power controller, bound into msh_power_ctrl

module msh_power_ctrl_chk
  import msh_pkg::*;
  import msh_power_pkg::*;
#(
    parameter int SETTLE_CLOCKS = 64
) (
    input logic                             clk,
    input logic                             rst_n,
    input msh_power_state_e                 state_q,
    input logic                             sequencer_enable,
    input logic                             core_hold_enable,
    input logic                             retain_capture,
    input logic                             wake_now,
    input logic                             acq_pwr_busy,
    input logic                             fft_pwr_busy,
    input msh_branch_mask_t                 ce_pwr_busy,
    input logic                             eq_pwr_busy,
    input logic                             ft_pwr_busy,
    input logic                             pwr_front_enable,
    input logic                             pwr_acq_enable_allow,
    input logic                             pwr_fft_enable,
    input logic                             pwr_carrier_enable,
    input logic                             pwr_ft_enable,
    input logic                             pwr_win_stop,
    input logic                             pwr_ce_invalidate,
    input logic                             pwr_eq_flush,
    input logic                             pwr_restore,
    input logic                             pwr_track_warm_start,
    input logic                             pwr_track_cold_start,
    input logic                             pwr_reg_wake,
    input logic                             pwr_reg_asleep,
    input logic                             pwr_core_hold,
    input msh_retain_t                      pwr_all_retain,
    input msh_keeper_t                      pwr_keeper,
    input logic                             drain_zero,
    input msh_branch_mask_t                 tuner_enable,
    input msh_branch_mask_t                 branch_enable,
    input msh_branch_state_t [ANTENNAS-1:0] track_all_branch,
    input msh_branch_mask_t                 pwr_branch_front_enable,
    input msh_branch_mask_t                 pwr_branch_fft_enable,
    input msh_branch_mask_t                 pwr_branch_ce_enable,
    input logic                             wake_due,
    input logic                             wake_request,
    input logic                             wake_pending,
    input logic                             cancel
);

  logic             window_done;
  msh_branch_mask_t branch_live;

  // Enabled by the mask, or by a state that is not off (a pending disable)
  for (genvar a = 0; a < ANTENNAS; a++) begin : g_live
    assign branch_live[a] = branch_enable[a] || (track_all_branch[a].state != BRANCH_OFF);
  end

  assign window_done = (state_q == PWR_EMPTY) || (state_q == PWR_SETTLE) ||
      (state_q == PWR_DRAIN) || (state_q == PWR_FLUSH) || (state_q == PWR_IDLE_WAIT);

  // No unit is gated with data in flight
  property p_gate_idle(enable, busy);
    @(posedge clk) disable iff (!rst_n) $fell(
        enable
    ) |-> $past(
        !busy
    );
  endproperty

  a_gate_idle_acq :
  assert property (p_gate_idle(pwr_acq_enable_allow, acq_pwr_busy))
  else $error("acquisition gated while busy");

  a_gate_idle_fft :
  assert property (p_gate_idle(pwr_fft_enable, fft_pwr_busy))
  else $error("FFT gated while busy");

  a_gate_idle_carrier :
  assert property (p_gate_idle(pwr_carrier_enable, (|ce_pwr_busy) || eq_pwr_busy))
  else $error("carrier side gated while busy");

  a_gate_idle_ft :
  assert property (p_gate_idle(pwr_ft_enable, ft_pwr_busy))
  else $error("fine timing gated while busy");

  a_gate_front_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      pwr_front_enable
  ) |-> $past(
      state_q == PWR_IDLE_WAIT && pwr_win_stop
  ))
  else $error("front end gated before the window stopped");

  // Asleep: every group off, and only the wake timer, keeper and retention may have an enable
  a_asleep_groups_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_reg_asleep |-> !pwr_front_enable && !pwr_acq_enable_allow && !pwr_fft_enable &&
      !pwr_carrier_enable && !pwr_ft_enable)
  else $error("group enabled while asleep");

  // Core reset hold: all of the asleep time, and the wake clock, then released
  a_hold_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_reg_asleep |-> pwr_core_hold)
  else $error("core reset not held while asleep");

  a_hold_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_core_hold && !pwr_reg_asleep |-> (pwr_restore || pwr_track_cold_start) ##1 !pwr_core_hold)
  else $error("core reset hold outside sleep and its wake clock");

  a_asleep_enables_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_reg_asleep && !wake_now |-> !sequencer_enable && !core_hold_enable && !retain_capture)
  else $error("sequencer or retention enabled while asleep");

  a_asleep_holds :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_reg_asleep && !wake_now |=> $stable(
      state_q
  ) && $stable(
      pwr_all_retain
  ) && $stable(
      pwr_keeper
  ) && $stable(
      pwr_win_stop
  ))
  else $error("sequencer flop changed while asleep");

  // Pulses
  a_invalidate_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_ce_invalidate |=> !pwr_ce_invalidate)
  else $error("invalidate longer than a pulse");

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_eq_flush |=> !pwr_eq_flush)
  else $error("flush longer than a pulse");

  a_restore_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_restore |=> !pwr_restore)
  else $error("restore longer than a pulse");

  a_wake_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_reg_wake |=> !pwr_reg_wake)
  else $error("wake event longer than a pulse");

  // Warm start only with valid retained state, cold start otherwise
  a_warm_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_track_warm_start |-> pwr_restore && pwr_all_retain.valid && !pwr_track_cold_start)
  else $error("warm start without valid retained state");

  a_cold_not_warm :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_track_cold_start |-> !pwr_track_warm_start && (pwr_restore == pwr_all_retain.valid))
  else $error("cold start with a warm start, or restore without valid retained state");

  // Order of the entry steps
  a_invalidate_after_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_ce_invalidate |-> pwr_win_stop && $past(
      state_q == PWR_SETTLE
  ))
  else $error("invalidate before the FFT emptied");

  a_flush_after_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_eq_flush |-> state_q == PWR_FLUSH && $past(
      state_q == PWR_DRAIN && eq_pwr_busy && drain_zero
  ))
  else $error("flush without a drain timeout");

  // Cancellation only until the window stops
  a_no_cancel_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |=> state_q != PWR_AWAKE)
  else $error("entry cancelled after the window stopped");

  a_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_done || pwr_reg_asleep |-> pwr_win_stop)
  else $error("window stop dropped during the entry");

  // Bounded steps
  a_settle_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      state_q == PWR_SETTLE
  ) |-> ##[1:SETTLE_CLOCKS+1] state_q == PWR_DRAIN)
  else $error("settle step overran");

  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_DRAIN && drain_zero |=> state_q != PWR_DRAIN)
  else $error("drain outlived its timeout");

  // Tuner on whenever awake, for every branch that is on
  a_tuner_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_AWAKE |-> tuner_enable == pwr_branch_front_enable)
  else $error("tuner enable differs from its branch while awake");

  // Branch groups: one set per branch, all off asleep, on while the branch is enabled, and gated
  // only once its estimator is idle and, for the lane and front end, the branch has left or the
  // FFT is empty
  a_branch_groups_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_branch_fft_enable == pwr_branch_front_enable &&
      pwr_branch_ce_enable == pwr_branch_front_enable)
  else $error("branch groups of one branch differ");

  a_branch_asleep_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_reg_asleep |-> pwr_branch_front_enable == '0)
  else $error("branch group enabled while asleep");

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_branch_chk
    a_branch_on :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pwr_reg_asleep && branch_live[a] |-> pwr_branch_front_enable[a])
    else $error("branch %0d enabled but its groups are off", a);

    a_branch_gate_idle_ce :
    assert property (p_gate_idle(pwr_branch_ce_enable[a], ce_pwr_busy[a]))
    else $error("branch %0d estimator gated while busy", a);

    a_branch_gate_idle_fft :
    assert property (p_gate_idle(pwr_branch_fft_enable[a], fft_pwr_busy && branch_live[a]))
    else $error("branch %0d FFT lane gated with its data in flight", a);

    c_branch_leave :
    cover property (@(posedge clk) disable iff (!rst_n) $fell(
        pwr_branch_front_enable[a]
    ) && !pwr_reg_asleep);
  end

  // Cover points: every sequencer state and transition, and each wake and cancel source
  c_state_awake :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_AWAKE);
  c_state_count :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_COUNT);
  c_state_stop :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_STOP);
  c_state_empty :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_EMPTY);
  c_state_settle :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_SETTLE);
  c_state_drain :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_DRAIN);
  c_state_flush :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_FLUSH);
  c_state_idle_wait :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_IDLE_WAIT);
  c_state_asleep :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_ASLEEP);

  c_awake_to_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_AWAKE ##1 state_q == PWR_COUNT);
  c_awake_to_stop :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_AWAKE ##1 state_q == PWR_STOP);
  c_count_to_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_COUNT ##1 state_q == PWR_EMPTY);
  c_count_to_awake :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_COUNT ##1 state_q == PWR_AWAKE);
  c_count_to_stop :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_COUNT ##1 state_q == PWR_STOP);
  c_stop_to_empty :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_STOP ##1 state_q == PWR_EMPTY);
  c_stop_to_awake :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == PWR_STOP ##1 state_q == PWR_AWAKE);
  c_empty_to_settle :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_EMPTY ##1 state_q == PWR_SETTLE);
  c_settle_to_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_SETTLE ##1 state_q == PWR_DRAIN);
  c_drain_to_idle_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_DRAIN ##1 state_q == PWR_IDLE_WAIT);
  c_drain_to_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_DRAIN ##1 state_q == PWR_FLUSH);
  c_flush_to_idle_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_FLUSH ##1 state_q == PWR_IDLE_WAIT);
  c_idle_wait_to_asleep :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_IDLE_WAIT ##1 state_q == PWR_ASLEEP);
  c_asleep_to_awake :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == PWR_ASLEEP ##1 state_q == PWR_AWAKE);

  c_wake_timer :
  cover property (@(posedge clk) disable iff (!rst_n) wake_now && wake_due);
  c_wake_request :
  cover property (@(posedge clk) disable iff (!rst_n) wake_now && wake_request);
  c_wake_pending :
  cover property (@(posedge clk) disable iff (!rst_n) wake_now && wake_pending);
  c_cancel_timer :
  cover property (@(posedge clk) disable iff (!rst_n) cancel && wake_due);
  c_cancel_request :
  cover property (@(posedge clk) disable iff (!rst_n) cancel && wake_request);
  c_warm_start :
  cover property (@(posedge clk) disable iff (!rst_n) pwr_track_warm_start);
  c_cold_start :
  cover property (@(posedge clk) disable iff (!rst_n) pwr_track_cold_start);

endmodule

bind msh_power_ctrl msh_power_ctrl_chk #(
    .SETTLE_CLOCKS(SETTLE_CLOCKS)
) u_msh_power_ctrl_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .state_q                (state_q),
    .sequencer_enable       (sequencer_enable),
    .core_hold_enable       (core_hold_enable),
    .retain_capture         (retain_capture),
    .wake_now               (wake_now),
    .acq_pwr_busy           (acq_pwr_busy),
    .fft_pwr_busy           (fft_pwr_busy),
    .ce_pwr_busy            (ce_pwr_busy),
    .eq_pwr_busy            (eq_pwr_busy),
    .ft_pwr_busy            (ft_pwr_busy),
    .pwr_front_enable       (pwr_front_enable),
    .pwr_acq_enable_allow   (pwr_acq_enable_allow),
    .pwr_fft_enable         (pwr_fft_enable),
    .pwr_carrier_enable     (pwr_carrier_enable),
    .pwr_ft_enable          (pwr_ft_enable),
    .pwr_win_stop           (pwr_win_stop),
    .pwr_ce_invalidate      (pwr_ce_invalidate),
    .pwr_eq_flush           (pwr_eq_flush),
    .pwr_restore            (pwr_restore),
    .pwr_track_warm_start   (pwr_track_warm_start),
    .pwr_track_cold_start   (pwr_track_cold_start),
    .pwr_reg_wake           (pwr_reg_wake),
    .pwr_reg_asleep         (pwr_reg_asleep),
    .pwr_core_hold          (pwr_core_hold),
    .pwr_all_retain         (pwr_all_retain),
    .pwr_keeper             (pwr_keeper),
    .drain_zero             (drain_left_q == '0),
    .tuner_enable           (tuner_enable),
    .branch_enable          (cfg.branch_enable),
    .track_all_branch       (track_all_branch),
    .pwr_branch_front_enable(pwr_branch_front_enable),
    .pwr_branch_fft_enable  (pwr_branch_fft_enable),
    .pwr_branch_ce_enable   (pwr_branch_ce_enable),
    .wake_due               (wake_due),
    .wake_request           (wake_request),
    .wake_pending           (wake_pending_q),
    .cancel                 (cancel)
);
