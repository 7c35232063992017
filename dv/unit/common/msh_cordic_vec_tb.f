-f rtl/common/msh_common.f
rtl/common/chk/msh_cordic_vec_chk.sv
dv/unit/common/msh_cordic_vec_tb_unit.sv
dv/unit/common/msh_cordic_vec_tb.sv
