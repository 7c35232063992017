// Branch clock gate groups and tuner enables of the two-branch build. A branch is on while the
// applied mask or the tracking unit's state has it enabled, a pending disable included. After it
// leaves, its groups and tuner stay on until its channel estimator is idle. Through sleep the
// branches that were on at the gate keep the tuner rule, and they stay on across the wake until
// the tracking unit has reloaded its states.
module msh_power_branches
  import msh_pkg::*;
#(
    parameter int RESTORE_CLOCKS = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  msh_branch_mask_t                 branch_enable,
    input  msh_branch_state_t [ANTENNAS-1:0] track_all_branch,
    input  msh_branch_mask_t                 ce_pwr_busy,
    input  logic                             sequencer_enable,
    input  logic                             wake_now,
    input  logic                             groups_on,
    input  logic                             tuner_on,
    output msh_branch_mask_t                 pwr_branch_front_enable,
    output msh_branch_mask_t                 pwr_branch_fft_enable,
    output msh_branch_mask_t                 pwr_branch_ce_enable,
    output msh_branch_mask_t                 tuner_enable
);

  localparam int RESTORE_W = $clog2(RESTORE_CLOCKS + 1);

  msh_branch_mask_t                 branch_live;
  msh_branch_mask_t                 branch_active;
  msh_branch_mask_t                 branch_on_d;
  msh_branch_mask_t                 branch_on_q;
  logic             [RESTORE_W-1:0] restore_left_q;
  logic                             restore_hold;

  // The core is in reset from the gate to R+3, so its branch states read their reset values
  // until the retained ones are loaded. We hold the gate's set through that time.
  assign restore_hold = wake_now || (restore_left_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_left_q <= '0;
    end else if (restore_hold) begin
      restore_left_q <= wake_now ? RESTORE_W'(RESTORE_CLOCKS) : restore_left_q - RESTORE_W'(1);
    end
  end

  // Branch on, and kept on while its estimator drains
  for (genvar a = 0; a < ANTENNAS; a++) begin : g_branch
    assign branch_live[a] = branch_enable[a] || (track_all_branch[a].state != BRANCH_OFF);
    assign branch_on_d[a] = branch_live[a] || (branch_on_q[a] && (ce_pwr_busy[a] || restore_hold));
  end

  assign branch_active = branch_live | branch_on_q;

  // Frozen with the sequencer while asleep, so it holds the set of the gate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      branch_on_q <= '0;
    end else if (sequencer_enable) begin
      branch_on_q <= branch_on_d;
    end
  end

  // Groups follow the branch while awake; asleep the shared gate holds them all off
  assign pwr_branch_front_enable = {ANTENNAS{groups_on}} & branch_active;
  assign pwr_branch_fft_enable = {ANTENNAS{groups_on}} & branch_active;
  assign pwr_branch_ce_enable = {ANTENNAS{groups_on}} & branch_active;

  // Asleep, the tuners of the branches on at the gate follow the release rule
  assign tuner_enable = {ANTENNAS{tuner_on}} & (groups_on ? branch_active : branch_on_q);

endmodule
