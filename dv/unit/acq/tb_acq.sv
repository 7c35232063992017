// Testbench of msh_acquisition: streams a case's samples and checks the result against the case.
// A case file holds one or two branches per line, and a branch the file lacks gets zeros.

module tb_acq;
  import msh_pkg::*;

  localparam int CLOCK_HALF = 5;

  logic                                clk;
  logic                                rst_n;
  msh_sample_t      [    ANTENNAS-1:0] rsmp_out_sample;
  logic                                rsmp_out_valid;
  logic             [SAMPLE_CNT_W-1:0] rsmp_out_count;
  msh_cfg_t                            cfg;
  logic                                track_acq_start;
  logic                                track_acq_warm_start;
  logic signed      [ WARM_GATE_W-1:0] track_acq_gate_first;
  logic signed      [ WARM_GATE_W-1:0] track_acq_gate_last;
  msh_acq_result_t                     track_acq_predicted;
  logic                                track_acq_abort;
  msh_branch_mask_t                    track_acq_branches;
  logic                                acq_track_done;
  logic                                acq_track_fail;
  msh_acq_result_t                     acq_track_result;
  logic                                acq_pwr_busy;
  logic                                hit_abort;

  msh_acquisition u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rsmp_out_sample     (rsmp_out_sample),
      .rsmp_out_valid      (rsmp_out_valid),
      .rsmp_out_count      (rsmp_out_count),
      .cfg                 (cfg),
      .track_acq_start     (track_acq_start),
      .track_acq_warm_start(track_acq_warm_start),
      .track_acq_gate_first(track_acq_gate_first),
      .track_acq_gate_last (track_acq_gate_last),
      .track_acq_predicted (track_acq_predicted),
      .track_acq_abort     (track_acq_abort || hit_abort),
      .track_acq_branches  (track_acq_branches),
      .acq_track_done      (acq_track_done),
      .acq_track_fail      (acq_track_fail),
      .acq_track_result    (acq_track_result),
      .acq_pwr_busy        (acq_pwr_busy)
  );

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  // Case parameters
  string samples_path;
  string name;
  int    count;
  int    count0;
  int mode_auto, mode, guard_auto, guard;
  int thr_mode, thr_guard, timeout;
  int action, start_at, predicted, expect_fail, gate_first, gate_last;
  int exp_mode, exp_guard, true_start, symbol, tol_time, tol_early, cfo, tol_cfo, budget;
  int fail_at, reset_at, abort_at, restart_at, ratio, seed;
  int tick_quality;
  int restart_lag;
  int lanes, branches, exp_branches;
  int check_pairs;
  int abort_hit;

  function automatic int arg(input string key);
    int value;
    if (!$value$plusargs({key, "=%d"}, value)) $fatal(1, "missing plusarg %s", key);
    return value;
  endfunction

  // Sample timing of the resampler: one ADC sample every 4 clocks, and an output on the ADC sample
  // where the distance to the next output time drops below one (ratio in millionths of a sample)
  localparam int CLOCKS_PER_ADC = 4;
  localparam int UNIT = 1000000;
  int distance_q;
  int phase_q;
  function automatic int next_gap();
    int gap;
    gap = 0;
    do begin
      gap += CLOCKS_PER_ADC;
      distance_q -= UNIT;
    end while (distance_q >= UNIT);
    distance_q += ratio;
    return gap;
  endfunction

  int errors;
  int results;
  int sample_index;
  int attempt_first;
  logic [SAMPLE_CNT_W-1:0] latest_count;

  // Warm check contract: the answer comes within WARM_RESULT_CLOCKS of the sample one after the
  // gate's last (predicted window start + N + gate_last), and a result names the peak inside the
  // gate
  localparam int WARM_RESULT_CLOCKS = 96;
  longint clock_count;
  longint gate_end_clock;
  int     gate_end_count;

  initial clock_count = 0;
  always @(posedge clk) clock_count++;

  task automatic check_warm_timing();
    if (action != 1) return;
    $display("WARM %s clocks_after_gate=%0d", name, clock_count - gate_end_clock);
    check(gate_end_clock >= 0, "warm result before the end of its gate");
    check(clock_count - gate_end_clock <= WARM_RESULT_CLOCKS, $sformatf(
          "warm result %0d clocks after the end of its gate", clock_count - gate_end_clock));
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("%s: %s", name, what);
    end
  endtask

  function automatic int wrap_error(input int position, input int reference, input int period);
    int difference;
    difference = (position - reference) & ((1 << SAMPLE_CNT_W) - 1);
    difference = difference % period;
    if (difference > period / 2) difference -= period;
    return difference;
  endfunction

  // Result monitor
  always @(posedge clk) begin
    if (rst_n && acq_track_done) begin
      int used;
      int timing_error;
      int cfo_error;
      int lead;
      results++;
      used = sample_index - attempt_first;
      timing_error = wrap_error(int'(acq_track_result.symbol_start), true_start, symbol);
      // offsets a whole carrier apart read as the same fraction
      cfo_error = int'($signed(16'(int'(acq_track_result.frac_cfo) - cfo)));
      lead = int'($signed(acq_track_result.symbol_start - latest_count));
      $write("RESULT %s done mode=%0d guard=%0d timing_error=%0d cfo_error=%0d/65536 ", name,
             acq_track_result.mode, acq_track_result.guard, timing_error, cfo_error);
      $display("quality=%0d samples=%0d symbols=%0.2f lead=%0d", acq_track_result.quality, used,
               real'(used) / real'(symbol), lead);
      check(!expect_fail, "done where a failure was expected");
      check(int'(acq_track_result.mode) == exp_mode, "mode");
      check(int'(acq_track_result.guard) == exp_guard, "guard");
      check(timing_error >= -tol_early && timing_error <= tol_time, "coarse timing");
      if (action == 1) begin
        int peak;
        peak = int'($signed(acq_track_result.symbol_start - SAMPLE_CNT_W'(predicted))) - symbol;
        $display("WARM %s peak=%0d gate=%0d..%0d", name, peak, gate_first, gate_last);
        check(peak >= gate_first && peak <= gate_last, $sformatf(
              "warm result names a peak %0d samples after the predicted symbol end", peak));
        check_warm_timing();
      end
      check(cfo_error >= -tol_cfo && cfo_error <= tol_cfo, "fractional offset");
      $display("BRANCHES %s %0d", name, acq_track_result.branches);
      check(int'(acq_track_result.branches) == exp_branches, "branches of the result");
      check(used <= budget, "acquisition budget");
      check(lead > 0, "window start not in the future");
      check(int'(acq_track_result.quality) >= thr_guard, "quality below the guard threshold");
    end
    if (rst_n && acq_track_fail) begin
      int used;
      results++;
      used = sample_index - attempt_first;
      $display("RESULT %s fail samples=%0d", name, used);
      check(expect_fail != 0, "failure where a result was expected");
      if (fail_at > 0) check(used >= fail_at - 1 && used <= fail_at + 1, "timeout sample");
      // a warm check that cannot cover its gate fails before the gate ends
      if (gate_end_clock >= 0) check_warm_timing();
    end
    if (rst_n) check(!(acq_track_done && acq_track_fail), "done and fail together");
  end

  // On a channel whose prefix gives one sharp excursion, the mode pair and the latest pair of the
  // span both read the stream's guard at every decision
  always @(posedge clk) begin
    if (rst_n && check_pairs != 0 && u_dut.u_msh_acquisition_chk.decide_last) begin
      $display(
          "PAIRS %s mode=%0d/%0d span=%0d/%0d", name, u_dut.u_msh_acquisition_chk.mode_pair_valid,
          u_dut.u_msh_acquisition_chk.mode_pair_guard, u_dut.u_msh_acquisition_chk.span_pair_valid,
          u_dut.u_msh_acquisition_chk.span_pair_guard);
      check(
          u_dut.u_msh_acquisition_chk.mode_pair_valid
            && int'(u_dut.u_msh_acquisition_chk.mode_pair_guard) == exp_guard,
          "mode pair guard");
      check(
          u_dut.u_msh_acquisition_chk.span_pair_valid
            && int'(u_dut.u_msh_acquisition_chk.span_pair_guard) == exp_guard,
          "span pair guard");
    end
  end

  // Abort in the clock in which a mode tracker pairs. The pair is registered in the next clock,
  // where the stage no longer runs, so the sequencer must never take it, and the unit stays idle
  // without a result until the new start.
  logic hit_dropped;
  logic hit_restarted;
  initial hit_restarted = 1'b0;

  always @(negedge clk) begin
    if (hit_abort) begin
      hit_abort   <= 1'b0;
      hit_dropped <= 1'b1;
      $display("DROPPED %s hit=%0h at sample %0d", name, u_dut.u_pairs.u_mode.hit_q, sample_index);
      check(u_dut.u_pairs.u_mode.hit_q != '0, "pair not registered after the abort");
      check(!u_dut.u_pairs.u_mode.ctrl_run, "mode stage still runs after the abort");
    end else if (rst_n && abort_hit != 0 && !hit_dropped && u_dut.u_pairs.u_mode.hit != '0) begin
      hit_abort <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && hit_dropped && !hit_restarted) begin
      check(u_dut.mode_hit == '0, "dropped pair taken");
      check(!acq_pwr_busy, "busy after the abort on a pair");
      check(!acq_track_done && !acq_track_fail, "result after the abort on a pair");
    end
  end

  // Timeout tick in the quality divide. The tick phase against the end of an attempt depends on
  // the stream, so we load the period counter with its last count once the attempt is there and
  // lower the timeout to one period, which makes the next accepted sample a timeout tick.
  int quality_ticks;
  initial quality_ticks = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_msh_acquisition_chk.timeout && u_dut.u_msh_acquisition_chk.state_quality)
      quality_ticks++;
  end

  task automatic place_quality_tick();
    @(posedge clk iff u_dut.u_msh_acquisition_chk.state_quality);
    @(negedge clk);
    cfg.acq_timeout = 8'd1;
    force u_dut.tick_q = u_dut.tick_length - 1'b1;
    @(posedge clk iff u_dut.corr_accept);
    @(negedge clk);
    release u_dut.tick_q;
  endtask

  task automatic pulse_start();
    if (action == 0) track_acq_start = 1'b1;
    else track_acq_warm_start = 1'b1;
    @(negedge clk);
    track_acq_start = 1'b0;
    track_acq_warm_start = 1'b0;
  endtask

  initial begin
    int fd;
    int re;
    int im;
    int gap;
    int re1;
    int im1;
    samples_path = "";
    name = "";
    void'($value$plusargs("samples=%s", samples_path));
    void'($value$plusargs("name=%s", name));
    count = arg("count");
    count0 = arg("count0");
    mode_auto = arg("mode_auto");
    mode = arg("mode");
    guard_auto = arg("guard_auto");
    guard = arg("guard");
    thr_mode = arg("thr_mode");
    thr_guard = arg("thr_guard");
    timeout = arg("timeout");
    action = arg("action");
    start_at = arg("start_at");
    predicted = arg("predicted");
    expect_fail = arg("expect");
    exp_mode = arg("exp_mode");
    exp_guard = arg("exp_guard");
    true_start = arg("true_start");
    symbol = arg("symbol");
    tol_time = arg("tol_time");
    tol_early = arg("tol_early");
    cfo = arg("cfo");
    tol_cfo = arg("tol_cfo");
    budget = arg("budget");
    fail_at = arg("fail_at");
    reset_at = arg("reset_at");
    abort_at = arg("abort_at");
    restart_at = arg("restart_at");
    ratio = arg("ratio");
    seed = arg("seed");
    tick_quality = arg("tick_quality");
    if (!$value$plusargs("lanes=%d", lanes)) lanes = 1;
    if (!$value$plusargs("restart_lag=%d", restart_lag)) restart_lag = 0;
    if (!$value$plusargs("branches=%d", branches)) branches = 1;
    if (!$value$plusargs("exp_branches=%d", exp_branches)) exp_branches = branches;
    if (!$value$plusargs("check_pairs=%d", check_pairs)) check_pairs = 0;
    if (!$value$plusargs("abort_hit=%d", abort_hit)) abort_hit = 0;
    if (branches >= (1 << ANTENNAS)) $fatal(1, "%s: branches beyond the build", name);
    distance_q = UNIT + (seed * 7919) % ratio;
    gate_end_clock = -1;
    gate_first = arg("gate_first");
    gate_last = arg("gate_last");
    gate_end_count = predicted + (2048 << mode) + gate_last;

    cfg = '0;
    cfg.mode_auto = 1'(mode_auto);
    cfg.mode = msh_mode_e'(mode);
    cfg.guard_auto = 1'(guard_auto);
    cfg.guard = msh_guard_e'(guard);
    cfg.acq_mode_threshold = 16'(thr_mode);
    cfg.acq_guard_threshold = 16'(thr_guard);
    cfg.acq_timeout = 8'(timeout);
    track_acq_predicted = '0;
    track_acq_predicted.mode = msh_mode_e'(mode);
    track_acq_predicted.guard = msh_guard_e'(guard);
    track_acq_predicted.symbol_start = SAMPLE_CNT_W'(predicted);
    track_acq_start = 1'b0;
    track_acq_warm_start = 1'b0;
    track_acq_gate_first = WARM_GATE_W'(gate_first);
    track_acq_gate_last = WARM_GATE_W'(gate_last);
    track_acq_abort = 1'b0;
    hit_abort = 1'b0;
    hit_dropped = 1'b0;
    track_acq_branches = ANTENNAS'(branches);
    rsmp_out_valid = 1'b0;
    rsmp_out_sample = '0;
    rsmp_out_count = '0;
    errors = 0;
    results = 0;
    attempt_first = start_at;

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (tick_quality != 0) begin
      fork
        place_quality_tick();
      join_none
    end

    fd = $fopen(samples_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", samples_path);
    for (sample_index = 0; sample_index < count; sample_index++) begin
      if (lanes == 2) begin
        if ($fscanf(fd, "%d %d %d %d\n", re, im, re1, im1) != 4) begin
          $fatal(1, "%s: short sample file", name);
        end
      end else begin
        if ($fscanf(fd, "%d %d\n", re, im) != 2) $fatal(1, "%s: short sample file", name);
        re1 = 0;
        im1 = 0;
      end
      gap = next_gap();
      if (sample_index == start_at) begin
        pulse_start();
        gap--;
      end
      if (sample_index == abort_at) begin
        // abort, check the unit went idle, then start again a few samples later
        track_acq_abort = 1'b1;
        @(negedge clk);
        track_acq_abort = 1'b0;
        check(!acq_pwr_busy, "busy after abort");
        restart_at = abort_at + 50;
        gap--;
      end
      if (hit_dropped && restart_at < 0) restart_at = sample_index + 50;
      if (sample_index == restart_at) begin
        // a new start, while busy or after an abort, counts the budget from here. It comes
        // restart_lag clocks into the gap before the sample.
        attempt_first = sample_index;
        if (abort_hit != 0) begin
          check(results == 0, "result before the start after the dropped pair");
          hit_restarted = 1'b1;
        end
        repeat (restart_lag) @(negedge clk);
        pulse_start();
        gap -= 1 + restart_lag;
      end
      if (sample_index == reset_at) begin
        // reset in mid-stream, then a sample and a new start in the first clock after it
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        attempt_first = sample_index + 1;
        if (action == 0) track_acq_start = 1'b1;
        gap = 1;
      end
      repeat (gap - 1) @(negedge clk);
      rsmp_out_valid = 1'b1;
      rsmp_out_sample[0].re = SAMPLE_W'(re);
      rsmp_out_sample[0].im = SAMPLE_W'(im);
      if (ANTENNAS > 1) begin
        rsmp_out_sample[ANTENNAS-1].re = SAMPLE_W'(re1);
        rsmp_out_sample[ANTENNAS-1].im = SAMPLE_W'(im1);
      end
      rsmp_out_count = SAMPLE_CNT_W'(count0 + sample_index);
      latest_count   = rsmp_out_count;
      if (int'(rsmp_out_count) == (gate_end_count & ((1 << SAMPLE_CNT_W) - 1))) begin
        gate_end_clock = clock_count;
      end
      @(negedge clk);
      rsmp_out_valid  = 1'b0;
      track_acq_start = 1'b0;
      if (results != 0) break;
    end
    $fclose(fd);
    repeat (200) @(negedge clk);
    check(results == 1, $sformatf("expected one result, saw %0d", results));
    if (abort_hit != 0) check(hit_restarted, "no mode pair to abort on");
    if (tick_quality != 0) begin
      $display("QUALITY_TICK %s ticks=%0d", name, quality_ticks);
      check(quality_ticks > 0, "no timeout tick in the quality divide");
    end
    if (errors != 0) $fatal(1, "%s: %0d errors", name, errors);
    $display("PASS %s", name);
    $finish;
  end

endmodule
