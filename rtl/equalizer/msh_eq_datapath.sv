// One-tap equalizer datapath. We form Y H* and |H|^2, take the reciprocal of |H|^2, and scale
// Z = Y H* / |H|^2 to 11 fraction bits with rounding and saturation, next to the CSI. Symbol
// start and end markers and the tag ride in the same pipeline, so beats and markers leave in order.

module msh_eq_datapath
  import msh_pkg::*;
  import msh_eq_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic           [15:0] csi_scale,
    input  msh_eq_in_t            in_data,
    input  logic                  in_valid,
    input  eq_tag_t               in_tag,
    input  logic                  in_start,
    input  logic                  in_end,
    output logic                  out_valid,
    output logic                  out_start,
    output logic                  out_end,
    output eq_tag_t               out_tag,
    output msh_axis_data_t        out_data,
    output logic                  out_last,
    output logic                  busy
);

  localparam int STAGES = 9;
  localparam int Z_W = 2 * CE_W + 1;
  localparam int ZR_W = Z_W + RECIP_W + 1;
  localparam int CSI_PRODUCT_W = POWER_W + 16;
  localparam int SHIFT_BASE = RECIP_FRAC_W - OUT_FRAC_W;
  localparam int SHIFT_W = $clog2(ZR_W);
  localparam logic signed [ZR_W-1:0] OUT_MAX = ZR_W'((1 << (OUT_IQ_W - 1)) - 1);
  localparam logic signed [ZR_W-1:0] OUT_MIN = -ZR_W'(1 << (OUT_IQ_W - 1));
  localparam logic [CSI_PRODUCT_W-1:0] CSI_MAX = CSI_PRODUCT_W'((1 << CSI_W) - 1);

  typedef struct packed {
    logic                 valid;
    logic                 start;
    logic                 finish;
    logic [CAR_IDX_W-1:0] index;
    msh_carrier_flags_t   flags;
    eq_tag_t              tag;
  } meta_t;

  meta_t                           meta_q           [1:STAGES];
  logic signed [       2*CE_W-1:0] h_rr_s1_q;
  logic signed [       2*CE_W-1:0] h_ii_s1_q;
  logic signed [       2*CE_W-1:0] yh_rr_s1_q;
  logic signed [       2*CE_W-1:0] yh_ii_s1_q;
  logic signed [       2*CE_W-1:0] yh_ir_s1_q;
  logic signed [       2*CE_W-1:0] yh_ri_s1_q;
  logic                            estimate_s1_q;
  logic        [      POWER_W-1:0] power_s2_q;
  logic signed [          Z_W-1:0] z_re_q           [     2:7];
  logic signed [          Z_W-1:0] z_im_q           [     2:7];
  logic        [CSI_PRODUCT_W-1:0] csi_product_s3_q;
  logic        [        CSI_W-1:0] csi_q            [     4:8];
  logic                            recip_valid;
  logic                            recip_zero;
  logic        [        EXP_W-1:0] recip_exponent;
  logic        [      RECIP_W-1:0] recip_value;
  logic                            zero_s8_q;
  logic        [        EXP_W-1:0] exponent_s8_q;
  logic signed [         ZR_W-1:0] scaled_re_s8_q;
  logic signed [         ZR_W-1:0] scaled_im_s8_q;
  logic        [      SHIFT_W-1:0] shift_s8;
  meta_t                           meta_in;

  function automatic logic signed [OUT_IQ_W-1:0] round_shift(input logic signed [ZR_W-1:0] value,
                                                             input logic [SHIFT_W-1:0] shift);
    logic signed [ZR_W-1:0] rounded;
    rounded = (value + (ZR_W'(1) <<< (shift - 1'b1))) >>> shift;
    if (rounded > OUT_MAX) return OUT_MAX[OUT_IQ_W-1:0];
    if (rounded < OUT_MIN) return OUT_MIN[OUT_IQ_W-1:0];
    return rounded[OUT_IQ_W-1:0];
  endfunction

  assign meta_in.valid  = in_valid;
  assign meta_in.start  = in_start;
  assign meta_in.finish = in_end;
  assign meta_in.index  = in_data.index;
  assign meta_in.flags  = in_data.flags;
  assign meta_in.tag    = in_tag;

  // Marker and metadata pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= STAGES; stage++) begin
        meta_q[stage] <= '0;
      end
    end else begin
      meta_q[1] <= meta_in;
      for (int stage = 2; stage <= STAGES; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (in_valid) begin
      h_rr_s1_q     <= in_data.chan.re * in_data.chan.re;
      h_ii_s1_q     <= in_data.chan.im * in_data.chan.im;
      yh_rr_s1_q    <= in_data.iq.re * in_data.chan.re;
      yh_ii_s1_q    <= in_data.iq.im * in_data.chan.im;
      yh_ir_s1_q    <= in_data.iq.im * in_data.chan.re;
      yh_ri_s1_q    <= in_data.iq.re * in_data.chan.im;
      estimate_s1_q <= in_data.valid_estimate;
    end
  end

  // A carrier without a valid estimate is sent with zero I/Q and CSI
  always_ff @(posedge clk) begin
    if (meta_q[1].valid) begin
      power_s2_q <= estimate_s1_q ? POWER_W'(h_rr_s1_q) + POWER_W'(h_ii_s1_q) : '0;
      z_re_q[2]  <= Z_W'(yh_rr_s1_q) + Z_W'(yh_ii_s1_q);
      z_im_q[2]  <= Z_W'(yh_ir_s1_q) - Z_W'(yh_ri_s1_q);
    end
    for (int stage = 3; stage <= 7; stage++) begin
      if (meta_q[stage-1].valid) begin
        z_re_q[stage] <= z_re_q[stage-1];
        z_im_q[stage] <= z_im_q[stage-1];
      end
    end
  end

  msh_eq_recip u_recip (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (meta_q[2].valid),
      .in_power    (power_s2_q),
      .out_valid   (recip_valid),
      .out_zero    (recip_zero),
      .out_exponent(recip_exponent),
      .out_recip   (recip_value)
  );

  // CSI
  always_ff @(posedge clk) begin
    if (meta_q[2].valid) begin
      csi_product_s3_q <= power_s2_q * csi_scale;
    end
    if (meta_q[3].valid) begin
      csi_q[4] <= ((csi_product_s3_q >> CSI_SHIFT) > CSI_MAX) ? CSI_MAX[CSI_W-1:0]
                                                              : CSI_W'(csi_product_s3_q >> CSI_SHIFT);
    end
    for (int stage = 5; stage <= 8; stage++) begin
      if (meta_q[stage-1].valid) begin
        csi_q[stage] <= csi_q[stage-1];
      end
    end
  end

  // Z * 2^11 = Y H* recip 2^-(16 + p - 11)
  always_ff @(posedge clk) begin
    if (recip_valid) begin
      scaled_re_s8_q <= z_re_q[7] * $signed({1'b0, recip_value});
      scaled_im_s8_q <= z_im_q[7] * $signed({1'b0, recip_value});
      zero_s8_q      <= recip_zero;
      exponent_s8_q  <= recip_exponent;
    end
  end

  assign shift_s8 = SHIFT_W'(SHIFT_BASE) + SHIFT_W'(exponent_s8_q);

  always_ff @(posedge clk) begin
    if (meta_q[8].valid) begin
      out_data.reserved  <= '0;
      out_data.tag_valid <= meta_q[8].tag.frame_known;
      out_data.truncated <= 1'b0;
      out_data.tps       <= meta_q[8].flags.tps;
      out_data.continual <= meta_q[8].flags.continual;
      out_data.scattered <= meta_q[8].flags.scattered;
      out_data.index     <= AXIS_INDEX_W'(meta_q[8].index);
      out_data.csi       <= csi_q[8];
      out_data.re        <= zero_s8_q ? '0 : round_shift(scaled_re_s8_q, shift_s8);
      out_data.im        <= zero_s8_q ? '0 : round_shift(scaled_im_s8_q, shift_s8);
      out_last           <= meta_q[8].flags.last;
    end
  end

  assign out_valid = meta_q[STAGES].valid;
  assign out_start = meta_q[STAGES].start;
  assign out_end   = meta_q[STAGES].finish;
  assign out_tag   = meta_q[STAGES].tag;

  always_comb begin
    busy = 1'b0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      busy = busy || meta_q[stage].valid || meta_q[stage].start || meta_q[stage].finish;
    end
  end

endmodule
