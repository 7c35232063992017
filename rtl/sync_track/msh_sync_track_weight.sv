// Weight and root of one branch. A restoring division of 17 quotient bits gives
// q = floor(2^16 N_min / N_a), one bit a clock, and the weight is (q + 1) / 2, which is
// floor(32,768 N_min / N_a + 1/2). A 16-step shift-and-subtract square root of 32,768 w then
// gives the root, rounded half up from its remainder. Equal noise takes the exact one.

module msh_sync_track_weight
  import msh_pkg::*;
#(
    parameter int NOISE_W = 34
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      weight_start,
    input  logic        [NOISE_W-1:0] weight_noise_min,
    input  logic        [NOISE_W-1:0] weight_noise,
    output logic                      weight_done,
    output msh_weight_t               weight_value,
    output msh_weight_t               weight_root
);

  localparam int QUOTIENT_W = BRANCH_WEIGHT_W + 1;
  localparam int ROOT_W = BRANCH_WEIGHT_W;
  localparam int RADICAND_W = 2 * ROOT_W;
  localparam int REMAINDER_W = ROOT_W + 3;
  localparam int STEP_W = 5;

  typedef enum logic [2:0] {
    WEIGHT_IDLE,
    WEIGHT_DIVIDE,
    WEIGHT_LOAD,
    WEIGHT_ROOT,
    WEIGHT_ROUND
  } weight_state_e;

  weight_state_e state_q;
  logic [STEP_W-1:0] step_q;
  logic [NOISE_W:0] remainder_q;
  logic [NOISE_W-1:0] divisor_q;
  logic [QUOTIENT_W-1:0] quotient_q;
  logic [NOISE_W:0] remainder_trial;
  logic [RADICAND_W-1:0] radicand_q;
  logic [ROOT_W-1:0] root_q;
  logic [REMAINDER_W-1:0] root_remainder_q;
  logic [REMAINDER_W-1:0] root_shifted;
  logic [REMAINDER_W-1:0] root_trial;
  logic [QUOTIENT_W:0] quotient_rounded;

  assign remainder_trial = remainder_q - {1'b0, divisor_q};
  assign quotient_rounded = {1'b0, quotient_q} + 1'b1;

  // Two radicand bits enter the remainder each step
  assign root_shifted = {root_remainder_q[REMAINDER_W-3:0], radicand_q[RADICAND_W-1-:2]};
  assign root_trial = {1'b0, root_q, 2'b01};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WEIGHT_IDLE;
      step_q <= '0;
      weight_done <= 1'b0;
      weight_value <= BRANCH_WEIGHT_ONE;
      weight_root <= BRANCH_WEIGHT_ONE;
    end else begin
      weight_done <= 1'b0;
      case (state_q)
        WEIGHT_IDLE: begin
          if (weight_start) begin
            if (weight_noise == weight_noise_min) begin
              weight_value <= BRANCH_WEIGHT_ONE;
              weight_root  <= BRANCH_WEIGHT_ONE;
              weight_done  <= 1'b1;
            end else begin
              state_q <= WEIGHT_DIVIDE;
              step_q  <= STEP_W'(QUOTIENT_W - 1);
            end
          end
        end
        WEIGHT_DIVIDE: begin
          if (step_q == '0) begin
            state_q <= WEIGHT_LOAD;
          end else begin
            step_q <= step_q - 1'b1;
          end
        end
        WEIGHT_LOAD: begin
          state_q <= WEIGHT_ROOT;
          step_q  <= STEP_W'(ROOT_W - 1);
        end
        WEIGHT_ROOT: begin
          if (step_q == '0) begin
            state_q <= WEIGHT_ROUND;
          end else begin
            step_q <= step_q - 1'b1;
          end
        end
        default: begin
          state_q <= WEIGHT_IDLE;
          weight_done <= 1'b1;
          weight_value <= BRANCH_WEIGHT_W'(quotient_rounded >> 1);
          weight_root <= (root_remainder_q > REMAINDER_W'(root_q)) ? root_q + 1'b1 : root_q;
        end
      endcase
    end
  end

  // Restoring division
  always_ff @(posedge clk) begin
    if (state_q == WEIGHT_IDLE && weight_start) begin
      remainder_q <= {1'b0, weight_noise_min};
      divisor_q   <= weight_noise;
      quotient_q  <= '0;
    end else if (state_q == WEIGHT_DIVIDE) begin
      if (!remainder_trial[NOISE_W]) begin
        remainder_q <= remainder_trial << 1;
        quotient_q  <= {quotient_q[QUOTIENT_W-2:0], 1'b1};
      end else begin
        remainder_q <= remainder_q << 1;
        quotient_q  <= {quotient_q[QUOTIENT_W-2:0], 1'b0};
      end
    end
  end

  // Square root of 32,768 w
  always_ff @(posedge clk) begin
    if (state_q == WEIGHT_LOAD) begin
      radicand_q <= RADICAND_W'(quotient_rounded >> 1) << BRANCH_WEIGHT_FRAC_W;
      root_q <= '0;
      root_remainder_q <= '0;
    end else if (state_q == WEIGHT_ROOT) begin
      radicand_q <= radicand_q << 2;
      if (root_shifted >= root_trial) begin
        root_remainder_q <= root_shifted - root_trial;
        root_q <= {root_q[ROOT_W-2:0], 1'b1};
      end else begin
        root_remainder_q <= root_shifted;
        root_q <= {root_q[ROOT_W-2:0], 1'b0};
      end
    end
  end

endmodule
