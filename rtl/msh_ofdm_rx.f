// Default build: 8K maximum transform, 12-bit ADC, 12-bit channel estimates
-f rtl/common/msh_common.f
-f rtl/regfile/msh_regfile.f
-f rtl/input_cond/msh_input_cond.f
-f rtl/resampler/msh_resampler.f
-f rtl/acquisition/msh_acquisition.f
-f rtl/window/msh_window.f
-f rtl/fft/msh_fft.f
-f rtl/carrier_seq/msh_carrier_seq.f
-f rtl/sync_track/msh_sync_track.f
-f rtl/chan_est/msh_chan_est.f
-f rtl/equalizer/msh_equalizer.f
-f rtl/tps/msh_tps.f
-f rtl/fine_timing/msh_fine_timing.f
-f rtl/power_ctrl/msh_power_ctrl.f
rtl/top/msh_ofdm_rx.sv
