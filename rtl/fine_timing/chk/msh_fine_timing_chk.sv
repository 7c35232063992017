// Assertions of the fine timing unit, bound into msh_fine_timing

module msh_fine_timing_chk
  import msh_pkg::*;
  import msh_ft_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input msh_mode_e                 track_all_mode,
    input msh_guard_e                track_all_guard,
    input logic         [MOVE_W-2:0] move_bound,
    input logic                      ft_enable,
    input logic                      track_ft_warm,
    input logic                      fft_ft_ready,
    input logic                      ft_fft_rd,
    input logic                      fft_ft_valid,
    input logic                      ft_fft_done,
    input logic                      win_all_boundary,
    input msh_move_t                 ft_win_move,
    input logic                      ft_win_move_valid,
    input logic                      ft_win_place,
    input msh_place_t                ft_win_place_move,
    input logic                      win_ft_move_ack,
    input logic                      scan_busy,
    input logic                      scan_valid,
    input msh_ft_scan_t              scan_result,
    input logic                      clamp_event,
    input logic                      withdraw_event,
    input logic                      place_in_band,
    input logic                      ce_invalidate,
    input logic                      ft_ce_target_valid
);

  localparam int COUNT_W = FFT_ADDR_W + 1;

  logic [COUNT_W-1:0] reads_q;
  logic [COUNT_W-1:0] reads_expected;
  int                 guard_length;
  int                 lower_bound;
  logic               placed_q;

  always_comb begin
    int unsigned size_log2;
    size_log2 = fft_log2(track_all_mode);
    if (size_log2 > MAX_FFT_LOG2) size_log2 = MAX_FFT_LOG2;
    reads_expected = COUNT_W'(1 << size_log2);
    guard_length = (1 << size_log2) / 32 << int'(track_all_guard);
    lower_bound = (guard_length < int'(move_bound)) ? -guard_length : -int'(move_bound);
  end

  // Reads of the current CIR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (fft_ft_ready && !scan_busy) begin
      reads_q <= '0;
    end else if (ft_fft_rd) begin
      reads_q <= reads_q + 1'b1;
    end
  end

  // Placements taken since the enable rose
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_q <= 1'b0;
    end else if (!ft_enable) begin
      placed_q <= 1'b0;
    end else if (win_ft_move_ack && ft_win_place) begin
      placed_q <= 1'b1;
    end
  end

  // CIR port
  property p_ready_when_idle;
    @(posedge clk) disable iff (!rst_n) fft_ft_ready |-> !scan_busy;
  endproperty
  a_ready_when_idle :
  assert property (p_ready_when_idle)
  else $error("CIR ready while a scan runs");

  property p_read_in_scan;
    @(posedge clk) disable iff (!rst_n) ft_fft_rd |-> scan_busy;
  endproperty
  a_read_in_scan :
  assert property (p_read_in_scan)
  else $error("CIR read outside a scan");

  property p_valid_latency;
    @(posedge clk) disable iff (!rst_n) ft_fft_rd |-> ##FFT_CIR_LATENCY fft_ft_valid;
  endproperty
  a_valid_latency :
  assert property (p_valid_latency)
  else $error("CIR data not returned at the fixed latency");

  property p_done_after_all_reads;
    @(posedge clk) disable iff (!rst_n) ft_fft_done |-> (reads_q == reads_expected);
  endproperty
  a_done_after_all_reads :
  assert property (p_done_after_all_reads)
  else $error("scan done before two passes of N/2 reads");

  property p_done_pulse;
    @(posedge clk) disable iff (!rst_n) ft_fft_done |=> !ft_fft_done;
  endproperty
  a_done_pulse :
  assert property (p_done_pulse)
  else $error("done longer than one clock");

  property p_reads_bounded;
    @(posedge clk) disable iff (!rst_n) ft_fft_rd |-> (reads_q < reads_expected);
  endproperty
  a_reads_bounded :
  assert property (p_reads_bounded)
  else $error("more than two passes of reads");

  // Scan result
  property p_path_order;
    @(posedge clk) disable iff (!rst_n)
      scan_valid && scan_result.found |->
        (scan_result.first_bin <= scan_result.peak_bin) &&
        (scan_result.peak_bin <= scan_result.last_bin);
  endproperty
  a_path_order :
  assert property (p_path_order)
  else $error("first, strongest and last path out of order");

  // Move request
  property p_request_held;
    @(posedge clk) disable iff (!rst_n)
      ft_win_move_valid && !win_ft_move_ack && !(win_all_boundary && !ft_enable) |=>
        ft_win_move_valid && $stable(
        ft_win_move
    ) && $stable(
        ft_win_place
    ) && $stable(
        ft_win_place_move
    );
  endproperty
  a_request_held :
  assert property (p_request_held)
  else $error("move request dropped or changed before its acknowledge");

  property p_withdraw_at_boundary;
    @(posedge clk) disable iff (!rst_n) $fell(
        ft_win_move_valid
    ) |-> $past(
        win_ft_move_ack
    ) || $past(
        win_all_boundary && !ft_enable
    );
  endproperty
  a_withdraw_at_boundary :
  assert property (p_withdraw_at_boundary)
  else $error("move request withdrawn away from a boundary");

  property p_request_enabled;
    @(posedge clk) disable iff (!rst_n) $rose(
        ft_win_move_valid
    ) |-> $past(
        ft_enable
    );
  endproperty
  a_request_enabled :
  assert property (p_request_enabled)
  else $error("move requested while tracking is not locked");

  property p_request_bounded;
    @(posedge clk) disable iff (!rst_n)
      ft_win_move_valid && !ft_win_place |->
        (int'(ft_win_move) <= int'(move_bound)) && (int'(ft_win_move) >= lower_bound) &&
        (ft_win_move != '0);
  endproperty
  a_request_bounded :
  assert property (p_request_bounded)
  else $error("move request outside the bound");

  // Placement: once per rise of the enable, never in a warm wake, within a guard length
  property p_place_bounded;
    @(posedge clk) disable iff (!rst_n)
      ft_win_move_valid && ft_win_place |->
        (int'(ft_win_place_move) <= guard_length) && (int'(ft_win_place_move) >= -guard_length) &&
        (ft_win_place_move != '0);
  endproperty
  a_place_bounded :
  assert property (p_place_bounded)
  else $error("placement beyond a guard length");

  property p_place_once;
    @(posedge clk) disable iff (!rst_n) $rose(
        ft_win_move_valid
    ) && ft_win_place |-> !placed_q && !track_ft_warm;
  endproperty
  a_place_once :
  assert property (p_place_once)
  else $error("second placement, or a placement in a warm wake");

  property p_ack_with_request;
    @(posedge clk) disable iff (!rst_n) win_ft_move_ack |-> ft_win_move_valid;
  endproperty
  a_ack_with_request :
  assert property (p_ack_with_request)
  else $error("move acknowledged without a request");

  // A delay centre from before an estimator drop is never offered after it
  property p_centre_dropped;
    @(posedge clk) disable iff (!rst_n) ce_invalidate |=> !ft_ce_target_valid;
  endproperty
  a_centre_dropped :
  assert property (p_centre_dropped)
  else $error("delay centre still valid after an estimator drop");

  // Cover points: decided moves of both signs, clamped to the bound, withdrawn, and a placement
  // that finds the window already in its band
  c_request_later :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(ft_win_move_valid) && ft_win_move > 0);
  c_request_earlier :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(ft_win_move_valid) && ft_win_move < 0);
  c_clamp_later :
  cover property (@(posedge clk) disable iff (!rst_n) clamp_event && ft_win_move > 0);
  c_clamp_earlier :
  cover property (@(posedge clk) disable iff (!rst_n) clamp_event && ft_win_move < 0);
  c_withdraw :
  cover property (@(posedge clk) disable iff (!rst_n) withdraw_event);
  c_place_in_band :
  cover property (@(posedge clk) disable iff (!rst_n) place_in_band);

endmodule

bind msh_fine_timing msh_fine_timing_chk u_msh_fine_timing_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .track_all_mode    (track_all_mode),
    .track_all_guard   (track_all_guard),
    .move_bound        (cfg.move_bound),
    .ft_enable         (ft_enable),
    .track_ft_warm     (track_ft_warm),
    .fft_ft_ready      (fft_ft_ready),
    .ft_fft_rd         (ft_fft_rd),
    .fft_ft_valid      (fft_ft_valid),
    .ft_fft_done       (ft_fft_done),
    .win_all_boundary  (win_all_boundary),
    .ft_win_move       (ft_win_move),
    .ft_win_move_valid (ft_win_move_valid),
    .ft_win_place      (ft_win_place),
    .ft_win_place_move (ft_win_place_move),
    .win_ft_move_ack   (win_ft_move_ack),
    .scan_busy         (scan_busy),
    .scan_valid        (scan_valid),
    .scan_result       (scan_result),
    .clamp_event       (clamp_event),
    .withdraw_event    (withdraw_event),
    .place_in_band     (u_decide.place_done),
    .ce_invalidate     (ce_invalidate),
    .ft_ce_target_valid(ft_ce_target_valid)
);
