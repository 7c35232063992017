rtl/chan_est/msh_ce_pkg.sv
rtl/chan_est/msh_ce_boost_recip.sv
rtl/chan_est/msh_ce_held_gain.sv
rtl/chan_est/msh_ce_pilot_path.sv
rtl/chan_est/msh_ce_data_delay.sv
rtl/chan_est/msh_ce_phase_meas.sv
rtl/chan_est/msh_ce_wiener_cache.sv
rtl/chan_est/msh_ce_target_turn.sv
rtl/chan_est/msh_ce_freq_interp.sv
rtl/chan_est/msh_chan_est.sv
