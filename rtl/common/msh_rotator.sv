// Rotation of a complex value by exp(-j*2*pi*k*delta/N) for a signed bin k and window move delta.
// The phase in turns is k*delta/N modulo 1, and only the low log2(N) bits of k*delta matter, so we
// form it as (-k << (PHASE_W - log2 N)) * delta modulo 2^PHASE_W without any divide. The negated
// phase goes to the sine/cosine generator and the complex multiplier, while the value and the tag
// wait in a delay line.

module msh_rotator #(
    parameter int DATA_W = msh_pkg::CE_W,
    parameter int TAG_W = 1,
    parameter int PHASE_W = msh_pkg::PHASE_W,
    parameter int SINCOS_W = 16
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic signed [            DATA_W-1:0] in_re,
    input  logic signed [            DATA_W-1:0] in_im,
    input  logic signed [      msh_pkg::BIN_W:0] in_bin,
    input  logic signed [msh_pkg::WIN_POS_W-1:0] in_delta,
    input  logic        [                   3:0] in_fft_log2,
    input  logic        [             TAG_W-1:0] in_tag,
    output logic                                 out_valid,
    output logic signed [            DATA_W-1:0] out_re,
    output logic signed [            DATA_W-1:0] out_im,
    output logic        [             TAG_W-1:0] out_tag
);

  localparam int LATENCY = msh_common_pkg::ROTATOR_LATENCY;
  localparam int DATA_DELAY = msh_common_pkg::ROTATOR_PHASE_LATENCY
      + msh_common_pkg::SINCOS_LATENCY;
  localparam int MIN_FFT_LOG2 = 11;
  localparam int MAX_FFT_LOG2 = 13;
  localparam int SHIFT_W = $clog2(PHASE_W + 1);

  if (PHASE_W < MAX_FFT_LOG2) begin : g_bad_phase
    $error("msh_rotator: PHASE_W must be at least log2 of the largest FFT");
  end

  logic        [ PHASE_W-1:0] bin_negated;
  logic        [ PHASE_W-1:0] bin_shifted;
  logic        [ SHIFT_W-1:0] shift;
  logic        [ PHASE_W-1:0] phase_q;
  logic                       sincos_valid;
  logic signed [SINCOS_W-1:0] sincos_sin;
  logic signed [SINCOS_W-1:0] sincos_cos;
  logic                       stage_valid_q[ LATENCY-1];
  logic signed [  DATA_W-1:0] delay_re_q   [DATA_DELAY];
  logic signed [  DATA_W-1:0] delay_im_q   [DATA_DELAY];
  logic        [   TAG_W-1:0] tag_q        [   LATENCY];
  logic                       cmul_valid;

  // Phase word; an out-of-range FFT size is taken as the largest
  always_comb begin
    bin_negated = -PHASE_W'(in_bin);
    if (in_fft_log2 >= 4'(MIN_FFT_LOG2) && in_fft_log2 <= 4'(MAX_FFT_LOG2)) begin
      shift = SHIFT_W'(PHASE_W) - SHIFT_W'(in_fft_log2);
    end else begin
      shift = SHIFT_W'(PHASE_W - MAX_FFT_LOG2);
    end
    bin_shifted = bin_negated << shift;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      phase_q <= bin_shifted * PHASE_W'(in_delta);
    end
  end

  msh_sincos #(
      .PHASE_W(PHASE_W),
      .OUT_W  (SINCOS_W)
  ) u_sincos (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_q[0]),
      .in_phase (phase_q),
      .out_valid(sincos_valid),
      .out_sin  (sincos_sin),
      .out_cos  (sincos_cos)
  );

  // Valid chain enabling the value and tag delays
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY - 1; stage++) begin
        stage_valid_q[stage] <= 1'b0;
      end
    end else begin
      stage_valid_q[0] <= in_valid;
      for (int stage = 1; stage < LATENCY - 1; stage++) begin
        stage_valid_q[stage] <= stage_valid_q[stage-1];
      end
    end
  end

  // Value delay to the sine/cosine result
  always_ff @(posedge clk) begin
    if (in_valid) begin
      delay_re_q[0] <= in_re;
      delay_im_q[0] <= in_im;
    end
    for (int stage = 1; stage < DATA_DELAY; stage++) begin
      if (stage_valid_q[stage-1]) begin
        delay_re_q[stage] <= delay_re_q[stage-1];
        delay_im_q[stage] <= delay_im_q[stage-1];
      end
    end
  end

  msh_cmul #(
      .A_W  (DATA_W),
      .B_W  (SINCOS_W),
      .OUT_W(DATA_W),
      .SHIFT(SINCOS_W - 1)
  ) u_cmul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sincos_valid),
      .in_a_re  (delay_re_q[DATA_DELAY-1]),
      .in_a_im  (delay_im_q[DATA_DELAY-1]),
      .in_b_re  (sincos_cos),
      .in_b_im  (sincos_sin),
      .out_valid(cmul_valid),
      .out_re   (out_re),
      .out_im   (out_im)
  );

  // Tag delay over the whole latency
  always_ff @(posedge clk) begin
    if (in_valid) begin
      tag_q[0] <= in_tag;
    end
    for (int stage = 1; stage < LATENCY; stage++) begin
      if (stage_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  assign out_valid = cmul_valid;
  assign out_tag   = tag_q[LATENCY-1];

endmodule
