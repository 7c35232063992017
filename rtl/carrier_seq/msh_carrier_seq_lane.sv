// One branch's carrier values in the sequencer. Each carrier is picked from the branch's group
// slot, loses the lane's block exponent (rounded half up and saturated to CE_W) and is turned by
// the common offset phase. A branch that does not capture in this drain gives zero.

module msh_carrier_seq_lane
  import msh_pkg::*;
  import msh_common_pkg::msh_turn32_t;
#(
    parameter int SHIFT_W    = 6,
    parameter int ROTATION_W = msh_common_pkg::TURN32_W
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            lane_setup,
    input  msh_mode_e                       lane_mode,
    input  logic            [BFP_EXP_W-1:0] lane_exponent,
    input  logic                            lane_capture,
    input  logic                            lane_emit,
    input  msh_fft_word_t   [          3:0] lane_group,
    input  logic            [          1:0] lane_select,
    input  logic                            lane_valid_s1,
    input  logic                            lane_valid_s2,
    input  msh_turn32_t                     lane_rotation,
    output logic            [  SHIFT_W-1:0] lane_shift,
    output logic                            lane_out_valid,
    output msh_carrier_iq_t                 lane_out_iq
);

  localparam int ROTATION_FRAC_W = msh_common_pkg::TURN32_FRAC_W;
  localparam int LEFT_MAX = CE_W;
  localparam int CARRIER_SCALE = SAMPLE_W - CE_W;
  localparam int RIGHT_MAX = (fft_log2(MODE_8K) >> 1) + CARRIER_SCALE;
  localparam int AMOUNT_W = $clog2(((LEFT_MAX > RIGHT_MAX) ? LEFT_MAX : RIGHT_MAX) + 1);
  localparam int ROUNDED_W = FFT_W + 2;
  localparam int WIDE_W = FFT_W + LEFT_MAX;
  localparam logic signed [SHIFT_W-1:0] LEFT_LIMIT = SHIFT_W'(LEFT_MAX);
  localparam logic signed [CE_W-1:0] CE_MAX = {1'b0, {(CE_W - 1) {1'b1}}};
  localparam logic signed [CE_W-1:0] CE_MIN = {1'b1, {(CE_W - 1) {1'b0}}};

  // Saturate a wide value to the carrier width
  function automatic logic signed [CE_W-1:0] saturate(input logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(CE_MAX)) begin
      return CE_MAX;
    end else if (value < WIDE_W'(CE_MIN)) begin
      return CE_MIN;
    end else begin
      return value[CE_W-1:0];
    end
  endfunction

  logic signed     [  SHIFT_W-1:0] exponent_shift;
  logic                            shift_left_q;
  logic            [ AMOUNT_W-1:0] shift_amount_q;
  logic signed     [ROUNDED_W-1:0] shift_round_q;
  msh_fft_word_t                   data_s1_q;
  logic signed     [   WIDE_W-1:0] wide_re_s1;
  logic signed     [   WIDE_W-1:0] wide_im_s1;
  logic signed     [ROUNDED_W-1:0] rounded_re_s1;
  logic signed     [ROUNDED_W-1:0] rounded_im_s1;
  msh_carrier_iq_t                 iq_s2_q;
  logic signed     [     CE_W-1:0] rotated_re;
  logic signed     [     CE_W-1:0] rotated_im;

  // Exponent shift. A left shift is clamped at CE_W, past which every nonzero value saturates,
  // because the exponent port can carry more than the FFT gives. A right shift needs no clamp.
  // The exponent is never negative, so the right shift is at most RIGHT_MAX (10 at CE_W 10),
  // short of the FFT_W + 1 at which every value rounds to zero. The rounding constant is kept per
  // symbol, so the carrier path only sees narrow operands.
  assign exponent_shift = SHIFT_W'(lane_exponent) - SHIFT_W'((fft_log2(
      lane_mode
  ) >> 1) + CARRIER_SCALE);
  assign lane_shift = exponent_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_left_q   <= 1'b1;
      shift_amount_q <= '0;
      shift_round_q  <= '0;
    end else if (lane_setup) begin
      shift_left_q <= (exponent_shift >= 0);
      if (exponent_shift >= 0) begin
        shift_amount_q <= (exponent_shift > LEFT_LIMIT) ? AMOUNT_W'(LEFT_MAX)
            : AMOUNT_W'(exponent_shift);
        shift_round_q <= '0;
      end else begin
        shift_amount_q <= AMOUNT_W'(-exponent_shift);
        shift_round_q  <= ROUNDED_W'(1) <<< (AMOUNT_W'(-exponent_shift) - 1'b1);
      end
    end
  end

  // Stage 1: lane select
  always_ff @(posedge clk) begin
    if (lane_emit) begin
      data_s1_q <= lane_group[lane_select];
    end
  end

  // Stage 2: block exponent out
  assign rounded_re_s1 = ROUNDED_W'(data_s1_q.re) + shift_round_q;
  assign rounded_im_s1 = ROUNDED_W'(data_s1_q.im) + shift_round_q;

  always_comb begin
    if (shift_left_q) begin
      wide_re_s1 = WIDE_W'(data_s1_q.re) <<< shift_amount_q;
      wide_im_s1 = WIDE_W'(data_s1_q.im) <<< shift_amount_q;
    end else begin
      wide_re_s1 = WIDE_W'(rounded_re_s1 >>> shift_amount_q);
      wide_im_s1 = WIDE_W'(rounded_im_s1 >>> shift_amount_q);
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid_s1) begin
      iq_s2_q <= lane_capture ? '{re: saturate(wide_re_s1), im: saturate(wide_im_s1)} : '0;
    end
  end

  // Stage 3: offset phase derotation
  msh_cmul #(
      .A_W  (CE_W),
      .B_W  (ROTATION_W),
      .OUT_W(CE_W),
      .SHIFT(ROTATION_FRAC_W)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_valid_s2),
      .in_a_re  (iq_s2_q.re),
      .in_a_im  (iq_s2_q.im),
      .in_b_re  (lane_rotation.re),
      .in_b_im  (lane_rotation.im),
      .out_valid(lane_out_valid),
      .out_re   (rotated_re),
      .out_im   (rotated_im)
  );

  assign lane_out_iq = '{re: rotated_re, im: rotated_im};

endmodule
