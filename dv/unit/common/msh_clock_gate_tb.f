-f rtl/common/msh_common.f
rtl/common/chk/msh_clock_gate_chk.sv
dv/unit/common/msh_clock_gate_tb.sv
