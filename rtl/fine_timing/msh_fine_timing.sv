// Fine timing: scans each channel impulse response from the FFT's inverse transform for the first,
// strongest and last paths, places the FFT window once after an acquisition and then keeps it in
// the ISI-free region with bounded moves that the symbol window takes at a symbol boundary. We
// count the pilot classes of the channel estimator's grid behind every CIR, because a partial grid
// aliases the CIR. Every CIR is scanned, while requests are made only with ft_enable high.

module msh_fine_timing
  import msh_pkg::*;
  import msh_ft_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Only the fine timing fields of the shared configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                                         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  msh_mode_e                                        track_all_mode,
    input  msh_guard_e                                       track_all_guard,
    input  logic                                             ft_enable,
    input  logic                                             track_ft_warm,
    input  logic                                             ce_fft_done,
    input  logic                                             ce_invalidate,
    input  logic                                             fft_ft_ready,
    input  logic             [ WIN_POS_W-1:0]                fft_ft_win_pos,
    input  logic             [  ANTENNAS-1:0][BFP_EXP_W-1:0] fft_ft_exponent,
    input  msh_branch_mask_t                                 fft_ft_branches,
    output logic                                             ft_fft_rd,
    output logic             [FFT_ADDR_W-2:0]                ft_fft_addr,
    input  msh_fft_word_t    [  ANTENNAS-1:0]                fft_ft_data,
    input  logic                                             fft_ft_valid,
    output logic                                             ft_fft_done,
    input  logic                                             win_all_boundary,
    // Only the window position of the tag is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_sym_tag_t                                     win_all_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output msh_move_t                                        ft_win_move,
    output logic                                             ft_win_move_valid,
    output logic                                             ft_win_place,
    output msh_place_t                                       ft_win_place_move,
    input  logic                                             win_ft_move_ack,
    output logic                                             ft_ce_invalidate,
    output logic                                             ft_ce_target_valid,
    output logic             [ WIN_POS_W-1:0]                ft_ce_target_pos,
    output logic signed      [ WIN_POS_W-1:0]                ft_reg_first_path,
    output msh_ft_status_t                                   ft_reg_status,
    output msh_ft_profile_t                                  ft_pwr_profile,
    output logic                                             ft_pwr_busy
);

  logic                         scan_valid;
  msh_ft_scan_t                 scan_result;
  logic                         scan_busy;
  logic                         decide_busy;
  logic                         scanned_q;
  logic                         in_band;
  logic                         spread_over_guard;
  logic                         clamped;
  logic                         clamp_event;
  logic                         withdraw_event;
  logic         [   FILL_W-1:0] fill_q;
  logic         [   FILL_W-1:0] loaded_fill_q;
  logic         [   FILL_W-1:0] cir_fill_q;
  logic                         placing;
  logic         [         15:0] scan_threshold;

  // Target window for the channel estimator
  logic                         loaded_fresh_q;
  logic                         cir_fresh_q;
  logic                         target_take_q;
  logic                         target_valid;
  logic         [WIN_POS_W-1:0] target_pos;

  // Grid fill: pilot classes behind each CIR, one per load since the estimator last dropped its
  // store. The count of a load travels with its CIR, so a drop during the inverse transform does
  // not change it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q        <= '0;
      loaded_fill_q <= '0;
      cir_fill_q    <= '0;
    end else begin
      if (ce_invalidate) begin
        fill_q <= '0;
      end else if (ce_fft_done && fill_q != FILL_W'(GRID_CLASSES)) begin
        fill_q <= fill_q + 1'b1;
      end
      if (ce_fft_done) begin
        loaded_fill_q <= (fill_q == FILL_W'(GRID_CLASSES)) ? fill_q : fill_q + 1'b1;
      end
      if (fft_ft_ready && !scan_busy) begin
        cir_fill_q <= loaded_fill_q;
      end
    end
  end

  // Target window for the channel estimator, the window position that puts the first path on
  // fine timing's target. It comes from a placement or a complete grid, as a move would, and only
  // from a CIR loaded after the estimator's last drop, because every window reload (after a lock
  // loss or a wake) comes after a drop and may start a new position scale.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_fresh_q     <= 1'b0;
      cir_fresh_q        <= 1'b0;
      target_take_q      <= 1'b0;
      ft_ce_target_valid <= 1'b0;
      ft_ce_target_pos   <= '0;
    end else begin
      if (ce_invalidate) begin
        loaded_fresh_q <= 1'b0;
      end else if (ce_fft_done) begin
        loaded_fresh_q <= 1'b1;
      end
      if (ce_invalidate) begin
        cir_fresh_q <= 1'b0;
      end else if (fft_ft_ready && !scan_busy) begin
        cir_fresh_q <= loaded_fresh_q;
      end
      if (ce_invalidate) begin
        target_take_q <= 1'b0;
      end else if (scan_valid) begin
        target_take_q <= cir_fresh_q;
      end
      if (ce_invalidate) begin
        ft_ce_target_valid <= 1'b0;
      end else if (target_valid && target_take_q) begin
        ft_ce_target_valid <= 1'b1;
        ft_ce_target_pos   <= target_pos;
      end
    end
  end

  // Placement threshold
  assign scan_threshold = (placing && loaded_fill_q == FILL_W'(GRID_CLASSES - 1) &&
                           cfg.ft_threshold < PLACE_THRESHOLD) ? PLACE_THRESHOLD : cfg.ft_threshold;

  msh_ft_scan u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .mode           (track_all_mode),
      .guard          (track_all_guard),
      .threshold      (scan_threshold),
      .fft_ft_ready   (fft_ft_ready),
      .fft_ft_win_pos (fft_ft_win_pos),
      .fft_ft_exponent(fft_ft_exponent),
      .fft_ft_branches(fft_ft_branches),
      .ft_fft_rd      (ft_fft_rd),
      .ft_fft_addr    (ft_fft_addr),
      .fft_ft_data    (fft_ft_data),
      .fft_ft_valid   (fft_ft_valid),
      .ft_fft_done    (ft_fft_done),
      .scan_valid     (scan_valid),
      .scan_result    (scan_result),
      .scan_busy      (scan_busy)
  );

  msh_ft_decide u_decide (
      .clk              (clk),
      .rst_n            (rst_n),
      .mode             (track_all_mode),
      .guard            (track_all_guard),
      .move_bound       (cfg.move_bound),
      .margin           (cfg.ft_margin),
      .ft_enable        (ft_enable),
      .track_ft_warm    (track_ft_warm),
      .cir_start        (fft_ft_ready && !scan_busy),
      .cir_win_pos      (fft_ft_win_pos),
      .cir_fill         (cir_fill_q),
      .placing          (placing),
      .scan_valid       (scan_valid),
      .scan_result      (scan_result),
      .win_all_boundary (win_all_boundary),
      .boundary_win_pos (win_all_tag.win_pos),
      .ft_win_move      (ft_win_move),
      .ft_win_move_valid(ft_win_move_valid),
      .ft_win_place     (ft_win_place),
      .ft_win_place_move(ft_win_place_move),
      .win_ft_move_ack  (win_ft_move_ack),
      .ft_ce_invalidate (ft_ce_invalidate),
      .decide_busy      (decide_busy),
      .in_band          (in_band),
      .spread_over_guard(spread_over_guard),
      .clamped          (clamped),
      .clamp_event      (clamp_event),
      .withdraw_event   (withdraw_event),
      .ft_pwr_profile   (ft_pwr_profile),
      .target_valid     (target_valid),
      .target_pos       (target_pos)
  );

  // Register file view
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scanned_q <= 1'b0;
    end else if (scan_valid) begin
      scanned_q <= 1'b1;
    end
  end

  assign ft_reg_first_path = WIN_POS_W'(scan_result.first_bin);

  always_comb begin
    ft_reg_status = '{
        valid: scanned_q,
        found: scan_result.found,
        spread_over_guard: spread_over_guard,
        in_band: in_band,
        request_pending: ft_win_move_valid,
        clamped: clamped,
        clamp_event: clamp_event,
        withdraw_event: withdraw_event,
        last_move: ft_win_move,
        energy_fraction: scan_result.energy_fraction,
        peak_bin: scan_result.peak_bin,
        last_bin: scan_result.last_bin,
        exponent: scan_result.exponent
    };
  end

  assign ft_pwr_busy = scan_busy || decide_busy;

endmodule
