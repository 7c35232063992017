// Assertions of the acquisition unit, bound into msh_acquisition

module msh_acquisition_chk
  import msh_pkg::*;
#(
    parameter int RATIO_W = 17
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                track_acq_start,
    input logic                                track_acq_warm_start,
    input logic                                track_acq_abort,
    input logic                                acq_track_done,
    input logic                                acq_track_fail,
    input msh_acq_result_t                     acq_track_result,
    input logic                                acq_pwr_busy,
    input logic             [SAMPLE_CNT_W-1:0] corr_latest_count,
    input logic                                warm_align,
    input logic                                guard_auto,
    input logic                                decide_last,
    input logic                                second_span,
    input logic             [     RATIO_W-1:0] peak_ratio          [4],
    input logic                                state_idle,
    input logic                                state_mode,
    input logic                                state_fill,
    input logic                                state_span,
    input logic                                state_ratio,
    input logic                                state_decide,
    input logic                                state_align,
    input logic                                state_gate,
    input logic                                state_measure,
    input logic                                state_finish,
    input logic                                state_future,
    input logic                                state_quality,
    input logic                                warm,
    input logic                                timeout,
    input msh_branch_mask_t                    attempt_branches
);

  // Guard level limits, in the ratio's 2^-16 of a full correlation
  localparam int LEVEL_LIMIT = 24576;
  localparam int LEVEL_MARGIN = 4096;

  int   peak_best;
  int   gi8_share_diff;
  logic gi8_relative_close;

  // Results are single pulses of a running attempt
  property p_done_or_fail;
    @(posedge clk) disable iff (!rst_n) !(acq_track_done && acq_track_fail);
  endproperty
  a_done_or_fail :
  assert property (p_done_or_fail)
  else $error("done and fail together");

  property p_done_pulse;
    @(posedge clk) disable iff (!rst_n) acq_track_done |=> !acq_track_done;
  endproperty
  a_done_pulse :
  assert property (p_done_pulse)
  else $error("done longer than one clock");

  property p_fail_pulse;
    @(posedge clk) disable iff (!rst_n) acq_track_fail |=> !acq_track_fail;
  endproperty
  a_fail_pulse :
  assert property (p_fail_pulse)
  else $error("fail longer than one clock");

  property p_result_from_attempt;
    @(posedge clk) disable iff (!rst_n) acq_track_done || acq_track_fail |-> $past(
        acq_pwr_busy
    );
  endproperty
  a_result_from_attempt :
  assert property (p_result_from_attempt)
  else $error("result without an attempt");

  property p_idle_after_result;
    @(posedge clk) disable iff (!rst_n) acq_track_done || acq_track_fail |-> !acq_pwr_busy;
  endproperty
  a_idle_after_result :
  assert property (p_idle_after_result)
  else $error("still busy after a result");

  // The window start handed over lies more than four samples ahead of the newest sample
  localparam int START_LEAD_MIN = 4;

  property p_start_ahead;
    @(posedge clk) disable iff (!rst_n) acq_track_done |-> $signed(
        acq_track_result.symbol_start - corr_latest_count
    ) > START_LEAD_MIN;
  endproperty
  a_start_ahead :
  assert property (p_start_ahead)
  else $error("window start not ahead of the stream");

  // Once the last gate has passed, the attempt ends in its result, whatever the timeout
  property p_final_no_fail;
    @(posedge clk) disable iff (!rst_n)
      (state_finish || state_future || state_quality) && !track_acq_start && !track_acq_warm_start
      && !track_acq_abort |=> !acq_track_fail;
  endproperty
  a_final_no_fail :
  assert property (p_final_no_fail)
  else $error("failure after a final result");

  // A warm check leaves its alignment step at once, to its gate or to a failure, and never steps
  // on to a later symbol, because the window of the next one is placed
  property p_warm_fixed;
    @(posedge clk) disable iff (!rst_n)
      warm_align && !track_acq_start && !track_acq_warm_start && !track_acq_abort |=> !warm_align;
  endproperty
  a_warm_fixed :
  assert property (p_warm_fixed)
  else $error("warm check moved on from its predicted symbol");

  property p_abort_idle;
    @(posedge clk) disable iff (!rst_n)
      track_acq_abort && !track_acq_start && !track_acq_warm_start |=> !acq_pwr_busy;
  endproperty
  a_abort_idle :
  assert property (p_abort_idle)
  else $error("busy after an abort");

  // GI 1/8 taken by share, its N/4 sum within 1/16 of 7/16 of the best peak and not clear of the
  // absolute level: the first span's decision waits for a second span
  always_comb begin
    peak_best = 0;
    for (int index = 0; index < 4; index++) begin
      if (int'(peak_ratio[index]) > peak_best) peak_best = int'(peak_ratio[index]);
    end
    gi8_share_diff = 16 * int'(peak_ratio[3]) - 7 * peak_best;
    gi8_relative_close = 16 * int'(peak_ratio[2]) >= 11 * peak_best
        && gi8_share_diff > -peak_best && gi8_share_diff < peak_best
        && int'(peak_ratio[3]) < LEVEL_LIMIT + LEVEL_MARGIN;
  end

  // A result names at least one branch, and only branches of its attempt or check
  property p_result_branches;
    @(posedge clk) disable iff (!rst_n)
      acq_track_done |-> (acq_track_result.branches != '0)
      && ((acq_track_result.branches & ~attempt_branches) == '0);
  endproperty
  a_result_branches :
  assert property (p_result_branches)
  else $error("acquisition result names no branch or one outside its attempt");

  property p_gi8_relative_close;
    @(posedge clk) disable iff (!rst_n)
      decide_last && guard_auto && !second_span && gi8_relative_close
      && !track_acq_start && !track_acq_warm_start && !track_acq_abort |=> second_span;
  endproperty
  a_gi8_relative_close :
  assert property (p_gi8_relative_close)
  else $error("GI 1/8 relative level test close to its limit, but no second span");

  property p_result_known;
    @(posedge clk) disable iff (!rst_n) acq_track_done |-> !$isunknown(
        acq_track_result
    );
  endproperty
  a_result_known :
  assert property (p_result_known)
  else $error("unknown bits in the result");

  // Cover points: every state, every transition, the results and the ways out of an attempt
  c_state_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state_idle);
  c_state_mode :
  cover property (@(posedge clk) disable iff (!rst_n) state_mode);
  c_state_fill :
  cover property (@(posedge clk) disable iff (!rst_n) state_fill);
  c_state_span :
  cover property (@(posedge clk) disable iff (!rst_n) state_span);
  c_state_ratio :
  cover property (@(posedge clk) disable iff (!rst_n) state_ratio);
  c_state_decide :
  cover property (@(posedge clk) disable iff (!rst_n) state_decide);
  c_state_align :
  cover property (@(posedge clk) disable iff (!rst_n) state_align);
  c_state_gate :
  cover property (@(posedge clk) disable iff (!rst_n) state_gate);
  c_state_measure :
  cover property (@(posedge clk) disable iff (!rst_n) state_measure);
  c_state_finish :
  cover property (@(posedge clk) disable iff (!rst_n) state_finish);
  c_state_future :
  cover property (@(posedge clk) disable iff (!rst_n) state_future);
  c_state_quality :
  cover property (@(posedge clk) disable iff (!rst_n) state_quality);

  c_idle_to_mode :
  cover property (@(posedge clk) disable iff (!rst_n) state_idle ##1 state_mode);
  c_idle_to_fill :
  cover property (@(posedge clk) disable iff (!rst_n) state_idle ##1 state_fill);
  c_idle_to_align :
  cover property (@(posedge clk) disable iff (!rst_n) state_idle ##1 state_align);
  c_mode_to_fill :
  cover property (@(posedge clk) disable iff (!rst_n) state_mode ##1 state_fill);
  c_fill_to_span :
  cover property (@(posedge clk) disable iff (!rst_n) state_fill ##1 state_span);
  c_span_to_ratio :
  cover property (@(posedge clk) disable iff (!rst_n) state_span ##1 state_ratio);
  c_ratio_to_decide :
  cover property (@(posedge clk) disable iff (!rst_n) state_ratio ##1 state_decide);
  c_decide_to_span :
  cover property (@(posedge clk) disable iff (!rst_n) state_decide ##1 state_span);
  c_decide_to_align :
  cover property (@(posedge clk) disable iff (!rst_n) state_decide ##1 state_align);
  c_decide_to_mode :
  cover property (@(posedge clk) disable iff (!rst_n) state_decide ##1 state_mode);
  c_decide_to_fill :
  cover property (@(posedge clk) disable iff (!rst_n) state_decide ##1 state_fill);
  c_align_to_gate :
  cover property (@(posedge clk) disable iff (!rst_n) state_align ##1 state_gate);
  c_align_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state_align ##1 state_idle);
  c_gate_to_measure :
  cover property (@(posedge clk) disable iff (!rst_n) state_gate ##1 state_measure);
  c_measure_to_finish :
  cover property (@(posedge clk) disable iff (!rst_n) state_measure ##1 state_finish);
  c_measure_to_fill :
  cover property (@(posedge clk) disable iff (!rst_n) state_measure ##1 state_fill);
  c_measure_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state_measure ##1 state_idle);
  c_finish_to_future :
  cover property (@(posedge clk) disable iff (!rst_n) state_finish ##1 state_future);
  c_future_to_quality :
  cover property (@(posedge clk) disable iff (!rst_n) state_future ##1 state_quality);
  c_quality_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state_quality ##1 state_idle);

  c_done_cold :
  cover property (@(posedge clk) disable iff (!rst_n) acq_track_done && !warm);
  c_done_warm :
  cover property (@(posedge clk) disable iff (!rst_n) acq_track_done && warm);
  c_fail_warm :
  cover property (@(posedge clk) disable iff (!rst_n) acq_track_fail && warm);
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) timeout);
  c_timeout_quality :
  cover property (@(posedge clk) disable iff (!rst_n) timeout && state_quality);
  c_abort_busy :
  cover property (@(posedge clk) disable iff (!rst_n) track_acq_abort && acq_pwr_busy);
  c_second_span :
  cover property (@(posedge clk) disable iff (!rst_n) decide_last && second_span);

endmodule

bind msh_acquisition msh_acquisition_chk #(
    .RATIO_W(RATIO_W)
) u_msh_acquisition_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .track_acq_start     (track_acq_start),
    .track_acq_warm_start(track_acq_warm_start),
    .track_acq_abort     (track_acq_abort),
    .acq_track_done      (acq_track_done),
    .acq_track_fail      (acq_track_fail),
    .acq_track_result    (acq_track_result),
    .acq_pwr_busy        (acq_pwr_busy),
    .corr_latest_count   (corr_latest_count),
    .warm_align          (warm_q && (state_q == ST_ALIGN) && have_first_q),
    .guard_auto          (cfg.guard_auto),
    .decide_last         ((state_q == ST_DECIDE) && (decide_wait_q == 2'(DECIDE_WAIT))),
    .second_span         (second_span_q),
    .peak_ratio          (peak_ratio_q),
    .state_idle          (state_q == ST_IDLE),
    .state_mode          (state_q == ST_MODE),
    .state_fill          (state_q == ST_FILL),
    .state_span          (state_q == ST_SPAN),
    .state_ratio         (state_q == ST_RATIO),
    .state_decide        (state_q == ST_DECIDE),
    .state_align         (state_q == ST_ALIGN),
    .state_gate          (state_q == ST_GATE),
    .state_measure       (state_q == ST_MEASURE),
    .state_finish        (state_q == ST_FINISH),
    .state_future        (state_q == ST_FUTURE),
    .state_quality       (state_q == ST_QUALITY),
    .warm                (warm_q),
    .timeout             (timeout && (state_q != ST_IDLE)),
    .attempt_branches    (warm_q ? members_q : enabled_q)
);
