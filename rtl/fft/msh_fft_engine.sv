// Pass sequencer and datapath of the FFT: one radix-4 butterfly per clock, read from four
// sub-banks of the source bank and written to the same addresses of the destination bank.
// A pass issues N/4 butterflies and then drains its pipeline, and the largest output of the
// pass chooses the block floating point shift of the next one. The inverse transform swaps I and
// Q as the first pass reads and as the last pass writes, and may read unwritten bins as zero.
// In the two-branch build every branch has its own datapath, shift and exponent behind the one
// address and twiddle sequence, and the datapath runs on the branch's clock.

module msh_fft_engine
  import msh_pkg::*;
  import msh_fft_pkg::*;
(
    input  logic                                           clk,
    input  logic           [  ANTENNAS-1:0]                clk_branch,
    input  logic                                           rst_n,
    input  logic                                           start,
    input  logic                                           abort,
    input  logic                                           inverse,
    input  logic           [    LOG2_W-1:0]                log2n,
    input  logic           [  ANTENNAS-1:0][   BITS_W-1:0] first_bits,
    input  logic                                           mask_enable,
    input  logic                                           mask_all,
    input  logic           [FFT_ADDR_W-1:0]                mask_limit,
    output logic                                           rd_en,
    output msh_fft_local_t                                 rd_addr    [SUB_BANKS],
    input  msh_fft_word_t                                  rd_data    [ ANTENNAS][SUB_BANKS],
    output logic                                           wr_en,
    output msh_fft_local_t                                 wr_addr    [SUB_BANKS],
    output msh_fft_word_t                                  wr_data    [ ANTENNAS][SUB_BANKS],
    output logic                                           pass_done,
    output logic                                           job_done,
    output logic           [  ANTENNAS-1:0][BFP_EXP_W-1:0] exponent
);

  localparam int DELAY = 8;
  localparam int BUTTERFLY_LATENCY = 4;
  localparam int PASS_W = 3;
  localparam int POSITION_W = 4;

  typedef enum logic [1:0] {
    ENGINE_IDLE  = 2'd0,
    ENGINE_ISSUE = 2'd1,
    ENGINE_DRAIN = 2'd2,
    ENGINE_NEXT  = 2'd3
  } engine_state_e;

  typedef struct packed {
    msh_fft_local_t [SUB_BANKS-1:0]    local_address;
    msh_fft_sub_bank_t [SUB_BANKS-1:0] lane_bank;
    logic [SUB_BANKS-1:0]              lane_zero;
    logic [SUB_BANKS-1:0][ANGLE_W-1:0] angle;
  } butterfly_t;

  engine_state_e                                   state_q;
  logic          [    PASS_W-1:0]                  pass_q;
  logic          [    PASS_W-1:0]                  last_pass_index;
  logic          [POSITION_W-1:0]                  position_q;
  logic                                            radix2_q;
  logic                                            first_pass_q;
  logic                                            last_pass_q;
  logic                                            inverse_q;
  logic          [    LOG2_W-1:0]                  log2n_q;
  logic          [  ANTENNAS-1:0][    SHIFT_W-1:0] shift_q;
  logic          [   LOCAL_W-1:0]                  counter_q;
  logic          [   LOCAL_W-1:0]                  last_count;
  logic          [  ANTENNAS-1:0][MAGNITUDE_W-1:0] magnitude_q;
  logic                                            mask_enable_q;
  logic                                            mask_all_q;
  logic          [FFT_ADDR_W-1:0]                  mask_limit_q;

  logic                                            issue;
  logic                                            pipe_empty;
  logic                                            pass_end;
  logic          [POSITION_W-1:0]                  next_position;
  logic                                            next_radix2;
  logic          [  ANTENNAS-1:0][    SHIFT_W-1:0] next_shift;
  butterfly_t                                      butterfly;
  logic          [FFT_ADDR_W-1:0]                  lane_address    [SUB_BANKS];
  logic          [   LOCAL_W-1:0]                  twiddle_step;

  logic          [       DELAY:1]                  valid_q;
  butterfly_t                                      stage_q         [  1:DELAY];
  logic signed   [ TWIDDLE_W-1:0]                  twiddle_re      [SUB_BANKS];
  logic signed   [ TWIDDLE_W-1:0]                  twiddle_im      [SUB_BANKS];
  logic                                            out_valid;
  // Only the one-branch build reads its lane's valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            out_valid_branch[ ANTENNAS];
  /* verilator lint_on UNUSEDSIGNAL */
  msh_fft_word_t                                   out_data        [ ANTENNAS] [SUB_BANKS];

  // Shift that keeps the worst-case growth of a pass inside FFT_W bits
  function automatic logic [SHIFT_W-1:0] pass_shift(
      input logic [BITS_W-1:0] bits, input logic radix2, input logic [POSITION_W-1:0] position);
    int growth;
    int shift;
    growth = radix2 ? 1 : ((position == '0) ? 2 : 3);
    shift  = int'(bits) + growth - (FFT_W - 1);
    return (shift > 0) ? SHIFT_W'(shift) : '0;
  endfunction

  assign issue = (state_q == ENGINE_ISSUE);
  assign pipe_empty = (valid_q == '0) && !out_valid && !wr_en;
  assign pass_end = (state_q == ENGINE_DRAIN) && pipe_empty;
  assign last_count = LOCAL_W'((1 << (log2n_q - 2)) - 1);
  assign last_pass_index = PASS_W'(((log2n_q + 1'b1) >> 1) - 1'b1);

  // Geometry of the following pass
  always_comb begin
    next_radix2   = log2n_q[0] && (pass_q + 1'b1 == last_pass_index);
    next_position = next_radix2 ? '0 : position_q - POSITION_W'(2);
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      next_shift[branch] =
          pass_shift(significant_bits(magnitude_q[branch]), next_radix2, next_position);
    end
  end

  // Pass control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ENGINE_IDLE;
      pass_q        <= '0;
      position_q    <= '0;
      radix2_q      <= 1'b0;
      first_pass_q  <= 1'b0;
      last_pass_q   <= 1'b0;
      inverse_q     <= 1'b0;
      log2n_q       <= LOG2_W'(MIN_LOG2);
      shift_q       <= '0;
      exponent      <= '0;
      counter_q     <= '0;
      mask_enable_q <= 1'b0;
      mask_all_q    <= 1'b0;
      mask_limit_q  <= '0;
      pass_done     <= 1'b0;
      job_done      <= 1'b0;
    end else if (abort) begin
      state_q   <= ENGINE_IDLE;
      pass_done <= 1'b0;
      job_done  <= 1'b0;
    end else begin
      pass_done <= 1'b0;
      job_done  <= 1'b0;
      unique case (state_q)
        ENGINE_IDLE: begin
          if (start) begin
            state_q      <= ENGINE_ISSUE;
            pass_q       <= '0;
            position_q   <= POSITION_W'(log2n - 2);
            radix2_q     <= 1'b0;
            first_pass_q <= 1'b1;
            last_pass_q  <= 1'b0;
            inverse_q    <= inverse;
            log2n_q      <= log2n;
            for (int branch = 0; branch < ANTENNAS; branch++) begin
              shift_q[branch] <= pass_shift(first_bits[branch], 1'b0, POSITION_W'(log2n - 2));
              exponent[branch] <= BFP_EXP_W'(pass_shift(
                  first_bits[branch], 1'b0, POSITION_W'(log2n - 2)
              ));
            end
            counter_q     <= '0;
            mask_enable_q <= mask_enable;
            mask_all_q    <= mask_all;
            mask_limit_q  <= mask_limit;
          end
        end
        ENGINE_ISSUE: begin
          counter_q <= counter_q + 1'b1;
          if (counter_q == last_count) begin
            state_q <= ENGINE_DRAIN;
          end
        end
        ENGINE_DRAIN: begin
          if (pipe_empty) begin
            if (last_pass_q) begin
              state_q  <= ENGINE_IDLE;
              job_done <= 1'b1;
            end else begin
              state_q      <= ENGINE_NEXT;
              pass_done    <= 1'b1;
              pass_q       <= pass_q + 1'b1;
              position_q   <= next_position;
              radix2_q     <= next_radix2;
              first_pass_q <= 1'b0;
              last_pass_q  <= (pass_q + 1'b1 == last_pass_index);
              shift_q      <= next_shift;
              for (int branch = 0; branch < ANTENNAS; branch++) begin
                exponent[branch] <= exponent[branch] + BFP_EXP_W'(next_shift[branch]);
              end
            end
          end
        end
        default: begin
          state_q   <= ENGINE_ISSUE;
          counter_q <= '0;
        end
      endcase
    end
  end

  // Butterfly addresses, sub-banks and twiddle angles
  assign twiddle_step = counter_q & ((LOCAL_W'(1) << position_q) - 1'b1);

  always_comb begin
    butterfly = '0;
    for (int lane = 0; lane < SUB_BANKS; lane++) begin
      lane_address[lane] = FFT_ADDR_W'(((FFT_ADDR_W'(counter_q) >> position_q) << (position_q + 2))
          | (FFT_ADDR_W'(lane) << position_q)
          | (FFT_ADDR_W'(counter_q) & ((FFT_ADDR_W'(1) << position_q) - 1'b1)));
      butterfly.lane_bank[lane] = sub_bank(lane_address[lane]);
      butterfly.lane_zero[lane] = first_pass_q && mask_enable_q
          && (mask_all_q || (lane_address[lane] > mask_limit_q));
      butterfly.angle[lane] = ANGLE_W'((ANGLE_W'(lane) * ANGLE_W'(twiddle_step))
          << (ANGLE_W - 2 - int'(position_q)));
    end
    for (int bank = 0; bank < SUB_BANKS; bank++) begin
      for (int lane = 0; lane < SUB_BANKS; lane++) begin
        if (butterfly.lane_bank[lane] == SUB_BANK_W'(bank)) begin
          butterfly.local_address[bank] = lane_address[lane][FFT_ADDR_W-1:2];
        end
      end
    end
  end

  // Butterfly delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (abort) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DELAY-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      stage_q[1] <= butterfly;
    end
    for (int stage = 2; stage <= DELAY; stage++) begin
      if (valid_q[stage-1]) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  // Source read
  assign rd_en = valid_q[1];

  for (genvar bank = 0; bank < SUB_BANKS; bank++) begin : g_read_address
    assign rd_addr[bank] = stage_q[1].local_address[bank];
  end

  // Twiddles
  for (genvar lane = 0; lane < SUB_BANKS; lane++) begin : g_twiddle
    if (lane == 0) begin : g_unit
      assign twiddle_re[lane] = TWIDDLE_W'(1) <<< TWIDDLE_FRAC;
      assign twiddle_im[lane] = '0;
    end else begin : g_rotation
      msh_fft_twiddle u_twiddle (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_valid(valid_q[1]),
          .in_angle(stage_q[1].angle[lane]),
          .out_re  (twiddle_re[lane]),
          .out_im  (twiddle_im[lane])
      );
    end
  end

  // Butterfly output valid. Either lane's clock may be off in the two-branch build, so the engine
  // keeps its own copy of the butterfly's valid pipeline, which the abort does not clear either.
  if (ANTENNAS > 1) begin : g_engine_valid
    logic [BUTTERFLY_LATENCY:1] butterfly_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        butterfly_valid_q <= '0;
      end else begin
        butterfly_valid_q <= {butterfly_valid_q[BUTTERFLY_LATENCY-1:1], valid_q[4]};
      end
    end

    assign out_valid = butterfly_valid_q[BUTTERFLY_LATENCY];
  end else begin : g_lane_valid
    assign out_valid = out_valid_branch[0];
  end

  // Destination write enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en <= 1'b0;
    end else if (abort) begin
      wr_en <= 1'b0;
    end else begin
      wr_en <= out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      for (int bank = 0; bank < SUB_BANKS; bank++) begin
        wr_addr[bank] <= stage_q[DELAY].local_address[bank];
      end
    end
  end

  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
    msh_fft_word_t                   raw_q            [SUB_BANKS];
    msh_fft_word_t                   lane_data_q      [SUB_BANKS];
    msh_fft_word_t                   lane_wr_data_q   [SUB_BANKS];
    logic          [MAGNITUDE_W-1:0] lane_magnitude_q;

    // Source read
    always_ff @(posedge clk_branch[branch]) begin
      if (valid_q[2]) begin
        raw_q <= rd_data[branch];
      end
    end

    // Lanes in butterfly order, masked and swapped
    always_ff @(posedge clk_branch[branch]) begin
      if (valid_q[3]) begin
        for (int lane = 0; lane < SUB_BANKS; lane++) begin
          if (stage_q[3].lane_zero[lane]) begin
            lane_data_q[lane] <= '0;
          end else if (inverse_q && first_pass_q) begin
            lane_data_q[lane].re <= raw_q[stage_q[3].lane_bank[lane]].im;
            lane_data_q[lane].im <= raw_q[stage_q[3].lane_bank[lane]].re;
          end else begin
            lane_data_q[lane] <= raw_q[stage_q[3].lane_bank[lane]];
          end
        end
      end
    end

    msh_fft_butterfly u_butterfly (
        .clk        (clk_branch[branch]),
        .rst_n      (rst_n),
        .radix2     (radix2_q),
        .shift      (shift_q[branch]),
        .swap_output(inverse_q && last_pass_q),
        .in_valid   (valid_q[4]),
        .in_data    (lane_data_q),
        .twiddle_re (twiddle_re),
        .twiddle_im (twiddle_im),
        .out_valid  (out_valid_branch[branch]),
        .out_data   (out_data[branch])
    );

    // Largest output of the pass. A lane whose clock is off holds it, so its next shift and
    // exponent are stale, and the lane's results are discarded.
    always_ff @(posedge clk_branch[branch] or negedge rst_n) begin
      if (!rst_n) begin
        lane_magnitude_q <= '0;
      end else if (pass_end || (issue && counter_q == '0 && first_pass_q)) begin
        lane_magnitude_q <= '0;
      end else if (out_valid) begin
        lane_magnitude_q <= lane_magnitude_q | magnitude(out_data[branch][0]) | magnitude(
            out_data[branch][1]) | magnitude(out_data[branch][2]) | magnitude(out_data[branch][3]);
      end
    end

    // Lanes back to their sub-banks
    always_ff @(posedge clk_branch[branch]) begin
      if (out_valid) begin
        for (int bank = 0; bank < SUB_BANKS; bank++) begin
          for (int lane = 0; lane < SUB_BANKS; lane++) begin
            if (stage_q[DELAY].lane_bank[lane] == SUB_BANK_W'(bank)) begin
              lane_wr_data_q[bank] <= out_data[branch][lane];
            end
          end
        end
      end
    end

    assign magnitude_q[branch] = lane_magnitude_q;
    assign wr_data[branch]     = lane_wr_data_q;
  end

endmodule
