// Gains of held pilots. A pilot held d symbols from its target still carries the phase of its own
// symbol, so it is turned back by d times the loops' last common phase step and phase slope. One
// sine and cosine unit refreshes the twelve gains e^(-j d (step + w slope)) / p, d = 1 to 3 over
// four bands of bins, at every trusted step, and each symbol keeps the copy in force at its load.
// A symbol loaded while a refill is under way goes on copying until the refill ends, so it takes
// every gain of the step before its load.

module msh_ce_held_gain
  import msh_pkg::*;
  import msh_ce_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // common phase step per symbol from the carrier loop
    input  logic                      phase_valid,
    input  logic signed [PHASE_W-1:0] phase_step,
    input  logic signed [PHASE_W-1:0] phase_slope,
    input  logic        [RECIP_W-1:0] boost_recip,
    // per symbol
    input  logic                      sym_load,
    // one grid carrier
    input  hold_code_t                carrier_code,
    input  logic        [ BAND_W-1:0] carrier_band,
    output ce_gain_t                  carrier_gain
);

  localparam int SINCOS_W = 16;
  localparam int TURN_TAG_W = BAND_W + 2;
  localparam int TAG_LAST = msh_common_pkg::SINCOS_LATENCY - 1;
  localparam logic [TURN_TAG_W-1:0] TAG_FINAL = {BAND_W'(BANDS - 1), 2'(HOLD_STEPS - 1)};

  logic signed [COEF_GAIN_W-1:0] recip_signed;
  logic step_seen_q;
  logic signed [PHASE_W-1:0] step_q;
  logic signed [PHASE_W-1:0] slope_q;
  logic turn_active_q;
  logic [BAND_W-1:0] turn_band_q;
  logic [1:0] turn_distance_q;
  logic signed [PHASE_W-1:0] band_phase;
  logic [PHASE_W-1:0] turn_phase;
  logic turn_valid;
  logic signed [SINCOS_W-1:0] turn_sin;
  logic signed [SINCOS_W-1:0] turn_cos;
  logic [TURN_TAG_W-1:0] turn_tag_q[msh_common_pkg::SINCOS_LATENCY];
  logic refill_final;
  logic refill_active_q;
  logic symbol_follow_q;
  ce_gain_t hold_gain_q[BANDS][HOLD_STEPS];
  ce_gain_t symbol_gain_q[BANDS][HOLD_STEPS];
  logic symbol_turned_q;
  logic signed [COEF_GAIN_W-1:0] symbol_recip_q;

  assign recip_signed = {1'b0, boost_recip};

  // Reciprocal of the boost times a sine or cosine at full scale; the high bits repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [COEF_GAIN_W-1:0] turn_gain(
      input logic signed [COEF_GAIN_W-1:0] recip, input logic signed [SINCOS_W-1:0] value);
    logic signed [COEF_GAIN_W+SINCOS_W-1:0] product;
    product = (recip * value + (COEF_GAIN_W + SINCOS_W)'(1 << (SINCOS_W - 2))) >>> (SINCOS_W - 1);
    return product[COEF_GAIN_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The plain reciprocal, or the turned gain of the carrier's band for a pilot held d symbols
  // away, conjugated for a source before the target. Distance codes run 0 to 2, so the unused code
  // 3 takes the last gain as well.
  function automatic ce_gain_t hold_gain(
      input hold_code_t code, input ce_gain_t held_1, input ce_gain_t held_2,
      input ce_gain_t held_3, input logic turned, input logic signed [COEF_GAIN_W-1:0] recip);
    ce_gain_t gain;
    gain.re = recip;
    gain.im = '0;
    if (turned && code.held) begin
      case (code.distance)
        2'd0: gain = held_1;
        2'd1: gain = held_2;
        default: gain = held_3;
      endcase
      if (code.early) begin
        gain.im = -gain.im;
      end
    end
    return gain;
  endfunction

  // Gain refresh at every trusted step. The slope is the phase difference between the centres of
  // the upper and the lower half of the band, about K/2 bins apart, so the bands centred at
  // -3K/8, -K/8, K/8 and 3K/8 take w = -3/4, -1/4, 1/4 and 3/4.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_seen_q <= 1'b0;
      step_q <= '0;
      slope_q <= '0;
      turn_active_q <= 1'b0;
      turn_band_q <= '0;
      turn_distance_q <= '0;
    end else if (phase_valid) begin
      step_seen_q <= 1'b1;
      step_q <= phase_step;
      slope_q <= phase_slope;
      turn_active_q <= 1'b1;
      turn_band_q <= '0;
      turn_distance_q <= '0;
    end else if (turn_active_q) begin
      if (turn_distance_q == 2'(HOLD_STEPS - 1)) begin
        turn_distance_q <= '0;
        turn_band_q <= turn_band_q + 1'b1;
        turn_active_q <= (turn_band_q != BAND_W'(BANDS - 1));
      end else begin
        turn_distance_q <= turn_distance_q + 1'b1;
      end
    end
  end

  always_comb begin
    case (turn_band_q)
      2'd0: band_phase = step_q - (slope_q >>> 1) - (slope_q >>> 2);
      2'd1: band_phase = step_q - (slope_q >>> 2);
      2'd2: band_phase = step_q + (slope_q >>> 2);
      default: band_phase = step_q + (slope_q >>> 1) + (slope_q >>> 2);
    endcase
    case (turn_distance_q)
      2'd0: turn_phase = -band_phase;
      2'd1: turn_phase = -(band_phase <<< 1);
      default: turn_phase = -((band_phase <<< 1) + band_phase);
    endcase
  end

  msh_sincos #(
      .PHASE_W(PHASE_W),
      .OUT_W  (SINCOS_W)
  ) u_turn (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (turn_active_q),
      .in_phase (turn_phase),
      .out_valid(turn_valid),
      .out_sin  (turn_sin),
      .out_cos  (turn_cos)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < msh_common_pkg::SINCOS_LATENCY; stage++) begin
        turn_tag_q[stage] <= '0;
      end
      for (int band = 0; band < BANDS; band++) begin
        for (int step = 0; step < HOLD_STEPS; step++) begin
          hold_gain_q[band][step] <= '0;
        end
      end
    end else begin
      turn_tag_q[0] <= {turn_band_q, turn_distance_q};
      for (int stage = 1; stage < msh_common_pkg::SINCOS_LATENCY; stage++) begin
        turn_tag_q[stage] <= turn_tag_q[stage-1];
      end
      if (turn_valid) begin
        hold_gain_q[turn_tag_q[TAG_LAST][TURN_TAG_W-1-:BAND_W]][turn_tag_q[TAG_LAST][1:0]] <= '{
            re: turn_gain(recip_signed, turn_cos),
            im: turn_gain(recip_signed, turn_sin)
        };
      end
    end
  end

  // Refill under way, from the clock after the step to its last write. A write of a refill cut
  // short by a new step may still leave the sine unit while the new one is issued, so only the
  // final write after the last issue ends it.
  assign refill_final = turn_valid && !turn_active_q && (turn_tag_q[TAG_LAST] == TAG_FINAL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_active_q <= 1'b0;
    end else if (phase_valid) begin
      refill_active_q <= 1'b1;
    end else if (refill_final) begin
      refill_active_q <= 1'b0;
    end
  end

  // A symbol loaded during a refill copies the gains again in every clock up to the one after the
  // final write. The first band's gains reach the copy 10 clocks after the step, and the first
  // carrier takes its gain 12 clocks after the load. A new step ends the copying, so no gain of a
  // step after the load reaches the symbol.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_follow_q <= 1'b0;
    end else begin
      symbol_follow_q <= (sym_load || symbol_follow_q) && refill_active_q && !phase_valid;
    end
  end

  // A symbol keeps the gains in force at its load, because a step may arrive while its last grid
  // values are still formed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_turned_q <= 1'b0;
      symbol_recip_q  <= '0;
    end else if (sym_load) begin
      symbol_turned_q <= step_seen_q;
      symbol_recip_q  <= recip_signed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int band = 0; band < BANDS; band++) begin
        for (int step = 0; step < HOLD_STEPS; step++) begin
          symbol_gain_q[band][step] <= '0;
        end
      end
    end else if (sym_load || symbol_follow_q) begin
      symbol_gain_q <= hold_gain_q;
    end
  end

  assign carrier_gain = hold_gain(
      carrier_code,
      symbol_gain_q[carrier_band][0],
      symbol_gain_q[carrier_band][1],
      symbol_gain_q[carrier_band][2],
      symbol_turned_q,
      symbol_recip_q
  );

endmodule
