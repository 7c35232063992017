// Sampling loop pull-in. The first corrections after an acquisition from scratch end a drift that
// the channel estimator's stored pilots still carry. When one of the first four rate loads in
// tracking moves the correction by 2^26 / N or more, we invalidate the estimator two clocks after
// the load and again at the end of the next tracked drain, the last symbol sampled at the old rate.

module msh_sync_track_pull_in
  import msh_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     pull_in_start,
    input  logic                     pull_in_enable,
    input  msh_mode_e                pull_in_mode,
    input  logic signed [RATE_W-1:0] track_rsmp_rate_corr,
    input  logic                     track_rsmp_rate_load,
    input  logic                     seq_all_search,
    input  logic                     seq_all_sym_start,
    input  logic                     seq_all_sym_end,
    output logic                     track_ce_invalidate
);

  localparam int PULL_IN_LOADS = 4;
  localparam int LOADS_W = $clog2(PULL_IN_LOADS + 1);
  localparam int STEP_W = RATE_W + 1;
  localparam int STEP_LIMIT_LOG2 = 26;

  logic signed [ RATE_W-1:0] loaded_q;
  logic signed [ STEP_W-1:0] step;
  logic        [ STEP_W-1:0] step_abs_s1_q;
  logic        [ STEP_W-1:0] step_limit;
  logic        [LOADS_W-1:0] loads_left_q;
  logic                      pull_in_load;
  logic                      check_s1_q;
  logic                      drop;
  logic                      drain_start;
  logic                      drain_end;
  logic                      drain_pending_q;
  logic                      drain_started_q;

  // Step of each load against the last one
  assign step = STEP_W'(track_rsmp_rate_corr) - STEP_W'(loaded_q);
  assign step_limit = STEP_W'(1) << (STEP_LIMIT_LOG2 - fft_log2(pull_in_mode));
  assign pull_in_load = track_rsmp_rate_load && pull_in_enable && (loads_left_q != '0);
  assign drop = check_s1_q && (step_abs_s1_q >= step_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q      <= '0;
      step_abs_s1_q <= '0;
    end else if (track_rsmp_rate_load) begin
      loaded_q      <= track_rsmp_rate_corr;
      step_abs_s1_q <= step[STEP_W-1] ? STEP_W'(-step) : step;
    end
  end

  // First four loads after an acquisition
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loads_left_q <= '0;
      check_s1_q   <= 1'b0;
    end else begin
      check_s1_q <= pull_in_load;
      if (pull_in_start) begin
        loads_left_q <= LOADS_W'(PULL_IN_LOADS);
      end else if (pull_in_load) begin
        loads_left_q <= loads_left_q - 1'b1;
      end
    end
  end

  // Drain after the load
  assign drain_start = drain_pending_q && seq_all_sym_start && !seq_all_search;
  assign drain_end   = drain_started_q && seq_all_sym_end && !seq_all_search;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_pending_q <= 1'b0;
      drain_started_q <= 1'b0;
    end else if (!pull_in_enable) begin
      drain_pending_q <= 1'b0;
      drain_started_q <= 1'b0;
    end else if (drop) begin
      drain_pending_q <= 1'b1;
      drain_started_q <= 1'b0;
    end else if (drain_end) begin
      drain_pending_q <= 1'b0;
      drain_started_q <= 1'b0;
    end else if (drain_start) begin
      drain_started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_ce_invalidate <= 1'b0;
    end else begin
      track_ce_invalidate <= drop || drain_end;
    end
  end

endmodule
