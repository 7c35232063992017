// One configuration of the sine/cosine generator over every phase, against NumPy

module msh_sincos_tb_unit #(
    parameter int PHASE_W = 16,
    parameter int OUT_W = 16,
    parameter string NAME = "sincos_16_16"
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checked
);

  // Stated bound: 0.5 LSB of output rounding plus 0.1 LSB for the table, the second-order
  // step and the truncated products
  localparam real ERROR_BOUND = 0.6;

  typedef struct {
    int  index;
    int  phase;
    real sin;
    real cos;
  } vector_t;

  logic                      rst_n;
  logic                      in_valid;
  logic        [PHASE_W-1:0] in_phase;
  logic                      out_valid;
  logic signed [  OUT_W-1:0] out_sin;
  logic signed [  OUT_W-1:0] out_cos;

  vector_t                   vectors         [$];
  vector_t                   expected        [$];
  real                       max_error;
  int                        rounding_misses;

  msh_sincos #(
      .PHASE_W(PHASE_W),
      .OUT_W  (OUT_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_phase (in_phase),
      .out_valid(out_valid),
      .out_sin  (out_sin),
      .out_cos  (out_cos)
  );

  task automatic load_vectors();
    string   directory;
    int      fd;
    vector_t vector;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    fd = $fopen({directory, "/", NAME, ".txt"}, "r");
    if (fd == 0) $fatal(1, "%s: cannot open vectors in %s", NAME, directory);
    while ($fscanf(
        fd, "%d %f %f", vector.phase, vector.sin, vector.cos
    ) == 3) begin
      vectors.push_back(vector);
    end
    $fclose(fd);
    if (vectors.size() != (1 << PHASE_W)) begin
      $fatal(1, "%s: %0d vectors, expected every phase", NAME, vectors.size());
    end
  endtask

  task automatic drive_vector(input int index);
    in_valid = 1'b1;
    in_phase = PHASE_W'(vectors[index].phase);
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
    in_phase = PHASE_W'($urandom);
    load_vectors();
    reset_at   = vectors.size() / 3;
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
          in_phase = PHASE_W'($urandom);
          @(negedge clk);
        end
        rst_n = 1'b1;
        drive_vector(index);
        index++;
      end else if ($urandom_range(0, 7) != 0) begin
        drive_vector(index);
        index++;
      end else begin
        in_valid = 1'b0;
        in_phase = PHASE_W'($urandom);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (10) @(negedge clk);
    if (expected.size() != 0) begin
      $error("%s: %0d results missing", NAME, expected.size());
      errors++;
    end
    $display("%s: %0d phases checked, %0d errors, max error %f LSB (bound %f)", NAME, checked,
             errors, max_error, ERROR_BOUND);
    $display("%s: %0d outputs differ from the rounded exact value", NAME, rounding_misses);
    done = 1'b1;
  end

  initial begin
    errors          = 0;
    checked         = 0;
    max_error       = 0.0;
    rounding_misses = 0;
  end

  function automatic real absolute(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("%s: result without an input", NAME);
        errors++;
      end else begin
        vector_t vector;
        real     sin_error;
        real     cos_error;
        vector = expected.pop_front();
        checked++;
        sin_error = absolute(real'(out_sin) - vector.sin);
        cos_error = absolute(real'(out_cos) - vector.cos);
        if (sin_error > max_error) max_error = sin_error;
        if (cos_error > max_error) max_error = cos_error;
        if (sin_error > 0.5 || cos_error > 0.5) rounding_misses++;
        if (sin_error > ERROR_BOUND || cos_error > ERROR_BOUND) begin
          if (errors < 10) begin
            $error("%s: phase %0d gave (%0d,%0d), expected (%f,%f)", NAME, vector.phase, out_sin,
                   out_cos, vector.sin, vector.cos);
          end
          errors++;
        end
      end
    end
  end

endmodule
