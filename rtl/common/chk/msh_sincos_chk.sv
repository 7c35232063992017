// Assertions of the sine/cosine generator

module msh_sincos_chk #(
    parameter int PHASE_W = msh_pkg::PHASE_W,
    parameter int OUT_W   = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic        [PHASE_W-1:0] in_phase,
    input logic                      out_valid,
    input logic signed [  OUT_W-1:0] out_sin,
    input logic signed [  OUT_W-1:0] out_cos
);

  localparam int LATENCY = msh_common_pkg::SINCOS_LATENCY;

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
  localparam longint AMPLITUDE = (64'sd1 <<< (OUT_W - 1)) - 1;

  // The squared magnitude stays within 2*A+2 of A^2, about 1.4 LSB of total error
  localparam longint POWER_TOLERANCE = 2 * AMPLITUDE + 2;

  longint power;

  assign power = longint'(out_sin) * longint'(out_sin) + longint'(out_cos) * longint'(out_cos);

  // Valid pipeline
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));
  a_phase_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_phase));
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) expect_q[LATENCY-1] |-> out_valid);
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> expect_q[LATENCY-1]);
  a_reset_clears :
  assert property (@(posedge clk) !rst_n |-> !out_valid);

  // Output range and unit magnitude
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_sin, out_cos}
  ));
  a_symmetric_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (longint'(out_sin) >= -AMPLITUDE) && (longint'(out_cos) >= -AMPLITUDE));
  a_unit_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (power <= AMPLITUDE * AMPLITUDE + POWER_TOLERANCE)
      && (power >= AMPLITUDE * AMPLITUDE - POWER_TOLERANCE));

endmodule

bind msh_sincos msh_sincos_chk #(
    .PHASE_W(PHASE_W),
    .OUT_W  (OUT_W)
) u_msh_sincos_chk (.*);
