rtl/fine_timing/chk/msh_fine_timing_chk.sv
