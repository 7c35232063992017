// Complex multiplier testbench: three widths and shifts, two of them also with b split, bit-exact
// against NumPy vectors

module msh_cmul_tb;

  localparam int UNITS = 5;
  localparam int WATCHDOG_CYCLES = 40000;

  logic clk = 1'b0;
  logic done       [UNITS];
  int   errors     [UNITS];
  int   checked    [UNITS];

  always #5 clk = ~clk;

  msh_cmul_tb_unit #(
      .A_W  (16),
      .B_W  (16),
      .OUT_W(16),
      .SHIFT(15),
      .NAME ("cmul_16x16_s15")
  ) u_16x16 (
      .clk    (clk),
      .done   (done[0]),
      .errors (errors[0]),
      .checked(checked[0])
  );

  msh_cmul_tb_unit #(
      .A_W  (12),
      .B_W  (16),
      .OUT_W(12),
      .SHIFT(15),
      .NAME ("cmul_12x16_s15")
  ) u_12x16 (
      .clk    (clk),
      .done   (done[1]),
      .errors (errors[1]),
      .checked(checked[1])
  );

  msh_cmul_tb_unit #(
      .A_W  (14),
      .B_W  (10),
      .OUT_W(20),
      .SHIFT(4),
      .NAME ("cmul_14x10_s4")
  ) u_14x10 (
      .clk    (clk),
      .done   (done[2]),
      .errors (errors[2]),
      .checked(checked[2])
  );

  msh_cmul_tb_unit #(
      .A_W    (16),
      .B_W    (17),
      .OUT_W  (14),
      .SHIFT  (17),
      .B_LOW_W(8),
      .NAME   ("cmul_16x17_s17_split8")
  ) u_16x17_split (
      .clk    (clk),
      .done   (done[3]),
      .errors (errors[3]),
      .checked(checked[3])
  );

  msh_cmul_tb_unit #(
      .A_W    (14),
      .B_W    (10),
      .OUT_W  (20),
      .SHIFT  (4),
      .B_LOW_W(4),
      .NAME   ("cmul_14x10_s4_split4")
  ) u_14x10_split (
      .clk    (clk),
      .done   (done[4]),
      .errors (errors[4]),
      .checked(checked[4])
  );

  initial begin
    int total_errors;
    int cycles;
    // The units clear their done flags at time zero
    @(posedge clk);
    cycles = 0;
    while (!(done[0] === 1'b1 && done[1] === 1'b1 && done[2] === 1'b1 && done[3] === 1'b1
        && done[4] === 1'b1)) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycles);
    end
    total_errors = errors[0] + errors[1] + errors[2] + errors[3] + errors[4];
    if (total_errors != 0 || checked[0] == 0 || checked[1] == 0 || checked[2] == 0
        || checked[3] == 0 || checked[4] == 0) begin
      $fatal(1, "FAIL msh_cmul_tb: %0d errors", total_errors);
    end
    $display("PASS msh_cmul_tb");
    $finish;
  end

endmodule
