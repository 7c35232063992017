rtl/equalizer/chk/msh_equalizer_chk.sv
