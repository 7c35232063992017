// One configuration of the complex multiplier against integer vectors from NumPy

module msh_cmul_tb_unit #(
    parameter int A_W = 16,
    parameter int B_W = 16,
    parameter int OUT_W = 16,
    parameter int SHIFT = 15,
    parameter int B_LOW_W = 0,
    parameter string NAME = "cmul_16x16_s15"
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checked
);

  typedef struct {
    int     index;
    longint a_re;
    longint a_im;
    longint b_re;
    longint b_im;
    longint re;
    longint im;
  } vector_t;

  logic                    rst_n;
  logic                    in_valid;
  logic signed [  A_W-1:0] in_a_re;
  logic signed [  A_W-1:0] in_a_im;
  logic signed [  B_W-1:0] in_b_re;
  logic signed [  B_W-1:0] in_b_im;
  logic                    out_valid;
  logic signed [OUT_W-1:0] out_re;
  logic signed [OUT_W-1:0] out_im;

  vector_t                 vectors   [$];
  vector_t                 expected  [$];

  msh_cmul #(
      .A_W(A_W),
      .B_W(B_W),
      .OUT_W(OUT_W),
      .SHIFT(SHIFT),
      .B_LOW_W(B_LOW_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_a_re  (in_a_re),
      .in_a_im  (in_a_im),
      .in_b_re  (in_b_re),
      .in_b_im  (in_b_im),
      .out_valid(out_valid),
      .out_re   (out_re),
      .out_im   (out_im)
  );

  task automatic load_vectors();
    string   directory;
    int      fd;
    vector_t vector;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    fd = $fopen({directory, "/", NAME, ".txt"}, "r");
    if (fd == 0) $fatal(1, "%s: cannot open vectors in %s", NAME, directory);
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d",
        vector.a_re,
        vector.a_im,
        vector.b_re,
        vector.b_im,
        vector.re,
        vector.im
    ) == 6) begin
      vectors.push_back(vector);
    end
    $fclose(fd);
    if (vectors.size() < 100) $fatal(1, "%s: only %0d vectors", NAME, vectors.size());
  endtask

  task automatic drive_random_inputs();
    in_a_re = A_W'($urandom);
    in_a_im = A_W'($urandom);
    in_b_re = B_W'($urandom);
    in_b_im = B_W'($urandom);
  endtask

  task automatic drive_vector(input int index);
    in_valid = 1'b1;
    in_a_re = A_W'(vectors[index].a_re);
    in_a_im = A_W'(vectors[index].a_im);
    in_b_re = B_W'(vectors[index].b_re);
    in_b_im = B_W'(vectors[index].b_im);
    vectors[index].index = index;
    expected.push_back(vectors[index]);
  endtask

  // Stimulus on the falling edge: gaps, bursts, a reset in mid-traffic with inputs offered
  // during it, and a vector in the first cycle after it
  initial begin
    int index;
    int reset_at;
    bit reset_done;
    // Power-on reset: a falling edge, so the asynchronous reset acts before the first clock
    done  = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    in_valid = 1'b0;
    drive_random_inputs();
    load_vectors();
    reset_at   = vectors.size() / 2;
    reset_done = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    index = 0;
    while (index < vectors.size()) begin
      @(negedge clk);
      if (index == reset_at && !reset_done) begin
        reset_done = 1'b1;
        // Results in flight are lost; their inputs are offered again after the reset
        rst_n = 1'b0;
        if (expected.size() != 0) index = expected[0].index;
        expected.delete();
        repeat (4) begin
          in_valid = 1'($urandom);
          drive_random_inputs();
          @(negedge clk);
        end
        rst_n = 1'b1;
        drive_vector(index);
        index++;
      end else if (index < 200 || $urandom_range(0, 3) != 0) begin
        drive_vector(index);
        index++;
      end else begin
        in_valid = 1'b0;
        drive_random_inputs();
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (10) @(negedge clk);
    if (expected.size() != 0) begin
      $error("%s: %0d results missing", NAME, expected.size());
      errors++;
    end
    $display("%s: %0d results checked, %0d errors", NAME, checked, errors);
    done = 1'b1;
  end

  // Bit-exact check on the rising edge
  initial begin
    errors  = 0;
    checked = 0;
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("%s: result without an input", NAME);
        errors++;
      end else begin
        vector_t vector;
        vector = expected.pop_front();
        checked++;
        if (longint'(out_re) != vector.re || longint'(out_im) != vector.im) begin
          if (errors < 10) begin
            $error("%s: (%0d,%0d)*(%0d,%0d) gave (%0d,%0d), expected (%0d,%0d)", NAME, vector.a_re,
                   vector.a_im, vector.b_re, vector.b_im, out_re, out_im, vector.re, vector.im);
          end
          errors++;
        end
      end
    end
  end

endmodule
