// RAM wrapper testbench: single macros, depth and width tilings, flop arrays

module msh_ram_sp_tb;

  localparam int UNITS = 9;
  localparam int WATCHDOG_CYCLES = 60000;

  logic clk = 1'b0;
  logic done          [UNITS];
  int   errors        [UNITS];
  int   checked       [UNITS];
  bit   tiling_checked[UNITS];
  int   tiling_errors [UNITS];

  always #5 clk = ~clk;

  msh_ram_sp_tb_unit #(
      .DEPTH(8192),
      .WIDTH(32),
      .NAME ("8192x32")
  ) u_8192x32 (
      .clk           (clk),
      .done          (done[0]),
      .errors        (errors[0]),
      .checked       (checked[0]),
      .tiling_checked(tiling_checked[0]),
      .tiling_errors (tiling_errors[0])
  );

  msh_ram_sp_tb_unit #(
      .DEPTH      (8192),
      .WIDTH      (32),
      .MACRO_DEPTH(1024),
      .MACRO_WIDTH(32),
      .NAME       ("8192x32 on 1024x32")
  ) u_8192x32_rows (
      .clk           (clk),
      .done          (done[1]),
      .errors        (errors[1]),
      .checked       (checked[1]),
      .tiling_checked(tiling_checked[1]),
      .tiling_errors (tiling_errors[1])
  );

  msh_ram_sp_tb_unit #(
      .DEPTH(6912),
      .WIDTH(24),
      .NAME ("6912x24")
  ) u_6912x24 (
      .clk           (clk),
      .done          (done[2]),
      .errors        (errors[2]),
      .checked       (checked[2]),
      .tiling_checked(tiling_checked[2]),
      .tiling_errors (tiling_errors[2])
  );

  msh_ram_sp_tb_unit #(
      .DEPTH      (6912),
      .WIDTH      (24),
      .MACRO_DEPTH(4096),
      .MACRO_WIDTH(8),
      .NAME       ("6912x24 on 4096x8")
  ) u_6912x24_tiles (
      .clk           (clk),
      .done          (done[3]),
      .errors        (errors[3]),
      .checked       (checked[3]),
      .tiling_checked(tiling_checked[3]),
      .tiling_errors (tiling_errors[3])
  );

  msh_ram_sp_tb_unit #(
      .DEPTH(2304),
      .WIDTH(24),
      .NAME ("2304x24")
  ) u_2304x24 (
      .clk           (clk),
      .done          (done[4]),
      .errors        (errors[4]),
      .checked       (checked[4]),
      .tiling_checked(tiling_checked[4]),
      .tiling_errors (tiling_errors[4])
  );

  msh_ram_sp_tb_unit #(
      .DEPTH(7040),
      .WIDTH(16),
      .NAME ("7040x16")
  ) u_7040x16 (
      .clk           (clk),
      .done          (done[5]),
      .errors        (errors[5]),
      .checked       (checked[5]),
      .tiling_checked(tiling_checked[5]),
      .tiling_errors (tiling_errors[5])
  );

  msh_ram_sp_tb_unit #(
      .DEPTH(100),
      .WIDTH(16),
      .NAME ("100x16 flops")
  ) u_100x16 (
      .clk           (clk),
      .done          (done[6]),
      .errors        (errors[6]),
      .checked       (checked[6]),
      .tiling_checked(tiling_checked[6]),
      .tiling_errors (tiling_errors[6])
  );

  msh_ram_sp_tb_unit #(
      .DEPTH(128),
      .WIDTH(32),
      .NAME ("128x32 flops")
  ) u_128x32 (
      .clk           (clk),
      .done          (done[7]),
      .errors        (errors[7]),
      .checked       (checked[7]),
      .tiling_checked(tiling_checked[7]),
      .tiling_errors (tiling_errors[7])
  );

  // The acquisition's guard product ring of the 8K build, one 2048 x 64 macro by the rule
  msh_ram_sp_tb_unit #(
      .DEPTH(2048),
      .WIDTH(48),
      .NAME ("2048x48")
  ) u_2048x48 (
      .clk           (clk),
      .done          (done[8]),
      .errors        (errors[8]),
      .checked       (checked[8]),
      .tiling_checked(tiling_checked[8]),
      .tiling_errors (tiling_errors[8])
  );

  initial begin
    int cycles;
    int total_errors;
    bit all_done;
    bit all_checked;
    // The units clear their done flags at time zero
    @(posedge clk);
    cycles   = 0;
    all_done = 1'b0;
    while (!all_done) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycles);
      all_done = 1'b1;
      for (int unit = 0; unit < UNITS; unit++) begin
        if (done[unit] !== 1'b1) all_done = 1'b0;
      end
    end
    total_errors = 0;
    all_checked  = 1'b1;
    for (int unit = 0; unit < UNITS; unit++) begin
      total_errors += errors[unit] + tiling_errors[unit];
      if (checked[unit] < 1000 || !tiling_checked[unit]) all_checked = 1'b0;
    end
    if (total_errors != 0 || !all_checked) begin
      $fatal(1, "FAIL msh_ram_sp_tb: %0d errors", total_errors);
    end
    $display("PASS msh_ram_sp_tb");
    $finish;
  end

endmodule
