rtl/equalizer/msh_eq_pkg.sv
rtl/equalizer/msh_eq_recip.sv
rtl/equalizer/msh_eq_datapath.sv
rtl/equalizer/msh_eq_framer.sv
rtl/equalizer/msh_eq_output.sv
rtl/equalizer/msh_equalizer.sv
