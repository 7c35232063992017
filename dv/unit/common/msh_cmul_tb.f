-f rtl/common/msh_common.f
rtl/common/chk/msh_cmul_chk.sv
dv/unit/common/msh_cmul_tb_unit.sv
dv/unit/common/msh_cmul_tb.sv
