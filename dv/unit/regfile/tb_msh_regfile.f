-f rtl/common/msh_common.f
-f rtl/regfile/msh_regfile.f
-f dv/models/msh_sram_models.f
-f rtl/common/chk/msh_common_chk.f
-f rtl/regfile/chk/msh_regfile_chk.f
dv/unit/regfile/tb_msh_regfile.sv
