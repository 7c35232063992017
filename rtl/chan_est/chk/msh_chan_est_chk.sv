// Assertions of the channel estimator, bound into every instance

module msh_chan_est_chk
  import msh_pkg::*;
  import msh_ce_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        sym_start,
    input logic                        search,
    input logic                        idle,
    input logic                        accept_carrier,
    input logic                        carrier_first,
    input logic     [   CAR_IDX_W-1:0] carrier_index,
    input logic                        carrier_scattered,
    input logic     [             1:0] carrier_class,
    input logic                        class_valid,
    input logic     [             1:0] class_value,
    input logic                        boost_ready,
    input logic                        recip_use,
    input logic                        strobe,
    input logic                        ring_read,
    input logic                        ring_write,
    input logic                        ring_read_enable,
    input logic                        ring_side_enable,
    input logic                        written_slot_valid,
    input logic     [ RING_ADDR_W-1:0] ring_addr,
    input logic     [ RING_ADDR_W-1:0] ring_write_addr,
    input logic                        store_read,
    input logic                        store_write,
    input logic                        grid_mismatch,
    input logic                        turn_grid_valid,
    input logic     [  GRID_IDX_W-1:0] turn_grid,
    input logic                        turn_data_valid,
    input logic     [  GRID_IDX_W-1:0] turn_data_grid,
    input logic     [             1:0] turn_data_residue,
    input logic                        wiener_use,
    input logic                        wiener_filled,
    input logic                        accept_start,
    input logic                        finalize,
    input logic                        invalidate,
    input logic                        warm_start,
    input logic                        eq_sym_start,
    input logic                        weights_pending,
    input logic                        interp_valid,
    input logic     [GRID_CLASSES-1:0] stored_clean,
    input logic     [GRID_CLASSES-1:0] bypass_clean,
    input logic                        interp_carrier,
    input logic                        turn_ready,
    input logic                        grid_turn_miss,
    input logic                        turn_misaligned,
    input logic                        held_step,
    input logic                        held_load,
    input logic                        held_write,
    input logic     [      BAND_W+1:0] held_write_tag,
    input ce_gain_t                    held_gains        [BANDS][HOLD_STEPS],
    input ce_gain_t                    symbol_gains      [BANDS][HOLD_STEPS],
    input logic                        symbol_turned,
    input logic                        held_use,
    input logic                        held_use_source,
    input logic     [             1:0] held_use_distance,
    input logic     [      BAND_W-1:0] held_use_band
);

  localparam int START_DEPTH = 7;
  localparam int START_COUNT_W = $clog2(START_DEPTH + 1);
  localparam int STEP_COUNT_W = 32;
  localparam int TURN_STAGES = msh_common_pkg::SINCOS_LATENCY;

  logic     [    CAR_IDX_W-1:0] last_index_q;
  logic                         previous_read_q;
  logic     [  RING_ADDR_W-1:0] previous_addr_q;
  logic                         cold_q;
  logic                         cold_sent_q;
  logic     [START_COUNT_W-1:0] accepted_q;
  logic     [ GRID_CLASSES-1:0] class_onehot;

  // Held gains: the step whose refill wrote each gain, and what the loaded symbol must use
  logic     [ STEP_COUNT_W-1:0] step_count_q;
  logic     [ STEP_COUNT_W-1:0] issue_step_q     [TURN_STAGES];
  logic                         written_q;
  logic     [       BAND_W+1:0] written_tag_q;
  logic     [ STEP_COUNT_W-1:0] written_step_q;
  logic     [ STEP_COUNT_W-1:0] gain_step_q      [      BANDS] [HOLD_STEPS];
  logic     [ STEP_COUNT_W-1:0] gain_step        [      BANDS] [HOLD_STEPS];
  logic     [ STEP_COUNT_W-1:0] symbol_step_q;
  logic                         symbol_refilled_q[      BANDS] [HOLD_STEPS];
  ce_gain_t                     symbol_expect_q  [      BANDS] [HOLD_STEPS];
  logic     [              1:0] use_distance;
  logic                         use_refilled;
  logic                         use_gain_ok;

  typedef struct packed {
    logic [GRID_IDX_W-1:0] grid;
    logic [1:0]            residue;
  } turn_position_t;

  logic           [GRID_IDX_W-1:0] turn_grid_next_q;
  turn_position_t                  turn_data_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_index_q    <= '0;
      previous_read_q <= 1'b0;
      previous_addr_q <= '0;
    end else begin
      previous_read_q <= ring_read;
      if (ring_read) begin
        previous_addr_q <= ring_addr;
      end
      if (accept_carrier) begin
        last_index_q <= carrier_index;
      end
    end
  end

  // Cold start as seen at the ports: a reset or an invalidate that no warm start follows, up to
  // the first symbol sent. accepted_q counts the symbols accepted since, up to START_DEPTH.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cold_q      <= 1'b1;
      cold_sent_q <= 1'b0;
      accepted_q  <= '0;
    end else begin
      if (invalidate) begin
        cold_q <= 1'b1;
      end else if (warm_start || eq_sym_start) begin
        cold_q <= 1'b0;
      end
      if (invalidate || finalize) begin
        cold_sent_q <= 1'b0;
      end else if (eq_sym_start) begin
        cold_sent_q <= cold_q;
      end
      if (invalidate) begin
        accepted_q <= '0;
      end else if (accept_start && accepted_q != START_COUNT_W'(START_DEPTH)) begin
        accepted_q <= accepted_q + 1'b1;
      end
    end
  end

  assign class_onehot = GRID_CLASSES'(1) << class_value;

  // Steps counted from the reset, carried beside each gain through the sine unit. A write is seen
  // in the clock after it, when the gain register holds it.
  always_comb begin
    gain_step = gain_step_q;
    if (written_q) begin
      gain_step[written_tag_q[BAND_W+1:2]][written_tag_q[1:0]] = written_step_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_count_q   <= '0;
      written_q      <= 1'b0;
      written_tag_q  <= '0;
      written_step_q <= '0;
      symbol_step_q  <= '0;
      for (int stage = 0; stage < TURN_STAGES; stage++) begin
        issue_step_q[stage] <= '0;
      end
      for (int band = 0; band < BANDS; band++) begin
        for (int step = 0; step < HOLD_STEPS; step++) begin
          gain_step_q[band][step]       <= '0;
          symbol_refilled_q[band][step] <= 1'b1;
          symbol_expect_q[band][step]   <= '0;
        end
      end
    end else begin
      if (held_step) begin
        step_count_q <= step_count_q + 1'b1;
      end
      issue_step_q[0] <= step_count_q;
      for (int stage = 1; stage < TURN_STAGES; stage++) begin
        issue_step_q[stage] <= issue_step_q[stage-1];
      end
      written_q      <= held_write;
      written_tag_q  <= held_write_tag;
      written_step_q <= issue_step_q[TURN_STAGES-1];
      gain_step_q    <= gain_step;
      // A symbol takes the gains of the last step before its load, refilled before or after it
      if (held_load) begin
        symbol_step_q <= step_count_q;
        for (int band = 0; band < BANDS; band++) begin
          for (int step = 0; step < HOLD_STEPS; step++) begin
            symbol_refilled_q[band][step] <= gain_step[band][step] == step_count_q;
            symbol_expect_q[band][step]   <= held_gains[band][step];
          end
        end
      end else if (written_q && written_step_q == symbol_step_q) begin
        symbol_refilled_q[written_tag_q[BAND_W+1:2]][written_tag_q[1:0]] <= 1'b1;
        symbol_expect_q[written_tag_q[BAND_W+1:2]][written_tag_q[1:0]] <=
            held_gains[written_tag_q[BAND_W+1:2]][written_tag_q[1:0]];
      end
    end
  end

  // Distance code 3 is unused and takes the last gain
  assign use_distance = (held_use_distance > 2'd2) ? 2'd2 : held_use_distance;
  assign use_refilled = symbol_refilled_q[held_use_band][use_distance]
      && symbol_gains[held_use_band][use_distance] == symbol_expect_q[held_use_band][use_distance];
  assign use_gain_ok = (symbol_step_q == '0) ? !symbol_turned : (symbol_turned && use_refilled);

  // The first symbol after a cold start has three symbols in on either side of it, the fewest
  // that give every class a pilot on both sides
  a_cold_start_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_sym_start && cold_q |-> accepted_q == START_COUNT_W'(START_DEPTH));

  // The first symbol sent after a cold start holds no pilot in any class: the class of the
  // current symbol's pilots, as its carriers showed it, takes the bypassed pilot and every other
  // class the stored pair
  a_cold_start_no_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      finalize && cold_sent_q |-> class_valid
      && (&((class_onehot & bypass_clean) | (~class_onehot & stored_clean))));

  // The decision comes before the first carrier of a drain that has a delayed symbol. Carriers
  // of a symbol cut by an invalidate may still leave the pipelines then, unsent.
  a_decided_before_data :
  assert property (@(posedge clk) disable iff (!rst_n) weights_pending |-> !interp_valid);

  // Delay ring: no address is written before the symbol stored there has been read
  a_ring_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) ring_write && ring_read_enable |-> $past(
      ring_read
  ) && $past(
      ring_addr
  ) == ring_write_addr);

  // The same property as one expression, for the prover
  a_ring_read_before_write_formal :
  assert property (@(posedge clk) !rst_n || !(ring_write && ring_read_enable)
      || (previous_read_q && previous_addr_q == ring_write_addr));

  // A side read of the previous symbol only while the slot being written holds nothing
  a_side_read_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_read && ring_side_enable |-> !ring_read_enable && !written_slot_valid);

  a_ring_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(ring_read && ring_write));

  a_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) strobe |=> !strobe);

  a_store_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_read && store_write));

  // Every grid value a delayed carrier uses has arrived and is of the current symbol
  a_grid_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !grid_mismatch);

  // Wiener sets are only read once a whole bank has been copied since reset
  a_wiener_cache_filled :
  assert property (@(posedge clk) disable iff (!rst_n) wiener_use |-> wiener_filled);

  // The turn phase of a symbol is loaded before its first delayed carrier. Carriers of a symbol
  // cut by an invalidate may still be in the pipeline at the next start, unsent.
  a_turn_ready :
  assert property (@(posedge clk) disable iff (!rst_n) interp_carrier |-> turn_ready);

  // Every grid value finds its own turn phase waiting, formed for this symbol
  a_grid_turn_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !grid_turn_miss);

  // A carrier's turn-back phase leaves the sine table in the clock its estimate arrives
  a_estimate_turn_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) !turn_misaligned);

  // The turn accumulates its phases, so grid positions and carriers reach it in ascending order,
  // each stream starting again at 0 and skipping none
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_grid_next_q <= '0;
      turn_data_next_q <= '0;
    end else begin
      if (turn_grid_valid) begin
        turn_grid_next_q <= turn_grid + 1'b1;
      end
      if (turn_data_valid) begin
        turn_data_next_q.grid <= turn_data_grid + GRID_IDX_W'(turn_data_residue == 2'd2);
        turn_data_next_q.residue <= (turn_data_residue == 2'd2) ? 2'd0 : turn_data_residue + 1'b1;
      end
    end
  end

  a_turn_grid_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_grid_valid && turn_grid != '0 |-> turn_grid == turn_grid_next_q);

  a_turn_carrier_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_data_valid && (turn_data_grid != '0 || turn_data_residue != 2'd0)
      |-> turn_data_grid == turn_data_next_q.grid
      && turn_data_residue == turn_data_next_q.residue);

  // A symbol may only start once the previous one has left the flush and the pipelines
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sym_start && !search |-> idle);

  a_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_carrier && !carrier_first |-> carrier_index == last_index_q + 1'b1);

  a_one_pilot_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_carrier && carrier_scattered && class_valid |-> carrier_class == class_value);

  a_boost_ready :
  assert property (@(posedge clk) disable iff (!rst_n) recip_use |-> boost_ready);

  // No symbol uses a held gain that is being refilled: a carrier with a held source takes the
  // plain reciprocal when no step came before its symbol's load, and else the gain refilled for
  // the last step before that load
  a_held_gain_refilled :
  assert property (@(posedge clk) disable iff (!rst_n) held_use && held_use_source |-> use_gain_ok);

