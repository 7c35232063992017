// One configuration of the rotator against NumPy's x*exp(-j*2*pi*k*delta/N)

module msh_rotator_tb_unit #(
    parameter int DATA_W = 12,
    parameter string NAME = "rotator_12"
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checked
);

  localparam int TAG_W = 8;
  localparam int BIN_W = msh_pkg::BIN_W + 1;
  localparam int DELTA_W = msh_pkg::WIN_POS_W;

  typedef struct {
    int  index;
    int  re;
    int  im;
    int  bin;
    int  delta;
    int  fft_log2;
    int  tag;
    real rotated_re;
    real rotated_im;
  } vector_t;

  logic                      rst_n;
  logic                      in_valid;
  logic signed [ DATA_W-1:0] in_re;
  logic signed [ DATA_W-1:0] in_im;
  logic signed [  BIN_W-1:0] in_bin;
  logic signed [DELTA_W-1:0] in_delta;
  logic        [        3:0] in_fft_log2;
  logic        [  TAG_W-1:0] in_tag;
  logic                      out_valid;
  logic signed [ DATA_W-1:0] out_re;
  logic signed [ DATA_W-1:0] out_im;
  logic        [  TAG_W-1:0] out_tag;

  vector_t                   vectors     [$];
  vector_t                   expected    [$];
  real                       max_error;
  real                       max_excess;

  msh_rotator #(
      .DATA_W(DATA_W),
      .TAG_W (TAG_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_re      (in_re),
      .in_im      (in_im),
      .in_bin     (in_bin),
      .in_delta   (in_delta),
      .in_fft_log2(in_fft_log2),
      .in_tag     (in_tag),
      .out_valid  (out_valid),
      .out_re     (out_re),
      .out_im     (out_im),
      .out_tag    (out_tag)
  );

  function automatic real absolute(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Stated bound per part in LSB: 0.5 for the product rounding, |v|*2^-15 for the amplitude
  // 2^15-1 of the sine/cosine, and |v|*0.6*sqrt(2)*2^-15 for its error of 0.6 LSB
  function automatic real error_bound(input int re, input int im);
    real radius;
    radius = $sqrt(real'(re) * real'(re) + real'(im) * real'(im));
    return 0.5 + radius * (1.0 + 0.6 * 1.4142135623730951) / 32768.0 + 1.0e-6;
  endfunction

  task automatic load_vectors();
    string   directory;
    int      fd;
    vector_t vector;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    fd = $fopen({directory, "/", NAME, ".txt"}, "r");
    if (fd == 0) $fatal(1, "%s: cannot open vectors in %s", NAME, directory);
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %f %f",
        vector.re,
        vector.im,
        vector.bin,
        vector.delta,
        vector.fft_log2,
        vector.tag,
        vector.rotated_re,
        vector.rotated_im
    ) == 8) begin
      vectors.push_back(vector);
    end
    $fclose(fd);
    if (vectors.size() < 100) $fatal(1, "%s: only %0d vectors", NAME, vectors.size());
  endtask

  task automatic drive_random_inputs();
    in_re       = DATA_W'($urandom);
    in_im       = DATA_W'($urandom);
    in_bin      = BIN_W'($urandom);
    in_delta    = DELTA_W'($urandom);
    in_fft_log2 = 4'($urandom_range(11, 13));
    in_tag      = TAG_W'($urandom);
  endtask

  task automatic drive_vector(input int index);
    in_valid             = 1'b1;
    in_re                = DATA_W'(vectors[index].re);
    in_im                = DATA_W'(vectors[index].im);
    in_bin               = BIN_W'(vectors[index].bin);
    in_delta             = DELTA_W'(vectors[index].delta);
    in_fft_log2          = 4'(vectors[index].fft_log2);
    in_tag               = TAG_W'(vectors[index].tag);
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
        // Results in flight are lost; their inputs are offered again after the reset
        reset_done = 1'b1;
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
      end else if (index < 100 || $urandom_range(0, 3) != 0) begin
        drive_vector(index);
        index++;
      end else begin
        in_valid = 1'b0;
        drive_random_inputs();
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (20) @(negedge clk);
    if (expected.size() != 0) begin
      $error("%s: %0d results missing", NAME, expected.size());
      errors++;
    end
    $display("%s: %0d checked, %0d errors, max error %f LSB, max error less its bound %f LSB",
             NAME, checked, errors, max_error, max_excess);
    done = 1'b1;
  end

  initial begin
    errors     = 0;
    checked    = 0;
    max_error  = 0.0;
    max_excess = -1.0e9;
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("%s: result without an input", NAME);
        errors++;
      end else begin
        vector_t vector;
        real     re_error;
        real     im_error;
        real     bound;
        vector = expected.pop_front();
        checked++;
        re_error = absolute(real'(out_re) - vector.rotated_re);
        im_error = absolute(real'(out_im) - vector.rotated_im);
        bound = error_bound(vector.re, vector.im);
        if (re_error > max_error) max_error = re_error;
        if (im_error > max_error) max_error = im_error;
        if (re_error - bound > max_excess) max_excess = re_error - bound;
        if (im_error - bound > max_excess) max_excess = im_error - bound;
        if (re_error > bound || im_error > bound || int'(out_tag) != vector.tag) begin
          if (errors < 10) begin
            $error("%s: (%0d,%0d) k=%0d delta=%0d log2N=%0d gave (%0d,%0d) tag %0d, %s", NAME,
                   vector.re, vector.im, vector.bin, vector.delta, vector.fft_log2, out_re, out_im,
                   out_tag, $sformatf("expected (%f,%f) tag %0d", vector.rotated_re,
                                      vector.rotated_im, vector.tag));
          end
          errors++;
        end
      end
    end
  end

endmodule
