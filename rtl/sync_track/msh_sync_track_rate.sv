// Sampling loop. The phase slope across the band, the angle between the upper and the lower half
// of the continual-pilot products, is turned into a relative sampling offset by a shift for the
// transform size and filtered by a PI loop. The first two measurements seed the integrator (the
// first alone, then their mean), and later ones step the PI loop. The result is scaled by the
// nominal resampler ratio 14 / BW and loaded into the resampler at the next symbol boundary.

module msh_sync_track_rate
  import msh_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         rate_clear,
    input  logic                         rate_enable,
    input  logic           [        3:0] cfg_kp_shift,
    input  logic           [        3:0] cfg_ki_shift,
    input  msh_bandwidth_e               cfg_bandwidth,
    input  msh_mode_e                    rate_mode,
    input  logic                         loop_slope_valid,
    input  logic signed    [PHASE_W-1:0] loop_slope,
    input  logic                         win_all_boundary,
    output logic signed    [ RATE_W-1:0] track_rsmp_rate_corr,
    output logic                         track_rsmp_rate_load
);

  // offset in units of 2^-40, ratio 14 / BW with 16 fraction bits; 32 bits hold +-1953 ppm
  localparam int OFFSET_FRAC_W = 40;
  localparam int OFFSET_W = 32;
  localparam int SLOPE_W = OFFSET_FRAC_W + 1;
  localparam int RATIO_FRAC_W = 16;
  localparam int RATIO_W = 18;
  localparam int PRODUCT_W = OFFSET_W + RATIO_W;
  localparam int CORR_SHIFT = OFFSET_FRAC_W + RATIO_FRAC_W - RATE_FRAC_W;
  localparam int SHIFTED_W = RATE_W + 1;
  localparam int ERROR_LIMIT_LOG2 = 14;
  localparam logic signed [OFFSET_W-1:0] ERROR_LIMIT = OFFSET_W'(1) <<< (OFFSET_FRAC_W
      - ERROR_LIMIT_LOG2);
  localparam logic signed [SHIFTED_W-1:0] CORR_MAX = SHIFTED_W'((64'sd1 <<< (RATE_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] CORR_MIN = SHIFTED_W'(-(64'sd1 <<< (RATE_W - 1)));
  localparam int SEED_COUNT = 2;
  localparam logic signed [OFFSET_W-1:0] INTEGRATOR_LIMIT = OFFSET_W'(1) <<< (OFFSET_FRAC_W - 11);

  function automatic logic [RATIO_W-1:0] nominal_ratio(input msh_bandwidth_e bandwidth);
    case (bandwidth)
      BW_8MHZ: return RATIO_W'(((64'd14 << (RATIO_FRAC_W + 1)) + 64'd8) / 64'd16);
      BW_7MHZ: return RATIO_W'(((64'd14 << (RATIO_FRAC_W + 1)) + 64'd7) / 64'd14);
      BW_6MHZ: return RATIO_W'(((64'd14 << (RATIO_FRAC_W + 1)) + 64'd6) / 64'd12);
      default: return RATIO_W'(((64'd14 << (RATIO_FRAC_W + 1)) + 64'd5) / 64'd10);
    endcase
  endfunction

  // measurement stages
  logic                        error_valid_e1_q;
  logic signed [ OFFSET_W-1:0] error_e1_q;
  logic                        error_valid_e2_q;
  logic signed [ OFFSET_W-1:0] limited_e2_q;
  logic                        error_valid_e3_q;
  logic signed [ OFFSET_W-1:0] limited_e3_q;
  logic signed [ OFFSET_W-1:0] ki_term_e3_q;
  logic signed [ OFFSET_W-1:0] kp_term_e3_q;

  // filter
  logic        [          1:0] seeds_q;
  logic                        step_f1_q;
  logic                        seeding_f1_q;
  logic signed [ OFFSET_W-1:0] kp_term_f1_q;
  logic signed [ OFFSET_W-1:0] integrator_q;
  logic                        integrator_free;
  logic signed [ OFFSET_W-1:0] offset_q;
  logic                        filter_done_q;

  // correction
  logic                        product_live_q;
  logic                        mult_busy;
  logic                        product_valid;
  logic signed [PRODUCT_W-1:0] product;
  logic                        round_valid_r1_q;
  logic signed [SHIFTED_W-1:0] shifted_r1_q;
  logic                        half_r1_q;
  logic                        round_valid_r2_q;
  logic signed [SHIFTED_W-1:0] rounded_r2_q;
  logic                        pending_q;
  logic signed [   RATE_W-1:0] corr_q;

  // A slope of s turns over about N/2 bins is an offset of -2 s / N; the symbol length factor
  // 1 + Ng/N is left to the loop gain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_e1_q <= 1'b0;
      error_e1_q <= '0;
    end else begin
      error_valid_e1_q <= loop_slope_valid && rate_enable && !rate_clear;
      if (loop_slope_valid) begin
        error_e1_q <= OFFSET_W'(-((SLOPE_W'(loop_slope) <<< (OFFSET_FRAC_W - PHASE_W + 1))
            >>> fft_log2(rate_mode)));
      end
    end
  end

  // A timing step of the channel (a delay change, an echo appearing) shows as one large slope,
  // wrapped to anything up to half a turn, so each measurement is limited to 2^-14 (61 ppm). That
  // is above the 50 ppm the loop must pull in, and such a symbol only nudges the loop. A limited
  // measurement still seeds the loop, because the pilot power on a frequency-selective channel
  // moves the centres of the halves, and a true offset near the limit can read beyond it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_e2_q <= 1'b0;
      limited_e2_q <= '0;
      error_valid_e3_q <= 1'b0;
      limited_e3_q <= '0;
      ki_term_e3_q <= '0;
      kp_term_e3_q <= '0;
    end else begin
      error_valid_e2_q <= error_valid_e1_q && !rate_clear;
      error_valid_e3_q <= error_valid_e2_q && !rate_clear;
      if (error_valid_e1_q) begin
        if (error_e1_q > ERROR_LIMIT) begin
          limited_e2_q <= ERROR_LIMIT;
        end else if (error_e1_q < -ERROR_LIMIT) begin
          limited_e2_q <= -ERROR_LIMIT;
        end else begin
          limited_e2_q <= error_e1_q;
        end
      end
      if (error_valid_e2_q) begin
        limited_e3_q <= limited_e2_q;
        ki_term_e3_q <= limited_e2_q >>> cfg_ki_shift;
        kp_term_e3_q <= limited_e2_q >>> cfg_kp_shift;
      end
    end
  end

  // The integrator stops growing at 2^-11 (488 ppm), far beyond any offset the loop can see, so
  // a loop that runs away never wraps. The test runs beside the add, on the registered value.
  assign integrator_free = (integrator_q < INTEGRATOR_LIMIT && integrator_q > -INTEGRATOR_LIMIT)
      || (integrator_q[OFFSET_W-1] != ki_term_e3_q[OFFSET_W-1]);

  // Seeding, then the PI loop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeds_q <= '0;
      step_f1_q <= 1'b0;
      seeding_f1_q <= 1'b0;
      kp_term_f1_q <= '0;
      integrator_q <= '0;
      offset_q <= '0;
      filter_done_q <= 1'b0;
    end else if (rate_clear) begin
      seeds_q <= '0;
      step_f1_q <= 1'b0;
      seeding_f1_q <= 1'b0;
      integrator_q <= '0;
      offset_q <= '0;
      filter_done_q <= 1'b0;
    end else begin
      step_f1_q <= 1'b0;
      filter_done_q <= step_f1_q;
      if (error_valid_e3_q) begin
        if (seeds_q == 2'd0) begin
          integrator_q <= limited_e3_q;
          seeds_q <= 2'd1;
          step_f1_q <= 1'b1;
          seeding_f1_q <= 1'b1;
        end else if (seeds_q < 2'(SEED_COUNT)) begin
          integrator_q <= (integrator_q + limited_e3_q) >>> 1;
          seeds_q <= seeds_q + 1'b1;
          step_f1_q <= 1'b1;
          seeding_f1_q <= 1'b1;
        end else begin
          if (integrator_free) begin
            integrator_q <= integrator_q + ki_term_e3_q;
          end
          kp_term_f1_q <= kp_term_e3_q;
          step_f1_q <= 1'b1;
          seeding_f1_q <= 1'b0;
        end
      end
      if (step_f1_q) begin
        offset_q <= seeding_f1_q ? integrator_q : integrator_q + kp_term_f1_q;
      end
    end
  end

  // Correction = offset x 14 / BW, rounded half up and saturated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_live_q <= 1'b0;
    end else if (rate_clear) begin
      product_live_q <= 1'b0;
    end else if (filter_done_q) begin
      product_live_q <= 1'b1;
    end
  end

  msh_sync_track_mult #(
      .A_W(OFFSET_W),
      .B_W(RATIO_W)
  ) u_ratio_mult (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_start   (filter_done_q),
      .in_a       (offset_q),
      .in_b       (nominal_ratio(cfg_bandwidth)),
      .mult_busy  (mult_busy),
      .out_valid  (product_valid),
      .out_product(product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_valid_r1_q <= 1'b0;
      round_valid_r2_q <= 1'b0;
      shifted_r1_q <= '0;
      half_r1_q <= 1'b0;
      rounded_r2_q <= '0;
    end else begin
      round_valid_r1_q <= product_valid && product_live_q && !rate_clear && !filter_done_q;
      round_valid_r2_q <= round_valid_r1_q && !rate_clear && !filter_done_q;
      if (product_valid) begin
        shifted_r1_q <= SHIFTED_W'(product >>> CORR_SHIFT);
        half_r1_q <= product[CORR_SHIFT-1];
      end
      if (round_valid_r1_q) begin
        rounded_r2_q <= shifted_r1_q + SHIFTED_W'(half_r1_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      corr_q <= '0;
    end else if (rate_clear) begin
      corr_q <= '0;
      pending_q <= 1'b1;
    end else begin
      if (round_valid_r2_q) begin
        if (rounded_r2_q > CORR_MAX) begin
          corr_q <= CORR_MAX[RATE_W-1:0];
        end else if (rounded_r2_q < CORR_MIN) begin
          corr_q <= CORR_MIN[RATE_W-1:0];
        end else begin
          corr_q <= rounded_r2_q[RATE_W-1:0];
        end
        pending_q <= 1'b1;
      end else if (track_rsmp_rate_load) begin
        pending_q <= 1'b0;
      end
    end
  end

  // Load at the next boundary, or at once while the receiver is stopped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_rsmp_rate_corr <= '0;
      track_rsmp_rate_load <= 1'b0;
    end else begin
      track_rsmp_rate_load <= 1'b0;
      if (pending_q && !track_rsmp_rate_load && !mult_busy
          && (win_all_boundary || !rate_enable)) begin
        track_rsmp_rate_corr <= corr_q;
        track_rsmp_rate_load <= 1'b1;
      end
    end
  end

endmodule
