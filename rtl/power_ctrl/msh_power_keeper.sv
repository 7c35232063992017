// Symbol keeper: follows the symbol grid through sleep from the window's last boundary.
// We add one clock per clock to a fractional accumulator and take out 4*rate clocks (one
// elementary sample) whenever it has gathered that much, so no divide is needed. Whole samples
// step a sample-in-symbol counter that wraps at N+Ng and carries into the symbol count modulo 272.

module msh_power_keeper
  import msh_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        keeper_start,
    input  logic                        keeper_stop,
    input  logic        [SYM_CNT_W-1:0] start_count,
    input  logic        [   RATE_W-1:0] start_rate,
    input  msh_mode_e                   start_mode,
    input  msh_guard_e                  start_guard,
    output msh_keeper_t                 keeper_position
);

  // Accumulator in clocks with RATE_FRAC_W fraction bits. It carries two integer bits more than
  // the rate, because it must hold 4*rate.
  localparam int ACC_W = RATE_W + 3;
  localparam logic [ACC_W-1:0] ONE_CLOCK = ACC_W'(1) << RATE_FRAC_W;

  // The boundary clock and the restore clock both count, so we start two clocks in
  localparam logic [ACC_W-1:0] START_CLOCKS = ACC_W'(2) << RATE_FRAC_W;

  function automatic logic [SAMPLE_CNT_W-1:0] symbol_length(input msh_mode_e mode,
                                                            input msh_guard_e guard);
    int unsigned size_log2;
    size_log2 = fft_log2(mode);
    if (size_log2 > MAX_FFT_LOG2) size_log2 = MAX_FFT_LOG2;
    return (SAMPLE_CNT_W'(1) << size_log2) + (SAMPLE_CNT_W'(1) << (size_log2 - 5 + int'(guard)));
  endfunction

  logic                    keeper_enable;
  logic                    running_q;
  logic [       ACC_W-1:0] sample_clocks_q;
  logic [       ACC_W-1:0] rate_clocks_q;
  logic [SAMPLE_CNT_W-1:0] length_q;
  logic [SAMPLE_CNT_W-1:0] last_sample_q;
  logic [SAMPLE_CNT_W-1:0] in_symbol_q;
  logic [   SYM_CNT_W-1:0] symbol_count_q;

  logic [       ACC_W-1:0] clocks_plus;
  logic [       ACC_W-1:0] clocks_minus;
  logic                    sample_tick;
  logic                    symbol_wrap;
  logic [SAMPLE_CNT_W-1:0] start_length;

  assign keeper_enable = keeper_start || keeper_stop || running_q;

  // Sample step
  assign clocks_plus   = sample_clocks_q + ONE_CLOCK;
  assign clocks_minus  = clocks_plus - rate_clocks_q;
  assign sample_tick   = (clocks_plus >= rate_clocks_q);
  assign symbol_wrap   = (in_symbol_q == last_sample_q);
  assign start_length  = symbol_length(start_mode, start_guard);

  // Symbol geometry and rate, loaded once at the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_clocks_q <= '0;
      length_q      <= '0;
      last_sample_q <= '0;
    end else if (keeper_start) begin
      rate_clocks_q <= {1'b0, start_rate, 2'b00};
      length_q      <= start_length;
      last_sample_q <= start_length - SAMPLE_CNT_W'(1);
    end
  end

  // Counting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q       <= 1'b0;
      sample_clocks_q <= '0;
      in_symbol_q     <= '0;
      symbol_count_q  <= '0;
    end else if (keeper_enable) begin
      if (keeper_start) begin
        running_q <= 1'b1;
        sample_clocks_q <= START_CLOCKS;
        in_symbol_q <= '0;
        symbol_count_q  <= (start_count == SYM_CNT_W'(SYM_MOD - 1)) ? '0 :
            start_count + SYM_CNT_W'(1);
      end else if (keeper_stop) begin
        running_q <= 1'b0;
      end else begin
        sample_clocks_q <= sample_tick ? clocks_minus : clocks_plus;
        if (sample_tick) begin
          in_symbol_q <= symbol_wrap ? '0 : in_symbol_q + SAMPLE_CNT_W'(1);
        end
        if (sample_tick && symbol_wrap) begin
          symbol_count_q <= (symbol_count_q == SYM_CNT_W'(SYM_MOD - 1)) ? '0 :
              symbol_count_q + SYM_CNT_W'(1);
        end
      end
    end
  end

  // Position of the next boundary
  assign keeper_position.sym_count = symbol_count_q;
  assign keeper_position.samples_to_boundary = length_q - in_symbol_q;

endmodule
