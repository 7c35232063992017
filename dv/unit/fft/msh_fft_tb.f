-f rtl/common/msh_common.f
-f rtl/common/chk/msh_common_chk.f
-f dv/models/msh_sram_models.f
-f rtl/fft/msh_fft.f
-f rtl/fft/chk/msh_fft_chk.f
dv/unit/fft/msh_fft_tb.sv
