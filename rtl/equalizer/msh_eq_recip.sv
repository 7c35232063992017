// Reciprocal of the channel power. We normalize the power to a mantissa m in [1, 2) with its
// leading-one position p, take a seed for 1/m from a 64-entry table on the six bits after the
// leading one, and refine it by one Newton step r1 = r0 (2 - m r0). The result is 1/power =
// recip * 2^-(RECIP_FRAC_W + p) within a relative error of 2^-13. Each product is taken as two
// partial products and summed in the next clock.

module msh_eq_recip
  import msh_eq_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [POWER_W-1:0] in_power,
    output logic               out_valid,
    output logic               out_zero,
    output logic [  EXP_W-1:0] out_exponent,
    output logic [RECIP_W-1:0] out_recip
);

  localparam int SEEDS = 1 << SEED_BITS;
  localparam int SEED_W = RECIP_FRAC_W;
  localparam int PRODUCT_W = MANT_W + SEED_W;
  localparam int ERROR_W = RECIP_FRAC_W + 2;

  // Both products are split into two partial products, summed a clock later
  localparam int SEED_LOW_W = SEED_W / 2;
  localparam int SEED_PART_W = MANT_W + SEED_W - SEED_LOW_W;
  localparam int ERROR_LOW_W = ERROR_W / 2;
  localparam int ERROR_PART_W = SEED_W + ERROR_W - ERROR_LOW_W;
  localparam int ROUND_SHIFT = RECIP_FRAC_W - ERROR_LOW_W;

  // Seed at the middle of each mantissa interval: 2^16 / (1 + (index + 1/2) / 64)
  function automatic logic [SEED_W-1:0] seed_value(input int index);
    return SEED_W'(((longint'(1) << (RECIP_FRAC_W + SEED_BITS + 2)) / longint'(2 * SEEDS + 2 * index
                                                                             + 1) + 1) >> 1);
  endfunction

  logic [SEED_W-1:0] seed_table[SEEDS];

  for (genvar index = 0; index < SEEDS; index++) begin : g_seed
    assign seed_table[index] = seed_value(index);
  end

  logic [       EXP_W-1:0] leading;
  logic [      MANT_W-1:0] mantissa;
  logic                    valid_q           [RECIP_LATENCY];
  logic                    valid_enable      [RECIP_LATENCY];
  logic                    zero_q            [RECIP_LATENCY];
  logic [       EXP_W-1:0] exponent_q        [RECIP_LATENCY];
  logic [      MANT_W-1:0] mantissa_s1_q;
  logic [      MANT_W-1:0] mantissa_s2_q;
  logic [      SEED_W-1:0] seed_q            [          2:5];
  logic [ SEED_PART_W-1:0] product_low_s3_q;
  logic [ SEED_PART_W-1:0] product_high_s3_q;
  logic [   PRODUCT_W-1:0] product_s4_q;
  logic [     ERROR_W-1:0] error_s5_q;
  logic [ERROR_PART_W-1:0] refined_low_s6_q;
  logic [ERROR_PART_W-1:0] refined_high_s6_q;
  logic [ERROR_PART_W-1:0] refined_sum;

  // Leading one and normalization
  always_comb begin
    leading = '0;
    for (int bit_index = 0; bit_index < POWER_W; bit_index++) begin
      if (in_power[bit_index]) begin
        leading = EXP_W'(bit_index);
      end
    end
    mantissa = MANT_W'((MANT_W + POWER_W)'(in_power) << (MANT_W - 1) >> leading);
  end

  always_comb begin
    valid_enable[0] = valid_q[0] != in_valid;
    for (int stage = 1; stage < RECIP_LATENCY; stage++) begin
      valid_enable[stage] = valid_q[stage] != valid_q[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < RECIP_LATENCY; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      if (valid_enable[0]) begin
        valid_q[0] <= in_valid;
      end
      for (int stage = 1; stage < RECIP_LATENCY; stage++) begin
        if (valid_enable[stage]) begin
          valid_q[stage] <= valid_q[stage-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      zero_q[0]     <= (in_power == '0);
      exponent_q[0] <= leading;
      mantissa_s1_q <= mantissa;
    end
    for (int stage = 1; stage < RECIP_LATENCY; stage++) begin
      if (valid_q[stage-1]) begin
        zero_q[stage]     <= zero_q[stage-1];
        exponent_q[stage] <= exponent_q[stage-1];
      end
    end
  end

  // Seed
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      mantissa_s2_q <= mantissa_s1_q;
      seed_q[2]     <= seed_table[mantissa_s1_q[MANT_W-2-:SEED_BITS]];
    end
    for (int stage = 3; stage <= 5; stage++) begin
      if (valid_q[stage-2]) begin
        seed_q[stage] <= seed_q[stage-1];
      end
    end
  end

  // m * r0, then 2 - m * r0, then r0 (2 - m * r0) rounded
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      product_low_s3_q  <= mantissa_s2_q * seed_q[2][SEED_LOW_W-1:0];
      product_high_s3_q <= mantissa_s2_q * seed_q[2][SEED_W-1:SEED_LOW_W];
    end
    if (valid_q[2]) begin
      product_s4_q <= {
        SEED_PART_W'(product_high_s3_q + SEED_PART_W'(product_low_s3_q >> SEED_LOW_W)),
        product_low_s3_q[SEED_LOW_W-1:0]
      };
    end
    if (valid_q[3]) begin
      error_s5_q <= ERROR_W'(2 << RECIP_FRAC_W) - ERROR_W'(product_s4_q >> (MANT_W - 1));
    end
    if (valid_q[4]) begin
      refined_low_s6_q  <= ERROR_PART_W'(seed_q[5] * error_s5_q[ERROR_LOW_W-1:0]);
      refined_high_s6_q <= seed_q[5] * error_s5_q[ERROR_W-1:ERROR_LOW_W];
    end
  end

  // (r0 e + 2^(RECIP_FRAC_W-1)) >> RECIP_FRAC_W, with e split at ERROR_LOW_W
  assign refined_sum = refined_high_s6_q + (refined_low_s6_q >> ERROR_LOW_W)
      + ERROR_PART_W'(1 << (ROUND_SHIFT - 1));

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      out_recip <= RECIP_W'(refined_sum >> ROUND_SHIFT);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_valid    = valid_q[RECIP_LATENCY-1];
  assign out_zero     = zero_q[RECIP_LATENCY-1];
  assign out_exponent = exponent_q[RECIP_LATENCY-1];

endmodule