endmodule

bind msh_chan_est msh_chan_est_chk u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .sym_start         (seq_all_sym_start),
    .search            (seq_all_search),
    .idle              (state_q == CE_IDLE),
    .accept_carrier    (accept_carrier),
    .carrier_first     (seq_all_carrier.flags.first),
    .carrier_index     (seq_all_carrier.index),
    .carrier_scattered (seq_all_carrier.flags.scattered),
    .carrier_class     (grid_count_q[1:0]),
    .class_valid       (class_valid_q),
    .class_value       (class_q),
    .boost_ready       (boost_ready),
    .recip_use         (u_pilot.valid_s13_q),
    .strobe            (strobe),
    .ring_read         (u_delay.ring_read),
    .ring_write        (u_delay.ring_write_q),
    .ring_read_enable  (u_delay.read_enable),
    .ring_side_enable  (u_delay.side_enable),
    .written_slot_valid(slot_valid),
    .ring_addr         (u_delay.ring_addr),
    .ring_write_addr   (u_delay.write_addr_q),
    .store_read        (u_pilot.in_valid),
    .store_write       (u_pilot.store_write),
    .grid_mismatch     (interp_grid_mismatch && delayed_valid_q && state_q != CE_IDLE),
    .turn_grid_valid   (u_freq.ahead_valid),
    .turn_grid         (u_freq.ahead_grid),
    .turn_data_valid   (u_freq.data_valid),
    .turn_data_grid    (u_freq.data_meta.grid),
    .turn_data_residue (u_freq.data_meta.residue),
    .wiener_use        (wiener_use && delayed_valid_q && state_q != CE_IDLE),
    .wiener_filled     (wiener_filled),
    .accept_start      (accept_start),
    .finalize          (finalize),
    .invalidate        (restart),
    .warm_start        (pwr_ce_warm_start),
    .eq_sym_start      (ce_eq_sym_start),
    .weights_pending   ((load_q || decide_q) && delayed_valid_q),
    .interp_valid      (interp_valid),
    .stored_clean      (u_pilot.stored_clean),
    .bypass_clean      (u_pilot.bypass_clean),
    .interp_carrier    (delay_valid && !measure_q && output_open_q),
    .turn_ready        (u_freq.turn_ready_q),
    .grid_turn_miss    (u_freq.turn_grid_miss && output_open_q && grid_epoch == epoch_q),
    .turn_misaligned   (u_freq.turn_misaligned),
    .held_step         (u_pilot.u_held_gain.phase_valid),
    .held_load         (u_pilot.u_held_gain.sym_load),
    .held_write        (u_pilot.u_held_gain.turn_valid),
    .held_write_tag    (u_pilot.u_held_gain.turn_tag_q[msh_common_pkg::SINCOS_LATENCY-1]),
    .held_gains        (u_pilot.u_held_gain.hold_gain_q),
    .symbol_gains      (u_pilot.u_held_gain.symbol_gain_q),
    .symbol_turned     (u_pilot.u_held_gain.symbol_turned_q),
    .held_use          (u_pilot.rot0_valid),
    .held_use_source   (u_pilot.code_s11.held),
    .held_use_distance (u_pilot.code_s11.distance),
    .held_use_band     (u_pilot.rot0_tag.band)
);
