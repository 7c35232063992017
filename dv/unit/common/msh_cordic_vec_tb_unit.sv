// One configuration of the CORDIC vectoring block against NumPy magnitude and angle

module msh_cordic_vec_tb_unit #(
    parameter int IN_W = 16,
    parameter int PHASE_W = 16,
    parameter int ITERATIONS = 16,
    parameter string NAME = "cordic_16"
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checked
);

  localparam real TWO_PI = 6.283185307179586;
  localparam int GUARD_W = $clog2(ITERATIONS) + 4;
  localparam int ANGLE_GUARD_W = 6;
  localparam real ANGLE_LSB = TWO_PI / real'(1 << PHASE_W);

  typedef struct {
    int  index;
    int  re;
    int  im;
    real magnitude;
    real turns;
  } vector_t;

  logic                      rst_n;
  logic                      in_valid;
  logic signed [   IN_W-1:0] in_re;
  logic signed [   IN_W-1:0] in_im;
  logic                      out_valid;
  logic        [   IN_W-1:0] out_magnitude;
  logic signed [PHASE_W-1:0] out_angle;

  vector_t                   vectors               [$];
  vector_t                   expected              [$];
  real                       max_angle_error_large;
  real                       max_angle_error;
  real                       max_magnitude_error;

  msh_cordic_vec #(
      .IN_W      (IN_W),
      .PHASE_W   (PHASE_W),
      .ITERATIONS(ITERATIONS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_re        (in_re),
      .in_im        (in_im),
      .out_valid    (out_valid),
      .out_magnitude(out_magnitude),
      .out_angle    (out_angle)
  );

  function automatic real absolute(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Stated bounds in output LSB. Angle: 0.5 rounding, the residual angle atan(2^-(N-1)), half an
  // LSB of the angle guard bits per table constant, and 2*N*2^-GUARD_W input LSB of datapath
  // truncation seen at radius |v|. Magnitude: 0.5 rounding, the same truncation, and 2^-(IN_W+3)
  // relative for the gain constant and the residual angle.
  function automatic real angle_bound(input real magnitude);
    real datapath;
    datapath = 2.0 * ITERATIONS / real'(1 << GUARD_W) / magnitude;
    return 0.5 + $atan(
        2.0 ** (1 - ITERATIONS)
    ) / ANGLE_LSB + ITERATIONS * 0.5 / real'(1 << ANGLE_GUARD_W) + datapath / ANGLE_LSB;
  endfunction

  function automatic real magnitude_bound(input real magnitude);
    return 0.5 + 2.0 * ITERATIONS / real'(1 << GUARD_W) + magnitude / real'(1 << (IN_W + 3));
  endfunction

  task automatic load_vectors();
    string   directory;
    int      fd;
    vector_t vector;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    fd = $fopen({directory, "/", NAME, ".txt"}, "r");
    if (fd == 0) $fatal(1, "%s: cannot open vectors in %s", NAME, directory);
    while ($fscanf(
        fd, "%d %d %f %f", vector.re, vector.im, vector.magnitude, vector.turns
    ) == 4) begin
      vectors.push_back(vector);
    end
    $fclose(fd);
    if (vectors.size() < 100) $fatal(1, "%s: only %0d vectors", NAME, vectors.size());
  endtask

  task automatic drive_vector(input int index);
    in_valid = 1'b1;
    in_re    = IN_W'(vectors[index].re);
    in_im    = IN_W'(vectors[index].im);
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
    in_re    = IN_W'($urandom);
    in_im    = IN_W'($urandom);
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
          in_re    = IN_W'($urandom);
          in_im    = IN_W'($urandom);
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
        in_re    = IN_W'($urandom);
        in_im    = IN_W'($urandom);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (30) @(negedge clk);
    if (expected.size() != 0) begin
      $error("%s: %0d results missing", NAME, expected.size());
      errors++;
    end
    $display("%s: %0d checked, %0d errors, max angle error %f LSB (%f LSB where |v| >= 2^%0d)",
             NAME, checked, errors, max_angle_error, max_angle_error_large, IN_W - 3);
    $display("%s: max magnitude error %f LSB", NAME, max_magnitude_error);
    done = 1'b1;
  end

  initial begin
    errors                = 0;
    checked               = 0;
    max_angle_error       = 0.0;
    max_angle_error_large = 0.0;
    max_magnitude_error   = 0.0;
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("%s: result without an input", NAME);
        errors++;
      end else begin
        vector_t vector;
        real     turns;
        real     angle_error;
        real     magnitude_error;
        bit      bad;
        vector = expected.pop_front();
        checked++;
        bad = 1'b0;

        magnitude_error = absolute(real'(out_magnitude) - vector.magnitude);
        if (magnitude_error > max_magnitude_error) max_magnitude_error = magnitude_error;
        if (magnitude_error > magnitude_bound(vector.magnitude)) bad = 1'b1;

        if (vector.magnitude > 0.0) begin
          turns = real'(out_angle) / real'(1 << PHASE_W) - vector.turns;
          if (turns >= 0.5) turns = turns - 1.0;
          if (turns < -0.5) turns = turns + 1.0;
          angle_error = absolute(turns) * real'(1 << PHASE_W);
          if (angle_error > max_angle_error) max_angle_error = angle_error;
          if (vector.magnitude >= real'(1 << (IN_W - 3)) && angle_error > max_angle_error_large) begin
            max_angle_error_large = angle_error;
          end
          if (angle_error > angle_bound(vector.magnitude)) bad = 1'b1;
        end

        if (bad) begin
          if (errors < 10) begin
            $error("%s: (%0d,%0d) gave magnitude %0d angle %0d, expected %f and %f turns", NAME,
                   vector.re, vector.im, out_magnitude, out_angle, vector.magnitude, vector.turns);
          end
          errors++;
        end
      end
    end
  end

endmodule
