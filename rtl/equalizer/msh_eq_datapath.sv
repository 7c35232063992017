// One-tap equalizer datapath. We form Y H* and |H|^2, take the reciprocal of |H|^2, and scale
// Z = Y H* / |H|^2 to 11 fraction bits with rounding and saturation, next to the CSI. Symbol
// markers and tags ride in the same pipeline, so beats and markers leave in order, and every wide
// product is split into partial products summed a clock later. With two branches the same stages
// combine them: the products take the weighted estimate G in place of H, and the sums add the
// branches' valid terms.

module msh_eq_datapath
  import msh_pkg::*;
  import msh_eq_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic               [CSI_SCALE_W-1:0] csi_scale,
    // the iq, chan and weighted fields and valid_estimate of each branch
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_eq_in_t         [   ANTENNAS-1:0] in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [   ANTENNAS-1:0] in_term,
    input  logic               [  CAR_IDX_W-1:0] in_index,
    input  msh_carrier_flags_t                   in_flags,
    input  logic                                 in_valid,
    input  eq_tag_t                              in_tag,
    input  logic                                 in_start,
    input  logic                                 in_end,
    output logic                                 out_valid,
    output logic                                 out_start,
    output logic                                 out_end,
    output eq_tag_t                              out_tag,
    output msh_axis_data_t                       out_data,
    output logic                                 out_last,
    output logic                                 busy
);

  // Stage of each step, counted as the marker_q index that holds its result
  localparam int RECIP_STAGE = 2 + RECIP_LATENCY;
  localparam int PART_STAGE = RECIP_STAGE + 1;
  localparam int HALF_STAGE = RECIP_STAGE + 2;
  localparam int SCALED_STAGE = RECIP_STAGE + 3;
  localparam int SHIFTED_STAGE = RECIP_STAGE + 4;
  localparam int STAGES = RECIP_STAGE + 5;
  localparam int CSI_STAGE = 5;

  localparam int PRODUCT_W = 2 * CE_W;
  localparam int Z_W = 2 * CE_W + 1 + BRANCH_SUM_W;
  localparam int ZR_W = Z_W + RECIP_W + 1;
  localparam int SHIFT_BASE = RECIP_FRAC_W - OUT_FRAC_W;
  localparam int SHIFT_W = $clog2(ZR_W);

  // Z * recip from z = z_high 2^Z_LOW_W + z_low and recip = r_high 2^R_LOW_W + r_low
  localparam int Z_LOW_W = 12;
  localparam int Z_HIGH_W = Z_W - Z_LOW_W;
  localparam int R_LOW_W = 9;
  localparam int R_HIGH_W = RECIP_W - R_LOW_W;
  localparam int LOW_LOW_W = Z_LOW_W + R_LOW_W;
  localparam int LOW_HIGH_W = Z_LOW_W + R_HIGH_W;
  localparam int HIGH_LOW_W = Z_HIGH_W + R_LOW_W + 1;
  localparam int HIGH_HIGH_W = Z_HIGH_W + R_HIGH_W + 1;
  localparam int LOW_W = Z_LOW_W + RECIP_W;
  localparam int HIGH_W = Z_HIGH_W + RECIP_W + 1;

  // Before the half-up add the value is shifted by one less; beyond these bounds it saturates
  localparam int PRE_W = OUT_IQ_W + 2;
  localparam logic signed [ZR_W-1:0] PRE_MAX = ZR_W'((1 << OUT_IQ_W) - 2);
  localparam logic signed [ZR_W-1:0] PRE_MIN = -ZR_W'((1 << OUT_IQ_W) + 1);
  localparam logic signed [OUT_IQ_W-1:0] OUT_MAX = OUT_IQ_W'((1 << (OUT_IQ_W - 1)) - 1);
  localparam logic signed [OUT_IQ_W-1:0] OUT_MIN = -OUT_IQ_W'(1 << (OUT_IQ_W - 1));

  // CSI product from power = p_high 2^P_LOW_W + p_low
  localparam int P_LOW_W = POWER_W / 2;
  localparam int P_HIGH_W = POWER_W - P_LOW_W;
  localparam int CSI_PART_LOW_W = P_LOW_W + CSI_SCALE_W;
  localparam int CSI_PART_HIGH_W = P_HIGH_W + CSI_SCALE_W;
  localparam int CSI_PRODUCT_W = POWER_W + CSI_SCALE_W;
  localparam logic [CSI_PRODUCT_W-1:0] CSI_MAX = CSI_PRODUCT_W'((1 << CSI_W) - 1);

  typedef struct packed {
    logic valid;
    logic start;
    logic finish;
  } marker_t;

  typedef struct packed {
    logic [CAR_IDX_W-1:0] index;
    msh_carrier_flags_t   flags;
    eq_tag_t              tag;
  } meta_t;

  typedef struct packed {
    logic [LOW_LOW_W-1:0]          low_low;
    logic [LOW_HIGH_W-1:0]         low_high;
    logic signed [HIGH_LOW_W-1:0]  high_low;
    logic signed [HIGH_HIGH_W-1:0] high_high;
  } partial_t;

  typedef struct packed {
    logic [LOW_W-1:0]         low;
    logic signed [HIGH_W-1:0] high;
  } half_t;

  typedef struct packed {
    logic                    over;
    logic                    under;
    logic signed [PRE_W-1:0] value;
  } shifted_t;

  marker_t                               marker_q         [                1:STAGES];
  marker_t                               marker_in;
  logic                                  marker_enable    [                1:STAGES];
  meta_t                                 meta_q           [                1:STAGES];
  meta_t                                 meta_in;
  msh_carrier_iq_t                       gain             [                ANTENNAS];
  logic signed     [      PRODUCT_W-1:0] h_rr_s1_q        [                ANTENNAS];
  logic signed     [      PRODUCT_W-1:0] h_ii_s1_q        [                ANTENNAS];
  logic signed     [      PRODUCT_W-1:0] yh_rr_s1_q       [                ANTENNAS];
  logic signed     [      PRODUCT_W-1:0] yh_ii_s1_q       [                ANTENNAS];
  logic signed     [      PRODUCT_W-1:0] yh_ir_s1_q       [                ANTENNAS];
  logic signed     [      PRODUCT_W-1:0] yh_ri_s1_q       [                ANTENNAS];
  logic            [       ANTENNAS-1:0] term_s1_q;
  // one bit above the power, which the bound checker watches for a negative sum
  logic signed     [          POWER_W:0] power_sum;
  logic signed     [            Z_W-1:0] z_re_sum;
  logic signed     [            Z_W-1:0] z_im_sum;
  logic            [        POWER_W-1:0] power_s2_q;
  logic signed     [            Z_W-1:0] z_re_q           [           2:RECIP_STAGE];
  logic signed     [            Z_W-1:0] z_im_q           [           2:RECIP_STAGE];
  logic            [    CSI_SCALE_W-1:0] csi_scale_q;
  logic                                  csi_scale_enable;
  logic            [ CSI_PART_LOW_W-1:0] csi_low_s3_q;
  logic            [CSI_PART_HIGH_W-1:0] csi_high_s3_q;
  logic            [  CSI_PRODUCT_W-1:0] csi_product_s4_q;
  logic            [          CSI_W-1:0] csi_q            [ CSI_STAGE:SHIFTED_STAGE];
  logic                                  recip_valid;
  logic                                  recip_zero;
  logic            [          EXP_W-1:0] recip_exponent;
  logic            [        RECIP_W-1:0] recip_value;
  logic                                  zero_q           [PART_STAGE:SHIFTED_STAGE];
  logic            [          EXP_W-1:0] exponent_q       [ PART_STAGE:SCALED_STAGE];
  partial_t                              part_re_s10_q;
  partial_t                              part_im_s10_q;
  half_t                                 half_re_s11_q;
  half_t                                 half_im_s11_q;
  logic signed     [           ZR_W-1:0] scaled_re_s12_q;
  logic signed     [           ZR_W-1:0] scaled_im_s12_q;
  logic            [        SHIFT_W-1:0] pre_shift;
  shifted_t                              shifted_re_s13_q;
  shifted_t                              shifted_im_s13_q;

  function automatic partial_t partial_products(input logic signed [Z_W-1:0] z,
                                                input logic [RECIP_W-1:0] recip);
    logic        [ Z_LOW_W-1:0] z_low;
    logic signed [Z_HIGH_W-1:0] z_high;
    logic        [ R_LOW_W-1:0] r_low;
    logic        [R_HIGH_W-1:0] r_high;
    partial_t                   part;
    z_low          = z[Z_LOW_W-1:0];
    z_high         = z[Z_W-1:Z_LOW_W];
    r_low          = recip[R_LOW_W-1:0];
    r_high         = recip[RECIP_W-1:R_LOW_W];
    part.low_low   = z_low * r_low;
    part.low_high  = z_low * r_high;
    part.high_low  = HIGH_LOW_W'(z_high) * $signed({1'b0, r_low});
    part.high_high = HIGH_HIGH_W'(z_high) * $signed({1'b0, r_high});
    return part;
  endfunction

  // z_low * recip and z_high * recip; the low R_LOW_W bits pass without an add
  function automatic half_t half_sums(input partial_t part);
    half_t half;
    half.low = {
      LOW_HIGH_W'(part.low_high + LOW_HIGH_W'(part.low_low >> R_LOW_W)), part.low_low[R_LOW_W-1:0]
    };
    half.high = {
      (HIGH_W - R_LOW_W)'(part.high_high + (HIGH_HIGH_W)'(part.high_low >>> R_LOW_W)),
      part.high_low[R_LOW_W-1:0]
    };
    return half;
  endfunction

  function automatic logic signed [ZR_W-1:0] whole_product(input half_t half);
    return {(ZR_W - Z_LOW_W)'(half.high + (HIGH_W)'(half.low >> Z_LOW_W)), half.low[Z_LOW_W-1:0]};
  endfunction

  // value >>> (shift - 1), cut to PRE_W bits with flags for the two saturation sides
  function automatic shifted_t shift_and_test(input logic signed [ZR_W-1:0] value,
                                              input logic [SHIFT_W-1:0] shift);
    logic signed [ZR_W-1:0] pre;
    shifted_t               result;
    pre          = value >>> shift;
    result.over  = pre > PRE_MAX;
    result.under = pre < PRE_MIN;
    result.value = pre[PRE_W-1:0];
    return result;
  endfunction

  // (pre + 1) >>> 1 is the half-up rounding of value >>> shift
  function automatic logic signed [OUT_IQ_W-1:0] round_saturate(input shifted_t shifted);
    if (shifted.over) return OUT_MAX;
    if (shifted.under) return OUT_MIN;
    return OUT_IQ_W'((shifted.value + $signed(PRE_W'(1))) >>> 1);
  endfunction

  assign marker_in.valid  = in_valid;
  assign marker_in.start  = in_start;
  assign marker_in.finish = in_end;
  assign meta_in.index    = in_index;
  assign meta_in.flags    = in_flags;
  assign meta_in.tag      = in_tag;

  // Marker pipeline, clocked while a marker is in or behind a stage
  always_comb begin
    marker_enable[1] = (marker_in != '0) || (marker_q[1] != '0);
    for (int stage = 2; stage <= STAGES; stage++) begin
      marker_enable[stage] = (marker_q[stage-1] != '0) || (marker_q[stage] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= STAGES; stage++) begin
        marker_q[stage] <= '0;
      end
    end else begin
      if (marker_enable[1]) begin
        marker_q[1] <= marker_in;
      end
      for (int stage = 2; stage <= STAGES; stage++) begin
        if (marker_enable[stage]) begin
          marker_q[stage] <= marker_q[stage-1];
        end
      end
    end
  end

  // Carrier index, flags and tag, taken with a carrier or a start marker
  always_ff @(posedge clk) begin
    if (in_valid || in_start) begin
      meta_q[1] <= meta_in;
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (marker_q[stage-1].valid || marker_q[stage-1].start) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // Products, with the weighted estimate G on one side of each where the branches are weighted.
  // With one branch G is H.
  always_comb begin
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      gain[branch] = (ANTENNAS == 1) ? in_data[branch].chan : in_data[branch].weighted;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int branch = 0; branch < ANTENNAS; branch++) begin
        h_rr_s1_q[branch]  <= gain[branch].re * in_data[branch].chan.re;
        h_ii_s1_q[branch]  <= gain[branch].im * in_data[branch].chan.im;
        yh_rr_s1_q[branch] <= in_data[branch].iq.re * gain[branch].re;
        yh_ii_s1_q[branch] <= in_data[branch].iq.im * gain[branch].im;
        yh_ir_s1_q[branch] <= in_data[branch].iq.im * gain[branch].re;
        yh_ri_s1_q[branch] <= in_data[branch].iq.re * gain[branch].im;
        term_s1_q[branch]  <= in_term[branch] && in_data[branch].valid_estimate;
      end
    end
  end

  // Sums over the valid terms. A carrier without one is sent with zero I/Q and CSI.
  always_comb begin
    power_sum = '0;
    z_re_sum  = '0;
    z_im_sum  = '0;
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      if (term_s1_q[branch]) begin
        power_sum = power_sum + (POWER_W + 1)'(h_rr_s1_q[branch])
            + (POWER_W + 1)'(h_ii_s1_q[branch]);
        z_re_sum = z_re_sum + Z_W'(yh_rr_s1_q[branch]) + Z_W'(yh_ii_s1_q[branch]);
        z_im_sum = z_im_sum + Z_W'(yh_ir_s1_q[branch]) - Z_W'(yh_ri_s1_q[branch]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (marker_q[1].valid) begin
      power_s2_q <= POWER_W'(power_sum);
      z_re_q[2]  <= z_re_sum;
      z_im_q[2]  <= z_im_sum;
    end
    for (int stage = 3; stage <= RECIP_STAGE; stage++) begin
      if (marker_q[stage-1].valid) begin
        z_re_q[stage] <= z_re_q[stage-1];
        z_im_q[stage] <= z_im_q[stage-1];
      end
    end
  end

  msh_eq_recip u_recip (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (marker_q[2].valid),
      .in_power    (power_s2_q),
      .out_valid   (recip_valid),
      .out_zero    (recip_zero),
      .out_exponent(recip_exponent),
      .out_recip   (recip_value)
  );

  // CSI; the scale is a static setting, so a local copy costs nothing
  assign csi_scale_enable = csi_scale_q != csi_scale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csi_scale_q <= '0;
    end else if (csi_scale_enable) begin
      csi_scale_q <= csi_scale;
    end
  end

  always_ff @(posedge clk) begin
    if (marker_q[2].valid) begin
      csi_low_s3_q  <= power_s2_q[P_LOW_W-1:0] * csi_scale_q;
      csi_high_s3_q <= power_s2_q[POWER_W-1:P_LOW_W] * csi_scale_q;
    end
    if (marker_q[3].valid) begin
      csi_product_s4_q <= {
        (CSI_PRODUCT_W - P_LOW_W)'(csi_high_s3_q + CSI_PART_HIGH_W'(csi_low_s3_q >> P_LOW_W)),
        csi_low_s3_q[P_LOW_W-1:0]
      };
    end
    if (marker_q[4].valid) begin
      csi_q[CSI_STAGE] <= ((csi_product_s4_q >> CSI_SHIFT) > CSI_MAX) ? CSI_MAX[CSI_W-1:0]
          : CSI_W'(csi_product_s4_q >> CSI_SHIFT);
    end
    for (int stage = CSI_STAGE + 1; stage <= SHIFTED_STAGE; stage++) begin
      if (marker_q[stage-1].valid) begin
        csi_q[stage] <= csi_q[stage-1];
      end
    end
  end

  // Z * 2^11 = Y H* recip 2^-(16 + p - 11)
  always_ff @(posedge clk) begin
    if (recip_valid) begin
      part_re_s10_q          <= partial_products(z_re_q[RECIP_STAGE], recip_value);
      part_im_s10_q          <= partial_products(z_im_q[RECIP_STAGE], recip_value);
      zero_q[PART_STAGE]     <= recip_zero;
      exponent_q[PART_STAGE] <= recip_exponent;
    end
    if (marker_q[PART_STAGE].valid) begin
      half_re_s11_q          <= half_sums(part_re_s10_q);
      half_im_s11_q          <= half_sums(part_im_s10_q);
      zero_q[HALF_STAGE]     <= zero_q[PART_STAGE];
      exponent_q[HALF_STAGE] <= exponent_q[PART_STAGE];
    end
    if (marker_q[HALF_STAGE].valid) begin
      scaled_re_s12_q          <= whole_product(half_re_s11_q);
      scaled_im_s12_q          <= whole_product(half_im_s11_q);
      zero_q[SCALED_STAGE]     <= zero_q[HALF_STAGE];
      exponent_q[SCALED_STAGE] <= exponent_q[HALF_STAGE];
    end
    if (marker_q[SCALED_STAGE].valid) begin
      shifted_re_s13_q <= shift_and_test(scaled_re_s12_q, pre_shift);
      shifted_im_s13_q <= shift_and_test(scaled_im_s12_q, pre_shift);
      zero_q[SHIFTED_STAGE] <= zero_q[SCALED_STAGE];
    end
  end

  assign pre_shift = SHIFT_W'(SHIFT_BASE - 1) + SHIFT_W'(exponent_q[SCALED_STAGE]);

  always_ff @(posedge clk) begin
    if (marker_q[SHIFTED_STAGE].valid) begin
      out_data.reserved  <= '0;
      out_data.tag_valid <= meta_q[SHIFTED_STAGE].tag.frame_known;
      out_data.truncated <= 1'b0;
      out_data.tps       <= meta_q[SHIFTED_STAGE].flags.tps;
      out_data.continual <= meta_q[SHIFTED_STAGE].flags.continual;
      out_data.scattered <= meta_q[SHIFTED_STAGE].flags.scattered;
      out_data.index     <= AXIS_INDEX_W'(meta_q[SHIFTED_STAGE].index);
      out_data.csi       <= csi_q[SHIFTED_STAGE];
      out_data.re        <= zero_q[SHIFTED_STAGE] ? '0 : round_saturate(shifted_re_s13_q);
      out_data.im        <= zero_q[SHIFTED_STAGE] ? '0 : round_saturate(shifted_im_s13_q);
      out_last           <= meta_q[SHIFTED_STAGE].flags.last;
    end
  end

  assign out_valid = marker_q[STAGES].valid;
  assign out_start = marker_q[STAGES].start;
  assign out_end   = marker_q[STAGES].finish;
  assign out_tag   = meta_q[STAGES].tag;

  always_comb begin
    busy = 1'b0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      busy = busy || (marker_q[stage] != '0);
    end
  end

endmodule
