// CORDIC vectoring testbench: two configurations, one with an odd iteration count

module msh_cordic_vec_tb;

  localparam int WATCHDOG_CYCLES = 80000;

  logic clk = 1'b0;
  logic done       [2];
  int   errors     [2];
  int   checked    [2];

  always #5 clk = ~clk;

  msh_cordic_vec_tb_unit #(
      .IN_W      (16),
      .PHASE_W   (16),
      .ITERATIONS(16),
      .NAME      ("cordic_16")
  ) u_16 (
      .clk    (clk),
      .done   (done[0]),
      .errors (errors[0]),
      .checked(checked[0])
  );

  msh_cordic_vec_tb_unit #(
      .IN_W      (12),
      .PHASE_W   (12),
      .ITERATIONS(13),
      .NAME      ("cordic_12")
  ) u_12 (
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
      $fatal(1, "FAIL msh_cordic_vec_tb: %0d errors", errors[0] + errors[1]);
    end
    $display("PASS msh_cordic_vec_tb");
    $finish;
  end

endmodule
