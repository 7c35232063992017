rtl/input_cond/chk/msh_input_cond_branch_chk.sv
rtl/input_cond/chk/msh_input_cond_chk.sv
