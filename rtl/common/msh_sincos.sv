// Sine and cosine of a phase word in turns, one result per clock.
// We fold the phase into the first octant, look up sine and cosine at the start of one of 64
// segments and d and d^2/2 for the fine angle d in small tables, and correct them with a
// second-order Taylor step: sin(a+d) = S + C*d - S*d^2/2 and cos(a+d) = C - S*d - C*d^2/2. The
// result is scaled to 2^(OUT_W-1)-1, rounded, and unfolded with the octant's swap and signs.

module msh_sincos #(
    parameter int PHASE_W = msh_pkg::PHASE_W,
    parameter int OUT_W   = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic        [PHASE_W-1:0] in_phase,
    output logic                      out_valid,
    output logic signed [  OUT_W-1:0] out_sin,
    output logic signed [  OUT_W-1:0] out_cos
);

  import msh_trig_table_pkg::*;

  localparam int OCTANT_W = 3;
  localparam int REMAINDER_W = PHASE_W - OCTANT_W;
  localparam int FINE_W = REMAINDER_W - SINCOS_COARSE_W;
  localparam int FINE_KEYS = 1 << (FINE_W + 1);
  localparam int COARSE_KEYS = 1 << (SINCOS_COARSE_W + 2);
  localparam int FRAC_W = SINCOS_FRAC_W;
  localparam int VALUE_W = SINCOS_VALUE_W;

  // Fine angle d and d^2/2 in radians, kept at FRAC_W fractional bits
  localparam int DELTA_SHIFT = SINCOS_CONST_FRAC_W + PHASE_W - FRAC_W;
  localparam int DELTA_W = FRAC_W - 5;
  localparam int EPSILON_SHIFT = SINCOS_CONST_FRAC_W + 2 * PHASE_W - FRAC_W;
  localparam int EPSILON_W = FRAC_W - 11;
  localparam int TERM1_W = VALUE_W + DELTA_W;
  localparam int TERM2_W = VALUE_W + EPSILON_W;
  localparam int SUM_W = VALUE_W + 1;
  localparam int SCALED_W = SUM_W + OUT_W;
  localparam logic [SCALED_W-1:0] ROUND_HALF = SCALED_W'(1) << (FRAC_W - 1);

  // Each correction product is taken as two partial products on a value split at VALUE_LOW_W
  localparam int VALUE_LOW_W = 12;
  localparam int VALUE_HIGH_W = VALUE_W - VALUE_LOW_W;
  localparam int HIGH1_W = VALUE_HIGH_W + DELTA_W;
  localparam int LOW1_W = VALUE_LOW_W + DELTA_W;
  localparam int HIGH2_W = VALUE_HIGH_W + EPSILON_W;
  localparam int LOW2_W = VALUE_LOW_W + EPSILON_W;
  localparam int SHORT1_W = TERM1_W - FRAC_W;
  localparam int SHORT2_W = TERM2_W - FRAC_W;

  if (FINE_W < 1 || FINE_W > 8) begin : g_bad_phase
    $error("msh_sincos: PHASE_W must lie in 10 .. 17");
  end
  if (OUT_W < 4 || OUT_W > 18) begin : g_bad_out
    $error("msh_sincos: OUT_W must lie in 4 .. 18");
  end

  typedef struct packed {
    logic [HIGH1_W-1:0] term1_high;
    logic [LOW1_W-1:0]  term1_low;
    logic [HIGH2_W-1:0] term2_high;
    logic [LOW2_W-1:0]  term2_low;
  } partial_t;

  // Table keys hold the octant's parity, so no fold sits in front of a lookup. An odd octant counts
  // back from its end: its fine angle is -x mod 2^FINE_W, and its segment index is
  // 2^SINCOS_COARSE_W minus the coarse bits, less one more where any fine bit is set.
  function automatic longint fine_angle(input longint key);
    longint fine;
    fine = key % (longint'(1) << FINE_W);
    if (key >= (longint'(1) << FINE_W)) begin
      fine = ((longint'(1) << FINE_W) - fine) % (longint'(1) << FINE_W);
    end
    return fine;
  endfunction

  function automatic logic [DELTA_W-1:0] delta_value(input longint key);
    return DELTA_W'((fine_angle(key) * longint'(TWO_PI_Q)) >> DELTA_SHIFT);
  endfunction

  function automatic logic [EPSILON_W-1:0] epsilon_value(input longint key);
    longint fine;
    fine = fine_angle(key);
    return EPSILON_W'((fine * fine * longint'(TWO_PI_SQUARED_Q)) >> EPSILON_SHIFT);
  endfunction

  function automatic sincos_entry_t coarse_value(input longint key);
    longint index;
    index = (key >> 1) % (longint'(1) << SINCOS_COARSE_W);
    if (key >= (longint'(1) << (SINCOS_COARSE_W + 1))) begin
      index = (longint'(1) << SINCOS_COARSE_W) - index - (key % 2);
    end
    return sincos_coarse(SINCOS_INDEX_W'(index));
  endfunction

  // value * delta and value * epsilon, the low part of the value and the high part apart
  function automatic partial_t partial_products(input logic [VALUE_W-1:0] value,
                                                input logic [DELTA_W-1:0] delta,
                                                input logic [EPSILON_W-1:0] epsilon);
    partial_t part;
    part.term1_high = value[VALUE_W-1:VALUE_LOW_W] * delta;
    part.term1_low  = value[VALUE_LOW_W-1:0] * delta;
    part.term2_high = value[VALUE_W-1:VALUE_LOW_W] * epsilon;
    part.term2_low  = value[VALUE_LOW_W-1:0] * epsilon;
    return part;
  endfunction

  // term >> FRAC_W from term = high 2^VALUE_LOW_W + low
  function automatic logic [SHORT1_W-1:0] short_term1(input logic [HIGH1_W-1:0] high,
                                                      input logic [LOW1_W-1:0] low);
    return SHORT1_W'((TERM1_W'(high) + TERM1_W'(low >> VALUE_LOW_W)) >> (FRAC_W - VALUE_LOW_W));
  endfunction

  function automatic logic [SHORT2_W-1:0] short_term2(input logic [HIGH2_W-1:0] high,
                                                      input logic [LOW2_W-1:0] low);
    return SHORT2_W'((TERM2_W'(high) + TERM2_W'(low >> VALUE_LOW_W)) >> (FRAC_W - VALUE_LOW_W));
  endfunction

  logic          [  DELTA_W-1:0] delta_table  [  FINE_KEYS];
  logic          [EPSILON_W-1:0] epsilon_table[  FINE_KEYS];
  sincos_entry_t                 coarse_table [COARSE_KEYS];

  for (genvar key = 0; key < FINE_KEYS; key++) begin : g_fine
    assign delta_table[key]   = delta_value(longint'(key));
    assign epsilon_table[key] = epsilon_value(longint'(key));
  end

  for (genvar key = 0; key < COARSE_KEYS; key++) begin : g_coarse
    assign coarse_table[key] = coarse_value(longint'(key));
  end

  logic                                valid_s1_q;
  logic                                valid_s2_q;
  logic                                valid_s3_q;
  logic                                valid_s4_q;
  logic          [       OCTANT_W-1:0] octant_s1_q;
  logic          [       OCTANT_W-1:0] octant_s2_q;
  logic          [       OCTANT_W-1:0] octant_s3_q;
  logic          [       OCTANT_W-1:0] octant_s4_q;
  logic                                odd_s0;
  logic          [           FINE_W:0] fine_key_s0;
  logic          [SINCOS_COARSE_W+1:0] coarse_key_s0;
  sincos_entry_t                       entry_s1_q;
  logic          [        DELTA_W-1:0] delta_s1_q;
  logic          [      EPSILON_W-1:0] epsilon_s1_q;
  partial_t                            sin_part_s2_q;
  partial_t                            cos_part_s2_q;
  logic          [        VALUE_W-1:0] sin_q            [2:3];
  logic          [        VALUE_W-1:0] cos_q            [2:3];
  logic          [       SHORT1_W-1:0] sin_term1_s3_q;
  logic          [       SHORT1_W-1:0] cos_term1_s3_q;
  logic          [       SHORT2_W-1:0] sin_term2_s3_q;
  logic          [       SHORT2_W-1:0] cos_term2_s3_q;
  logic          [          SUM_W-1:0] sin_sum_s4_q;
  logic          [          SUM_W-1:0] cos_sum_s4_q;
  logic          [          OUT_W-2:0] sin_magnitude_s4;
  logic          [          OUT_W-2:0] cos_magnitude_s4;
  logic                                swap_s4;
  logic                                sin_negative_s4;
  logic                                cos_negative_s4;
  logic signed   [          OUT_W-1:0] sin_signed_s4;
  logic signed   [          OUT_W-1:0] cos_signed_s4;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      valid_s1_q <= in_valid;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
      valid_s4_q <= valid_s3_q;
      out_valid  <= valid_s4_q;
    end
  end

  // Coarse table and fine angle
  assign odd_s0 = in_phase[REMAINDER_W];
  assign fine_key_s0 = {odd_s0, in_phase[FINE_W-1:0]};
  assign coarse_key_s0 = {odd_s0, in_phase[REMAINDER_W-1:FINE_W], |in_phase[FINE_W-1:0]};

  always_ff @(posedge clk) begin
    if (in_valid) begin
      octant_s1_q  <= in_phase[PHASE_W-1-:OCTANT_W];
      entry_s1_q   <= coarse_table[coarse_key_s0];
      delta_s1_q   <= delta_table[fine_key_s0];
      epsilon_s1_q <= epsilon_table[fine_key_s0];
    end
  end

  // Correction products
  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      octant_s2_q   <= octant_s1_q;
      sin_q[2]      <= entry_s1_q.sin;
      cos_q[2]      <= entry_s1_q.cos;
      sin_part_s2_q <= partial_products(entry_s1_q.sin, delta_s1_q, epsilon_s1_q);
      cos_part_s2_q <= partial_products(entry_s1_q.cos, delta_s1_q, epsilon_s1_q);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      octant_s3_q    <= octant_s2_q;
      sin_q[3]       <= sin_q[2];
      cos_q[3]       <= cos_q[2];
      sin_term1_s3_q <= short_term1(cos_part_s2_q.term1_high, cos_part_s2_q.term1_low);
      cos_term1_s3_q <= short_term1(sin_part_s2_q.term1_high, sin_part_s2_q.term1_low);
      sin_term2_s3_q <= short_term2(sin_part_s2_q.term2_high, sin_part_s2_q.term2_low);
      cos_term2_s3_q <= short_term2(cos_part_s2_q.term2_high, cos_part_s2_q.term2_low);
    end
  end

  // Sums; every term is positive in the first octant
  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      octant_s4_q  <= octant_s3_q;
      sin_sum_s4_q <= SUM_W'(sin_q[3]) + SUM_W'(sin_term1_s3_q) - SUM_W'(sin_term2_s3_q);
      cos_sum_s4_q <= SUM_W'(cos_q[3]) - SUM_W'(cos_term1_s3_q) - SUM_W'(cos_term2_s3_q);
    end
  end

  // Scale to 2^(OUT_W-1)-1, round and unfold
  assign sin_magnitude_s4 = (OUT_W - 1)'(((SCALED_W'(sin_sum_s4_q) << (OUT_W - 1))
      - SCALED_W'(sin_sum_s4_q) + ROUND_HALF) >> FRAC_W);
  assign cos_magnitude_s4 = (OUT_W - 1)'(((SCALED_W'(cos_sum_s4_q) << (OUT_W - 1))
      - SCALED_W'(cos_sum_s4_q) + ROUND_HALF) >> FRAC_W);

  assign swap_s4 = octant_s4_q[0] ^ octant_s4_q[1];
  assign sin_negative_s4 = octant_s4_q[2];
  assign cos_negative_s4 = octant_s4_q[1] ^ octant_s4_q[2];

  always_comb begin
    if (swap_s4) begin
      sin_signed_s4 = {1'b0, cos_magnitude_s4};
      cos_signed_s4 = {1'b0, sin_magnitude_s4};
    end else begin
      sin_signed_s4 = {1'b0, sin_magnitude_s4};
      cos_signed_s4 = {1'b0, cos_magnitude_s4};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4_q) begin
      out_sin <= sin_negative_s4 ? -sin_signed_s4 : sin_signed_s4;
      out_cos <= cos_negative_s4 ? -cos_signed_s4 : cos_signed_s4;
    end
  end

endmodule
