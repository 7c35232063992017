// Assertions of the input conditioning, shared part

module msh_input_cond_chk
  import msh_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            adc_valid,
    input msh_branch_mask_t                pwr_branch_front_enable,
    input logic                            accept,
    input logic                            accepted_last_q,
    input logic                            cond_rsmp_valid,
    input msh_sample_t      [ANTENNAS-1:0] cond_rsmp_sample,
    input logic                            cond_reg_adc_drop,
    input msh_branch_mask_t                balanced_valid_s5,
    input logic                            u_nco_derotator_rotation_valid
);

  localparam int COND_LATENCY = 10;
  // clocks from acceptance to the balanced sample
  localparam int BALANCE_DELAY = 6;

  // Drop rule
  a_drop_only_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cond_reg_adc_drop |-> $past(adc_valid));
  a_drop_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) cond_reg_adc_drop |-> $past(
      accepted_last_q
  ));
  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !accept);
  a_valid_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) adc_valid |-> accept || accepted_last_q);

  // Every accepted pair leaves after the fixed latency, nothing else does
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##COND_LATENCY cond_rsmp_valid);
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) cond_rsmp_valid |-> $past(
      accept, COND_LATENCY
  ));
  a_output_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cond_rsmp_valid |=> !cond_rsmp_valid);
  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) cond_rsmp_valid |-> !$isunknown(
      cond_rsmp_sample
  ));

  // Sine and cosine meet the sample of every branch that took it
  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
    a_rotation_for_sample :
    assert property (@(posedge clk) disable iff (!rst_n)
        balanced_valid_s5[branch] |-> u_nco_derotator_rotation_valid);
    a_sample_for_rotation :
    assert property (@(posedge clk) disable iff (!rst_n) u_nco_derotator_rotation_valid && $past(
        pwr_branch_front_enable[branch], BALANCE_DELAY
    ) |-> balanced_valid_s5[branch]);
  end

  // Reset holds the outputs low
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !cond_rsmp_valid && !cond_reg_adc_drop);

endmodule

bind msh_input_cond msh_input_cond_chk u_msh_input_cond_chk (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .adc_valid                     (adc_valid),
    .pwr_branch_front_enable       (pwr_branch_front_enable),
    .accept                        (accept),
    .accepted_last_q               (accepted_last_q),
    .cond_rsmp_valid               (cond_rsmp_valid),
    .cond_rsmp_sample              (cond_rsmp_sample),
    .cond_reg_adc_drop             (cond_reg_adc_drop),
    .balanced_valid_s5             (balanced_valid_s5),
    .u_nco_derotator_rotation_valid(u_nco_derotator.rotation_valid)
);
