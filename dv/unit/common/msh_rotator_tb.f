-f rtl/common/msh_common.f
rtl/common/chk/msh_cmul_chk.sv
rtl/common/chk/msh_sincos_chk.sv
rtl/common/chk/msh_rotator_chk.sv
dv/unit/common/msh_rotator_tb_unit.sv
dv/unit/common/msh_rotator_tb.sv
