-f rtl/common/msh_common.f
-f dv/models/msh_sram_models.f
rtl/common/chk/msh_ram_sp_chk.sv
dv/unit/common/msh_ram_sp_tb_unit.sv
dv/unit/common/msh_ram_sp_tb.sv
