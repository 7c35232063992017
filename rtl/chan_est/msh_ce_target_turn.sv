// Target window turn of the frequency interpolation, in every mode. Grid value g is turned by
// e^{+j 3g phi} on its way into the grid buffer, keeping TURN_FRAC_W fraction bits, and the
// estimate of carrier k by e^{-j k phi} on its way out, where it is rounded. Both phases are
// accumulated over their ascending streams, restarting at index 0. With phi = 0 every value
// passes unchanged, at the same latency. With two branches a second turn, by the sine and cosine
// scaled by the branch's weight, gives the weighted estimate in the same clock.

module msh_ce_target_turn
  import msh_pkg::*;
  import msh_ce_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // per symbol
    input  logic                             phase_load,
    input  logic            [   PHASE_W-1:0] phase_step,
    // the delayed symbol's weight of this branch, u1.15
    input  msh_weight_t                      weight,
    // grid positions entering the pilot path
    input  logic                             ahead_valid,
    input  logic            [GRID_IDX_W-1:0] ahead_grid,
    input  logic                             ahead_epoch,
    // grid values into the buffer, one clock later
    input  logic                             grid_valid,
    input  ce_grid_value_t                   grid_value,
    output logic                             grid_turned_valid,
    output ce_turned_grid_t                  grid_turned_value,
    output logic                             grid_miss,
    // carriers entering the interpolator, and their estimates seven clocks later
    input  logic                             carrier_valid,
    input  logic            [GRID_IDX_W-1:0] carrier_grid,
    input  logic            [           1:0] carrier_residue,
    input  logic                             estimate_valid,
    input  msh_eq_in_t                       estimate,
    input  logic signed     [ CE_FINE_W-1:0] estimate_fine_re,
    input  logic signed     [ CE_FINE_W-1:0] estimate_fine_im,
    output logic                             out_valid,
    output msh_eq_in_t                       out_data,
    output logic                             out_misaligned
);

  localparam int TRIG_W = 16;
  localparam int SHIFT = TRIG_W - 1;
  localparam int PRODUCT_W = CE_W + TRIG_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int GRID_SHIFT = SHIFT - TURN_FRAC_W;
  localparam int SHIFTED_W = SUM_W - GRID_SHIFT;
  localparam int TABLE = 4;
  localparam int TABLE_W = $clog2(TABLE);
  localparam int TRIG_LATENCY = msh_common_pkg::SINCOS_LATENCY;
  localparam int OUT_DELAY = msh_common_pkg::CMUL_LATENCY;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (GRID_SHIFT - 1);
  // A weight code up to 2^16 - 1 and its scaled sine and cosine fit two bits above the sine
  localparam int WEIGHTED_B_W = TRIG_W + 2;
  localparam int WEIGHTED_PRODUCT_W = BRANCH_WEIGHT_W + 1 + TRIG_W;
  localparam logic signed [WEIGHTED_PRODUCT_W-1:0] WEIGHT_HALF =
      WEIGHTED_PRODUCT_W'(1) <<< (BRANCH_WEIGHT_FRAC_W - 1);
  localparam logic signed [SHIFTED_W-1:0] FINE_MAX =
      SHIFTED_W'((64'sd1 <<< (CE_W - 1)) - 1) <<< TURN_FRAC_W;
  localparam logic signed [SHIFTED_W-1:0] FINE_MIN =
      SHIFTED_W'(-(64'sd1 <<< (CE_W - 1))) <<< TURN_FRAC_W;

  typedef struct packed {
    logic                     valid;
    logic [GRID_IDX_W-1:0]    grid;
    logic                     epoch;
    logic signed [TRIG_W-1:0] cos;
    logic signed [TRIG_W-1:0] sin;
  } turn_entry_t;

  logic                              active_q;
  logic           [     PHASE_W-1:0] step_negated_q;
  logic           [     PHASE_W-1:0] grid_step_q;

  // Grid phases
  logic                              ahead_s1_q;
  logic                              ahead_first_s1_q;
  logic           [  GRID_IDX_W-1:0] ahead_grid_s1_q;
  logic                              ahead_epoch_s1_q;
  logic                              ahead_s2_q;
  logic           [     PHASE_W-1:0] ahead_phase_s2_q;
  logic                              ahead_trig_valid;
  logic signed    [      TRIG_W-1:0] ahead_sin;
  logic signed    [      TRIG_W-1:0] ahead_cos;
  logic           [TRIG_LATENCY-1:0] ahead_stage_q;
  logic           [  GRID_IDX_W-1:0] ahead_grid_q       [TRIG_LATENCY+1];
  logic                              ahead_epoch_q      [TRIG_LATENCY+1];
  turn_entry_t                       table_q            [         TABLE];
  turn_entry_t                       entry;

  // Grid values
  logic                              grid_s1_q;
  ce_grid_value_t                    grid_s1_value_q;
  logic                              grid_turn_s1_q;
  logic signed    [   PRODUCT_W-1:0] grid_rr_s1_q;
  logic signed    [   PRODUCT_W-1:0] grid_ii_s1_q;
  logic signed    [   PRODUCT_W-1:0] grid_ri_s1_q;
  logic signed    [   PRODUCT_W-1:0] grid_ir_s1_q;
  logic signed    [       SUM_W-1:0] grid_sum_re;
  logic signed    [       SUM_W-1:0] grid_sum_im;

  // Estimate phases and turn
  logic                              carrier_trig_valid;
  logic signed    [      TRIG_W-1:0] carrier_sin;
  logic signed    [      TRIG_W-1:0] carrier_cos;
  logic                              turned_valid;
  logic signed    [        CE_W-1:0] turned_re;
  logic signed    [        CE_W-1:0] turned_im;
  logic signed    [        CE_W-1:0] weighted_re;
  logic signed    [        CE_W-1:0] weighted_im;
  msh_eq_in_t                        estimate_q         [     OUT_DELAY];
  logic                              estimate_turn_q    [     OUT_DELAY];
  logic           [   OUT_DELAY-2:0] estimate_valid_q;

  // The sum's lower fraction bits drop out in the shift
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [CE_FINE_W-1:0] round_saturate(
      input logic signed [SUM_W-1:0] sum);
    logic signed [SHIFTED_W-1:0] shifted;
    shifted = SHIFTED_W'(sum >>> GRID_SHIFT);
    if (shifted > FINE_MAX) return FINE_MAX[CE_FINE_W-1:0];
    if (shifted < FINE_MIN) return FINE_MIN[CE_FINE_W-1:0];
    return shifted[CE_FINE_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // floor((w c + 2^14) / 2^15), the sine or cosine scaled by the weight
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [WEIGHTED_B_W-1:0] scale_by_weight(
      input logic signed [TRIG_W-1:0] trig);
    logic signed [WEIGHTED_PRODUCT_W-1:0] product;
    product = $signed({1'b0, weight}) * trig + WEIGHT_HALF;
    return WEIGHTED_B_W'(product >>> BRANCH_WEIGHT_FRAC_W);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-symbol setting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      step_negated_q <= '0;
      grid_step_q    <= '0;
    end else if (phase_load) begin
      active_q       <= phase_step != '0;
      step_negated_q <= -phase_step;
      grid_step_q    <= (phase_step << 1) + phase_step;
    end
  end

  // Grid phase 3g phi, accumulated from grid position 0, then its sine and cosine. Grid positions
  // enter in ascending order from 0 with none skipped, so the sum is exactly 3g phi modulo one
  // turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_s1_q    <= 1'b0;
      ahead_s2_q    <= 1'b0;
      ahead_stage_q <= '0;
    end else begin
      ahead_s1_q    <= ahead_valid;
      ahead_s2_q    <= ahead_s1_q;
      ahead_stage_q <= {ahead_stage_q[TRIG_LATENCY-2:0], ahead_s2_q};
    end
  end

  always_ff @(posedge clk) begin
    if (ahead_valid) begin
      ahead_first_s1_q <= ahead_grid == '0;
      ahead_grid_s1_q  <= ahead_grid;
      ahead_epoch_s1_q <= ahead_epoch;
    end
    if (ahead_s1_q) begin
      ahead_phase_s2_q <= ahead_first_s1_q ? '0 : ahead_phase_s2_q + grid_step_q;
      ahead_grid_q[0]  <= ahead_grid_s1_q;
      ahead_epoch_q[0] <= ahead_epoch_s1_q;
    end
    for (int stage = 1; stage <= TRIG_LATENCY; stage++) begin
      if (stage == 1 ? ahead_s2_q : ahead_stage_q[stage-2]) begin
        ahead_grid_q[stage]  <= ahead_grid_q[stage-1];
        ahead_epoch_q[stage] <= ahead_epoch_q[stage-1];
      end
    end
  end

  msh_sincos #(
      .PHASE_W(PHASE_W),
      .OUT_W  (TRIG_W)
  ) u_grid_trig (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ahead_s2_q),
      .in_phase (ahead_phase_s2_q),
      .out_valid(ahead_trig_valid),
      .out_sin  (ahead_sin),
      .out_cos  (ahead_cos)
  );

  // Phases by grid index modulo 4. Grid positions enter at least six clocks apart and leave the
  // pilot path 16 clocks later, so an entry is read well before it is written again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < TABLE; slot++) begin
        table_q[slot] <= '0;
      end
    end else if (ahead_trig_valid) begin
      table_q[ahead_grid_q[TRIG_LATENCY][TABLE_W-1:0]] <= '{
          valid: 1'b1,
          grid: ahead_grid_q[TRIG_LATENCY],
          epoch: ahead_epoch_q[TRIG_LATENCY],
          cos: ahead_cos,
          sin: ahead_sin
      };
    end
  end

  assign entry = table_q[grid_value.grid[TABLE_W-1:0]];
  assign grid_miss = grid_valid && active_q
      && !(entry.valid && entry.grid == grid_value.grid && entry.epoch == grid_value.epoch);

  // Grid value turn: products, then the rounded sums straight into the buffer. An unturned value
  // takes zero fraction bits, so the interpolation then rounds exactly as without the turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_s1_q <= 1'b0;
    end else begin
      grid_s1_q <= grid_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grid_valid) begin
      grid_s1_value_q <= grid_value;
      grid_turn_s1_q  <= active_q;
      grid_rr_s1_q    <= grid_value.iq.re * entry.cos;
      grid_ii_s1_q    <= grid_value.iq.im * entry.sin;
      grid_ri_s1_q    <= grid_value.iq.re * entry.sin;
      grid_ir_s1_q    <= grid_value.iq.im * entry.cos;
    end
  end

  assign grid_sum_re = SUM_W'(grid_rr_s1_q) - SUM_W'(grid_ii_s1_q) + ROUND_HALF;
  assign grid_sum_im = SUM_W'(grid_ri_s1_q) + SUM_W'(grid_ir_s1_q) + ROUND_HALF;

  always_comb begin
    grid_turned_value.grid           = grid_s1_value_q.grid;
    grid_turned_value.epoch          = grid_s1_value_q.epoch;
    grid_turned_value.estimate_valid = grid_s1_value_q.estimate_valid;
    if (grid_turn_s1_q) begin
      grid_turned_value.iq.re = round_saturate(grid_sum_re);
      grid_turned_value.iq.im = round_saturate(grid_sum_im);
    end else begin
      grid_turned_value.iq.re = CE_FINE_W'(grid_s1_value_q.iq.re) <<< TURN_FRAC_W;
      grid_turned_value.iq.im = CE_FINE_W'(grid_s1_value_q.iq.im) <<< TURN_FRAC_W;
    end
  end

  assign grid_turned_valid = grid_s1_q;

  // Carrier phase -k phi, accumulated from carrier 0 as the grid phase is, then its sine and
  // cosine, ready with the estimate
  if (ANTENNAS == 1) begin : g_carrier_phase

    logic               carrier_s1_q;
    logic               carrier_first_s1_q;
    logic               carrier_s2_q;
    logic [PHASE_W-1:0] carrier_phase_s2_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        carrier_s1_q <= 1'b0;
        carrier_s2_q <= 1'b0;
      end else begin
        carrier_s1_q <= carrier_valid;
        carrier_s2_q <= carrier_s1_q;
      end
    end

    always_ff @(posedge clk) begin
      if (carrier_valid) begin
        carrier_first_s1_q <= (carrier_grid == '0) && (carrier_residue == 2'd0);
      end
      if (carrier_s1_q) begin
        carrier_phase_s2_q <= carrier_first_s1_q ? '0 : carrier_phase_s2_q + step_negated_q;
      end
    end

    msh_sincos #(
        .PHASE_W(PHASE_W),
        .OUT_W  (TRIG_W)
    ) u_carrier_trig (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (carrier_s2_q),
        .in_phase (carrier_phase_s2_q),
        .out_valid(carrier_trig_valid),
        .out_sin  (carrier_sin),
        .out_cos  (carrier_cos)
    );

    // One branch has no second turn, and its weighted estimate is the estimate
    assign weighted_re = '0;
    assign weighted_im = '0;

  end else begin : g_carrier_phase

    logic                           carrier_s1_q;
    logic        [     PHASE_W-1:0] carrier_phase_s1_q;
    logic                           early_valid;
    logic signed [      TRIG_W-1:0] early_sin;
    logic signed [      TRIG_W-1:0] early_cos;
    logic                           trig_valid_q;
    logic signed [      TRIG_W-1:0] sin_q;
    logic signed [      TRIG_W-1:0] cos_q;
    logic signed [WEIGHTED_B_W-1:0] scaled_sin_q;
    logic signed [WEIGHTED_B_W-1:0] scaled_cos_q;
    logic signed [   CE_FINE_W-1:0] weighted_a_re;
    logic signed [   CE_FINE_W-1:0] weighted_a_im;
    logic signed [WEIGHTED_B_W-1:0] weighted_b_re;
    logic signed [WEIGHTED_B_W-1:0] weighted_b_im;
    // the valid of the second turn is that of the first
    /* verilator lint_off UNUSEDSIGNAL */
    logic                           weighted_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    // The weight scales the sine and cosine in a registered multiply of its own, so the phase is
    // accumulated a clock earlier, with the carrier's own strobe, and both pairs meet the estimate
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        carrier_s1_q <= 1'b0;
        trig_valid_q <= 1'b0;
      end else begin
        carrier_s1_q <= carrier_valid;
        trig_valid_q <= early_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (carrier_valid) begin
        carrier_phase_s1_q <= ((carrier_grid == '0) && (carrier_residue == 2'd0)) ? '0
            : carrier_phase_s1_q + step_negated_q;
      end
      if (early_valid) begin
        sin_q        <= early_sin;
        cos_q        <= early_cos;
        scaled_sin_q <= scale_by_weight(early_sin);
        scaled_cos_q <= scale_by_weight(early_cos);
      end
    end

    msh_sincos #(
        .PHASE_W(PHASE_W),
        .OUT_W  (TRIG_W)
    ) u_carrier_trig (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (carrier_s1_q),
        .in_phase (carrier_phase_s1_q),
        .out_valid(early_valid),
        .out_sin  (early_sin),
        .out_cos  (early_cos)
    );

    assign carrier_trig_valid = trig_valid_q;
    assign carrier_sin = sin_q;
    assign carrier_cos = cos_q;

    // Without a turn the weight multiplies the rounded estimate, so a weight of one gives the
    // estimate bit for bit in both cases
    assign weighted_a_re = active_q ? estimate_fine_re
        : CE_FINE_W'(estimate.chan.re) <<< TURN_FRAC_W;
    assign weighted_a_im = active_q ? estimate_fine_im
        : CE_FINE_W'(estimate.chan.im) <<< TURN_FRAC_W;
    assign weighted_b_re = active_q ? scaled_cos_q : $signed(WEIGHTED_B_W'(weight));
    assign weighted_b_im = active_q ? scaled_sin_q : '0;

    msh_cmul #(
        .A_W  (CE_FINE_W),
        .B_W  (WEIGHTED_B_W),
        .OUT_W(CE_W),
        .SHIFT(SHIFT + TURN_FRAC_W)
    ) u_weighted_turn (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (estimate_valid),
        .in_a_re  (weighted_a_re),
        .in_a_im  (weighted_a_im),
        .in_b_re  (weighted_b_re),
        .in_b_im  (weighted_b_im),
        .out_valid(weighted_valid),
        .out_re   (weighted_re),
        .out_im   (weighted_im)
    );

  end

  assign out_misaligned = estimate_valid != carrier_trig_valid;

  // The estimate goes in with its fraction bits, so it is rounded once, after the turn
  msh_cmul #(
      .A_W  (CE_FINE_W),
      .B_W  (TRIG_W),
      .OUT_W(CE_W),
      .SHIFT(SHIFT + TURN_FRAC_W)
  ) u_estimate_turn (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (estimate_valid),
      .in_a_re  (estimate_fine_re),
      .in_a_im  (estimate_fine_im),
      .in_b_re  (carrier_cos),
      .in_b_im  (carrier_sin),
      .out_valid(turned_valid),
      .out_re   (turned_re),
      .out_im   (turned_im)
  );

  // Estimate and its side data wait beside the multiplier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_valid_q <= '0;
    end else begin
      estimate_valid_q <= {estimate_valid_q[OUT_DELAY-3:0], estimate_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (estimate_valid) begin
      estimate_q[0]      <= estimate;
      estimate_turn_q[0] <= active_q;
    end
    for (int stage = 1; stage < OUT_DELAY; stage++) begin
      if (estimate_valid_q[stage-1]) begin
        estimate_q[stage]      <= estimate_q[stage-1];
        estimate_turn_q[stage] <= estimate_turn_q[stage-1];
      end
    end
  end

  always_comb begin
    out_data = estimate_q[OUT_DELAY-1];
    if (estimate_turn_q[OUT_DELAY-1]) begin
      out_data.chan.re = turned_re;
      out_data.chan.im = turned_im;
    end
    if (ANTENNAS == 1) begin
      out_data.weighted = out_data.chan;
    end else begin
      out_data.weighted.re = weighted_re;
      out_data.weighted.im = weighted_im;
    end
  end

  assign out_valid = turned_valid;

endmodule
