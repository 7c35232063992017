// Symbol window: places the FFT window on the elementary-rate sample stream and fills the FFT.
// We wait for the loaded start count, write the N window samples to the fill port, and after the
// last one pulse the boundary with the symbol's tag. The next window starts N+Ng samples after the
// previous start, shifted by a move request if one is pending at the boundary. The first window
// after a load, or after the enable was low, takes no move, so that fine timing withdraws a request
// left over from before a restart at that window's boundary.

module msh_window
  import msh_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  msh_sample_t   [    ANTENNAS-1:0] rsmp_out_sample,
    input  logic                             rsmp_out_valid,
    input  logic          [SAMPLE_CNT_W-1:0] rsmp_out_count,
    input  logic                             track_win_enable,
    input  logic                             track_win_load,
    input  logic          [SAMPLE_CNT_W-1:0] track_win_start,
    input  logic                             track_win_count_load,
    input  logic          [   SYM_CNT_W-1:0] track_win_count,
    input  logic          [   WIN_POS_W-1:0] track_win_pos,
    input  msh_mode_e                        track_win_mode,
    input  msh_guard_e                       track_win_guard,
    // Only move_bound of the shared configuration is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  msh_move_t                        ft_win_move,
    input  logic                             ft_win_move_valid,
    // placement: a move of up to a guard length, not bounded
    input  logic                             ft_win_place,
    input  logic signed   [  MAX_FFT_LOG2:0] ft_win_place_move,
    output logic                             win_ft_move_ack,
    output logic                             win_fft_we,
    output logic          [  FFT_ADDR_W-1:0] win_fft_addr,
    output msh_fft_word_t [    ANTENNAS-1:0] win_fft_data,
    output logic                             win_all_boundary,
    output msh_sym_tag_t                     win_all_tag,
    output logic                             win_reg_move,
    output logic                             win_reg_clamp
);

  localparam int GUARD_LEN_W = MAX_FFT_LOG2 - 1;
  localparam int SHIFT_W = GUARD_LEN_W + 2;

  // Geometry of a mode and guard, limited to the build
  function automatic logic [FFT_ADDR_W-1:0] last_index(input msh_mode_e mode);
    int unsigned size_log2;
    size_log2 = fft_log2(mode);
    if (size_log2 > MAX_FFT_LOG2) size_log2 = MAX_FFT_LOG2;
    return FFT_ADDR_W'((1 << size_log2) - 1);
  endfunction

  function automatic logic [GUARD_LEN_W-1:0] guard_length(input msh_mode_e mode,
                                                          input msh_guard_e guard);
    int unsigned size_log2;
    size_log2 = fft_log2(mode);
    if (size_log2 > MAX_FFT_LOG2) size_log2 = MAX_FFT_LOG2;
    return GUARD_LEN_W'(1 << (size_log2 - 5 + int'(guard)));
  endfunction

  function automatic logic [SAMPLE_CNT_W-1:0] symbol_length(input msh_mode_e mode,
                                                            input msh_guard_e guard);
    return SAMPLE_CNT_W'(last_index(mode)) + SAMPLE_CNT_W'(1) +
        SAMPLE_CNT_W'(guard_length(mode, guard));
  endfunction

  logic                            enable;
  logic                            valid_s1_q;
  msh_sample_t  [    ANTENNAS-1:0] sample_s1_q;
  logic         [SAMPLE_CNT_W-1:0] count_s1_q;
  logic                            process_s1;

  logic                            armed_q;
  logic                            settled_q;
  logic                            in_window_q;
  logic         [SAMPLE_CNT_W-1:0] next_start_q;
  logic         [  FFT_ADDR_W-1:0] fill_index_q;
  logic         [  FFT_ADDR_W-1:0] last_index_q;
  logic         [ GUARD_LEN_W-1:0] guard_length_q;
  logic         [   SYM_CNT_W-1:0] symbol_count_q;
  logic         [   WIN_POS_W-1:0] win_pos_q;

  logic signed  [SAMPLE_CNT_W-1:0] start_offset_s1;
  logic                            start_s1;
  logic                            late_s1;
  logic                            last_s1;
  logic         [SAMPLE_CNT_W-1:0] symbol_length_s1;

  logic signed  [     SHIFT_W-1:0] move_request_s1;
  logic signed  [     SHIFT_W-1:0] move_upper_s0;
  logic signed  [     SHIFT_W-1:0] move_lower_s0;
  logic signed  [     SHIFT_W-1:0] move_upper_s1_q;
  logic signed  [     SHIFT_W-1:0] move_lower_s1_q;
  logic signed  [     SHIFT_W-1:0] move_taken_s1;
  logic                            move_clamped_s1;
  logic                            take_move_s1;

  logic                            boundary_s2_q;
  msh_sym_tag_t                    tag_s2_q;

  assign enable = track_win_enable;

  // Input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= rsmp_out_valid && enable;
    end
  end

  always_ff @(posedge clk) begin
    if (rsmp_out_valid) begin
      sample_s1_q <= rsmp_out_sample;
      count_s1_q  <= rsmp_out_count;
    end
  end

  // A load restarts placement, so the sample in flight is not used in that clock
  assign process_s1 = valid_s1_q && enable && !track_win_load;

  // Window start and end
  assign start_offset_s1 = $signed(count_s1_q - next_start_q);
  assign start_s1 = armed_q && !in_window_q && (start_offset_s1 == '0);
  assign late_s1 = armed_q && !in_window_q && (start_offset_s1 > 0);
  assign last_s1 = in_window_q && (fill_index_q == last_index_q);
  assign symbol_length_s1 = symbol_length(track_win_mode, track_win_guard);

  // Move bound: the programmed bound, and never before the next sample. The bounds are taken with
  // the sample, a clock ahead of the move they clamp. While the receiver runs, the bound register
  // is applied only at symbol boundaries and the guard length at the window start, so neither
  // changes in that clock. A placement is taken whole.
  assign move_request_s1 = ft_win_place ? SHIFT_W'(ft_win_place_move) : SHIFT_W'(ft_win_move);
  assign move_upper_s0 = SHIFT_W'(cfg.move_bound);
  assign move_lower_s0 = (SHIFT_W'(guard_length_q) < move_upper_s0) ? -SHIFT_W'(guard_length_q)
                                                                   : -move_upper_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_upper_s1_q <= '0;
      move_lower_s1_q <= '0;
    end else if (rsmp_out_valid) begin
      move_upper_s1_q <= move_upper_s0;
      move_lower_s1_q <= move_lower_s0;
    end
  end

  always_comb begin
    move_taken_s1   = move_request_s1;
    move_clamped_s1 = 1'b0;
    if (ft_win_place) begin
      move_taken_s1 = move_request_s1;
    end else if (move_request_s1 > move_upper_s1_q) begin
      move_taken_s1   = move_upper_s1_q;
      move_clamped_s1 = 1'b1;
    end else if (move_request_s1 < move_lower_s1_q) begin
      move_taken_s1   = move_lower_s1_q;
      move_clamped_s1 = 1'b1;
    end
  end

  assign take_move_s1 = process_s1 && last_s1 && ft_win_move_valid && settled_q;

  // Moves held back until the first boundary after a restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else if (!enable || track_win_load) begin
      settled_q <= 1'b0;
    end else if (process_s1 && last_s1) begin
      settled_q <= 1'b1;
    end
  end

  // Placement state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q        <= 1'b0;
      in_window_q    <= 1'b0;
      next_start_q   <= '0;
      fill_index_q   <= '0;
      last_index_q   <= '0;
      guard_length_q <= '0;
    end else if (!enable) begin
      armed_q     <= 1'b0;
      in_window_q <= 1'b0;
    end else if (track_win_load) begin
      armed_q      <= 1'b1;
      in_window_q  <= 1'b0;
      next_start_q <= track_win_start;
    end else if (process_s1) begin
      if (start_s1) begin
        in_window_q    <= 1'b1;
        fill_index_q   <= FFT_ADDR_W'(1);
        last_index_q   <= last_index(track_win_mode);
        guard_length_q <= guard_length(track_win_mode, track_win_guard);
      end else if (late_s1) begin
        next_start_q <= next_start_q + symbol_length_s1;
      end else if (last_s1) begin
        in_window_q <= 1'b0;
        next_start_q <= count_s1_q + SAMPLE_CNT_W'(1) + SAMPLE_CNT_W'(guard_length_q) +
            (take_move_s1 ? SAMPLE_CNT_W'(move_taken_s1) : '0);
      end else if (in_window_q) begin
        fill_index_q <= fill_index_q + FFT_ADDR_W'(1);
      end
    end
  end

  // Symbol count and window position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_count_q <= '0;
      win_pos_q      <= '0;
    end else if (track_win_count_load) begin
      symbol_count_q <= track_win_count;
      win_pos_q      <= track_win_pos;
    end else if (process_s1 && last_s1) begin
      if (symbol_count_q == SYM_CNT_W'(SYM_MOD - 1)) begin
        symbol_count_q <= '0;
      end else begin
        symbol_count_q <= symbol_count_q + SYM_CNT_W'(1);
      end
      if (take_move_s1) begin
        win_pos_q <= win_pos_q + WIN_POS_W'(move_taken_s1);
      end
    end
  end

  // Fill port and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_fft_we      <= 1'b0;
      boundary_s2_q   <= 1'b0;
      win_ft_move_ack <= 1'b0;
      win_reg_move    <= 1'b0;
      win_reg_clamp   <= 1'b0;
    end else begin
      win_fft_we      <= process_s1 && (start_s1 || in_window_q);
      boundary_s2_q   <= process_s1 && last_s1;
      win_ft_move_ack <= take_move_s1;
      win_reg_move    <= take_move_s1;
      win_reg_clamp   <= take_move_s1 && move_clamped_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (process_s1 && (start_s1 || in_window_q)) begin
      win_fft_addr <= start_s1 ? '0 : fill_index_q;
      for (int branch = 0; branch < ANTENNAS; branch++) begin
        win_fft_data[branch].re <= FFT_W'(sample_s1_q[branch].re);
        win_fft_data[branch].im <= FFT_W'(sample_s1_q[branch].im);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (process_s1 && last_s1) begin
      tag_s2_q <= '{
          count: symbol_count_q,
          win_pos: win_pos_q,
          frame_known: 1'b0,
          sym_in_frame: '0,
          frame: '0,
          weight: '{default: BRANCH_WEIGHT_ONE},
          root: '{default: BRANCH_WEIGHT_ONE}
      };
    end
  end

  // Boundary after the last fill write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_all_boundary <= 1'b0;
      win_all_tag      <= '0;
    end else begin
      win_all_boundary <= boundary_s2_q;
      if (boundary_s2_q) begin
        win_all_tag <= tag_s2_q;
      end
    end
  end

endmodule
