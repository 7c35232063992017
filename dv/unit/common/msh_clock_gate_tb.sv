// Clock gate testbench: enables change at random points of both clock phases; the gated clock
// must follow the enable seen at each rising edge with whole pulses only

module msh_clock_gate_tb;

  localparam int HALF_PERIOD = 5;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic enable;
  logic test_enable;
  logic clk_gated;

  int   errors = 0;
  int   expected_pulses = 0;
  int   pulses = 0;
  time  clk_rise_time = 0;
  time  gated_rise_time = 0;

  always #(HALF_PERIOD) clk = ~clk;

  msh_clock_gate u_dut (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .clk_gated  (clk_gated)
  );

  // Enable changes off the clock edges, several times per cycle, also while the clock is high
  initial begin
    enable      = 1'b0;
    test_enable = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #1;
      enable = 1'($urandom);
      #2;
      if ($urandom_range(0, 7) == 0) test_enable = 1'($urandom);
      #3;
      enable = 1'($urandom);
      #3;
      if ($urandom_range(0, 1) == 0) enable = 1'($urandom);
      #1;
    end
    #(4 * HALF_PERIOD);
    $display("msh_clock_gate_tb: %0d gated pulses, %0d expected, %0d errors", pulses,
             expected_pulses, errors);
    if (errors != 0 || pulses != expected_pulses || pulses < CYCLES / 4) begin
      $fatal(1, "FAIL msh_clock_gate_tb");
    end
    $display("PASS msh_clock_gate_tb");
    $finish;
  end

  always @(posedge clk) begin
    clk_rise_time = $time;
    if (enable || test_enable) expected_pulses++;
  end

  // Every gated edge sits on a clock edge of the same direction, and a pulse lasts the whole
  // high phase
  always @(posedge clk_gated) begin
    pulses++;
    gated_rise_time = $time;
    if (clk !== 1'b1 || $time != clk_rise_time) begin
      $error("gated clock rose at %0t away from a clock rise", $time);
      errors++;
    end
  end

  always @(negedge clk_gated) begin
    if (clk !== 1'b0 || $time - gated_rise_time != time'(HALF_PERIOD)) begin
      $error("gated clock fell at %0t after a pulse of %0t", $time, $time - gated_rise_time);
      errors++;
    end
  end

endmodule
