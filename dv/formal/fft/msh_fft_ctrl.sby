[tasks]
prove
prove2 prove
bmc

[options]
timeout 600
prove: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
~prove2: read_slang -D MSH_MAX_FFT_LOG2=11 msh_pkg.sv msh_fft_pkg.sv msh_fft_ctrl.sv msh_fft_ctrl_formal.sv --top msh_fft_ctrl_formal
prove2: read_slang -D MSH_MAX_FFT_LOG2=11 -D MSH_ANTENNAS=2 msh_pkg.sv msh_fft_pkg.sv msh_fft_ctrl.sv msh_fft_ctrl_formal.sv --top msh_fft_ctrl_formal
prep -top msh_fft_ctrl_formal
async2sync

[files]
../../../rtl/common/msh_pkg.sv
../../../rtl/fft/msh_fft_pkg.sv
../../../rtl/fft/msh_fft_ctrl.sv
msh_fft_ctrl_formal.sv
