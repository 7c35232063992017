// Assertions on the FFT engine: the four points of every butterfly sit in four sub-banks

module msh_fft_engine_chk
  import msh_pkg::*;
  import msh_fft_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              issue,
    input msh_fft_sub_bank_t [SUB_BANKS-1:0] lane_bank,
    input logic                              out_valid,
    input logic                              pass_done,
    input logic                              job_done
);

  logic lanes_spread;

  always_comb begin
    lanes_spread = 1'b1;
    for (int first = 0; first < SUB_BANKS; first++) begin
      for (int second = first + 1; second < SUB_BANKS; second++) begin
        if (lane_bank[first] == lane_bank[second]) begin
          lanes_spread = 1'b0;
        end
      end
    end
  end

  a_lanes_spread :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> lanes_spread);

  a_drained_at_pass_end :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done || job_done |-> !out_valid);

  a_pass_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |=> !pass_done);

endmodule
