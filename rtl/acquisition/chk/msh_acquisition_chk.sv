// Assertions of the acquisition unit, bound into msh_acquisition

module msh_acquisition_chk
  import msh_pkg::*;
#(
    parameter int RATIO_W = 17,
    parameter int THRESHOLD_W = 16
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
    input logic                                corr_accept,
    input logic             [SAMPLE_CNT_W-1:0] corr_accept_count,
    input logic                                flush,
    input logic                                mode_stage,
    input logic                                pair_entry_valid,
    input logic                                pair_entry_mode,
    input logic                                pair_entry_ready,
    input logic                                pair_entry_above,
    input logic             [             1:0] pair_entry_index,
    input logic                                span_rising,
    input logic                                entry_valid,
    input logic                                entry_above,
    input logic                                entry_strong,
    input logic                                vote,
    input logic                                vote_pairs_agree,
    input logic                                vote_share_backed,
    input logic                                vote_pairs_absent,
    input logic             [     RATIO_W-1:0] vote_best_ratio,
    input msh_guard_e                          vote_share_guard,
    input msh_guard_e                          vote_guard,
    input logic                                vote_close,
    input logic                                vote_pass,
    input logic             [ THRESHOLD_W-1:0] guard_threshold,
    input logic                                guard_clear,
    input logic                                span_seed,
    input logic                                span_entry,
    input logic                                mode_pair_valid,
    input msh_guard_e                          mode_pair_guard,
    input logic                                span_pair_valid,
    input msh_guard_e                          span_pair_guard,
    input logic             [SAMPLE_CNT_W-1:0] pair_entry_pos,
    input logic                                warm_align,
    input logic                                guard_auto,
    input logic                                decide_last,
    input logic                                second_span,
    input logic                                pairs_agree,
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
  // 7/8 of a full correlation, above which the latest pair settles a vote without a majority
  localparam int SHARP_LIMIT = 57344;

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
  // absolute level, and no two crossing pairs agreeing on a guard: the first span's decision waits
  // for a second span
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
      decide_last && guard_auto && !second_span && gi8_relative_close && !pairs_agree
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

  // The mode trackers take only entries of samples accepted in the mode stage since the last
  // flush. The entry of a flush clock is dropped by the trackers themselves.
  logic                    mode_entry;
  logic                    mode_first_valid_q;
  logic [SAMPLE_CNT_W-1:0] mode_first_q;

  assign mode_entry = mode_stage && pair_entry_valid && pair_entry_mode && pair_entry_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_first_valid_q <= 1'b0;
      mode_first_q       <= '0;
    end else if (flush) begin
      mode_first_valid_q <= 1'b0;
    end else if (corr_accept && mode_stage && !mode_first_valid_q) begin
      mode_first_valid_q <= 1'b1;
      mode_first_q       <= corr_accept_count;
    end
  end

  property p_mode_entry_fresh;
    @(posedge clk) disable iff (!rst_n) mode_entry && !flush |-> mode_first_valid_q && ($signed(
        pair_entry_pos - mode_first_q
    ) >= 0);
  endproperty
  a_mode_entry_fresh :
  assert property (p_mode_entry_fresh)
  else $error("mode tracker entry from a sample before the mode stage");

  // The span tracker takes only entries of samples accepted in the guard stage since the last
  // flush or mode stage. A sample accepted in the clock that clears the guard sums belongs to it.
  logic                    guard_first_valid_q;
  logic [SAMPLE_CNT_W-1:0] guard_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_first_valid_q <= 1'b0;
      guard_first_q       <= '0;
    end else if (flush) begin
      guard_first_valid_q <= 1'b0;
    end else if (guard_clear) begin
      guard_first_valid_q <= corr_accept;
      guard_first_q       <= corr_accept_count;
    end else if (corr_accept && !mode_stage && !state_idle && !guard_first_valid_q) begin
      guard_first_valid_q <= 1'b1;
      guard_first_q       <= corr_accept_count;
    end
  end

  property p_span_entry_fresh;
    @(posedge clk) disable iff (!rst_n)
      span_entry && !flush && !span_seed
      |-> guard_first_valid_q && ($signed(
        pair_entry_pos - guard_first_q
    ) >= 0);
  endproperty
  a_span_entry_fresh :
  assert property (p_span_entry_fresh)
  else $error("span tracker entry from a sample before the guard stage");

  // A crossing of the span tracker rises from a matched N/32 sum below the threshold: the guard
  // sum entry before it, whatever state the sequencer was in, lay below
  logic guard_sum_entry;
  logic guard_sum_above_q;

  assign guard_sum_entry = pair_entry_valid && !pair_entry_mode && pair_entry_ready
      && (pair_entry_index == 2'd0) && !warm && !state_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_sum_above_q <= 1'b1;
    end else if (flush) begin
      guard_sum_above_q <= 1'b1;
    end else if (guard_sum_entry) begin
      guard_sum_above_q <= pair_entry_above;
    end
  end

  property p_span_rise_from_below;
    @(posedge clk) disable iff (!rst_n) span_rising |-> !guard_sum_above_q;
  endproperty
  a_span_rise_from_below :
  assert property (p_span_rise_from_below)
  else $error("span crossing without a guard sum below the threshold before it");

  // The strong level lies above the threshold
  property p_strong_above;
    @(posedge clk) disable iff (!rst_n) entry_valid && entry_strong |-> entry_above;
  endproperty
  a_strong_above :
  assert property (p_strong_above)
  else $error("entry strong but not above the threshold");

  // Guard vote of the share tests and the two saved pairs, registered in the vote clock. A pair
  // at GI 1/32 or 1/16 counts only while 16 times the peak of the sum four times its guard stays
  // under 11 times that of the sum twice as long.
  logic       mode_pair_refused;
  logic       span_pair_refused;
  logic       mode_pair_counts;
  logic       span_pair_counts;
  logic       pairs_both_agree;
  logic       pairs_back_share;
  logic       pairs_none;
  msh_guard_e latest_pair_guard;
  logic       share_short_spread;

  function automatic logic guard_spread_wide(msh_guard_e guard);
    if (guard == GUARD_1_8 || guard == GUARD_1_4) return 1'b0;
    return 16 * int'(peak_ratio[int'(guard)+2]) >= 11 * int'(peak_ratio[int'(guard)+1]);
  endfunction

  assign mode_pair_refused = mode_pair_valid && guard_spread_wide(mode_pair_guard);
  assign span_pair_refused = span_pair_valid && guard_spread_wide(span_pair_guard);
  assign mode_pair_counts = mode_pair_valid && !mode_pair_refused;
  assign span_pair_counts = span_pair_valid && !span_pair_refused;
  assign pairs_both_agree = mode_pair_counts && span_pair_counts
      && (mode_pair_guard == span_pair_guard);
  assign pairs_back_share = (mode_pair_counts && (mode_pair_guard == vote_share_guard))
      || (span_pair_counts && (span_pair_guard == vote_share_guard));
  assign pairs_none = !mode_pair_counts && !span_pair_counts;
  assign latest_pair_guard = span_pair_counts ? span_pair_guard : mode_pair_guard;
  assign share_short_spread = (vote_share_guard == GUARD_1_16) && guard_spread_wide(GUARD_1_16);

  // The vote's inputs are held in flops of the reset domain for the check in the clock after it,
  // because the start values that the first clock samples are not yet reset. The peaks are those
  // of the decision, steady from its first clock.
  logic       majority_q;
  logic       none_q;
  logic       agree_q;
  logic       split_first_q;
  logic       split_second_q;
  logic       share_spread_q;
  msh_guard_e majority_guard_q;
  msh_guard_e share_guard_q;
  msh_guard_e split_guard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      majority_q       <= 1'b0;
      none_q           <= 1'b0;
      agree_q          <= 1'b0;
      split_first_q    <= 1'b0;
      split_second_q   <= 1'b0;
      share_spread_q   <= 1'b0;
      majority_guard_q <= GUARD_1_32;
      share_guard_q    <= GUARD_1_32;
      split_guard_q    <= GUARD_1_32;
    end else begin
      majority_q <= vote && guard_auto && (pairs_both_agree || pairs_back_share);
      none_q <= vote && guard_auto && pairs_none;
      agree_q <= vote && guard_auto && pairs_both_agree;
      split_first_q <= vote && guard_auto && !second_span && !pairs_both_agree
          && !pairs_back_share && !pairs_none;
      split_second_q <= vote && guard_auto && second_span && !pairs_both_agree
          && !pairs_back_share && !pairs_none;
      share_spread_q <= vote && guard_auto && share_short_spread;
      majority_guard_q <= pairs_both_agree ? mode_pair_guard : vote_share_guard;
      share_guard_q <= vote_share_guard;
      split_guard_q <= (int'(vote_best_ratio) >= SHARP_LIMIT) ? latest_pair_guard
          : vote_share_guard;
    end
  end

  // The share tests step GI 1/16 up to GI 1/8 on the same spread test as the pairs
  property p_share_spread;
    @(posedge clk) disable iff (!rst_n) !share_spread_q;
  endproperty
  a_share_spread :
  assert property (p_share_spread)
  else $error("share tests keep GI 1/16 with the N/4 peak at 11/16 of the N/8 peak or more");

  // Two of the three reads win
  property p_vote_majority;
    @(posedge clk) disable iff (!rst_n) majority_q |-> vote_guard == majority_guard_q;
  endproperty
  a_vote_majority :
  assert property (p_vote_majority)
  else $error("guard vote does not follow the two reads that agree");

  property p_vote_no_pairs;
    @(posedge clk) disable iff (!rst_n) none_q |-> vote_guard == share_guard_q;
  endproperty
  a_vote_no_pairs :
  assert property (p_vote_no_pairs)
  else $error("guard vote without pairs is not the share tests' guard");

  // Agreeing pairs take no second span, no majority after the first span does
  property p_vote_agree_settles;
    @(posedge clk) disable iff (!rst_n) agree_q |-> !vote_close;
  endproperty
  a_vote_agree_settles :
  assert property (p_vote_agree_settles)
  else $error("agreeing pairs still ask for a second span");

  property p_vote_split_second_span;
    @(posedge clk) disable iff (!rst_n) split_first_q |-> vote_close;
  endproperty
  a_vote_split_second_span :
  assert property (p_vote_split_second_span)
  else $error("no majority after the first span, but no second span asked for");

  // After the second span the latest pair decides a split vote above 7/8, the share tests below
  property p_vote_split_sharp;
    @(posedge clk) disable iff (!rst_n) split_second_q |-> vote_guard == split_guard_q;
  endproperty
  a_vote_split_sharp :
  assert property (p_vote_split_sharp)
  else $error("split vote after the second span outside the 7/8 rule");

  // Threshold level of the guard decided: its matched peak or twice the peak of the sum twice as
  // long, whichever is larger, and the matched peak alone at GI 1/4. The peaks are those of the
  // decision, and a threshold written in the last three clocks leaves the check out.
  localparam int STEADY_CLOCKS = 3;

  logic [THRESHOLD_W-1:0] threshold_last_q;
  logic [            1:0] threshold_steady_q;
  int                     longer_index;
  int                     guard_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_last_q   <= '0;
      threshold_steady_q <= '0;
    end else begin
      threshold_last_q <= guard_threshold;
      if (guard_threshold != threshold_last_q) begin
        threshold_steady_q <= '0;
      end else if (threshold_steady_q != 2'(STEADY_CLOCKS)) begin
        threshold_steady_q <= threshold_steady_q + 1'b1;
      end
    end
  end

  always_comb begin
    longer_index = (vote_guard == GUARD_1_4) ? 3 : int'(vote_guard) + 1;
    guard_level  = int'(peak_ratio[int'(vote_guard)]);
    if (vote_guard != GUARD_1_4 && 2 * int'(peak_ratio[longer_index]) > guard_level) begin
      guard_level = 2 * int'(peak_ratio[longer_index]);
    end
  end

  property p_guard_pass;
    @(posedge clk) disable iff (!rst_n)
      decide_last && (threshold_steady_q == 2'(STEADY_CLOCKS))
      && (guard_threshold == threshold_last_q)
      |-> vote_pass == (guard_level >= int'(guard_threshold));
  endproperty
  a_guard_pass :
  assert property (p_guard_pass)
  else $error("guard threshold test not on the larger of the matched and twice the longer peak");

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
  c_measure_to_mode :
  cover property (@(posedge clk) disable iff (!rst_n) state_measure ##1 state_mode);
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
  c_pass_longer_sum :
  cover property (@(posedge clk) disable iff (!rst_n)
    decide_last && vote_pass && (int'(peak_ratio[int'(vote_guard)]) < int'(guard_threshold)));

  // Guard votes, in the clock that registers the vote: both pairs agree, the share tests have one
  // pair with them, and no majority after the second span with a low best peak
  c_vote_pairs_agree :
  cover property (@(posedge clk) disable iff (!rst_n) vote && guard_auto && vote_pairs_agree);
  c_vote_share_one_pair :
  cover property (@(posedge clk) disable iff (!rst_n)
    vote && guard_auto && !vote_pairs_agree && vote_share_backed);
  c_vote_split_low_peak :
  cover property (@(posedge clk) disable iff (!rst_n)
    vote && guard_auto && second_span && !vote_pairs_agree && !vote_share_backed
    && !vote_pairs_absent && (int'(vote_best_ratio) < SHARP_LIMIT));

  // A pair refused for the spread of the span peaks
  c_vote_pair_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    vote && guard_auto && (mode_pair_refused || span_pair_refused));

endmodule

bind msh_acquisition msh_acquisition_chk #(
    .RATIO_W    (RATIO_W),
    .THRESHOLD_W(THRESHOLD_W)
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
    .corr_accept         (corr_accept),
    .corr_accept_count   (corr_accept_count),
    .flush               (flush),
    .mode_stage          (mode_stage),
    .pair_entry_valid    (u_pairs.pair_entry_valid_q),
    .pair_entry_mode     (u_pairs.pair_entry_mode_q),
    .pair_entry_ready    (u_pairs.pair_entry_ready_q),
    .pair_entry_above    (u_pairs.pair_entry_above_q),
    .pair_entry_index    (u_pairs.pair_entry_index_q),
    .span_rising         (u_pairs.u_span_pair.rising),
    .pair_entry_pos      (u_pairs.pair_entry_pos_q),
    .entry_valid         (entry_valid),
    .entry_above         (entry_above),
    .entry_strong        (entry_strong),
    .vote                (state_q == ST_DECIDE && decide_wait_q == DECIDE_WAIT_W'(DECIDE_WAIT - 1)),
    .vote_pairs_agree    (u_guard.pairs_agree),
    .vote_share_backed   (u_guard.share_backed),
    .vote_pairs_absent   (u_guard.pairs_absent),
    .vote_best_ratio     (u_guard.best_ratio_q),
    .vote_share_guard    (u_guard.share_guard_q),
    .vote_guard          (u_guard.guard_decided),
    .vote_close          (u_guard.guard_close),
    .vote_pass           (u_guard.guard_pass),
    .guard_threshold     (cfg.acq_guard_threshold),
    .guard_clear         (guard_clear_q),
    .span_seed           (u_pairs.span_seed),
    .span_entry          (u_pairs.span_entry_here),
    .mode_pair_valid     (mode_pair_valid),
    .mode_pair_guard     (mode_pair_guard),
    .span_pair_valid     (span_pair_valid),
    .span_pair_guard     (span_pair_guard),
    .warm_align          (warm_q && (state_q == ST_ALIGN) && have_first_q),
    .guard_auto          (cfg.guard_auto),
    .decide_last         (state_q == ST_DECIDE && decide_wait_q == DECIDE_WAIT_W'(DECIDE_WAIT)),
    .second_span         (second_span_q),
    .pairs_agree         (decided_pairs_agree_q),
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
