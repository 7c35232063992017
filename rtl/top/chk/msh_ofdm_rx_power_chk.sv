// Off-time power rule and warm-start timing of the receiver, bound into msh_ofdm_rx.
// Through the off-time (every clock with the asleep flag high, from the first gated clock to the
// wake) we require every clock gate enable low and every always-on flop outside the allowed set
// of doc/power.rst holding its enable low, and we count the clocks and violations for the
// closing line that the top-level runner reads.

module msh_ofdm_rx_power_chk
  import msh_pkg::*;
#(
    parameter int WARM_START_CLOCKS = 3
) (
    input logic                           clk,
    input logic                           sys_rst_n,
    input logic                           core_rst_n,
    input logic                           pwr_reg_asleep,
    // clock gate enables
    input logic                           front_enable,
    input logic                           acq_enable,
    input logic                           fft_group_enable,
    input logic                           carrier_enable,
    input logic                           ft_group_enable,
    // always-on flops of the top
    input logic                           core_run_enable,
    input logic                           win_stop_enable,
    input logic                           tuner_gain_enable,
    input logic                           gain_restore_enable,
    input logic                           warm_start_enable,
    // power controller flops outside the wake timer, keeper and retention
    input logic                           sequencer_enable,
    input logic                           core_hold_enable,
    input logic                           retain_capture,
    input logic                           wake_now,
    // warm start
    input logic                           core_run_q,
    input logic                           pwr_restore,
    input logic                           pwr_track_warm_start,
    input logic                           pwr_track_cold_start,
    input logic                           core_warm_start,
    // retained state against the units that run with it
    input msh_retain_t                    all_pwr_retain,
    input logic                           track_cond_nco_load,
    input logic signed [  NCO_FREQ_W-1:0] track_cond_nco_freq,
    input logic                           track_rsmp_rate_load,
    input logic signed [      RATE_W-1:0] track_rsmp_rate_corr,
    input msh_mode_e                      track_win_mode,
    input msh_guard_e                     track_win_guard,
    input logic        [   WIN_POS_W-1:0] window_win_pos,
    input logic                           pwr_win_stop,
    input logic                           win_ft_move_ack,
    input logic signed [INT_OFFSET_W-1:0] track_seq_offset,
    input logic        [             1:0] track_seq_pilot_phase
);

  logic                         gates_on;
  logic                         flops_on;
  logic                         controller_on;
  logic                         violation;

  logic                         warm_request_q;
  logic signed [NCO_FREQ_W-1:0] nco_loaded_q;
  logic signed [    RATE_W-1:0] rate_loaded_q;

  // Counting starts with the first system reset, so random start values before it count nothing
  bit                           armed = 1'b0;
  longint                       off_clocks = 0;
  longint                       violations = 0;

  assign gates_on = front_enable || acq_enable || fft_group_enable || carrier_enable ||
      ft_group_enable;
  assign flops_on = core_run_enable || win_stop_enable || tuner_gain_enable ||
      gain_restore_enable || warm_start_enable;

  // The sequencer may act only in the wake clock, which ends the off-time
  assign controller_on = (sequencer_enable && !wake_now) || core_hold_enable || retain_capture;
  assign violation = gates_on || flops_on || controller_on || core_rst_n;

  // Off-time count
  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      armed <= 1'b1;
    end else if (armed && pwr_reg_asleep) begin
      off_clocks <= off_clocks + 1;
      if (violation) begin
        violations <= violations + 1;
        if (violations == 0) $display("power check: first violation at %0t", $time);
      end
    end
  end

  final begin
    $display("power check: off-time clocks %0d, violations %0d", off_clocks, violations);
  end

  a_off_time_quiet :
  assert property (@(posedge clk) disable iff (!sys_rst_n) pwr_reg_asleep |-> !violation)
  else
    $error(
        "off-time: gates %b, stop/window/gain/restore/warm flops %b%b%b%b%b, controller %b, core reset %b",
        gates_on,
        core_run_enable,
        win_stop_enable,
        tuner_gain_enable,
        gain_restore_enable,
        warm_start_enable,
        controller_on,
        core_rst_n
    );

  // Warm start: one clock, a fixed delay after the restore, and never on a cold wake. The run
  // flop takes CTRL in the wake clock, so its value in the clock after decides.
  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      warm_request_q <= 1'b0;
    end else begin
      warm_request_q <= pwr_track_warm_start;
    end
  end

  a_warm_start_delay :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      warm_request_q && core_run_q |-> ##(WARM_START_CLOCKS - 1) core_warm_start || !core_run_q)
  else $error("warm start not %0d clocks after the restore", WARM_START_CLOCKS);

  a_warm_start_after_restore :
  assert property (@(posedge clk) disable iff (!sys_rst_n) core_warm_start |-> $past(
      pwr_track_warm_start, WARM_START_CLOCKS
  ))
  else $error("warm start without a restore");

  a_warm_start_pulse :
  assert property (@(posedge clk) disable iff (!sys_rst_n) core_warm_start |=> !core_warm_start)
  else $error("warm start longer than one clock");

  a_warm_with_restore :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      pwr_track_warm_start |-> pwr_restore && !pwr_track_cold_start)
  else $error("warm start without the restore, or with a cold start");

  a_core_reset_at_wake :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      pwr_restore || pwr_track_cold_start |-> !core_rst_n)
  else $error("core out of reset at the wake");

  // The window's last symbol before a stop takes no move
  a_no_move_at_stop :
  assert property (@(posedge clk) disable iff (!sys_rst_n) win_ft_move_ack |-> !$past(pwr_win_stop))
  else $error("move taken by the last window before a stop");

  // Words the NCO and resampler run with
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      nco_loaded_q  <= '0;
      rate_loaded_q <= '0;
    end else begin
      if (track_cond_nco_load) nco_loaded_q <= track_cond_nco_freq;
      if (track_rsmp_rate_load) rate_loaded_q <= track_rsmp_rate_corr;
    end
  end

  // Retention at the gate takes what the units run with
  a_retain_nco :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      retain_capture && all_pwr_retain.valid |-> all_pwr_retain.nco_freq == nco_loaded_q)
  else $error("retained NCO word differs from the NCO's");

  a_retain_rate :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      retain_capture && all_pwr_retain.valid |-> all_pwr_retain.rate_corr == rate_loaded_q)
  else $error("retained rate differs from the resampler's");

  a_retain_geometry :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      retain_capture && all_pwr_retain.valid |-> all_pwr_retain.mode == track_win_mode &&
      all_pwr_retain.guard == track_win_guard && all_pwr_retain.win_pos == window_win_pos)
  else $error("retained mode, guard or window position differs from the window's");

  a_retain_carriers :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      retain_capture && all_pwr_retain.valid |-> all_pwr_retain.int_offset == track_seq_offset &&
      all_pwr_retain.pilot_phase == track_seq_pilot_phase)
  else $error("retained offset or pilot phase differs from the carrier sequencer's");

