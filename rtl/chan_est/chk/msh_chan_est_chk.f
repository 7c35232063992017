rtl/chan_est/chk/msh_chan_est_chk.sv
