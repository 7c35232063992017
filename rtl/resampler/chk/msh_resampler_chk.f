rtl/resampler/chk/msh_resampler_chk.sv
