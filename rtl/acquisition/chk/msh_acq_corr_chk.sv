// Assertions of the acquisition correlators, bound into msh_acq_corr

module msh_acq_corr_chk #(
    parameter int STAGES = 13
) (
    input logic              clk,
    input logic              rst_n,
    input logic              accept,
    input logic              overflow,
    input logic [STAGES-1:9] lane_stages,
    input logic              lane_valid
);

  // The input queue never overflows at the resampler's rates
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) !overflow;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow)
  else $error("acquisition input queue overflow");

  // Samples enter the schedule at least six clocks apart, so no RAM sees two accesses in a clock
  property p_issue_spacing;
    @(posedge clk) disable iff (!rst_n) accept |=> !accept [* 5];
  endproperty
  a_issue_spacing :
  assert property (p_issue_spacing)
  else $error("samples issued closer than six clocks");

  property p_lane_slots;
    @(posedge clk) disable iff (!rst_n) lane_valid |-> $past(
        |lane_stages
    );
  endproperty
  a_lane_slots :
  assert property (p_lane_slots)
  else $error("lane entry outside its slots");

endmodule

bind msh_acq_corr msh_acq_corr_chk #(
    .STAGES(STAGES)
) u_msh_acq_corr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .accept     (accept),
    .overflow   (overflow),
    .lane_stages(stage_q[STAGES-1:9]),
    .lane_valid (lane_valid)
);
