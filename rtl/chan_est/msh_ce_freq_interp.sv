// Frequency interpolation between pilot-grid values. Carrier 3g+r is a weighted sum of the grid
// values g-3 to g+4 (g-3 to g+3 on the grid itself), with real weights from a Wiener set or from
// the built-in linear and hold sets. The eight multipliers take the I parts of a carrier in one
// clock and its Q parts in the next, which fits the two clocks per carrier of the stream. Every
// mode is referred to fine timing's target window, tau samples after the symbol's own, by a turn
// of the grid values before the buffer and of the estimates after the sum.

module msh_ce_freq_interp
  import msh_pkg::*;
  import msh_ce_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // per symbol
    input  msh_freq_interp_e                   mode,
    input  logic                               turn_load,
    input  logic signed      [  WIN_POS_W-1:0] turn_offset,
    input  msh_weight_t                        weight,
    input  logic             [            3:0] turn_fft_log2,
    input  logic                               epoch,
    input  logic             [            1:0] delayed_class,
    input  logic                               delayed_class_valid,
    input  logic                               last_seen,
    input  logic             [ GRID_IDX_W-1:0] last_grid,
    // grid positions entering the pilot path
    input  logic                               ahead_valid,
    input  logic             [ GRID_IDX_W-1:0] ahead_grid,
    input  logic                               ahead_epoch,
    // time-interpolated grid values
    input  logic                               grid_valid,
    input  ce_grid_value_t                     grid_value,
    // delayed carriers
    input  logic                               data_valid,
    input  msh_carrier_iq_t                    data_iq,
    input  ce_delay_meta_t                     data_meta,
    // Wiener cache
    output logic             [      SET_W-1:0] set_index,
    input  ce_coef_t         [WIENER_TAPS-1:0] set_coefs,
    // to the equalizer
    output logic                               out_valid,
    output msh_eq_in_t                         out_data,
    output logic                               out_grid_mismatch,
    output logic                               out_wiener_use
);

  localparam int TAPS = WIENER_TAPS;
  localparam int PAIRS = TAPS / 2;
  localparam int PRODUCT_W = CE_FINE_W + COEF_W;
  localparam int PAIR_W = PRODUCT_W + 1;
  localparam int TOTAL_W = PRODUCT_W + 3;
  localparam int WHOLE_SHIFT = COEF_FRAC_W + TURN_FRAC_W;
  localparam int SCALED_W = TOTAL_W - WHOLE_SHIFT;
  localparam int DISTANCE_W = GRID_IDX_W + 2;
  localparam logic signed [TOTAL_W-1:0] ROUND = TOTAL_W'(1 << (WHOLE_SHIFT - 1));
  localparam int FINE_SHIFT = COEF_FRAC_W;
  localparam int FINE_SCALED_W = TOTAL_W - FINE_SHIFT;
  localparam logic signed [TOTAL_W-1:0] FINE_ROUND_STEP =
      TOTAL_W'((1 << (FINE_SHIFT - 1)) - (1 << (WHOLE_SHIFT - 1)));
  localparam logic signed [FINE_SCALED_W-1:0] FINE_MAX =
      FINE_SCALED_W'((64'sd1 <<< (CE_W - 1)) - 1) <<< TURN_FRAC_W;
  localparam logic signed [FINE_SCALED_W-1:0] FINE_MIN =
      FINE_SCALED_W'(-(64'sd1 <<< (CE_W - 1))) <<< TURN_FRAC_W;
  localparam logic signed [CE_W-1:0] CE_MAX = {1'b0, {(CE_W - 1) {1'b1}}};
  localparam logic signed [CE_W-1:0] CE_MIN = {1'b1, {(CE_W - 1) {1'b0}}};
  localparam int MIN_FFT_LOG2 = 11;
  localparam int PHASE_SHIFT_W = $clog2(PHASE_W + 1);

  // Built-in weights: one, two thirds and one third, rounded to Q14
  localparam ce_coef_t COEF_ONE = ce_coef_t'(1 << COEF_FRAC_W);
  localparam ce_coef_t COEF_TWO_THIRDS = ce_coef_t'(10923);
  localparam ce_coef_t COEF_THIRD = ce_coef_t'(5461);

  // What travels beside a carrier while its estimate is formed
  typedef struct packed {
    msh_carrier_iq_t data;
    ce_delay_meta_t  meta;
    logic            estimate_valid;
  } carrier_side_t;

  ce_turned_grid_t                     buffer_q           [GRID_BUFFER];
  ce_turned_grid_t                     window             [       TAPS];
  logic            [         TAPS-1:0] active;
  logic            [         TAPS-1:0] present;
  logic            [         TAPS-1:0] below_top;
  logic            [         TAPS-1:0] above_bottom;
  logic signed     [   DISTANCE_W-1:0] to_top;
  logic                                lower_edge;
  logic                                upper_edge;
  logic                                above_top;
  logic                                use_wiener;
  logic            [              3:0] edge_distance;
  logic            [         TAPS-1:0] estimate_ok;

  // F1: window, set choice
  logic                                valid_f1_q;
  ce_fine_iq_t     [         TAPS-1:0] taps_f1_q;
  logic                                wiener_f1_q;
  logic                                mirror_f1_q;
  logic            [              1:0] phase_f1_q;
  logic                                pair_f1_q;
  logic            [        SET_W-1:0] set_f1_q;
  ce_coef_t        [         TAPS-1:0] coefs;
  ce_coef_t                            left_coef;
  ce_coef_t                            right_coef;
  carrier_side_t                       side_a_q;

  // Turn phase of the symbol
  logic            [PHASE_SHIFT_W-1:0] phase_shift;
  logic            [      PHASE_W-1:0] turn_phase_q;
  logic                                phase_load_q;
  // checked in the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                turn_ready_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // F2 onwards: multiply I then Q, add pairs, add all, round
  logic                                valid_f2_q;
  logic                                valid_f3_q;
  logic signed     [    CE_FINE_W-1:0] imag_f2_q          [       TAPS];
  ce_coef_t        [         TAPS-1:0] coefs_f2_q;
  logic                                product_valid_q;
  logic                                product_imag_q;
  logic signed     [    CE_FINE_W-1:0] multiplicand_q     [       TAPS];
  logic signed     [    PRODUCT_W-1:0] product_q          [       TAPS];
  logic                                pair_valid_q;
  logic                                pair_imag_q;
  logic signed     [       PAIR_W-1:0] pair_q             [      PAIRS];
  logic                                total_valid_q;
  logic                                total_imag_q;
  logic signed     [      TOTAL_W-1:0] total_q;
  logic signed     [         CE_W-1:0] chan_re_q;
  logic signed     [    CE_FINE_W-1:0] fine_re_q;
  logic signed     [    CE_FINE_W-1:0] estimate_fine_re_q;
  logic signed     [    CE_FINE_W-1:0] estimate_fine_im_q;
  carrier_side_t                       side_b_q;
  carrier_side_t                       side_c_q;
  logic                                scattered;
  logic                                estimate_valid_q;
  msh_eq_in_t                          estimate_q;

  // Target window turn
  logic                                turned_grid_valid;
  ce_turned_grid_t                     turned_grid_value;
  // checked in the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                turn_grid_miss;
  logic                                turn_misaligned;
  /* verilator lint_on UNUSEDSIGNAL */

  // The fraction bits drop out once the rounding constant is in
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [CE_W-1:0] round_saturate(input logic signed [TOTAL_W-1:0] value);
    logic signed [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(value >>> WHOLE_SHIFT);
    if (scaled > SCALED_W'(CE_MAX)) return CE_MAX;
    if (scaled < SCALED_W'(CE_MIN)) return CE_MIN;
    return scaled[CE_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The same sum with TURN_FRAC_W fraction bits left, for the turn back. The rounding constant
  // already in the sum is traded for the finer one.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [CE_FINE_W-1:0] round_saturate_fine(
      input logic signed [TOTAL_W-1:0] value);
    logic signed [FINE_SCALED_W-1:0] scaled;
    scaled = FINE_SCALED_W'((value + FINE_ROUND_STEP) >>> FINE_SHIFT);
    if (scaled > FINE_MAX) return FINE_MAX[CE_FINE_W-1:0];
    if (scaled < FINE_MIN) return FINE_MIN[CE_FINE_W-1:0];
    return scaled[CE_FINE_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Phase of tau
  always_comb begin
    if (turn_fft_log2 >= 4'(MIN_FFT_LOG2) && turn_fft_log2 <= 4'(MAX_FFT_LOG2)) begin
      phase_shift = PHASE_SHIFT_W'(PHASE_W) - PHASE_SHIFT_W'(turn_fft_log2);
    end else begin
      phase_shift = PHASE_SHIFT_W'(PHASE_W - MAX_FFT_LOG2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_load_q <= 1'b0;
      turn_ready_q <= 1'b0;
    end else begin
      phase_load_q <= turn_load;
      if (turn_load) begin
        turn_ready_q <= 1'b0;
      end else if (phase_load_q) begin
        turn_ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (turn_load) begin
      turn_phase_q <= PHASE_W'(turn_offset) << phase_shift;
    end
  end

  // Grid values by index modulo 16
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < GRID_BUFFER; entry++) begin
        buffer_q[entry] <= '0;
      end
    end else if (turned_grid_valid) begin
      buffer_q[turned_grid_value.grid[GRID_BUFFER_W-1:0]] <= turned_grid_value;
    end
  end

  // F0: window of the delayed carrier and its place in the band
  assign to_top = DISTANCE_W'(last_grid) - DISTANCE_W'(data_meta.grid);
  assign lower_edge = data_meta.grid < GRID_IDX_W'(WINDOW_LEFT);
  assign above_top = last_seen && (to_top == '0) && (data_meta.residue != 2'd0);
  assign upper_edge = last_seen && !lower_edge && !above_top
      && ((to_top <= DISTANCE_W'(2)) || (to_top == DISTANCE_W'(3) && data_meta.residue != 2'd0));
  assign use_wiener = (mode == INTERP_WIENER) && !above_top;

  always_comb begin
    if (lower_edge) begin
      edge_distance = 4'(data_meta.grid[1:0]) * 4'd3 + 4'(data_meta.residue);
    end else begin
      edge_distance = 4'(to_top[1:0]) * 4'd3 - 4'(data_meta.residue);
    end
  end

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      logic [GRID_IDX_W-1:0] position;
      position = data_meta.grid + GRID_IDX_W'(tap) - GRID_IDX_W'(WINDOW_LEFT);
      window[tap] = buffer_q[GRID_BUFFER_W'(position)];
      present[tap] = (window[tap].grid == position) && (window[tap].epoch == epoch);
      above_bottom[tap] = (DISTANCE_W'(data_meta.grid) + DISTANCE_W'(tap))
          >= DISTANCE_W'(WINDOW_LEFT);
      below_top[tap] = !last_seen || (to_top + DISTANCE_W'(WINDOW_LEFT) >= DISTANCE_W'(tap));
      if (use_wiener) begin
        active[tap] = above_bottom[tap] && below_top[tap]
            && !(tap == TAPS - 1 && data_meta.residue == 2'd0);
      end else begin
        active[tap] = (tap == WINDOW_LEFT) || (tap == WINDOW_LEFT + 1 && below_top[tap]);
      end
      estimate_ok[tap] = !active[tap] || window[tap].estimate_valid;
    end
  end

  assign out_grid_mismatch = data_valid && ((active & ~present) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f1_q <= 1'b0;
      valid_f2_q <= 1'b0;
      valid_f3_q <= 1'b0;
    end else begin
      valid_f1_q <= data_valid;
      valid_f2_q <= valid_f1_q;
      valid_f3_q <= valid_f2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        taps_f1_q[tap] <= active[tap] ? window[tap].iq : '0;
      end
      wiener_f1_q <= use_wiener;
      mirror_f1_q <= upper_edge;
      phase_f1_q <= data_meta.residue;
      pair_f1_q <= (mode == INTERP_LINEAR) && below_top[WINDOW_LEFT+1];
      set_f1_q                <= (lower_edge || upper_edge)
          ? SET_W'(EDGE_SET_BASE) + SET_W'(edge_distance) : SET_W'(data_meta.residue);
      side_a_q.data <= data_iq;
      side_a_q.meta <= data_meta;
      side_a_q.estimate_valid <= estimate_ok == '1;
    end
  end

  // F1: coefficients, an upper-edge set read backwards
  assign set_index = set_f1_q;

  // Linear and hold weights of T'[g] (left) and T'[g+1] (right). The hold mode, and every carrier
  // above the top grid position, take T'[g] alone.
  always_comb begin
    left_coef  = COEF_ONE;
    right_coef = '0;
    if (pair_f1_q && phase_f1_q == 2'd1) begin
      left_coef  = COEF_TWO_THIRDS;
      right_coef = COEF_THIRD;
    end else if (pair_f1_q && phase_f1_q == 2'd2) begin
      left_coef  = COEF_THIRD;
      right_coef = COEF_TWO_THIRDS;
    end
  end

  // Tap coefficients
  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      coefs[tap] = '0;
      if (wiener_f1_q) begin
        if (!mirror_f1_q) begin
          coefs[tap] = set_coefs[tap];
        end else if (phase_f1_q != 2'd0) begin
          coefs[tap] = set_coefs[TAPS-1-tap];
        end else if (tap < TAPS - 1) begin
          coefs[tap] = set_coefs[TAPS-2-tap];
        end
      end
    end
    if (!wiener_f1_q) begin
      coefs[WINDOW_LEFT]   = left_coef;
      coefs[WINDOW_LEFT+1] = right_coef;
    end
  end

  // The multiplicand is chosen a clock ahead and registered, because a select in front of the
  // multipliers missed 64 MHz. Carriers come at least two clocks apart, so F1 and F2 never meet.
  always_ff @(posedge clk) begin
    if (valid_f1_q) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        multiplicand_q[tap] <= taps_f1_q[tap].re;
        imag_f2_q[tap]      <= taps_f1_q[tap].im;
      end
      coefs_f2_q <= coefs;
    end else if (valid_f2_q) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        multiplicand_q[tap] <= imag_f2_q[tap];
      end
    end
  end

  // F2 and F3: I products, then Q products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q  <= 1'b0;
      product_imag_q   <= 1'b0;
      pair_valid_q     <= 1'b0;
      pair_imag_q      <= 1'b0;
      total_valid_q    <= 1'b0;
      total_imag_q     <= 1'b0;
      estimate_valid_q <= 1'b0;
    end else begin
      product_valid_q  <= valid_f2_q || valid_f3_q;
      product_imag_q   <= valid_f3_q;
      pair_valid_q     <= product_valid_q;
      pair_imag_q      <= product_imag_q;
      total_valid_q    <= pair_valid_q;
      total_imag_q     <= pair_imag_q;
      estimate_valid_q <= total_valid_q && total_imag_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_f2_q || valid_f3_q) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        product_q[tap] <= multiplicand_q[tap] * coefs_f2_q[tap];
      end
    end
    if (product_valid_q) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_q[pair] <= PAIR_W'(product_q[2*pair]) + PAIR_W'(product_q[2*pair+1]);
      end
    end
    if (pair_valid_q) begin
      total_q <= TOTAL_W'(pair_q[0]) + TOTAL_W'(pair_q[1]) + TOTAL_W'(pair_q[2])
          + TOTAL_W'(pair_q[3]) + ROUND;
    end
    if (total_valid_q && !total_imag_q) begin
      chan_re_q <= round_saturate(total_q);
      fine_re_q <= round_saturate_fine(total_q);
    end
  end

  // Side data, held two clocks per stage since carriers come two clocks apart at least
  always_ff @(posedge clk) begin
    if (valid_f2_q) begin
      side_b_q <= side_a_q;
    end
    if (pair_valid_q && !pair_imag_q) begin
      side_c_q <= side_b_q;
    end
  end

  // The delayed symbol's scattered pilots follow from its own grid class
  assign scattered = delayed_class_valid && (side_c_q.meta.residue == 2'd0)
      && (side_c_q.meta.grid[1:0] == delayed_class);

  always_ff @(posedge clk) begin
    if (total_valid_q && total_imag_q) begin
      estimate_q.index           <= side_c_q.meta.index;
      estimate_q.iq              <= side_c_q.data;
      estimate_q.chan.re         <= chan_re_q;
      estimate_q.chan.im         <= round_saturate(total_q);
      // the weighted estimate is formed in the turn
      estimate_q.weighted        <= '0;
      estimate_q.flags           <= side_c_q.meta.flags;
      estimate_q.flags.scattered <= scattered;
      estimate_q.valid_estimate  <= side_c_q.estimate_valid;
      estimate_fine_re_q         <= fine_re_q;
      estimate_fine_im_q         <= round_saturate_fine(total_q);
    end
  end

  // Grid values turn on their way in, estimates on their way out
  msh_ce_target_turn u_turn (
      .clk              (clk),
      .rst_n            (rst_n),
      .phase_load       (phase_load_q),
      .phase_step       (turn_phase_q),
      .weight           (weight),
      .ahead_valid      (ahead_valid),
      .ahead_grid       (ahead_grid),
      .ahead_epoch      (ahead_epoch),
      .grid_valid       (grid_valid),
      .grid_value       (grid_value),
      .grid_turned_valid(turned_grid_valid),
      .grid_turned_value(turned_grid_value),
      .grid_miss        (turn_grid_miss),
      .carrier_valid    (data_valid),
      .carrier_grid     (data_meta.grid),
      .carrier_residue  (data_meta.residue),
      .estimate_valid   (estimate_valid_q),
      .estimate         (estimate_q),
      .estimate_fine_re (estimate_fine_re_q),
      .estimate_fine_im (estimate_fine_im_q),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_misaligned   (turn_misaligned)
  );

  assign out_wiener_use = valid_f1_q && wiener_f1_q;

endmodule
