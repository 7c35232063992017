// Assertions of the clock gate

module msh_clock_gate_chk (
    input logic clk,
    input logic enable,
    input logic test_enable,
    input logic clk_gated
);

  logic enable_at_rise_q;

  always_ff @(posedge clk) begin
    enable_at_rise_q <= enable | test_enable;
  end

  // Low while the clock is low, and in the high phase as the enable was at the rising edge
  a_enable_known :
  assert property (@(posedge clk) !$isunknown({enable, test_enable}));
  a_low_phase :
  assert property (@(posedge clk) !clk_gated);
  a_high_phase :
  assert property (@(negedge clk) clk_gated == enable_at_rise_q);

endmodule

bind msh_clock_gate msh_clock_gate_chk u_msh_clock_gate_chk (.*);
