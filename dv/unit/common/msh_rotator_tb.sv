// Rotator testbench: channel-estimate width and 16 bits, every FFT size, random k and delta

module msh_rotator_tb;

  localparam int WATCHDOG_CYCLES = 80000;

  logic clk = 1'b0;
  logic done       [2];
  int   errors     [2];
  int   checked    [2];

  always #5 clk = ~clk;

  msh_rotator_tb_unit #(
      .DATA_W(12),
      .NAME  ("rotator_12")
  ) u_12 (
      .clk    (clk),
      .done   (done[0]),
      .errors (errors[0]),
      .checked(checked[0])
  );

  msh_rotator_tb_unit #(
      .DATA_W(16),
      .NAME  ("rotator_16")
  ) u_16 (
      .clk    (clk),
      .done   (done[1]),
      .errors (errors[1]),
      .checked(checked[1])
  );

  initial begin
    int cycles;
    // The units clear their done flags at time zero
    @(posedge clk);
    cycles = 0;
    while (!(done[0] === 1'b1 && done[1] === 1'b1)) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycles);
    end
    if (errors[0] + errors[1] != 0 || checked[0] < 20000 || checked[1] < 20000) begin
      $fatal(1, "FAIL msh_rotator_tb: %0d errors", errors[0] + errors[1]);
    end
    $display("PASS msh_rotator_tb");
    $finish;
  end

endmodule
