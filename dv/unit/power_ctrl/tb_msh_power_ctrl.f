-f rtl/common/msh_common.f
-f rtl/power_ctrl/msh_power_ctrl.f
-f rtl/power_ctrl/chk/msh_power_ctrl_chk.f
dv/unit/power_ctrl/tb_msh_power_ctrl.sv
