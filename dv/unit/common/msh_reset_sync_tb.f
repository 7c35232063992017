-f rtl/common/msh_common.f
rtl/common/chk/msh_reset_sync_chk.sv
dv/unit/common/msh_reset_sync_tb.sv
