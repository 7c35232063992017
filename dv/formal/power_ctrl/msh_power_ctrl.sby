[tasks]
prove
bmc

[options]
timeout 600
prove: mode prove
bmc: mode bmc
bmc: depth 44

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang msh_pkg.sv msh_power_pkg.sv msh_power_keeper.sv msh_power_ctrl.sv msh_power_ctrl_formal.sv --top msh_power_ctrl_formal
prep -top msh_power_ctrl_formal
async2sync

[files]
../../../rtl/common/msh_pkg.sv
../../../rtl/power_ctrl/msh_power_pkg.sv
../../../rtl/power_ctrl/msh_power_keeper.sv
../../../rtl/power_ctrl/msh_power_ctrl.sv
msh_power_ctrl_formal.sv
