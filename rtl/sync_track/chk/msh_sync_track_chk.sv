// Assertions of the tracking unit

module msh_sync_track_chk
  import msh_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input msh_rx_state_e       state_q,
    input logic                track_acq_start,
    input logic                track_acq_abort,
    input logic                track_acq_warm_start,
    input logic                acq_track_done,
    input logic                acq_track_fail,
    input logic                track_win_count_load,
    input logic                track_tps_start,
    input logic                warm_q,
    input logic                track_win_enable,
    input logic                track_win_load,
    input logic                track_seq_search,
    input logic                track_cond_nco_load,
    input logic                track_rsmp_rate_load,
    input logic                seq_all_valid,
    input logic          [3:0] scan_store_rd,
    input logic                product_write,
    input logic                value_read,
    input logic                value_write,
    input logic          [1:0] value_read_bank,
    input logic          [1:0] value_write_bank,
    input logic                squares_valid,
    input logic          [2:0] insert_left,
    input logic                search_done,
    input logic                search_busy,
    input logic                event_lock_loss,
    input logic                event_search_fail,
    input logic                event_warm_fail,
    input logic                restart,
    input logic                search_result_fail,
    input logic                search_exhausted,
    input logic                search_stalled,
    input logic                loop_lock_loss,
    input logic                tps_sync_loss
);

  // Sleep is the power controller's state, never the tracking unit's
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RX_IDLE || state_q == RX_ACQUIRE || state_q == RX_SET
      || state_q == RX_SEARCH || state_q == RX_TRACK || state_q == RX_WARM_CHECK
      || state_q == RX_VERIFY)
  else $error("receiver state outside the cold and warm paths");

  // Control pulses
  assert property (@(posedge clk) disable iff (!rst_n) track_acq_start |=> !track_acq_start)
  else $error("acquisition start longer than a pulse");

  assert property (@(posedge clk) disable iff (!rst_n) track_acq_start |-> !track_acq_abort)
  else $error("acquisition started and aborted together");

  assert property (@(posedge clk) disable iff (!rst_n)
      track_win_load |-> state_q == RX_SET || state_q == RX_WARM_CHECK)
  else $error("window loaded outside the set and warm check states");

  // Warm path handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      track_acq_warm_start |-> state_q == RX_WARM_CHECK && !track_acq_start)
  else $error("warm check requested outside the warm check state");

  // The warm window is placed with the check's request, before the check answers
  assert property (@(posedge clk) disable iff (!rst_n)
      track_acq_warm_start |=> track_win_load && track_win_count_load)
  else $error("warm check started without the window of W+2");

  // A warm answer moves the state on in the next clock
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RX_WARM_CHECK && (acq_track_done || acq_track_fail) |=> ##1
      state_q != RX_WARM_CHECK)
  else $error("warm check answer not taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      track_acq_warm_start |=> !track_acq_warm_start)
  else $error("warm check start longer than a pulse");

  assert property (@(posedge clk) disable iff (!rst_n)
      track_win_count_load |-> track_win_load && state_q == RX_WARM_CHECK)
  else $error("window count loaded without the warm window");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RX_TRACK && warm_q |-> !track_tps_start)
  else $error("TPS restarted after a verified warm path");

  assert property (@(posedge clk) disable iff (!rst_n) track_cond_nco_load |=> !track_cond_nco_load)
  else $error("NCO load longer than a pulse");

  assert property (@(posedge clk) disable iff (!rst_n) track_rsmp_rate_load |=> !track_rsmp_rate_load)
  else $error("resampler load longer than a pulse");

  // Tracked walks only while tracking, window off while acquiring
  assert property (@(posedge clk) disable iff (!rst_n)
      !track_seq_search |-> state_q == RX_TRACK || state_q == RX_VERIFY)
  else $error("tracked walk requested outside tracking and verification");

  assert property (@(posedge clk) disable iff (!rst_n) state_q == RX_IDLE && $past(
      state_q
  ) == RX_IDLE |-> !track_win_enable)
  else $error("window running while idle");

  // Carrier stream at most one per two clocks
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_valid |=> !seq_all_valid)
  else $error("carrier stream faster than one per two clocks");

  // Search store ports: one access per bank and clock
  assert property (@(posedge clk) disable iff (!rst_n) |scan_store_rd |-> !product_write)
  else $error("scan read during a product write");

  assert property (@(posedge clk) disable iff (!rst_n)
      value_read && value_write |-> value_read_bank != value_write_bank)
  else $error("value bank read and written in one clock");

  // Scan insertion keeps up with the groups
  assert property (@(posedge clk) disable iff (!rst_n) squares_valid |-> insert_left <= 3'd1)
  else $error("candidate group arrived before the previous one was inserted");

  assert property (@(posedge clk) disable iff (!rst_n) search_done |-> !search_busy)
  else $error("search done while still busy");

  // A result and a stall at the last search boundary: one outcome only
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == RX_SEARCH || state_q == RX_VERIFY) ##1 state_q == RX_TRACK
      |-> !event_search_fail && !event_warm_fail && track_win_enable)
  else $error("search or verification taken into TRACK with a failure's outputs");

  assert property (@(posedge clk) disable iff (!rst_n) search_stalled |=> state_q != RX_TRACK)
  else $error("stalled search taken into TRACK");

  // Events are single pulses
  assert property (@(posedge clk) disable iff (!rst_n) event_lock_loss |=> !event_lock_loss)
  else $error("lock loss event longer than a pulse");

  assert property (@(posedge clk) disable iff (!rst_n) event_search_fail |=> !event_search_fail)
  else $error("search failure event longer than a pulse");

  assert property (@(posedge clk) disable iff (!rst_n) event_warm_fail |=> !event_warm_fail)
  else $error("warm failure event longer than a pulse");

  // Cover points: every receiver state and transition, and each cause of a restart
  c_state_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_IDLE);
  c_state_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_ACQUIRE);
  c_state_set :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_SET);
  c_state_search :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_SEARCH);
  c_state_track :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_TRACK);
  c_state_warm_check :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_WARM_CHECK);
  c_state_verify :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_VERIFY);

  c_idle_to_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_IDLE ##1 state_q == RX_ACQUIRE);
  c_idle_to_warm_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == RX_IDLE ##1 state_q == RX_WARM_CHECK);
  c_acquire_to_set :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_ACQUIRE ##1 state_q == RX_SET);
  c_acquire_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == RX_ACQUIRE ##1 state_q == RX_ACQUIRE && restart);
  c_set_to_search :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_SET ##1 state_q == RX_SEARCH);
  c_set_to_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_SET ##1 state_q == RX_ACQUIRE);
  c_search_to_track :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_SEARCH ##1 state_q == RX_TRACK);
  c_search_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == RX_SEARCH && (search_result_fail || search_stalled) && !search_exhausted);
  c_search_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) search_stalled);
  c_search_to_acquire :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == RX_SEARCH ##1 state_q == RX_ACQUIRE);
  c_track_to_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_TRACK ##1 state_q == RX_ACQUIRE);
  c_warm_check_to_verify :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == RX_WARM_CHECK ##1 state_q == RX_VERIFY);
  c_warm_check_to_acquire :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == RX_WARM_CHECK ##1 state_q == RX_ACQUIRE);
  c_verify_to_track :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_VERIFY ##1 state_q == RX_TRACK);
  c_verify_to_acquire :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == RX_VERIFY ##1 state_q == RX_ACQUIRE);
  c_track_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_TRACK ##1 state_q == RX_IDLE);
  c_acquire_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_ACQUIRE ##1 state_q == RX_IDLE);
  c_path_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      !(state_q inside {RX_IDLE, RX_ACQUIRE, RX_TRACK}) ##1 state_q == RX_IDLE);

  c_lock_loss_loop :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_TRACK && loop_lock_loss);
  c_lock_loss_tps :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == RX_TRACK && tps_sync_loss);
  c_event_lock_loss :
  cover property (@(posedge clk) disable iff (!rst_n) event_lock_loss);
  c_event_search_fail :
  cover property (@(posedge clk) disable iff (!rst_n) event_search_fail);
  c_event_warm_fail :
  cover property (@(posedge clk) disable iff (!rst_n) event_warm_fail);

