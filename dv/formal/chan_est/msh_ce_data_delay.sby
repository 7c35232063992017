[tasks]
prove
bmc

[options]
timeout 600
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 36

[engines]
prove: smtbmc yices
bmc: abc bmc3

[script]
read_slang -D MSH_MAX_FFT_LOG2=5 msh_pkg.sv msh_common_pkg.sv msh_trig_table_pkg.sv msh_ram_sp.sv msh_cmul.sv msh_sincos.sv msh_rotator.sv msh_ce_pkg.sv msh_ce_data_delay.sv msh_ce_data_delay_formal.sv --top msh_ce_data_delay_formal
prep -top msh_ce_data_delay_formal
async2sync

[files]
../../../rtl/common/msh_pkg.sv
../../../rtl/common/msh_common_pkg.sv
../../../rtl/common/msh_trig_table_pkg.sv
../../../rtl/common/msh_ram_sp.sv
../../../rtl/common/msh_cmul.sv
../../../rtl/common/msh_sincos.sv
../../../rtl/common/msh_rotator.sv
../../../rtl/chan_est/msh_ce_pkg.sv
../../../rtl/chan_est/msh_ce_data_delay.sv
msh_ce_data_delay_formal.sv
