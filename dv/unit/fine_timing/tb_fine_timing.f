rtl/common/msh_pkg.sv
-f rtl/fine_timing/msh_fine_timing.f
-f rtl/fine_timing/chk/msh_fine_timing_chk.f
dv/unit/fine_timing/tb_fine_timing.sv
