// Timing and offset estimates of a cold gate in the acquisition unit.
// The matched sum's estimate is its gate peak, averaged with the last span's peak one symbol
// earlier. When the sharpened sum's peak lies more than Ng/16 from it, an echo has spread the
// matched peak, and the sharpened peak is taken instead. The offset weighs the angles of the last
// span, the first span and the gate 2:1:1, or the span and the gate equally after one span.

module msh_acq_estimate
  import msh_pkg::*;
#(
    parameter int DELTA_W = 16,
    parameter int CORR_W = 20,
    parameter int AGREE_SHIFT = 4
) (
    input  msh_guard_e                     guard,
    input  logic        [SAMPLE_CNT_W-1:0] guard_length,
    input  logic        [             1:0] measure_index,
    input  logic        [SAMPLE_CNT_W-1:0] predicted,
    input  logic                           single_span,
    input  logic signed [     PHASE_W-1:0] angle_first,
    input  logic signed [     PHASE_W-1:0] angle_early,
    input  logic        [SAMPLE_CNT_W-1:0] peak_pos       [4],
    input  logic signed [     PHASE_W-1:0] peak_angle     [4],
    input  logic        [      CORR_W-1:0] peak_magnitude [4],
    output logic                           est_sharpened,
    output logic        [             1:0] est_gate_index,
    output logic signed [     DELTA_W-1:0] est_delta,
    output logic signed [     DELTA_W-1:0] est_delta_taken,
    output logic signed [     PHASE_W-1:0] est_angle
);

  logic        [SAMPLE_CNT_W-1:0] sharp_pos;
  logic signed [     DELTA_W-1:0] matched_delta;
  logic signed [     DELTA_W-1:0] sharp_delta;
  logic        [     DELTA_W-1:0] spread;
  logic        [SAMPLE_CNT_W-1:0] agree_limit;
  logic signed [     PHASE_W-1:0] angle_early_delta;
  logic signed [     PHASE_W-1:0] angle_gate_delta;
  logic signed [     PHASE_W-1:0] angle_other_delta;
  logic signed [       PHASE_W:0] angle_delta;

  // A sharpened sum that never became ready in the gate leaves its magnitude cleared and is
  // ignored
  assign est_sharpened = guard != GUARD_1_4;
  assign est_gate_index = est_sharpened ? 2'(guard) + 2'd1 : 2'(guard);
  assign sharp_pos = peak_pos[est_gate_index];
  assign est_delta = DELTA_W'($signed(peak_pos[measure_index] - predicted));
  assign matched_delta = est_delta >>> 1;
  assign sharp_delta = DELTA_W'($signed(sharp_pos - predicted));
  assign spread = (sharp_delta >= matched_delta) ? DELTA_W'(sharp_delta - matched_delta)
                                                 : DELTA_W'(matched_delta - sharp_delta);
  assign agree_limit = guard_length >> AGREE_SHIFT;
  assign est_delta_taken = (!est_sharpened || (peak_magnitude[est_gate_index] == '0)
      || (SAMPLE_CNT_W'(spread) <= agree_limit)) ? matched_delta : sharp_delta;

  // The last span's angle, moved by a quarter of the first span's and of the gate's differences
  // from it, so nothing wraps
  assign angle_early_delta = angle_early - angle_first;
  assign angle_gate_delta = peak_angle[guard] - angle_first;
  assign angle_other_delta = single_span ? angle_gate_delta : angle_early_delta;
  assign angle_delta = (PHASE_W + 1)'(angle_other_delta) + (PHASE_W + 1)'(angle_gate_delta);
  assign est_angle = angle_first + PHASE_W'(angle_delta >>> 2);

endmodule
