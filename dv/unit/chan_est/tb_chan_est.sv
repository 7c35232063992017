// Channel estimator testbench: plays a carrier stream file and logs what the unit sends

module tb_chan_est;
  import msh_pkg::*;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;
  msh_cfg_t                          cfg;
  msh_carrier_t                      carrier;
  logic                              carrier_valid;
  logic                              sym_start;
  logic                              sym_end;
  msh_sym_tag_t                      tag;
  logic                              invalidate;
  logic                              warm_start;
  logic                              phase_valid;
  logic signed   [      PHASE_W-1:0] phase_step;
  logic signed   [      PHASE_W-1:0] phase_slope;
  logic                              target_valid;
  logic          [    WIN_POS_W-1:0] target;
  msh_mode_e                         track_mode;
  logic                              search_walk;
  logic          [WIENER_ADDR_W-1:0] wiener_addr;
  logic          [       COEF_W-1:0] wiener_data;
  logic          [       COEF_W-1:0] wiener_bank       [2][WIENER_DEPTH];
  int                                wiener_active = 0;
  logic                              fft_we;
  logic          [   FFT_ADDR_W-2:0] fft_addr;
  msh_fft_word_t                     fft_data;
  logic                              fft_done;
  logic                              fft_cancel;
  logic          [    WIN_POS_W-1:0] fft_win_pos;
  msh_eq_in_t                        eq_data;
  logic                              eq_valid;
  msh_sym_tag_t                      eq_tag;
  logic                              eq_sym_start;
  logic                              eq_sym_end;
  logic                              busy;
  // The instance under test is the last branch's, so the two-branch build tests branch 1
  localparam int BRANCH = ANTENNAS - 1;
  logic   branch_valid;
  logic   drop;
  int     weight = BRANCH_WEIGHT_ONE;
  // +drop: invalidates are given as this branch's drop; +branch_walks: search walks are given
  // as symbols whose branch valid bit is low
  int     drop_mode = 0;
  int     walk_mode = 0;

  string  stimulus_path;
  string  log_path;
  int     stimulus;
  int     log_file;
  int     errors = 0;
  longint cycle = 0;
  longint watchdog = 0;
  int     seed = 1;
  int     spacing_max = 2;

  always #5 clk = ~clk;

  // Sign extension for the log
  function automatic int wide(input logic signed [15:0] value);
    return int'(value);
  endfunction

  assign drop = invalidate && drop_mode != 0;

  msh_chan_est #(
      .BRANCH(BRANCH)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .track_all_mode      (track_mode),
      .track_ce_phase_valid(phase_valid),
      .track_ce_phase_step (phase_step),
      .track_ce_phase_slope(phase_slope),
      .ft_ce_target_valid  (target_valid),
      .ft_ce_target_pos    (target),
      .seq_all_carrier     (carrier),
      .seq_all_valid       (carrier_valid),
      .seq_all_search      (search_walk),
      .seq_all_tag         (tag),
      .seq_all_sym_start   (sym_start),
      .seq_all_sym_end     (sym_end),
      .seq_all_branch_valid(branch_valid),
      .ce_map_wiener_addr  (wiener_addr),
      .map_ce_wiener_data  (wiener_data),
      .ce_fft_we           (fft_we),
      .ce_fft_addr         (fft_addr),
      .ce_fft_data         (fft_data),
      .ce_fft_done         (fft_done),
      .ce_fft_cancel       (fft_cancel),
      .ce_fft_win_pos      (fft_win_pos),
      .ce_eq_data          (eq_data),
      .ce_eq_valid         (eq_valid),
      .ce_eq_tag           (eq_tag),
      .ce_eq_sym_start     (eq_sym_start),
      .ce_eq_sym_end       (eq_sym_end),
      .ce_pwr_busy         (busy),
      .ce_invalidate       (invalidate && drop_mode == 0),
      .track_ce_drop       (drop),
      .pwr_ce_warm_start   (warm_start)
  );

  // Double-buffered Wiener map, read with one clock of latency from the active bank
  always @(posedge clk) begin
    wiener_data <= wiener_bank[wiener_active][wiener_addr];
  end

  // Delay-ring shadow: every address written must have had its stored symbol read first
  localparam int RING_DEPTH = msh_ce_pkg::RING_DEPTH;
  typedef enum logic [1:0] {
    SHADOW_EMPTY,
    SHADOW_UNREAD,
    SHADOW_READ
  } shadow_e;
  shadow_e shadow[RING_DEPTH];
  longint ring_writes = 0;
  longint ring_reads = 0;

  initial begin
    for (int a = 0; a < RING_DEPTH; a++) shadow[a] = SHADOW_EMPTY;
    for (int entry = 0; entry < WIENER_DEPTH; entry++) begin
      wiener_bank[0][entry] = '0;
      wiener_bank[1][entry] = '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_delay.ring_en) begin
      if (u_dut.u_delay.ring_write_q) begin
        ring_writes++;
        if (shadow[u_dut.u_delay.ring_addr] == SHADOW_UNREAD) begin
          $error("ring address %0d written before its symbol was read", u_dut.u_delay.ring_addr);
          errors++;
        end
        shadow[u_dut.u_delay.ring_addr] <= SHADOW_UNREAD;
      end else begin
        ring_reads++;
        shadow[u_dut.u_delay.ring_addr] <= SHADOW_READ;
      end
    end
    if (invalidate || !rst_n) begin
      for (int a = 0; a < RING_DEPTH; a++) shadow[a] <= SHADOW_EMPTY;
    end
  end

  // Latencies: carrier LOOKAHEAD in to carrier 0 out, grid carrier 0 in to its IFFT-load word
  longint carrier_lookahead_cycle = -1;
  longint carrier_zero_cycle = -1;
  int     latency_out = -1;
  int     latency_load = -1;

  always @(posedge clk) begin
    if (rst_n && u_dut.accept_carrier) begin
      if (carrier.index == CAR_IDX_W'(msh_ce_pkg::LOOKAHEAD)) carrier_lookahead_cycle = cycle;
      if (carrier.index == '0) carrier_zero_cycle = cycle;
    end
    if (rst_n && eq_valid && eq_data.index == '0 && latency_out < 0) begin
      latency_out = int'(cycle - carrier_lookahead_cycle);
    end
    if (rst_n && fft_we && fft_addr == '0 && latency_load < 0) begin
      latency_load = int'(cycle - carrier_zero_cycle);
    end
  end

  // Output log. A cancel line gives its distance in clocks from the last restart.
  longint restart_cycle = -1;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Each accepted symbol start opens a drain
      if (u_dut.accept_start) begin
        $fdisplay(log_file, "A %0d", tag.count);
      end
      if (eq_sym_start) begin
        $fdisplay(log_file, "B %0d %0d %0d %0d", eq_tag.count, eq_tag.sym_in_frame, eq_tag.frame,
                  eq_tag.frame_known);
      end
      if (eq_valid) begin
        $fdisplay(log_file, "O %0d %0d %0d %0d %0d %0d %0d", eq_data.index, wide(eq_data.iq.re),
                  wide(eq_data.iq.im), wide(eq_data.chan.re), wide(eq_data.chan.im), eq_data.flags,
                  eq_data.valid_estimate);
        if (ANTENNAS > 1) begin
          $fdisplay(log_file, "G %0d %0d", wide(eq_data.weighted.re), wide(eq_data.weighted.im));
        end
      end
      if (eq_sym_end) begin
        $fdisplay(log_file, "E");
      end
      if (fft_we) begin
        $fdisplay(log_file, "F %0d %0d %0d %0d", fft_win_pos, fft_addr, wide(fft_data.re), wide(
                  fft_data.im));
      end
      if (fft_done) begin
        $fdisplay(log_file, "D %0d", fft_win_pos);
      end
      if (fft_cancel) begin
        $fdisplay(log_file, "K %0d", cycle - restart_cycle);
      end
      // Stored pilots at a grid position, after rotation, beside the bypassed current pilot
      if (u_dut.u_pilot.rot0_valid) begin
        $fdisplay(log_file, "P %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", u_dut.current_tag_q.count,
                  u_dut.u_pilot.rot0_tag.grid, u_dut.u_pilot.rot0_tag.scattered,
                  u_dut.u_pilot.pilot_slot_q, wide(u_dut.u_pilot.rot0_tag.pilot.re), wide(
                  u_dut.u_pilot.rot0_tag.pilot.im), wide(u_dut.u_pilot.rot0_re), wide(
                  u_dut.u_pilot.rot0_im), wide(u_dut.u_pilot.rot1_re), wide(u_dut.u_pilot.rot1_im));
      end
      // An invalidate cuts the symbols in flight
      if (invalidate) begin
        $fdisplay(log_file, "X");
        restart_cycle = cycle;
      end
    end
  end

  // Sine and cosine of the weighted turn beside the unscaled ones, for the chapter's rule
  if (ANTENNAS > 1) begin : g_scaled_log
    always @(posedge clk) begin
      if (rst_n && u_dut.u_freq.u_turn.g_carrier_phase.trig_valid_q) begin
        $fdisplay(log_file, "W %0d %0d %0d %0d", u_dut.u_freq.u_turn.g_carrier_phase.cos_q,
                  u_dut.u_freq.u_turn.g_carrier_phase.sin_q,
                  u_dut.u_freq.u_turn.g_carrier_phase.scaled_cos_q,
                  u_dut.u_freq.u_turn.g_carrier_phase.scaled_sin_q);
      end
    end
  end

  task automatic idle(input int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  // Every step starts and ends just after a falling edge
  initial begin
    string kind;
    int count, win, sym_in_frame, frame, frame_known, gap, search;
    int index, bin, re, im, flags, boost, mode;
    int code;
    int coefficient;
    if (!$value$plusargs("stimulus=%s", stimulus_path)) $fatal(1, "no +stimulus");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "no +log");
    void'($value$plusargs("spacing=%d", spacing_max));
    void'($value$plusargs("seed=%d", seed));
    boost = 21845;
    void'($value$plusargs("boost=%d", boost));
    mode = 0;
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("weight=%d", weight));
    void'($value$plusargs("drop=%d", drop_mode));
    void'($value$plusargs("branch_walks=%d", walk_mode));
    void'($urandom(seed));
    stimulus = $fopen(stimulus_path, "r");
    log_file = $fopen(log_path, "w");
    if (stimulus == 0 || log_file == 0) $fatal(1, "cannot open files");
    // A real edge, so that four-state simulators apply the asynchronous reset before any clock
    #1 rst_n = 1'b0;
    cfg = '0;
    cfg.pilot_boost = 16'(boost);
    cfg.freq_interp = INTERP_LINEAR;
    track_mode = msh_mode_e'(mode);
    search_walk = 1'b0;
    branch_valid = 1'b1;
    carrier = '0;
    carrier_valid = 1'b0;
    sym_start = 1'b0;
    sym_end = 1'b0;
    invalidate = 1'b0;
    warm_start = 1'b0;
    phase_valid = 1'b0;
    phase_step = '0;
    phase_slope = '0;
    target_valid = 1'b0;
    target = '0;
    tag = '0;
    @(negedge clk);
    idle(5);
    rst_n = 1'b1;
    idle(40);
    forever begin
      code = $fscanf(stimulus, "%s", kind);
      if (code != 1) $fatal(1, "stimulus ended without Q");
      if (kind == "Q") break;
      case (kind)
        "I": begin
          idle(300);
          invalidate = 1'b1;
          idle(1);
          invalidate = 1'b0;
          idle(1);
          if (busy) begin
            $error("ce_pwr_busy still high after the invalidate");
            errors++;
          end
        end
        // A warm start, as the power controller gives it in the first clock out of reset
        "V": begin
          $fdisplay(log_file, "V");
          warm_start = 1'b1;
          idle(1);
          warm_start = 1'b0;
        end
        "X": begin
          invalidate = 1'b1;
          idle(1);
          invalidate = 1'b0;
        end
        "R": begin
          code = $fscanf(stimulus, "%d", gap);
          $fdisplay(log_file, "R");
          rst_n = 1'b0;
          carrier_valid = 1'b0;
          idle(gap);
          rst_n = 1'b1;
        end
        "S": begin
          code = $fscanf(
              stimulus,
              "%d %d %d %d %d %d %d",
              count,
              win,
              sym_in_frame,
              frame,
              frame_known,
              search,
              gap
          );
          idle(gap);
          tag.count = SYM_CNT_W'(count);
          tag.win_pos = WIN_POS_W'(win);
          tag.sym_in_frame = SYM_IN_FRAME_W'(sym_in_frame);
          tag.frame = FRAME_W'(frame);
          tag.frame_known = frame_known[0];
          // the other branches' weights differ, so a wrong index shows
          for (int branch = 0; branch < ANTENNAS; branch++) begin
            tag.weight[branch] = (branch == BRANCH) ? msh_weight_t'(weight) : 16'h1111;
            tag.root[branch]   = '0;
          end
          search_walk = search[0] && walk_mode == 0;
          branch_valid = !(search[0] && walk_mode != 0);
          sym_start = 1'b1;
          idle(1);
          sym_start = 1'b0;
        end
        "C": begin
          code = $fscanf(stimulus, "%d %d %d %d %d", index, bin, re, im, flags);
          carrier.index = CAR_IDX_W'(index);
          carrier.bin = (BIN_W + 1)'(bin);
          carrier.iq.re = CE_W'(re);
          carrier.iq.im = CE_W'(im);
          carrier.flags = 6'(flags);
          carrier_valid = 1'b1;
          idle(1);
          carrier_valid = 1'b0;
          idle(1 + ((spacing_max > 2) ? ($urandom % 2) : 0));
        end
        "L": begin
          for (int entry = 0; entry < WIENER_DEPTH; entry++) begin
            code = $fscanf(stimulus, "%d", coefficient);
            wiener_bank[1-wiener_active][entry] = COEF_W'(coefficient);
          end
        end
        "W": begin
          wiener_active = 1 - wiener_active;
        end
        "P": begin
          code = $fscanf(stimulus, "%d", coefficient);
          phase_step = PHASE_W'(coefficient);
          code = $fscanf(stimulus, "%d", coefficient);
          phase_slope = PHASE_W'(coefficient);
          phase_valid = 1'b1;
          idle(1);
          phase_valid = 1'b0;
        end
        "T": begin
          code = $fscanf(stimulus, "%d %d", index, coefficient);
          target_valid = index[0];
          target = WIN_POS_W'(coefficient);
        end
        "M": begin
          code = $fscanf(stimulus, "%d", coefficient);
          cfg.freq_interp = msh_freq_interp_e'(coefficient);
        end
        "E": begin
          sym_end = 1'b1;
          idle(1);
          sym_end = 1'b0;
        end
        default: $fatal(1, "bad stimulus line %s", kind);
      endcase
    end
    idle(200);
    // CE_IDLE by value, because the simulator fails on a state name of a parameterized instance
    while (u_dut.state_q != 2'd0) idle(1);
    idle(50);
    if (busy != (u_dut.ring_valid_q != '0)) $error("ce_pwr_busy does not follow the ring");
    $display("ring writes %0d reads %0d, latency carrier in to out %0d, grid carrier to load %0d",
             ring_writes, ring_reads, latency_out, latency_load);
    $fclose(log_file);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TB DONE");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    watchdog++;
    if (watchdog > 64'd20000000) $fatal(1, "watchdog");
  end

endmodule
