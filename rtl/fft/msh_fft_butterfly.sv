// Radix-4 (or two radix-2) decimation-in-frequency butterfly with twiddle multiply and the block
// floating point shift. The sums are registered, then the twiddle products as partial products of
// the low and high twiddle halves, then their sums, then the rounded, shifted and saturated
// outputs, so an output appears four clocks after its inputs. Lane 0 never needs a twiddle, so
// its sum only waits beside the multipliers.

module msh_fft_butterfly
  import msh_pkg::*;
  import msh_fft_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          radix2,
    input  logic          [  SHIFT_W-1:0] shift,
    input  logic                          swap_output,
    input  logic                          in_valid,
    input  msh_fft_word_t                 in_data    [SUB_BANKS],
    input  logic signed   [TWIDDLE_W-1:0] twiddle_re [SUB_BANKS],
    input  logic signed   [TWIDDLE_W-1:0] twiddle_im [SUB_BANKS],
    output logic                          out_valid,
    output msh_fft_word_t                 out_data   [SUB_BANKS]
);

  localparam int SUM_W = FFT_W + 2;
  localparam int PRODUCT_W = SUM_W + TWIDDLE_W;
  localparam int ACC_W = PRODUCT_W + 1;
  localparam int LOW_W = TWIDDLE_W / 2;
  localparam int PARTIAL_W = SUM_W + TWIDDLE_W - LOW_W + 1;
  localparam int ACC_LOW_W = ACC_W / 2;
  localparam int ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam logic signed [ACC_W-1:0] OUT_MAX = ACC_W'((1 <<< (FFT_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] OUT_MIN = -ACC_W'(1 <<< (FFT_W - 1));

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } sum_t;

  sum_t                        x              [    SUB_BANKS];
  sum_t                        sum_02;
  sum_t                        diff_02;
  sum_t                        sum_13;
  sum_t                        diff_13;
  sum_t                        sum            [    SUB_BANKS];

  logic                        valid_s1_q;
  logic                        valid_s2_q;
  logic                        valid_s3_q;
  sum_t                        sum_s1_q       [    SUB_BANKS];
  sum_t                        lane0_s2_q;
  logic signed [PARTIAL_W-1:0] twiddle_re_low [1:SUB_BANKS-1];
  logic signed [PARTIAL_W-1:0] twiddle_re_high[1:SUB_BANKS-1];
  logic signed [PARTIAL_W-1:0] twiddle_im_low [1:SUB_BANKS-1];
  logic signed [PARTIAL_W-1:0] twiddle_im_high[1:SUB_BANKS-1];
  logic signed [PARTIAL_W-1:0] rr_low_s2_q    [1:SUB_BANKS-1];
  logic signed [PARTIAL_W-1:0] rr_high_s2_q   [1:SUB_BANKS-1];
  logic signed [PARTIAL_W-1:0] ii_low_s2_q    [1:SUB_BANKS-1];
  logic signed [PARTIAL_W-1:0] ii_high_s2_q   [1:SUB_BANKS-1];
  logic signed [PARTIAL_W-1:0] ri_low_s2_q    [1:SUB_BANKS-1];
  logic signed [PARTIAL_W-1:0] ri_high_s2_q   [1:SUB_BANKS-1];
  logic signed [PARTIAL_W-1:0] ir_low_s2_q    [1:SUB_BANKS-1];
  logic signed [PARTIAL_W-1:0] ir_high_s2_q   [1:SUB_BANKS-1];
  logic signed [    ACC_W-1:0] acc_re_s3_q    [    SUB_BANKS];
  logic signed [    ACC_W-1:0] acc_im_s3_q    [    SUB_BANKS];
  logic signed [    ACC_W-1:0] odd_re         [    SUB_BANKS];
  logic signed [    ACC_W-1:0] odd_im         [    SUB_BANKS];
  logic signed [    ACC_W-1:0] rounded_re     [    SUB_BANKS];
  logic signed [    ACC_W-1:0] rounded_im     [    SUB_BANKS];
  logic signed [    FFT_W-1:0] result_re      [    SUB_BANKS];
  logic signed [    FFT_W-1:0] result_im      [    SUB_BANKS];
  logic signed [    ACC_W-1:0] round_half;

  // Sums and differences
  for (genvar lane = 0; lane < SUB_BANKS; lane++) begin : g_extend
    assign x[lane].re = SUM_W'(in_data[lane].re);
    assign x[lane].im = SUM_W'(in_data[lane].im);
  end

  always_comb begin
    sum_02.re  = x[0].re + x[2].re;
    sum_02.im  = x[0].im + x[2].im;
    diff_02.re = x[0].re - x[2].re;
    diff_02.im = x[0].im - x[2].im;
    sum_13.re  = x[1].re + x[3].re;
    sum_13.im  = x[1].im + x[3].im;
    diff_13.re = x[1].re - x[3].re;
    diff_13.im = x[1].im - x[3].im;

    if (radix2) begin
      sum[0].re = x[0].re + x[1].re;
      sum[0].im = x[0].im + x[1].im;
      sum[1].re = x[0].re - x[1].re;
      sum[1].im = x[0].im - x[1].im;
      sum[2].re = x[2].re + x[3].re;
      sum[2].im = x[2].im + x[3].im;
      sum[3].re = x[2].re - x[3].re;
      sum[3].im = x[2].im - x[3].im;
    end else begin
      sum[0].re = sum_02.re + sum_13.re;
      sum[0].im = sum_02.im + sum_13.im;
      sum[1].re = diff_02.re + diff_13.im;
      sum[1].im = diff_02.im - diff_13.re;
      sum[2].re = sum_02.re - sum_13.re;
      sum[2].im = sum_02.im - sum_13.im;
      sum[3].re = diff_02.re - diff_13.im;
      sum[3].im = diff_02.im + diff_13.re;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      valid_s1_q <= in_valid;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      out_valid  <= valid_s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sum_s1_q <= sum;
    end
  end

  // Twiddle partial products, low half unsigned
  for (genvar lane = 1; lane < SUB_BANKS; lane++) begin : g_split
    assign twiddle_re_low[lane]  = PARTIAL_W'($signed({1'b0, twiddle_re[lane][LOW_W-1:0]}));
    assign twiddle_re_high[lane] = PARTIAL_W'(twiddle_re[lane] >>> LOW_W);
    assign twiddle_im_low[lane]  = PARTIAL_W'($signed({1'b0, twiddle_im[lane][LOW_W-1:0]}));
    assign twiddle_im_high[lane] = PARTIAL_W'(twiddle_im[lane] >>> LOW_W);
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      lane0_s2_q <= sum_s1_q[0];
      for (int lane = 1; lane < SUB_BANKS; lane++) begin
        rr_low_s2_q[lane]  <= PARTIAL_W'(sum_s1_q[lane].re) * twiddle_re_low[lane];
        rr_high_s2_q[lane] <= PARTIAL_W'(sum_s1_q[lane].re) * twiddle_re_high[lane];
        ii_low_s2_q[lane]  <= PARTIAL_W'(sum_s1_q[lane].im) * twiddle_im_low[lane];
        ii_high_s2_q[lane] <= PARTIAL_W'(sum_s1_q[lane].im) * twiddle_im_high[lane];
        ri_low_s2_q[lane]  <= PARTIAL_W'(sum_s1_q[lane].re) * twiddle_im_low[lane];
        ri_high_s2_q[lane] <= PARTIAL_W'(sum_s1_q[lane].re) * twiddle_im_high[lane];
        ir_low_s2_q[lane]  <= PARTIAL_W'(sum_s1_q[lane].im) * twiddle_re_low[lane];
        ir_high_s2_q[lane] <= PARTIAL_W'(sum_s1_q[lane].im) * twiddle_re_high[lane];
      end
    end
  end

  // Sum of four terms: two carry-save levels, whose free carry bits take the two carry-ins of the
  // subtractions, then a carry-select add whose two upper sums use different forms
  function automatic logic [ACC_W-1:0] sum_four(
      input logic [ACC_W-1:0] first, input logic [ACC_W-1:0] second, input logic [ACC_W-1:0] third,
      input logic [ACC_W-1:0] fourth, input logic [1:0] carry_in);
    logic [ACC_W-1:0] sum_first;
    logic [ACC_W-1:0] carry_first;
    logic [ACC_W-1:0] sum_second;
    logic [ACC_W-1:0] carry_second;
    logic [ACC_LOW_W:0] low;
    logic [ACC_HIGH_W-1:0] high_plain;
    logic [ACC_HIGH_W-1:0] high_carry;
    sum_first = first ^ second ^ third;
    carry_first = (((first & second) | (first & third) | (second & third)) << 1)
        | ACC_W'(carry_in[0]);
    sum_second = sum_first ^ carry_first ^ fourth;
    carry_second = (((sum_first & carry_first) | (sum_first & fourth)
        | (carry_first & fourth)) << 1) | ACC_W'(carry_in[1]);
    low = {1'b0, sum_second[ACC_LOW_W-1:0]} + {1'b0, carry_second[ACC_LOW_W-1:0]};
    high_plain = sum_second[ACC_W-1:ACC_LOW_W] + carry_second[ACC_W-1:ACC_LOW_W];
    high_carry = sum_second[ACC_W-1:ACC_LOW_W] - ~carry_second[ACC_W-1:ACC_LOW_W];
    return {low[ACC_LOW_W] ? high_carry : high_plain, low[ACC_LOW_W-1:0]};
  endfunction

  // Complex products
  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      acc_re_s3_q[0] <= ACC_W'(lane0_s2_q.re) <<< TWIDDLE_FRAC;
      acc_im_s3_q[0] <= ACC_W'(lane0_s2_q.im) <<< TWIDDLE_FRAC;
      for (int lane = 1; lane < SUB_BANKS; lane++) begin
        acc_re_s3_q[lane] <= sum_four(
            ACC_W'(rr_high_s2_q[lane]) <<< LOW_W,
            ~(ACC_W'(ii_high_s2_q[lane]) <<< LOW_W),
            ACC_W'(rr_low_s2_q[lane]),
            ~ACC_W'(ii_low_s2_q[lane]),
            2'b11
        );
        acc_im_s3_q[lane] <= sum_four(
            ACC_W'(ri_high_s2_q[lane]) <<< LOW_W,
            ACC_W'(ir_high_s2_q[lane]) <<< LOW_W,
            ACC_W'(ri_low_s2_q[lane]),
            ACC_W'(ir_low_s2_q[lane]),
            2'b00
        );
      end
    end
  end

  // Rounding shift and saturation. Ties go to even, because a half-up bias adds up coherently in
  // the low bins over the passes (about 15 LSB at DC in 8K).
  assign round_half = (ACC_W'(1) << (TWIDDLE_FRAC - 1 + int'(shift))) - 1'b1;

  always_comb begin
    for (int lane = 0; lane < SUB_BANKS; lane++) begin
      odd_re[lane] = ACC_W'(acc_re_s3_q[lane][TWIDDLE_FRAC+int'(shift)]);
      odd_im[lane] = ACC_W'(acc_im_s3_q[lane][TWIDDLE_FRAC+int'(shift)]);
      rounded_re[lane] = (acc_re_s3_q[lane] + round_half + odd_re[lane])
          >>> (TWIDDLE_FRAC + int'(shift));
      rounded_im[lane] = (acc_im_s3_q[lane] + round_half + odd_im[lane])
          >>> (TWIDDLE_FRAC + int'(shift));
      result_re[lane] = (rounded_re[lane] > OUT_MAX) ? FFT_W'(OUT_MAX)
          : (rounded_re[lane] < OUT_MIN) ? FFT_W'(OUT_MIN) : FFT_W'(rounded_re[lane]);
      result_im[lane] = (rounded_im[lane] > OUT_MAX) ? FFT_W'(OUT_MAX)
          : (rounded_im[lane] < OUT_MIN) ? FFT_W'(OUT_MIN) : FFT_W'(rounded_im[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      for (int lane = 0; lane < SUB_BANKS; lane++) begin
        out_data[lane].re <= swap_output ? result_im[lane] : result_re[lane];
        out_data[lane].im <= swap_output ? result_re[lane] : result_im[lane];
      end
    end
  end

endmodule