endmodule

bind msh_sync_track msh_sync_track_chk u_msh_sync_track_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .state_q             (state_q),
    .track_acq_start     (track_acq_start),
    .track_acq_abort     (track_acq_abort),
    .track_acq_warm_start(track_acq_warm_start),
    .acq_track_done      (acq_track_done),
    .acq_track_fail      (acq_track_fail),
    .track_win_count_load(track_win_count_load),
    .track_tps_start     (track_tps_start),
    .warm_q              (warm_q),
    .track_win_enable    (track_win_enable),
    .track_win_load      (track_win_load),
    .track_seq_search    (track_seq_search),
    .track_cond_nco_load (track_cond_nco_load),
    .track_rsmp_rate_load(track_rsmp_rate_load),
    .seq_all_valid       (seq_all_valid),
    .scan_store_rd       (scan_store_rd),
    .product_write       (u_store.c4_product_write),
    .value_read          (u_store.in_read),
    .value_write         (u_store.c1_write_q),
    .value_read_bank     (seq_all_carrier[0].index[1:0]),
    .value_write_bank    (u_store.c1_index_q[1:0]),
    .squares_valid       (u_search.squares_valid_q),
    .insert_left         (u_search.insert_left_q),
    .search_done         (search_done),
    .search_busy         (search_busy),
    .event_lock_loss     (track_reg_events.lock_loss),
    .event_search_fail   (track_reg_events.search_fail),
    .event_warm_fail     (track_reg_events.warm_fail),
    .restart             (restart_q),
    .search_result_fail  (search_done_q && !search_success),
    .search_exhausted    (u_state.search_exhausted),
    .search_stalled      (u_state.search_stalled),
    .loop_lock_loss      (loop_lock_loss),
    .tps_sync_loss       (tps_track_sync_loss)
);
