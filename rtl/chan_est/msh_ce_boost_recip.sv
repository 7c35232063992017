// Reciprocal of the pilot boost. We normalize the u2.14 boost to a mantissa in [1, 2), take a seed
// from a 64-entry table and refine it with one Newton step, then shift the result to 2^14 / boost
// in u3.14 (saturated for boosts below 1/8). The relative error is below 2^-13 plus half an
// output LSB. The pipeline runs for RECIP_LATENCY clocks after reset and after every change of
// the boost, and then holds.

module msh_ce_boost_recip
  import msh_ce_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic [       15:0] boost,
    output logic [RECIP_W-1:0] recip,
    output logic               ready
);

  localparam int MANT_W = 16;
  localparam int FRAC_W = 16;
  localparam int SEED_BITS = 6;
  localparam int SEEDS = 1 << SEED_BITS;
  localparam int POSITION_W = 4;
  localparam int PRODUCT_W = MANT_W + FRAC_W;
  localparam int ERROR_W = FRAC_W + 2;
  localparam int REFINED_W = FRAC_W + ERROR_W;
  localparam int WIDE_W = FRAC_W + 1 + 12;
  localparam int READY_W = $clog2(RECIP_LATENCY + 1);
  localparam logic [WIDE_W-1:0] RECIP_MAX = WIDE_W'((1 << RECIP_W) - 1);

  // Seed at the middle of each mantissa interval: 2^16 / (1 + (index + 1/2) / 64)
  function automatic logic [FRAC_W-1:0] seed_value(input int index);
    return FRAC_W'(((longint'(1) << (FRAC_W + SEED_BITS + 2)) / longint'(2 * SEEDS + 2 * index + 1)
                    + 1) >> 1);
  endfunction

  logic [    FRAC_W-1:0] seed_table    [          SEEDS];
  logic [POSITION_W-1:0] leading;
  logic [    MANT_W-1:0] mantissa;
  logic                  zero_q        [RECIP_LATENCY-1];
  logic [POSITION_W-1:0] position_q    [RECIP_LATENCY-1];
  logic [    MANT_W-1:0] mantissa_s1_q;
  logic [    MANT_W-1:0] mantissa_s2_q;
  logic [    FRAC_W-1:0] seed_s2_q;
  logic [    FRAC_W-1:0] seed_s3_q;
  logic [    FRAC_W-1:0] seed_s4_q;
  logic [ PRODUCT_W-1:0] product_s3_q;
  logic [   ERROR_W-1:0] error_s4_q;
  logic [      FRAC_W:0] refined_s5_q;
  logic [ REFINED_W-1:0] refined;
  logic [    WIDE_W-1:0] shifted;
  logic [   READY_W-1:0] settle_q;
  logic [          15:0] boost_q;
  logic                  running;

  for (genvar index = 0; index < SEEDS; index++) begin : g_seed
    assign seed_table[index] = seed_value(index);
  end

  // Leading one and normalization
  always_comb begin
    leading = '0;
    for (int bit_index = 0; bit_index < MANT_W; bit_index++) begin
      if (boost[bit_index]) begin
        leading = POSITION_W'(bit_index);
      end
    end
    mantissa = boost << (POSITION_W'(MANT_W - 1) - leading);
  end

  assign running = (settle_q != READY_W'(RECIP_LATENCY));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boost_q  <= '0;
      settle_q <= '0;
    end else begin
      boost_q <= boost;
      if (boost != boost_q) begin
        settle_q <= '0;
      end else if (running) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (running) begin
      zero_q[0]     <= (boost == '0);
      position_q[0] <= leading;
      mantissa_s1_q <= mantissa;
      mantissa_s2_q <= mantissa_s1_q;
      seed_s2_q     <= seed_table[mantissa_s1_q[MANT_W-2-:SEED_BITS]];
      product_s3_q  <= mantissa_s2_q * seed_s2_q;
      seed_s3_q     <= seed_s2_q;
      error_s4_q    <= ERROR_W'(2 << FRAC_W) - ERROR_W'(product_s3_q >> (MANT_W - 1));
      seed_s4_q     <= seed_s3_q;
      refined_s5_q  <= (FRAC_W + 1)'(refined >> FRAC_W);
      for (int stage = 1; stage < RECIP_LATENCY - 1; stage++) begin
        zero_q[stage]     <= zero_q[stage-1];
        position_q[stage] <= position_q[stage-1];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  assign refined = seed_s4_q * error_s4_q + REFINED_W'(1 << (FRAC_W - 1));
  /* verilator lint_on UNUSEDSIGNAL */

  // 2^14 / boost = (2^16 / m) * 2^(12 - p)
  always_comb begin
    if (position_q[RECIP_LATENCY-2] <= POSITION_W'(12)) begin
      shifted = WIDE_W'(refined_s5_q) << (POSITION_W'(12) - position_q[RECIP_LATENCY-2]);
    end else begin
      shifted = (WIDE_W'(refined_s5_q) + (WIDE_W'(1) << (position_q[RECIP_LATENCY-2]
          - POSITION_W'(13)))) >> (position_q[RECIP_LATENCY-2] - POSITION_W'(12));
    end
  end

  always_ff @(posedge clk) begin
    if (running) begin
      if (zero_q[RECIP_LATENCY-2] || shifted > RECIP_MAX) begin
        recip <= RECIP_MAX[RECIP_W-1:0];
      end else begin
        recip <= shifted[RECIP_W-1:0];
      end
    end
  end

  assign ready = !running && (boost == boost_q);

endmodule
