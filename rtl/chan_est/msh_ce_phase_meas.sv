// Common phase step measured by the estimator itself. While the ring fills after a reset or an
// invalidate the delayed slot is empty, so the ring's read port is free, and the previous symbol's
// carrier of the same index is read there instead. Over the continual pilots we sum Y(l) Y*(l-1),
// with Y(l-1) already rotated to the window of l, and at the end of the symbol the angle of the
// sum is the step in turns per symbol, the same quantity as the carrier loop's.

module msh_ce_phase_meas
  import msh_pkg::*;
#(
    // Sum of up to 255 products of two carriers
    parameter int ACC_W = 2 * CE_W + 10,
    parameter int CORDIC_W = 16
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          sym_start,
    input  logic                          in_valid,
    input  msh_carrier_iq_t               in_current,
    input  msh_carrier_iq_t               in_previous,
    input  logic                          sym_finish,
    output logic                          step_valid,
    output logic signed     [PHASE_W-1:0] step
);

  localparam int PRODUCT_W = 2 * CE_W;
  localparam int LEAD_W = $clog2(ACC_W);

  logic                        product_valid_q;
  logic signed [PRODUCT_W-1:0] product_rr_q;
  logic signed [PRODUCT_W-1:0] product_ii_q;
  logic signed [PRODUCT_W-1:0] product_ir_q;
  logic signed [PRODUCT_W-1:0] product_ri_q;
  logic signed [    ACC_W-1:0] sum_re_q;
  logic signed [    ACC_W-1:0] sum_im_q;
  logic                        used_q;
  logic                        finish_q;
  logic        [   LEAD_W-1:0] lead;
  logic        [   LEAD_W-1:0] shift_q;
  logic                        scale_q;
  logic signed [ CORDIC_W-1:0] cordic_re_q;
  logic signed [ CORDIC_W-1:0] cordic_im_q;
  logic                        cordic_in_q;
  logic                        cordic_valid;
  logic        [ CORDIC_W-1:0] cordic_magnitude;
  logic signed [  PHASE_W-1:0] cordic_angle;
  logic        [    ACC_W-1:0] magnitude_bits;

  // Y(l) Y*(l-1)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= in_valid && !sym_start;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      product_rr_q <= in_current.re * in_previous.re;
      product_ii_q <= in_current.im * in_previous.im;
      product_ir_q <= in_current.im * in_previous.re;
      product_ri_q <= in_current.re * in_previous.im;
    end
  end

  // Sum over the symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
      used_q   <= 1'b0;
    end else if (sym_start) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
      used_q   <= 1'b0;
    end else if (product_valid_q) begin
      sum_re_q <= sum_re_q + ACC_W'(product_rr_q) + ACC_W'(product_ii_q);
      sum_im_q <= sum_im_q + ACC_W'(product_ir_q) - ACC_W'(product_ri_q);
      used_q   <= 1'b1;
    end
  end

  // Scale to the CORDIC's width by the leading one of either part
  assign magnitude_bits = (sum_re_q[ACC_W-1] ? ~sum_re_q : sum_re_q)
      | (sum_im_q[ACC_W-1] ? ~sum_im_q : sum_im_q);

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < ACC_W; bit_index++) begin
      if (magnitude_bits[bit_index]) begin
        lead = LEAD_W'(bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_q <= 1'b0;
      scale_q  <= 1'b0;
      shift_q  <= '0;
    end else begin
      finish_q <= sym_finish && used_q;
      scale_q  <= finish_q;
      if (finish_q) begin
        shift_q <= (lead > LEAD_W'(CORDIC_W - 2)) ? lead - LEAD_W'(CORDIC_W - 2) : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_in_q <= 1'b0;
      cordic_re_q <= '0;
      cordic_im_q <= '0;
    end else begin
      cordic_in_q <= scale_q;
      if (scale_q) begin
        cordic_re_q <= CORDIC_W'(sum_re_q >>> shift_q);
        cordic_im_q <= CORDIC_W'(sum_im_q >>> shift_q);
      end
    end
  end

  msh_cordic_vec #(
      .IN_W   (CORDIC_W),
      .PHASE_W(PHASE_W)
  ) u_angle (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (cordic_in_q),
      .in_re        (cordic_re_q),
      .in_im        (cordic_im_q),
      .out_valid    (cordic_valid),
      .out_magnitude(cordic_magnitude),
      .out_angle    (cordic_angle)
  );

  // A sum of zero has no angle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
      step       <= '0;
    end else begin
      step_valid <= cordic_valid && (cordic_magnitude != '0);
      if (cordic_valid) begin
        step <= cordic_angle;
      end
    end
  end

endmodule
