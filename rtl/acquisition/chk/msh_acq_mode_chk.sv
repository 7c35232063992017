// Assertions of the mode stage, bound into msh_acq_mode

module msh_acq_mode_chk
  import msh_pkg::*;
#(
    parameter int LAGS = MAX_FFT_LOG2 - 10
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ctrl_flush,
    input logic                          ctrl_run,
    input logic [LAGS-1:0][ANTENNAS-1:0] hit,
    input logic [LAGS-1:0][ANTENNAS-1:0] hit_q,
    input logic [LAGS-1:0][ANTENNAS-1:0] hit_taken
);

  // The merge of the pair position, strength and guard relies on one hit a clock
  property p_one_hit;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        hit
    );
  endproperty
  a_one_hit :
  assert property (p_one_hit)
  else $error("more than one mode tracker paired in a clock");

  // A registered hit is taken only from the clock before, in a running stage without a flush
  property p_hit_taken;
    @(posedge clk) disable iff (!rst_n) hit_taken != '0 |-> ctrl_run && !ctrl_flush && !$past(
        ctrl_flush
    ) && (hit_taken == $past(
        hit
    ));
  endproperty
  a_hit_taken :
  assert property (p_hit_taken)
  else $error("mode hit taken that was not paired in the clock before");

  property p_flush_drops_hit;
    @(posedge clk) disable iff (!rst_n) ctrl_flush |=> hit_q == '0;
  endproperty
  a_flush_drops_hit :
  assert property (p_flush_drops_hit)
  else $error("mode hit kept across a flush");

  c_hit_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) (hit_q != '0) && !ctrl_run);

endmodule

bind msh_acq_mode msh_acq_mode_chk #(
    .LAGS(LAGS)
) u_msh_acq_mode_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctrl_flush(ctrl_flush),
    .ctrl_run  (ctrl_run),
    .hit       (hit),
    .hit_q     (hit_q),
    .hit_taken (hit_taken)
);
