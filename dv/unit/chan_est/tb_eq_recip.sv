// Exhaustive check of the equalizer's reciprocal over every mantissa, and over every exponent with
// random mantissas, against real division

module tb_eq_recip;
  import msh_eq_pkg::*;

  localparam real BOUND = 1.0 / 8192.0;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 in_valid = 1'b0;
  logic   [POWER_W-1:0] in_power = '0;
  logic                 out_valid;
  logic                 out_zero;
  logic   [  EXP_W-1:0] out_exponent;
  logic   [RECIP_W-1:0] out_recip;
  logic   [POWER_W-1:0] sent            [$];
  real                  worst = 0.0;
  longint               checked = 0;
  int                   errors = 0;

  always #5 clk = ~clk;

  msh_eq_recip u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_power    (in_power),
      .out_valid   (out_valid),
      .out_zero    (out_zero),
      .out_exponent(out_exponent),
      .out_recip   (out_recip)
  );

  // 1/power = recip * 2^-(16 + exponent)
  always @(posedge clk) begin
    if (out_valid) begin
      logic [POWER_W-1:0] power;
      real exact, got, error;
      power = sent.pop_front();
      if (power == 0) begin
        if (!out_zero) begin
          $error("zero power not flagged");
          errors++;
        end
      end else begin
        exact = 1.0 / real'(power);
        got   = real'(out_recip) / real'(longint'(1) << (RECIP_FRAC_W + int'(out_exponent)));
        error = (got - exact) / exact;
        if (error < 0) error = -error;
        if (error > worst) worst = error;
        if (error > BOUND || out_zero) begin
          if (errors < 10)
            $error("power %0d: recip %0d exp %0d, error %g", power, out_recip, out_exponent, error);
          errors++;
        end
      end
      checked++;
    end
  end

  task automatic send(input logic [POWER_W-1:0] power);
    @(negedge clk);
    in_valid = 1'b1;
    in_power = power;
    sent.push_back(power);
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int mantissa = 0; mantissa < (1 << (MANT_W - 1)); mantissa++) begin
      send(POWER_W'((1 << (MANT_W - 1)) + mantissa));
    end
    for (int exponent = 0; exponent < POWER_W; exponent++) begin
      for (int trial = 0; trial < 2000; trial++) begin
        send(
            POWER_W'((longint'(1) << exponent) | (longint'($urandom) & ((longint'(1) << exponent)
                                                                      - 1))));
      end
    end
    send('0);
    @(negedge clk);
    in_valid = 1'b0;
    repeat (20) @(negedge clk);
    $display("reciprocal: %0d values, worst relative error %g (2^%0.2f), bound 2^-13", checked,
             worst, $ln(worst) / $ln(2.0));
    if (errors != 0 || checked == 0 || sent.size() != 0) $fatal(1, "%0d errors", errors);
    $display("TB DONE");
    $finish;
  end

endmodule
