// Pilot extraction, two-slot pilot store and time interpolation. A scattered pilot Y * sign goes
// to slot (count div 4) mod 2 of its grid position, while the pilot-grid value for the delayed
// symbol is formed from both stored slots and the bypassed current pilot and then multiplied by
// the reciprocal of the boost, which gives H = Y / p. The eight slot-and-class entries each
// remember the count and window of the symbol that wrote them, so every stored value is rotated by
// its own window difference (never per slot). A held pilot d symbols from the target also takes
// the turned gain of its band from msh_ce_held_gain in place of the plain reciprocal.

module msh_ce_pilot_path
  import msh_pkg::*;
  import msh_ce_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // per symbol
    input  logic                             sym_load,
    input  logic            [ SYM_CNT_W-1:0] sym_count,
    input  logic            [ WIN_POS_W-1:0] sym_win_pos,
    input  logic            [ SYM_CNT_W-1:0] sym_target_count,
    input  logic            [           3:0] sym_fft_log2,
    input  logic            [           1:0] sym_class,
    input  logic            [   RECIP_W-1:0] boost_recip,
    // common phase step per symbol from the carrier loop
    input  logic                             phase_valid,
    input  logic signed     [   PHASE_W-1:0] phase_step,
    input  logic signed     [   PHASE_W-1:0] phase_slope,
    // source table
    input  logic                             table_clear,
    input  logic                             table_write,
    input  logic            [ SYM_CNT_W-1:0] table_count,
    input  logic            [ WIN_POS_W-1:0] table_win_pos,
    input  logic            [           1:0] table_class,
    // grid carriers of the current symbol
    input  logic                             in_valid,
    input  logic                             in_epoch,
    input  logic            [GRID_IDX_W-1:0] in_grid,
    input  logic                             in_scattered,
    input  logic                             in_prbs,
    input  logic signed     [       BIN_W:0] in_bin,
    input  msh_carrier_iq_t                  in_iq,
    // time-interpolated grid values
    output logic                             grid_valid,
    output logic                             grid_epoch,
    output logic            [GRID_IDX_W-1:0] grid_index,
    output logic                             grid_estimate_valid,
    output msh_carrier_iq_t                  grid_iq,
    // every class of the delayed symbol interpolated, from the clock after sym_load
    output logic                             sym_interpolated
);

  localparam int PRODUCT_W = CE_W + COEF_GAIN_W;
  localparam int CPRODUCT_W = PRODUCT_W + 1;
  localparam int REL_W = SYM_CNT_W + 1;
  localparam int SUM_W = CE_W + 4;
  localparam int HOLD_LIMIT = 3;
  localparam int ROT_TAG_W = GRID_IDX_W + BAND_W + 2 + 2 * CE_W;
  localparam logic signed [CE_W-1:0] CE_MAX = {1'b0, {(CE_W - 1) {1'b1}}};
  localparam logic signed [CE_W-1:0] CE_MIN = {1'b1, {(CE_W - 1) {1'b0}}};
  localparam logic signed [REL_W-1:0] SYM_MOD_REL = REL_W'(SYM_MOD);
  localparam logic signed [REL_W-1:0] HALF_MOD_REL = REL_W'(SYM_MOD / 2);

  typedef struct packed {
    logic                  epoch;
    logic [GRID_IDX_W-1:0] grid;
    logic [BAND_W-1:0]     band;
    logic                  scattered;
    msh_carrier_iq_t       pilot;
  } rot_tag_t;

  // Source table, indexed by slot and grid class
  logic                               source_valid_q       [ PILOT_SLOTS] [GRID_CLASSES];
  logic            [   SYM_CNT_W-1:0] source_count_q       [ PILOT_SLOTS] [GRID_CLASSES];
  logic            [   WIN_POS_W-1:0] source_win_q         [ PILOT_SLOTS] [GRID_CLASSES];

  // Per-symbol weights and rotations
  ce_weights_t                        stored_weights_q     [GRID_CLASSES];
  ce_weights_t                        bypass_weights_q     [GRID_CLASSES];
  logic signed     [   WIN_POS_W-1:0] delta_q              [ PILOT_SLOTS] [GRID_CLASSES];
  logic                               pilot_slot_q;
  logic            [             3:0] fft_log2_q;
  ce_weights_t                        stored_weights       [GRID_CLASSES];
  ce_weights_t                        bypass_weights       [GRID_CLASSES];

  // Held sources
  hold_code_t                         stored_code_q        [GRID_CLASSES];
  hold_code_t                         bypass_code_q        [GRID_CLASSES];
  hold_code_t                         stored_code          [GRID_CLASSES];
  hold_code_t                         bypass_code          [GRID_CLASSES];
  logic            [GRID_CLASSES-1:0] stored_clean;
  logic            [GRID_CLASSES-1:0] bypass_clean;
  logic            [GRID_CLASSES-1:0] class_bypass_q;
  logic signed     [       REL_W-1:0] stored_hold_rel      [GRID_CLASSES];
  logic signed     [       REL_W-1:0] bypass_hold_rel      [GRID_CLASSES];
  logic            [      BAND_W-1:0] band_s2;
  logic signed     [         BIN_W:0] band_edge;
  ce_gain_t                           gain_s12_q;
  ce_gain_t                           gain_s13_q;

  // Pipeline
  logic                               valid_s1_q;
  logic                               epoch_s1_q;
  logic                               epoch_s2_q;
  logic                               epoch_s12_q;
  logic            [  GRID_IDX_W-1:0] grid_s1_q;
  logic                               scattered_s1_q;
  logic                               prbs_s1_q;
  logic signed     [         BIN_W:0] bin_s1_q;
  msh_carrier_iq_t                    iq_s1_q;
  logic                               valid_s2_q;
  logic            [  GRID_IDX_W-1:0] grid_s2_q;
  logic                               scattered_s2_q;
  logic signed     [         BIN_W:0] bin_s2_q;
  msh_carrier_iq_t                    stored0_s2_q;
  msh_carrier_iq_t                    stored1_s2_q;
  msh_carrier_iq_t                    pilot_s2_q;
  logic            [      2*CE_W-1:0] store0_rdata;
  logic            [      2*CE_W-1:0] store1_rdata;
  logic                               store_write;
  logic                               store0_en;
  logic                               store1_en;
  logic                               store0_we;
  logic                               store1_we;
  logic            [ GRID_ADDR_W-1:0] store_addr;
  logic                               rot0_valid;
  logic signed     [        CE_W-1:0] rot0_re;
  logic signed     [        CE_W-1:0] rot0_im;
  rot_tag_t                           rot0_tag;
  logic signed     [        CE_W-1:0] rot1_re;
  logic signed     [        CE_W-1:0] rot1_im;
  rot_tag_t                           rot_in_tag;
  ce_weights_t                        weights_s11;
  hold_code_t                         code_s11;
  ce_gain_t                           gain_s11;
  logic                               valid_s12_q;
  logic            [  GRID_IDX_W-1:0] grid_s12_q;
  logic                               estimate_valid_s12_q;
  logic signed     [       SUM_W-1:0] sum_re_s12_q;
  logic signed     [       SUM_W-1:0] sum_im_s12_q;
  logic                               valid_s13_q;
  logic                               epoch_s13_q;
  logic            [  GRID_IDX_W-1:0] grid_s13_q;
  logic                               estimate_valid_s13_q;
  msh_carrier_iq_t                    interp_s13_q;
  logic                               valid_s14_q;
  logic                               epoch_s14_q;
  logic            [  GRID_IDX_W-1:0] grid_s14_q;
  logic                               estimate_valid_s14_q;
  logic signed     [   PRODUCT_W-1:0] product_rr_s14_q;
  logic signed     [   PRODUCT_W-1:0] product_ii_s14_q;
  logic signed     [   PRODUCT_W-1:0] product_ri_s14_q;
  logic signed     [   PRODUCT_W-1:0] product_ir_s14_q;

  function automatic logic signed [SUM_W-1:0] weighted(input logic signed [CE_W-1:0] value,
                                                       input logic [WEIGHT_W-1:0] weight);
    logic signed [SUM_W-1:0] wide;
    wide = SUM_W'(value);
    case (weight)
      3'd1: return wide;
      3'd2: return wide <<< 1;
      3'd3: return (wide <<< 1) + wide;
      3'd4: return wide <<< 2;
      default: return '0;
    endcase
  endfunction

  // The high bits only repeat the sign once the product is shifted
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [SUM_W-1:0] scale_down(input logic signed [CPRODUCT_W-1:0] value);
    logic signed [CPRODUCT_W-1:0] rounded;
    rounded = (value + CPRODUCT_W'(1 << (BOOST_FRAC_W - 1))) >>> BOOST_FRAC_W;
    return rounded[SUM_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [CE_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(CE_MAX)) return CE_MAX;
    if (value < SUM_W'(CE_MIN)) return CE_MIN;
    return value[CE_W-1:0];
  endfunction

  // Signed distance of a source symbol from the target, folded into half the count period
  function automatic logic signed [REL_W-1:0] relative(input logic [SYM_CNT_W-1:0] source,
                                                       input logic [SYM_CNT_W-1:0] target);
    logic signed [REL_W-1:0] difference;
    difference = REL_W'(source) - REL_W'(target);
    if (difference >= HALF_MOD_REL) difference = difference - SYM_MOD_REL;
    else if (difference < -HALF_MOD_REL) difference = difference + SYM_MOD_REL;
    return difference;
  endfunction

  function automatic logic [REL_W-1:0] magnitude(input logic signed [REL_W-1:0] value);
    return (value < 0) ? REL_W'(-value) : REL_W'(value);
  endfunction

  // Held source of a grid class, from its distance to the target
  function automatic hold_code_t hold_code(input logic signed [REL_W-1:0] rel);
    hold_code_t code;
    code = '0;
    for (int step = 0; step < HOLD_STEPS; step++) begin
      if (rel == REL_W'(step + 1)) begin
        code = '{held: 1'b1, early: 1'b0, distance: 2'(step)};
      end else if (rel == -REL_W'(step + 1)) begin
        code = '{held: 1'b1, early: 1'b1, distance: 2'(step)};
      end
    end
    return code;
  endfunction

  // Linear interpolation between two pilots four symbols apart around the target, else the
  // nearest pilot within three symbols held; weights come back as {valid, weight a, weight b}
  function automatic logic [2*WEIGHT_W:0] pair_weights(
      input logic valid_a, input logic signed [REL_W-1:0] rel_a, input logic valid_b,
      input logic signed [REL_W-1:0] rel_b);
    logic fresh_a;
    logic fresh_b;
    fresh_a = valid_a && (magnitude(rel_a) <= REL_W'(HOLD_LIMIT));
    fresh_b = valid_b && (magnitude(rel_b) <= REL_W'(HOLD_LIMIT));
    if (fresh_a && fresh_b && (rel_a - rel_b == 4) && rel_b <= 0 && rel_a >= 0) begin
      return {1'b1, WEIGHT_W'(-rel_b), WEIGHT_W'(rel_a)};
    end
    if (fresh_a && fresh_b && (rel_b - rel_a == 4) && rel_a <= 0 && rel_b >= 0) begin
      return {1'b1, WEIGHT_W'(rel_b), WEIGHT_W'(-rel_a)};
    end
    if (fresh_a && (!fresh_b || magnitude(rel_a) <= magnitude(rel_b))) begin
      return {1'b1, WEIGHT_W'(4), WEIGHT_W'(0)};
    end
    if (fresh_b) begin
      return {1'b1, WEIGHT_W'(0), WEIGHT_W'(4)};
    end
    return '0;
  endfunction

  // Weights of every class for this symbol
  always_comb begin
    logic signed [REL_W-1:0] rel_slot[PILOT_SLOTS];
    logic signed [REL_W-1:0] rel_current;
    logic [2*WEIGHT_W:0] pair;
    logic other_slot;
    other_slot  = ~sym_count[2];
    rel_current = relative(sym_count, sym_target_count);
    for (int grid_class = 0; grid_class < GRID_CLASSES; grid_class++) begin
      for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
        rel_slot[slot] = relative(source_count_q[slot][grid_class], sym_target_count);
      end

      pair = pair_weights(source_valid_q[1][grid_class], rel_slot[1], source_valid_q[0][grid_class],
                          rel_slot[0]);
      stored_weights[grid_class].valid = pair[2*WEIGHT_W];
      stored_weights[grid_class].slot1 = pair[2*WEIGHT_W-1-:WEIGHT_W];
      stored_weights[grid_class].slot0 = pair[WEIGHT_W-1:0];
      stored_weights[grid_class].current = '0;
      stored_hold_rel[grid_class] = '0;
      if (pair[2*WEIGHT_W] && pair[2*WEIGHT_W-1-:WEIGHT_W] == WEIGHT_W'(4)) begin
        stored_hold_rel[grid_class] = rel_slot[1];
      end else if (pair[2*WEIGHT_W] && pair[WEIGHT_W-1:0] == WEIGHT_W'(4)) begin
        stored_hold_rel[grid_class] = rel_slot[0];
      end

      pair = pair_weights(1'b1, rel_current, source_valid_q[other_slot][grid_class],
                          rel_slot[other_slot]);
      bypass_weights[grid_class].valid = pair[2*WEIGHT_W];
      bypass_weights[grid_class].current = pair[2*WEIGHT_W-1-:WEIGHT_W];
      bypass_weights[grid_class].slot0 = other_slot ? '0 : pair[WEIGHT_W-1:0];
      bypass_weights[grid_class].slot1 = other_slot ? pair[WEIGHT_W-1:0] : '0;
      bypass_hold_rel[grid_class] = '0;
      if (pair[2*WEIGHT_W] && pair[2*WEIGHT_W-1-:WEIGHT_W] == WEIGHT_W'(4)) begin
        bypass_hold_rel[grid_class] = rel_current;
      end else if (pair[2*WEIGHT_W] && pair[WEIGHT_W-1:0] == WEIGHT_W'(4)) begin
        bypass_hold_rel[grid_class] = rel_slot[other_slot];
      end
    end
  end

  // Held sources of the symbol
  always_comb begin
    for (int grid_class = 0; grid_class < GRID_CLASSES; grid_class++) begin
      stored_code[grid_class] = hold_code(stored_hold_rel[grid_class]);
      bypass_code[grid_class] = hold_code(bypass_hold_rel[grid_class]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int grid_class = 0; grid_class < GRID_CLASSES; grid_class++) begin
        stored_code_q[grid_class] <= '0;
        bypass_code_q[grid_class] <= '0;
      end
      class_bypass_q <= '0;
    end else if (sym_load) begin
      for (int grid_class = 0; grid_class < GRID_CLASSES; grid_class++) begin
        stored_code_q[grid_class] <= stored_code[grid_class];
        bypass_code_q[grid_class] <= bypass_code[grid_class];
      end
      class_bypass_q <= GRID_CLASSES'(1) << sym_class;
    end
  end

  // A class is clean when its estimate holds no pilot: a pair around the target, or a pilot of the
  // target symbol itself
  always_comb begin
    for (int grid_class = 0; grid_class < GRID_CLASSES; grid_class++) begin
      stored_clean[grid_class] = stored_weights_q[grid_class].valid
          && !stored_code_q[grid_class].held;
      bypass_clean[grid_class] = bypass_weights_q[grid_class].valid
          && !bypass_code_q[grid_class].held;
    end
  end

  // The current symbol's class takes the bypassed pilot, the others both stored slots
  assign sym_interpolated = &((class_bypass_q & bypass_clean) | (~class_bypass_q & stored_clean));

  // Band of a grid carrier by its bin, with the edges at about K/4 = 0.208 N from bin 0
  assign band_edge = (BIN_W + 1)'((1 << fft_log2_q) >> 2) - (BIN_W + 1)'((1 << fft_log2_q) >> 5)
      - (BIN_W + 1)'((1 << fft_log2_q) >> 6);

  always_comb begin
    if (bin_s2_q < -band_edge) begin
      band_s2 = 2'd0;
    end else if (bin_s2_q < 0) begin
      band_s2 = 2'd1;
    end else if (bin_s2_q < band_edge) begin
      band_s2 = 2'd2;
    end else begin
      band_s2 = 2'd3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int grid_class = 0; grid_class < GRID_CLASSES; grid_class++) begin
        stored_weights_q[grid_class] <= '0;
        bypass_weights_q[grid_class] <= '0;
        for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
          delta_q[slot][grid_class] <= '0;
        end
      end
      pilot_slot_q <= 1'b0;
      fft_log2_q   <= 4'd13;
    end else if (sym_load) begin
      for (int grid_class = 0; grid_class < GRID_CLASSES; grid_class++) begin
        stored_weights_q[grid_class] <= stored_weights[grid_class];
        bypass_weights_q[grid_class] <= bypass_weights[grid_class];
        for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
          delta_q[slot][grid_class] <= source_win_q[slot][grid_class] - sym_win_pos;
        end
      end
      pilot_slot_q <= sym_count[2];
      fft_log2_q   <= sym_fft_log2;
    end
  end

  // Source table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
        for (int grid_class = 0; grid_class < GRID_CLASSES; grid_class++) begin
          source_valid_q[slot][grid_class] <= 1'b0;
          source_count_q[slot][grid_class] <= '0;
          source_win_q[slot][grid_class]   <= '0;
        end
      end
    end else if (table_clear) begin
      for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
        for (int grid_class = 0; grid_class < GRID_CLASSES; grid_class++) begin
          source_valid_q[slot][grid_class] <= 1'b0;
        end
      end
    end else if (table_write) begin
      source_valid_q[table_count[2]][table_class] <= 1'b1;
      source_count_q[table_count[2]][table_class] <= table_count;
      source_win_q[table_count[2]][table_class]   <= table_win_pos;
    end
  end

  // Pilot extraction: the sign here, the reciprocal of the boost after the time interpolation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      valid_s1_q <= in_valid;
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      epoch_s1_q     <= in_epoch;
      grid_s1_q      <= in_grid;
      scattered_s1_q <= in_scattered;
      prbs_s1_q      <= in_prbs;
      bin_s1_q       <= in_bin;
      iq_s1_q        <= in_iq;
    end
  end

  // A PRBS bit of one means the pilot was sent as -boost
  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      pilot_s2_q.re  <= prbs_s1_q ? saturate(-SUM_W'(iq_s1_q.re)) : iq_s1_q.re;
      pilot_s2_q.im  <= prbs_s1_q ? saturate(-SUM_W'(iq_s1_q.im)) : iq_s1_q.im;
      epoch_s2_q     <= epoch_s1_q;
      grid_s2_q      <= grid_s1_q;
      scattered_s2_q <= scattered_s1_q;
      bin_s2_q       <= bin_s1_q;
      // Entries no symbol has written since the last clear read as zero
      stored0_s2_q   <= source_valid_q[0][grid_s1_q[1:0]] ? store0_rdata : '0;
      stored1_s2_q   <= source_valid_q[1][grid_s1_q[1:0]] ? store1_rdata : '0;
    end
  end

  // Pilot store: both slots are read at every grid carrier, and a scattered pilot is written two
  // clocks later into its own slot; grid carriers come at least six clocks apart.
  assign store_write = valid_s2_q && scattered_s2_q;
  assign store0_en   = in_valid || (store_write && !pilot_slot_q);
  assign store1_en   = in_valid || (store_write && pilot_slot_q);
  assign store0_we   = store_write && !pilot_slot_q;
  assign store1_we   = store_write && pilot_slot_q;
  assign store_addr  = store_write ? GRID_ADDR_W'(grid_s2_q) : GRID_ADDR_W'(in_grid);

  msh_ram_sp #(
      .DEPTH(GRID_CAP),
      .WIDTH(2 * CE_W)
  ) u_store0 (
      .clk  (clk),
      .en   (store0_en),
      .we   (store0_we),
      .addr (store_addr),
      .wdata(pilot_s2_q),
      .rdata(store0_rdata)
  );

  msh_ram_sp #(
      .DEPTH(GRID_CAP),
      .WIDTH(2 * CE_W)
  ) u_store1 (
      .clk  (clk),
      .en   (store1_en),
      .we   (store1_we),
      .addr (store_addr),
      .wdata(pilot_s2_q),
      .rdata(store1_rdata)
  );

  // Stored pilots brought to the current window
  assign rot_in_tag.epoch     = epoch_s2_q;
  assign rot_in_tag.grid      = grid_s2_q;
  assign rot_in_tag.band      = band_s2;
  assign rot_in_tag.scattered = scattered_s2_q;
  assign rot_in_tag.pilot     = pilot_s2_q;

  msh_rotator #(
      .DATA_W(CE_W),
      .TAG_W (ROT_TAG_W)
  ) u_rotate0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid_s2_q),
      .in_re      (stored0_s2_q.re),
      .in_im      (stored0_s2_q.im),
      .in_bin     (bin_s2_q),
      .in_delta   (delta_q[0][grid_s2_q[1:0]]),
      .in_fft_log2(fft_log2_q),
      .in_tag     (rot_in_tag),
      .out_valid  (rot0_valid),
      .out_re     (rot0_re),
      .out_im     (rot0_im),
      .out_tag    (rot0_tag)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  msh_rotator #(
      .DATA_W(CE_W),
      .TAG_W (1)
  ) u_rotate1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid_s2_q),
      .in_re      (stored1_s2_q.re),
      .in_im      (stored1_s2_q.im),
      .in_bin     (bin_s2_q),
      .in_delta   (delta_q[1][grid_s2_q[1:0]]),
      .in_fft_log2(fft_log2_q),
      .in_tag     (1'b0),
      .out_valid  (),
      .out_re     (rot1_re),
      .out_im     (rot1_im),
      .out_tag    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Weights and held source of the carrier's class
  assign weights_s11 = rot0_tag.scattered ? bypass_weights_q[rot0_tag.grid[1:0]]
                                          : stored_weights_q[rot0_tag.grid[1:0]];
  assign code_s11 = rot0_tag.scattered ? bypass_code_q[rot0_tag.grid[1:0]]
                                       : stored_code_q[rot0_tag.grid[1:0]];

  msh_ce_held_gain u_held_gain (
      .clk         (clk),
      .rst_n       (rst_n),
      .phase_valid (phase_valid),
      .phase_step  (phase_step),
      .phase_slope (phase_slope),
      .boost_recip (boost_recip),
      .sym_load    (sym_load),
      .carrier_code(code_s11),
      .carrier_band(rot0_tag.band),
      .carrier_gain(gain_s11)
  );

  // Weighted sum in quarters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s12_q <= 1'b0;
      valid_s13_q <= 1'b0;
      valid_s14_q <= 1'b0;
      grid_valid  <= 1'b0;
    end else begin
      valid_s12_q <= rot0_valid;
      valid_s13_q <= valid_s12_q;
      valid_s14_q <= valid_s13_q;
      grid_valid  <= valid_s14_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rot0_valid) begin
      epoch_s12_q <= rot0_tag.epoch;
      grid_s12_q <= rot0_tag.grid;
      estimate_valid_s12_q <= weights_s11.valid;
      gain_s12_q <= gain_s11;
      sum_re_s12_q <= weighted(
          rot0_re, weights_s11.slot0
      ) + weighted(
          rot1_re, weights_s11.slot1
      ) + weighted(
          rot0_tag.pilot.re, weights_s11.current
      ) + SUM_W'(2);
      sum_im_s12_q <= weighted(
          rot0_im, weights_s11.slot0
      ) + weighted(
          rot1_im, weights_s11.slot1
      ) + weighted(
          rot0_tag.pilot.im, weights_s11.current
      ) + SUM_W'(2);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s12_q) begin
      epoch_s13_q          <= epoch_s12_q;
      grid_s13_q           <= grid_s12_q;
      estimate_valid_s13_q <= estimate_valid_s12_q;
      gain_s13_q           <= gain_s12_q;
      interp_s13_q.re      <= saturate(sum_re_s12_q >>> 2);
      interp_s13_q.im      <= saturate(sum_im_s12_q >>> 2);
    end
    if (valid_s13_q) begin
      epoch_s14_q          <= epoch_s13_q;
      grid_s14_q           <= grid_s13_q;
      estimate_valid_s14_q <= estimate_valid_s13_q;
      product_rr_s14_q     <= interp_s13_q.re * gain_s13_q.re;
      product_ii_s14_q     <= interp_s13_q.im * gain_s13_q.im;
      product_ri_s14_q     <= interp_s13_q.re * gain_s13_q.im;
      product_ir_s14_q     <= interp_s13_q.im * gain_s13_q.re;
    end
  end

  // Divided by the boost and turned
  always_ff @(posedge clk) begin
    if (valid_s14_q) begin
      grid_epoch <= epoch_s14_q;
      grid_index <= grid_s14_q;
      grid_estimate_valid <= estimate_valid_s14_q;
      grid_iq.re <= saturate(
          scale_down(CPRODUCT_W'(product_rr_s14_q) - CPRODUCT_W'(product_ii_s14_q))
      );
      grid_iq.im <= saturate(
          scale_down(CPRODUCT_W'(product_ri_s14_q) + CPRODUCT_W'(product_ir_s14_q))
      );
    end
  end

endmodule
