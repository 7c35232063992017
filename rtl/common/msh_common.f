rtl/common/msh_pkg.sv
rtl/common/msh_common_pkg.sv
rtl/common/msh_trig_table_pkg.sv
rtl/common/msh_ram_macro.sv
rtl/common/msh_ram_sp.sv
rtl/common/msh_clock_gate.sv
rtl/common/msh_reset_sync.sv
rtl/common/msh_cmul.sv
rtl/common/msh_sincos.sv
rtl/common/msh_cordic_vec.sv
rtl/common/msh_rotator.sv
