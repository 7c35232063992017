// Move decision of the fine timing unit. We work in thirds of a sample, where CIR bin b lies at
// 2b, and place the first path T thirds into the window, T being the margin or less when the
// spread of the paths leaves less room in the guard. A window whose first path already sits
// within a band around T, and inside the ISI-free range, is left alone. Otherwise we request the
// move that lands on T, less every move taken since the CIR's reference window. The first CIRs
// after the enable rises come from a pilot grid the channel estimator is still filling, so they
// may only move the window later, onto the margin.

module msh_ft_decide
  import msh_pkg::*;
  import msh_ft_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  msh_mode_e                          mode,
    input  msh_guard_e                         guard,
    input  logic            [      MOVE_W-2:0] move_bound,
    input  logic            [SAMPLE_CNT_W-1:0] margin,
    input  logic                               ft_enable,
    input  logic                               scan_valid,
    // Only the found flag, the first and last bins and the window position are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_ft_scan_t                       scan_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               win_all_boundary,
    input  logic            [   WIN_POS_W-1:0] boundary_win_pos,
    output msh_move_t                          ft_win_move,
    output logic                               ft_win_move_valid,
    input  logic                               win_ft_move_ack,
    output logic                               decide_busy,
    output logic                               in_band,
    output logic                               spread_over_guard,
    output logic                               clamped,
    output logic                               clamp_event,
    output logic                               withdraw_event,
    output msh_ft_profile_t                    ft_pwr_profile
);

  localparam int STAGES = 6;
  localparam int GUARD_W = MAX_FFT_LOG2 - 1;
  // floor(u / 3) as (u * 87382) >> 18 is exact for 0 <= u < 2^16, so the numerator is offset
  localparam int THIRD_OFFSET = 16384;
  localparam int THIRD_SHIFT = 18;
  localparam int THIRD_FACTOR = 87382;
  localparam int QUOTIENT_W = 16;
  localparam int SETTLE_CIRS = 3;
  localparam int SETTLE_W = 3;
  localparam int PROFILE_MAX = (1 << FT_PATH_W) - 1;

  typedef logic signed [THIRD_W-1:0] third_t;

  // Position accounting
  logic        [             WIN_POS_W-1:0] position_q;
  logic                                     position_known_q;
  logic signed [                MOVE_W-1:0] taken_q;

  // Request
  logic                                     request_valid_q;
  msh_move_t                                request_move_q;

  // Decision pipeline
  logic        [                STAGES-1:0] stage_valid_q;
  logic                                     stale_q;
  logic        [               GUARD_W-1:0] guard_length;
  logic signed [             WIN_POS_W-1:0] moved_since;

  logic                                     found_d1_q;
  third_t                                   first_d1_q;
  third_t                                   last_d1_q;
  third_t                                   guard_d1_q;
  third_t                                   margin_d1_q;
  third_t                                   moved_d1_q;

  logic                                     settling_d1_q;
  logic                                     centring_d1_q;
  logic                                     centring_d2_q;
  logic                                     centring_d3_q;
  logic                                     centring_d4_q;
  logic                                     centring_d5_q;
  logic                                     centring_d6_q;
  logic                                     settling_d2_q;
  logic                                     settling_d3_q;
  logic                                     settling_d4_q;
  logic                                     settling_d5_q;
  logic                                     settling_d6_q;
  third_t                                   guard_d2_q;
  third_t                                   guard_d3_q;

  logic                                     found_d2_q;
  third_t                                   first_d2_q;
  third_t                                   room_d2_q;
  third_t                                   margin_d2_q;
  third_t                                   band_d2_q;
  third_t                                   window_first_d2_q;
  third_t                                   moved_d2_q;
  third_t                                   spread_d2_q;

  logic                                     found_d3_q;
  third_t                                   first_d3_q;
  third_t                                   room_d3_q;
  third_t                                   target_d3_q;
  third_t                                   band_d3_q;
  third_t                                   window_first_d3_q;
  third_t                                   moved_d3_q;
  third_t                                   spread_d3_q;

  logic                                     found_d4_q;
  logic                                     spread_d4_q;
  third_t                                   low_d4_q;
  third_t                                   high_d4_q;
  logic        [            QUOTIENT_W-1:0] numerator_d4_q;
  third_t                                   window_first_d4_q;
  third_t                                   moved_d4_q;
  // The low bits of the product are the dropped fraction of the division by three
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [THIRD_SHIFT+QUOTIENT_W-1:0] product_d4;
  logic        [THIRD_SHIFT+QUOTIENT_W-1:0] profile_first_product_d4;
  logic        [THIRD_SHIFT+QUOTIENT_W-1:0] profile_spread_product_d4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [            QUOTIENT_W-1:0] profile_first_d4_q;
  logic        [            QUOTIENT_W-1:0] profile_spread_d4_q;

  logic                                     found_d5_q;
  logic                                     spread_d5_q;
  logic                                     in_band_d5_q;
  logic        [            QUOTIENT_W-1:0] quotient_d5_q;
  third_t                                   moved_d5_q;
  logic        [             FT_PATH_W-1:0] profile_first_d5_q;
  logic        [             FT_PATH_W-1:0] profile_spread_d5_q;
  third_t                                   request_d5;
  third_t                                   upper_d5;
  third_t                                   lower_d5;

  logic                                     found_d6_q;
  logic                                     spread_d6_q;
  logic                                     in_band_d6_q;
  logic                                     clamped_d6_q;
  logic signed [                MOVE_W-1:0] move_d6_q;
  logic                                     issue;
  logic        [              SETTLE_W-1:0] settle_q;

  always_comb begin
    int unsigned size_log2;
    size_log2 = fft_log2(mode);
    if (size_log2 > MAX_FFT_LOG2) size_log2 = MAX_FFT_LOG2;
    guard_length = GUARD_W'(1 << (size_log2 - 5 + int'(guard)));
  end

  // Window position in force for the next move
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q       <= '0;
      position_known_q <= 1'b0;
      taken_q          <= '0;
    end else if (win_all_boundary) begin
      position_q <= boundary_win_pos + WIN_POS_W'(win_ft_move_ack ? request_move_q : taken_q);
      position_known_q <= 1'b1;
      taken_q <= '0;
    end else if (win_ft_move_ack) begin
      position_q <= position_q + WIN_POS_W'(request_move_q);
      taken_q    <= request_move_q;
    end
  end

  // Decision, stage 1: thirds of a sample and the moves since the reference
  assign moved_since = $signed(position_q - scan_result.win_pos);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stale_q       <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], scan_valid};
      if (scan_valid) begin
        stale_q <= request_valid_q || win_ft_move_ack;
      end else if (win_ft_move_ack || win_all_boundary) begin
        stale_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_valid) begin
      found_d1_q <= scan_result.found;
      first_d1_q <= THIRD_W'(scan_result.first_bin) <<< 1;
      last_d1_q <= THIRD_W'(scan_result.last_bin) <<< 1;
      guard_d1_q <= THIRD_W'(guard_length) * 3;
      settling_d1_q <= (settle_q < SETTLE_W'(SETTLE_CIRS));
      centring_d1_q <= (settle_q == SETTLE_W'(SETTLE_CIRS));
      margin_d1_q <= (margin > SAMPLE_CNT_W'((1 << MARGIN_W) - 1)) ?
          THIRD_W'((1 << MARGIN_W) - 1) * 3 : THIRD_W'(margin) * 3;
      moved_d1_q <= THIRD_W'(moved_since);
    end
  end

  // Stage 2: room left in the guard, hysteresis band, first path in the current window
  always_ff @(posedge clk) begin
    if (stage_valid_q[0]) begin
      found_d2_q        <= found_d1_q;
      first_d2_q        <= first_d1_q;
      room_d2_q         <= guard_d1_q - (last_d1_q - first_d1_q);
      guard_d2_q        <= guard_d1_q;
      settling_d2_q     <= settling_d1_q;
      centring_d2_q     <= centring_d1_q;
      margin_d2_q       <= margin_d1_q;
      band_d2_q         <= (margin_d1_q >>> 1) + THIRD_W'(3);
      window_first_d2_q <= first_d1_q - moved_d1_q * 3;
      moved_d2_q        <= moved_d1_q;
      spread_d2_q       <= last_d1_q - first_d1_q;
    end
  end

  // Stage 3: target
  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      found_d3_q        <= found_d2_q;
      first_d3_q        <= first_d2_q;
      room_d3_q         <= room_d2_q;
      band_d3_q         <= band_d2_q;
      window_first_d3_q <= window_first_d2_q;
      moved_d3_q        <= moved_d2_q;
      spread_d3_q       <= spread_d2_q;
      guard_d3_q        <= guard_d2_q;
      settling_d3_q     <= settling_d2_q;
      centring_d3_q     <= centring_d2_q;
      // While the grid fills, the last path may be an alias, so the margin alone sets the target
      if (settling_d2_q) begin
        target_d3_q <= (margin_d2_q < guard_d2_q) ? margin_d2_q : guard_d2_q;
      end else if (room_d2_q < 0) begin
        target_d3_q <= '0;
      end else if (room_d2_q < margin_d2_q) begin
        target_d3_q <= room_d2_q;
      end else begin
        target_d3_q <= margin_d2_q;
      end
    end
  end

  // Stage 4: accepted band and the numerator of the rounded move
  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      found_d4_q        <= found_d3_q;
      spread_d4_q       <= (room_d3_q < 0);
      window_first_d4_q <= window_first_d3_q;
      moved_d4_q        <= moved_d3_q;
      settling_d4_q     <= settling_d3_q;
      centring_d4_q     <= centring_d3_q;
      low_d4_q          <= (target_d3_q > band_d3_q) ? target_d3_q - band_d3_q : '0;
      if (settling_d3_q) begin
        high_d4_q <= (target_d3_q + band_d3_q < guard_d3_q) ? target_d3_q + band_d3_q : guard_d3_q;
      end else if (room_d3_q < 0) begin
        high_d4_q <= band_d3_q;
      end else if (target_d3_q + band_d3_q < room_d3_q) begin
        high_d4_q <= target_d3_q + band_d3_q;
      end else begin
        high_d4_q <= room_d3_q;
      end
      numerator_d4_q <= QUOTIENT_W'(first_d3_q - target_d3_q + THIRD_W'(1) +
                                    THIRD_W'(3 * THIRD_OFFSET));
      // Profile: first path floored, spread rounded up, both clipped to FT_PATH_W bits
      if (window_first_d3_q < 0) begin
        profile_first_d4_q <= '0;
      end else if (window_first_d3_q > THIRD_W'(3 * PROFILE_MAX)) begin
        profile_first_d4_q <= QUOTIENT_W'(3 * PROFILE_MAX);
      end else begin
        profile_first_d4_q <= QUOTIENT_W'(window_first_d3_q);
      end
      if (spread_d3_q > THIRD_W'(3 * PROFILE_MAX)) begin
        profile_spread_d4_q <= QUOTIENT_W'(3 * PROFILE_MAX);
      end else begin
        profile_spread_d4_q <= QUOTIENT_W'(spread_d3_q + THIRD_W'(2));
      end
    end
  end

  // Stage 5: band check and the division by three
  assign product_d4 = numerator_d4_q * (THIRD_SHIFT + QUOTIENT_W)'(THIRD_FACTOR);
  assign profile_first_product_d4 = profile_first_d4_q * (THIRD_SHIFT + QUOTIENT_W)'(THIRD_FACTOR);
  assign profile_spread_product_d4 = profile_spread_d4_q *
      (THIRD_SHIFT + QUOTIENT_W)'(THIRD_FACTOR);

  always_ff @(posedge clk) begin
    if (stage_valid_q[3]) begin
      found_d5_q    <= found_d4_q;
      spread_d5_q   <= spread_d4_q;
      moved_d5_q    <= moved_d4_q;
      settling_d5_q <= settling_d4_q;
      centring_d5_q <= centring_d4_q;
      in_band_d5_q  <= (window_first_d4_q >= low_d4_q) && (window_first_d4_q <= high_d4_q);
      quotient_d5_q <= product_d4[THIRD_SHIFT+QUOTIENT_W-1:THIRD_SHIFT];
      profile_first_d5_q <= profile_first_product_d4[THIRD_SHIFT+FT_PATH_W-1:THIRD_SHIFT];
      profile_spread_d5_q <= profile_spread_product_d4[THIRD_SHIFT+FT_PATH_W-1:THIRD_SHIFT];
    end
  end

  // Stage 6: request against the current window, clamped to the window's own bound
  assign request_d5 = THIRD_W'(quotient_d5_q) - THIRD_W'(THIRD_OFFSET) - moved_d5_q;
  assign upper_d5   = THIRD_W'(move_bound);
  assign lower_d5   = (THIRD_W'(guard_length) < upper_d5) ? -THIRD_W'(guard_length) : -upper_d5;

  always_ff @(posedge clk) begin
    if (stage_valid_q[4]) begin
      found_d6_q    <= found_d5_q;
      spread_d6_q   <= spread_d5_q;
      settling_d6_q <= settling_d5_q;
      centring_d6_q <= centring_d5_q;
      in_band_d6_q <= in_band_d5_q;
      if (request_d5 > upper_d5) begin
        move_d6_q    <= MOVE_W'(upper_d5);
        clamped_d6_q <= 1'b1;
      end else if (request_d5 < lower_d5) begin
        move_d6_q    <= MOVE_W'(lower_d5);
        clamped_d6_q <= 1'b1;
      end else begin
        move_d6_q    <= MOVE_W'(request_d5);
        clamped_d6_q <= 1'b0;
      end
    end
  end

  // The grid gains one pilot class per symbol after tracking starts, and a grid with one to three
  // classes aliases the CIR by N/8 or N/4 bins. An alias before the first path reads as a
  // pre-echo, and one after it as a spread beyond the guard. Decisions are counted from the rise
  // of the enable, and the first SETTLE_CIRS of them may only move the window later, towards the
  // margin, which an alias can never ask for.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!ft_enable) begin
      settle_q <= '0;
    end else if (stage_valid_q[STAGES-1] && settle_q != SETTLE_W'(SETTLE_CIRS + 1)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // Issue, at most one request outstanding. The first decision on a complete grid may still pull
  // the window later onto the target from inside the band, because the settling moves rest on a
  // first path read through the copies.
  assign issue = stage_valid_q[STAGES-1] && found_d6_q &&
      (!in_band_d6_q || (centring_d6_q && move_d6_q > 0)) && (move_d6_q != '0) && ft_enable &&
      position_known_q && !stale_q && !request_valid_q && (!settling_d6_q || move_d6_q > 0);

  // A request still valid at a boundary was not taken, and the window takes the next one only at
  // the end of the next window, so it is withdrawn there when tracking has been dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_move_q  <= '0;
      withdraw_event  <= 1'b0;
      clamp_event     <= 1'b0;
    end else begin
      withdraw_event <= 1'b0;
      clamp_event    <= issue && clamped_d6_q;
      if (win_ft_move_ack) begin
        request_valid_q <= 1'b0;
      end else if (win_all_boundary && request_valid_q && !ft_enable) begin
        request_valid_q <= 1'b0;
        withdraw_event  <= 1'b1;
      end else if (issue) begin
        request_valid_q <= 1'b1;
        request_move_q  <= move_d6_q;
      end
    end
  end

  // Status of the last decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_band           <= 1'b0;
      spread_over_guard <= 1'b0;
      clamped           <= 1'b0;
    end else if (stage_valid_q[STAGES-1]) begin
      in_band           <= found_d6_q && in_band_d6_q;
      spread_over_guard <= found_d6_q && spread_d6_q;
      clamped           <= issue && clamped_d6_q;
    end
  end

  // Channel profile, from decisions on a complete grid only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ft_pwr_profile <= '0;
    end else if (stage_valid_q[STAGES-2] && found_d5_q && !settling_d5_q && position_known_q) begin
      ft_pwr_profile <= '{valid: 1'b1, first: profile_first_d5_q, spread: profile_spread_d5_q};
    end
  end

  assign ft_win_move = request_move_q;
  assign ft_win_move_valid = request_valid_q;
  assign decide_busy = scan_valid || (stage_valid_q != '0);

endmodule
