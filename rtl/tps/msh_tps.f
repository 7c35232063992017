rtl/tps/msh_tps_bch.sv
rtl/tps/msh_tps_diff.sv
rtl/tps/msh_tps_decode.sv
rtl/tps/msh_tps.sv
