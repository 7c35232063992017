-f rtl/common/msh_common.f
rtl/common/chk/msh_sincos_chk.sv
dv/unit/common/msh_sincos_tb_unit.sv
dv/unit/common/msh_sincos_tb.sv
