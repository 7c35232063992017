// Tracking-loop multiplier against the language's own product, at the carrier-loop and
// sampling-loop widths, with extreme and random operands and restarts in mid-product

module tb_sync_track_mult;

  localparam int CASES = 2000;

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;

  always #5 clk = ~clk;

  // Carrier-loop shape: 32 x 24
  logic word_start;
  logic signed [31:0] word_a;
  logic [23:0] word_b;
  logic word_busy;
  logic word_valid;
  logic signed [55:0] word_product;

  msh_sync_track_mult #(
      .A_W(32),
      .B_W(24)
  ) u_word (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_start   (word_start),
      .in_a       (word_a),
      .in_b       (word_b),
      .mult_busy  (word_busy),
      .out_valid  (word_valid),
      .out_product(word_product)
  );

  // Sampling-loop shape: 32 x 18
  logic ratio_start;
  logic signed [31:0] ratio_a;
  logic [17:0] ratio_b;
  logic ratio_busy;
  logic ratio_valid;
  logic signed [49:0] ratio_product;

  msh_sync_track_mult #(
      .A_W(32),
      .B_W(18)
  ) u_ratio (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_start   (ratio_start),
      .in_a       (ratio_a),
      .in_b       (ratio_b),
      .mult_busy  (ratio_busy),
      .out_valid  (ratio_valid),
      .out_product(ratio_product)
  );

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  // Operand of a case: extremes first, then random values of random length
  function automatic logic [63:0] operand(input int index, input int which, input int width);
    logic [63:0] value;
    case ((index + which) % 8)
      0: value = '0;
      1: value = 64'd1;
      2: value = {64{1'b1}};
      3: value = 64'd1 << (width - 1);
      4: value = (64'd1 << (width - 1)) - 1;
      default: value = random64() >> $urandom_range(0, 63);
    endcase
    if (index >= 16) value = random64() >> $urandom_range(0, 40);
    if (index >= 16 && $urandom_range(0, 1)) value = -value;
    return value;
  endfunction

  task automatic run_word(input int index);
    logic signed [55:0] expected;
    int waited = 0;
    word_a = 32'(operand(index, 0, 32));
    word_b = 24'(operand(index, 1, 24));
    expected = 56'(word_a) * $signed({32'd0, word_b});
    word_start = 1'b1;
    @(negedge clk);
    word_start = 1'b0;
    while (!word_valid && waited < 40) begin
      @(negedge clk);
      waited++;
    end
    if (!word_valid || word_product !== expected) begin
      errors++;
      $display("FAIL 32x24: %0d x %0d gave %0d, want %0d", word_a, word_b, word_product, expected);
    end
  endtask

  task automatic run_ratio(input int index);
    logic signed [49:0] expected;
    int waited = 0;
    ratio_a = 32'(operand(index, 2, 32));
    ratio_b = 18'(operand(index, 3, 18));
    expected = 50'(ratio_a) * $signed({32'd0, ratio_b});
    ratio_start = 1'b1;
    @(negedge clk);
    ratio_start = 1'b0;
    // a restart in mid-product replaces the running one
    if (index % 7 == 3) begin
      repeat ($urandom_range(0, 5)) @(negedge clk);
      ratio_a = 32'(operand(index + 1, 2, 32));
      expected = 50'(ratio_a) * $signed({32'd0, ratio_b});
      ratio_start = 1'b1;
      @(negedge clk);
      ratio_start = 1'b0;
    end
    while (!ratio_valid && waited < 40) begin
      @(negedge clk);
      waited++;
    end
    if (!ratio_valid || ratio_product !== expected) begin
      errors++;
      $display("FAIL 32x18: %0d x %0d gave %0d, want %0d", ratio_a, ratio_b, ratio_product,
               expected);
    end
    @(negedge clk);
    if (ratio_valid || ratio_busy) begin
      errors++;
      $display("FAIL 32x18: valid longer than a pulse or busy after the result");
    end
  endtask

  initial begin
    int latency;
    word_start = 1'b0;
    ratio_start = 1'b0;
    word_a = '0;
    word_b = '0;
    ratio_a = '0;
    ratio_b = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int index = 0; index < CASES; index++) begin
      run_word(index);
      run_ratio(index);
    end
    // latency, start pulse to result
    latency = 0;
    word_start = 1'b1;
    @(negedge clk);
    word_start = 1'b0;
    while (!word_valid) begin
      @(negedge clk);
      latency++;
    end
    $display("multiplier 32x24 latency %0d clocks", latency + 1);
    latency = 0;
    ratio_start = 1'b1;
    @(negedge clk);
    ratio_start = 1'b0;
    while (!ratio_valid) begin
      @(negedge clk);
      latency++;
    end
    $display("multiplier 32x18 latency %0d clocks", latency + 1);
    if (errors == 0) $display("multiplier: %0d products of each shape, test PASSED", CASES);
    else $display("multiplier: %0d errors, test FAILED", errors);
    $finish;
  end

endmodule
