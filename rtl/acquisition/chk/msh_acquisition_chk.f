rtl/acquisition/chk/msh_acq_branch_chk.sv
rtl/acquisition/chk/msh_acq_corr_chk.sv
rtl/acquisition/chk/msh_acq_pair_chk.sv
rtl/acquisition/chk/msh_acq_mode_chk.sv
rtl/acquisition/chk/msh_acquisition_chk.sv
