// Mode stage of the acquisition unit: one crossing-pair tracker per branch and lag.
// A lag takes the mode when its tracker pairs two crossings, outside a flush and only for the
// branches and lags allowed. The hits are registered, one clock behind the trackers, and the
// pairs found since the last flush are kept, so the sequencer can tell which branches have found
// the mode. The pair that took it is passed on, because its spacing also tells the guard.

module msh_acq_mode
  import msh_pkg::*;
#(
    parameter int BRANCH_W = 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 ctrl_flush,
    input  logic                                 ctrl_run,
    input  msh_branch_mask_t                     ctrl_branches,
    input  logic             [MAX_FFT_LOG2-11:0] ctrl_lags,
    input  logic                                 entry_valid,
    input  logic             [              1:0] entry_index,
    input  logic             [     BRANCH_W-1:0] entry_branch,
    input  logic                                 entry_ready,
    input  logic                                 entry_above,
    input  logic                                 entry_strong,
    input  logic             [ SAMPLE_CNT_W-1:0] entry_pos,
    output logic             [MAX_FFT_LOG2-11:0] mode_hit,
    output msh_branch_mask_t                     mode_hit_branches,
    output msh_branch_mask_t [MAX_FFT_LOG2-11:0] mode_paired,
    output logic             [ SAMPLE_CNT_W-1:0] mode_pair_pos,
    output logic                                 mode_pair_strong,
    output msh_guard_e                           mode_pair_guard
);

  localparam int LAGS = MAX_FFT_LOG2 - 10;

  logic       [        LAGS-1:0][ANTENNAS-1:0]                   hit;
  logic       [        LAGS-1:0][ANTENNAS-1:0]                   hit_q;
  logic       [        LAGS-1:0][ANTENNAS-1:0]                   hit_taken;
  logic       [SAMPLE_CNT_W-1:0]                                 hit_pos;
  logic                                                          hit_strong;
  msh_guard_e                                                    hit_guard;
  logic       [SAMPLE_CNT_W-1:0]                                 hit_pos_q;
  logic                                                          hit_strong_q;
  msh_guard_e                                                    hit_guard_q;
  logic       [        LAGS-1:0][ANTENNAS-1:0]                   pair_hit;
  logic       [        LAGS-1:0][ANTENNAS-1:0][SAMPLE_CNT_W-1:0] pair_pos;
  logic       [        LAGS-1:0][ANTENNAS-1:0]                   pair_strong;
  msh_guard_e [        LAGS-1:0][ANTENNAS-1:0]                   pair_guard;

  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
    for (genvar lag = 0; lag < LAGS; lag++) begin : g_lag
      logic entry_here;
      logic paired_q;

      assign entry_here = ctrl_run && entry_valid && entry_ready && (entry_index == 2'(lag))
          && (entry_branch == BRANCH_W'(branch));

      msh_acq_pair u_pair (
          .clk         (clk),
          .rst_n       (rst_n),
          .ctrl_flush  (ctrl_flush),
          .ctrl_seed   (1'b0),
          .ctrl_mode   (msh_mode_e'(lag)),
          .seed_pos    ('0),
          .seed_strong (1'b0),
          .seed_guard  (GUARD_1_32),
          .entry_here  (entry_here),
          .entry_above (entry_above),
          .entry_strong(entry_strong),
          .entry_pos   (entry_pos),
          .pair_hit    (pair_hit[lag][branch]),
          .pair_guard  (pair_guard[lag][branch]),
          .pair_pos    (pair_pos[lag][branch]),
          .pair_strong (pair_strong[lag][branch])
      );

      assign hit[lag][branch] = pair_hit[lag][branch] && ctrl_branches[branch] && ctrl_lags[lag];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          paired_q <= 1'b0;
        end else if (ctrl_flush) begin
          paired_q <= 1'b0;
        end else if (hit_taken[lag][branch]) begin
          paired_q <= 1'b1;
        end
      end

      assign mode_paired[lag][branch] = paired_q || hit_taken[lag][branch];
    end
  end

  // One entry a clock reaches one tracker, so at most one pair completes in a clock
  always_comb begin
    hit_pos    = '0;
    hit_strong = 1'b0;
    hit_guard  = GUARD_1_32;
    for (int lag = 0; lag < LAGS; lag++) begin
      for (int branch = 0; branch < ANTENNAS; branch++) begin
        if (hit[lag][branch]) begin
          hit_pos    = pair_pos[lag][branch];
          hit_strong = pair_strong[lag][branch];
          hit_guard  = pair_guard[lag][branch];
        end
      end
    end
  end

  // Hit register. A hit is taken only while the stage runs and no flush is under way, so an
  // abort, restart or reset in the clock after the pair drops it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= '0;
    end else begin
      hit_q <= ctrl_flush ? '0 : hit;
    end
  end

  always_ff @(posedge clk) begin
    if (hit != '0) begin
      hit_pos_q    <= hit_pos;
      hit_strong_q <= hit_strong;
      hit_guard_q  <= hit_guard;
    end
  end

  assign hit_taken = (ctrl_run && !ctrl_flush) ? hit_q : '0;

  always_comb begin
    mode_hit_branches = '0;
    for (int lag = 0; lag < LAGS; lag++) begin
      mode_hit[lag] = |hit_taken[lag];
      mode_hit_branches = mode_hit_branches | hit_taken[lag];
    end
  end

  assign mode_pair_pos = hit_pos_q;
  assign mode_pair_strong = hit_strong_q;
  assign mode_pair_guard = hit_guard_q;

endmodule
