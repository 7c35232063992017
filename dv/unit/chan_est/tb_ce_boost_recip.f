-f rtl/common/msh_common.f
-f rtl/chan_est/msh_chan_est.f
dv/unit/chan_est/tb_ce_boost_recip.sv
