rtl/common/chk/msh_ram_sp_chk.sv
rtl/common/chk/msh_clock_gate_chk.sv
rtl/common/chk/msh_reset_sync_chk.sv
rtl/common/chk/msh_cmul_chk.sv
rtl/common/chk/msh_sincos_chk.sv
rtl/common/chk/msh_cordic_vec_chk.sv
rtl/common/chk/msh_rotator_chk.sv
