// Digit-serial multiplier of the tracking loops. We split the signed multiplicand and the unsigned
// multiplier into 10-bit digits and issue one digit product per clock in order of weight. Each
// 11x11 product is registered, then added into a narrow column sum, and every column that is
// complete retires its low 10 bits into the result, so no stage holds more than one multiply or
// one add of 24 bits. Wider adds synthesize as ripple chains that miss the clock.

module msh_sync_track_mult #(
    parameter  int A_W = 32,
    parameter  int B_W = 24,
    localparam int P_W = A_W + B_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_start,
    input  logic signed [A_W-1:0] in_a,
    input  logic        [B_W-1:0] in_b,
    output logic                  mult_busy,
    output logic                  out_valid,
    output logic signed [P_W-1:0] out_product
);

  localparam int DIGIT_W = 10;
  localparam int A_DIGITS = (A_W + DIGIT_W - 1) / DIGIT_W;
  localparam int B_DIGITS = (B_W + DIGIT_W - 1) / DIGIT_W;
  localparam int COLUMNS = A_DIGITS + B_DIGITS - 1;
  localparam int RESULT_DIGITS = A_DIGITS + B_DIGITS;
  localparam int RESULT_W = RESULT_DIGITS * DIGIT_W;
  localparam int INDEX_W = 2;
  localparam int DIGIT_SLOTS = 1 << INDEX_W;
  localparam int COLUMN_W = 3;
  localparam int OPERAND_W = DIGIT_W + 1;
  localparam int PRODUCT_W = 2 * OPERAND_W;
  // up to four products of 2^20 and a 13-bit carry per column
  localparam int SUM_W = PRODUCT_W + 2;

  if (A_DIGITS > 4 || B_DIGITS > 4) begin : g_bad_width
    $error("msh_sync_track_mult: operands are limited to four digits");
  end

  // Every digit index lands inside the operand registers
  logic        [DIGIT_SLOTS*DIGIT_W-1:0] a_q;
  logic        [DIGIT_SLOTS*DIGIT_W-1:0] b_q;
  logic                                  issue_q;
  logic        [            INDEX_W-1:0] a_index_q;
  logic        [            INDEX_W-1:0] b_index_q;
  logic        [           COLUMN_W-1:0] column_q;
  logic                                  column_last;
  logic                                  last_issue;

  // digit product stage
  logic                                  operand_valid_s1_q;
  logic                                  operand_retire_s1_q;
  logic                                  operand_final_s1_q;
  logic signed [          OPERAND_W-1:0] operand_a_s1_q;
  logic signed [          OPERAND_W-1:0] operand_b_s1_q;
  logic                                  product_valid_s2_q;
  logic                                  product_retire_s2_q;
  logic                                  product_final_s2_q;
  logic signed [          PRODUCT_W-1:0] product_s2_q;

  // column sum and result
  logic signed [              SUM_W-1:0] sum_q;
  logic signed [              SUM_W-1:0] sum_next;
  logic        [           RESULT_W-1:0] result_q;
  logic                                  done_q;

  // The digit pair of each clock walks the columns i + j in ascending order
  assign column_last = (a_index_q == INDEX_W'(A_DIGITS - 1)) || (b_index_q == '0);
  assign last_issue  = column_last && (column_q == COLUMN_W'(COLUMNS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q   <= 1'b0;
      a_index_q <= '0;
      b_index_q <= '0;
      column_q  <= '0;
      a_q       <= '0;
      b_q       <= '0;
    end else if (in_start) begin
      issue_q   <= 1'b1;
      a_index_q <= '0;
      b_index_q <= '0;
      column_q  <= '0;
      a_q       <= (DIGIT_SLOTS * DIGIT_W)'(in_a);
      b_q       <= (DIGIT_SLOTS * DIGIT_W)'(in_b);
    end else if (issue_q) begin
      if (last_issue) begin
        issue_q <= 1'b0;
      end else if (column_last) begin
        // next column starts at the lowest multiplicand digit that reaches it
        column_q <= column_q + 1'b1;
        if (column_q + 1'b1 < COLUMN_W'(B_DIGITS)) begin
          a_index_q <= '0;
          b_index_q <= INDEX_W'(column_q + 1'b1);
        end else begin
          a_index_q <= INDEX_W'(column_q + 1'b1 - COLUMN_W'(B_DIGITS - 1));
          b_index_q <= INDEX_W'(B_DIGITS - 1);
        end
      end else begin
        a_index_q <= a_index_q + 1'b1;
        b_index_q <= b_index_q - 1'b1;
      end
    end
  end

  // Operands: the top multiplicand digit is signed, every other digit unsigned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_s1_q  <= 1'b0;
      operand_retire_s1_q <= 1'b0;
      operand_final_s1_q  <= 1'b0;
      operand_a_s1_q      <= '0;
      operand_b_s1_q      <= '0;
    end else begin
      operand_valid_s1_q  <= issue_q && !in_start;
      operand_retire_s1_q <= issue_q && !in_start && column_last;
      operand_final_s1_q  <= issue_q && !in_start && last_issue;
      if (issue_q) begin
        if (a_index_q == INDEX_W'(A_DIGITS - 1)) begin
          operand_a_s1_q <= OPERAND_W'($signed(a_q[a_index_q*DIGIT_W+:DIGIT_W]));
        end else begin
          operand_a_s1_q <= $signed({1'b0, a_q[a_index_q*DIGIT_W+:DIGIT_W]});
        end
        operand_b_s1_q <= $signed({1'b0, b_q[b_index_q*DIGIT_W+:DIGIT_W]});
      end
    end
  end

  // Digit product
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_s2_q  <= 1'b0;
      product_retire_s2_q <= 1'b0;
      product_final_s2_q  <= 1'b0;
      product_s2_q        <= '0;
    end else begin
      product_valid_s2_q  <= operand_valid_s1_q && !in_start;
      product_retire_s2_q <= operand_retire_s1_q && !in_start;
      product_final_s2_q  <= operand_final_s1_q && !in_start;
      if (operand_valid_s1_q) begin
        product_s2_q <= operand_a_s1_q * operand_b_s1_q;
      end
    end
  end

  // Column sum; a finished column hands its low digit to the result and carries the rest
  assign sum_next = sum_q + SUM_W'(product_s2_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q    <= '0;
      result_q <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (in_start) begin
        sum_q <= '0;
      end else if (product_valid_s2_q) begin
        if (product_retire_s2_q) begin
          sum_q <= sum_next >>> DIGIT_W;
          if (product_final_s2_q) begin
            result_q <= {sum_next[2*DIGIT_W-1:0], result_q[RESULT_W-1:2*DIGIT_W]};
            done_q   <= 1'b1;
          end else begin
            result_q <= {sum_next[DIGIT_W-1:0], result_q[RESULT_W-1:DIGIT_W]};
          end
        end else begin
          sum_q <= sum_next;
        end
      end
    end
  end

  assign mult_busy   = issue_q || operand_valid_s1_q || product_valid_s2_q;
  assign out_valid   = done_q;
  assign out_product = P_W'(signed'(result_q));

endmodule
