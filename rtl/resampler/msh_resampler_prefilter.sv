// Symmetric anti-alias FIR at the ADC rate, 2*TAPS-1 taps.
// Each sample is filtered as two rails on successive clocks, real then imaginary, because samples
// can arrive two clocks apart. We pre-add the symmetric pairs of the rail, multiply each sum by its
// own coefficient (one multiplier per coefficient, no coefficient mux) and add the products in a
// two-level tree. The output is a stream of rails, real in one clock and imaginary in the next.
// Every lane has its own delay line and datapath on the one rail sequence and coefficient set. A
// lane that is off keeps its delay line. Its clear empties the line and still takes the sample of
// that clock, so the lane's samples stay in step with the other lanes. Each lane runs on its own
// clock and the rail sequence on the shared one.

module msh_resampler_prefilter
  import msh_pkg::*;
#(
    parameter int TAPS  = PREFILTER_TAPS,
    parameter int OUT_W = SAMPLE_W + 2,
    parameter int LANES = 1
) (
    input  logic                                clk,
    input  logic        [LANES-1:0]             lane_clk,
    input  logic                                rst_n,
    input  msh_sample_t [LANES-1:0]             in_sample,
    input  logic                                in_valid,
    input  logic        [LANES-1:0]             lane_enable,
    input  logic        [LANES-1:0]             lane_clear,
    input  logic        [ TAPS-1:0][COEF_W-1:0] coef,
    output logic                                out_valid,
    output logic                                out_rail,
    output logic        [LANES-1:0][ OUT_W-1:0] out_value
);

  localparam int LENGTH = 2 * TAPS - 1;
  localparam int CENTRE = TAPS - 1;
  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int PRODUCT_W = PAIR_W + COEF_W;
  localparam int GROUPS = 4;
  localparam int GROUP_SIZE = TAPS / GROUPS;
  localparam int PARTIAL_W = PRODUCT_W + $clog2(GROUP_SIZE);
  localparam int TOTAL_W = PARTIAL_W + $clog2(GROUPS);
  localparam int OUT_SHIFT = (COEF_W - 1) - (OUT_W - SAMPLE_W);
  localparam logic signed [TOTAL_W-1:0] OUT_ROUND = TOTAL_W'(1) <<< (OUT_SHIFT - 1);
  localparam int ROUNDED_W = TOTAL_W - OUT_SHIFT;
  localparam logic signed [ROUNDED_W-1:0] OUT_MAX = ROUNDED_W'((1 <<< (OUT_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] OUT_MIN = -ROUNDED_W'(1 <<< (OUT_W - 1));

  if (GROUP_SIZE * GROUPS != TAPS) begin : g_bad_taps
    $error("msh_resampler_prefilter: TAPS must be a multiple of four");
  end

  logic rail_re_q;
  logic rail_im_q;
  logic pair_valid_q;
  logic pair_rail_q;
  logic product_valid_q;
  logic product_rail_q;
  logic partial_valid_q;
  logic partial_rail_q;
  logic total_valid_q;
  logic total_rail_q;

  // Rail sequence, real the clock after the shift and imaginary the clock after that
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rail_re_q       <= 1'b0;
      rail_im_q       <= 1'b0;
      pair_valid_q    <= 1'b0;
      product_valid_q <= 1'b0;
      partial_valid_q <= 1'b0;
      total_valid_q   <= 1'b0;
      out_valid       <= 1'b0;
    end else begin
      rail_re_q       <= in_valid;
      rail_im_q       <= rail_re_q;
      pair_valid_q    <= rail_re_q || rail_im_q;
      product_valid_q <= pair_valid_q;
      partial_valid_q <= product_valid_q;
      total_valid_q   <= partial_valid_q;
      out_valid       <= total_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rail_re_q || rail_im_q) pair_rail_q <= rail_im_q;
    if (pair_valid_q) product_rail_q <= pair_rail_q;
    if (product_valid_q) partial_rail_q <= product_rail_q;
    if (partial_valid_q) total_rail_q <= partial_rail_q;
    if (total_valid_q) out_rail <= total_rail_q;
  end

  // Datapath per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    msh_sample_t                 line_q     [LENGTH];
    logic signed [   PAIR_W-1:0] pair_q     [  TAPS];
    logic signed [PRODUCT_W-1:0] product_q  [  TAPS];
    logic signed [PARTIAL_W-1:0] partial_sum[GROUPS];
    logic signed [PARTIAL_W-1:0] partial_q  [GROUPS];
    logic signed [  TOTAL_W-1:0] total_q;
    logic signed [ROUNDED_W-1:0] rounded;
    logic signed [    OUT_W-1:0] value_q;

    // Delay line, cleared by reset or a clear so the first outputs see zeros
    always_ff @(posedge lane_clk[lane] or negedge rst_n) begin
      if (!rst_n) begin
        for (int tap = 0; tap < LENGTH; tap++) line_q[tap] <= '0;
      end else if (lane_clear[lane]) begin
        for (int tap = 1; tap < LENGTH; tap++) line_q[tap] <= '0;
        line_q[0] <= in_valid ? in_sample[lane] : '0;
      end else if (in_valid && lane_enable[lane]) begin
        line_q[0] <= in_sample[lane];
        for (int tap = 1; tap < LENGTH; tap++) line_q[tap] <= line_q[tap-1];
      end
    end

    // Symmetric pairs
    always_ff @(posedge lane_clk[lane]) begin
      if (rail_re_q || rail_im_q) begin
        if (rail_im_q) begin
          pair_q[0] <= PAIR_W'(line_q[CENTRE].im);
          for (int tap = 1; tap < TAPS; tap++) begin
            pair_q[tap] <= PAIR_W'(line_q[CENTRE-tap].im) + PAIR_W'(line_q[CENTRE+tap].im);
          end
        end else begin
          pair_q[0] <= PAIR_W'(line_q[CENTRE].re);
          for (int tap = 1; tap < TAPS; tap++) begin
            pair_q[tap] <= PAIR_W'(line_q[CENTRE-tap].re) + PAIR_W'(line_q[CENTRE+tap].re);
          end
        end
      end
    end

    // Products
    always_ff @(posedge lane_clk[lane]) begin
      if (pair_valid_q) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          product_q[tap] <= PRODUCT_W'(pair_q[tap]) * PRODUCT_W'($signed(coef[tap]));
        end
      end
    end

    // Adder tree, four groups then the total
    always_comb begin
      for (int group = 0; group < GROUPS; group++) begin
        partial_sum[group] = '0;
        for (int member = 0; member < GROUP_SIZE; member++) begin
          partial_sum[group] = partial_sum[group] + PARTIAL_W'(product_q[GROUP_SIZE*group+member]);
        end
      end
    end

    always_ff @(posedge lane_clk[lane]) begin
      if (product_valid_q) begin
        for (int group = 0; group < GROUPS; group++) partial_q[group] <= partial_sum[group];
      end
    end

    always_ff @(posedge lane_clk[lane]) begin
      if (partial_valid_q) begin
        total_q <= TOTAL_W'(partial_q[0]) + TOTAL_W'(partial_q[1]) + TOTAL_W'(partial_q[2])
            + TOTAL_W'(partial_q[3]);
      end
    end

    // Round and saturate
    assign rounded = ROUNDED_W'((total_q + OUT_ROUND) >>> OUT_SHIFT);

    always_ff @(posedge lane_clk[lane]) begin
      if (total_valid_q) begin
        if (rounded > OUT_MAX) value_q <= OUT_MAX[OUT_W-1:0];
        else if (rounded < OUT_MIN) value_q <= OUT_MIN[OUT_W-1:0];
        else value_q <= rounded[OUT_W-1:0];
      end
    end

    assign out_value[lane] = value_q;
  end

endmodule
