// Sampling loop. The phase slope across the band, the angle between the upper and the lower half
// of the continual-pilot products, is turned into a relative sampling offset by a shift for the
// transform size, filtered by a PI loop, scaled by the nominal resampler ratio 14 / BW and loaded
// into the resampler at the next symbol boundary.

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

  // offset in units of 2^-40, ratio 14 / BW with 16 fraction bits
  localparam int OFFSET_FRAC_W = 40;
  localparam int OFFSET_W = 48;
  localparam int RATIO_FRAC_W = 16;
  localparam int RATIO_W = 18;
  localparam int PRODUCT_W = OFFSET_W + RATIO_W;
  localparam int STEP_W = 5;
  localparam int CORR_SHIFT = OFFSET_FRAC_W + RATIO_FRAC_W - RATE_FRAC_W;
  localparam int ERROR_LIMIT_LOG2 = 14;
  localparam logic signed [OFFSET_W-1:0] ERROR_LIMIT = OFFSET_W'(1) <<< (OFFSET_FRAC_W
      - ERROR_LIMIT_LOG2);

  localparam logic signed [PRODUCT_W-1:0] CORR_MAX = {
    {(PRODUCT_W - RATE_W + 1) {1'b0}}, {(RATE_W - 1) {1'b1}}
  };
  localparam logic signed [PRODUCT_W-1:0] CORR_MIN = {
    {(PRODUCT_W - RATE_W + 1) {1'b1}}, {(RATE_W - 1) {1'b0}}
  };

  function automatic logic [RATIO_W-1:0] nominal_ratio(input msh_bandwidth_e bandwidth);
    case (bandwidth)
      BW_8MHZ: return RATIO_W'(((64'd14 << (RATIO_FRAC_W + 1)) + 64'd8) / 64'd16);
      BW_7MHZ: return RATIO_W'(((64'd14 << (RATIO_FRAC_W + 1)) + 64'd7) / 64'd14);
      BW_6MHZ: return RATIO_W'(((64'd14 << (RATIO_FRAC_W + 1)) + 64'd6) / 64'd12);
      default: return RATIO_W'(((64'd14 << (RATIO_FRAC_W + 1)) + 64'd5) / 64'd10);
    endcase
  endfunction

  typedef enum logic [1:0] {
    RATE_IDLE,
    RATE_MULTIPLY,
    RATE_ROUND
  } rate_state_e;

  logic signed [OFFSET_W-1:0] error_offset;
  logic signed [OFFSET_W-1:0] error_limited;
  logic signed [OFFSET_W-1:0] integrator_q;
  logic signed [OFFSET_W-1:0] offset_q;
  logic filter_step_q;
  logic seeded_q;
  rate_state_e state_q;
  logic [STEP_W-1:0] step_q;
  logic [RATIO_W-1:0] ratio_q;
  logic signed [PRODUCT_W-1:0] product_q;
  logic signed [PRODUCT_W-1:0] rounded;
  logic pending_q;
  logic signed [RATE_W-1:0] corr_q;

  // A slope of s turns over about N/2 bins is an offset of -2 s / N; the symbol length factor
  // 1 + Ng/N is left to the loop gain
  assign error_offset = -((OFFSET_W'(loop_slope) <<< (OFFSET_FRAC_W - PHASE_W + 1)) >>> fft_log2(
      rate_mode
  ));

  // A timing step of the channel (a delay change, an echo appearing) shows as one large slope,
  // wrapped to anything up to half a turn, so we limit each measurement to 2^-14 (61 ppm). That
  // is above the 50 ppm the loop must pull in, and such a symbol only nudges the loop.
  always_comb begin
    if (error_offset > ERROR_LIMIT) error_limited = ERROR_LIMIT;
    else if (error_offset < -ERROR_LIMIT) error_limited = -ERROR_LIMIT;
    else error_limited = error_offset;
  end

  // PI loop. The first measurement after a clear is taken whole into the integrator, because an
  // 8K symbol drifts by half a sample at 50 ppm and the channel estimate cannot follow a drift
  // while the PI loop pulls in.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrator_q <= '0;
      offset_q <= '0;
      filter_step_q <= 1'b0;
      seeded_q <= 1'b0;
    end else if (rate_clear) begin
      integrator_q <= '0;
      offset_q <= '0;
      filter_step_q <= 1'b0;
      seeded_q <= 1'b0;
    end else begin
      filter_step_q <= 1'b0;
      if (loop_slope_valid && rate_enable) begin
        filter_step_q <= 1'b1;
        seeded_q <= 1'b1;
        if (!seeded_q) begin
          integrator_q <= error_limited;
          offset_q <= error_limited;
        end else begin
          integrator_q <= integrator_q + (error_limited >>> cfg_ki_shift);
          offset_q <= integrator_q + (error_limited >>> cfg_ki_shift)
              + (error_limited >>> cfg_kp_shift);
        end
      end
    end
  end

  // Correction = offset x 14 / BW, by shift and add
  assign rounded = (product_q + (PRODUCT_W'(1) <<< (CORR_SHIFT - 1))) >>> CORR_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RATE_IDLE;
      step_q <= '0;
      ratio_q <= '0;
      product_q <= '0;
      pending_q <= 1'b0;
      corr_q <= '0;
    end else if (rate_clear) begin
      state_q <= RATE_IDLE;
      corr_q <= '0;
      pending_q <= 1'b1;
    end else begin
      case (state_q)
        RATE_IDLE: begin
          if (filter_step_q) begin
            state_q <= RATE_MULTIPLY;
            step_q <= '0;
            ratio_q <= nominal_ratio(cfg_bandwidth);
            product_q <= '0;
          end
        end
        RATE_MULTIPLY: begin
          if (ratio_q[0]) begin
            product_q <= product_q + (PRODUCT_W'(offset_q) <<< step_q);
          end
          ratio_q <= ratio_q >> 1;
          step_q  <= step_q + 1'b1;
          if (step_q == STEP_W'(RATIO_W - 1)) begin
            state_q <= RATE_ROUND;
          end
        end
        default: begin
          state_q <= RATE_IDLE;
          if (rounded > CORR_MAX) begin
            corr_q <= CORR_MAX[RATE_W-1:0];
          end else if (rounded < CORR_MIN) begin
            corr_q <= CORR_MIN[RATE_W-1:0];
          end else begin
            corr_q <= rounded[RATE_W-1:0];
          end
          pending_q <= 1'b1;
        end
      endcase
      if (track_rsmp_rate_load) begin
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
      if (pending_q && !track_rsmp_rate_load && (win_all_boundary || !rate_enable)) begin
        track_rsmp_rate_corr <= corr_q;
        track_rsmp_rate_load <= 1'b1;
      end
    end
  end

endmodule
