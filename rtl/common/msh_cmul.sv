// Pipelined complex multiplier with rounding shift and saturation.
// We register the four real products, then the two sums with the rounding constant added, then the
// shifted and saturated result, so a product appears CMUL_LATENCY clocks after its inputs. The
// rounding is half up (add half an output LSB, then shift right arithmetically by SHIFT). With
// B_LOW_W above zero each product is taken as two partial products on b split at that bit, and a
// clock is added to sum the upper half, so the result comes one clock later and is the same.

module msh_cmul #(
    parameter int A_W     = 16,
    parameter int B_W     = 16,
    parameter int OUT_W   = 16,
    parameter int SHIFT   = 15,
    parameter int B_LOW_W = 0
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
  if (B_LOW_W < 0 || B_LOW_W >= B_W - 1 || B_LOW_W > SHIFT) begin : g_bad_split
    $error("msh_cmul: B_LOW_W must lie in 0 .. min(B_W-2, SHIFT)");
  end

  logic signed [SHIFTED_W-1:0] shifted_re;
  logic signed [SHIFTED_W-1:0] shifted_im;
  logic                        shifted_valid;

  if (B_LOW_W == 0) begin : g_whole

    logic                        valid_s1_q;
    logic                        valid_s2_q;
    logic signed [PRODUCT_W-1:0] product_rr_s1_q;
    logic signed [PRODUCT_W-1:0] product_ii_s1_q;
    logic signed [PRODUCT_W-1:0] product_ri_s1_q;
    logic signed [PRODUCT_W-1:0] product_ir_s1_q;
    logic signed [    SUM_W-1:0] sum_re_s2_q;
    logic signed [    SUM_W-1:0] sum_im_s2_q;

    // Valid pipeline
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s1_q <= 1'b0;
        valid_s2_q <= 1'b0;
      end else begin
        valid_s1_q <= in_valid;
        valid_s2_q <= valid_s1_q;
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

    assign shifted_valid = valid_s2_q;
    assign shifted_re    = SHIFTED_W'(sum_re_s2_q >>> SHIFT);
    assign shifted_im    = SHIFTED_W'(sum_im_s2_q >>> SHIFT);

  end else begin : g_split

    // b = b_high 2^B_LOW_W + b_low, with b_low unsigned
    localparam int LOW_W = A_W + B_LOW_W + 1;
    localparam int HIGH_W = A_W + B_W - B_LOW_W;
    localparam int LOW_SUM_W = LOW_W + 2;
    localparam int HIGH_SUM_W = SUM_W - B_LOW_W;

    typedef struct packed {
      logic signed [LOW_W-1:0]  low;
      logic signed [HIGH_W-1:0] high;
    } partial_t;

    logic                         valid_s1_q;
    logic                         valid_s2_q;
    logic                         valid_s3_q;
    partial_t                     part_rr_s1_q;
    partial_t                     part_ii_s1_q;
    partial_t                     part_ri_s1_q;
    partial_t                     part_ir_s1_q;
    logic signed [ LOW_SUM_W-1:0] low_re_s2_q;
    logic signed [ LOW_SUM_W-1:0] low_im_s2_q;
    logic signed [HIGH_SUM_W-1:0] high_re_s2_q;
    logic signed [HIGH_SUM_W-1:0] high_im_s2_q;
    logic signed [HIGH_SUM_W-1:0] sum_re_s3_q;
    logic signed [HIGH_SUM_W-1:0] sum_im_s3_q;

    function automatic partial_t partial_product(input logic signed [A_W-1:0] a,
                                                 input logic signed [B_W-1:0] b);
      partial_t part;
      part.low  = LOW_W'(a) * $signed({1'b0, b[B_LOW_W-1:0]});
      part.high = HIGH_W'(a) * HIGH_W'($signed(b[B_W-1:B_LOW_W]));
      return part;
    endfunction

    // Valid pipeline
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s1_q <= 1'b0;
        valid_s2_q <= 1'b0;
        valid_s3_q <= 1'b0;
      end else begin
        valid_s1_q <= in_valid;
        valid_s2_q <= valid_s1_q;
        valid_s3_q <= valid_s2_q;
      end
    end

    // Partial products
    always_ff @(posedge clk) begin
      if (in_valid) begin
        part_rr_s1_q <= partial_product(in_a_re, in_b_re);
        part_ii_s1_q <= partial_product(in_a_im, in_b_im);
        part_ri_s1_q <= partial_product(in_a_re, in_b_im);
        part_ir_s1_q <= partial_product(in_a_im, in_b_re);
      end
    end

    // Low sums with rounding, high sums
    always_ff @(posedge clk) begin
      if (valid_s1_q) begin
        low_re_s2_q <= LOW_SUM_W'(part_rr_s1_q.low) - LOW_SUM_W'(part_ii_s1_q.low)
            + LOW_SUM_W'(ROUND_HALF);
        low_im_s2_q <= LOW_SUM_W'(part_ri_s1_q.low) + LOW_SUM_W'(part_ir_s1_q.low)
            + LOW_SUM_W'(ROUND_HALF);
        high_re_s2_q <= HIGH_SUM_W'(part_rr_s1_q.high) - HIGH_SUM_W'(part_ii_s1_q.high);
        high_im_s2_q <= HIGH_SUM_W'(part_ri_s1_q.high) + HIGH_SUM_W'(part_ir_s1_q.high);
      end
    end

    // sum >>> B_LOW_W
    always_ff @(posedge clk) begin
      if (valid_s2_q) begin
        sum_re_s3_q <= high_re_s2_q + HIGH_SUM_W'(low_re_s2_q >>> B_LOW_W);
        sum_im_s3_q <= high_im_s2_q + HIGH_SUM_W'(low_im_s2_q >>> B_LOW_W);
      end
    end

    assign shifted_valid = valid_s3_q;
    assign shifted_re    = SHIFTED_W'(sum_re_s3_q >>> (SHIFT - B_LOW_W));
    assign shifted_im    = SHIFTED_W'(sum_im_s3_q >>> (SHIFT - B_LOW_W));

  end

  // Shift and saturate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= shifted_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (shifted_valid) begin
      if (shifted_re > OUT_MAX) out_re <= OUT_MAX[OUT_W-1:0];
      else if (shifted_re < OUT_MIN) out_re <= OUT_MIN[OUT_W-1:0];
      else out_re <= shifted_re[OUT_W-1:0];

      if (shifted_im > OUT_MAX) out_im <= OUT_MAX[OUT_W-1:0];
      else if (shifted_im < OUT_MIN) out_im <= OUT_MIN[OUT_W-1:0];
      else out_im <= shifted_im[OUT_W-1:0];
    end
  end

endmodule
