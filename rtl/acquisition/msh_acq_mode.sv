// Mode stage of the acquisition unit: threshold crossings one symbol apart, per branch and lag.
// Each branch's mode correlator of each lag takes a mode when it crosses the threshold upwards
// twice, the second crossing one symbol of that mode after the first. A branch outside the
// attempt, or a lag other than the allowed ones, never takes a mode. The pairs found since the
// last flush are kept, so the sequencer can tell which branches have found the mode.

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
    input  logic             [ SAMPLE_CNT_W-1:0] entry_pos,
    output logic             [MAX_FFT_LOG2-11:0] mode_hit,
    output msh_branch_mask_t                     mode_hit_branches,
    output msh_branch_mask_t [MAX_FFT_LOG2-11:0] mode_paired
);

  localparam int LAGS = MAX_FFT_LOG2 - 10;

  function automatic logic [SAMPLE_CNT_W-1:0] lag_size(input int lag);
    return SAMPLE_CNT_W'(2048) << lag;
  endfunction

  logic [LAGS-1:0][ANTENNAS-1:0] hit;

  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
    for (genvar lag = 0; lag < LAGS; lag++) begin : g_edge
      localparam logic [SAMPLE_CNT_W-1:0] SIZE = lag_size(lag);
      localparam logic [SAMPLE_CNT_W-1:0] SPACING_MIN = SIZE + (SIZE >> 5) - (SIZE >> 6);
      localparam logic [SAMPLE_CNT_W-1:0] SPACING_MAX = SIZE + (SIZE >> 2) + (SIZE >> 6);

      logic                    above_previous_q;
      logic                    have_edge_q;
      logic                    paired_q;
      logic [SAMPLE_CNT_W-1:0] edge_pos_q;
      logic                    entry_here;
      logic                    rising;
      logic                    pair;
      logic                    edge_take;
      logic [SAMPLE_CNT_W-1:0] spacing;

      assign entry_here = ctrl_run && entry_valid && entry_ready && (entry_index == 2'(lag))
          && (entry_branch == BRANCH_W'(branch));
      assign rising = entry_here && entry_above && !above_previous_q;
      assign spacing = entry_pos - edge_pos_q;
      assign pair = rising && have_edge_q && (spacing >= SPACING_MIN) && (spacing <= SPACING_MAX);
      assign edge_take = rising && !pair && (!have_edge_q || (spacing > (SIZE >> 1)));
      assign hit[lag][branch] = pair && ctrl_branches[branch] && ctrl_lags[lag];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          above_previous_q <= 1'b0;
          have_edge_q      <= 1'b0;
          paired_q         <= 1'b0;
          edge_pos_q       <= '0;
        end else if (ctrl_flush) begin
          above_previous_q <= 1'b0;
          have_edge_q      <= 1'b0;
          paired_q         <= 1'b0;
        end else if (entry_here) begin
          above_previous_q <= entry_above;
          if (hit[lag][branch]) paired_q <= 1'b1;
          if (edge_take) begin
            have_edge_q <= 1'b1;
            edge_pos_q  <= entry_pos;
          end
        end
      end

      assign mode_paired[lag][branch] = paired_q || hit[lag][branch];
    end
  end

  always_comb begin
    mode_hit_branches = '0;
    for (int lag = 0; lag < LAGS; lag++) begin
      mode_hit[lag] = |hit[lag];
      mode_hit_branches = mode_hit_branches | hit[lag];
    end
  end

endmodule
