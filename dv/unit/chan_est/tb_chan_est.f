-f rtl/common/msh_common.f
-f rtl/common/chk/msh_common_chk.f
-f dv/models/msh_sram_models.f
-f rtl/chan_est/msh_chan_est.f
-f rtl/chan_est/chk/msh_chan_est_chk.f
dv/unit/chan_est/tb_chan_est.sv
