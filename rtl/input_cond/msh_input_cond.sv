// Input conditioning at the ADC rate.
// We accept an ADC sample pair only if the previous one was accepted at least two clocks earlier.
// Each branch removes its DC, corrects its I/Q imbalance and runs its own AGC loop, and one NCO
// turns every branch by the same phase. The NCO steps on every accepted pair, also while a branch
// is off, so a branch that starts later is turned by the same phase as the others. In the
// two-branch build each branch's conditioning and its derotator multiplier run on the branch's own
// clock, which the top keeps on while the branch is enabled or busy draining. The one-branch build
// runs them on the unit's clock.

module msh_input_cond
  import msh_pkg::*;
(
    input  logic                                                  clk,
    // the branch clocks, read only in the two-branch build
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [  ANTENNAS-1:0]                     clk_branch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                  rst_n,
    input  logic signed      [  ANTENNAS-1:0][         ADC_W-1:0] adc_i,
    input  logic signed      [  ANTENNAS-1:0][         ADC_W-1:0] adc_q,
    input  logic                                                  adc_valid,
    input  msh_branch_mask_t                                      pwr_branch_front_enable,
    // only the conditioning fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                                              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed      [NCO_FREQ_W-1:0]                     track_cond_nco_freq,
    input  logic                                                  track_cond_nco_load,
    input  logic                                                  cond_gain_restore,
    input  logic             [  ANTENNAS-1:0][        GAIN_W-1:0] cond_gain_restore_value,
    input  logic                                                  cond_loop_restore,
    input  msh_cond_retain_t [  ANTENNAS-1:0]                     cond_loop_restore_value,
    output msh_cond_retain_t [  ANTENNAS-1:0]                     cond_loop_state,
    output msh_sample_t      [  ANTENNAS-1:0]                     cond_rsmp_sample,
    output logic                                                  cond_rsmp_valid,
    output logic             [  ANTENNAS-1:0][        GAIN_W-1:0] cond_tuner_gain,
    output logic                                                  cond_tuner_gain_valid,
    output logic signed      [  ANTENNAS-1:0][BRANCH_LEVEL_W-1:0] cond_reg_level,
    output logic                                                  cond_reg_adc_drop,
    output msh_branch_mask_t                                      cond_pwr_branch_busy
);

  localparam int DATA_W = 16;
  // clocks from acceptance to the balanced sample
  localparam int BALANCE_DELAY = 6;
  // Clocks a branch keeps running after its enable falls. This covers the AGC's measurement
  // pipeline and the derotator, the longest path of a sample in flight.
  localparam int DRAIN_CLOCKS = 31;
  localparam int DRAIN_W = $clog2(DRAIN_CLOCKS + 1);

  logic                                         accept;
  logic                                         accepted_last_q;
  msh_branch_mask_t                             enable_q;
  msh_branch_mask_t                             start;
  msh_branch_mask_t                             balanced_valid_s5;
  msh_branch_mask_t                             gain_valid;
  logic             [ANTENNAS-1:0][ DATA_W-1:0] balanced_i_s5;
  logic             [ANTENNAS-1:0][ DATA_W-1:0] balanced_q_s5;
  logic             [ANTENNAS-1:0]              branch_clk;
  logic             [ANTENNAS-1:0][DRAIN_W-1:0] drain_q;

  // Drop rule, one decision for the pair
  assign accept = adc_valid && !accepted_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_last_q   <= 1'b0;
      cond_reg_adc_drop <= 1'b0;
    end else begin
      accepted_last_q   <= accept;
      cond_reg_adc_drop <= adc_valid && accepted_last_q;
    end
  end

  // Branch start on the rising enable. The flop leaves reset set, because the reset itself
  // starts every branch that is enabled in its first clock.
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

    assign cond_pwr_branch_busy[branch] = drain_q[branch] != '0;
  end

  // Per-branch DC, I/Q and AGC
  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
    msh_input_cond_branch #(
        .DATA_W(DATA_W)
    ) u_branch (
        .clk                    (branch_clk[branch]),
        .rst_n                  (rst_n),
        .enable                 (pwr_branch_front_enable[branch]),
        .start                  (start[branch]),
        .accept                 (accept),
        .adc_i                  ($signed(adc_i[branch])),
        .adc_q                  ($signed(adc_q[branch])),
        .cfg                    (cfg),
        .cond_gain_restore      (cond_gain_restore),
        .cond_gain_restore_value(cond_gain_restore_value[branch]),
        .cond_loop_restore      (cond_loop_restore),
        .cond_loop_restore_value(cond_loop_restore_value[branch]),
        .cond_loop_state        (cond_loop_state[branch]),
        .balanced_valid_s5      (balanced_valid_s5[branch]),
        .balanced_i_s5          (balanced_i_s5[branch]),
        .balanced_q_s5          (balanced_q_s5[branch]),
        .cond_tuner_gain        (cond_tuner_gain[branch]),
        .cond_tuner_gain_valid  (gain_valid[branch]),
        .cond_reg_level         (cond_reg_level[branch])
    );
  end

  // A branch that has never been enabled keeps a word of zero, so any valid word stands for all
  assign cond_tuner_gain_valid = |gain_valid;

  // NCO derotation; the phase of a pair is taken in s0
  msh_nco_derotator #(
      .DATA_W    (DATA_W),
      .DATA_DELAY(BALANCE_DELAY),
      .LANES     (ANTENNAS)
  ) u_nco_derotator (
      .clk          (clk),
      .lane_clk     (branch_clk),
      .rst_n        (rst_n),
      .phase_advance(accept),
      .offset       (cfg.nco_offset),
      .track_freq   (track_cond_nco_freq),
      .track_load   (track_cond_nco_load),
      .in_valid     (balanced_valid_s5),
      .in_i         (balanced_i_s5),
      .in_q         (balanced_q_s5),
      .out_valid    (cond_rsmp_valid),
      .out_sample   (cond_rsmp_sample)
  );

endmodule
