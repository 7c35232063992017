rtl/fft/msh_fft_pkg.sv
rtl/fft/msh_fft_twiddle_rom.sv
rtl/fft/msh_fft_twiddle.sv
rtl/fft/msh_fft_butterfly.sv
rtl/fft/msh_fft_engine.sv
rtl/fft/msh_fft_memory.sv
rtl/fft/msh_fft_ctrl.sv
rtl/fft/msh_fft.sv
