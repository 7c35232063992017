// Resampler from the ADC rate to the elementary rate of the channel.
// A symmetric FIR at the ADC rate removes what would alias, and a cubic Farrow interpolator picks
// one output every step input samples, where step is the nominal ratio plus the sampling-loop
// correction. A correction load changes only the step, so output times stay continuous. Every
// branch has its own prefilter and Farrow datapath on the one decision and mu, so all branches are
// sampled at the same instants. In the two-branch build the branch datapaths run on the branch's
// own clock, and the decision, mu, count and valids stay on the unit's clock.

module msh_resampler
  import msh_pkg::*;
(
    input  logic                                              clk,
    // the branch clocks, read only in the two-branch build
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [      ANTENNAS-1:0]             clk_branch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              rst_n,
    input  msh_sample_t      [      ANTENNAS-1:0]             cond_rsmp_sample,
    input  logic                                              cond_rsmp_valid,
    input  msh_branch_mask_t                                  pwr_branch_front_enable,
    // only rate_nominal is read; the bandwidth is set by the coefficients
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [PREFILTER_TAPS-1:0][COEF_W-1:0] map_rsmp_coef,
    input  logic signed      [        RATE_W-1:0]             track_rsmp_rate_corr,
    input  logic                                              track_rsmp_rate_load,
    output msh_sample_t      [      ANTENNAS-1:0]             rsmp_out_sample,
    output logic                                              rsmp_out_valid,
    output logic             [  SAMPLE_CNT_W-1:0]             rsmp_out_count,
    output msh_branch_mask_t                                  rsmp_pwr_branch_busy
);

  localparam int FILTERED_W = SAMPLE_W + 2;
  // clocks from a load of the prefilter's delay line to the first output computed from it
  localparam int PREFILTER_DELAY = 5;
  // Clocks a branch keeps running after its enable falls, past the Farrow window's own enable and
  // the whole Farrow pipeline
  localparam int DRAIN_CLOCKS = 31;
  localparam int DRAIN_W = $clog2(DRAIN_CLOCKS + 1);

  logic             [         RATE_W-1:0]                 rate_corr_q;
  logic             [         RATE_W-1:0]                 step;
  msh_branch_mask_t                                       enable_q;
  msh_branch_mask_t                                       start;
  msh_branch_mask_t [PREFILTER_DELAY-1:0]                 farrow_enable_q;
  msh_branch_mask_t [PREFILTER_DELAY-1:0]                 farrow_clear_q;
  logic                                                   filtered_valid;
  logic                                                   filtered_rail;
  logic             [       ANTENNAS-1:0][FILTERED_W-1:0] filtered_value;
  logic             [       ANTENNAS-1:0]                 branch_clk;
  logic             [       ANTENNAS-1:0][   DRAIN_W-1:0] drain_q;

  // Rate correction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_corr_q <= '0;
    end else if (track_rsmp_rate_load) begin
      rate_corr_q <= track_rsmp_rate_corr;
    end
  end

  assign step = cfg.rate_nominal + rate_corr_q;

  // Branch start on the rising enable; the reset itself starts a branch enabled in its first clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '1;
    end else begin
      enable_q <= pwr_branch_front_enable;
    end
  end

  assign start = pwr_branch_front_enable & ~enable_q;

  // Branch clocks. The one-branch build keeps its branch on the unit's clock.
  if (ANTENNAS > 1) begin : g_branch_clock
    assign branch_clk = clk_branch;
  end else begin : g_unit_clock
    assign branch_clk = clk;
  end

  // Drain count after the enable falls
  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_drain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_q[branch] <= DRAIN_W'(DRAIN_CLOCKS);
      end else if (pwr_branch_front_enable[branch]) begin
        drain_q[branch] <= DRAIN_W'(DRAIN_CLOCKS);
      end else if (drain_q[branch] != '0) begin
        drain_q[branch] <= drain_q[branch] - 1'b1;
      end
    end

    assign rsmp_pwr_branch_busy[branch] = drain_q[branch] != '0;
  end

  // The Farrow window of a lane follows its enable and start once the prefilter outputs from the
  // new line arrive, so no output of the line before the start enters the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      farrow_enable_q <= '1;
      farrow_clear_q  <= '0;
    end else begin
      farrow_enable_q <= {farrow_enable_q[PREFILTER_DELAY-2:0], pwr_branch_front_enable};
      farrow_clear_q  <= {farrow_clear_q[PREFILTER_DELAY-2:0], start};
    end
  end

  // Anti-alias prefilter
  msh_resampler_prefilter #(
      .TAPS (PREFILTER_TAPS),
      .OUT_W(FILTERED_W),
      .LANES(ANTENNAS)
  ) u_prefilter (
      .clk        (clk),
      .lane_clk   (branch_clk),
      .rst_n      (rst_n),
      .in_sample  (cond_rsmp_sample),
      .in_valid   (cond_rsmp_valid),
      .lane_enable(pwr_branch_front_enable),
      .lane_clear (start),
      .coef       (map_rsmp_coef),
      .out_valid  (filtered_valid),
      .out_rail   (filtered_rail),
      .out_value  (filtered_value)
  );

  // Interpolator
  msh_resampler_farrow #(
      .IN_W (FILTERED_W),
      .LANES(ANTENNAS)
  ) u_farrow (
      .clk        (clk),
      .lane_clk   (branch_clk),
      .rst_n      (rst_n),
      .in_valid   (filtered_valid),
      .in_rail    (filtered_rail),
      .in_value   (filtered_value),
      .lane_enable(farrow_enable_q[PREFILTER_DELAY-1]),
      .lane_clear (farrow_clear_q[PREFILTER_DELAY-1]),
      .step       (step),
      .out_valid  (rsmp_out_valid),
      .out_sample (rsmp_out_sample),
      .out_count  (rsmp_out_count)
  );

endmodule
