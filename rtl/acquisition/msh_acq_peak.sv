// Magnitude, threshold test and peak tracking for the correlator lane.
// Each lane entry goes through the CORDIC for its magnitude and angle. We then test the normalized
// correlation 2|c|/E against the threshold, and compare it with the best entry so far of the same
// correlator by cross-multiplication, so nothing is divided. Only entries inside the gate and of a
// tracked correlator update the best values.

module msh_acq_peak
  import msh_pkg::*;
#(
    parameter int CORR_W   = 20,
    parameter int BRANCH_W = 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           lane_valid,
    input  logic        [             1:0] lane_index,
    input  logic        [    BRANCH_W-1:0] lane_branch,
    input  logic                           lane_mode,
    input  logic                           lane_ready,
    input  logic signed [      CORR_W-1:0] lane_re,
    input  logic signed [      CORR_W-1:0] lane_im,
    input  logic        [      CORR_W-1:0] lane_energy,
    input  logic        [SAMPLE_CNT_W-1:0] lane_pos,
    input  logic        [            15:0] ctrl_threshold,
    input  logic                           ctrl_flush,
    input  logic                           ctrl_clear,
    input  logic        [             3:0] ctrl_track,
    input  logic        [SAMPLE_CNT_W-1:0] ctrl_gate_first,
    input  logic        [SAMPLE_CNT_W-1:0] ctrl_gate_last,
    output logic                           entry_valid,
    output logic        [             1:0] entry_index,
    output logic        [    BRANCH_W-1:0] entry_branch,
    output logic                           entry_mode,
    output logic                           entry_ready,
    output logic                           entry_above,
    output logic                           entry_strong,
    output logic        [SAMPLE_CNT_W-1:0] entry_pos,
    output logic        [             3:0] peak_pass,
    output logic        [      CORR_W-1:0] peak_magnitude [4],
    output logic        [      CORR_W-1:0] peak_energy    [4],
    output logic        [SAMPLE_CNT_W-1:0] peak_pos       [4],
    output logic signed [     PHASE_W-1:0] peak_angle     [4]
);

  localparam int ITERATIONS = 14;
  localparam int LATENCY = msh_common_pkg::cordic_vec_latency(ITERATIONS);
  localparam int THRESHOLD_W = 16;
  // 2|c|/E against a u0.16 threshold compares |c| scaled by 2^17 with threshold times E
  localparam int MAGNITUDE_SHIFT = THRESHOLD_W + 1;
  localparam int SCALED_W = CORR_W + MAGNITUDE_SHIFT;
  // The strong level (3 thr + 1)/4 compares |c| scaled by 2^19 with 3 thr E + 2^16 E
  localparam int STRONG_SHIFT = MAGNITUDE_SHIFT + 2;
  localparam int STRONG_W = CORR_W + STRONG_SHIFT;
  localparam int CROSS_W = 2 * CORR_W;
  localparam int CORR_LOW_W = CORR_W / 2;
  localparam int THRESHOLD_LOW_W = THRESHOLD_W / 2;
  localparam int CORR_HIGH_W = CORR_W - CORR_LOW_W;
  localparam int THRESHOLD_HIGH_W = THRESHOLD_W - THRESHOLD_LOW_W;

  typedef struct packed {
    logic [1:0]              index;
    logic [BRANCH_W-1:0]     branch;
    logic                    mode;
    logic                    ready;
    logic [CORR_W-1:0]       energy;
    logic [SAMPLE_CNT_W-1:0] pos;
  } side_t;

  // CORDIC with the side data delayed alongside
  logic                      cordic_valid;
  logic        [ CORR_W-1:0] cordic_magnitude;
  logic signed [PHASE_W-1:0] cordic_angle;
  side_t                     side_q           [LATENCY];
  logic        [LATENCY-1:0] side_valid_q;
  side_t                     side_m0;

  msh_cordic_vec #(
      .IN_W      (CORR_W),
      .PHASE_W   (PHASE_W),
      .ITERATIONS(ITERATIONS)
  ) u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (lane_valid),
      .in_re        (lane_re),
      .in_im        (lane_im),
      .out_valid    (cordic_valid),
      .out_magnitude(cordic_magnitude),
      .out_angle    (cordic_angle)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else if (ctrl_flush) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[LATENCY-2:0], lane_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid) begin
      side_q[0] <= '{
          index: lane_index,
          branch: lane_branch,
          mode: lane_mode,
          ready: lane_ready,
          energy: lane_energy,
          pos: lane_pos
      };
    end
  end

  for (genvar step = 1; step < LATENCY; step++) begin : g_side
    always_ff @(posedge clk) begin
      if (side_valid_q[step-1]) begin
        side_q[step] <= side_q[step-1];
      end
    end
  end

  assign side_m0 = side_q[LATENCY-1];

  // Operands: the best entry of the same correlator, picked one clock ahead of the products. An
  // entry reads the best values three clocks before it may update them, which is safe because the
  // correlator issues its samples at least six clocks apart, so the four lane entries of one
  // correlator never meet in these stages.
  logic                           valid_m1_q;
  side_t                          side_m1_q;
  logic        [      CORR_W-1:0] magnitude_m1_q;
  logic signed [     PHASE_W-1:0] angle_m1_q;
  logic        [ THRESHOLD_W-1:0] threshold_m1_q;
  logic        [      CORR_W-1:0] best_magnitude_m1_q;
  logic        [      CORR_W-1:0] best_energy_m1_q;
  logic                           in_gate_m1_q;
  logic signed [SAMPLE_CNT_W-1:0] after_first_m0;
  logic signed [SAMPLE_CNT_W-1:0] before_last_m0;

  assign after_first_m0 = $signed(side_m0.pos - ctrl_gate_first);
  assign before_last_m0 = $signed(ctrl_gate_last - side_m0.pos);

  // A clear keeps the entries in flight, because the pair trackers need every sample. Entries that
  // leave m0, m1 or m2 in the clock of the clear are marked stale and update no peak.
  logic fresh_m1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1_q <= 1'b0;
      fresh_m1_q <= 1'b0;
    end else begin
      valid_m1_q <= cordic_valid && side_valid_q[LATENCY-1] && !ctrl_flush;
      fresh_m1_q <= !ctrl_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_valid) begin
      side_m1_q           <= side_m0;
      magnitude_m1_q      <= cordic_magnitude;
      angle_m1_q          <= cordic_angle;
      threshold_m1_q      <= ctrl_threshold;
      best_magnitude_m1_q <= peak_magnitude[side_m0.index];
      best_energy_m1_q    <= peak_energy[side_m0.index];
      in_gate_m1_q        <= (after_first_m0 >= 0) && (before_last_m0 >= 0);
    end
  end

  // Partial products of the low and high operand halves
  logic                                      valid_m2_q;
  side_t                                     side_m2_q;
  logic        [                 CORR_W-1:0] magnitude_m2_q;
  logic signed [                PHASE_W-1:0] angle_m2_q;
  logic        [ CORR_W+THRESHOLD_LOW_W-1:0] threshold_low_m2_q;
  logic        [CORR_W+THRESHOLD_HIGH_W-1:0] threshold_high_m2_q;
  logic        [      CORR_W+CORR_LOW_W-1:0] candidate_low_m2_q;
  logic        [     CORR_W+CORR_HIGH_W-1:0] candidate_high_m2_q;
  logic        [      CORR_W+CORR_LOW_W-1:0] incumbent_low_m2_q;
  logic        [     CORR_W+CORR_HIGH_W-1:0] incumbent_high_m2_q;
  logic                                      in_gate_m2_q;

  logic                                      fresh_m2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m2_q <= 1'b0;
      fresh_m2_q <= 1'b0;
    end else begin
      valid_m2_q <= valid_m1_q && !ctrl_flush;
      fresh_m2_q <= fresh_m1_q && !ctrl_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m1_q) begin
      side_m2_q <= side_m1_q;
      magnitude_m2_q <= magnitude_m1_q;
      angle_m2_q <= angle_m1_q;
      threshold_low_m2_q <= side_m1_q.energy * threshold_m1_q[THRESHOLD_LOW_W-1:0];
      threshold_high_m2_q <= side_m1_q.energy * threshold_m1_q[THRESHOLD_W-1:THRESHOLD_LOW_W];
      candidate_low_m2_q <= magnitude_m1_q * best_energy_m1_q[CORR_LOW_W-1:0];
      candidate_high_m2_q <= magnitude_m1_q * best_energy_m1_q[CORR_W-1:CORR_LOW_W];
      incumbent_low_m2_q <= side_m1_q.energy * best_magnitude_m1_q[CORR_LOW_W-1:0];
      incumbent_high_m2_q <= side_m1_q.energy * best_magnitude_m1_q[CORR_W-1:CORR_LOW_W];
      in_gate_m2_q <= in_gate_m1_q;
    end
  end

  // Products: threshold times energy, and the two sides of the comparison with the best entry
  logic                       valid_m3_q;
  side_t                      side_m3_q;
  logic        [  CORR_W-1:0] magnitude_m3_q;
  logic signed [ PHASE_W-1:0] angle_m3_q;
  logic        [SCALED_W-1:0] threshold_m3_q;
  logic        [ CROSS_W-1:0] candidate_m3_q;
  logic        [ CROSS_W-1:0] incumbent_m3_q;
  logic                       in_gate_m3_q;
  logic        [         3:0] best_valid_q;

  logic                       fresh_m3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m3_q <= 1'b0;
      fresh_m3_q <= 1'b0;
    end else begin
      valid_m3_q <= valid_m2_q && !ctrl_flush;
      fresh_m3_q <= fresh_m2_q && !ctrl_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m2_q) begin
      side_m3_q <= side_m2_q;
      magnitude_m3_q <= magnitude_m2_q;
      angle_m3_q <= angle_m2_q;
      threshold_m3_q <= (SCALED_W'(threshold_high_m2_q) << THRESHOLD_LOW_W)
          + SCALED_W'(threshold_low_m2_q);
      candidate_m3_q <= (CROSS_W'(candidate_high_m2_q) << CORR_LOW_W)
          + CROSS_W'(candidate_low_m2_q);
      incumbent_m3_q <= (CROSS_W'(incumbent_high_m2_q) << CORR_LOW_W)
          + CROSS_W'(incumbent_low_m2_q);
      in_gate_m3_q <= in_gate_m2_q;
    end
  end

  // Threshold and strong-level tests and best-entry update
  logic                update_m3;
  logic                above_m3;
  logic [STRONG_W-1:0] strong_level_m3;
  logic                strong_m3;

  assign above_m3 = side_m3_q.ready && (side_m3_q.energy != '0)
      && ({magnitude_m3_q, MAGNITUDE_SHIFT'(0)} >= threshold_m3_q);
  assign strong_level_m3 = (STRONG_W'(threshold_m3_q) << 1) + STRONG_W'(threshold_m3_q)
      + (STRONG_W'(side_m3_q.energy) << THRESHOLD_W);
  assign strong_m3 = above_m3 && ({magnitude_m3_q, STRONG_SHIFT'(0)} >= strong_level_m3);
  assign update_m3 = valid_m3_q && fresh_m3_q && side_m3_q.ready && in_gate_m3_q
      && ctrl_track[side_m3_q.index]
      && (!best_valid_q[side_m3_q.index] || (candidate_m3_q > incumbent_m3_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= '0;
      peak_pass    <= '0;
      for (int index = 0; index < 4; index++) begin
        peak_magnitude[index] <= '0;
        peak_energy[index]    <= '0;
        peak_pos[index]       <= '0;
        peak_angle[index]     <= '0;
      end
    end else if (ctrl_clear) begin
      best_valid_q <= '0;
      peak_pass    <= '0;
      for (int index = 0; index < 4; index++) begin
        peak_magnitude[index] <= '0;
        peak_energy[index]    <= '0;
      end
    end else if (valid_m3_q) begin
      if (update_m3) begin
        best_valid_q[side_m3_q.index]   <= 1'b1;
        peak_magnitude[side_m3_q.index] <= magnitude_m3_q;
        peak_energy[side_m3_q.index]    <= side_m3_q.energy;
        peak_pos[side_m3_q.index]       <= side_m3_q.pos;
        peak_angle[side_m3_q.index]     <= angle_m3_q;
      end
      if (fresh_m3_q && above_m3 && in_gate_m3_q && ctrl_track[side_m3_q.index]) begin
        peak_pass[side_m3_q.index] <= 1'b1;
      end
    end
  end

  assign entry_valid = valid_m3_q;
  assign entry_index = side_m3_q.index;
  assign entry_branch = side_m3_q.branch;
  assign entry_mode = side_m3_q.mode;
  assign entry_ready = side_m3_q.ready;
  assign entry_above = above_m3;
  assign entry_strong = strong_m3;
  assign entry_pos = side_m3_q.pos;

endmodule