endmodule

bind msh_ofdm_rx msh_ofdm_rx_power_chk u_msh_ofdm_rx_power_chk (
    .clk                  (clk),
    .sys_rst_n            (sys_rst_n),
    .core_rst_n           (core_rst_n),
    .pwr_reg_asleep       (pwr_reg_asleep),
    .front_enable         (front_enable),
    .acq_enable           (acq_enable),
    .fft_group_enable     (fft_group_enable),
    .carrier_enable       (carrier_enable),
    .ft_group_enable      (ft_group_enable),
    .core_run_enable      (core_run_enable),
    .win_stop_enable      (win_stop_enable),
    .tuner_gain_enable    (tuner_gain_enable),
    .gain_restore_enable  (gain_restore_enable),
    .warm_start_enable    (warm_start_enable),
    .sequencer_enable     (u_power_ctrl.sequencer_enable),
    .core_hold_enable     (u_power_ctrl.core_hold_enable),
    .retain_capture       (u_power_ctrl.retain_capture),
    .wake_now             (u_power_ctrl.wake_now),
    .core_run_q           (core_run_q),
    .pwr_restore          (pwr_restore),
    .pwr_track_warm_start (pwr_track_warm_start),
    .pwr_track_cold_start (pwr_track_cold_start),
    .core_warm_start      (core_warm_start),
    .all_pwr_retain       (all_pwr_retain),
    .track_cond_nco_load  (track_cond_nco_load),
    .track_cond_nco_freq  (track_cond_nco_freq),
    .track_rsmp_rate_load (track_rsmp_rate_load),
    .track_rsmp_rate_corr (track_rsmp_rate_corr),
    .track_win_mode       (track_win_mode),
    .track_win_guard      (track_win_guard),
    .window_win_pos       (u_window.win_pos_q),
    .pwr_win_stop         (pwr_win_stop),
    .win_ft_move_ack      (win_ft_move_ack),
    .track_seq_offset     (track_seq_offset),
    .track_seq_pilot_phase(track_seq_pilot_phase)
);
