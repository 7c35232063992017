[tasks]
prove

[options]
timeout 600
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang msh_pkg.sv msh_common_pkg.sv msh_ram_macro_free.sv msh_ram_sp.sv msh_eq_pkg.sv msh_eq_framer.sv msh_eq_output.sv msh_eq_output_formal.sv --top msh_eq_output_formal
prep -top msh_eq_output_formal
async2sync

[files]
../../../rtl/common/msh_pkg.sv
../../../rtl/common/msh_common_pkg.sv
../common/msh_ram_macro_free.sv
../../../rtl/common/msh_ram_sp.sv
../../../rtl/equalizer/msh_eq_pkg.sv
../../../rtl/equalizer/msh_eq_framer.sv
../../../rtl/equalizer/msh_eq_output.sv
msh_eq_output_formal.sv
