rtl/acquisition/msh_acq_branch.sv
rtl/acquisition/msh_acq_corr.sv
rtl/acquisition/msh_acq_pair.sv
rtl/acquisition/msh_acq_mode.sv
rtl/acquisition/msh_acq_pairs.sv
rtl/acquisition/msh_acq_warm.sv
rtl/acquisition/msh_acq_estimate.sv
rtl/acquisition/msh_acq_peak.sv
rtl/acquisition/msh_acq_ratio.sv
rtl/acquisition/msh_acq_guard.sv
rtl/acquisition/msh_acquisition.sv
