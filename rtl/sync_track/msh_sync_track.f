rtl/sync_track/msh_sync_track_store.sv
rtl/sync_track/msh_sync_track_search.sv
rtl/sync_track/msh_sync_track_mult.sv
rtl/sync_track/msh_sync_track_loop.sv
rtl/sync_track/msh_sync_track_rate.sv
rtl/sync_track/msh_sync_track_pull_in.sv
rtl/sync_track/msh_sync_track_warm.sv
rtl/sync_track/msh_sync_track_seed.sv
rtl/sync_track/msh_sync_track_state.sv
rtl/sync_track/msh_sync_track_outputs.sv
rtl/sync_track/msh_sync_track_weight.sv
rtl/sync_track/msh_sync_track_branch.sv
rtl/sync_track/msh_sync_track_noise.sv
rtl/sync_track/msh_sync_track_diversity.sv
rtl/sync_track/msh_sync_track.sv
