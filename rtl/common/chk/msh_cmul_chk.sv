// Assertions of the complex multiplier

module msh_cmul_chk #(
    parameter int A_W = 16,
    parameter int B_W = 16,
    parameter int OUT_W = 16,
    parameter int B_LOW_W = 0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic signed [  A_W-1:0] in_a_re,
    input logic signed [  A_W-1:0] in_a_im,
    input logic signed [  B_W-1:0] in_b_re,
    input logic signed [  B_W-1:0] in_b_im,
    input logic                    out_valid,
    input logic signed [OUT_W-1:0] out_re,
    input logic signed [OUT_W-1:0] out_im
);

  localparam int LATENCY = msh_common_pkg::cmul_latency(B_LOW_W);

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
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_a_re, in_a_im, in_b_re, in_b_im}
  ));
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) expect_q[LATENCY-1] |-> out_valid);
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> expect_q[LATENCY-1]);
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown({out_re, out_im}));

  // Reset empties the pipeline
  a_reset_clears :
  assert property (@(posedge clk) !rst_n |-> !out_valid);

endmodule

bind msh_cmul msh_cmul_chk #(
    .A_W(A_W),
    .B_W(B_W),
    .OUT_W(OUT_W),
    .B_LOW_W(B_LOW_W)
) u_msh_cmul_chk (.*);
