// Assertions of the rotator

module msh_rotator_chk #(
    parameter int DATA_W = msh_pkg::CE_W,
    parameter int TAG_W  = 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_valid,
    input logic signed [            DATA_W-1:0] in_re,
    input logic signed [            DATA_W-1:0] in_im,
    input logic signed [      msh_pkg::BIN_W:0] in_bin,
    input logic signed [msh_pkg::WIN_POS_W-1:0] in_delta,
    input logic        [                   3:0] in_fft_log2,
    input logic        [             TAG_W-1:0] in_tag,
    input logic                                 out_valid,
    input logic signed [            DATA_W-1:0] out_re,
    input logic signed [            DATA_W-1:0] out_im,
    input logic        [             TAG_W-1:0] out_tag
);

  localparam int LATENCY = msh_common_pkg::ROTATOR_LATENCY;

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

  // Valid pipeline and tag
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_re, in_im, in_bin, in_delta, in_fft_log2, in_tag}
  ));
  a_fft_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_fft_log2 >= 4'd11 && in_fft_log2 <= 4'(msh_pkg::MAX_FFT_LOG2));
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) expect_q[LATENCY-1] |-> out_valid);
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> expect_q[LATENCY-1]);
  a_tag_through :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_tag == $past(
      in_tag, LATENCY
  ));
  a_reset_clears :
  assert property (@(posedge clk) !rst_n |-> !out_valid);
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_re, out_im, out_tag}
  ));

endmodule

bind msh_rotator msh_rotator_chk #(
    .DATA_W(DATA_W),
    .TAG_W (TAG_W)
) u_msh_rotator_chk (.*);
