rtl/power_ctrl/msh_power_pkg.sv
rtl/power_ctrl/msh_power_keeper.sv
rtl/power_ctrl/msh_power_branches.sv
rtl/power_ctrl/msh_power_ctrl.sv
