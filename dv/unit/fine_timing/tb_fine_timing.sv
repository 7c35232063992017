// Testbench of msh_fine_timing: plays the FFT's CIR port and the symbol window from a stimulus
// file and logs every scan result and move for the model to compare. In the two-branch build a
// "cir" line also gives the second lane's exponent and the contributing mask, and every bin line
// holds both lanes. A one-lane stimulus fills the second lane with random data that does not
// contribute, so the release cases must give the release log.

module tb_fine_timing;
  import msh_pkg::*;
  import msh_ft_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int MAX_BINS = MAX_FFT / 2;
  localparam int WATCHDOG = 100000;
  localparam int RESET_CLOCKS = 3;

  // Edge a drop command counts from
  typedef enum {
    DROP_NONE,
    DROP_LOAD,
    DROP_READY,
    DROP_BOUNDARY
  } drop_anchor_e;

  logic                                             clk;
  logic                                             rst_n;
  msh_cfg_t                                         cfg;
  msh_mode_e                                        track_all_mode;
  msh_guard_e                                       track_all_guard;
  logic                                             ft_enable;
  logic                                             track_ft_warm;
  logic                                             ce_fft_done;
  logic                                             ce_invalidate;
  logic                                             drop_q;
  logic                                             fft_ft_ready;
  logic             [ WIN_POS_W-1:0]                fft_ft_win_pos;
  logic             [  ANTENNAS-1:0][BFP_EXP_W-1:0] fft_ft_exponent;
  msh_branch_mask_t                                 fft_ft_branches;
  logic                                             ft_fft_rd;
  logic             [FFT_ADDR_W-2:0]                ft_fft_addr;
  msh_fft_word_t    [  ANTENNAS-1:0]                fft_ft_data;
  logic                                             fft_ft_valid;
  logic                                             ft_fft_done;
  logic                                             win_all_boundary;
  msh_sym_tag_t                                     win_all_tag;
  msh_move_t                                        ft_win_move;
  logic                                             ft_win_move_valid;
  logic                                             ft_win_place;
  msh_place_t                                       ft_win_place_move;
  logic                                             ft_ce_invalidate;
  logic                                             ft_ce_target_valid;
  logic             [ WIN_POS_W-1:0]                ft_ce_target_pos;
  logic                                             win_ft_move_ack;
  logic signed      [ WIN_POS_W-1:0]                ft_reg_first_path;
  msh_ft_status_t                                   ft_reg_status;
  msh_ft_profile_t                                  ft_pwr_profile;
  logic                                             ft_pwr_busy;

  msh_fine_timing u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .track_all_mode    (track_all_mode),
      .track_all_guard   (track_all_guard),
      .ft_enable         (ft_enable),
      .track_ft_warm     (track_ft_warm),
      .ce_fft_done       (ce_fft_done),
      .ce_invalidate     (ce_invalidate),
      .fft_ft_ready      (fft_ft_ready),
      .fft_ft_win_pos    (fft_ft_win_pos),
      .fft_ft_exponent   (fft_ft_exponent),
      .fft_ft_branches   (fft_ft_branches),
      .ft_fft_rd         (ft_fft_rd),
      .ft_fft_addr       (ft_fft_addr),
      .fft_ft_data       (fft_ft_data),
      .fft_ft_valid      (fft_ft_valid),
      .ft_fft_done       (ft_fft_done),
      .win_all_boundary  (win_all_boundary),
      .win_all_tag       (win_all_tag),
      .ft_win_move       (ft_win_move),
      .ft_win_move_valid (ft_win_move_valid),
      .ft_win_place      (ft_win_place),
      .ft_win_place_move (ft_win_place_move),
      .win_ft_move_ack   (win_ft_move_ack),
      .ft_ce_invalidate  (ft_ce_invalidate),
      .ft_ce_target_valid(ft_ce_target_valid),
      .ft_ce_target_pos  (ft_ce_target_pos),
      .ft_reg_first_path (ft_reg_first_path),
      .ft_reg_status     (ft_reg_status),
      .ft_pwr_profile    (ft_pwr_profile),
      .ft_pwr_busy       (ft_pwr_busy)
  );

  // The unit's own drop reaches its grid count through the OR of the top
  assign ce_invalidate = drop_q || ft_ce_invalidate;

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  // CIR store and the read pipeline of FFT_CIR_LATENCY clocks
  msh_fft_word_t [       ANTENNAS-1:0] cir_memory     [         MAX_BINS];
  logic          [FFT_CIR_LATENCY-2:0] read_pipe;
  msh_fft_word_t [       ANTENNAS-1:0] data_pipe      [FFT_CIR_LATENCY-1];
  int                                  cir_bins;
  int                                  reads;
  int                                  dones;
  int                                  errors;
  int                                  out_file;
  logic          [      WIN_POS_W-1:0] window_pos;
  logic                                released_q;
  int                                  since_ready;
  logic                                deciding;
  logic                                target_valid_q;
  logic          [      WIN_POS_W-1:0] target_pos_q;
  logic                                invalidate_q;
  logic                                running_q;
  int                                  cycle;
  int                                  drop_at_edge;
  bit                                  log_targets;
  drop_anchor_e                        drop_anchor;
  int                                  drop_offset;
  int                                  drop_edge;
  int                                  ready_edge;
  int                                  boundary_edge;

  // Clock count: read after an edge, it is the number of that edge
  always @(posedge clk) cycle <= cycle + 1;

  // Every drop of the testbench: drop_q rises at the edge numbered drop_at_edge, for one clock.
  // It is updated at the falling edge, so that a command read at a rising edge can still place
  // a drop at the next one without racing the clocked blocks.
  always @(negedge clk) drop_q <= (cycle == drop_at_edge);

  // Place the drop at an edge; false when that edge has passed or another drop is still to come
  function automatic bit place_drop(input int at_edge);
    if (at_edge <= cycle || drop_at_edge > cycle) return 1'b0;
    drop_at_edge = at_edge;
    return 1'b1;
  endfunction

  // Arm a drop that the next load, CIR or boundary places at an offset from its own edge
  task automatic arm_drop(input drop_anchor_e anchor, input int offset);
    if (drop_anchor != DROP_NONE) begin
      $error("drop armed while another is armed");
      errors++;
    end
    drop_anchor = anchor;
    drop_offset = offset;
  endtask

  // Edges of the placed drops, loads, CIRs and boundaries, into sim.log
  always @(posedge clk) begin
    if (drop_q) drop_edge <= cycle;
    if (fft_ft_ready) ready_edge <= cycle;
    if (win_all_boundary) boundary_edge <= cycle;
    if (log_targets) begin
      if (drop_q) $display("edge %0d: drop", cycle);
      if (ce_fft_done) $display("edge %0d: load", cycle);
      if (fft_ft_ready) $display("edge %0d: ready", cycle);
      if (win_all_boundary) $display("edge %0d: boundary", cycle);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe    <= '0;
      fft_ft_valid <= 1'b0;
    end else begin
      read_pipe    <= {read_pipe[FFT_CIR_LATENCY-3:0], ft_fft_rd};
      fft_ft_valid <= read_pipe[FFT_CIR_LATENCY-2];
    end
  end

  always @(posedge clk) begin
    data_pipe[0] <= cir_memory[ft_fft_addr];
    for (int stage = 1; stage < FFT_CIR_LATENCY - 1; stage++) begin
      data_pipe[stage] <= data_pipe[stage-1];
    end
    fft_ft_data <= data_pipe[FFT_CIR_LATENCY-2];
  end

  // A CIR offered in the first clock after a reset is logged, so the test sees that it happened
  always @(posedge clk) begin
    released_q <= rst_n;
    if (rst_n && !released_q && fft_ft_ready) $fdisplay(out_file, "ready_after_reset");
  end

  // Latency from the CIR ready to the done pulse and to the end of the decision, into the log
  always @(posedge clk) begin
    if (fft_ft_ready) begin
      since_ready <= 1;
    end else if (since_ready != 0) begin
      since_ready <= since_ready + 1;
      if (ft_fft_done) $display("latency: ready to done %0d clocks", since_ready);
      if (!ft_pwr_busy) begin
        $display("latency: ready to decision %0d clocks", since_ready);
        since_ready <= 0;
      end
    end
  end

  // Port checks
  always @(posedge clk) begin
    if (rst_n) begin
      if (ft_fft_rd) begin
        reads <= reads + 1;
        if (int'(ft_fft_addr) >= cir_bins) begin
          $error("CIR read beyond N/2: %0d", ft_fft_addr);
          errors <= errors + 1;
        end
      end
      if (ft_fft_done) dones <= dones + 1;
      if (ft_reg_status.withdraw_event) $fdisplay(out_file, "withdraw");
      if (ft_ce_invalidate) $fdisplay(out_file, "invalidate");
    end
  end

  // Target window: it falls exactly in the clock after a drop, and it changes only in a decision
  always @(posedge clk) begin
    target_valid_q <= ft_ce_target_valid;
    target_pos_q   <= ft_ce_target_pos;
    invalidate_q   <= ce_invalidate;
    running_q      <= rst_n;
    if (rst_n && running_q) begin
      if (target_valid_q && !ft_ce_target_valid) begin
        $fdisplay(out_file, "target_drop");
        if (!invalidate_q) begin
          $error("target window fell without a drop");
          errors <= errors + 1;
        end
      end
      if (log_targets && ft_ce_target_valid &&
          (!target_valid_q || ft_ce_target_pos != target_pos_q)) begin
        $fdisplay(out_file, "target_set %0d", ft_ce_target_pos);
      end
      if (invalidate_q && ft_ce_target_valid) begin
        $error("target window valid in the clock after a drop");
        errors <= errors + 1;
      end
      if (!deciding && ft_ce_target_valid &&
          (!target_valid_q || ft_ce_target_pos != target_pos_q)) begin
        $error("target window set outside a decision");
        errors <= errors + 1;
      end
    end
  end

  // One symbol boundary of the window: take a pending move, acknowledge it one clock before the
  // boundary pulse or in the same clock
  task automatic boundary(input int gap, input bit take_allowed, input bit same_clock);
    bit         take;
    msh_place_t taken;
    int         pulse_edge;
    if (drop_anchor == DROP_BOUNDARY) begin
      pulse_edge = cycle + gap + (same_clock ? 1 : 2);
      if (!place_drop(pulse_edge + drop_offset)) begin
        $error("drop %0d clocks from the boundary pulse comes too early", drop_offset);
        errors++;
      end
    end
    repeat (gap) @(posedge clk);
    take  = take_allowed && ft_win_move_valid;
    taken = ft_win_place ? ft_win_place_move : PLACE_W'(ft_win_move);
    if (take && ft_win_place) $fdisplay(out_file, "place %0d", taken);
    if (take && !ft_win_place) $fdisplay(out_file, "move %0d", taken);
    if (!same_clock) begin
      win_ft_move_ack <= take;
      @(posedge clk);
      win_ft_move_ack <= 1'b0;
    end
    win_ft_move_ack <= same_clock && take;
    win_all_boundary <= 1'b1;
    win_all_tag <= '{
        count: '0,
        win_pos: window_pos,
        frame_known: 1'b0,
        sym_in_frame: '0,
        frame: '0,
        weight: '{default: BRANCH_WEIGHT_ONE},
        root: '{default: BRANCH_WEIGHT_ONE}
    };
    if (take) window_pos = window_pos + WIN_POS_W'(taken);
    @(posedge clk);
    win_ft_move_ack  <= 1'b0;
    win_all_boundary <= 1'b0;
    if (drop_anchor == DROP_BOUNDARY) begin
      while (cycle <= drop_at_edge + 1) @(posedge clk);
      @(posedge clk);
      if (drop_edge - boundary_edge != drop_offset) begin
        $error("drop at %0d clocks from the boundary pulse, placed for %0d",
               drop_edge - boundary_edge, drop_offset);
        errors++;
      end
      drop_anchor = DROP_NONE;
    end
  endtask

  task automatic wait_clocks_until_idle();
    int clocks = 0;
    while (ft_pwr_busy) begin
      @(posedge clk);
      clocks++;
      if (clocks > WATCHDOG) begin
        $error("watchdog: fine timing stays busy");
        $finish;
      end
    end
  endtask

  // Serve one CIR; with reset_at >= 0 the reset hits after that many reads
  task automatic serve_cir(input int fd, input int reference, input int exponent,
                           input int reset_at, input bit no_wait, input bit two_lanes,
                           input int second_exponent, input int mask);
    int re;
    int im;
    int second_re;
    int second_im;
    int clocks;
    msh_ft_status_t status;
    logic signed [CIR_BIN_W-1:0] peak_bin;
    logic signed [CIR_BIN_W-1:0] last_bin;
    for (int index = 0; index < cir_bins; index++) begin
      if ($fscanf(fd, "%d %d", re, im) != 2) begin
        $error("short CIR in the stimulus");
        $finish;
      end
      cir_memory[index][0].re = FFT_W'(re);
      cir_memory[index][0].im = FFT_W'(im);
      for (int lane = 1; lane < ANTENNAS; lane++) begin
        if (two_lanes) begin
          if ($fscanf(fd, "%d %d", second_re, second_im) != 2) begin
            $error("short second lane in the stimulus");
            $finish;
          end
        end else begin
          second_re = $signed($urandom_range(65535, 0)) - 32768;
          second_im = $signed($urandom_range(65535, 0)) - 32768;
        end
        cir_memory[index][lane].re = FFT_W'(second_re);
        cir_memory[index][lane].im = FFT_W'(second_im);
      end
    end
    // A drop armed on the CIR counts from the edge that takes fft_ft_ready, 11 edges from here,
    // and one armed on the load from the load, 3 edges from here. The four clocks ahead of the
    // load make room for the earliest offsets from the CIR ready, whose load is taken at ready - 4.
    if (drop_anchor == DROP_READY) begin
      if (no_wait || !place_drop(cycle + 11 + drop_offset)) begin
        $error("drop %0d clocks from the CIR ready cannot be placed", drop_offset);
        errors++;
      end
      repeat (4) @(posedge clk);
    end
    if (drop_anchor == DROP_LOAD && (no_wait || !place_drop(cycle + 3 + drop_offset))) begin
      $error("drop %0d clocks from the load cannot be placed", drop_offset);
      errors++;
    end
    if (!no_wait) begin
      repeat (2) @(posedge clk);
      ce_fft_done <= 1'b1;
      @(posedge clk);
      ce_fft_done <= 1'b0;
      repeat (3) @(posedge clk);
    end
    if (drop_anchor == DROP_LOAD) drop_anchor = DROP_NONE;
    deciding = 1'b1;
    reads = 0;
    dones = 0;
    fft_ft_ready <= 1'b1;
    fft_ft_win_pos <= WIN_POS_W'(reference);
    fft_ft_exponent[0] <= BFP_EXP_W'(exponent);
    fft_ft_branches <= '1;
    if (ANTENNAS > 1) begin
      fft_ft_exponent[ANTENNAS-1] <= two_lanes ? BFP_EXP_W'(second_exponent)
          : BFP_EXP_W'($urandom_range(
          19, 0
      ));
      fft_ft_branches <= two_lanes ? msh_branch_mask_t'(mask) : msh_branch_mask_t'(1);
    end
    @(posedge clk);
    fft_ft_ready <= 1'b0;
    clocks = 0;
    while (dones == 0) begin
      @(posedge clk);
      clocks++;
      if (reset_at >= 0 && reads >= reset_at) begin
        rst_n <= 1'b0;
        repeat (RESET_CLOCKS) @(posedge clk);
        rst_n <= 1'b1;
        deciding = 1'b0;
        return;
      end
      if (clocks > WATCHDOG) begin
        $error("watchdog: no scan done");
        $finish;
      end
    end
    wait_clocks_until_idle();
    @(posedge clk);

    // Log the scan after the armed drop and its effect on the target window
    if (drop_anchor == DROP_READY) begin
      while (cycle <= drop_at_edge + 2) @(posedge clk);
      repeat (4) @(posedge clk);
      if (drop_edge - ready_edge != drop_offset) begin
        $error("drop at %0d clocks from the CIR ready, placed for %0d", drop_edge - ready_edge,
               drop_offset);
        errors++;
      end
      drop_anchor = DROP_NONE;
    end
    if (reads != 2 * cir_bins || dones != 1) begin
      $error("CIR took %0d reads and %0d done pulses, expected %0d and 1", reads, dones,
             2 * cir_bins);
      errors++;
    end
    status   = ft_reg_status;
    peak_bin = status.peak_bin;
    last_bin = status.last_bin;
    $fdisplay(out_file, "scan %0d %0d %0d %0d %0d %0d %0d %0d %0d profile %0d %0d %0d %s",
              status.found, peak_bin, ft_reg_first_path, last_bin, status.energy_fraction,
              status.in_band, status.spread_over_guard, status.clamped, status.request_pending,
              ft_pwr_profile.valid, ft_pwr_profile.first, ft_pwr_profile.spread,
              ft_ce_target_valid ? $sformatf("target 1 %0d", ft_ce_target_pos) : "target 0");
    deciding = 1'b0;
  endtask

  initial begin
    string stim_name;
    string out_name;
    string command;
    int    fd;
    int    a;
    int    b;
    int    c;
    int    d;
    int    e;
    bit    after_reset;

    if (!$value$plusargs("stim=%s", stim_name)) stim_name = "stim.txt";
    if (!$value$plusargs("out=%s", out_name)) out_name = "out.txt";
    fd = $fopen(stim_name, "r");
    out_file = $fopen(out_name, "w");
    if (fd == 0 || out_file == 0) begin
      $error("cannot open %s or %s", stim_name, out_name);
      $finish;
    end

    errors = 0;
    after_reset = 1'b0;
    window_pos = '0;
    cfg = '0;
    track_all_mode = MODE_2K;
    track_all_guard = GUARD_1_32;
    ft_enable = 1'b0;
    track_ft_warm = 1'b0;
    ce_fft_done = 1'b0;
    drop_q = 1'b0;
    cycle = 0;
    drop_at_edge = -1;
    drop_edge = -1;
    ready_edge = -1;
    boundary_edge = -1;
    log_targets = 0;
    drop_anchor = DROP_NONE;
    drop_offset = 0;
    deciding = 1'b0;
    fft_ft_ready = 1'b0;
    fft_ft_win_pos = '0;
    fft_ft_exponent = '0;
    win_all_boundary = 1'b0;
    win_all_tag = '0;
    win_ft_move_ack = 1'b0;
    cir_bins = MAX_BINS;
    since_ready = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    while ($fscanf(
        fd, "%s", command
    ) == 1) begin
      if (command == "cfg") begin
        void'($fscanf(fd, "%d %d %d %d %d", a, b, c, d, e));
        track_all_mode <= msh_mode_e'(a);
        track_all_guard <= msh_guard_e'(b);
        cfg.move_bound <= (MOVE_W - 1)'(c);
        cfg.ft_threshold <= 16'(d);
        cfg.ft_margin <= SAMPLE_CNT_W'(e);
        cir_bins = 1 << (a + 10);
      end else if (command == "warm") begin
        void'($fscanf(fd, "%d", a));
        track_ft_warm <= a[0];
      end else if (command == "drop") begin
        if (!place_drop(cycle + 1)) begin
          $error("drop at the next edge cannot be placed");
          errors++;
        end
        @(posedge clk);
      end else if (command == "cirdrop") begin
        void'($fscanf(fd, "%d", a));
        arm_drop(DROP_READY, a);
      end else if (command == "bounddrop") begin
        void'($fscanf(fd, "%d", a));
        arm_drop(DROP_BOUNDARY, a);
      end else if (command == "targetlog") begin
        log_targets = 1;
      end else if (command == "droplate") begin
        arm_drop(DROP_LOAD, 1);
      end else if (command == "enable") begin
        void'($fscanf(fd, "%d", a));
        ft_enable <= a[0];
      end else if (command == "boundary") begin
        void'($fscanf(fd, "%d %d", a, b));
        boundary(a, 1'b1, b[0]);
      end else if (command == "notake") begin
        boundary(1, 1'b0, 1'b0);
      end else if (command == "cir") begin
        void'($fscanf(fd, "%d %d %d", a, b, c));
        serve_cir(fd, a, b, c, after_reset, 1'b0, 0, 1);
        after_reset = (c >= 0);
      end else if (command == "cir2") begin
        // reference, exponents of both lanes, contributing mask, reset point
        void'($fscanf(fd, "%d %d %d %d %d", a, b, d, e, c));
        if (ANTENNAS < 2) begin
          $error("two-lane CIR in the one-branch build");
          errors++;
          break;
        end
        serve_cir(fd, a, b, c, after_reset, 1'b1, d, e);
        after_reset = (c >= 0);
      end else if (command == "end") begin
        break;
      end else begin
        $error("unknown stimulus command %s", command);
        errors++;
        break;
      end
    end

    repeat (10) @(posedge clk);
    if (errors == 0) $fdisplay(out_file, "end");
    $fclose(out_file);
    if (errors != 0) $error("%0d testbench errors", errors);
    $finish;
  end

endmodule
