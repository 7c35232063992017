rtl/input_cond/msh_iq_balance.sv
rtl/input_cond/msh_nco_derotator.sv
rtl/input_cond/msh_input_cond.sv
