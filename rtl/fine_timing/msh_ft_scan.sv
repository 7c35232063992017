// CIR scan of the fine timing unit. We read the N/2-point inverse transform twice in delay order,
// starting at the top eighth of the bins, which stands for negative delays. The first pass finds
// the strongest path and the total energy, the second marks every bin at or above the threshold
// relative to the peak and sums the energy inside one guard length from the first path. A short
// shift-and-subtract loop then turns that energy into a fraction of the total.

module msh_ft_scan
  import msh_pkg::*;
  import msh_ft_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  msh_mode_e                      mode,
    input  msh_guard_e                     guard,
    input  logic          [          15:0] threshold,
    input  logic                           fft_ft_ready,
    input  logic          [ WIN_POS_W-1:0] fft_ft_win_pos,
    input  logic          [ BFP_EXP_W-1:0] fft_ft_exponent,
    output logic                           ft_fft_rd,
    output logic          [CIR_ADDR_W-1:0] ft_fft_addr,
    input  msh_fft_word_t                  fft_ft_data,
    input  logic                           fft_ft_valid,
    output logic                           ft_fft_done,
    output logic                           scan_valid,
    output msh_ft_scan_t                   scan_result,
    output logic                           scan_busy
);

  localparam int INDEX_W = CIR_ADDR_W;
  localparam int WINDOW_W = CIR_ADDR_W + 2;
  localparam int SQUARE_W = 2 * FFT_W - 1;
  localparam int DIVIDE_STEPS = FRACTION_W;
  localparam int STEP_W = $clog2(DIVIDE_STEPS + 1);

  typedef enum logic [1:0] {
    SCAN_IDLE,
    SCAN_PEAK,
    SCAN_PATH,
    SCAN_DIVIDE
  } scan_state_e;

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
  scan_state_e                    state_q;
  logic                           reading_q;
  logic                           read_pass_q;
  logic          [   INDEX_W-1:0] read_index_q;
  logic          [CIR_ADDR_W-1:0] read_address;

  // Receive side, one stage per register
  logic                           receive_pass_q;
  logic          [   INDEX_W-1:0] receive_index_q;
  logic                           valid_s1_q;
  logic                           pass_s1_q;
  logic                           last_s1_q;
  logic          [   INDEX_W-1:0] index_s1_q;
  msh_fft_word_t                  data_s1_q;
  logic signed   [     MAG_W-1:0] wide_re_s1;
  logic signed   [     MAG_W-1:0] wide_im_s1;
  logic                           valid_s2_q;
  logic                           pass_s2_q;
  logic                           last_s2_q;
  logic          [   INDEX_W-1:0] index_s2_q;
  logic          [  SQUARE_W-1:0] square_re_s2_q;
  logic          [  SQUARE_W-1:0] square_im_s2_q;
  logic                           valid_s3_q;
  logic                           pass_s3_q;
  logic                           last_s3_q;
  logic          [   INDEX_W-1:0] index_s3_q;
  logic          [     MAG_W-1:0] mag_s3_q;
  logic                           valid_s4_q;
  logic                           pass_s4_q;
  logic                           last_s4_q;
  logic          [   INDEX_W-1:0] index_s4_q;
  logic          [     MAG_W-1:0] mag_s4_q;

  // Peak pass
  logic          [     MAG_W-1:0] peak_q;
  logic          [   INDEX_W-1:0] peak_index_q;
  logic          [  ENERGY_W-1:0] energy_total_q;
  // The product's low 16 bits are the fraction dropped by the threshold scaling
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [    MAG_W+15:0] threshold_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     MAG_W-1:0] threshold_mag_q;

  // Path pass
  logic                           significant_s4;
  logic                           in_window_s4;
  logic                           found_q;
  logic          [   INDEX_W-1:0] first_path_index_q;
  logic          [   INDEX_W-1:0] last_path_index_q;
  logic          [  WINDOW_W-1:0] window_end_q;
  logic          [  ENERGY_W-1:0] energy_window_q;

  // Fraction
  logic          [  ENERGY_W-1:0] remainder_q;
  logic          [    ENERGY_W:0] remainder_shifted;
  logic          [FRACTION_W-1:0] fraction_q;
  logic          [    STEP_W-1:0] step_q;

  logic          [ WIN_POS_W-1:0] win_pos_q;
  logic          [ BFP_EXP_W-1:0] exponent_q;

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
      if (valid_s4_q && last_s4_q) begin
        state_q <= pass_s4_q ? SCAN_DIVIDE : SCAN_PATH;
      end else if ((state_q == SCAN_DIVIDE) && (step_q == STEP_W'(DIVIDE_STEPS))) begin
        state_q <= SCAN_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fft_ft_ready && (state_q == SCAN_IDLE)) begin
      win_pos_q  <= fft_ft_win_pos;
      exponent_q <= fft_ft_exponent;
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
      ft_fft_done <= fft_ft_valid && receive_pass_q && (receive_index_q == last_index);
    end
  end

  // Magnitude squared
  assign wide_re_s1 = MAG_W'(data_s1_q.re);
  assign wide_im_s1 = MAG_W'(data_s1_q.im);

  always_ff @(posedge clk) begin
    if (fft_ft_valid) begin
      data_s1_q  <= fft_ft_data;
      pass_s1_q  <= receive_pass_q;
      index_s1_q <= receive_index_q;
      last_s1_q  <= (receive_index_q == last_index);
    end
    if (valid_s1_q) begin
      square_re_s2_q <= SQUARE_W'(wide_re_s1 * wide_re_s1);
      square_im_s2_q <= SQUARE_W'(wide_im_s1 * wide_im_s1);
      pass_s2_q      <= pass_s1_q;
      index_s2_q     <= index_s1_q;
      last_s2_q      <= last_s1_q;
    end
    if (valid_s2_q) begin
      mag_s3_q   <= MAG_W'(square_re_s2_q) + MAG_W'(square_im_s2_q);
      pass_s3_q  <= pass_s2_q;
      index_s3_q <= index_s2_q;
      last_s3_q  <= last_s2_q;
    end
    if (valid_s3_q) begin
      mag_s4_q   <= mag_s3_q;
      pass_s4_q  <= pass_s3_q;
      index_s4_q <= index_s3_q;
      last_s4_q  <= last_s3_q;
    end
  end

  // Peak pass, and the threshold one clock after its last sample
  assign threshold_product = peak_q * threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q          <= '0;
      peak_index_q    <= '0;
      energy_total_q  <= '0;
      threshold_mag_q <= '0;
    end else if (fft_ft_ready && (state_q == SCAN_IDLE)) begin
      peak_q         <= '0;
      peak_index_q   <= '0;
      energy_total_q <= '0;
    end else begin
      if (valid_s3_q && !pass_s3_q) begin
        energy_total_q <= energy_total_q + ENERGY_W'(mag_s3_q);
        if (mag_s3_q > peak_q) begin
          peak_q       <= mag_s3_q;
          peak_index_q <= index_s3_q;
        end
      end
      if (state_q != SCAN_IDLE) begin
        threshold_mag_q <= threshold_product[MAG_W+15:16];
      end
    end
  end

  // Path pass
  assign significant_s4 = (mag_s4_q >= threshold_mag_q) && (mag_s4_q != '0);
  assign in_window_s4   = found_q ? (WINDOW_W'(index_s4_q) <= window_end_q) : significant_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q            <= 1'b0;
      first_path_index_q <= '0;
      last_path_index_q  <= '0;
      window_end_q       <= '0;
      energy_window_q    <= '0;
    end else if (fft_ft_ready && (state_q == SCAN_IDLE)) begin
      found_q            <= 1'b0;
      first_path_index_q <= '0;
      last_path_index_q  <= '0;
      window_end_q       <= '0;
      energy_window_q    <= '0;
    end else if (valid_s4_q && pass_s4_q) begin
      if (significant_s4 && !found_q) begin
        found_q            <= 1'b1;
        first_path_index_q <= index_s4_q;
        window_end_q       <= WINDOW_W'(index_s4_q) + guard_bins;
      end
      if (significant_s4) begin
        last_path_index_q <= index_s4_q;
      end
      if (in_window_s4) begin
        energy_window_q <= energy_window_q + ENERGY_W'(mag_s4_q);
      end
    end
  end

  // Energy fraction, floor(256 * window / total), all ones for an empty CIR
  assign remainder_shifted = {remainder_q, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_q <= '0;
      fraction_q  <= '0;
      step_q      <= '0;
    end else if (valid_s4_q && pass_s4_q && last_s4_q) begin
      remainder_q <= energy_window_q + (in_window_s4 ? ENERGY_W'(mag_s4_q) : '0);
      fraction_q  <= '0;
      step_q      <= '0;
    end else if ((state_q == SCAN_DIVIDE) && (step_q != STEP_W'(DIVIDE_STEPS))) begin
      step_q <= step_q + 1'b1;
      if (remainder_shifted >= {1'b0, energy_total_q}) begin
        remainder_q <= ENERGY_W'(remainder_shifted - {1'b0, energy_total_q});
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
