-f rtl/common/msh_common.f
-f rtl/equalizer/msh_equalizer.f
dv/unit/chan_est/tb_eq_recip.sv
