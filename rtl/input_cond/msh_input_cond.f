rtl/input_cond/msh_iq_balance.sv
rtl/input_cond/msh_nco_derotator.sv
rtl/input_cond/msh_agc_log2.sv
rtl/input_cond/msh_agc.sv
rtl/input_cond/msh_input_cond_branch.sv
rtl/input_cond/msh_input_cond.sv
