// Carrier loop. For every tracked symbol that directly follows the previous one with the same
// window, we sum Y(l,k) Y*(l-1,k) over the continual pilots, take its angle as the frequency error
// in turns per symbol, and step a PI loop whose output, in carrier spacings, becomes the NCO word
// at the next symbol boundary. The same sum against the pilot power gives the lock indicator.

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
    // carrier stream framing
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
    // phase slope for the sampling loop
    output logic                            loop_slope_valid,
    output logic signed    [   PHASE_W-1:0] loop_slope
);



  localparam int CORDIC_ITERATIONS = 16;
  localparam int FREQ_FRAC_EXTRA = 8;
  localparam int FREQ_W = 32;
  localparam int SCALE_FRAC_W = 24;
  localparam int SCALE_W = 24;
  localparam int PRODUCT_FULL_W = FREQ_W + SCALE_W;
  localparam int STEP_W = 5;
  localparam int WORD_SHIFT_BASE = SCALE_FRAC_W + PHASE_W + FREQ_FRAC_EXTRA - NCO_FREQ_W;

  // Carrier spacing over the ADC rate is BW / (14 N); the scale keeps BW / 14 at 24 bits
  function automatic logic [SCALE_W-1:0] bandwidth_scale(input msh_bandwidth_e bandwidth);
    case (bandwidth)
      BW_8MHZ: return SCALE_W'(((64'd8 << (SCALE_FRAC_W + 1)) + 64'd14) / 64'd28);
      BW_7MHZ: return SCALE_W'(((64'd7 << (SCALE_FRAC_W + 1)) + 64'd14) / 64'd28);
      BW_6MHZ: return SCALE_W'(((64'd6 << (SCALE_FRAC_W + 1)) + 64'd14) / 64'd28);
      default: return SCALE_W'(((64'd5 << (SCALE_FRAC_W + 1)) + 64'd14) / 64'd28);
    endcase
  endfunction

  typedef enum logic [1:0] {
    WORD_IDLE,
    WORD_MULTIPLY,
    WORD_ROUND
  } word_state_e;

  // symbol bookkeeping
  logic previous_valid_q;
  logic [SYM_CNT_W-1:0] previous_count_q;
  logic [WIN_POS_W-1:0] previous_win_pos_q;
  logic [SYM_CNT_W-1:0] expected_count;
  logic measure_q;
  logic signed [ACC_W-1:0] sum_re_q;
  logic signed [ACC_W-1:0] sum_im_q;
  logic [ACC_W-1:0] power_q;
  logic signed [ACC_W-1:0] high_re_q;
  logic signed [ACC_W-1:0] high_im_q;
  logic signed [ACC_W-1:0] low_re_q;
  logic signed [ACC_W-1:0] low_im_q;
  logic feeding_q;
  logic [1:0] feed_step_q;
  logic [1:0] result_step_q;
  logic signed [ACC_W-1:0] cordic_re;
  logic signed [ACC_W-1:0] cordic_im;
  logic common_valid;
  logic signed [PHASE_W-1:0] high_angle_q;

  // angle
  logic cordic_valid;
  logic [ACC_W-1:0] cordic_magnitude;
  logic signed [PHASE_W-1:0] cordic_angle;

  // loop filter
  logic signed [FREQ_W-1:0] cfo_q;
  logic signed [FREQ_W-1:0] integrator_q;
  logic signed [FREQ_W-1:0] error_wide;
  logic signed [FREQ_W-1:0] frequency_q;
  logic filter_step_q;
  logic [7:0] low_count_q;
  logic low;
  logic common_low_q;

  // NCO word
  word_state_e word_state_q;
  logic [STEP_W-1:0] word_step_q;
  logic [SCALE_W-1:0] word_scale_q;
  logic signed [PRODUCT_FULL_W-1:0] word_product_q;
  logic signed [PRODUCT_FULL_W-1:0] word_rounded;
  logic [5:0] word_shift;
  logic [5:0] mode_log2;
  logic word_init_q;
  logic word_pending_q;
  logic signed [NCO_FREQ_W-1:0] word_q;

  // Measurement gate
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
    end else if (loop_init) begin
      previous_valid_q <= 1'b0;
      measure_q <= 1'b0;
    end else if (seq_all_sym_start) begin
      previous_valid_q <= loop_enable && !seq_all_search;
      previous_count_q <= seq_all_tag.count;
      previous_win_pos_q <= seq_all_tag.win_pos;
      measure_q <= loop_enable && !seq_all_search && previous_valid_q
          && seq_all_tag.count == expected_count && seq_all_tag.win_pos == previous_win_pos_q;
    end else if (seq_all_sym_end) begin
      measure_q <= 1'b0;
    end
  end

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
    end else if (store_loop_valid && measure_q) begin
      sum_re_q <= sum_re_q + ACC_W'(store_loop_product_re);
      sum_im_q <= sum_im_q + ACC_W'(store_loop_product_im);
      power_q  <= power_q + ACC_W'(store_loop_power);
      if (store_loop_side[1]) begin
        high_re_q <= high_re_q + ACC_W'(store_loop_product_re);
        high_im_q <= high_im_q + ACC_W'(store_loop_product_im);
      end
      if (store_loop_side[0]) begin
        low_re_q <= low_re_q + ACC_W'(store_loop_product_re);
        low_im_q <= low_im_q + ACC_W'(store_loop_product_im);
      end
    end
  end

  // The last product leaves the store a few clocks after the symbol end
  localparam int STORE_DRAIN = 6;
  logic [STORE_DRAIN-1:0] end_delay_q;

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
          loop_slope <= high_angle_q - cordic_angle;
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

  // PI loop in carrier spacings with FREQ_FRAC_EXTRA more fraction bits than the angle
  assign error_wide = FREQ_W'(cordic_angle) <<< FREQ_FRAC_EXTRA;
  assign low = ({1'b0, cordic_magnitude} << 1) < {1'b0, power_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      common_low_q <= 1'b0;
    end else if (common_valid) begin
      common_low_q <= low;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfo_q <= '0;
      integrator_q <= '0;
      frequency_q <= '0;
      filter_step_q <= 1'b0;
      low_count_q <= '0;
      loop_phase_error <= '0;
      loop_measured <= 1'b0;
      loop_lock_loss <= 1'b0;
    end else begin
      filter_step_q  <= 1'b0;
      loop_measured  <= 1'b0;
      loop_lock_loss <= 1'b0;
      if (loop_init) begin
        cfo_q <= FREQ_W'(loop_init_cfo) <<< FREQ_FRAC_EXTRA;
        integrator_q <= '0;
        frequency_q <= FREQ_W'(loop_init_cfo) <<< FREQ_FRAC_EXTRA;
        low_count_q <= '0;
      end else if (common_valid && loop_enable) begin
        // A low symbol (a fade, a timing step of the channel) gives a meaningless angle, so it
        // counts towards loss of lock but steers neither loop
        if (!low) begin
          integrator_q <= integrator_q + (error_wide >>> cfg_ki_shift);
          frequency_q <= cfo_q + integrator_q + (error_wide >>> cfg_ki_shift)
              + (error_wide >>> cfg_kp_shift);
          filter_step_q <= 1'b1;
        end
        loop_phase_error <= cordic_angle;
        loop_measured <= 1'b1;
        if (low) begin
          low_count_q <= (low_count_q == 8'hFF) ? low_count_q : low_count_q + 1'b1;
          loop_lock_loss <= (cfg_lock_loss_count != '0)
              && (low_count_q + 1'b1 == cfg_lock_loss_count);
        end else begin
          low_count_q <= '0;
        end
      end
    end
  end

  assign loop_locked = loop_enable && (low_count_q == '0);

  // NCO word = frequency x BW / (14 N), by shift and add
  assign mode_log2 = 6'(fft_log2(loop_mode));
  assign word_shift = 6'(WORD_SHIFT_BASE) + mode_log2;
  assign word_rounded = (word_product_q + (PRODUCT_FULL_W'(1) <<< (word_shift - 1'b1)))
      >>> word_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_state_q <= WORD_IDLE;
      word_step_q <= '0;
      word_scale_q <= '0;
      word_product_q <= '0;
      word_init_q <= 1'b0;
      word_pending_q <= 1'b0;
      word_q <= '0;
    end else begin
      case (word_state_q)
        WORD_IDLE: begin
          if (filter_step_q) begin
            word_state_q <= WORD_MULTIPLY;
            word_step_q <= '0;
            word_scale_q <= bandwidth_scale(cfg_bandwidth);
            word_product_q <= '0;
            word_init_q <= 1'b0;
          end
        end
        WORD_MULTIPLY: begin
          if (word_scale_q[0]) begin
            word_product_q <= word_product_q + (PRODUCT_FULL_W'(frequency_q) <<< word_step_q);
          end
          word_scale_q <= word_scale_q >> 1;
          word_step_q  <= word_step_q + 1'b1;
          if (word_step_q == STEP_W'(SCALE_W - 1)) begin
            word_state_q <= WORD_ROUND;
          end
        end
        default: begin
          word_state_q <= WORD_IDLE;
          if (word_rounded > PRODUCT_FULL_W'((64'sd1 <<< (NCO_FREQ_W - 1)) - 1)) begin
            word_q <= NCO_FREQ_W'((64'sd1 <<< (NCO_FREQ_W - 1)) - 1);
          end else if (word_rounded < PRODUCT_FULL_W'(-(64'sd1 <<< (NCO_FREQ_W - 1)))) begin
            word_q <= NCO_FREQ_W'(-(64'sd1 <<< (NCO_FREQ_W - 1)));
          end else begin
            word_q <= word_rounded[NCO_FREQ_W-1:0];
          end
          word_pending_q <= 1'b1;
        end
      endcase
      if (track_cond_nco_load) begin
        word_pending_q <= 1'b0;
      end
      if (loop_init) begin
        word_state_q <= WORD_MULTIPLY;
        word_step_q <= '0;
        word_scale_q <= bandwidth_scale(cfg_bandwidth);
        word_product_q <= '0;
        word_init_q <= 1'b1;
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
      if (word_pending_q && !track_cond_nco_load && (word_init_q || win_all_boundary)) begin
        track_cond_nco_freq <= word_q;
        track_cond_nco_load <= 1'b1;
      end
    end
  end

endmodule
