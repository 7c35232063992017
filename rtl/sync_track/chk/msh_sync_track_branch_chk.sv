// Assertions of the branch control: weight range, states and the measurements never left empty

module msh_sync_track_branch_chk
  import msh_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             branch_boundary,
    input logic                             branch_attempt,
    input msh_branch_state_t [ANTENNAS-1:0] state_q,
    input msh_weight_t       [ANTENNAS-1:0] weight_q,
    input msh_weight_t       [ANTENNAS-1:0] root_q
);

  msh_branch_mask_t service;
  msh_branch_mask_t pending;

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_branch
    assign service[a] = state_q[a].state == BRANCH_IN_SERVICE;
    assign pending[a] = state_q[a].disable_pending;

    assert property (@(posedge clk) disable iff (!rst_n)
        weight_q[a] <= BRANCH_WEIGHT_ONE && root_q[a] <= BRANCH_WEIGHT_ONE)
    else $error("branch %0d weight or root above one", a);

    assert property (@(posedge clk) disable iff (!rst_n) weight_q[a] != '0 |-> service[a])
    else $error("branch %0d carries a weight outside service", a);

    assert property (@(posedge clk) disable iff (!rst_n) (weight_q[a] == '0) == (root_q[a] == '0))
    else $error("branch %0d weight and root disagree on zero", a);

    assert property (@(posedge clk) disable iff (!rst_n) pending[a] |-> service[a])
    else $error("branch %0d disable pending outside service", a);

  end

  // A boundary never empties the measurements
  assert property (@(posedge clk) disable iff (!rst_n)
      branch_boundary && !branch_attempt && service != '0 |=> service != '0)
  else $error("boundary left no branch in service");

  c_pending :
  cover property (@(posedge clk) disable iff (!rst_n) pending != '0);

endmodule

bind msh_sync_track_branch msh_sync_track_branch_chk u_msh_sync_track_branch_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .branch_boundary(branch_boundary),
    .branch_attempt (branch_attempt),
    .state_q        (state_q),
    .weight_q       (weight_q),
    .root_q         (root_q)
);
