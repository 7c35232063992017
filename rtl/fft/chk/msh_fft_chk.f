rtl/fft/chk/msh_fft_chk.sv
rtl/fft/chk/msh_fft_memory_chk.sv
rtl/fft/chk/msh_fft_engine_chk.sv
rtl/fft/chk/msh_fft_bind.sv
