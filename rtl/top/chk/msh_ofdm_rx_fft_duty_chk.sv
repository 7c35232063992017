// FFT duty over tracking, bound into msh_ofdm_rx.
// We count the clocks in which the tracking unit reports RX_TRACK and, of those, the clocks with
// the FFT and window group's clock gate enabled and the clocks with the engine's own clock enabled
// (forward transforms and fine timing's inverse transforms both run on it). The closing line is
// read by the top-level runner, which holds the engine figure to the specification's limit in 8K
// at GI 1/32.

module msh_ofdm_rx_fft_duty_chk
  import msh_pkg::*;
(
    input logic          clk,
    input logic          sys_rst_n,
    input logic          fft_group_enable,
    input logic          fft_engine_active,
    input msh_rx_state_e track_all_state,
    input msh_mode_e     track_win_mode,
    input msh_guard_e    track_win_guard
);

  logic   tracking;

  // Counting starts with the first system reset, so random start values before it count nothing
  bit     armed = 1'b0;
  longint track_clocks = 0;
  longint enabled_clocks = 0;
  longint engine_clocks = 0;

  assign tracking = (track_all_state == RX_TRACK);

  // Tracking and enabled clocks
  always @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      armed <= 1'b1;
    end else if (armed && tracking) begin
      track_clocks <= track_clocks + 1;
      if (fft_group_enable) enabled_clocks <= enabled_clocks + 1;
      if (fft_engine_active) engine_clocks <= engine_clocks + 1;
    end
  end

  final begin
    $display("fft duty: mode %0d guard %0d, tracking clocks %0d, ", track_win_mode,
             track_win_guard, track_clocks, "group enabled clocks %0d, engine enabled clocks %0d",
             enabled_clocks, engine_clocks);
  end

endmodule

bind msh_ofdm_rx msh_ofdm_rx_fft_duty_chk u_msh_ofdm_rx_fft_duty_chk (
    .clk              (clk),
    .sys_rst_n        (sys_rst_n),
    .fft_group_enable (fft_group_enable),
    .fft_engine_active(fft_engine_active),
    .track_all_state  (track_all_state),
    .track_win_mode   (track_win_mode),
    .track_win_guard  (track_win_guard)
);
