rtl/top/chk/msh_ofdm_rx_power_chk.sv
