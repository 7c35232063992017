[tasks]
prove
entry
bmc
branches

[options]
timeout 600
prove: mode prove
entry: mode prove
bmc: mode bmc
branches: mode prove
bmc: depth 44

[engines]
prove: abc pdr
entry: abc pdr
bmc: abc bmc3
branches: abc pdr

[script]
~branches: read_slang msh_pkg.sv msh_power_pkg.sv msh_power_keeper.sv msh_power_branches.sv msh_power_ctrl.sv msh_power_ctrl_formal.sv --top msh_power_ctrl_formal
branches: read_slang -D MSH_ANTENNAS=2 msh_pkg.sv msh_power_pkg.sv msh_power_keeper.sv msh_power_branches.sv msh_power_ctrl.sv msh_power_ctrl_formal.sv --top msh_power_ctrl_formal
prep -top msh_power_ctrl_formal
async2sync
prove: chformal -remove c:a_entry_bound
branches: chformal -remove c:a_entry_bound
entry: chformal -remove t:$assert c:a_entry_bound %d

[files]
../../../rtl/common/msh_pkg.sv
../../../rtl/power_ctrl/msh_power_pkg.sv
../../../rtl/power_ctrl/msh_power_keeper.sv
../../../rtl/power_ctrl/msh_power_branches.sv
../../../rtl/power_ctrl/msh_power_ctrl.sv
msh_power_ctrl_formal.sv
