// Carrier sequencer testbench: plays the FFT result port and the map memories from a script


module tb_carrier_seq;
  import msh_pkg::*;

  localparam int MAX_CARRIERS = SEARCH_BINS;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n;
  msh_cfg_t cfg;
  msh_mode_e track_seq_mode;
  msh_guard_e track_seq_guard;
  logic track_seq_search;
  msh_branch_mask_t track_seq_capture;
  msh_weight_t [ANTENNAS-1:0] track_seq_weights;
  msh_weight_t [ANTENNAS-1:0] track_seq_roots;
  logic signed [INT_OFFSET_W-1:0] track_seq_offset;
  logic [1:0] track_seq_pilot_phase;
  logic tps_seq_frame_valid;
  logic [SYM_CNT_W-1:0] tps_seq_frame_offset;
  logic fft_seq_ready;
  msh_sym_tag_t fft_seq_tag;
  logic [ANTENNAS-1:0][BFP_EXP_W-1:0] fft_seq_exponent;
  logic seq_fft_rd;
  logic [FFT_ADDR_W-3:0] seq_fft_group;
  msh_fft_word_t [ANTENNAS-1:0][3:0] fft_seq_data;
  logic fft_seq_valid;
  logic seq_fft_done;
  logic [CP_MAP_ADDR_W-1:0] seq_map_cp_addr;
  logic [CAR_IDX_W-1:0] map_seq_cp_data;
  logic [TPS_MAP_ADDR_W-1:0] seq_map_tps_addr;
  logic [CAR_IDX_W-1:0] map_seq_tps_data;
  msh_carrier_t [ANTENNAS-1:0] seq_all_carrier;
  msh_branch_mask_t seq_all_branch_valid;
  logic seq_all_valid;
  logic seq_all_search;
  msh_sym_tag_t seq_all_tag;
  logic seq_all_sym_start;
  logic seq_all_sym_end;

  always #5 clk = !clk;

  msh_carrier_seq dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .track_seq_mode       (track_seq_mode),
      .track_seq_guard      (track_seq_guard),
      .track_seq_search     (track_seq_search),
      .track_seq_capture    (track_seq_capture),
      .track_seq_weights    (track_seq_weights),
      .track_seq_roots      (track_seq_roots),
      .track_seq_offset     (track_seq_offset),
      .track_seq_pilot_phase(track_seq_pilot_phase),
      .tps_seq_frame_valid  (tps_seq_frame_valid),
      .tps_seq_frame_offset (tps_seq_frame_offset),
      .fft_seq_ready        (fft_seq_ready),
      .fft_seq_tag          (fft_seq_tag),
      .fft_seq_exponent     (fft_seq_exponent),
      .seq_fft_rd           (seq_fft_rd),
      .seq_fft_group        (seq_fft_group),
      .fft_seq_data         (fft_seq_data),
      .fft_seq_valid        (fft_seq_valid),
      .seq_fft_done         (seq_fft_done),
      .seq_map_cp_addr      (seq_map_cp_addr),
      .map_seq_cp_data      (map_seq_cp_data),
      .seq_map_tps_addr     (seq_map_tps_addr),
      .map_seq_tps_data     (map_seq_tps_data),
      .seq_all_carrier      (seq_all_carrier),
      .seq_all_branch_valid (seq_all_branch_valid),
      .seq_all_valid        (seq_all_valid),
      .seq_all_search       (seq_all_search),
      .seq_all_tag          (seq_all_tag),
      .seq_all_sym_start    (seq_all_sym_start),
      .seq_all_sym_end      (seq_all_sym_end)
  );

  // FFT result banks, one per lane
  msh_fft_word_t bank[ANTENNAS][MAX_FFT];
  logic [FFT_RESULT_LATENCY-1:0] read_pipe;
  logic [FFT_ADDR_W-3:0] group_pipe[FFT_RESULT_LATENCY];
  int reads_seen;
  int done_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe  <= '0;
      reads_seen <= 0;
      done_seen  <= 0;
    end else begin
      read_pipe <= {read_pipe[FFT_RESULT_LATENCY-2:0], seq_fft_rd};
      group_pipe[0] <= seq_fft_group;
      for (int i = 1; i < FFT_RESULT_LATENCY; i++) group_pipe[i] <= group_pipe[i-1];
      if (seq_fft_rd) reads_seen <= reads_seen + 1;
      if (seq_fft_done) done_seen <= done_seen + 1;
    end
  end

  always_comb begin
    fft_seq_valid = read_pipe[FFT_RESULT_LATENCY-1];
    for (int a = 0; a < ANTENNAS; a++) begin
      for (int j = 0; j < 4; j++) begin
        fft_seq_data[a][j] = fft_seq_valid ? bank[a][{group_pipe[FFT_RESULT_LATENCY-1], 2'(j)}]
            : msh_fft_word_t'('x);
      end
    end
  end

  // Map memories, one clock read latency
  logic [CAR_IDX_W-1:0] cp_map [ CP_MAP_DEPTH];
  logic [CAR_IDX_W-1:0] tps_map[TPS_MAP_DEPTH];

  always_ff @(posedge clk) begin
    map_seq_cp_data  <= cp_map[seq_map_cp_addr];
    map_seq_tps_data <= tps_map[seq_map_tps_addr];
  end

  // Expected carriers, double-buffered by symbol parity
  int exp_length[2];
  int exp_index[2][MAX_CARRIERS];
  int exp_bin[2][MAX_CARRIERS];
  int exp_re[2][ANTENNAS][MAX_CARRIERS];
  int exp_im[2][ANTENNAS][MAX_CARRIERS];
  msh_branch_mask_t exp_capture[2];
  int zero_carriers = 0;
  int exp_flags[2][MAX_CARRIERS];
  int exp_tolerance[2];
  msh_sym_tag_t exp_tag[2];
  logic exp_search[2];
  int exp_groups[2];
  int errors = 0;
  int checked = 0;
  int rotated_off_by_one = 0;
  int monitor_symbol = -1;
  int monitor_carrier = 0;
  int symbols_closed = 0;
  int start_reads = 0;
  int start_done = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no progress after %0d cycles", cycle);
      $finish;
    end
  end

  // Latency and drain time
  int ready_cycle = 0;
  int symbol_ready_cycle = 0;
  int first_cycle = 0;
  int done_cycle = 0;
  int first_read_cycle = 0;
  bit first_seen = 1'b0;
  bit read_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fft_seq_ready) ready_cycle <= cycle;
      if (seq_all_sym_start) begin
        symbol_ready_cycle <= ready_cycle;
        first_seen <= 1'b0;
      end
      // the first read may come in the clock of the symbol start
      if (seq_fft_rd && (!read_seen || seq_all_sym_start)) begin
        first_read_cycle <= cycle;
        read_seen <= 1'b1;
      end else if (seq_all_sym_start) begin
        read_seen <= 1'b0;
      end
      if (seq_all_valid && !first_seen) begin
        first_cycle <= cycle;
        first_seen  <= 1'b1;
      end
      if (seq_fft_done) done_cycle <= cycle;
      if (seq_all_sym_end && (monitor_symbol == 0 || monitor_symbol == 6
          || monitor_symbol == 7)) begin
        $display(
            "drain of %0d carriers: ready to first read %0d, to first carrier %0d, to done %0d, to symbol end %0d clocks",
            exp_length[monitor_symbol&1], first_read_cycle - symbol_ready_cycle,
            first_cycle - symbol_ready_cycle, done_cycle - symbol_ready_cycle,
            cycle - symbol_ready_cycle);
      end
    end
  end

  // Output monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_all_sym_start) begin
        monitor_symbol <= monitor_symbol + 1;
        monitor_carrier <= 0;
        start_reads <= reads_seen;
        start_done <= done_seen;
      end
      if (seq_all_valid) begin
        automatic int p = monitor_symbol & 1;
        automatic int c = monitor_carrier;
        automatic bit off_by_one = 1'b0;
        checked <= checked + 1;
        if (c >= exp_length[p]) begin
          $error("symbol %0d: extra carrier %0d", monitor_symbol, c);
          errors <= errors + 1;
        end else begin
          for (int a = 0; a < ANTENNAS; a++) begin
            automatic int dre = int'(seq_all_carrier[a].iq.re) - exp_re[p][a][c];
            automatic int dim = int'(seq_all_carrier[a].iq.im) - exp_im[p][a][c];
            if (int'(seq_all_carrier[a].index) != exp_index[p][c]
                || int'(seq_all_carrier[a].bin) != exp_bin[p][c]
                || int'(seq_all_carrier[a].flags) != exp_flags[p][c]
                || dre > exp_tolerance[p] || dre < -exp_tolerance[p]
                || dim > exp_tolerance[p] || dim < -exp_tolerance[p]) begin
              $error(
                  "symbol %0d carrier %0d branch %0d: got idx %0d bin %0d iq %0d %0d flags %b, want %0d %0d %0d %0d %b",
                  monitor_symbol, c, a, seq_all_carrier[a].index, seq_all_carrier[a].bin,
                  seq_all_carrier[a].iq.re, seq_all_carrier[a].iq.im, seq_all_carrier[a].flags,
                  exp_index[p][c], exp_bin[p][c], exp_re[p][a][c], exp_im[p][a][c],
                  6'(exp_flags[p][c]));
              errors <= errors + 1;
            end else if (dre != 0 || dim != 0) begin
              off_by_one = 1'b1;
            end
            // a branch that does not capture carries exactly zero
            if (!exp_capture[p][a] && seq_all_carrier[a].iq != '0) begin
              $error("symbol %0d carrier %0d branch %0d: not captured but carries %0d %0d",
                     monitor_symbol, c, a, seq_all_carrier[a].iq.re, seq_all_carrier[a].iq.im);
              errors <= errors + 1;
            end
          end
          if (exp_capture[p] != '1) zero_carriers <= zero_carriers + 1;
          if (off_by_one) rotated_off_by_one <= rotated_off_by_one + 1;
        end
        if (seq_all_branch_valid != exp_capture[p]) begin
          $error("symbol %0d: branch valid %b, want %b", monitor_symbol, seq_all_branch_valid,
                 exp_capture[p]);
          errors <= errors + 1;
        end
        if (seq_all_tag != exp_tag[p] || seq_all_search != exp_search[p]) begin
          $error("symbol %0d: tag %h search %b, want %h %b", monitor_symbol, seq_all_tag,
                 seq_all_search, exp_tag[p], exp_search[p]);
          errors <= errors + 1;
        end
        monitor_carrier <= monitor_carrier + 1;
      end
      if (seq_all_sym_end) begin
        automatic int p = monitor_symbol & 1;
        symbols_closed <= symbols_closed + 1;
        if (monitor_carrier != exp_length[p]) begin
          $error("symbol %0d: %0d carriers, want %0d", monitor_symbol, monitor_carrier,
                 exp_length[p]);
          errors <= errors + 1;
        end
        if (reads_seen - start_reads != exp_groups[p] || done_seen - start_done != 1) begin
          $error("symbol %0d: %0d group reads and %0d done, want %0d and 1", monitor_symbol,
                 reads_seen - start_reads, done_seen - start_done, exp_groups[p]);
          errors <= errors + 1;
        end
      end
    end
  end

  // Script player
  int fd;
  int symbols;
  int value;
  int status;

  function automatic int read_int();
    int v;
    int r;
    r = $fscanf(fd, "%d", v);
    if (r != 1) begin
      $fatal(1, "script ended early");
    end
    return v;
  endfunction

  task automatic wait_done_or_reset(input int reset_after);
    if (reset_after >= 0) begin
      while (!(seq_all_valid && monitor_carrier == reset_after - 1)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end else begin
      while (!seq_fft_done) @(posedge clk);
      @(negedge clk);
    end
  endtask

  initial begin
    string path;
    int n;
    int mode;
    int reset_after;
    int delay;
    int p;
    int length;
    int after_reset;
    int aborted;
    // reset asserted by an edge so every flop sees it
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("cases=%s", path)) path = "seq_cases.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    cfg = '0;
    fft_seq_ready = 1'b0;
    fft_seq_tag = '0;
    fft_seq_exponent = '0;
    track_seq_mode = MODE_2K;
    track_seq_guard = GUARD_1_32;
    track_seq_search = 1'b1;
    track_seq_capture = '1;
    track_seq_weights = {ANTENNAS{BRANCH_WEIGHT_ONE}};
    track_seq_roots = {ANTENNAS{BRANCH_WEIGHT_ONE}};
    track_seq_offset = '0;
    track_seq_pilot_phase = '0;
    tps_seq_frame_valid = 1'b0;
    tps_seq_frame_offset = '0;
    cfg.carriers_2k = CAR_IDX_W'(read_int());
    cfg.carriers_4k = CAR_IDX_W'(read_int());
    cfg.carriers_8k = CAR_IDX_W'(read_int());
    cfg.cp_base_2k = CP_MAP_ADDR_W'(read_int());
    cfg.cp_len_2k = (CP_MAP_ADDR_W + 1)'(read_int());
    cfg.cp_base_4k = CP_MAP_ADDR_W'(read_int());
    cfg.cp_len_4k = (CP_MAP_ADDR_W + 1)'(read_int());
    cfg.cp_base_8k = CP_MAP_ADDR_W'(read_int());
    cfg.cp_len_8k = (CP_MAP_ADDR_W + 1)'(read_int());
    cfg.tps_base_2k = TPS_MAP_ADDR_W'(read_int());
    cfg.tps_len_2k = (TPS_MAP_ADDR_W + 1)'(read_int());
    cfg.tps_base_4k = TPS_MAP_ADDR_W'(read_int());
    cfg.tps_len_4k = (TPS_MAP_ADDR_W + 1)'(read_int());
    cfg.tps_base_8k = TPS_MAP_ADDR_W'(read_int());
    cfg.tps_len_8k = (TPS_MAP_ADDR_W + 1)'(read_int());
    cfg.prbs_poly = 16'(read_int());
    cfg.prbs_seed = 16'(read_int());
    for (int i = 0; i < CP_MAP_DEPTH; i++) cp_map[i] = CAR_IDX_W'(read_int());
    for (int i = 0; i < TPS_MAP_DEPTH; i++) tps_map[i] = CAR_IDX_W'(read_int());
    symbols = read_int();
    aborted = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    after_reset = 1;
    for (int s = 0; s < symbols; s++) begin
      p = s & 1;
      mode = read_int();
      track_seq_mode = msh_mode_e'(mode);
      track_seq_guard = msh_guard_e'(read_int());
      track_seq_search = 1'(read_int());
      track_seq_offset = INT_OFFSET_W'(read_int());
      track_seq_pilot_phase = 2'(read_int());
      fft_seq_tag = '0;
      fft_seq_tag.count = SYM_CNT_W'(read_int());
      fft_seq_tag.win_pos = WIN_POS_W'(read_int());
      for (int a = 0; a < ANTENNAS; a++) fft_seq_exponent[a] = BFP_EXP_W'(read_int());
      tps_seq_frame_valid = 1'(read_int());
      tps_seq_frame_offset = SYM_CNT_W'(read_int());
      exp_tolerance[p] = read_int();
      reset_after = read_int();
      delay = read_int();
      exp_capture[p] = '1;
      exp_tag[p] = fft_seq_tag;
      if (ANTENNAS > 1) begin
        // the sequencer replaces the FFT tag's weights with the tracking unit's
        fft_seq_tag.weight = {ANTENNAS{16'h5A5A}};
        fft_seq_tag.root   = {ANTENNAS{16'hA5A5}};
        for (int a = 0; a < ANTENNAS; a++) begin
          exp_capture[p][a] = 1'(read_int());
          track_seq_weights[a] = msh_weight_t'(read_int());
          exp_tag[p].weight[a] = track_seq_weights[a];
          exp_tag[p].root[a] = msh_weight_t'(read_int());
          track_seq_roots[a] = exp_tag[p].root[a];
        end
        track_seq_capture = exp_capture[p];
      end
      n = read_int();
      for (int i = 0; i < n; i++) begin
        for (int a = 0; a < ANTENNAS; a++) begin
          bank[a][i].re = FFT_W'(read_int());
          bank[a][i].im = FFT_W'(read_int());
        end
      end
      length = read_int();
      exp_length[p] = length;
      exp_groups[p] = read_int();
      exp_tag[p].frame_known = 1'(read_int());
      exp_tag[p].sym_in_frame = SYM_IN_FRAME_W'(read_int());
      exp_tag[p].frame = FRAME_W'(read_int());
      exp_search[p] = track_seq_search;
      for (int c = 0; c < length; c++) begin
        exp_index[p][c] = read_int();
        exp_bin[p][c]   = read_int();
        for (int a = 0; a < ANTENNAS; a++) begin
          exp_re[p][a][c] = read_int();
          exp_im[p][a][c] = read_int();
        end
        exp_flags[p][c] = read_int();
      end

      // ready in the first cycle after reset, otherwise a few clocks after the last done
      if (!after_reset) repeat (delay) @(negedge clk);
      fft_seq_ready = 1'b1;
      @(negedge clk);
      fft_seq_ready = 1'b0;
      after_reset   = 0;
      wait_done_or_reset(reset_after);
      if (reset_after >= 0) begin
        after_reset = 1;
        aborted++;
      end
    end
    while (symbols_closed < symbols - aborted) @(posedge clk);
    repeat (20) @(posedge clk);
    $fclose(fd);
    if (errors != 0 || checked == 0) begin
      $error("carrier sequencer test FAILED: %0d errors, %0d carriers checked", errors, checked);
    end else begin
      if (ANTENNAS > 1) begin
        $display("carrier sequencer branches: %0d, carriers with a branch not captured %0d",
                 ANTENNAS, zero_carriers);
      end
      $display("carrier sequencer test PASSED: %0d symbols, %0d carriers, %0d rotated within 1 LSB",
               symbols, checked, rotated_off_by_one);
    end
    $finish;
  end

endmodule
