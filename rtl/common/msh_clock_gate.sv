// Clock gate: the enable is latched while the clock is low, so the gated clock never glitches.
// Synthesis (MSH_SYNTHESIS defined) places the kit's integrated clock gate cell, and simulation
// uses the equivalent latch and AND. test_enable keeps the clock running for scan.

module msh_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic clk_gated
);

  logic gate_enable;

  assign gate_enable = enable | test_enable;

`ifdef MSH_SYNTHESIS
  sg13g2_lgcp_1 u_icg (
      .CLK (clk),
      .GATE(gate_enable),
      .GCLK(clk_gated)
  );
`else
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = gate_enable;
    end
  end

  assign clk_gated = clk & enable_latched;
`endif

endmodule
