-f rtl/common/msh_common.f
-f rtl/common/chk/msh_common_chk.f
-f dv/models/msh_sram_models.f
-f rtl/equalizer/msh_equalizer.f
-f rtl/equalizer/chk/msh_equalizer_chk.f
dv/unit/chan_est/tb_equalizer.sv
