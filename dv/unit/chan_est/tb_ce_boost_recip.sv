// Check of the estimator's boost reciprocal over every boost from 1/8 up, and saturation below,
// zero included. The suite runs it from zero, all-ones and random power-up states of the
// unreset pipeline flops, which the flush after reset must clear.

module tb_ce_boost_recip;
  import msh_ce_pkg::*;

  logic               clk = 1'b0;
  logic               rst_n = 1'b1;
  logic [       15:0] boost = 16'h5555;
  logic [RECIP_W-1:0] recip;
  logic               ready;
  real                worst = 0.0;
  int                 errors = 0;

  always #5 clk = ~clk;

  msh_ce_boost_recip u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .boost(boost),
      .recip(recip),
      .ready(ready)
  );

  initial begin
    real exact, error;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int value = 0; value < 65536; value++) begin
      boost = 16'(value);
      @(negedge clk);
      if (ready) begin
        $error("ready while the boost changes");
        errors++;
      end
      while (!ready) @(negedge clk);
      if (value < 2048) begin
        if (recip != '1) begin
          $error("boost %0d: %0d, expected saturation", value, recip);
          errors++;
        end
      end else begin
        // Half an LSB of rounding beside the Newton step's 2^-13
        exact = real'(longint'(1) << 28) / real'(value);
        error = (real'(recip) - exact) / exact;
        if (error < 0) error = -error;
        if (error > worst) worst = error;
        if (error > 1.0 / 8192.0 + 0.5 / exact) begin
          if (errors < 10) $error("boost %0d: %0d for %f", value, recip, exact);
          errors++;
        end
      end
    end
    $display("boost reciprocal: worst relative error %g (2^%0.2f)", worst, $ln(worst) / $ln(2.0));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TB DONE");
    $finish;
  end

endmodule
