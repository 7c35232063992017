// Carrier loop. For every tracked symbol that directly follows the previous one, we sum
// Y(l,k) Y*(l-1,k) over the continual pilots, take the mean of the angles of the upper and the
// lower half as the frequency error in turns per symbol, and step a PI loop whose output, in
// carrier spacings, becomes the NCO word at the next symbol boundary. The first error after an
// init seeds the integrator. A window move of d samples between the two symbols turns bin b by
// exactly 2 pi b d / N, so each product is rotated back by that before the sums, and the symbol is
// measured like any other. The sums against the pilot power give the lock indicator and mark a
// symbol whose angles cannot be trusted.

module msh_sync_track_loop
  import msh_pkg::*;
#(
    parameter int PRODUCT_W = 17,
    parameter int POWER_W = 17,
    parameter int ACC_W = 26
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            loop_init,
    input  logic signed    [   PHASE_W-1:0] loop_init_cfo,
    input  logic                            loop_enable,
    input  logic           [           3:0] cfg_kp_shift,
    input  logic           [           3:0] cfg_ki_shift,
    input  logic           [           7:0] cfg_lock_loss_count,
    input  msh_bandwidth_e                  cfg_bandwidth,
    input  msh_mode_e                       loop_mode,
    // carrier stream; of a carrier only its bin and continual flag are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_carrier_t                    seq_all_carrier,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            seq_all_valid,
    input  logic                            seq_all_search,
    // frame fields unused here
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_sym_tag_t                    seq_all_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            seq_all_sym_start,
    input  logic                            seq_all_sym_end,
    // continual-pilot products from the store
    input  logic                            store_loop_valid,
    input  logic signed    [ PRODUCT_W-1:0] store_loop_product_re,
    input  logic signed    [ PRODUCT_W-1:0] store_loop_product_im,
    input  logic           [   POWER_W-1:0] store_loop_power,
    input  logic           [           1:0] store_loop_side,
    input  logic                            win_all_boundary,
    // NCO and lock
    output logic signed    [NCO_FREQ_W-1:0] track_cond_nco_freq,
    output logic                            track_cond_nco_load,
    output logic signed    [   PHASE_W-1:0] loop_phase_error,
    output logic                            loop_measured,
    output logic                            loop_locked,
    output logic                            loop_lock_loss,
    // phase slope for the sampling loop, valid only for a trusted symbol
    output logic                            loop_slope_valid,
    output logic signed    [   PHASE_W-1:0] loop_slope,
    // measured walk and its window move, for the branches' noise sums
    output logic                            loop_measure,
    output logic signed    [ WIN_POS_W-1:0] loop_move
);

  localparam int CORDIC_ITERATIONS = 16;
  localparam int FREQ_FRAC_EXTRA = 8;
  localparam int FREQ_W = 32;
  localparam int SCALE_FRAC_W = 24;
  localparam int SCALE_W = 24;
  localparam int WORD_PRODUCT_W = FREQ_W + SCALE_W;
  localparam int WORD_SHIFT_BASE = SCALE_FRAC_W + PHASE_W + FREQ_FRAC_EXTRA - NCO_FREQ_W;
  localparam int WORD_SHIFTED_W = NCO_FREQ_W + 2;
  localparam int BIN_FIFO_DEPTH = 4;
  localparam int BIN_FIFO_PTR_W = 2;
  localparam int ROTATOR_TAG_W = 2 + POWER_W;
  localparam int STORE_DRAIN = 6 + msh_common_pkg::ROTATOR_LATENCY;
  localparam int SEED_SHIFT = 3;

  // Carrier spacing over the ADC rate is BW / (14 N); the scale keeps BW / 14 at 24 bits
  function automatic logic [SCALE_W-1:0] bandwidth_scale(input msh_bandwidth_e bandwidth);
    case (bandwidth)
      BW_8MHZ: return SCALE_W'(((64'd8 << (SCALE_FRAC_W + 1)) + 64'd14) / 64'd28);
      BW_7MHZ: return SCALE_W'(((64'd7 << (SCALE_FRAC_W + 1)) + 64'd14) / 64'd28);
      BW_6MHZ: return SCALE_W'(((64'd6 << (SCALE_FRAC_W + 1)) + 64'd14) / 64'd28);
      default: return SCALE_W'(((64'd5 << (SCALE_FRAC_W + 1)) + 64'd14) / 64'd28);
    endcase
  endfunction

  // symbol bookkeeping
  logic previous_valid_q;
  logic [SYM_CNT_W-1:0] previous_count_q;
  logic [WIN_POS_W-1:0] previous_win_pos_q;
  logic [SYM_CNT_W-1:0] expected_count;
  logic pilots_q;
  logic measure_q;
  logic signed [WIN_POS_W-1:0] move_q;

  // bins of the pilots in the store
  logic [BIN_FIFO_DEPTH-1:0][BIN_W:0] bin_fifo_q;
  logic [BIN_FIFO_PTR_W-1:0] bin_write_q;
  logic [BIN_FIFO_PTR_W-1:0] bin_read_q;
  logic bin_push;

  // products rotated back by the window move
  logic rotated_valid;
  logic signed [PRODUCT_W-1:0] rotated_re;
  logic signed [PRODUCT_W-1:0] rotated_im;
  logic [ROTATOR_TAG_W-1:0] rotated_tag;
  logic [1:0] rotated_side;
  logic [POWER_W-1:0] rotated_power;

  // sums
  logic signed [ACC_W-1:0] sum_re_q;
  logic signed [ACC_W-1:0] sum_im_q;
  logic [ACC_W-1:0] power_q;
  logic signed [ACC_W-1:0] high_re_q;
  logic signed [ACC_W-1:0] high_im_q;
  logic signed [ACC_W-1:0] low_re_q;
  logic signed [ACC_W-1:0] low_im_q;
  logic [STORE_DRAIN-1:0] end_delay_q;

  // angles
  logic feeding_q;
  logic [1:0] feed_step_q;
  logic [1:0] result_step_q;
  logic signed [ACC_W-1:0] cordic_re;
  logic signed [ACC_W-1:0] cordic_im;
  logic cordic_valid;
  logic [ACC_W-1:0] cordic_magnitude;
  logic signed [PHASE_W-1:0] cordic_angle;
  logic common_valid;
  logic common_low_q;
  logic signed [PHASE_W-1:0] high_angle_q;
  logic signed [PHASE_W-1:0] half_difference;
  logic signed [PHASE_W-1:0] centre_angle;
  logic centre_valid;
  logic low;

  // loop filter, three stages
  logic signed [FREQ_W-1:0] cfo_q;
  logic signed [FREQ_W-1:0] integrator_q;
  logic signed [FREQ_W-1:0] error_wide;
  logic signed [FREQ_W-1:0] ki_term_f1_q;
  logic signed [FREQ_W-1:0] kp_term_f1_q;
  logic signed [FREQ_W-1:0] base_f2_q;
  logic signed [FREQ_W-1:0] seed_term_f1_q;
  logic seeded_q;
  logic filter_f1_q;
  logic filter_f2_q;
  logic signed [FREQ_W-1:0] frequency_q;
  logic filter_done_q;
  logic [7:0] low_count_q;
  logic [8:0] low_count_next;

  // NCO word
  logic init_start_q;
  logic word_init_q;
  logic word_start;
  logic word_busy;
  logic word_product_valid;
  logic signed [WORD_PRODUCT_W-1:0] word_product;
  logic [5:0] mode_shift;
  logic signed [WORD_PRODUCT_W-1:0] word_below;
  logic signed [WORD_SHIFTED_W-1:0] word_shifted_r1_q;
  logic word_half_r1_q;
  logic word_valid_r1_q;
  logic signed [WORD_SHIFTED_W-1:0] word_rounded_r2_q;
  logic word_valid_r2_q;
  logic word_pending_q;
  logic signed [NCO_FREQ_W-1:0] word_q;

  // Measurement gate: the previous tracked symbol has the count one lower
  always_comb begin
    if (previous_count_q == SYM_CNT_W'(SYM_MOD - 1)) begin
      expected_count = '0;
    end else begin
      expected_count = previous_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q <= 1'b0;
      previous_count_q <= '0;
      previous_win_pos_q <= '0;
      measure_q <= 1'b0;
      move_q <= '0;
    end else if (loop_init) begin
      previous_valid_q <= 1'b0;
      measure_q <= 1'b0;
    end else if (seq_all_sym_start) begin
      previous_valid_q <= loop_enable && !seq_all_search;
      previous_count_q <= seq_all_tag.count;
      previous_win_pos_q <= seq_all_tag.win_pos;
      measure_q <= loop_enable && !seq_all_search && previous_valid_q
          && seq_all_tag.count == expected_count;
      move_q <= $signed(seq_all_tag.win_pos - previous_win_pos_q);
    end
  end

  // The store answers the continual pilots of a tracked walk in order, so their bins wait in a
  // FIFO. Like the store, it follows the walk type taken at the symbol start, even across a
  // restart in mid-walk.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilots_q <= 1'b0;
    end else if (seq_all_sym_start) begin
      pilots_q <= loop_enable && !seq_all_search;
    end
  end

  assign bin_push = seq_all_valid && pilots_q && seq_all_carrier.flags.continual;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_write_q <= '0;
      bin_read_q  <= '0;
    end else if (seq_all_sym_start) begin
      bin_write_q <= '0;
      bin_read_q  <= '0;
    end else begin
      if (bin_push) begin
        bin_write_q <= bin_write_q + 1'b1;
      end
      if (store_loop_valid) begin
        bin_read_q <= bin_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bin_push) begin
      bin_fifo_q[bin_write_q] <= seq_all_carrier.bin;
    end
  end

  // Rotate each product back by the move between its two symbols
  msh_rotator #(
      .DATA_W(PRODUCT_W),
      .TAG_W (ROTATOR_TAG_W)
  ) u_move_rotator (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (store_loop_valid && measure_q),
      .in_re      (store_loop_product_re),
      .in_im      (store_loop_product_im),
      .in_bin     (bin_fifo_q[bin_read_q]),
      .in_delta   (move_q),
      .in_fft_log2(4'(fft_log2(loop_mode))),
      .in_tag     ({store_loop_side, store_loop_power}),
      .out_valid  (rotated_valid),
      .out_re     (rotated_re),
      .out_im     (rotated_im),
      .out_tag    (rotated_tag)
  );

  assign loop_measure = measure_q;
  assign loop_move = move_q;

  assign rotated_side = rotated_tag[ROTATOR_TAG_W-1-:2];
  assign rotated_power = rotated_tag[POWER_W-1:0];

  // Pilot sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_re_q  <= '0;
      sum_im_q  <= '0;
      power_q   <= '0;
      high_re_q <= '0;
      high_im_q <= '0;
      low_re_q  <= '0;
      low_im_q  <= '0;
    end else if (seq_all_sym_start) begin
      sum_re_q  <= '0;
      sum_im_q  <= '0;
      power_q   <= '0;
      high_re_q <= '0;
      high_im_q <= '0;
      low_re_q  <= '0;
      low_im_q  <= '0;
    end else if (rotated_valid) begin
      sum_re_q <= sum_re_q + ACC_W'(rotated_re);
      sum_im_q <= sum_im_q + ACC_W'(rotated_im);
      power_q  <= power_q + ACC_W'(rotated_power);
      if (rotated_side[1]) begin
        high_re_q <= high_re_q + ACC_W'(rotated_re);
        high_im_q <= high_im_q + ACC_W'(rotated_im);
      end
      if (rotated_side[0]) begin
        low_re_q <= low_re_q + ACC_W'(rotated_re);
        low_im_q <= low_im_q + ACC_W'(rotated_im);
      end
    end
  end

  // The last product leaves the store and the rotator a few clocks after the symbol end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_delay_q <= '0;
    end else begin
      end_delay_q <= {end_delay_q[STORE_DRAIN-2:0], seq_all_sym_end && measure_q && loop_enable};
    end
  end

  // Angles of the whole sum, the upper half and the lower half, on three clocks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeding_q <= 1'b0;
      feed_step_q <= '0;
      result_step_q <= '0;
      high_angle_q <= '0;
      loop_slope_valid <= 1'b0;
      loop_slope <= '0;
    end else begin
      loop_slope_valid <= 1'b0;
      if (end_delay_q[STORE_DRAIN-1]) begin
        feeding_q   <= 1'b1;
        feed_step_q <= '0;
      end else if (feeding_q) begin
        feed_step_q <= feed_step_q + 1'b1;
        feeding_q   <= (feed_step_q != 2'd2);
      end
      if (cordic_valid) begin
        result_step_q <= (result_step_q == 2'd2) ? 2'd0 : result_step_q + 1'b1;
        if (result_step_q == 2'd1) begin
          high_angle_q <= cordic_angle;
        end
        if (result_step_q == 2'd2) begin
          loop_slope_valid <= loop_enable && !common_low_q;
          loop_slope <= half_difference;
        end
      end
    end
  end

  always_comb begin
    case (feed_step_q)
      2'd0: begin
        cordic_re = sum_re_q;
        cordic_im = sum_im_q;
      end
      2'd1: begin
        cordic_re = high_re_q;
        cordic_im = high_im_q;
      end
      default: begin
        cordic_re = low_re_q;
        cordic_im = low_im_q;
      end
    endcase
  end

  msh_cordic_vec #(
      .IN_W      (ACC_W),
      .PHASE_W   (PHASE_W),
      .ITERATIONS(CORDIC_ITERATIONS)
  ) u_angle (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (feeding_q),
      .in_re        (cordic_re),
      .in_im        (cordic_im),
      .out_valid    (cordic_valid),
      .out_magnitude(cordic_magnitude),
      .out_angle    (cordic_angle)
  );

  assign common_valid = cordic_valid && (result_step_q == 2'd0);
  assign centre_valid = cordic_valid && (result_step_q == 2'd2);

  // The angle of the whole sum leans towards the stronger half by the phase slope, which is
  // large until the sampling loop has pulled in, so the error is taken at the band centre as the
  // mean of the two half angles. The difference wraps like the angles, which keeps the mean right
  // for slopes up to half a turn.
  assign half_difference = high_angle_q - cordic_angle;
  assign centre_angle = cordic_angle + (half_difference >>> 1);

  // A symbol is low when twice the magnitude of the sum is at most the pilot power. Pilots
  // that all round to zero in the store give a sum and a power of zero, so they read as low.
  assign low = ({1'b0, cordic_magnitude} << 1) <= {1'b0, power_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      common_low_q <= 1'b0;
    end else if (common_valid) begin
      common_low_q <= low;
    end
  end

  // PI loop in carrier spacings with FREQ_FRAC_EXTRA more fraction bits than the angle
  assign error_wide = FREQ_W'(centre_angle) <<< FREQ_FRAC_EXTRA;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ki_term_f1_q <= '0;
      kp_term_f1_q <= '0;
      base_f2_q <= '0;
      seed_term_f1_q <= '0;
      seeded_q <= 1'b0;
      filter_f1_q <= 1'b0;
      filter_f2_q <= 1'b0;
      filter_done_q <= 1'b0;
      cfo_q <= '0;
      integrator_q <= '0;
      frequency_q <= '0;
      low_count_q <= '0;
      loop_phase_error <= '0;
      loop_measured <= 1'b0;
      loop_lock_loss <= 1'b0;
    end else begin
      loop_measured  <= 1'b0;
      loop_lock_loss <= 1'b0;
      filter_f1_q    <= 1'b0;
      filter_f2_q    <= filter_f1_q && !loop_init;
      filter_done_q  <= filter_f2_q && !loop_init;
      if (loop_init) begin
        cfo_q <= FREQ_W'(loop_init_cfo) <<< FREQ_FRAC_EXTRA;
        integrator_q <= '0;
        frequency_q <= FREQ_W'(loop_init_cfo) <<< FREQ_FRAC_EXTRA;
        low_count_q <= '0;
        seeded_q <= 1'b0;
      end else begin
        if (centre_valid && loop_enable) begin
          // A low symbol (a fade, a timing step of the channel) gives a meaningless angle, so
          // it counts towards loss of lock but steers neither loop
          filter_f1_q <= !common_low_q;
          ki_term_f1_q <= error_wide >>> cfg_ki_shift;
          kp_term_f1_q <= error_wide >>> cfg_kp_shift;
          seed_term_f1_q <= error_wide - (error_wide >>> SEED_SHIFT);
          loop_phase_error <= centre_angle;
          loop_measured <= 1'b1;
          if (common_low_q) begin
            low_count_q <= low_count_next[8] ? low_count_q : low_count_next[7:0];
            loop_lock_loss <= (cfg_lock_loss_count != '0)
                && (low_count_next >= {1'b0, cfg_lock_loss_count});
          end else begin
            low_count_q <= '0;
          end
        end

        // The acquisition's fractional offset can be well out, which the PI loop takes many
        // symbols to remove, and the channel estimate loses magnitude meanwhile because it
        // interpolates pilots whose phases differ. So the first error, measured with the initial
        // word in force on both symbols, is loaded whole. The error in turns per symbol is the
        // offset times 1 + Ng/N, and the seed takes 7/8 of it, within 10% for every guard. The
        // second error is left to the PI loop because whether the seed was already in force for
        // it depends on the processing latency, and averaging it in as a fresh estimate halves
        // the seed whenever it was.
        if (filter_f1_q) begin
          base_f2_q <= seeded_q ? cfo_q + kp_term_f1_q : cfo_q;
          seeded_q  <= 1'b1;
          if (!seeded_q) begin
            integrator_q <= seed_term_f1_q;
          end else begin
            integrator_q <= integrator_q + ki_term_f1_q;
          end
        end
        if (filter_f2_q) begin
          frequency_q <= base_f2_q + integrator_q;
        end
      end
    end
  end

  // Run of low symbols plus one; the carry holds the count at its top
  assign low_count_next = {1'b0, low_count_q} + 9'd1;

  // The search or verification that led to TRACK stands for the first measurement
  assign loop_locked = loop_enable && (low_count_q == '0);

  // NCO word = frequency x BW / (14 N), rounded half up and saturated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_start_q <= 1'b0;
      word_init_q  <= 1'b0;
    end else begin
      init_start_q <= loop_init;
      if (init_start_q) begin
        word_init_q <= 1'b1;
      end else if (filter_done_q) begin
        word_init_q <= 1'b0;
      end
    end
  end

  assign word_start = init_start_q || filter_done_q;

  msh_sync_track_mult #(
      .A_W(FREQ_W),
      .B_W(SCALE_W)
  ) u_word_mult (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_start   (word_start),
      .in_a       (frequency_q),
      .in_b       (bandwidth_scale(cfg_bandwidth)),
      .mult_busy  (word_busy),
      .out_valid  (word_product_valid),
      .out_product(word_product)
  );

  assign mode_shift = 6'(WORD_SHIFT_BASE) + 6'(fft_log2(loop_mode));
  assign word_below = word_product >>> (mode_shift - 1'b1);

  // Rounding: the bit below the cut is added after the shift
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_r1_q   <= 1'b0;
      word_valid_r2_q   <= 1'b0;
      word_shifted_r1_q <= '0;
      word_half_r1_q    <= 1'b0;
      word_rounded_r2_q <= '0;
    end else begin
      word_valid_r1_q <= word_product_valid && !word_start;
      word_valid_r2_q <= word_valid_r1_q && !word_start;
      if (word_product_valid) begin
        word_shifted_r1_q <= WORD_SHIFTED_W'(word_below >>> 1);
        word_half_r1_q    <= word_below[0];
      end
      if (word_valid_r1_q) begin
        word_rounded_r2_q <= word_shifted_r1_q + WORD_SHIFTED_W'(word_half_r1_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_pending_q <= 1'b0;
      word_q <= '0;
    end else begin
      if (word_valid_r2_q) begin
        if (word_rounded_r2_q > WORD_SHIFTED_W'((64'sd1 <<< (NCO_FREQ_W - 1)) - 1)) begin
          word_q <= NCO_FREQ_W'((64'sd1 <<< (NCO_FREQ_W - 1)) - 1);
        end else if (word_rounded_r2_q < WORD_SHIFTED_W'(-(64'sd1 <<< (NCO_FREQ_W - 1)))) begin
          word_q <= NCO_FREQ_W'(-(64'sd1 <<< (NCO_FREQ_W - 1)));
        end else begin
          word_q <= word_rounded_r2_q[NCO_FREQ_W-1:0];
        end
        word_pending_q <= 1'b1;
      end else if (track_cond_nco_load || loop_init) begin
        word_pending_q <= 1'b0;
      end
    end
  end

  // The first word goes out at once, loop updates at the next symbol boundary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_cond_nco_freq <= '0;
      track_cond_nco_load <= 1'b0;
    end else begin
      track_cond_nco_load <= 1'b0;
      if (word_pending_q && !track_cond_nco_load && !word_busy
          && (word_init_q || win_all_boundary)) begin
        track_cond_nco_freq <= word_q;
        track_cond_nco_load <= 1'b1;
      end
    end
  end

endmodule
