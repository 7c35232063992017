rtl/top/chk/msh_ofdm_rx_fft_duty_chk.sv
