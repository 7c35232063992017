rtl/tps/chk/msh_tps_chk.sv
