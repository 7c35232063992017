// Cover points of the whole receiver, bound into msh_ofdm_rx

module msh_ofdm_rx_cover_chk
  import msh_pkg::*;
(
    input logic          clk,
    input logic          sys_rst_n,
    input msh_rx_state_e track_all_state,
    input msh_mode_e     track_all_mode,
    input msh_guard_e    track_all_guard,
    input msh_event_t    reg_events,
    input logic          irq
);

  logic tracking;

  assign tracking = (track_all_state == RX_TRACK);

  // Mode and guard of every tracked signal
  c_track_2k_g1_32 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_2K && track_all_guard == GUARD_1_32);
  c_track_2k_g1_16 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_2K && track_all_guard == GUARD_1_16);
  c_track_2k_g1_8 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_2K && track_all_guard == GUARD_1_8);
  c_track_2k_g1_4 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_2K && track_all_guard == GUARD_1_4);
  c_track_4k_g1_32 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_4K && track_all_guard == GUARD_1_32);
  c_track_4k_g1_16 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_4K && track_all_guard == GUARD_1_16);
  c_track_4k_g1_8 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_4K && track_all_guard == GUARD_1_8);
  c_track_4k_g1_4 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_4K && track_all_guard == GUARD_1_4);
  c_track_8k_g1_32 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_8K && track_all_guard == GUARD_1_32);
  c_track_8k_g1_16 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_8K && track_all_guard == GUARD_1_16);
  c_track_8k_g1_8 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_8K && track_all_guard == GUARD_1_8);
  c_track_8k_g1_4 :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      tracking && track_all_mode == MODE_8K && track_all_guard == GUARD_1_4);

  // Every event, each of them an interrupt source. The FFT overrun has no cover point here,
  // because a legal configuration never overruns. The FFT unit's overrun run counts it.
  a_no_fft_overrun :
  assert property (@(posedge clk) disable iff (!sys_rst_n) !reg_events.fft_overrun)
  else $error("FFT overrun event in a legal configuration");

  c_event_wake :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.wake);
  c_event_drain_timeout :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.drain_timeout);
  c_event_sleep_discard :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.sleep_discard);
  c_event_tps_change :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.tps_change);
  c_event_tps_syndrome :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.tps_syndrome);
  c_event_tps_lock :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.tps_lock);
  c_event_fifo_truncate :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.fifo_truncate);
  c_event_window_move :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.window_move);
  c_event_move_clamp :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.move_clamp);
  c_event_warm_fail :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.warm_fail);
  c_event_lock_loss :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.lock_loss);
  c_event_search_fail :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.search_fail);
  c_event_acq_fail :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.acq_fail);
  c_event_acq_done :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.acq_done);
  c_event_adc_drop :
  cover property (@(posedge clk) disable iff (!sys_rst_n) reg_events.adc_drop);
  c_irq :
  cover property (@(posedge clk) disable iff (!sys_rst_n) $rose(irq));

endmodule

bind msh_ofdm_rx msh_ofdm_rx_cover_chk u_msh_ofdm_rx_cover_chk (
    .clk            (clk),
    .sys_rst_n      (sys_rst_n),
    .track_all_state(track_all_state),
    .track_all_mode (track_all_mode),
    .track_all_guard(track_all_guard),
    .reg_events     (reg_events),
    .irq            (irq)
);
