rtl/resampler/msh_resampler_prefilter.sv
rtl/resampler/msh_resampler_farrow.sv
rtl/resampler/msh_resampler.sv
