// Move decision of the fine timing unit. We work in thirds of a sample, where CIR bin b lies at
// 2b, and place the first path T thirds into the window, T being the margin, kept 2 samples clear
// of both ends of the ISI-free range, or the middle of that range when the spread leaves little
// room. After an acquisition the first decision on a grid of three or four pilot classes is a
// placement, one move of any size up to a guard length, and the symbols captured before it are
// invalidated in the channel estimator when their window was not free of ISI. From then on a
// window whose first path sits in a band around T is left alone, and other windows get one
// bounded move towards T.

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
    input  logic                               track_ft_warm,
    input  logic                               cir_start,
    input  logic            [   WIN_POS_W-1:0] cir_win_pos,
    input  logic            [      FILL_W-1:0] cir_fill,
    output logic                               placing,
    input  logic                               scan_valid,
    // Only the found flag, the first and last bins and the window position are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_ft_scan_t                       scan_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               win_all_boundary,
    input  logic            [   WIN_POS_W-1:0] boundary_win_pos,
    output msh_move_t                          ft_win_move,
    output logic                               ft_win_move_valid,
    output logic                               ft_win_place,
    output msh_place_t                         ft_win_place_move,
    input  logic                               win_ft_move_ack,
    output logic                               ft_ce_invalidate,
    output logic                               decide_busy,
    output logic                               in_band,
    output logic                               spread_over_guard,
    output logic                               clamped,
    output logic                               clamp_event,
    output logic                               withdraw_event,
    output msh_ft_profile_t                    ft_pwr_profile,
    // window position that would put the first path on the target, from a placement or a
    // complete grid
    output logic                               target_valid,
    output logic            [   WIN_POS_W-1:0] target_pos
);

  localparam int STAGES = 6;
  localparam int GUARD_W = MAX_FFT_LOG2 - 1;
  // floor(u / 3) as (u * 87382) >> 18 is exact for 0 <= u < 2^16, so the numerator is offset
  localparam int THIRD_OFFSET = 16384;
  localparam int THIRD_SHIFT = 18;
  localparam int THIRD_FACTOR = 87382;
  localparam int QUOTIENT_W = 16;
  localparam int PROFILE_MAX = (1 << FT_PATH_W) - 1;
  // Drift room kept at each end of the ISI-free range, and the narrow band of a tight channel
  localparam int DRIFT_THIRDS = 3 * DRIFT_SAMPLES;
  localparam int TIGHT_BAND = 4;
  localparam int ROOMY = 2 * DRIFT_THIRDS + 2 * TIGHT_BAND;

  typedef logic signed [THIRD_W-1:0] third_t;

  // Position accounting
  logic        [             WIN_POS_W-1:0] position_q;
  logic                                     position_known_q;
  msh_place_t                               taken_q;
  logic        [             WIN_POS_W-1:0] boundary_position;
  logic                                     position_change;

  // Request and placement
  logic                                     request_valid_q;
  logic                                     request_place_q;
  logic                                     request_drop_q;
  msh_place_t                               request_move_q;
  logic                                     placed_q;
  logic                                     drop_pending_q;

  // Decision pipeline
  logic        [                STAGES-1:0] stage_valid_q;
  logic                                     stale_q;
  logic                                     shifted_q;
  logic        [               GUARD_W-1:0] guard_length;
  logic signed [             WIN_POS_W-1:0] moved_since;

  logic                                     found_d1_q;
  logic                                     complete_d1_q;
  logic                                     place_d1_q;
  third_t                                   first_d1_q;
  third_t                                   last_d1_q;
  third_t                                   guard_d1_q;
  third_t                                   margin_d1_q;
  third_t                                   moved_d1_q;

  logic                                     found_d2_q;
  logic                                     complete_d2_q;
  logic                                     place_d2_q;
  third_t                                   first_d2_q;
  third_t                                   room_d2_q;
  third_t                                   margin_d2_q;
  third_t                                   band_d2_q;
  third_t                                   window_first_d2_q;
  third_t                                   moved_d2_q;
  third_t                                   spread_d2_q;

  logic                                     found_d3_q;
  logic                                     complete_d3_q;
  logic                                     place_d3_q;
  third_t                                   first_d3_q;
  third_t                                   room_d3_q;
  third_t                                   target_d3_q;
  third_t                                   band_d3_q;
  third_t                                   window_first_d3_q;
  third_t                                   moved_d3_q;
  third_t                                   spread_d3_q;

  logic                                     found_d4_q;
  logic                                     complete_d4_q;
  logic                                     place_d4_q;
  logic                                     spread_d4_q;
  logic                                     free_d4_q;
  third_t                                   low_d4_q;
  third_t                                   high_d4_q;
  logic        [            QUOTIENT_W-1:0] numerator_d4_q;
  third_t                                   window_first_d4_q;
  third_t                                   moved_d4_q;
  logic        [            QUOTIENT_W-1:0] profile_first_d4_q;
  logic        [            QUOTIENT_W-1:0] profile_spread_d4_q;
  // The low bits of the products are the dropped fraction of the division by three
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [THIRD_SHIFT+QUOTIENT_W-1:0] product_d4;
  logic        [THIRD_SHIFT+QUOTIENT_W-1:0] profile_first_product_d4;
  logic        [THIRD_SHIFT+QUOTIENT_W-1:0] profile_spread_product_d4;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                     found_d5_q;
  logic                                     complete_d5_q;
  logic                                     place_d5_q;
  logic                                     spread_d5_q;
  logic                                     free_d5_q;
  logic                                     in_band_d5_q;
  logic        [            QUOTIENT_W-1:0] quotient_d5_q;
  third_t                                   moved_d5_q;
  logic        [             FT_PATH_W-1:0] profile_first_d5_q;
  logic        [             FT_PATH_W-1:0] profile_spread_d5_q;
  third_t                                   request_d5;
  third_t                                   upper_d5;
  third_t                                   lower_d5;

  logic                                     found_d6_q;
  logic        [             WIN_POS_W-1:0] cir_pos_q;
  logic                                     complete_d6_q;
  logic                                     place_d6_q;
  logic                                     spread_d6_q;
  logic                                     free_d6_q;
  logic                                     in_band_d6_q;
  logic                                     clamped_d6_q;
  msh_place_t                               move_d6_q;
  logic                                     allowed;
  logic                                     issue;
  logic                                     place_done;

  always_comb begin
    int unsigned size_log2;
    size_log2 = fft_log2(mode);
    if (size_log2 > MAX_FFT_LOG2) size_log2 = MAX_FFT_LOG2;
    guard_length = GUARD_W'(1 << (size_log2 - 5 + int'(guard)));
  end

  // Window position in force for the next move
  assign boundary_position = boundary_win_pos +
      WIN_POS_W'(win_ft_move_ack ? request_move_q : taken_q);
  assign position_change = win_ft_move_ack ||
      (win_all_boundary && (boundary_position != position_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q       <= '0;
      position_known_q <= 1'b0;
      taken_q          <= '0;
    end else if (win_all_boundary) begin
      position_q       <= boundary_position;
      position_known_q <= 1'b1;
      taken_q          <= '0;
    end else if (win_ft_move_ack) begin
      position_q <= position_q + WIN_POS_W'(request_move_q);
      taken_q    <= request_move_q;
    end
  end

  // Decision, stage 1: thirds of a sample and the moves since the reference. The enable must stay
  // high from the first clock of a request's decision on, because the placement flag is taken
  // there, and the profile is dropped when the position it read changed before it was written.
  assign moved_since = $signed(position_q - scan_result.win_pos);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stale_q       <= 1'b0;
      shifted_q     <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], scan_valid};
      if (scan_valid) begin
        stale_q <= request_valid_q || win_ft_move_ack || win_all_boundary || !ft_enable;
      end else if (win_ft_move_ack || win_all_boundary || !ft_enable) begin
        stale_q <= 1'b1;
      end
      if (scan_valid) begin
        shifted_q <= position_change || !position_known_q;
      end else if (position_change) begin
        shifted_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_valid) begin
      cir_pos_q <= scan_result.win_pos;
      found_d1_q <= scan_result.found;
      complete_d1_q <= (cir_fill == FILL_W'(GRID_CLASSES));
      place_d1_q <= placing && (cir_fill >= FILL_W'(GRID_CLASSES - 1));
      first_d1_q <= THIRD_W'(scan_result.first_bin) <<< 1;
      last_d1_q <= THIRD_W'(scan_result.last_bin) <<< 1;
      guard_d1_q <= THIRD_W'(guard_length) * 3;
      margin_d1_q <= (margin > SAMPLE_CNT_W'((1 << MARGIN_W) - 1)) ?
          THIRD_W'((1 << MARGIN_W) - 1) * 3 : THIRD_W'(margin) * 3;
      moved_d1_q <= THIRD_W'(moved_since);
    end
  end

  // Stage 2: room left in the guard, hysteresis band, first path in the current window
  always_ff @(posedge clk) begin
    if (stage_valid_q[0]) begin
      found_d2_q        <= found_d1_q;
      complete_d2_q     <= complete_d1_q;
      place_d2_q        <= place_d1_q;
      first_d2_q        <= first_d1_q;
      room_d2_q         <= guard_d1_q - (last_d1_q - first_d1_q);
      margin_d2_q       <= margin_d1_q;
      band_d2_q         <= (margin_d1_q >>> 1) + THIRD_W'(3);
      window_first_d2_q <= first_d1_q - moved_d1_q * 3;
      moved_d2_q        <= moved_d1_q;
      spread_d2_q       <= last_d1_q - first_d1_q;
    end
  end

  // Stage 3: target. A roomy channel keeps DRIFT_SAMPLES clear at both ends, a tight one gets
  // the middle of its room, and a spread over the guard puts the first path at the window start.
  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      found_d3_q        <= found_d2_q;
      complete_d3_q     <= complete_d2_q;
      place_d3_q        <= place_d2_q;
      first_d3_q        <= first_d2_q;
      room_d3_q         <= room_d2_q;
      band_d3_q         <= band_d2_q;
      window_first_d3_q <= window_first_d2_q;
      moved_d3_q        <= moved_d2_q;
      spread_d3_q       <= spread_d2_q;
      if (room_d2_q < 0) begin
        target_d3_q <= '0;
      end else if (room_d2_q < THIRD_W'(ROOMY)) begin
        target_d3_q <= room_d2_q >>> 1;
      end else if (margin_d2_q < THIRD_W'(DRIFT_THIRDS)) begin
        target_d3_q <= THIRD_W'(DRIFT_THIRDS);
      end else if (margin_d2_q > room_d2_q - THIRD_W'(DRIFT_THIRDS)) begin
        target_d3_q <= room_d2_q - THIRD_W'(DRIFT_THIRDS);
      end else begin
        target_d3_q <= margin_d2_q;
      end
    end
  end

  // Stage 4: accepted band and the numerator of the rounded move
  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      found_d4_q        <= found_d3_q;
      complete_d4_q     <= complete_d3_q;
      place_d4_q        <= place_d3_q;
      spread_d4_q       <= (room_d3_q < 0);
      free_d4_q         <= (window_first_d3_q >= 0) && (window_first_d3_q <= room_d3_q);
      window_first_d4_q <= window_first_d3_q;
      moved_d4_q        <= moved_d3_q;
      if (room_d3_q < 0) begin
        low_d4_q  <= '0;
        high_d4_q <= band_d3_q;
      end else if (room_d3_q < THIRD_W'(ROOMY)) begin
        low_d4_q  <= target_d3_q - THIRD_W'(TIGHT_BAND);
        high_d4_q <= target_d3_q + THIRD_W'(TIGHT_BAND);
      end else begin
        low_d4_q <= (target_d3_q - band_d3_q > THIRD_W'(DRIFT_THIRDS)) ?
            target_d3_q - band_d3_q : THIRD_W'(DRIFT_THIRDS);
        high_d4_q <= (target_d3_q + band_d3_q < room_d3_q - THIRD_W'(DRIFT_THIRDS)) ?
            target_d3_q + band_d3_q : room_d3_q - THIRD_W'(DRIFT_THIRDS);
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

  // Stage 5: band check and the divisions by three
  assign product_d4 = numerator_d4_q * (THIRD_SHIFT + QUOTIENT_W)'(THIRD_FACTOR);
  assign profile_first_product_d4 = profile_first_d4_q * (THIRD_SHIFT + QUOTIENT_W)'(THIRD_FACTOR);
  assign profile_spread_product_d4 = profile_spread_d4_q *
      (THIRD_SHIFT + QUOTIENT_W)'(THIRD_FACTOR);

  always_ff @(posedge clk) begin
    if (stage_valid_q[3]) begin
      found_d5_q          <= found_d4_q;
      complete_d5_q       <= complete_d4_q;
      place_d5_q          <= place_d4_q;
      spread_d5_q         <= spread_d4_q;
      free_d5_q           <= free_d4_q;
      moved_d5_q          <= moved_d4_q;
      in_band_d5_q        <= (window_first_d4_q >= low_d4_q) && (window_first_d4_q <= high_d4_q);
      quotient_d5_q       <= product_d4[THIRD_SHIFT+QUOTIENT_W-1:THIRD_SHIFT];
      profile_first_d5_q  <= profile_first_product_d4[THIRD_SHIFT+FT_PATH_W-1:THIRD_SHIFT];
      profile_spread_d5_q <= profile_spread_product_d4[THIRD_SHIFT+FT_PATH_W-1:THIRD_SHIFT];
    end
  end

  // Stage 6: request against the current window, clamped to the window's own bound, or for a
  // placement to one guard length either way
  assign request_d5 = THIRD_W'(quotient_d5_q) - THIRD_W'(THIRD_OFFSET) - moved_d5_q;
  assign upper_d5 = place_d5_q ? THIRD_W'(guard_length) : THIRD_W'(move_bound);
  assign lower_d5 = (place_d5_q || THIRD_W'(guard_length) < THIRD_W'(move_bound)) ?
      -THIRD_W'(guard_length) : -THIRD_W'(move_bound);

  always_ff @(posedge clk) begin
    if (stage_valid_q[4]) begin
      found_d6_q    <= found_d5_q;
      complete_d6_q <= complete_d5_q;
      place_d6_q    <= place_d5_q;
      spread_d6_q   <= spread_d5_q;
      free_d6_q     <= free_d5_q;
      in_band_d6_q  <= in_band_d5_q;
      target_pos    <= cir_pos_q + WIN_POS_W'(THIRD_W'(quotient_d5_q) - THIRD_W'(THIRD_OFFSET));
      if (request_d5 > upper_d5) begin
        move_d6_q    <= PLACE_W'(upper_d5);
        clamped_d6_q <= 1'b1;
      end else if (request_d5 < lower_d5) begin
        move_d6_q    <= PLACE_W'(lower_d5);
        clamped_d6_q <= 1'b1;
      end else begin
        move_d6_q    <= PLACE_W'(request_d5);
        clamped_d6_q <= 1'b0;
      end
    end
  end

  // Issue, at most one request outstanding, from outside the band only. A placement may move
  // by up to a guard length, later decisions by the bound and on a complete grid only, because a
  // partial grid aliases the CIR by N/8 or N/4 bins. A placement inside the band moves nothing.
  assign target_valid = stage_valid_q[STAGES-1] && found_d6_q && (place_d6_q || complete_d6_q);

  assign allowed = stage_valid_q[STAGES-1] && found_d6_q && ft_enable && position_known_q &&
      !stale_q && !request_valid_q;
  assign issue = allowed && (move_d6_q != '0) && !in_band_d6_q && (place_d6_q || complete_d6_q);
  assign place_done = allowed && place_d6_q && ((move_d6_q == '0) || in_band_d6_q);

  // A request still valid at a boundary was not taken, and the window takes the next one only at
  // the end of the next window, so it is withdrawn there when tracking has been dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_place_q <= 1'b0;
      request_drop_q  <= 1'b0;
      request_move_q  <= '0;
      withdraw_event  <= 1'b0;
      clamp_event     <= 1'b0;
    end else begin
      withdraw_event <= 1'b0;
      clamp_event    <= issue && clamped_d6_q && !place_d6_q;
      if (win_ft_move_ack) begin
        request_valid_q <= 1'b0;
      end else if (win_all_boundary && request_valid_q && !ft_enable) begin
        request_valid_q <= 1'b0;
        withdraw_event  <= 1'b1;
      end else if (issue) begin
        request_valid_q <= 1'b1;
        request_place_q <= place_d6_q;
        request_drop_q  <= place_d6_q && !free_d6_q;
        request_move_q  <= move_d6_q;
      end
    end
  end

  // Placement: needed after every rise of the enable except in a warm wake. When the window it
  // moves was not free of ISI, the channel estimator drops its ring and pilot store once the move
  // is taken, and again whenever the CIR of a symbol sampled before the move arrives, because
  // that symbol has entered the ring by then. A move from an ISI-free window is rotated out by
  // the estimator like any other.
  assign placing = ft_enable && !placed_q && !track_ft_warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_q         <= 1'b0;
      drop_pending_q   <= 1'b0;
      ft_ce_invalidate <= 1'b0;
    end else begin
      ft_ce_invalidate <= (win_ft_move_ack && request_drop_q) ||
          (drop_pending_q && cir_start && (cir_win_pos != position_q));
      if (!ft_enable) begin
        placed_q <= 1'b0;
      end else if ((win_ft_move_ack && request_place_q) || place_done) begin
        placed_q <= 1'b1;
      end
      if (win_ft_move_ack && request_drop_q) begin
        drop_pending_q <= 1'b1;
      end else if ((cir_start && (cir_win_pos == position_q)) || !ft_enable) begin
        drop_pending_q <= 1'b0;
      end
    end
  end

  // Status of the last decision, and of the last request for the clamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_band           <= 1'b0;
      spread_over_guard <= 1'b0;
      clamped           <= 1'b0;
    end else if (stage_valid_q[STAGES-1]) begin
      in_band           <= found_d6_q && in_band_d6_q;
      spread_over_guard <= found_d6_q && spread_d6_q;
      if (issue) clamped <= clamped_d6_q && !place_d6_q;
    end
  end

  // Channel profile, from decisions on a complete grid whose position held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ft_pwr_profile <= '0;
    end else if (stage_valid_q[STAGES-2] && found_d5_q && complete_d5_q && !shifted_q
                 && !position_change) begin
      ft_pwr_profile <= '{valid: 1'b1, first: profile_first_d5_q, spread: profile_spread_d5_q};
    end
  end

  // A bounded request always fits the move port
  assign ft_win_move = MOVE_W'(request_move_q);
  assign ft_win_move_valid = request_valid_q;
  assign ft_win_place = request_place_q;
  assign ft_win_place_move = request_move_q;
  assign decide_busy = scan_valid || (stage_valid_q != '0);

endmodule
