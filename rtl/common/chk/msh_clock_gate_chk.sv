// Assertions of the clock gate

module msh_clock_gate_chk (
    input logic clk,
    input logic enable,
    input logic test_enable,
    input logic clk_gated
);

  logic enable_at_rise_q;
  logic rise_seen_q = 1'b0;
  logic fall_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    enable_at_rise_q <= enable | test_enable;
    rise_seen_q      <= 1'b1;
  end

  always_ff @(negedge clk) begin
    fall_seen_q <= 1'b1;
  end

  // Low while the clock is low, and in the high phase as the enable was at the rising edge
  a_enable_known :
  assert property (@(posedge clk) !$isunknown({enable, test_enable}));
  // A gate fed by another gate sees its input move from the simulator's start value at time zero,
  // so each phase is checked only once the clock has been through the other one
  a_low_phase :
  assert property (@(posedge clk) fall_seen_q |-> !clk_gated);
  a_high_phase :
  assert property (@(negedge clk) rise_seen_q |-> clk_gated == enable_at_rise_q);

endmodule

bind msh_clock_gate msh_clock_gate_chk u_msh_clock_gate_chk (.*);
