[tasks]
prove

[options]
timeout 600
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang msh_pkg.sv msh_common_pkg.sv msh_ram_macro_free.sv msh_ram_sp.sv msh_regfile_pkg.sv msh_regfile_map.sv msh_regfile_cfg.sv msh_regfile_events.sv msh_regfile_status.sv msh_regfile_maps.sv msh_regfile.sv msh_regfile_formal.sv --top msh_regfile_formal
prep -top msh_regfile_formal
async2sync

[files]
../../../rtl/common/msh_pkg.sv
../../../rtl/common/msh_common_pkg.sv
../common/msh_ram_macro_free.sv
../../../rtl/common/msh_ram_sp.sv
../../../rtl/regfile/msh_regfile_pkg.sv
../../../rtl/regfile/msh_regfile_map.sv
../../../rtl/regfile/msh_regfile_cfg.sv
../../../rtl/regfile/msh_regfile_events.sv
../../../rtl/regfile/msh_regfile_status.sv
../../../rtl/regfile/msh_regfile_maps.sv
../../../rtl/regfile/msh_regfile.sv
msh_regfile_formal.sv
