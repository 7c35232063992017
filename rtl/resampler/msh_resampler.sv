// Resampler from the ADC rate to the elementary rate of the channel.
// A symmetric FIR at the ADC rate removes what would alias, and a cubic Farrow interpolator picks
// one output every step input samples, where step is the nominal ratio plus the sampling-loop
// correction. A correction load changes only the step, so output times stay continuous.

module msh_resampler
  import msh_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  msh_sample_t                                  cond_rsmp_sample,
    input  logic                                         cond_rsmp_valid,
    // only rate_nominal is read; the bandwidth is set by the coefficients
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                                     cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [PREFILTER_TAPS-1:0][COEF_W-1:0] map_rsmp_coef,
    input  logic signed [        RATE_W-1:0]             track_rsmp_rate_corr,
    input  logic                                         track_rsmp_rate_load,
    output msh_sample_t                                  rsmp_out_sample,
    output logic                                         rsmp_out_valid,
    output logic        [  SAMPLE_CNT_W-1:0]             rsmp_out_count
);

  localparam int FILTERED_W = SAMPLE_W + 2;

  logic        [    RATE_W-1:0] rate_corr_q;
  logic        [    RATE_W-1:0] step;
  logic                         filtered_valid;
  logic                         filtered_rail;
  logic signed [FILTERED_W-1:0] filtered_value;

  // Rate correction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_corr_q <= '0;
    end else if (track_rsmp_rate_load) begin
      rate_corr_q <= track_rsmp_rate_corr;
    end
  end

  assign step = cfg.rate_nominal + rate_corr_q;

  // Anti-alias prefilter
  msh_resampler_prefilter #(
      .TAPS (PREFILTER_TAPS),
      .OUT_W(FILTERED_W)
  ) u_prefilter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_sample(cond_rsmp_sample),
      .in_valid (cond_rsmp_valid),
      .coef     (map_rsmp_coef),
      .out_valid(filtered_valid),
      .out_rail (filtered_rail),
      .out_value(filtered_value)
  );

  // Interpolator
  msh_resampler_farrow #(
      .IN_W(FILTERED_W)
  ) u_farrow (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (filtered_valid),
      .in_rail   (filtered_rail),
      .in_value  (filtered_value),
      .step      (step),
      .out_valid (rsmp_out_valid),
      .out_sample(rsmp_out_sample),
      .out_count (rsmp_out_count)
  );

endmodule
