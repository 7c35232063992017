// Assertions of the CORDIC vectoring block

module msh_cordic_vec_chk #(
    parameter int IN_W = 16,
    parameter int PHASE_W = msh_pkg::PHASE_W,
    parameter int ITERATIONS = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic signed [   IN_W-1:0] in_re,
    input logic signed [   IN_W-1:0] in_im,
    input logic                      out_valid,
    input logic        [   IN_W-1:0] out_magnitude,
    input logic signed [PHASE_W-1:0] out_angle
);

  localparam int LATENCY = msh_common_pkg::cordic_vec_latency(ITERATIONS);

  // Valid pipeline
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({in_re, in_im}));
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid);
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY));
  a_reset_clears :
  assert property (@(posedge clk) !rst_n |-> !out_valid);
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_magnitude, out_angle}
  ));

endmodule

bind msh_cordic_vec msh_cordic_vec_chk #(
    .IN_W      (IN_W),
    .PHASE_W   (PHASE_W),
    .ITERATIONS(ITERATIONS)
) u_msh_cordic_vec_chk (.*);
