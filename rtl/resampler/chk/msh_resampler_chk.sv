// Assertions of the resampler

module msh_resampler_chk
  import msh_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                cond_rsmp_valid,
    input logic             [      RATE_W-1:0] step,
    input logic                                filtered_valid,
    input logic                                filtered_rail,
    input logic                                decide,
    input logic                                emit_now,
    input logic                                rsmp_out_valid,
    input msh_sample_t      [    ANTENNAS-1:0] rsmp_out_sample,
    input logic             [SAMPLE_CNT_W-1:0] rsmp_out_count,
    input msh_branch_mask_t                    farrow_enable
);

  localparam int DECISION_TO_OUTPUT = 13;
  localparam logic [RATE_W-1:0] STEP_MIN = RATE_W'(3) << (RATE_FRAC_W - 1);
  localparam logic [RATE_W-1:0] STEP_MAX = RATE_W'(3) << RATE_FRAC_W;

  logic                    seen_q;
  logic [SAMPLE_CNT_W-1:0] last_count_q;

  // Input contract
  a_input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cond_rsmp_valid |=> !cond_rsmp_valid);
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cond_rsmp_valid |-> step >= STEP_MIN && step < STEP_MAX);

  // Rails pair up, real first
  a_rails_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      filtered_valid && !filtered_rail |=> filtered_valid && filtered_rail);
  a_rail_im_follows :
  assert property (@(posedge clk) disable iff (!rst_n) filtered_valid && filtered_rail |-> $past(
      filtered_valid && !filtered_rail
  ));

  // Every emit decision gives exactly one output
  a_emit_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && emit_now |-> ##DECISION_TO_OUTPUT rsmp_out_valid);
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) rsmp_out_valid |-> $past(
      decide && emit_now, DECISION_TO_OUTPUT
  ));
  a_output_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rsmp_out_valid |=> !rsmp_out_valid);
  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) rsmp_out_valid |-> !$isunknown(
      {rsmp_out_sample, rsmp_out_count}
  ));

  // Output count runs from zero in steps of one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q       <= 1'b0;
      last_count_q <= '0;
    end else if (rsmp_out_valid) begin
      seen_q       <= 1'b1;
      last_count_q <= rsmp_out_count;
    end
  end

  a_count_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsmp_out_valid && !seen_q |-> rsmp_out_count == '0);
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsmp_out_valid && seen_q |-> rsmp_out_count == last_count_q + 1'b1);

  // A lane whose window is off sends zeros
  for (genvar lane = 0; lane < ANTENNAS; lane++) begin : g_lane
    a_off_lane_zero :
    assert property (@(posedge clk) disable iff (!rst_n) rsmp_out_valid && !$past(
        farrow_enable[lane]
    ) |-> rsmp_out_sample[lane] == '0);
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !rsmp_out_valid);

endmodule

bind msh_resampler msh_resampler_chk u_msh_resampler_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cond_rsmp_valid(cond_rsmp_valid),
    .step           (step),
    .filtered_valid (filtered_valid),
    .filtered_rail  (filtered_rail),
    .decide         (u_farrow.decide),
    .emit_now       (u_farrow.emit_now),
    .rsmp_out_valid (rsmp_out_valid),
    .rsmp_out_sample(rsmp_out_sample),
    .rsmp_out_count (rsmp_out_count),
    .farrow_enable  (farrow_enable_q[PREFILTER_DELAY-1])
);
