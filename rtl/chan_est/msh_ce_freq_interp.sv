// Frequency interpolation between pilot-grid values. We keep the last four time-interpolated grid
// values by grid index modulo 4 and interpolate linearly across each group of three carriers with
// weights 0, 1/3 and 2/3; above the last grid value of the symbol the last one is held.

module msh_ce_freq_interp
  import msh_pkg::*;
  import msh_ce_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  msh_freq_interp_e       mode,
    input  logic                   epoch,
    input  logic             [1:0] delayed_class,
    input  logic                   delayed_class_valid,
    // time-interpolated grid values
    input  logic                   grid_valid,
    input  ce_grid_value_t         grid_value,
    // delayed carriers
    input  logic                   data_valid,
    input  msh_carrier_iq_t        data_iq,
    input  ce_delay_meta_t         data_meta,
    // to the equalizer
    output logic                   out_valid,
    output msh_eq_in_t             out_data,
    output logic                   out_grid_mismatch
);

  localparam int INTERP_COEF_W = 17;
  localparam int DIFF_W = CE_W + 1;
  localparam int PRODUCT_W = DIFF_W + INTERP_COEF_W + 1;
  localparam int SUM_W = CE_W + 2;
  localparam logic [INTERP_COEF_W-1:0] THIRD = INTERP_COEF_W'(21845);
  localparam logic [INTERP_COEF_W-1:0] TWO_THIRDS = INTERP_COEF_W'(43691);
  localparam logic signed [CE_W-1:0] CE_MAX = {1'b0, {(CE_W - 1) {1'b1}}};
  localparam logic signed [CE_W-1:0] CE_MIN = {1'b1, {(CE_W - 1) {1'b0}}};

  ce_grid_value_t                      grid_q              [4];
  ce_grid_value_t                      left;
  ce_grid_value_t                      right;
  logic                                use_right;
  logic            [   GRID_IDX_W-1:0] next_grid;
  logic            [INTERP_COEF_W-1:0] coefficient;
  logic                                valid_s1_q;
  msh_carrier_iq_t                     data_s1_q;
  ce_delay_meta_t                      meta_s1_q;
  msh_carrier_iq_t                     left_s1_q;
  logic                                estimate_valid_s1_q;
  logic signed     [    PRODUCT_W-1:0] product_re_s1_q;
  logic signed     [    PRODUCT_W-1:0] product_im_s1_q;
  logic signed     [       DIFF_W-1:0] diff_re;
  logic signed     [       DIFF_W-1:0] diff_im;
  logic                                scattered;

  function automatic logic signed [CE_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(CE_MAX)) return CE_MAX;
    if (value < SUM_W'(CE_MIN)) return CE_MIN;
    return value[CE_W-1:0];
  endfunction

  // The high bits of the shifted step only repeat its sign
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [SUM_W-1:0] add_scaled(input logic signed [CE_W-1:0] base,
                                                         input logic signed [PRODUCT_W-1:0] step);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = (step + PRODUCT_W'(1 << (INTERP_COEF_W - 2))) >>> (INTERP_COEF_W - 1);
    return SUM_W'(base) + SUM_W'(rounded);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Grid values by index modulo 4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < 4; entry++) begin
        grid_q[entry] <= '0;
      end
    end else if (grid_valid) begin
      grid_q[grid_value.grid[1:0]] <= grid_value;
    end
  end

  assign next_grid = data_meta.grid + 1'b1;
  assign left      = grid_q[data_meta.grid[1:0]];
  assign right     = grid_q[next_grid[1:0]];
  assign use_right = (right.grid == next_grid) && (right.epoch == epoch);
  assign diff_re   = DIFF_W'(right.iq.re) - DIFF_W'(left.iq.re);
  assign diff_im   = DIFF_W'(right.iq.im) - DIFF_W'(left.iq.im);

  // Wiener coefficients are not built, so that setting falls back to linear
  always_comb begin
    coefficient = '0;
    if (mode != INTERP_HOLD && use_right) begin
      case (data_meta.residue)
        2'd1: coefficient = THIRD;
        2'd2: coefficient = TWO_THIRDS;
        default: coefficient = '0;
      endcase
    end
  end

  assign out_grid_mismatch = data_valid && ((left.grid != data_meta.grid) || (left.epoch != epoch));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      valid_s1_q <= data_valid;
      out_valid  <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      data_s1_q           <= data_iq;
      meta_s1_q           <= data_meta;
      left_s1_q           <= left.iq;
      estimate_valid_s1_q <= left.estimate_valid && (!use_right || right.estimate_valid);
      product_re_s1_q     <= diff_re * $signed({1'b0, coefficient});
      product_im_s1_q     <= diff_im * $signed({1'b0, coefficient});
    end
  end

  // The delayed symbol's scattered pilots follow from its own grid class
  assign scattered = delayed_class_valid && (meta_s1_q.residue == 2'd0)
      && (meta_s1_q.grid[1:0] == delayed_class);

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      out_data.index           <= meta_s1_q.index;
      out_data.iq              <= data_s1_q;
      out_data.chan.re         <= saturate(add_scaled(left_s1_q.re, product_re_s1_q));
      out_data.chan.im         <= saturate(add_scaled(left_s1_q.im, product_im_s1_q));
      out_data.flags           <= meta_s1_q.flags;
      out_data.flags.scattered <= scattered;
      out_data.valid_estimate  <= estimate_valid_s1_q;
    end
  end

endmodule
