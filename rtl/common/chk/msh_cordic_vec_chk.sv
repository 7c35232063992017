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

  // Entries in flight, one bit a clock. The clock may be gated while rst_n is low, so the
  // disable of a pending attempt is never sampled; the asynchronous reset clears this instead.
  logic [LATENCY-1:0] expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= '0;
    end else begin
      expect_q <= (expect_q << 1) | LATENCY'(in_valid);
    end
  end

  // Valid pipeline
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({in_re, in_im}));
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) expect_q[LATENCY-1] |-> out_valid);
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> expect_q[LATENCY-1]);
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
