rtl/sync_track/chk/msh_sync_track_chk.sv
rtl/sync_track/chk/msh_sync_track_loop_chk.sv
rtl/sync_track/chk/msh_sync_track_branch_chk.sv
