rtl/input_cond/chk/msh_input_cond_chk.sv
