// Assertions of the TPS decoder

module msh_tps_chk
  import msh_pkg::*;
#(
    parameter int FILL_W = $clog2(TPS_BITS + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      seq_all_valid,
    input logic                      seq_all_sym_start,
    input logic                      seq_all_sym_end,
    input logic                      track_tps_start,
    input logic                      track_tps_seed_valid,
    input logic                      pwr_tps_resume,
    input logic                      pwr_tps_lock,
    input logic [     SYM_CNT_W-1:0] pwr_tps_frame_offset,
    input logic                      tps_track_lock,
    input logic                      tps_track_sync_loss,
    input logic                      tps_seq_frame_valid,
    input logic [     SYM_CNT_W-1:0] tps_seq_frame_offset,
    input logic [      TPS_BITS-1:0] tps_reg_word,
    input logic [SYM_IN_FRAME_W-1:0] tps_reg_sym_in_frame,
    input logic [       FRAME_W-1:0] tps_reg_frame,
    input logic                      tps_reg_lock,
    input logic                      tps_reg_lock_event,
    input logic                      tps_reg_syndrome,
    input logic                      tps_reg_change,
    input logic                      diff_sym_open,
    input logic                      diff_symbol_start,
    input logic                      diff_in_flight,
    input logic                      diff_flight_last,
    input logic                      diff_rotated_valid,
    input logic [      ANTENNAS-1:0] diff_branch_rotated_valid,
    input logic                      diff_take,
    input logic                      diff_stream_take,
    input logic                      diff_seed_last,
    input logic                      diff_write,
    input logic                      diff_ordinal_overflow,
    input logic                      diff_end,
    input logic                      decode_bit,
    input logic                      decode_search_state,
    input logic                      decode_assemble_state,
    input logic                      decode_parity_state,
    input logic                      decode_locked_state,
    input logic [        FILL_W-1:0] decode_fill,
    input logic                      decode_lock_refuse,
    input logic                      decode_provisional,
    input logic                      decode_provisional_drop,
    input logic                      parity_start,
    input logic                      parity_busy,
    input logic                      syndrome_start,
    input logic                      syndrome_busy,
    input logic                      syndrome_done,
    input logic                      syndrome_pending,
    input logic                      frame_end_start,
    input logic                      frame_end_pending,
    input logic                      frame_end_take
);

  localparam int SYNC_BITS = 16;
  localparam logic [SYNC_BITS-1:0] SYNC_EVEN = 16'b0011_0101_1110_1110;
  localparam int FRAME_MSB = 23;
  localparam int FRAME_LSB = 24;
  localparam int FRAME_END_POSITION = TPS_BITS - 1;

  // s1 to s16 of the word in the order of the sync word, s1 first
  logic [SYNC_BITS-1:0] word_sync;

  always_comb begin
    for (int i = 1; i <= SYNC_BITS; i++) begin
      word_sync[SYNC_BITS-i] = tps_reg_word[i];
    end
  end

  // Carrier stream and seed, as the sequencer and the tracking unit promise them
  a_stream_rate :
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_valid |=> !seq_all_valid)
  else $error("two carriers in consecutive clocks");

  a_framing_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_all_valid && (seq_all_sym_start || seq_all_sym_end)))
  else $error("carrier in the clock of a symbol start or end");

  // A seed in the clock of the symbol start would be written but lose its last-carrier mark
  a_seed_before_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_tps_seed_valid |-> !diff_sym_open && !diff_symbol_start)
  else $error("seed carrier inside a tracked symbol or at its start");

  a_seed_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_tps_seed_valid |=> !track_tps_seed_valid)
  else $error("two seed carriers in consecutive clocks");

  // Previous-symbol store: one access per clock, no entry past its depth
  a_store_port :
  assert property (@(posedge clk) disable iff (!rst_n) diff_take |-> !diff_write)
  else $error("store read and write in one clock");

  a_store_depth :
  assert property (@(posedge clk) disable iff (!rst_n) diff_take |-> !diff_ordinal_overflow)
  else $error("more TPS carriers in a symbol than the store holds");

  // A restart empties the pipeline, so no product taken before it reaches the new sum
  a_restart_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) track_tps_start |=> !diff_in_flight)
  else $error("carrier product in flight after a restart");

  a_rotator_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) diff_flight_last |-> diff_rotated_valid)
  else $error("valid copy out of step with the rotator");

  a_branches_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      diff_branch_rotated_valid == '0 || diff_branch_rotated_valid == '1)
  else $error("branch rotators out of step");

  a_end_alone :
  assert property (@(posedge clk) disable iff (!rst_n) diff_end |-> !diff_seed_last)
  else $error("symbol result and seed bit in one clock");

  a_end_after_carriers :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_all_sym_end && diff_sym_open |-> !diff_stream_take)
  else $error("symbol end with a carrier");

  // Decoder: one bit per symbol, never while the parity is computed
  a_no_bit_in_parity :
  assert property (@(posedge clk) disable iff (!rst_n) decode_bit |-> !decode_parity_state)
  else $error("differential bit while the parity is computed");

  // Frame-end check: the next bit comes thousands of clocks later, so the serial check ends first
  // and the count of its bit is still the newest when it locks
  a_no_bit_in_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n) decode_bit |-> !frame_end_pending)
  else $error("differential bit while a frame-end codeword is checked");

  a_frame_end_one :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end_start |-> !frame_end_pending)
  else $error("second frame-end check started during one");

  a_frame_end_searching :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end_pending |-> decode_search_state && !syndrome_pending)
  else $error("frame-end check outside the search");

  // A frame-end lock is whole at once: not provisional, with a lock event and the sync word of
  // its own frame parity
  a_frame_end_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end_take && !track_tps_start |=> tps_reg_lock && tps_reg_lock_event
      && !decode_provisional
      && word_sync == (tps_reg_word[FRAME_LSB] ? ~SYNC_EVEN : SYNC_EVEN))
  else $error("frame-end lock provisional or without its sync word");

  // The checked bit is s67 of the codeword's frame, once the position pipeline has loaded
  a_frame_end_position :
  assert property (@(posedge clk) disable iff (!rst_n || track_tps_start)
      frame_end_take |-> ##3 tps_reg_sym_in_frame == SYM_IN_FRAME_W'(FRAME_END_POSITION)
      && tps_reg_frame == {tps_reg_word[FRAME_MSB], tps_reg_word[FRAME_LSB]})
  else $error("frame-end lock at the wrong frame position");

  // A failed frame-end check reports nothing, because no sync word was received
  a_frame_end_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end_pending && syndrome_done && !frame_end_take |=> !tps_reg_syndrome
      && !tps_reg_lock && !tps_reg_lock_event)
  else $error("failed frame-end check reported");

  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n) decode_fill <= FILL_W'(TPS_BITS))
  else $error("history fill out of range");

  // A false sync word: refused with a syndrome event, or a provisional lock dropped with one
  a_refuse :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_lock_refuse && !track_tps_start |=> !tps_reg_lock && tps_reg_syndrome
      && !tps_reg_lock_event)
  else $error("lock taken on a refused sync word");

  a_provisional_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_provisional_drop && !track_tps_start && !pwr_tps_resume |=> !tps_reg_lock
      && tps_reg_syndrome && !tps_track_sync_loss)
  else $error("provisional lock kept past a nonzero syndrome");

  a_provisional_locked :
  assert property (@(posedge clk) disable iff (!rst_n) decode_provisional |-> tps_reg_lock)
  else $error("provisional without a lock");

  a_wake_confirmed :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_tps_resume |=> !decode_provisional)
  else $error("retained lock taken as provisional");

  a_parity_idle :
  assert property (@(posedge clk) disable iff (!rst_n) parity_start |-> !parity_busy)
  else $error("parity restarted while busy");

  a_syndrome_idle :
  assert property (@(posedge clk) disable iff (!rst_n) syndrome_start |-> !syndrome_busy)
  else $error("syndrome restarted while busy");

  // Outputs
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        tps_track_lock,
        tps_track_sync_loss,
        tps_seq_frame_valid,
        tps_seq_frame_offset,
        tps_reg_word,
        tps_reg_sym_in_frame,
        tps_reg_frame,
        tps_reg_lock,
        tps_reg_lock_event,
        tps_reg_syndrome,
        tps_reg_change
      }
  ))
  else $error("unknown output");

  a_lock_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      tps_reg_lock == tps_track_lock && tps_seq_frame_valid == tps_track_lock
      && tps_track_lock == decode_locked_state)
  else $error("lock outputs disagree");

  a_lock_event :
  assert property (@(posedge clk) disable iff (!rst_n) tps_reg_lock_event |-> tps_reg_lock
      && !$past(
      tps_reg_lock
  ))
  else $error("lock event without a new lock");

  a_loss_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      tps_track_sync_loss |-> !tps_track_lock && $past(
      tps_track_lock
  ))
  else $error("sync loss without losing the lock");

  a_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tps_reg_lock_event || tps_reg_syndrome || tps_reg_change || tps_track_sync_loss)
      |=> !(tps_reg_lock_event || tps_reg_syndrome || tps_reg_change || tps_track_sync_loss))
  else $error("event wider than one clock");

  a_position_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      tps_reg_lock |-> tps_seq_frame_offset < SYM_CNT_W'(SYM_MOD)
      && tps_reg_sym_in_frame < SYM_IN_FRAME_W'(SYMBOLS_PER_FRAME))
  else $error("frame position out of range");

  a_restart_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n) track_tps_start |=> !tps_reg_lock)
  else $error("lock held over a restart");

  // Warm wake: the retained lock and frame offset are back in the next clock, without an event
  a_wake_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(pwr_tps_resume && track_tps_start))
  else $error("wake and cold start in one clock");

  a_wake_lock :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_tps_resume |=> tps_reg_lock == $past(
      pwr_tps_lock
  ) && !tps_reg_lock_event)
  else $error("retained lock not taken back");

  a_wake_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_tps_resume && pwr_tps_lock |=> tps_seq_frame_offset == $past(
      pwr_tps_frame_offset
  ))
  else $error("retained frame offset not taken back");

  // Cover points
  c_lock :
  cover property (@(posedge clk) disable iff (!rst_n) tps_reg_lock_event);
  c_syndrome :
  cover property (@(posedge clk) disable iff (!rst_n) tps_reg_syndrome);
  c_change :
  cover property (@(posedge clk) disable iff (!rst_n) tps_reg_change);
  c_loss :
  cover property (@(posedge clk) disable iff (!rst_n) tps_track_sync_loss);
  c_wake_locked :
  cover property (@(posedge clk) disable iff (!rst_n) pwr_tps_resume && pwr_tps_lock);

  // Cover points of the decoder: every state and transition, restarts and wakes into each state
  c_state_search :
  cover property (@(posedge clk) disable iff (!rst_n) decode_search_state);
  c_state_assemble :
  cover property (@(posedge clk) disable iff (!rst_n) decode_assemble_state);
  c_state_parity :
  cover property (@(posedge clk) disable iff (!rst_n) decode_parity_state);
  c_state_locked :
  cover property (@(posedge clk) disable iff (!rst_n) decode_locked_state);
  c_search_to_assemble :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_search_state ##1 decode_assemble_state);
  c_assemble_to_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_assemble_state ##1 decode_search_state);
  c_assemble_to_parity :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_assemble_state ##1 decode_parity_state);
  c_parity_to_locked :
  cover property (@(posedge clk) disable iff (!rst_n) decode_parity_state ##1 decode_locked_state);
  c_locked_to_search :
  cover property (@(posedge clk) disable iff (!rst_n) decode_locked_state ##1 decode_search_state);
  c_search_to_locked :
  cover property (@(posedge clk) disable iff (!rst_n) decode_search_state ##1 decode_locked_state);
  c_restart_locked :
  cover property (@(posedge clk) disable iff (!rst_n) track_tps_start && decode_locked_state);
  c_restart_assembling :
  cover property (@(posedge clk) disable iff (!rst_n) track_tps_start && decode_assemble_state);
  c_wake_unlocked :
  cover property (@(posedge clk) disable iff (!rst_n) pwr_tps_resume && !pwr_tps_lock);
  c_refuse :
  cover property (@(posedge clk) disable iff (!rst_n) decode_lock_refuse);
  c_provisional_drop :
  cover property (@(posedge clk) disable iff (!rst_n) decode_provisional_drop);
  c_provisional_confirmed :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_provisional ##1 !decode_provisional && tps_reg_lock);
  c_frame_end_lock :
  cover property (@(posedge clk) disable iff (!rst_n) frame_end_take);
  c_frame_end_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_end_pending && syndrome_done && !frame_end_take);
  c_frame_end_restart :
  cover property (@(posedge clk) disable iff (!rst_n) frame_end_pending && track_tps_start);

endmodule

bind msh_tps msh_tps_chk u_msh_tps_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_all_valid(seq_all_valid),
    .seq_all_sym_start(seq_all_sym_start),
    .seq_all_sym_end(seq_all_sym_end),
    .track_tps_start(track_tps_start),
    .track_tps_seed_valid(track_tps_seed_valid),
    .pwr_tps_resume(pwr_tps_resume),
    .pwr_tps_lock(pwr_tps_lock),
    .pwr_tps_frame_offset(pwr_tps_frame_offset),
    .tps_track_lock(tps_track_lock),
    .tps_track_sync_loss(tps_track_sync_loss),
    .tps_seq_frame_valid(tps_seq_frame_valid),
    .tps_seq_frame_offset(tps_seq_frame_offset),
    .tps_reg_word(tps_reg_word),
    .tps_reg_sym_in_frame(tps_reg_sym_in_frame),
    .tps_reg_frame(tps_reg_frame),
    .tps_reg_lock(tps_reg_lock),
    .tps_reg_lock_event(tps_reg_lock_event),
    .tps_reg_syndrome(tps_reg_syndrome),
    .tps_reg_change(tps_reg_change),
    .diff_sym_open(u_diff.sym_open_q),
    .diff_symbol_start(u_diff.symbol_start),
    .diff_in_flight       (u_diff.feed_s1_q || (|u_diff.flight_q) || u_diff.product_valid_s2_q
        || u_diff.sum_valid_s3_q),
    .diff_flight_last(u_diff.flight_q[msh_common_pkg::ROTATOR_LATENCY-1]),
    .diff_rotated_valid(u_diff.rotated_valid[0]),
    .diff_branch_rotated_valid(u_diff.rotated_valid),
    .diff_take(u_diff.take),
    .diff_stream_take(u_diff.stream_take),
    .diff_seed_last(u_diff.seed_last),
    .diff_write(u_diff.write_s1_q),
    .diff_ordinal_overflow(u_diff.ordinal_q[msh_pkg::TPS_MAP_ADDR_W]),
    .diff_end(u_diff.end_valid_q[msh_common_pkg::ROTATOR_LATENCY+1]),
    .decode_bit(u_decode.valid_s2_q),
    .decode_search_state(u_decode.state_q == u_decode.STATE_SEARCH),
    .decode_assemble_state(u_decode.state_q == u_decode.STATE_ASSEMBLE),
    .decode_parity_state(u_decode.state_q == u_decode.STATE_PARITY),
    .decode_locked_state(u_decode.state_q == u_decode.STATE_LOCKED),
    .decode_fill(u_decode.fill_q),
    .decode_lock_refuse(u_decode.lock_refuse),
    .decode_provisional(u_decode.provisional_q),
    .decode_provisional_drop(u_decode.provisional_drop),
    .parity_start(u_decode.parity_start),
    .parity_busy(u_decode.u_parity.busy),
    .syndrome_start(u_decode.syndrome_start),
    .syndrome_busy(u_decode.u_syndrome.busy),
    .syndrome_done(u_decode.syndrome_done),
    .syndrome_pending(u_decode.syndrome_pending_q),
    .frame_end_start(u_decode.frame_end_start),
    .frame_end_pending(u_decode.end_pending_q),
    .frame_end_take(u_decode.frame_end_take)
);
