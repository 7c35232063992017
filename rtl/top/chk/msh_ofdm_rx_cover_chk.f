rtl/top/chk/msh_ofdm_rx_cover_chk.sv
