// Bound checkers of every unit, for the top-level tests
-f rtl/common/chk/msh_common_chk.f
-f rtl/regfile/chk/msh_regfile_chk.f
-f rtl/input_cond/chk/msh_input_cond_chk.f
-f rtl/resampler/chk/msh_resampler_chk.f
-f rtl/acquisition/chk/msh_acquisition_chk.f
-f rtl/window/chk/msh_window_chk.f
-f rtl/fft/chk/msh_fft_chk.f
-f rtl/carrier_seq/chk/msh_carrier_seq_chk.f
-f rtl/sync_track/chk/msh_sync_track_chk.f
-f rtl/chan_est/chk/msh_chan_est_chk.f
-f rtl/equalizer/chk/msh_equalizer_chk.f
-f rtl/tps/chk/msh_tps_chk.f
-f rtl/fine_timing/chk/msh_fine_timing_chk.f
-f rtl/power_ctrl/chk/msh_power_ctrl_chk.f
-f rtl/top/chk/msh_ofdm_rx_power_chk.f
-f rtl/top/chk/msh_ofdm_rx_fft_duty_chk.f
-f rtl/top/chk/msh_ofdm_rx_cover_chk.f
