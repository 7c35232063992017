// Crossing pairs of the acquisition unit: the mode trackers and the span tracker.
// The mode stage pairs crossings of every mode correlator, and the pair that takes the mode is
// saved. In the guard stage the matched N/32 sum of the chosen mode runs one more tracker, seeded
// with that pair, and its latest pair is saved. The two saved pairs vote on the guard.

module msh_acq_pairs
  import msh_pkg::*;
#(
    parameter int BRANCH_W = 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 ctrl_flush,
    input  logic                                 ctrl_mode_stage,
    input  logic                                 ctrl_mode_take,
    input  logic                                 ctrl_guard_stage,
    input  logic                                 ctrl_guard_clear,
    input  msh_branch_mask_t                     ctrl_branches,
    input  logic             [MAX_FFT_LOG2-11:0] ctrl_lags,
    input  msh_mode_e                            ctrl_mode,
    input  logic                                 entry_valid,
    input  logic             [              1:0] entry_index,
    input  logic             [     BRANCH_W-1:0] entry_branch,
    input  logic                                 entry_mode,
    input  logic                                 entry_ready,
    input  logic                                 entry_above,
    input  logic                                 entry_strong,
    input  logic             [ SAMPLE_CNT_W-1:0] entry_pos,
    output logic             [MAX_FFT_LOG2-11:0] mode_hit,
    output msh_branch_mask_t                     mode_hit_branches,
    output msh_branch_mask_t [MAX_FFT_LOG2-11:0] mode_paired,
    output logic                                 mode_pair_valid,
    output msh_guard_e                           mode_pair_guard,
    output logic                                 span_pair_valid,
    output msh_guard_e                           span_pair_guard
);

  // Entries one clock behind the peak tracker. Each carries the stage of its sample, because mode
  // sums of the last mode-stage samples are still on their way when the guard stage starts.
  logic                    pair_entry_valid_q;
  logic [             1:0] pair_entry_index_q;
  logic [    BRANCH_W-1:0] pair_entry_branch_q;
  logic                    pair_entry_mode_q;
  logic                    pair_entry_ready_q;
  logic                    pair_entry_above_q;
  logic                    pair_entry_strong_q;
  logic [SAMPLE_CNT_W-1:0] pair_entry_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_entry_valid_q <= 1'b0;
    end else begin
      pair_entry_valid_q <= entry_valid && !ctrl_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid) begin
      pair_entry_index_q  <= entry_index;
      pair_entry_branch_q <= entry_branch;
      pair_entry_mode_q   <= entry_mode;
      pair_entry_ready_q  <= entry_ready;
      pair_entry_above_q  <= entry_above;
      pair_entry_strong_q <= entry_strong;
      pair_entry_pos_q    <= entry_pos;
    end
  end

  // Mode trackers
  logic       [SAMPLE_CNT_W-1:0] mode_pair_pos;
  logic                          mode_pair_strong;
  msh_guard_e                    mode_pair_guard_next;

  msh_acq_mode #(
      .BRANCH_W(BRANCH_W)
  ) u_mode (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_flush       (ctrl_flush),
      .ctrl_run         (ctrl_mode_stage),
      .ctrl_branches    (ctrl_branches),
      .ctrl_lags        (ctrl_lags),
      .entry_valid      (pair_entry_valid_q && pair_entry_mode_q),
      .entry_index      (pair_entry_index_q),
      .entry_branch     (pair_entry_branch_q),
      .entry_ready      (pair_entry_ready_q),
      .entry_above      (pair_entry_above_q),
      .entry_strong     (pair_entry_strong_q),
      .entry_pos        (pair_entry_pos_q),
      .mode_hit         (mode_hit),
      .mode_hit_branches(mode_hit_branches),
      .mode_paired      (mode_paired),
      .mode_pair_pos    (mode_pair_pos),
      .mode_pair_strong (mode_pair_strong),
      .mode_pair_guard  (mode_pair_guard_next)
  );

  // Span tracker, which also follows the sum through the gate, so that a failed gate finds its
  // state up to date when it goes back to the fill in the middle of an excursion
  logic                          span_seed;
  logic                          span_entry_here;
  logic                          span_pair_hit;
  msh_guard_e                    span_pair_guard_next;
  logic       [SAMPLE_CNT_W-1:0] mode_pair_pos_q;
  logic                          mode_pair_strong_q;

  assign span_entry_here = ctrl_guard_stage && pair_entry_valid_q && !pair_entry_mode_q
      && pair_entry_ready_q && (pair_entry_index_q == 2'd0);
  assign span_seed = ctrl_guard_clear && mode_pair_valid;

  // The span's pairs seed nothing
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SAMPLE_CNT_W-1:0] span_pair_pos;
  logic                    span_pair_strong;
  /* verilator lint_on UNUSEDSIGNAL */

  msh_acq_pair u_span_pair (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl_flush  (ctrl_flush),
      .ctrl_seed   (span_seed),
      .ctrl_mode   (ctrl_mode),
      .seed_pos    (mode_pair_pos_q),
      .seed_strong (mode_pair_strong_q),
      .seed_guard  (mode_pair_guard),
      .entry_here  (span_entry_here),
      .entry_above (pair_entry_above_q),
      .entry_strong(pair_entry_strong_q),
      .entry_pos   (pair_entry_pos_q),
      .pair_hit    (span_pair_hit),
      .pair_guard  (span_pair_guard_next),
      .pair_pos    (span_pair_pos),
      .pair_strong (span_pair_strong)
  );

  // Saved pairs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_pair_valid    <= 1'b0;
      mode_pair_pos_q    <= '0;
      mode_pair_strong_q <= 1'b0;
      mode_pair_guard    <= GUARD_1_32;
    end else if (ctrl_flush) begin
      mode_pair_valid <= 1'b0;
    end else if (ctrl_mode_take && (mode_hit != '0)) begin
      mode_pair_valid    <= 1'b1;
      mode_pair_pos_q    <= mode_pair_pos;
      mode_pair_strong_q <= mode_pair_strong;
      mode_pair_guard    <= mode_pair_guard_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_pair_valid <= 1'b0;
      span_pair_guard <= GUARD_1_32;
    end else if (ctrl_flush || span_seed) begin
      span_pair_valid <= 1'b0;
    end else if (span_pair_hit) begin
      span_pair_valid <= 1'b1;
      span_pair_guard <= span_pair_guard_next;
    end
  end

endmodule
