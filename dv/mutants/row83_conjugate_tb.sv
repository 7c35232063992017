// Evidence for the waiver of mutant row 83: the vectoring CORDIC of the tracking loop's width
// (26 bits, 16 iterations) is given random sums and their conjugates, and the two magnitudes are
// compared. The run passes when they differ somewhere, by at most 1 LSB: the fault is then not
// equivalent, but moves the magnitude by no more than the CORDIC's own rounding.

module row83_conjugate_tb;

  localparam int IN_W = 26;
  localparam int SUMS = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic signed [IN_W-1:0] in_re;
  logic signed [IN_W-1:0] in_im;
  logic signed [IN_W-1:0] in_im_conjugate;
  logic out_valid;
  logic out_valid_conjugate;
  logic [IN_W-1:0] magnitude;
  logic [IN_W-1:0] magnitude_conjugate;
  logic signed [msh_pkg::PHASE_W-1:0] angle;
  logic signed [msh_pkg::PHASE_W-1:0] angle_conjugate;
  int compared = 0;
  int differ = 0;
  int largest = 0;

  always #1 clk = ~clk;

  msh_cordic_vec #(
      .IN_W      (IN_W),
      .ITERATIONS(16)
  ) u_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_re        (in_re),
      .in_im        (in_im),
      .out_valid    (out_valid),
      .out_magnitude(magnitude),
      .out_angle    (angle)
  );

  msh_cordic_vec #(
      .IN_W      (IN_W),
      .ITERATIONS(16)
  ) u_conjugate (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_re        (in_re),
      .in_im        (in_im_conjugate),
      .out_valid    (out_valid_conjugate),
      .out_magnitude(magnitude_conjugate),
      .out_angle    (angle_conjugate)
  );

  always @(posedge clk) begin
    int difference;
    if (out_valid) begin
      compared++;
      difference = int'(magnitude) - int'(magnitude_conjugate);
      if (difference < 0) difference = -difference;
      if (difference != 0) differ++;
      if (difference > largest) largest = difference;
    end
  end

  initial begin
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    for (int index = 0; index < SUMS; index++) begin
      @(negedge clk);
      in_valid = 1'b1;
      // Sums of every size, the largest a quarter of the input range so that no negation wraps
      in_re = $signed(IN_W'($urandom)) >>> (2 + $urandom_range(0, 20));
      in_im = $signed(IN_W'($urandom)) >>> (2 + $urandom_range(0, 20));
      in_im_conjugate = -in_im;
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (30) @(negedge clk);
    $display("row 83: %0d sums, magnitudes of the conjugates differ in %0d, by at most %0d LSB",
             compared, differ, largest);
    if (compared != SUMS || largest > 1 || differ == 0) $fatal(1, "FAIL row83_conjugate_tb");
    $display("PASS row83_conjugate_tb");
    $finish;
  end

endmodule
