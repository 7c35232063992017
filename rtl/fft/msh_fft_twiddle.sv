// Twiddle factor W = e^{-j 2 pi angle / 2^ANGLE_W}, four clocks after the angle.
// We fold the angle into the first octant, look up a coarse and a fine rotation in the
// generated tables, multiply them (fine halves first, then their sum), and unfold the product by
// the octant's swaps and signs.

module msh_fft_twiddle
  import msh_fft_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic        [  ANGLE_W-1:0] in_angle,
    output logic signed [TWIDDLE_W-1:0] out_re,
    output logic signed [TWIDDLE_W-1:0] out_im
);

  localparam int TABLE_W = 18;
  localparam int TABLE_FRAC = 17;
  localparam int FINE_BITS = 5;
  localparam int OCTANT_BITS = ANGLE_W - 3;
  localparam int PRODUCT_W = 2 * TABLE_W;
  localparam int FINE_LOW_W = TABLE_W / 2;
  localparam int PARTIAL_W = TABLE_W + TABLE_W - FINE_LOW_W;
  localparam int ROUND_SHIFT = 2 * TABLE_FRAC - TWIDDLE_FRAC;
  localparam int UNIT_W = TWIDDLE_FRAC + 1;

  logic        [          2:0] octant;
  logic        [OCTANT_BITS:0] folded;
  logic        [  TABLE_W-1:0] coarse_cos;
  logic        [  TABLE_W-1:0] coarse_sin;
  logic        [  TABLE_W-1:0] fine_cos;
  logic        [  TABLE_W-1:0] fine_sin;

  logic                        valid_s1_q;
  logic                        valid_s2_q;
  logic        [          2:0] octant_s1_q;
  logic        [          2:0] octant_s2_q;
  logic                        valid_s3_q;
  logic        [          2:0] octant_s3_q;
  logic        [PARTIAL_W-1:0] cos_cos_low_s2_q;
  logic        [PARTIAL_W-1:0] cos_cos_high_s2_q;
  logic        [PARTIAL_W-1:0] sin_sin_low_s2_q;
  logic        [PARTIAL_W-1:0] sin_sin_high_s2_q;
  logic        [PARTIAL_W-1:0] sin_cos_low_s2_q;
  logic        [PARTIAL_W-1:0] sin_cos_high_s2_q;
  logic        [PARTIAL_W-1:0] cos_sin_low_s2_q;
  logic        [PARTIAL_W-1:0] cos_sin_high_s2_q;
  logic        [  TABLE_W-1:0] coarse_cos_s1_q;
  logic        [  TABLE_W-1:0] coarse_sin_s1_q;
  logic        [  TABLE_W-1:0] fine_cos_s1_q;
  logic        [  TABLE_W-1:0] fine_sin_s1_q;
  logic        [PRODUCT_W-1:0] cos_cos_s3_q;
  logic        [PRODUCT_W-1:0] sin_sin_s3_q;
  logic        [PRODUCT_W-1:0] sin_cos_s3_q;
  logic        [PRODUCT_W-1:0] cos_sin_s3_q;
  // Bits below the twiddle LSB are rounded off, and the sums never reach the top bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  PRODUCT_W:0] cosine_sum;
  logic        [  PRODUCT_W:0] sine_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   UNIT_W-1:0] cosine;
  logic        [   UNIT_W-1:0] sine;
  logic signed [TWIDDLE_W-1:0] cos_theta;
  logic signed [TWIDDLE_W-1:0] sin_theta;

  // Octant fold
  assign octant = in_angle[ANGLE_W-1-:3];
  assign folded = octant[0] ? ((OCTANT_BITS + 1)'(1) << OCTANT_BITS) - in_angle[OCTANT_BITS-1:0]
                            : {1'b0, in_angle[OCTANT_BITS-1:0]};

  msh_fft_twiddle_rom u_rom (
      .coarse_index(folded[OCTANT_BITS:FINE_BITS]),
      .fine_index  (folded[FINE_BITS-1:0]),
      .coarse_cos  (coarse_cos),
      .coarse_sin  (coarse_sin),
      .fine_cos    (fine_cos),
      .fine_sin    (fine_sin)
  );

  // Table outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      octant_s1_q     <= octant;
      coarse_cos_s1_q <= coarse_cos;
      coarse_sin_s1_q <= coarse_sin;
      fine_cos_s1_q   <= fine_cos;
      fine_sin_s1_q   <= fine_sin;
    end
  end

  // Coarse times the two halves of fine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      octant_s2_q       <= octant_s1_q;
      cos_cos_low_s2_q  <= coarse_cos_s1_q * fine_cos_s1_q[FINE_LOW_W-1:0];
      cos_cos_high_s2_q <= coarse_cos_s1_q * fine_cos_s1_q[TABLE_W-1:FINE_LOW_W];
      sin_sin_low_s2_q  <= coarse_sin_s1_q * fine_sin_s1_q[FINE_LOW_W-1:0];
      sin_sin_high_s2_q <= coarse_sin_s1_q * fine_sin_s1_q[TABLE_W-1:FINE_LOW_W];
      sin_cos_low_s2_q  <= coarse_sin_s1_q * fine_cos_s1_q[FINE_LOW_W-1:0];
      sin_cos_high_s2_q <= coarse_sin_s1_q * fine_cos_s1_q[TABLE_W-1:FINE_LOW_W];
      cos_sin_low_s2_q  <= coarse_cos_s1_q * fine_sin_s1_q[FINE_LOW_W-1:0];
      cos_sin_high_s2_q <= coarse_cos_s1_q * fine_sin_s1_q[TABLE_W-1:FINE_LOW_W];
    end
    if (valid_s2_q) begin
      octant_s3_q  <= octant_s2_q;
      cos_cos_s3_q <= (PRODUCT_W'(cos_cos_high_s2_q) << FINE_LOW_W) + PRODUCT_W'(cos_cos_low_s2_q);
      sin_sin_s3_q <= (PRODUCT_W'(sin_sin_high_s2_q) << FINE_LOW_W) + PRODUCT_W'(sin_sin_low_s2_q);
      sin_cos_s3_q <= (PRODUCT_W'(sin_cos_high_s2_q) << FINE_LOW_W) + PRODUCT_W'(sin_cos_low_s2_q);
      cos_sin_s3_q <= (PRODUCT_W'(cos_sin_high_s2_q) << FINE_LOW_W) + PRODUCT_W'(cos_sin_low_s2_q);
    end
  end

  // Angle sum, rounded to the twiddle scale
  assign cosine_sum = {1'b0, cos_cos_s3_q} - {1'b0, sin_sin_s3_q}
      + ((PRODUCT_W + 1)'(1) << (ROUND_SHIFT - 1));
  assign sine_sum = {1'b0, sin_cos_s3_q} + {1'b0, cos_sin_s3_q}
      + ((PRODUCT_W + 1)'(1) << (ROUND_SHIFT - 1));
  assign cosine = cosine_sum[ROUND_SHIFT+:UNIT_W];
  assign sine = sine_sum[ROUND_SHIFT+:UNIT_W];

  // Octant unfold
  always_comb begin
    unique case (octant_s3_q)
      3'd0: begin
        cos_theta = TWIDDLE_W'(cosine);
        sin_theta = TWIDDLE_W'(sine);
      end
      3'd1: begin
        cos_theta = TWIDDLE_W'(sine);
        sin_theta = TWIDDLE_W'(cosine);
      end
      3'd2: begin
        cos_theta = -TWIDDLE_W'(sine);
        sin_theta = TWIDDLE_W'(cosine);
      end
      3'd3: begin
        cos_theta = -TWIDDLE_W'(cosine);
        sin_theta = TWIDDLE_W'(sine);
      end
      3'd4: begin
        cos_theta = -TWIDDLE_W'(cosine);
        sin_theta = -TWIDDLE_W'(sine);
      end
      3'd5: begin
        cos_theta = -TWIDDLE_W'(sine);
        sin_theta = -TWIDDLE_W'(cosine);
      end
      3'd6: begin
        cos_theta = TWIDDLE_W'(sine);
        sin_theta = -TWIDDLE_W'(cosine);
      end
      default: begin
        cos_theta = TWIDDLE_W'(cosine);
        sin_theta = -TWIDDLE_W'(sine);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      out_re <= cos_theta;
      out_im <= -sin_theta;
    end
  end

endmodule
