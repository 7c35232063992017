rtl/regfile/msh_regfile_pkg.sv
rtl/regfile/msh_regfile_map.sv
rtl/regfile/msh_regfile_cfg.sv
rtl/regfile/msh_regfile_events.sv
rtl/regfile/msh_regfile_status.sv
rtl/regfile/msh_regfile_maps.sv
rtl/regfile/msh_regfile.sv
