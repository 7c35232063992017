rtl/power_ctrl/chk/msh_power_ctrl_chk.sv
