// CIR scan of the fine timing unit. We read the N/2-point inverse transform twice in delay order,
// starting at the top eighth of the bins, which stands for negative delays. The first pass finds
// the strongest path and the total energy, the second marks every bin at or above the threshold
// relative to the peak and sums the energy inside one guard length from the first path. A short
// shift-and-subtract loop then turns that energy into a fraction of the total. With two branches
// the scan reads both lanes at one address and scans the sum of their magnitudes, each aligned to
// the largest exponent among the lanes that contribute.

module msh_ft_scan
  import msh_pkg::*;
  import msh_ft_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  msh_mode_e                                        mode,
    input  msh_guard_e                                       guard,
    input  logic             [          15:0]                threshold,
    input  logic                                             fft_ft_ready,
    input  logic             [ WIN_POS_W-1:0]                fft_ft_win_pos,
    input  logic             [  ANTENNAS-1:0][BFP_EXP_W-1:0] fft_ft_exponent,
    input  msh_branch_mask_t                                 fft_ft_branches,
    output logic                                             ft_fft_rd,
    output logic             [CIR_ADDR_W-1:0]                ft_fft_addr,
    input  msh_fft_word_t    [  ANTENNAS-1:0]                fft_ft_data,
    input  logic                                             fft_ft_valid,
    output logic                                             ft_fft_done,
    output logic                                             scan_valid,
    output msh_ft_scan_t                                     scan_result,
    output logic                                             scan_busy
);

  localparam int INDEX_W = CIR_ADDR_W;
  localparam int WINDOW_W = CIR_ADDR_W + 2;
  localparam int SQUARE_W = 2 * FFT_W - 1;
  localparam int LANE_MAG_W = 2 * FFT_W;
  localparam int ALIGN_W = BFP_EXP_W + 1;
  localparam int DIVIDE_STEPS = FRACTION_W;
  localparam int STEP_W = $clog2(DIVIDE_STEPS + 1);
  localparam int LOW_W = ENERGY_W / 2;
  localparam int HIGH_W = ENERGY_W - LOW_W;
  localparam int THRESHOLD_W = 16;
  localparam int THRESHOLD_HALF_W = THRESHOLD_W / 2;
  localparam int PEAK_HALF_W = MAG_W / 2;
  localparam int PEAK_QUARTER_W = PEAK_HALF_W / 2;
  localparam int PEAK_QUARTERS = MAG_W / PEAK_QUARTER_W;
  localparam int BYTE_PRODUCT_W = PEAK_QUARTER_W + THRESHOLD_HALF_W;
  localparam int PARTIAL_W = PEAK_HALF_W + THRESHOLD_HALF_W;
  localparam int PRODUCT_HIGH_W = MAG_W + THRESHOLD_W - PARTIAL_W;
  // A peak bit above the four quarters, only in the two-branch build
  localparam int PEAK_TOP_W = MAG_W - PEAK_QUARTERS * PEAK_QUARTER_W;
  localparam int SETTLE = 2;
  localparam int DIFFERENCE_W = ENERGY_W + 2;
  localparam int DIFFERENCE_LOW_W = DIFFERENCE_W / 2;
  localparam int DIFFERENCE_HIGH_W = DIFFERENCE_W - DIFFERENCE_LOW_W;

  typedef enum logic [1:0] {
    SCAN_IDLE,
    SCAN_PEAK,
    SCAN_PATH,
    SCAN_DIVIDE
  } scan_state_e;

  typedef struct packed {
    logic               pass;
    logic               last;
    logic [INDEX_W-1:0] index;
    logic [MAG_W-1:0]   mag;
  } sample_t;

  // Mode geometry
  logic [CIR_ADDR_W-1:0] last_index;
  logic [CIR_ADDR_W-1:0] negative_bins;
  logic [  WINDOW_W-1:0] guard_bins;

  always_comb begin
    int unsigned size_log2;
    size_log2 = fft_log2(mode);
    if (size_log2 > MAX_FFT_LOG2) size_log2 = MAX_FFT_LOG2;
    last_index = CIR_ADDR_W'((1 << (size_log2 - 1)) - 1);
    negative_bins = CIR_ADDR_W'(1 << (size_log2 - 4));
    guard_bins = WINDOW_W'((3 << (size_log2 - 5 + int'(guard))) >> 1);
  end

  // Read side
  scan_state_e state_q;
  logic reading_q;
  logic read_pass_q;
  logic [INDEX_W-1:0] read_index_q;
  logic [CIR_ADDR_W-1:0] read_address;

  // Receive side, one stage per register
  logic receive_pass_q;
  logic [INDEX_W-1:0] receive_index_q;
  logic valid_s1_q;
  logic pass_s1_q;
  logic last_s1_q;
  logic [INDEX_W-1:0] index_s1_q;
  msh_fft_word_t [ANTENNAS-1:0] data_s1_q;
  logic signed [ANTENNAS-1:0][LANE_MAG_W-1:0] wide_re_s1;
  logic signed [ANTENNAS-1:0][LANE_MAG_W-1:0] wide_im_s1;
  logic valid_s2_q;
  logic pass_s2_q;
  logic last_s2_q;
  logic [INDEX_W-1:0] index_s2_q;
  logic [ANTENNAS-1:0][SQUARE_W-1:0] square_re_s2_q;
  logic [ANTENNAS-1:0][SQUARE_W-1:0] square_im_s2_q;
  logic [ANTENNAS-1:0][LANE_MAG_W-1:0] lane_mag_s2;
  logic [MAG_W-1:0] mag_s2;
  logic valid_s3_q;
  logic pass_s3_q;
  logic last_s3_q;
  logic [INDEX_W-1:0] index_s3_q;
  logic [MAG_W-1:0] mag_s3_q;
  logic valid_s4_q;
  logic valid_s5_q;
  logic valid_s6_q;
  logic valid_s7_q;
  logic valid_s8_q;
  sample_t sample_s4_q;
  sample_t sample_s5_q;
  sample_t sample_s6_q;
  sample_t sample_s7_q;
  sample_t sample_s8_q;
  logic significant_s8_q;

  // Peak pass
  logic [MAG_W-1:0] peak_q;
  logic [INDEX_W-1:0] peak_index_q;
  logic [LOW_W-1:0] total_low_q;
  logic [HIGH_W-1:0] total_high_q;
  logic total_carry_q;
  logic [LOW_W:0] total_low_sum;
  logic [ENERGY_W-1:0] energy_total;

  // Threshold
  logic [THRESHOLD_W-1:0] threshold_q;
  logic [BYTE_PRODUCT_W-1:0] byte_low_q[PEAK_QUARTERS];
  logic [BYTE_PRODUCT_W-1:0] byte_high_q[PEAK_QUARTERS];
  logic [PARTIAL_W-1:0] partial_ll_q;
  logic [PARTIAL_W-1:0] partial_lh_q;
  logic [PARTIAL_W-1:0] partial_hl_q;
  logic [PARTIAL_W-1:0] partial_hh_q;
  logic [PARTIAL_W+1:0] product_low_sum;
  // The low 16 bits of the product are the fraction dropped by the threshold scaling
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PARTIAL_W+1:0] product_low_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [THRESHOLD_HALF_W-1:0] partial_lh_top_q;
  logic [PEAK_HALF_W-1:0] partial_hl_top_q;
  logic [PARTIAL_W-1:0] partial_hh_s2_q;
  logic [PRODUCT_HIGH_W-1:0] product_high_q;
  logic [PRODUCT_HIGH_W-1:0] peak_top_product;
  logic [MAG_W-1:0] threshold_mag;

  // Path pass
  logic in_window_s8;
  logic found_q;
  logic [INDEX_W-1:0] first_path_index_q;
  logic [INDEX_W-1:0] last_path_index_q;
  logic [WINDOW_W-1:0] window_end_q;
  logic [LOW_W-1:0] window_low_q;
  logic [HIGH_W-1:0] window_high_q;
  logic window_carry_q;
  logic [LOW_W:0] window_low_sum;
  logic [SETTLE-1:0] window_settle_q;

  // Fraction
  logic [ENERGY_W-1:0] remainder_q;
  logic [ENERGY_W:0] remainder_shifted;
  logic [ENERGY_W+1:0] remainder_difference;
  logic [DIFFERENCE_W-1:0] divide_minuend;
  logic [DIFFERENCE_W-1:0] divide_subtrahend;
  logic [DIFFERENCE_LOW_W:0] difference_low;
  logic [DIFFERENCE_HIGH_W-1:0] difference_high_no_borrow;
  logic [DIFFERENCE_HIGH_W-1:0] difference_high_borrow;
  logic [FRACTION_W-1:0] fraction_q;
  logic [STEP_W-1:0] step_q;

  logic [WIN_POS_W-1:0] win_pos_q;
  logic [BFP_EXP_W-1:0] exponent_q;
  logic [BFP_EXP_W-1:0] exponent_max;
  msh_branch_mask_t contributing_q;
  logic [ANTENNAS-1:0][ALIGN_W-1:0] align_q;

  // Address generator: step i of a pass reads address (i + N/2 - N/16) mod N/2
  assign read_address = (read_index_q + last_index - negative_bins + 1'b1) & last_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= SCAN_IDLE;
      reading_q    <= 1'b0;
      read_pass_q  <= 1'b0;
      read_index_q <= '0;
      ft_fft_rd    <= 1'b0;
      ft_fft_addr  <= '0;
    end else begin
      ft_fft_rd <= reading_q;
      if (reading_q) begin
        ft_fft_addr <= read_address;
      end
      if (fft_ft_ready && (state_q == SCAN_IDLE)) begin
        state_q      <= SCAN_PEAK;
        reading_q    <= 1'b1;
        read_pass_q  <= 1'b0;
        read_index_q <= '0;
      end else if (reading_q) begin
        read_index_q <= read_index_q + 1'b1;
        if (read_index_q == last_index) begin
          read_index_q <= '0;
          read_pass_q  <= 1'b1;
          reading_q    <= !read_pass_q;
        end
      end
      if (valid_s8_q && sample_s8_q.last && !sample_s8_q.pass) begin
        state_q <= SCAN_PATH;
      end else if (window_settle_q[SETTLE-1]) begin
        state_q <= SCAN_DIVIDE;
      end else if ((state_q == SCAN_DIVIDE) && (step_q == STEP_W'(DIVIDE_STEPS))) begin
        state_q <= SCAN_IDLE;
      end
    end
  end

  // Largest exponent among the contributing lanes, and each lane's shift to it
  always_comb begin
    exponent_max = fft_ft_exponent[0];
    if (ANTENNAS > 1) begin
      exponent_max = '0;
      for (int branch = 0; branch < ANTENNAS; branch++) begin
        if (fft_ft_branches[branch] && fft_ft_exponent[branch] > exponent_max) begin
          exponent_max = fft_ft_exponent[branch];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fft_ft_ready && (state_q == SCAN_IDLE)) begin
      win_pos_q   <= fft_ft_win_pos;
      exponent_q  <= exponent_max;
      threshold_q <= threshold;
      for (int branch = 0; branch < ANTENNAS; branch++) begin
        contributing_q[branch] <= (ANTENNAS == 1) || fft_ft_branches[branch];
        align_q[branch] <= {exponent_max - fft_ft_exponent[branch], 1'b0};
      end
    end
  end

  // Returned samples arrive in read order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_pass_q  <= 1'b0;
      receive_index_q <= '0;
      valid_s1_q      <= 1'b0;
      valid_s2_q      <= 1'b0;
      valid_s3_q      <= 1'b0;
      valid_s4_q      <= 1'b0;
      valid_s5_q      <= 1'b0;
      valid_s6_q      <= 1'b0;
      valid_s7_q      <= 1'b0;
      valid_s8_q      <= 1'b0;
      ft_fft_done     <= 1'b0;
    end else begin
      if (fft_ft_ready && (state_q == SCAN_IDLE)) begin
        receive_pass_q  <= 1'b0;
        receive_index_q <= '0;
      end else if (fft_ft_valid) begin
        receive_index_q <= receive_index_q + 1'b1;
        if (receive_index_q == last_index) begin
          receive_index_q <= '0;
          receive_pass_q  <= 1'b1;
        end
      end
      valid_s1_q  <= fft_ft_valid;
      valid_s2_q  <= valid_s1_q;
      valid_s3_q  <= valid_s2_q;
      valid_s4_q  <= valid_s3_q;
      valid_s5_q  <= valid_s4_q;
      valid_s6_q  <= valid_s5_q;
      valid_s7_q  <= valid_s6_q;
      valid_s8_q  <= valid_s7_q;
      ft_fft_done <= fft_ft_valid && receive_pass_q && (receive_index_q == last_index);
    end
  end

  // Magnitude squared, lanes aligned to the largest exponent and summed
  always_comb begin
    mag_s2 = '0;
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      wide_re_s1[branch] = LANE_MAG_W'(data_s1_q[branch].re);
      wide_im_s1[branch] = LANE_MAG_W'(data_s1_q[branch].im);
      lane_mag_s2[branch] = LANE_MAG_W'(square_re_s2_q[branch])
          + LANE_MAG_W'(square_im_s2_q[branch]);
      if (ANTENNAS == 1) begin
        mag_s2 = MAG_W'(lane_mag_s2[branch]);
      end else if (contributing_q[branch]) begin
        mag_s2 = mag_s2 + MAG_W'(lane_mag_s2[branch] >> align_q[branch]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fft_ft_valid) begin
      data_s1_q  <= fft_ft_data;
      pass_s1_q  <= receive_pass_q;
      index_s1_q <= receive_index_q;
      last_s1_q  <= (receive_index_q == last_index);
    end
    if (valid_s1_q) begin
      for (int branch = 0; branch < ANTENNAS; branch++) begin
        square_re_s2_q[branch] <= SQUARE_W'(wide_re_s1[branch] * wide_re_s1[branch]);
        square_im_s2_q[branch] <= SQUARE_W'(wide_im_s1[branch] * wide_im_s1[branch]);
      end
      pass_s2_q  <= pass_s1_q;
      index_s2_q <= index_s1_q;
      last_s2_q  <= last_s1_q;
    end
    if (valid_s2_q) begin
      mag_s3_q   <= mag_s2;
      pass_s3_q  <= pass_s2_q;
      index_s3_q <= index_s2_q;
      last_s3_q  <= last_s2_q;
    end
  end

  // The path pass waits here for the threshold product
  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      sample_s4_q <= '{pass: pass_s3_q, last: last_s3_q, index: index_s3_q, mag: mag_s3_q};
    end
    if (valid_s4_q) begin
      sample_s5_q <= sample_s4_q;
    end
    if (valid_s5_q) begin
      sample_s6_q <= sample_s5_q;
    end
    if (valid_s6_q) begin
      sample_s7_q <= sample_s6_q;
    end
    if (valid_s7_q) begin
      sample_s8_q      <= sample_s7_q;
      significant_s8_q <= (sample_s7_q.mag >= threshold_mag) && (sample_s7_q.mag != '0);
    end
  end

  // Peak pass, total energy in two halves with the carry one clock behind
  assign total_low_sum = {1'b0, total_low_q} + (LOW_W + 1)'(mag_s3_q[LOW_W-1:0]);
  assign energy_total  = {total_high_q, total_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q        <= '0;
      peak_index_q  <= '0;
      total_low_q   <= '0;
      total_high_q  <= '0;
      total_carry_q <= 1'b0;
    end else if (fft_ft_ready && (state_q == SCAN_IDLE)) begin
      peak_q        <= '0;
      peak_index_q  <= '0;
      total_low_q   <= '0;
      total_high_q  <= '0;
      total_carry_q <= 1'b0;
    end else if (valid_s3_q && !pass_s3_q) begin
      total_low_q   <= total_low_sum[LOW_W-1:0];
      total_carry_q <= total_low_sum[LOW_W];
      total_high_q  <= total_high_q + HIGH_W'(mag_s3_q[MAG_W-1:LOW_W]) + HIGH_W'(total_carry_q);
      if (mag_s3_q > peak_q) begin
        peak_q       <= mag_s3_q;
        peak_index_q <= index_s3_q;
      end
    end else if (total_carry_q) begin
      total_carry_q <= 1'b0;
      total_high_q  <= total_high_q + 1'b1;
    end
  end

  // Threshold relative to the peak: products of the peak bytes with each threshold half, then the
  // four partial products of the halves, then the low product bits with their carries, then the
  // high bits
  assign product_low_sum = (PARTIAL_W + 2)'(partial_ll_q)
      + (PARTIAL_W + 2)'({partial_lh_q[PARTIAL_W-THRESHOLD_HALF_W-1:0], THRESHOLD_HALF_W'(0)})
      + (PARTIAL_W + 2)'({partial_hl_q[PARTIAL_W-PEAK_HALF_W-1:0], PEAK_HALF_W'(0)});
  assign threshold_mag = {product_high_q, product_low_q[PARTIAL_W-1:THRESHOLD_W]};

  // The top peak bit of a two-lane profile, which is stable before the path pass reads the
  // threshold
  if (PEAK_TOP_W > 0) begin : g_peak_top
    assign peak_top_product = peak_q[MAG_W-1] ?
        PRODUCT_HIGH_W'(threshold_q) << (PEAK_QUARTERS * PEAK_QUARTER_W - PARTIAL_W) : '0;
  end else begin : g_no_peak_top
    assign peak_top_product = '0;
  end

  always_ff @(posedge clk) begin
    if (state_q != SCAN_IDLE) begin
      for (int quarter = 0; quarter < PEAK_QUARTERS; quarter++) begin
        byte_low_q[quarter] <= peak_q[quarter*PEAK_QUARTER_W+:PEAK_QUARTER_W]
            * threshold_q[THRESHOLD_HALF_W-1:0];
        byte_high_q[quarter] <= peak_q[quarter*PEAK_QUARTER_W+:PEAK_QUARTER_W]
            * threshold_q[THRESHOLD_W-1:THRESHOLD_HALF_W];
      end
      partial_ll_q <= PARTIAL_W'(byte_low_q[0]) + PARTIAL_W'({byte_low_q[1], PEAK_QUARTER_W'(0)});
      partial_lh_q <= PARTIAL_W'(byte_high_q[0]) + PARTIAL_W'({byte_high_q[1], PEAK_QUARTER_W'(0)});
      partial_hl_q <= PARTIAL_W'(byte_low_q[2]) + PARTIAL_W'({byte_low_q[3], PEAK_QUARTER_W'(0)});
      partial_hh_q <= PARTIAL_W'(byte_high_q[2]) + PARTIAL_W'({byte_high_q[3], PEAK_QUARTER_W'(0)});
      product_low_q <= product_low_sum;
      partial_lh_top_q <= partial_lh_q[PARTIAL_W-1:PARTIAL_W-THRESHOLD_HALF_W];
      partial_hl_top_q <= partial_hl_q[PARTIAL_W-1:PARTIAL_W-PEAK_HALF_W];
      partial_hh_s2_q <= partial_hh_q;
      product_high_q   <= PRODUCT_HIGH_W'(partial_hh_s2_q) + PRODUCT_HIGH_W'(partial_hl_top_q)
          + PRODUCT_HIGH_W'(partial_lh_top_q)
          + PRODUCT_HIGH_W'(product_low_q[PARTIAL_W+1:PARTIAL_W]) + peak_top_product;
    end
  end

  // Path pass, window energy in two halves like the total
  assign in_window_s8 = found_q ? (WINDOW_W'(sample_s8_q.index) <= window_end_q) : significant_s8_q;
  assign window_low_sum = {1'b0, window_low_q} + (LOW_W + 1)'(sample_s8_q.mag[LOW_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q            <= 1'b0;
      first_path_index_q <= '0;
      last_path_index_q  <= '0;
      window_end_q       <= '0;
      window_low_q       <= '0;
      window_high_q      <= '0;
      window_carry_q     <= 1'b0;
    end else if (fft_ft_ready && (state_q == SCAN_IDLE)) begin
      found_q            <= 1'b0;
      first_path_index_q <= '0;
      last_path_index_q  <= '0;
      window_end_q       <= '0;
      window_low_q       <= '0;
      window_high_q      <= '0;
      window_carry_q     <= 1'b0;
    end else if (valid_s8_q && sample_s8_q.pass) begin
      if (significant_s8_q && !found_q) begin
        found_q            <= 1'b1;
        first_path_index_q <= sample_s8_q.index;
        window_end_q       <= WINDOW_W'(sample_s8_q.index) + guard_bins;
      end
      if (significant_s8_q) begin
        last_path_index_q <= sample_s8_q.index;
      end
      if (in_window_s8) begin
        window_low_q <= window_low_sum[LOW_W-1:0];
        window_carry_q <= window_low_sum[LOW_W];
        window_high_q  <= window_high_q + HIGH_W'(sample_s8_q.mag[MAG_W-1:LOW_W])
            + HIGH_W'(window_carry_q);
      end else if (window_carry_q) begin
        window_carry_q <= 1'b0;
        window_high_q  <= window_high_q + 1'b1;
      end
    end else if (window_carry_q) begin
      window_carry_q <= 1'b0;
      window_high_q  <= window_high_q + 1'b1;
    end
  end

  // The last carry lands one clock after the last sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_settle_q <= '0;
    end else begin
      window_settle_q <= {
        window_settle_q[SETTLE-2:0], valid_s8_q && sample_s8_q.pass && sample_s8_q.last
      };
    end
  end

  // Energy fraction, floor(256 * window / total), all ones for an empty CIR
  assign remainder_shifted = {remainder_q, 1'b0};

  // Carry-select subtraction, both upper halves computed beside the lower one
  assign divide_minuend = {1'b0, remainder_shifted};
  assign divide_subtrahend = {2'b0, energy_total};
  assign difference_low = {1'b0, divide_minuend[DIFFERENCE_LOW_W-1:0]}
      - {1'b0, divide_subtrahend[DIFFERENCE_LOW_W-1:0]};
  assign difference_high_no_borrow = divide_minuend[DIFFERENCE_W-1:DIFFERENCE_LOW_W]
      - divide_subtrahend[DIFFERENCE_W-1:DIFFERENCE_LOW_W];
  assign difference_high_borrow = divide_minuend[DIFFERENCE_W-1:DIFFERENCE_LOW_W]
      + ~divide_subtrahend[DIFFERENCE_W-1:DIFFERENCE_LOW_W];
  assign remainder_difference = {
    difference_low[DIFFERENCE_LOW_W] ? difference_high_borrow : difference_high_no_borrow,
    difference_low[DIFFERENCE_LOW_W-1:0]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_q <= '0;
      fraction_q  <= '0;
      step_q      <= '0;
    end else if (window_settle_q[SETTLE-1]) begin
      remainder_q <= {window_high_q, window_low_q};
      fraction_q  <= '0;
      step_q      <= '0;
    end else if ((state_q == SCAN_DIVIDE) && (step_q != STEP_W'(DIVIDE_STEPS))) begin
      step_q <= step_q + 1'b1;
      if (!remainder_difference[ENERGY_W+1]) begin
        remainder_q <= ENERGY_W'(remainder_difference);
        fraction_q  <= {fraction_q[FRACTION_W-2:0], 1'b1};
      end else begin
        remainder_q <= ENERGY_W'(remainder_shifted);
        fraction_q  <= {fraction_q[FRACTION_W-2:0], 1'b0};
      end
    end
  end

  // Result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid  <= 1'b0;
      scan_result <= '0;
    end else begin
      scan_valid <= (state_q == SCAN_DIVIDE) && (step_q == STEP_W'(DIVIDE_STEPS));
      if ((state_q == SCAN_DIVIDE) && (step_q == STEP_W'(DIVIDE_STEPS))) begin
        scan_result <= '{
            found: found_q,
            peak_bin: CIR_BIN_W'(peak_index_q) - CIR_BIN_W'(negative_bins),
            first_bin: CIR_BIN_W'(first_path_index_q) - CIR_BIN_W'(negative_bins),
            last_bin: CIR_BIN_W'(last_path_index_q) - CIR_BIN_W'(negative_bins),
            energy_fraction: fraction_q,
            win_pos: win_pos_q,
            exponent: exponent_q
        };
      end
    end
  end

  assign scan_busy = (state_q != SCAN_IDLE);

endmodule
