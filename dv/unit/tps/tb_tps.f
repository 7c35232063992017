-f rtl/common/msh_common.f
-f rtl/common/chk/msh_common_chk.f
-f dv/models/msh_sram_models.f
-f rtl/tps/msh_tps.f
-f rtl/tps/chk/msh_tps_chk.f
dv/unit/tps/tb_tps.sv
