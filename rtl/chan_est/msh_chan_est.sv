// Channel estimator. While symbol l drains we store its scattered pilots, time-interpolate every
// pilot-grid position to symbol l-3 and send that grid to the FFT's IFFT-load port, and we read
// symbol l-3 out of the three-symbol ring, frequency-interpolate its estimate and pass both to the
// equalizer. Everything is referred to the window of symbol l, and at the end of the symbol a short
// flush empties the look-ahead FIFO before the ring slot and pilot table take the new symbol. The
// interpolation setting is taken at the start of each symbol and the Wiener bank is copied into
// flops while we are idle, so one symbol never mixes two settings. Until the tracking unit has sent
// a common phase step after a reset, the held pilots use a step we measure ourselves while the
// ring fills. After a cold start no symbol is sent until one's estimate holds no pilot, while a
// warm start sends from the first symbol. With two branches each branch has an instance of its
// own, which skips the symbols its branch did not capture and restarts on its branch's drop.

module msh_chan_est
  import msh_pkg::*;
  import msh_ce_pkg::*;
#(
    parameter int BRANCH = 0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // only the boost and the interpolation setting are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  msh_mode_e                         track_all_mode,
    input  logic                              track_ce_phase_valid,
    input  logic signed   [      PHASE_W-1:0] track_ce_phase_step,
    input  logic signed   [      PHASE_W-1:0] track_ce_phase_slope,
    // fine timing's target window position
    input  logic                              ft_ce_target_valid,
    input  logic          [    WIN_POS_W-1:0] ft_ce_target_pos,
    // carrier stream
    input  msh_carrier_t                      seq_all_carrier,
    input  logic                              seq_all_valid,
    input  logic                              seq_all_search,
    input  msh_sym_tag_t                      seq_all_tag,
    input  logic                              seq_all_sym_start,
    input  logic                              seq_all_sym_end,
    // this branch's value is captured in the symbol
    input  logic                              seq_all_branch_valid,
    // Wiener coefficients
    output logic          [WIENER_ADDR_W-1:0] ce_map_wiener_addr,
    input  logic          [       COEF_W-1:0] map_ce_wiener_data,
    // IFFT-load port
    output logic                              ce_fft_we,
    output logic          [   FFT_ADDR_W-2:0] ce_fft_addr,
    output msh_fft_word_t                     ce_fft_data,
    output logic                              ce_fft_done,
    output logic                              ce_fft_cancel,
    output logic          [    WIN_POS_W-1:0] ce_fft_win_pos,
    output msh_sym_tag_t                      ce_fft_tag,
    // equalizer
    output msh_eq_in_t                        ce_eq_data,
    output logic                              ce_eq_valid,
    output msh_sym_tag_t                      ce_eq_tag,
    output logic                              ce_eq_sym_start,
    output logic                              ce_eq_sym_end,
    // power controller
    output logic                              ce_pwr_busy,
    input  logic                              ce_invalidate,
    input  logic                              track_ce_drop,
    input  logic                              pwr_ce_warm_start
);

  localparam int FLUSH_W = $clog2(LOOKAHEAD + 1);
  localparam int TAIL_W = $clog2(TAIL_CLOCKS + 1);
  localparam int FFT_SHIFT = FFT_W - CE_W - 1;
  localparam logic [SYM_CNT_W-1:0] SYM_MOD_VALUE = SYM_CNT_W'(SYM_MOD);

  typedef enum logic [1:0] {
    CE_IDLE,
    CE_INGEST,
    CE_FLUSH,
    CE_TAIL
  } ce_state_e;

  ce_state_e                          state_q;
  msh_sym_tag_t                       current_tag_q;
  logic             [            1:0] ring_slot_q;
  logic             [ RING_SLOTS-1:0] ring_valid_q;
  msh_sym_tag_t                       ring_tag_q           [RING_SLOTS];
  logic             [            1:0] ring_class_q         [RING_SLOTS];
  logic             [ RING_SLOTS-1:0] ring_class_valid_q;
  logic                               delayed_valid_q;
  logic                               measure_q;
  logic             [            1:0] previous_slot;
  logic                               previous_valid;
  logic             [  SYM_CNT_W-1:0] previous_count;
  logic             [  WIN_POS_W-1:0] previous_win_pos;
  logic             [  SYM_CNT_W-1:0] count_minus1;
  logic                               track_seen_q;
  logic                               own_step_valid;
  logic signed      [    PHASE_W-1:0] own_step;
  logic                               step_valid;
  logic signed      [    PHASE_W-1:0] step;
  msh_carrier_iq_t                    delay_current;
  logic                               slot_valid;
  msh_sym_tag_t                       slot_tag;
  logic             [            1:0] slot_class;
  logic                               slot_class_valid;
  logic             [  SYM_CNT_W-1:0] target_count_q;
  logic             [            1:0] sym_class_q;
  logic                               load_q;
  logic                               decide_q;
  logic                               cold_start_q;
  logic                               sym_interpolated;
  logic                               send_symbol;
  logic             [            3:0] fft_log2_q;
  logic                               epoch_q;
  logic             [ GRID_IDX_W-1:0] grid_count_q;
  logic             [            1:0] residue_q;
  logic             [            1:0] class_q;
  logic                               class_valid_q;
  logic             [    FLUSH_W-1:0] flush_left_q;
  logic             [     TAIL_W-1:0] tail_left_q;
  logic                               flush_strobe_q;
  logic                               strobe_last_q;
  logic                               output_open_q;
  logic                               valid_s0_q;
  ce_lookahead_t                      entry_s0_q;
  logic signed      [  WIN_POS_W-1:0] data_delta_q;
  logic                               restart;
  logic                               load_write;
  logic                               load_open_q;
  logic                               accept_start;
  logic                               accept_carrier;
  logic                               finalize;
  logic                               strobe;
  logic                               flush_issue;
  logic             [            3:0] mode_log2;
  logic             [    RECIP_W-1:0] boost_recip;
  // boost_ready and interp_grid_mismatch are checked in the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               boost_ready;
  logic                               interp_grid_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               grid_valid;
  ce_grid_value_t                     grid_value;
  logic             [ GRID_IDX_W-1:0] grid_index;
  logic                               grid_epoch;
  logic                               grid_estimate_valid;
  msh_carrier_iq_t                    grid_iq;
  logic                               delay_valid;
  msh_carrier_iq_t                    delay_iq;
  ce_delay_meta_t                     delay_meta;
  logic                               interp_valid;
  msh_eq_in_t                         interp_data;
  logic             [  SYM_CNT_W-1:0] count_minus3;
  msh_freq_interp_e                   interp_mode_q;
  logic signed      [  WIN_POS_W-1:0] turn_offset_q;
  logic                               last_seen_q;
  logic             [ GRID_IDX_W-1:0] last_grid_q;
  logic             [      SET_W-1:0] wiener_set;
  ce_coef_t         [WIENER_TAPS-1:0] wiener_coefs;
  // checked in the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               wiener_filled;
  logic                               wiener_use;
  /* verilator lint_on UNUSEDSIGNAL */

  if (BRANCH < 0 || BRANCH >= ANTENNAS) begin : g_bad_branch
    $error("msh_chan_est: BRANCH must lie in 0 .. ANTENNAS-1");
  end

  // A drop of this branch restarts the instance as an invalidate does
  assign restart = ce_invalidate || track_ce_drop;

  assign mode_log2 = 4'(fft_log2(track_all_mode));
  assign accept_start   = seq_all_sym_start && !seq_all_search && seq_all_branch_valid
      && (state_q == CE_IDLE) && !restart;
  assign accept_carrier = seq_all_valid && (state_q == CE_INGEST) && !restart;
  assign finalize = (state_q == CE_TAIL) && (tail_left_q == '0) && !restart;
  assign flush_issue    = (state_q == CE_FLUSH) && (flush_left_q != '0) && !strobe_last_q
      && !valid_s0_q && !flush_strobe_q && !restart;
  assign strobe = valid_s0_q || flush_strobe_q;
  assign count_minus3   = (seq_all_tag.count >= SYM_CNT_W'(3)) ? seq_all_tag.count - SYM_CNT_W'(3)
                                                                : seq_all_tag.count + SYM_MOD_VALUE
                                                                  - SYM_CNT_W'(3);

  assign count_minus1 = (seq_all_tag.count != '0) ? seq_all_tag.count - 1'b1
                                                    : SYM_MOD_VALUE - SYM_CNT_W'(1);

  // The slot written last holds the previous symbol
  always_comb begin
    case (ring_slot_q)
      2'd1: begin
        previous_slot = 2'd0;
        previous_valid = ring_valid_q[0];
        previous_count = ring_tag_q[0].count;
        previous_win_pos = ring_tag_q[0].win_pos;
      end
      2'd2: begin
        previous_slot = 2'd1;
        previous_valid = ring_valid_q[1];
        previous_count = ring_tag_q[1].count;
        previous_win_pos = ring_tag_q[1].win_pos;
      end
      default: begin
        previous_slot = 2'd2;
        previous_valid = ring_valid_q[2];
        previous_count = ring_tag_q[2].count;
        previous_win_pos = ring_tag_q[2].win_pos;
      end
    endcase
  end

  // The ring slot being overwritten holds the delayed symbol
  always_comb begin
    case (ring_slot_q)
      2'd1: begin
        slot_valid       = ring_valid_q[1];
        slot_tag         = ring_tag_q[1];
        slot_class       = ring_class_q[1];
        slot_class_valid = ring_class_valid_q[1];
      end
      2'd2: begin
        slot_valid       = ring_valid_q[2];
        slot_tag         = ring_tag_q[2];
        slot_class       = ring_class_q[2];
        slot_class_valid = ring_class_valid_q[2];
      end
      default: begin
        slot_valid       = ring_valid_q[0];
        slot_tag         = ring_tag_q[0];
        slot_class       = ring_class_q[0];
        slot_class_valid = ring_class_valid_q[0];
      end
    endcase
  end

  // Symbol sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= CE_IDLE;
      flush_left_q   <= '0;
      tail_left_q    <= '0;
      flush_strobe_q <= 1'b0;
      strobe_last_q  <= 1'b0;
      load_q         <= 1'b0;
    end else begin
      load_q         <= accept_start;
      flush_strobe_q <= flush_issue;
      strobe_last_q  <= strobe;
      if (restart) begin
        state_q <= CE_IDLE;
      end else begin
        case (state_q)
          CE_IDLE: begin
            if (accept_start) begin
              state_q <= CE_INGEST;
            end
          end
          CE_INGEST: begin
            if (seq_all_sym_end) begin
              state_q      <= CE_FLUSH;
              flush_left_q <= FLUSH_W'(LOOKAHEAD);
            end
          end
          CE_FLUSH: begin
            if (flush_issue) begin
              flush_left_q <= flush_left_q - 1'b1;
            end
            if (flush_left_q == '0 && !flush_strobe_q) begin
              state_q     <= CE_TAIL;
              tail_left_q <= TAIL_W'(TAIL_CLOCKS);
            end
          end
          default: begin
            if (tail_left_q == '0) begin
              state_q <= CE_IDLE;
            end else begin
              tail_left_q <= tail_left_q - 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Symbol context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_tag_q   <= '0;
      delayed_valid_q <= 1'b0;
      measure_q       <= 1'b0;
      target_count_q  <= '0;
      sym_class_q     <= '0;
      fft_log2_q      <= 4'd13;
      epoch_q         <= 1'b0;
      interp_mode_q   <= INTERP_LINEAR;
      turn_offset_q   <= '0;
    end else if (accept_start) begin
      current_tag_q   <= seq_all_tag;
      turn_offset_q   <= ft_ce_target_valid ? $signed(ft_ce_target_pos - seq_all_tag.win_pos) : '0;
      delayed_valid_q <= slot_valid;
      measure_q       <= !slot_valid && previous_valid && (previous_count == count_minus1);
      target_count_q  <= slot_valid ? slot_tag.count : count_minus3;
      // the pilot class moves on by one a symbol
      sym_class_q     <= slot_class + (seq_all_tag.count[1:0] - slot_tag.count[1:0]);
      fft_log2_q      <= mode_log2;
      epoch_q         <= ~epoch_q;
      interp_mode_q   <= cfg.freq_interp;
    end
  end

  // Top grid position of the symbol, known once its last carrier has come in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen_q <= 1'b0;
      last_grid_q <= '0;
    end else if (accept_start) begin
      last_seen_q <= 1'b0;
    end else if (accept_carrier && seq_all_carrier.flags.last) begin
      last_seen_q <= 1'b1;
      last_grid_q <= grid_count_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_delta_q <= '0;
    end else if (load_q) begin
      data_delta_q <= (measure_q ? previous_win_pos : slot_tag.win_pos) - current_tag_q.win_pos;
    end
  end

  // Ring slots and their tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_slot_q        <= '0;
      ring_valid_q       <= '0;
      ring_class_valid_q <= '0;
      for (int slot = 0; slot < RING_SLOTS; slot++) begin
        ring_tag_q[slot]   <= '0;
        ring_class_q[slot] <= '0;
      end
    end else if (restart) begin
      ring_valid_q <= '0;
    end else if (finalize) begin
      for (int slot = 0; slot < RING_SLOTS; slot++) begin
        if (ring_slot_q == 2'(slot)) begin
          ring_valid_q[slot]       <= 1'b1;
          ring_tag_q[slot]         <= current_tag_q;
          ring_class_q[slot]       <= class_q;
          ring_class_valid_q[slot] <= class_valid_q;
        end
      end
      ring_slot_q <= (ring_slot_q == 2'd2) ? 2'd0 : ring_slot_q + 1'b1;
    end
  end

  // Carrier input and grid counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0_q    <= 1'b0;
      grid_count_q  <= '0;
      residue_q     <= '0;
      class_q       <= '0;
      class_valid_q <= 1'b0;
    end else begin
      valid_s0_q <= accept_carrier;
      if (accept_start) begin
        grid_count_q  <= '0;
        residue_q     <= '0;
        class_valid_q <= 1'b0;
      end else if (accept_carrier) begin
        if (residue_q == 2'd2) begin
          residue_q    <= '0;
          grid_count_q <= grid_count_q + 1'b1;
        end else begin
          residue_q <= residue_q + 1'b1;
        end
        if (seq_all_carrier.flags.scattered && !class_valid_q) begin
          class_q       <= grid_count_q[1:0];
          class_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_carrier) begin
      entry_s0_q.carrier <= seq_all_carrier;
      entry_s0_q.grid    <= grid_count_q;
      entry_s0_q.residue <= residue_q;
    end
  end

  msh_ce_boost_recip u_boost_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .boost(cfg.pilot_boost),
      .recip(boost_recip),
      .ready(boost_ready)
  );

  msh_ce_pilot_path u_pilot (
      .clk                (clk),
      .rst_n              (rst_n),
      .sym_load           (load_q),
      .sym_count          (current_tag_q.count),
      .sym_win_pos        (current_tag_q.win_pos),
      .sym_target_count   (target_count_q),
      .sym_fft_log2       (fft_log2_q),
      .sym_class          (sym_class_q),
      .boost_recip        (boost_recip),
      .phase_valid        (step_valid),
      .phase_step         (step),
      .phase_slope        (track_ce_phase_slope),
      .table_clear        (restart),
      .table_write        (finalize && class_valid_q),
      .table_count        (current_tag_q.count),
      .table_win_pos      (current_tag_q.win_pos),
      .table_class        (class_q),
      .in_valid           (valid_s0_q && (entry_s0_q.residue == 2'd0)),
      .in_epoch           (epoch_q),
      .in_grid            (entry_s0_q.grid),
      .in_scattered       (entry_s0_q.carrier.flags.scattered),
      .in_prbs            (entry_s0_q.carrier.flags.prbs),
      .in_bin             (entry_s0_q.carrier.bin),
      .in_iq              (entry_s0_q.carrier.iq),
      .grid_valid         (grid_valid),
      .grid_epoch         (grid_epoch),
      .grid_index         (grid_index),
      .grid_estimate_valid(grid_estimate_valid),
      .grid_iq            (grid_iq),
      .sym_interpolated   (sym_interpolated)
  );

  msh_ce_data_delay u_delay (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (restart),
      .ring_slot  (ring_slot_q),
      .read_enable(delayed_valid_q),
      .side_enable(measure_q),
      .side_slot  (previous_slot),
      .delta      (data_delta_q),
      .window_log2(fft_log2_q),
      .strobe     (strobe),
      .push_valid (valid_s0_q),
      .push_entry (entry_s0_q),
      .out_valid  (delay_valid),
      .out_iq     (delay_iq),
      .out_meta   (delay_meta),
      .out_current(delay_current)
  );

  // Own step from the previous symbol, used only until the tracking unit's first step
  msh_ce_phase_meas u_phase_meas (
      .clk        (clk),
      .rst_n      (rst_n),
      .sym_start  (accept_start),
      .in_valid   (delay_valid && measure_q && delay_meta.flags.continual && state_q != CE_IDLE),
      .in_current (delay_current),
      .in_previous(delay_iq),
      .sym_finish (finalize && measure_q),
      .step_valid (own_step_valid),
      .step       (own_step)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_seen_q <= 1'b0;
    end else if (track_ce_phase_valid) begin
      track_seen_q <= 1'b1;
    end
  end

  assign step_valid                = track_ce_phase_valid || (own_step_valid && !track_seen_q);
  assign step                      = track_ce_phase_valid ? track_ce_phase_step : own_step;

  assign grid_value.grid           = grid_index;
  assign grid_value.epoch          = grid_epoch;
  assign grid_value.estimate_valid = grid_estimate_valid;
  assign grid_value.iq             = grid_iq;

  msh_ce_wiener_cache u_wiener (
      .clk      (clk),
      .rst_n    (rst_n),
      .sweep    (state_q == CE_IDLE && cfg.freq_interp == INTERP_WIENER),
      .map_addr (ce_map_wiener_addr),
      .map_data (map_ce_wiener_data),
      .set_index(wiener_set),
      .set_coefs(wiener_coefs),
      .filled   (wiener_filled)
  );

  msh_ce_freq_interp u_freq (
      .clk                (clk),
      .rst_n              (rst_n),
      .mode               (interp_mode_q),
      .turn_load          (load_q),
      .weight             (ce_eq_tag.weight[BRANCH]),
      .turn_offset        (turn_offset_q),
      .turn_fft_log2      (fft_log2_q),
      .epoch              (epoch_q),
      .delayed_class      (slot_class),
      .delayed_class_valid(slot_class_valid),
      .last_seen          (last_seen_q),
      .last_grid          (last_grid_q),
      .ahead_valid        (valid_s0_q && (entry_s0_q.residue == 2'd0)),
      .ahead_grid         (entry_s0_q.grid),
      .ahead_epoch        (epoch_q),
      .grid_valid         (grid_valid),
      .grid_value         (grid_value),
      .data_valid         (delay_valid && !measure_q),
      .data_iq            (delay_iq),
      .data_meta          (delay_meta),
      .set_index          (wiener_set),
      .set_coefs          (wiener_coefs),
      .out_valid          (interp_valid),
      .out_data           (interp_data),
      .out_grid_mismatch  (interp_grid_mismatch),
      .out_wiener_use     (wiener_use)
  );

  // Output decision, in the clock after the pilot path has taken the symbol's weights. Held pilots
  // are still off by the loops' pull-in after a cold start, so we send nothing until a symbol's
  // estimate holds none. The first symbol sent ends the cold start, and later gaps hold as usual.
  assign send_symbol = decide_q && delayed_valid_q && (!cold_start_q || sym_interpolated)
      && !restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_q <= 1'b0;
    end else begin
      decide_q <= load_q && !restart;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cold_start_q <= 1'b1;
    end else if (restart) begin
      cold_start_q <= 1'b1;
    end else if (pwr_ce_warm_start || send_symbol) begin
      cold_start_q <= 1'b0;
    end
  end

  // Equalizer side framing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_open_q   <= 1'b0;
      ce_eq_sym_start <= 1'b0;
      ce_eq_sym_end   <= 1'b0;
      ce_eq_tag       <= '0;
    end else begin
      ce_eq_sym_start <= send_symbol;
      ce_eq_sym_end   <= output_open_q && (restart || finalize);
      if (accept_start) begin
        ce_eq_tag <= slot_tag;
      end
      if (send_symbol) begin
        output_open_q <= 1'b1;
      end else if (restart || finalize) begin
        output_open_q <= 1'b0;
      end
    end
  end

  assign ce_eq_valid = interp_valid && output_open_q;
  assign ce_eq_data  = interp_data;

  // IFFT-load port
  assign load_write  = grid_valid && (grid_epoch == epoch_q) && (state_q != CE_IDLE) && !restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_fft_we     <= 1'b0;
      ce_fft_done   <= 1'b0;
      ce_fft_cancel <= 1'b0;
    end else begin
      ce_fft_we     <= load_write;
      ce_fft_done   <= finalize;
      ce_fft_cancel <= restart && load_open_q;
    end
  end

  // A restart between the first load write and the done ends the load without its done. The FFT
  // would hold its banks for that done, which never comes while the window is stopped, so we send
  // a cancel instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open_q <= 1'b0;
    end else if (restart || finalize) begin
      load_open_q <= 1'b0;
    end else if (load_write) begin
      load_open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (grid_valid) begin
      ce_fft_addr <= (FFT_ADDR_W - 1)'(grid_index);
      if (grid_estimate_valid) begin
        ce_fft_data.re <= FFT_W'(grid_iq.re) <<< FFT_SHIFT;
        ce_fft_data.im <= FFT_W'(grid_iq.im) <<< FFT_SHIFT;
      end else begin
        ce_fft_data <= '0;
      end
    end
  end

  assign ce_fft_win_pos = current_tag_q.win_pos;
  assign ce_fft_tag     = current_tag_q;
  // The cancel keeps our clock on for the clock that lowers it again
  assign ce_pwr_busy    = (|ring_valid_q) || (state_q != CE_IDLE) || ce_fft_cancel;

endmodule
