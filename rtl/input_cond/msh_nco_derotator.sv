// NCO derotator, x[n] * e^{-j 2 pi phi[n]} with phi in turns.
// The phase accumulator steps by offset + track_freq on every accepted sample, so a new word
// changes only the slope and the phase stays continuous. The phase of a sample is taken when it is
// accepted, and sine and cosine run alongside the imbalance correction, which the sample leaves
// DATA_DELAY clocks later, exactly when they are ready. The multiplier splits the rotation into two
// partial products, so it takes one clock more than the shared default.

module msh_nco_derotator
  import msh_pkg::*;
#(
    parameter int DATA_W = 16,
    parameter int DATA_DELAY = 6
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         phase_advance,
    input  logic signed [NCO_FREQ_W-1:0] offset,
    input  logic signed [NCO_FREQ_W-1:0] track_freq,
    input  logic                         track_load,
    input  logic                         in_valid,
    input  logic signed [    DATA_W-1:0] in_i,
    input  logic signed [    DATA_W-1:0] in_q,
    output logic                         out_valid,
    output msh_sample_t                  out_sample
);

  localparam int TRIG_W = 16;
  localparam int ROTATION_W = TRIG_W + 1;
  localparam int OUT_SHIFT = (DATA_W - 1) + (TRIG_W - 1) - (SAMPLE_W - 1);
  localparam int ROTATION_LOW_W = 8;

  if (DATA_DELAY != msh_common_pkg::SINCOS_LATENCY + 1) begin : g_bad_delay
    $error("msh_nco_derotator: sine and cosine must meet the sample");
  end

  logic        [NCO_FREQ_W-1:0] freq_track_q;
  logic        [NCO_FREQ_W-1:0] phase_acc_q;
  logic        [   PHASE_W-1:0] phase_q;
  logic                         phase_valid_q;
  // checked against in_valid in the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         rotation_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [    TRIG_W-1:0] rotation_sin;
  logic signed [    TRIG_W-1:0] rotation_cos;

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

  // Complex multiply by cos - j sin, scaled to SAMPLE_W
  msh_cmul #(
      .A_W(DATA_W),
      .B_W(ROTATION_W),
      .OUT_W(SAMPLE_W),
      .SHIFT(OUT_SHIFT),
      .B_LOW_W(ROTATION_LOW_W)
  ) u_cmul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_a_re  (in_i),
      .in_a_im  (in_q),
      .in_b_re  (ROTATION_W'(rotation_cos)),
      .in_b_im  (-ROTATION_W'(rotation_sin)),
      .out_valid(out_valid),
      .out_re   (out_sample.re),
      .out_im   (out_sample.im)
  );

endmodule
