// Reset synchronizer testbench: resets at random points, pulses shorter than a clock, and the
// release counted in clock edges for two and three stages

module msh_reset_sync_tb;

  localparam int HALF_PERIOD = 5;
  localparam int PULSES = 2000;

  logic clk = 1'b0;
  logic rst_n_in;
  logic rst_n_out_2;
  logic rst_n_out_3;

  int   errors = 0;
  int   releases_2 = 0;
  int   releases_3 = 0;
  int   edges_since_release = 0;

  always #(HALF_PERIOD) clk = ~clk;

  msh_reset_sync #(
      .STAGES(2)
  ) u_dut_2 (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out_2)
  );

  msh_reset_sync #(
      .STAGES(3)
  ) u_dut_3 (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out_3)
  );

  // Reset input changes at odd times, so never on a clock edge
  initial begin
    rst_n_in = 1'b0;
    #(3 * HALF_PERIOD + 1);
    for (int pulse = 0; pulse < PULSES; pulse++) begin
      rst_n_in = 1'b1;
      #(2 * $urandom_range(1, 8) * HALF_PERIOD + 2 * $urandom_range(0, 1) + 1);
      rst_n_in = 1'b0;
      #(2 * $urandom_range(0, 2) + 1);
      if ($urandom_range(0, 1) == 0) begin
        #(2 * HALF_PERIOD * $urandom_range(0, 2));
      end
    end
    rst_n_in = 1'b1;
    #(10 * HALF_PERIOD);
    $display("msh_reset_sync_tb: %0d and %0d releases, %0d errors", releases_2, releases_3, errors);
    if (errors != 0 || releases_2 < PULSES / 4 || releases_3 < PULSES / 8) begin
      $fatal(1, "FAIL msh_reset_sync_tb");
    end
    $display("PASS msh_reset_sync_tb");
    $finish;
  end

  // Assertion follows the input at once
  always @(negedge rst_n_in) begin
    edges_since_release = 0;
    #1;
    if (rst_n_out_2 !== 1'b0 || rst_n_out_3 !== 1'b0) begin
      $error("output still released 1 after the reset input fell at %0t", $time - 1);
      errors++;
    end
  end

  // Release on exactly the STAGES-th rising edge with the input high
  always @(posedge clk) begin
    if (rst_n_in) edges_since_release++;
    #1;
    if (rst_n_out_2 !== (rst_n_in && edges_since_release >= 2)) begin
      $error("two stages: output %b with %0d edges since release", rst_n_out_2,
             edges_since_release);
      errors++;
    end
    if (rst_n_out_3 !== (rst_n_in && edges_since_release >= 3)) begin
      $error("three stages: output %b with %0d edges since release", rst_n_out_3,
             edges_since_release);
      errors++;
    end
  end

  always @(posedge rst_n_out_2) releases_2++;
  always @(posedge rst_n_out_3) releases_3++;

endmodule
