// Diversity branches of the tracking unit. The two-branch build measures each branch's noise and
// pilot sums from its continual pilots, averages them, and runs the branch states and weights. The
// one-branch build has one branch in service with weight one at all times, so nothing here is
// built and every output is a constant.

module msh_sync_track_diversity
  import msh_pkg::*;
#(
    parameter int PRODUCT_W = 17
) (
    // the one-branch build reads none of the inputs but the attempt start
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  msh_cfg_t                                          cfg,
    input  msh_branch_mask_t                                  reg_track_branch_enable,
    input  msh_mode_e                                         diversity_mode,
    // starts
    input  logic                                              diversity_apply,
    input  logic                                              diversity_attempt,
    input  logic                                              diversity_acquired,
    input  logic                                              diversity_warm_restore,
    input  logic                                              diversity_warm_accept,
    input  logic                                              diversity_warm_fail,
    input  msh_branch_mask_t                                  diversity_participants,
    input  msh_branch_retain_t                                diversity_retain,
    input  logic                                              win_all_boundary,
    input  msh_branch_mask_t                                  seq_all_branch_valid,
    input  logic                                              seq_all_valid,
    input  logic                                              seq_all_sym_start,
    // per-branch pilot terms from the store and the loop's measurement
    input  logic                                              store_loop_valid,
    input  logic signed        [ ANTENNAS-1:0][PRODUCT_W-1:0] store_noise_product_re,
    input  logic signed        [ ANTENNAS-1:0][PRODUCT_W-1:0] store_noise_product_im,
    input  logic               [ ANTENNAS-1:0][PRODUCT_W-1:0] store_noise_power,
    input  logic               [ ANTENNAS-1:0][PRODUCT_W-1:0] store_noise_previous_power,
    input  logic signed        [      BIN_W:0]                store_noise_bin,
    input  logic                                              loop_measure,
    input  logic signed        [WIN_POS_W-1:0]                loop_move,
    input  logic                                              loop_slope_valid,
    input  logic signed        [  PHASE_W-1:0]                loop_phase_error,
    input  logic signed        [  PHASE_W-1:0]                loop_slope,
    /* verilator lint_on UNUSEDSIGNAL */
    // branch states and weights
    output msh_branch_mask_t                                  store_service,
    output logic                                              track_reg_attempt,
    output msh_branch_state_t  [ ANTENNAS-1:0]                track_all_branch,
    output msh_branch_mask_t                                  track_seq_capture,
    output msh_weight_t        [ ANTENNAS-1:0]                track_seq_weights,
    output msh_weight_t        [ ANTENNAS-1:0]                track_seq_roots,
    output msh_branch_mask_t                                  track_acq_branches,
    output msh_branch_mask_t                                  track_ce_drop,
    output msh_branch_retain_t                                track_pwr_branch,
    // release status in, with the branch fields beside it out
    input  msh_status_t                                       core_status,
    output msh_status_t                                       track_reg_status
);

  localparam int SUM_W = 34;

  msh_branch_status_t [ANTENNAS-1:0] diversity_status;

  // Gain and level of each branch come from the front end
  always_comb begin
    track_reg_status = core_status;
    track_reg_status.branch = diversity_status;
  end

  // The register file applies the mask in the clock before the attempt starts, so the attempt
  // takes the new mask
  assign track_reg_attempt = diversity_apply;

  if (ANTENNAS > 1) begin : g_branches
    msh_branch_mask_t captured_now_q;
    msh_branch_mask_t captured_before_q;
    msh_branch_mask_t noise_valid;
    logic [ANTENNAS-1:0][SUM_W-1:0] noise_sum;
    logic [ANTENNAS-1:0][SUM_W-1:0] noise_pilot;
    msh_branch_mask_t measure_valid;
    msh_branch_mask_t averaged;
    msh_branch_mask_t qualified;
    logic [ANTENNAS-1:0][SUM_W-1:0] average_noise;
    logic [ANTENNAS-1:0][SUM_W-1:0] average_pilot;

    // Branches captured in this walk and the one before
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        captured_now_q <= '0;
        captured_before_q <= '0;
      end else if (seq_all_sym_start) begin
        captured_now_q <= '0;
        captured_before_q <= captured_now_q;
      end else if (seq_all_valid) begin
        captured_now_q <= captured_now_q | seq_all_branch_valid;
      end
    end

    // Noise and pilot sums of every branch, counted where both symbols were captured
    for (genvar a = 0; a < ANTENNAS; a++) begin : g_noise
      msh_sync_track_noise #(
          .PRODUCT_W(PRODUCT_W),
          .SUM_W    (SUM_W)
      ) u_noise (
          .clk                (clk),
          .rst_n              (rst_n),
          .noise_clear        (seq_all_sym_start),
          .term_valid         (store_loop_valid && loop_measure),
          .term_re            (store_noise_product_re[a]),
          .term_im            (store_noise_product_im[a]),
          .term_power         (store_noise_power[a]),
          .term_previous_power(store_noise_previous_power[a]),
          .term_bin           (store_noise_bin),
          .term_move          (loop_move),
          .term_fft_log2      (4'(fft_log2(diversity_mode))),
          .pass_start         (loop_slope_valid),
          .pass_phase         (loop_phase_error),
          .pass_slope         (loop_slope),
          .noise_valid        (noise_valid[a]),
          .noise_sum          (noise_sum[a]),
          .noise_pilot        (noise_pilot[a])
      );

      assign measure_valid[a] = noise_valid[a] && captured_now_q[a] && captured_before_q[a]
          && track_seq_capture[a];
    end

    msh_sync_track_branch #(
        .NOISE_W(SUM_W)
    ) u_branch (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg_enable         (reg_track_branch_enable),
        .cfg_settle         (cfg.settle),
        .cfg_noise_avg      (cfg.noise_avg),
        .cfg_snr_floor      (cfg.snr_floor),
        .branch_attempt     (diversity_attempt),
        .branch_acquired    (diversity_acquired),
        .branch_participants(diversity_participants),
        .branch_warm_restore(diversity_warm_restore),
        .branch_retain      (diversity_retain),
        .branch_warm_accept (diversity_warm_accept),
        .branch_warm_passed (diversity_participants),
        .branch_warm_fail   (diversity_warm_fail),
        .branch_boundary    (win_all_boundary),
        .measure_valid      (measure_valid),
        .measure_noise      (noise_sum),
        .measure_pilot      (noise_pilot),
        .branch_state       (track_all_branch),
        .branch_capture     (track_seq_capture),
        .branch_service     (store_service),
        .branch_weight      (track_seq_weights),
        .branch_root        (track_seq_roots),
        .branch_acq         (track_acq_branches),
        .branch_drop        (track_ce_drop),
        .branch_averaged    (averaged),
        .branch_qualified   (qualified),
        .branch_noise       (average_noise),
        .branch_pilot       (average_pilot),
        .branch_retain_out  (track_pwr_branch)
    );

    // Status: noise power N / 2^(NOISE_AVG + 1) and pilot power P / 2^NOISE_AVG per symbol
    always_comb begin
      for (int a = 0; a < ANTENNAS; a++) begin
        diversity_status[a] = '0;
        diversity_status[a].state = track_all_branch[a];
        diversity_status[a].averaged = averaged[a];
        diversity_status[a].qualified = qualified[a];
        diversity_status[a].weight = track_seq_weights[a];
        diversity_status[a].noise = BRANCH_POWER_W'(average_noise[a] >> (cfg.noise_avg + 1'b1));
        diversity_status[a].pilot = BRANCH_POWER_W'(average_pilot[a] >> cfg.noise_avg);
      end
    end
  end else begin : g_single
    assign store_service = '1;
    assign track_all_branch[0] = '{state: BRANCH_IN_SERVICE, disable_pending: 1'b0};
    assign track_seq_capture = '1;
    assign track_seq_weights[0] = BRANCH_WEIGHT_ONE;
    assign track_seq_roots[0] = BRANCH_WEIGHT_ONE;
    assign track_acq_branches = '1;
    assign track_ce_drop = '0;
    assign track_pwr_branch.enable = '1;
    assign track_pwr_branch.state = track_all_branch;
    assign track_pwr_branch.weight = track_seq_weights;
    assign track_pwr_branch.root = track_seq_roots;

    // The branch status is not mapped in this build and reads as in release 1.0
    assign diversity_status = '0;
  end

endmodule
