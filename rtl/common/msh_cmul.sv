// Pipelined complex multiplier with rounding shift and saturation.
// We register the four real products, then the two sums with the rounding constant added, then the
// shifted and saturated result, so a product appears CMUL_LATENCY clocks after its inputs. The
// rounding is half up (add half an output LSB, then shift right arithmetically by SHIFT).

module msh_cmul #(
    parameter int A_W   = 16,
    parameter int B_W   = 16,
    parameter int OUT_W = 16,
    parameter int SHIFT = 15
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic signed [  A_W-1:0] in_a_re,
    input  logic signed [  A_W-1:0] in_a_im,
    input  logic signed [  B_W-1:0] in_b_re,
    input  logic signed [  B_W-1:0] in_b_im,
    output logic                    out_valid,
    output logic signed [OUT_W-1:0] out_re,
    output logic signed [OUT_W-1:0] out_im
);

  localparam int PRODUCT_W = A_W + B_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int SHIFTED_W = SUM_W - SHIFT;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = (SHIFT > 0) ? (SUM_W'(1) <<< (SHIFT - 1)) : '0;
  localparam logic signed [SHIFTED_W-1:0] OUT_MAX = SHIFTED_W'((64'sd1 <<< (OUT_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] OUT_MIN = SHIFTED_W'(-(64'sd1 <<< (OUT_W - 1)));

  if (SHIFT < 0 || SHIFT >= PRODUCT_W) begin : g_bad_shift
    $error("msh_cmul: SHIFT must lie in 0 .. A_W+B_W-1");
  end
  if (OUT_W > SHIFTED_W) begin : g_bad_width
    $error("msh_cmul: OUT_W must not exceed A_W+B_W+1-SHIFT");
  end

  logic                        valid_s1_q;
  logic                        valid_s2_q;
  logic signed [PRODUCT_W-1:0] product_rr_s1_q;
  logic signed [PRODUCT_W-1:0] product_ii_s1_q;
  logic signed [PRODUCT_W-1:0] product_ri_s1_q;
  logic signed [PRODUCT_W-1:0] product_ir_s1_q;
  logic signed [    SUM_W-1:0] sum_re_s2_q;
  logic signed [    SUM_W-1:0] sum_im_s2_q;
  logic signed [SHIFTED_W-1:0] shifted_re_s3;
  logic signed [SHIFTED_W-1:0] shifted_im_s3;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      valid_s1_q <= in_valid;
      valid_s2_q <= valid_s1_q;
      out_valid  <= valid_s2_q;
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (in_valid) begin
      product_rr_s1_q <= in_a_re * in_b_re;
      product_ii_s1_q <= in_a_im * in_b_im;
      product_ri_s1_q <= in_a_re * in_b_im;
      product_ir_s1_q <= in_a_im * in_b_re;
    end
  end

  // Sums with rounding
  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      sum_re_s2_q <= SUM_W'(product_rr_s1_q) - SUM_W'(product_ii_s1_q) + ROUND_HALF;
      sum_im_s2_q <= SUM_W'(product_ri_s1_q) + SUM_W'(product_ir_s1_q) + ROUND_HALF;
    end
  end

  // Shift and saturate
  assign shifted_re_s3 = SHIFTED_W'(sum_re_s2_q >>> SHIFT);
  assign shifted_im_s3 = SHIFTED_W'(sum_im_s2_q >>> SHIFT);

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      if (shifted_re_s3 > OUT_MAX) out_re <= OUT_MAX[OUT_W-1:0];
      else if (shifted_re_s3 < OUT_MIN) out_re <= OUT_MIN[OUT_W-1:0];
      else out_re <= shifted_re_s3[OUT_W-1:0];

      if (shifted_im_s3 > OUT_MAX) out_im <= OUT_MAX[OUT_W-1:0];
      else if (shifted_im_s3 < OUT_MIN) out_im <= OUT_MIN[OUT_W-1:0];
      else out_im <= shifted_im_s3[OUT_W-1:0];
    end
  end

endmodule
