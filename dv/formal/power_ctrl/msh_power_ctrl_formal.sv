// Formal harness of the power controller at small counter widths. Inputs are free apart from
// bounded latencies of the receiver around it (below); the properties are the controller's
// gating, sleep and progress rules, each a single clocked expression.

module msh_power_ctrl_formal
  import msh_pkg::*;
  import msh_power_pkg::*;
#(
    parameter int TIMER_W       = 5,
    parameter int DRAIN_W       = 3,
    parameter int SETTLE_CLOCKS = 2,
    parameter int BOUNDARY_GAP  = 4,
    parameter int EMPTY_LATENCY = 4,
    parameter int FLAG_LATENCY  = 4,
    parameter int ACQ_ATTEMPT   = 4,
    parameter int ENTRY_BOUND   = 40
) (
    input logic                             clk,
    input logic                             rst_n,
    input msh_cfg_t                         cfg,
    input logic                             reg_pwr_sleep,
    input logic                             reg_pwr_wake,
    input logic                             win_all_boundary,
    input msh_sym_tag_t                     win_all_tag,
    input msh_rx_state_e                    track_all_state,
    input msh_branch_state_t [ANTENNAS-1:0] track_all_branch,
    input logic                             track_pwr_locked,
    input logic              [  RATE_W-1:0] track_pwr_rate,
    input logic                             acq_pwr_busy,
    input logic                             fft_pwr_busy,
    input msh_branch_mask_t                 ce_pwr_busy,
    input logic                             eq_pwr_busy,
    input logic                             ft_pwr_busy,
    input msh_retain_t                      all_pwr_retain
);

  localparam int COUNT_W = 8;

  logic             pwr_win_stop;
  logic             pwr_ce_invalidate;
  logic             pwr_eq_flush;
  msh_retain_t      pwr_all_retain;
  logic             pwr_restore;
  msh_keeper_t      pwr_keeper;
  logic             pwr_track_warm_start;
  logic             pwr_track_cold_start;
  logic             pwr_front_enable;
  logic             pwr_acq_enable_allow;
  logic             pwr_fft_enable;
  logic             pwr_carrier_enable;
  logic             pwr_ft_enable;
  msh_branch_mask_t pwr_branch_front_enable;
  msh_branch_mask_t pwr_branch_fft_enable;
  msh_branch_mask_t pwr_branch_ce_enable;
  logic             pwr_core_hold;
  msh_branch_mask_t tuner_enable;
  logic             pwr_reg_asleep;
  logic             pwr_reg_sleep_discard;
  logic             pwr_reg_drain_timeout;
  logic             pwr_reg_wake;

  msh_power_ctrl #(
      .TIMER_W      (TIMER_W),
      .DRAIN_W      (DRAIN_W),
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
      .tuner_enable           (tuner_enable),
      .pwr_reg_asleep         (pwr_reg_asleep),
      .pwr_reg_sleep_discard  (pwr_reg_sleep_discard),
      .pwr_reg_drain_timeout  (pwr_reg_drain_timeout),
      .pwr_reg_wake           (pwr_reg_wake)
  );

  // Reset in the first clock
  logic started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Environment latencies
  logic [COUNT_W-1:0] gap_q = '0;
  logic [COUNT_W-1:0] stop_clocks_q = '0;
  logic [COUNT_W-1:0] invalidate_clocks_q = '0;
  logic [COUNT_W-1:0] flush_clocks_q = '0;
  logic [COUNT_W-1:0] acq_clocks_q = '0;
  logic               eq_drained_q = 1'b0;

  always @(posedge clk) begin
    gap_q <= win_all_boundary ? '0 : (gap_q == COUNT_W'(BOUNDARY_GAP) ? gap_q : gap_q + 1'b1);
    acq_clocks_q <= !acq_pwr_busy ? '0 : (acq_clocks_q == COUNT_W'(ACQ_ATTEMPT) ? acq_clocks_q :
        acq_clocks_q + 1'b1);
    if (!pwr_win_stop) begin
      stop_clocks_q       <= '0;
      invalidate_clocks_q <= '0;
      flush_clocks_q      <= '0;
      eq_drained_q        <= 1'b0;
    end else begin
      if (stop_clocks_q != COUNT_W'(BOUNDARY_GAP + EMPTY_LATENCY)) begin
        stop_clocks_q <= stop_clocks_q + 1'b1;
      end
      if (pwr_ce_invalidate) begin
        invalidate_clocks_q <= COUNT_W'(1);
      end else if (invalidate_clocks_q != '0 && invalidate_clocks_q != COUNT_W'(FLAG_LATENCY)) begin
        invalidate_clocks_q <= invalidate_clocks_q + 1'b1;
      end
      if (pwr_eq_flush) begin
        flush_clocks_q <= COUNT_W'(1);
      end else if (flush_clocks_q != '0 && flush_clocks_q != COUNT_W'(FLAG_LATENCY)) begin
        flush_clocks_q <= flush_clocks_q + 1'b1;
      end
      if ((pwr_ce_invalidate || invalidate_clocks_q != '0) && !eq_pwr_busy) begin
        eq_drained_q <= 1'b1;
      end
    end
  end

  // A boundary at least every BOUNDARY_GAP clocks
  always_comb begin
    assume (gap_q != COUNT_W'(BOUNDARY_GAP) || win_all_boundary);
  end

  // FFT and fine timing empty once the stop has been up that long
  always_comb begin
    assume (stop_clocks_q != COUNT_W'(BOUNDARY_GAP + EMPTY_LATENCY) || (!fft_pwr_busy && !ft_pwr_busy));
  end

  // The ring empties after the invalidate, the output after the flush, and a drained output stays
  // empty
  always_comb begin
    assume (invalidate_clocks_q != COUNT_W'(FLAG_LATENCY) || ce_pwr_busy == '0);
  end

  always_comb begin
    assume (flush_clocks_q != COUNT_W'(FLAG_LATENCY) || !eq_pwr_busy);
  end

  always_comb begin
    assume (!eq_drained_q || !eq_pwr_busy);
  end

  // An acquisition attempt ends within ACQ_ATTEMPT clocks
  always_comb begin
    assume (acq_clocks_q != COUNT_W'(ACQ_ATTEMPT) || !acq_pwr_busy);
  end

  always_comb begin
    assume (cfg.drain_timeout[23:DRAIN_W] == '0);
  end

  // Previous values
  logic                           past_valid_q = 1'b0;
  logic                           front_q;
  logic                           acq_allow_q;
  logic                           fft_q;
  logic                           carrier_q;
  logic                           ft_q;
  logic                           acq_busy_q;
  logic                           fft_busy_q;
  logic                           carrier_busy_q;
  logic                           ft_busy_q;
  logic                           asleep_quiet_q;
  logic                           window_done_q;
  logic                           idle_wait_q;
  msh_power_state_e               state_q;
  msh_retain_t                    retain_q;
  msh_keeper_t                    keeper_q;
  logic                           win_stop_q;
  logic             [COUNT_W-1:0] entry_clocks_q = '0;

  logic                           in_entry;
  logic                           window_done;
  msh_branch_mask_t               branch_front_q;
  msh_branch_mask_t               branch_fft_q;
  msh_branch_mask_t               branch_ce_q;
  msh_branch_mask_t               branch_busy_q;
  msh_branch_mask_t               branch_live_q;
  msh_branch_mask_t               branch_live;

  // A branch is enabled by the mask or by a state that is not off (a pending disable)
  for (genvar a = 0; a < ANTENNAS; a++) begin : g_live
    assign branch_live[a] = cfg.branch_enable[a] || (track_all_branch[a].state != BRANCH_OFF);
  end

  assign in_entry = (u_dut.state_q != PWR_AWAKE) && (u_dut.state_q != PWR_ASLEEP);
  assign window_done = (u_dut.state_q == PWR_EMPTY) || (u_dut.state_q == PWR_SETTLE) ||
      (u_dut.state_q == PWR_DRAIN) || (u_dut.state_q == PWR_FLUSH) ||
      (u_dut.state_q == PWR_IDLE_WAIT);

  always @(posedge clk) begin
    past_valid_q   <= rst_n;
    front_q        <= pwr_front_enable;
    acq_allow_q    <= pwr_acq_enable_allow;
    fft_q          <= pwr_fft_enable;
    carrier_q      <= pwr_carrier_enable;
    ft_q           <= pwr_ft_enable;
    acq_busy_q     <= acq_pwr_busy;
    fft_busy_q     <= fft_pwr_busy;
    carrier_busy_q <= (|ce_pwr_busy) || eq_pwr_busy;
    branch_front_q <= pwr_branch_front_enable;
    branch_fft_q   <= pwr_branch_fft_enable;
    branch_ce_q    <= pwr_branch_ce_enable;
    branch_busy_q  <= ce_pwr_busy;
    branch_live_q  <= branch_live;
    ft_busy_q      <= ft_pwr_busy;
    asleep_quiet_q <= pwr_reg_asleep && !u_dut.wake_now;
    window_done_q  <= window_done;
    idle_wait_q    <= (u_dut.state_q == PWR_IDLE_WAIT) && pwr_win_stop;
    state_q        <= u_dut.state_q;
    retain_q       <= pwr_all_retain;
    keeper_q       <= pwr_keeper;
    win_stop_q     <= pwr_win_stop;
    if (!in_entry || !rst_n) begin
      entry_clocks_q <= '0;
    end else if (entry_clocks_q != '1) begin
      entry_clocks_q <= entry_clocks_q + 1'b1;
    end
  end

  // No unit is gated with data in flight
  a_gate_idle_acq :
  assert property (@(posedge clk) !(rst_n && past_valid_q && acq_allow_q && !pwr_acq_enable_allow &&
      acq_busy_q));

  a_gate_idle_fft :
  assert property (@(posedge clk) !(rst_n && past_valid_q && fft_q && !pwr_fft_enable && fft_busy_q));

  a_gate_idle_carrier :
  assert property (@(posedge clk) !(rst_n && past_valid_q && carrier_q && !pwr_carrier_enable &&
      carrier_busy_q));

  a_gate_idle_ft :
  assert property (@(posedge clk) !(rst_n && past_valid_q && ft_q && !pwr_ft_enable && ft_busy_q));

  a_gate_front_after_stop :
  assert property (@(posedge clk) !(rst_n && past_valid_q && front_q && !pwr_front_enable &&
      !idle_wait_q));

  // Branch groups: gated only once the branch's estimator is idle, and its FFT lane and front end
  // only at the gate step or once the branch has left, whose data is discarded. All off while
  // asleep, and on while awake for every enabled branch.
  a_branch_gate_idle_ce :
  assert property (@(posedge clk) !(rst_n && past_valid_q &&
      ((branch_ce_q & ~pwr_branch_ce_enable & branch_busy_q) != '0)));

  a_branch_gate_idle_fft :
  assert property (@(posedge clk) !(rst_n && past_valid_q && fft_busy_q &&
      ((branch_fft_q & ~pwr_branch_fft_enable & branch_live_q) != '0)));

  a_branch_gate_front :
  assert property (@(posedge clk) !(rst_n && past_valid_q && !idle_wait_q &&
      ((branch_front_q & ~pwr_branch_front_enable & branch_live_q) != '0)));

  a_branch_asleep_off :
  assert property (@(posedge clk) !(rst_n && pwr_reg_asleep && ((pwr_branch_front_enable |
      pwr_branch_fft_enable | pwr_branch_ce_enable) != '0)));

  a_branch_on :
  assert property (@(posedge clk) !(rst_n && !pwr_reg_asleep &&
      ((branch_live & ~(pwr_branch_front_enable & pwr_branch_fft_enable & pwr_branch_ce_enable)) !=
      '0)));

  // Asleep: groups off, and no enable but the wake timer's, the keeper's and the wake itself
  a_asleep_groups_off :
  assert property (@(posedge clk) !(rst_n && pwr_reg_asleep && (pwr_front_enable ||
      pwr_acq_enable_allow || pwr_fft_enable || pwr_carrier_enable || pwr_ft_enable)));

  a_asleep_enables_low :
  assert property (@(posedge clk) !(rst_n && pwr_reg_asleep && !u_dut.wake_now &&
      (u_dut.sequencer_enable || u_dut.core_hold_enable || u_dut.retain_capture)));

  a_hold_asleep :
  assert property (@(posedge clk) !(rst_n && pwr_reg_asleep && !pwr_core_hold));

  a_asleep_holds :
  assert property (@(posedge clk) !(rst_n && past_valid_q && asleep_quiet_q &&
      (u_dut.state_q != state_q || pwr_all_retain != retain_q || pwr_keeper != keeper_q ||
      pwr_win_stop != win_stop_q)));

  // Cancellation only until the window stops
  a_no_cancel_after_stop :
  assert property (@(posedge clk) !(rst_n && past_valid_q && window_done_q &&
      u_dut.state_q == PWR_AWAKE));

  // Bounded progress: every entry ends asleep or cancelled
  a_entry_bound :
  assert property (@(posedge clk) !(rst_n && entry_clocks_q > COUNT_W'(ENTRY_BOUND)));

endmodule
