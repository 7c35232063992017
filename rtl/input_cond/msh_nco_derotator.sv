// NCO derotator, x[n] * e^{-j 2 pi phi[n]} with phi in turns.
// The phase accumulator steps by offset + track_freq on every accepted sample, so a new word
// changes only the slope and the phase stays continuous. The phase of a sample is taken when it is
// accepted, and sine and cosine run alongside the imbalance correction, which the sample leaves
// DATA_DELAY clocks later, exactly when they are ready. The multiplier splits the rotation into two
// partial products, so it takes one clock more than the shared default. Every lane has its own
// multiplier on the one sine and cosine, on the lane's clock. The output valid and each lane's mask
// run beside the multipliers on the shared clock, so they do not depend on which lanes took the
// sample, and a lane whose clock is stopped shows zeros instead of its last product.

module msh_nco_derotator
  import msh_pkg::*;
#(
    parameter int DATA_W = 16,
    parameter int DATA_DELAY = 6,
    parameter int LANES = 1
) (
    input  logic                                     clk,
    input  logic        [     LANES-1:0]             lane_clk,
    input  logic                                     rst_n,
    input  logic                                     phase_advance,
    input  logic signed [NCO_FREQ_W-1:0]             offset,
    input  logic signed [NCO_FREQ_W-1:0]             track_freq,
    input  logic                                     track_load,
    input  logic        [     LANES-1:0]             in_valid,
    input  logic        [     LANES-1:0][DATA_W-1:0] in_i,
    input  logic        [     LANES-1:0][DATA_W-1:0] in_q,
    output logic                                     out_valid,
    output msh_sample_t [     LANES-1:0]             out_sample
);

  localparam int TRIG_W = 16;
  localparam int ROTATION_W = TRIG_W + 1;
  localparam int OUT_SHIFT = (DATA_W - 1) + (TRIG_W - 1) - (SAMPLE_W - 1);
  localparam int ROTATION_LOW_W = 8;
  localparam int ROTATION_LATENCY = msh_common_pkg::cmul_latency(ROTATION_LOW_W);

  if (DATA_DELAY != msh_common_pkg::SINCOS_LATENCY + 1) begin : g_bad_delay
    $error("msh_nco_derotator: sine and cosine must meet the sample");
  end

  logic        [      NCO_FREQ_W-1:0]            freq_track_q;
  logic        [      NCO_FREQ_W-1:0]            phase_acc_q;
  logic        [         PHASE_W-1:0]            phase_q;
  logic                                          phase_valid_q;
  logic                                          rotation_valid;
  logic        [ROTATION_LATENCY-1:0]            product_valid_q;
  logic        [ROTATION_LATENCY-1:0][LANES-1:0] product_live_q;
  // the shared pipeline above stands for every lane's valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [           LANES-1:0]            lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [          TRIG_W-1:0]            rotation_sin;
  logic signed [          TRIG_W-1:0]            rotation_cos;

  // Frequency word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_track_q <= '0;
    end else if (track_load) begin
      freq_track_q <= track_freq;
    end
  end

  // Phase accumulator, wrapping modulo one turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_acc_q <= '0;
    end else if (phase_advance) begin
      phase_acc_q <= phase_acc_q + offset + freq_track_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid_q <= 1'b0;
    end else begin
      phase_valid_q <= phase_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_advance) begin
      phase_q <= phase_acc_q[NCO_FREQ_W-1-:PHASE_W];
    end
  end

  // Sine and cosine
  msh_sincos #(
      .PHASE_W(PHASE_W),
      .OUT_W  (TRIG_W)
  ) u_sincos (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (phase_valid_q),
      .in_phase (phase_q),
      .out_valid(rotation_valid),
      .out_sin  (rotation_sin),
      .out_cos  (rotation_cos)
  );

  // Product valid and lane masks, alongside the multipliers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= '0;
    end else begin
      product_valid_q <= {product_valid_q[ROTATION_LATENCY-2:0], rotation_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (rotation_valid) product_live_q[0] <= in_valid;
    for (int stage = 1; stage < ROTATION_LATENCY; stage++) begin
      if (product_valid_q[stage-1]) product_live_q[stage] <= product_live_q[stage-1];
    end
  end

  assign out_valid = product_valid_q[ROTATION_LATENCY-1];

  // Complex multiply by cos - j sin per lane, scaled to SAMPLE_W. A lane without the sample
  // multiplies zero and is masked, so a branch that is off shows zeros.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [  DATA_W-1:0] lane_i;
    logic signed [  DATA_W-1:0] lane_q;
    logic signed [SAMPLE_W-1:0] product_re;
    logic signed [SAMPLE_W-1:0] product_im;

    assign lane_i = in_valid[lane] ? $signed(in_i[lane]) : '0;
    assign lane_q = in_valid[lane] ? $signed(in_q[lane]) : '0;

    msh_cmul #(
        .A_W(DATA_W),
        .B_W(ROTATION_W),
        .OUT_W(SAMPLE_W),
        .SHIFT(OUT_SHIFT),
        .B_LOW_W(ROTATION_LOW_W)
    ) u_cmul (
        .clk      (lane_clk[lane]),
        .rst_n    (rst_n),
        .in_valid (rotation_valid),
        .in_a_re  (lane_i),
        .in_a_im  (lane_q),
        .in_b_re  (ROTATION_W'(rotation_cos)),
        .in_b_im  (-ROTATION_W'(rotation_sin)),
        .out_valid(lane_valid[lane]),
        .out_re   (product_re),
        .out_im   (product_im)
    );

    assign out_sample[lane].re = product_live_q[ROTATION_LATENCY-1][lane] ? product_re : '0;
    assign out_sample[lane].im = product_live_q[ROTATION_LATENCY-1][lane] ? product_im : '0;
  end

endmodule
