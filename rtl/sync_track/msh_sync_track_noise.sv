// Noise and pilot sums of one branch. During a measured walk each continual-pilot product
// d = y y'* of the branch is turned back by the window move, as the loop turns the summed ones,
// and kept by list position with its bin, while |y|^2 and |y'|^2 are summed. Once the loop has the
// symbol's common phase step e and slope s, one pass removes psi = e + floor(2 s b / N) from each
// product and gives n = max(0, sum(|y|^2 + |y'|^2) - 2 sum Re(d e^-j2 pi psi)) and p = sum |y|^2.

module msh_sync_track_noise
  import msh_pkg::*;
#(
    parameter int PRODUCT_W = 17,
    parameter int SUM_W = 34
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        noise_clear,
    // pilot terms of a measured walk
    input  logic                        term_valid,
    input  logic signed [PRODUCT_W-1:0] term_re,
    input  logic signed [PRODUCT_W-1:0] term_im,
    input  logic        [PRODUCT_W-1:0] term_power,
    input  logic        [PRODUCT_W-1:0] term_previous_power,
    input  logic signed [      BIN_W:0] term_bin,
    input  logic signed [WIN_POS_W-1:0] term_move,
    input  logic        [          3:0] term_fft_log2,
    // phase removal pass
    input  logic                        pass_start,
    input  logic signed [  PHASE_W-1:0] pass_phase,
    input  logic signed [  PHASE_W-1:0] pass_slope,
    output logic                        noise_valid,
    output logic        [    SUM_W-1:0] noise_sum,
    output logic        [    SUM_W-1:0] noise_pilot
);

  localparam int WORD_W = 2 * PRODUCT_W + BIN_W + 1;
  localparam int SLOPE_PRODUCT_W = PHASE_W + BIN_W + 1;
  localparam int SINCOS_W = 16;
  localparam int TERM_W = PRODUCT_W + SINCOS_W;
  localparam int ROTATE_W = TERM_W + 1;
  localparam int SINCOS_DELAY = msh_common_pkg::SINCOS_LATENCY;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re;
    logic signed [PRODUCT_W-1:0] im;
    logic signed [BIN_W:0]       bin;
  } word_t;

  logic rotated_valid;
  logic signed [PRODUCT_W-1:0] rotated_re;
  logic signed [PRODUCT_W-1:0] rotated_im;
  logic [BIN_W:0] rotated_bin;
  logic [CP_MAP_ADDR_W:0] write_count_q;
  logic [CP_MAP_ADDR_W:0] read_count_q;
  logic [SUM_W-1:0] both_power_q;
  logic [SUM_W-1:0] pilot_power_q;
  logic [SUM_W-1:0] pass_both_q;
  logic [SUM_W-1:0] pass_pilot_q;

  logic reading_q;
  logic signed [PHASE_W-1:0] phase_q;
  logic signed [PHASE_W-1:0] slope_q;
  logic [3:0] fft_log2_q;
  logic ram_en;
  logic [CP_MAP_ADDR_W-1:0] ram_addr;
  word_t ram_rdata;
  logic read_valid_q;
  logic data_valid_q;
  word_t data_q;
  logic slope_valid_q;
  logic signed [SLOPE_PRODUCT_W-1:0] slope_product_q;
  logic signed [PRODUCT_W-1:0] slope_re_q;
  logic signed [PRODUCT_W-1:0] slope_im_q;
  logic phase_valid_q;
  logic [PHASE_W-1:0] pilot_phase_q;
  logic signed [PRODUCT_W-1:0] phase_re_q;
  logic signed [PRODUCT_W-1:0] phase_im_q;
  logic signed [SINCOS_DELAY-1:0][PRODUCT_W-1:0] wait_re_q;
  logic signed [SINCOS_DELAY-1:0][PRODUCT_W-1:0] wait_im_q;
  logic sincos_valid;
  logic signed [SINCOS_W-1:0] sincos_sin;
  logic signed [SINCOS_W-1:0] sincos_cos;
  logic multiply_valid_q;
  logic signed [TERM_W-1:0] real_cos_q;
  logic signed [TERM_W-1:0] imag_sin_q;
  logic signed [ROTATE_W-1:0] rotated_sum;
  logic term_valid_q;
  logic signed [ROTATE_W-15-1:0] term_q;
  logic signed [SUM_W+1:0] real_sum_q;
  logic closing_q;
  logic [3:0] drain_q;
  logic signed [SUM_W+2:0] noise_wide;

  // Move back-rotation, as in the loop
  msh_rotator #(
      .DATA_W(PRODUCT_W),
      .TAG_W (BIN_W + 1)
  ) u_move_rotator (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (term_valid),
      .in_re      (term_re),
      .in_im      (term_im),
      .in_bin     (term_bin),
      .in_delta   (term_move),
      .in_fft_log2(term_fft_log2),
      .in_tag     (term_bin),
      .out_valid  (rotated_valid),
      .out_re     (rotated_re),
      .out_im     (rotated_im),
      .out_tag    (rotated_bin)
  );

  // Powers of the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      both_power_q  <= '0;
      pilot_power_q <= '0;
    end else if (noise_clear) begin
      both_power_q  <= '0;
      pilot_power_q <= '0;
    end else if (term_valid) begin
      both_power_q  <= both_power_q + SUM_W'(term_power) + SUM_W'(term_previous_power);
      pilot_power_q <= pilot_power_q + SUM_W'(term_power);
    end
  end

  // Product buffer by list position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q <= '0;
      read_count_q <= '0;
      reading_q <= 1'b0;
    end else if (noise_clear) begin
      write_count_q <= '0;
      read_count_q <= '0;
      reading_q <= 1'b0;
    end else begin
      if (rotated_valid && !write_count_q[CP_MAP_ADDR_W]) begin
        write_count_q <= write_count_q + 1'b1;
      end
      if (pass_start) begin
        reading_q <= write_count_q != '0;
        read_count_q <= '0;
      end else if (reading_q) begin
        read_count_q <= read_count_q + 1'b1;
        reading_q <= read_count_q + 1'b1 != write_count_q;
      end
    end
  end

  assign ram_en   = (rotated_valid && !write_count_q[CP_MAP_ADDR_W]) || reading_q;
  assign ram_addr = reading_q ? read_count_q[CP_MAP_ADDR_W-1:0] : write_count_q[CP_MAP_ADDR_W-1:0];

  msh_ram_sp #(
      .DEPTH(CP_MAP_DEPTH),
      .WIDTH(WORD_W)
  ) u_products (
      .clk  (clk),
      .en   (ram_en),
      .we   (!reading_q),
      .addr (ram_addr),
      .wdata({rotated_re, rotated_im, rotated_bin}),
      .rdata(ram_rdata)
  );

  // Phase removal pass
  always_ff @(posedge clk) begin
    if (pass_start) begin
      phase_q <= pass_phase;
      slope_q <= pass_slope;
      fft_log2_q <= term_fft_log2;
    end
    if (read_valid_q) begin
      data_q <= ram_rdata;
    end
    if (data_valid_q) begin
      slope_product_q <= slope_q * data_q.bin;
      slope_re_q <= data_q.re;
      slope_im_q <= data_q.im;
    end
    if (slope_valid_q) begin
      // 2 s b / N rounded down, added to the common step modulo one turn
      pilot_phase_q <= PHASE_W'(phase_q) + PHASE_W'(slope_product_q >>> (fft_log2_q - 1'b1));
      phase_re_q <= slope_re_q;
      phase_im_q <= slope_im_q;
    end
    wait_re_q <= {wait_re_q[SINCOS_DELAY-2:0], phase_re_q};
    wait_im_q <= {wait_im_q[SINCOS_DELAY-2:0], phase_im_q};
    if (sincos_valid) begin
      real_cos_q <= signed'(wait_re_q[SINCOS_DELAY-1]) * sincos_cos;
      imag_sin_q <= signed'(wait_im_q[SINCOS_DELAY-1]) * sincos_sin;
    end
    if (multiply_valid_q) begin
      term_q <= (ROTATE_W - 15)'((rotated_sum + ROTATE_W'(1 << 14)) >>> 15);
    end
  end

  assign rotated_sum = ROTATE_W'(real_cos_q) + ROTATE_W'(imag_sin_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
      slope_valid_q <= 1'b0;
      phase_valid_q <= 1'b0;
      multiply_valid_q <= 1'b0;
      term_valid_q <= 1'b0;
    end else begin
      read_valid_q <= reading_q && !noise_clear;
      data_valid_q <= read_valid_q;
      slope_valid_q <= data_valid_q;
      phase_valid_q <= slope_valid_q;
      multiply_valid_q <= sincos_valid;
      term_valid_q <= multiply_valid_q;
    end
  end

  msh_sincos #(
      .PHASE_W(PHASE_W),
      .OUT_W  (SINCOS_W)
  ) u_sincos (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (phase_valid_q),
      .in_phase (pilot_phase_q),
      .out_valid(sincos_valid),
      .out_sin  (sincos_sin),
      .out_cos  (sincos_cos)
  );

  // Sum of the turned products, closed once the pass has drained
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      real_sum_q <= '0;
      closing_q <= 1'b0;
      drain_q <= '0;
      pass_both_q <= '0;
      pass_pilot_q <= '0;
      noise_valid <= 1'b0;
      noise_sum <= '0;
      noise_pilot <= '0;
    end else begin
      noise_valid <= 1'b0;
      // A pass cut short by the next walk gives no sums
      if (noise_clear) begin
        closing_q <= 1'b0;
      end else if (pass_start) begin
        real_sum_q <= '0;
        closing_q <= 1'b1;
        drain_q <= '0;
        pass_both_q <= both_power_q;
        pass_pilot_q <= pilot_power_q;
      end else if (term_valid_q) begin
        real_sum_q <= real_sum_q + (SUM_W + 2)'(term_q);
      end
      if (closing_q && !pass_start && !noise_clear) begin
        if (reading_q || read_valid_q || data_valid_q || slope_valid_q || phase_valid_q
            || multiply_valid_q || term_valid_q) begin
          drain_q <= '0;
        end else if (drain_q == 4'(SINCOS_DELAY + 1)) begin
          closing_q   <= 1'b0;
          noise_valid <= 1'b1;
          noise_sum   <= noise_wide[SUM_W+2] ? '0 : SUM_W'(noise_wide);
          noise_pilot <= pass_pilot_q;
        end else begin
          drain_q <= drain_q + 1'b1;
        end
      end
    end
  end

  assign noise_wide = (SUM_W + 3)'(pass_both_q) - ((SUM_W + 3)'(real_sum_q) <<< 1);

endmodule
