// Guard choice of a cold attempt from the four normalized span peaks and the crossing pairs.
// While the sequencer decides, the threshold level of every guard and the best peak are
// registered in the first clock, and the share and level tests pick a guard in the second. In the
// third the guards that the mode pair and the latest pair of the span read from their spacings
// vote with it, unless the span peaks show correlated energy beyond twice the pair's guard. The
// choice, its threshold test and the flag that asks for a second span are held when the decision
// ends.

module msh_acq_guard
  import msh_pkg::*;
#(
    parameter int RATIO_W = 17,
    parameter int THRESHOLD_W = 16
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ctrl_decide,
    input  logic                         ctrl_second_span,
    input  logic                         ctrl_guard_auto,
    input  msh_guard_e                   ctrl_guard,
    input  logic       [THRESHOLD_W-1:0] ctrl_threshold,
    input  logic       [    RATIO_W-1:0] peak_ratio       [4],
    input  logic                         pair_mode_valid,
    input  msh_guard_e                   pair_mode_guard,
    input  logic                         pair_span_valid,
    input  msh_guard_e                   pair_span_guard,
    output msh_guard_e                   guard_decided,
    output logic                         guard_pass,
    output logic                         guard_close,
    output logic                         guard_pairs_agree
);

  localparam int GUARD_SHARE = 11;
  localparam int TOP_GUARD_SHARE = 9;
  localparam int LEVEL_SHARE = 7;
  localparam int GUARD_SHARE_SHIFT = 4;
  localparam int GUARD_SUMS = 4;
  localparam int SHORT_GUARDS = 2;
  localparam int SPREAD_SHARE = 11;
  localparam logic [RATIO_W-1:0] SATURATED_LEVEL = RATIO_W'(24576);
  localparam logic [RATIO_W-1:0] TOP_GUARD_LEVEL = RATIO_W'(36864);
  localparam logic [RATIO_W-1:0] CLOSE_MARGIN = RATIO_W'(4096);
  localparam logic [RATIO_W-1:0] SHARP_LEVEL = RATIO_W'(57344);

  // Spread of the span peaks past twice a short guard
  logic       [     RATIO_W+3:0] spread_scaled     [SHORT_GUARDS];
  logic       [SHORT_GUARDS-1:0] spread_wide;
  logic       [SHORT_GUARDS-1:0] spread_wide_q;

  // A sum no longer than the guard reaches the full normalized peak, and a longer one holds all the
  // correlated energy of a symbol, so its peak is Ng/L of that. We take guard j when sum j reaches
  // 11/16 of the best peak and sum j+1 still reaches 3/8. The second test stops a strong echo near
  // the guard length from reading as the next guard up: it pulls the matched sum down to about 0.6
  // and the sum twice as long to 0.5, but leaves the sum four times as long at 0.25. For GI 1/8 the
  // level test also passes at 7/16 of the best peak. A sampling offset slips the prefix against its
  // copy (0.4 sample at 50 ppm in 8K) and takes up to a third off every peak, so the N/4 sum of a
  // clean GI 1/8 channel can fall below 3/8 while staying near half the best. The echo leaves it
  // near 0.39 of the best, because the two shorter sums keep the best up. GI 1/16 has one shorter
  // sum only, which the echo pulls down as well, so its level test stays absolute, and GI 1/16
  // gives way to GI 1/8 when the span peaks spread past twice its length. GI 1/4 has no longer sum
  // and needs 9/16, absolute and of the best peak. A test within 1/16 of its limit, with its
  // partner passing or close too, could flip the decision, so the first span then waits for a
  // second one to average in.
  logic       [     RATIO_W-1:0] best_low;
  logic       [     RATIO_W-1:0] best_high;
  logic       [     RATIO_W-1:0] best_ratio;
  logic       [     RATIO_W-1:0] best_ratio_q;
  logic       [     RATIO_W+3:0] best_ratio_scaled;
  logic       [     RATIO_W+3:0] best_ratio_top;
  logic       [     RATIO_W+3:0] best_ratio_near;
  logic       [     RATIO_W+3:0] best_ratio_level;
  logic       [     RATIO_W+3:0] share_scaled      [  GUARD_SUMS];
  msh_guard_e                    decided_guard;
  logic                          decided_pass;
  logic                          decided_close;
  logic                          share_pass;
  logic                          share_close;
  logic                          level_pass;
  logic                          level_close;
  logic                          absolute_pass;
  logic                          absolute_close;
  logic                          relative_pass;
  logic                          relative_close;
  logic       [  GUARD_SUMS-1:0] matched_pass;
  logic       [  GUARD_SUMS-1:0] longer_pass;
  logic       [  GUARD_SUMS-1:0] guard_pass_q;
  msh_guard_e                    share_guard_q;
  logic                          share_close_q;
  logic                          pairs_agree;
  logic                          share_backed;
  logic                          pairs_absent;
  msh_guard_e                    voted_guard;
  logic                          voted_close;

  always_comb begin
    best_low = (peak_ratio[1] > peak_ratio[0]) ? peak_ratio[1] : peak_ratio[0];
    best_high = (peak_ratio[3] > peak_ratio[2]) ? peak_ratio[3] : peak_ratio[2];
    best_ratio = (best_high > best_low) ? best_high : best_low;
    best_ratio_scaled = (RATIO_W + 4)'(best_ratio_q) * (RATIO_W + 4)'(GUARD_SHARE);
    best_ratio_top = (RATIO_W + 4)'(best_ratio_q) * (RATIO_W + 4)'(TOP_GUARD_SHARE);
    best_ratio_near = (RATIO_W + 4)'(best_ratio_q);
    best_ratio_level = (RATIO_W + 4)'(best_ratio_q) * (RATIO_W + 4)'(LEVEL_SHARE);
    for (int index = 0; index < GUARD_SUMS; index++) begin
      share_scaled[index] = (RATIO_W + 4)'(peak_ratio[index]) << GUARD_SHARE_SHIFT;
    end
    decided_guard = GUARD_1_32;
    decided_close = 1'b0;
    for (int index = 1; index < 3; index++) begin
      share_pass = share_scaled[index] >= best_ratio_scaled;
      share_close = (share_scaled[index] + best_ratio_near > best_ratio_scaled)
          && (share_scaled[index] < best_ratio_scaled + best_ratio_near);
      absolute_pass = peak_ratio[index+1] >= SATURATED_LEVEL;
      absolute_close = (peak_ratio[index+1] + CLOSE_MARGIN > SATURATED_LEVEL)
          && (peak_ratio[index+1] < SATURATED_LEVEL + CLOSE_MARGIN);
      relative_pass = (index == int'(GUARD_1_8)) && (share_scaled[index+1] >= best_ratio_level);
      relative_close = (index == int'(GUARD_1_8))
          && (share_scaled[index+1] + best_ratio_near > best_ratio_level)
          && (share_scaled[index+1] < best_ratio_level + best_ratio_near);

      // close only when no test passes clear of its limit
      level_pass = absolute_pass || relative_pass;
      level_close = (absolute_close || relative_close)
          && !(absolute_pass && !absolute_close) && !(relative_pass && !relative_close);
      if (share_pass && level_pass) decided_guard = msh_guard_e'(index);
      if ((share_close && (level_pass || level_close))
          || (level_close && (share_pass || share_close))) begin
        decided_close = 1'b1;
      end
    end

    // GI 1/16 with the span peaks spread past twice its length
    if ((decided_guard == GUARD_1_16) && spread_wide_q[1]) decided_guard = GUARD_1_8;

    if (decided_guard == GUARD_1_8) begin
      share_pass = share_scaled[3] >= best_ratio_top;
      share_close = (share_scaled[3] + best_ratio_near > best_ratio_top)
          && (share_scaled[3] < best_ratio_top + best_ratio_near);
      level_pass = peak_ratio[3] >= TOP_GUARD_LEVEL;
      level_close = (peak_ratio[3] + CLOSE_MARGIN > TOP_GUARD_LEVEL)
          && (peak_ratio[3] < TOP_GUARD_LEVEL + CLOSE_MARGIN);
      if (share_pass && level_pass) decided_guard = GUARD_1_4;
      if ((share_close && (level_pass || level_close))
          || (level_close && (share_pass || share_close))) begin
        decided_close = 1'b1;
      end
    end
    if (!ctrl_guard_auto) decided_guard = ctrl_guard;
  end

  logic [GUARD_SUMS-1:0] pair_refused;
  logic                  mode_pair_counts;
  logic                  span_pair_counts;

  // Vote of share tests, mode pair and span pair. Without a majority after the second span, the
  // latest pair wins only above 7/8, which no strong echo leaves the best peak. A pair whose
  // guard is refused counts as absent.
  always_comb begin
    pair_refused = GUARD_SUMS'(spread_wide_q);
    mode_pair_counts = pair_mode_valid && !pair_refused[pair_mode_guard];
    span_pair_counts = pair_span_valid && !pair_refused[pair_span_guard];
    pairs_agree = mode_pair_counts && span_pair_counts && (pair_mode_guard == pair_span_guard);
    share_backed = (mode_pair_counts && (pair_mode_guard == share_guard_q))
        || (span_pair_counts && (pair_span_guard == share_guard_q));
    pairs_absent = !mode_pair_counts && !span_pair_counts;
    if (pairs_agree) begin
      voted_guard = pair_mode_guard;
    end else if (share_backed || pairs_absent || !ctrl_second_span
                 || (best_ratio_q < SHARP_LEVEL)) begin
      voted_guard = share_guard_q;
    end else if (span_pair_counts) begin
      voted_guard = pair_span_guard;
    end else begin
      voted_guard = pair_mode_guard;
    end
    if (!ctrl_guard_auto) voted_guard = ctrl_guard;
    voted_close = ctrl_guard_auto && !pairs_agree
        && (share_close_q || (!share_backed && !pairs_absent));
    decided_pass = guard_pass_q[voted_guard];
  end

  // Threshold level of each guard. An echo inside the guard pulls the matched peak down towards
  // half, but the sum twice as long holds all the correlated energy of the prefix, so twice its
  // peak is the full correlation. The level is the larger of the two, GI 1/4 has the matched peak
  // alone. It is registered ahead of the choice, which is too long a path to be followed by a
  // 17-bit compare. The ratios are final from the first decide clock on.
  always_comb begin
    longer_pass = '0;
    for (int index = 0; index < GUARD_SUMS; index++) begin
      matched_pass[index] = peak_ratio[index] >= RATIO_W'(ctrl_threshold);
    end
    for (int index = 0; index < GUARD_SUMS - 1; index++) begin
      longer_pass[index] = {peak_ratio[index+1], 1'b0} >= (RATIO_W + 1)'(ctrl_threshold);
    end
  end

  // Spread test of the short guards. With every path inside a guard of length Lg, the sums of
  // 2 Lg and 4 Lg hold the same correlated energy, so the longer peak is about half the other.
  // Under a strong echo near a longer guard's length the crossings pair at a shorter guard's
  // spacing, and the two peaks then stay within 11/16 of each other. Such a pair is refused.
  always_comb begin
    for (int index = 0; index < SHORT_GUARDS; index++) begin
      spread_scaled[index] = (RATIO_W + 4)'(peak_ratio[index+1]) * (RATIO_W + 4)'(SPREAD_SHARE);
      spread_wide[index]   = share_scaled[index+2] >= spread_scaled[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_pass_q  <= '0;
      spread_wide_q <= '0;
    end else if (ctrl_decide) begin
      guard_pass_q  <= matched_pass | longer_pass;
      spread_wide_q <= spread_wide;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_ratio_q      <= '0;
      share_guard_q     <= GUARD_1_32;
      share_close_q     <= 1'b0;
      guard_decided     <= GUARD_1_32;
      guard_pass        <= 1'b0;
      guard_close       <= 1'b0;
      guard_pairs_agree <= 1'b0;
    end else if (ctrl_decide) begin
      best_ratio_q      <= best_ratio;
      share_guard_q     <= decided_guard;
      share_close_q     <= decided_close;
      guard_decided     <= voted_guard;
      guard_pass        <= decided_pass;
      guard_close       <= voted_close;
      guard_pairs_agree <= pairs_agree && ctrl_guard_auto;
    end
  end

endmodule
