rtl/fine_timing/msh_ft_pkg.sv
rtl/fine_timing/msh_ft_scan.sv
rtl/fine_timing/msh_ft_decide.sv
rtl/fine_timing/msh_fine_timing.sv
