// Warm check gate and branch qualification of the acquisition unit.
// The gate reaches one sample further each way than the offsets it is given, and the check is late
// when it cannot cover that gate from samples of this attempt. With more than one member branch,
// each member's own matched sum is tracked at an index after the guard's and qualifies the branch
// on its own peak. The members' sum decides when every member qualifies, else the one that does.

module msh_acq_warm
  import msh_pkg::*;
#(
    parameter int ALIGN_MARGIN = 2
) (
    input  logic                                warm,
    input  msh_guard_e                          guard,
    input  msh_branch_mask_t                    members,
    input  logic             [             3:0] peak_pass,
    input  logic             [SAMPLE_CNT_W-1:0] predicted,
    input  logic signed      [ WARM_GATE_W-1:0] gate_first,
    input  logic signed      [ WARM_GATE_W-1:0] gate_last,
    input  logic             [SAMPLE_CNT_W-1:0] latest_count,
    input  logic             [SAMPLE_CNT_W-1:0] valid_from,
    output logic                                warm_own_sums,
    output msh_branch_mask_t                    warm_own,
    output msh_branch_mask_t                    warm_qualified,
    output logic             [             1:0] warm_measure_index,
    output logic             [             3:0] warm_track,
    output logic             [SAMPLE_CNT_W-1:0] warm_gate_first,
    output logic             [SAMPLE_CNT_W-1:0] warm_gate_last,
    output logic                                warm_late
);

  localparam logic signed [SAMPLE_CNT_W-1:0] ALIGN_LEAD_MIN = SAMPLE_CNT_W'(ALIGN_MARGIN);

  function automatic logic [1:0] own_index(input msh_guard_e guard_code, input int branch);
    return 2'(int'(guard_code) + 1 + branch);
  endfunction

  assign warm_own_sums = (ANTENNAS > 1) && warm && ($countones(members) > 1);
  assign warm_own = warm_own_sums ? members : '0;

  always_comb begin
    warm_qualified     = '0;
    warm_measure_index = guard;
    warm_track         = 4'(1) << guard;
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      if (!warm_own_sums) begin
        warm_qualified[branch] = members[branch] && peak_pass[guard];
      end else begin
        warm_qualified[branch] = members[branch] && peak_pass[own_index(guard, branch)];
        if (members[branch]) warm_track[own_index(guard, branch)] = 1'b1;
      end
    end
    if (warm && (warm_qualified != members)) begin
      for (int branch = ANTENNAS - 1; branch >= 0; branch--) begin
        if (warm_qualified[branch]) warm_measure_index = own_index(guard, branch);
      end
    end
  end

  // A peak on either edge of the gate fails, because the true maximum may lie outside. A check
  // that cannot cover its gate fails rather than move on to a later symbol.
  assign warm_gate_first = predicted + SAMPLE_CNT_W'(gate_first) - 1'b1;
  assign warm_gate_last = predicted + SAMPLE_CNT_W'(gate_last) + 1'b1;
  assign warm_late = ($signed(
      warm_gate_first - latest_count
  ) <= ALIGN_LEAD_MIN) || ($signed(
      warm_gate_first - valid_from
  ) < 0);

endmodule
