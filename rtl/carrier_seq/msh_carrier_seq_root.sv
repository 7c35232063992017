// Root of one branch weight for the symbol tag, s = floor(sqrt(2^15 w) + 1/2) in u1.15. A
// restoring square root takes one bit a clock and a last clock rounds, so the root of a new
// weight is out 18 clocks after the weight changes. Any change of the weight restarts it.

module msh_carrier_seq_root
  import msh_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  msh_weight_t track_seq_weight,
    output msh_weight_t root_value,
    output logic        root_settled
);

  localparam int ROOT_W = BRANCH_WEIGHT_W;
  localparam int RADICAND_W = 2 * ROOT_W;
  localparam int REMAINDER_W = ROOT_W + 3;
  localparam int STEP_W = $clog2(ROOT_W + 1);

  msh_weight_t                   root_weight_q;
  msh_weight_t                   root_value_q;
  logic                          busy_q;
  logic        [     STEP_W-1:0] steps_left_q;
  logic        [ RADICAND_W-1:0] radicand_q;
  logic        [REMAINDER_W-1:0] remainder_q;
  logic        [     ROOT_W-1:0] partial_q;
  logic                          restart;
  logic        [REMAINDER_W-1:0] remainder_shifted;
  logic        [REMAINDER_W-1:0] trial;
  logic                          trial_fits;

  assign restart = (track_seq_weight != root_weight_q);

  // One root bit
  assign remainder_shifted = {remainder_q[REMAINDER_W-3:0], radicand_q[RADICAND_W-1-:2]};
  assign trial = {1'b0, partial_q, 2'b01};
  assign trial_fits = (remainder_shifted >= trial);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_weight_q <= BRANCH_WEIGHT_ONE;
      busy_q        <= 1'b0;
      steps_left_q  <= '0;
    end else if (restart) begin
      root_weight_q <= track_seq_weight;
      busy_q        <= 1'b1;
      steps_left_q  <= STEP_W'(ROOT_W);
    end else if (busy_q) begin
      steps_left_q <= steps_left_q - 1'b1;
      if (steps_left_q == '0) begin
        busy_q <= 1'b0;
      end
    end
  end

  // The radicand is w shifted up by the fraction width
  always_ff @(posedge clk) begin
    if (restart) begin
      radicand_q  <= {1'b0, track_seq_weight, {(RADICAND_W - ROOT_W - 1) {1'b0}}};
      remainder_q <= '0;
      partial_q   <= '0;
    end else if (busy_q && steps_left_q != '0) begin
      radicand_q  <= radicand_q << 2;
      remainder_q <= trial_fits ? remainder_shifted - trial : remainder_shifted;
      partial_q   <= {partial_q[ROOT_W-2:0], trial_fits};
    end
  end

  // Round half up: sqrt(x) >= r + 1/2 exactly when x - r^2 > r
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_value_q <= BRANCH_WEIGHT_ONE;
    end else if (busy_q && steps_left_q == '0 && !restart) begin
      root_value_q <= partial_q + ROOT_W'(remainder_q > REMAINDER_W'(partial_q));
    end
  end

  assign root_value   = root_value_q;
  assign root_settled = !busy_q && !restart;

endmodule
