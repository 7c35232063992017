// Testbench of msh_acq_pair: plays a case one clock a line and checks the tracker's pair in the
// clock of its entry, ahead of the register that the sequencer reads, against the line's expected
// pair from the reference model. A line with its reset field set holds rst_n low for that clock,
// and no pair may show in it.

module tb_acq_pair;
  import msh_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int SETTLE = 1;

  logic                          clk;
  logic                          rst_n;
  logic                          ctrl_flush;
  logic                          ctrl_seed;
  msh_mode_e                     ctrl_mode;
  logic       [SAMPLE_CNT_W-1:0] seed_pos;
  logic                          seed_strong;
  msh_guard_e                    seed_guard;
  logic                          entry_here;
  logic                          entry_above;
  logic                          entry_strong;
  logic       [SAMPLE_CNT_W-1:0] entry_pos;
  logic                          pair_hit;
  msh_guard_e                    pair_guard;
  logic       [SAMPLE_CNT_W-1:0] pair_pos;
  logic                          pair_strong;

  msh_acq_pair u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl_flush  (ctrl_flush),
      .ctrl_seed   (ctrl_seed),
      .ctrl_mode   (ctrl_mode),
      .seed_pos    (seed_pos),
      .seed_strong (seed_strong),
      .seed_guard  (seed_guard),
      .entry_here  (entry_here),
      .entry_above (entry_above),
      .entry_strong(entry_strong),
      .entry_pos   (entry_pos),
      .pair_hit    (pair_hit),
      .pair_guard  (pair_guard),
      .pair_pos    (pair_pos),
      .pair_strong (pair_strong)
  );

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  string name;
  string path;
  int    errors;
  int    hits;
  int    clocks;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      // every mismatch of the case is listed, and the count fails it at the end
      $display("ERROR %s: clock %0d: %s", name, clocks, what);
    end
  endtask

  initial begin
    int fd;
    int mode;
    int lines;
    int reset, flush, seed, seed_at, seed_is_strong, seed_code, here, above, is_strong, pos;
    int exp_hit, exp_guard, exp_pos, exp_strong;
    if (!$value$plusargs("name=%s", name)) $fatal(1, "missing plusarg name");
    if (!$value$plusargs("case=%s", path)) $fatal(1, "missing plusarg case");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(fd, "mode %d clocks %d\n", mode, lines) != 2) $fatal(1, "%s: no mode line", name);

    ctrl_mode = msh_mode_e'(mode);
    ctrl_flush = 1'b0;
    ctrl_seed = 1'b0;
    seed_pos = '0;
    seed_strong = 1'b0;
    seed_guard = GUARD_1_32;
    entry_here = 1'b0;
    entry_above = 1'b0;
    entry_strong = 1'b0;
    entry_pos = '0;
    errors = 0;
    hits = 0;
    clocks = 0;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        reset,
        flush,
        seed,
        seed_at,
        seed_is_strong,
        seed_code,
        here,
        above,
        is_strong,
        pos,
        exp_hit,
        exp_guard,
        exp_pos,
        exp_strong
    ) == 14) begin
      rst_n = !1'(reset);
      ctrl_flush = 1'(flush);
      ctrl_seed = 1'(seed);
      seed_pos = SAMPLE_CNT_W'(seed_at);
      seed_strong = 1'(seed_is_strong);
      seed_guard = msh_guard_e'(seed_code);
      entry_here = 1'(here);
      entry_above = 1'(above);
      entry_strong = 1'(is_strong);
      entry_pos = SAMPLE_CNT_W'(pos);
      #(SETTLE);
      check(pair_hit == 1'(exp_hit), $sformatf(
            "pair %0d (guard %0d, position %0d, strength %0d), model %0d (%0d, %0d, %0d)",
            pair_hit,
            pair_guard,
            pair_pos,
            pair_strong,
            exp_hit,
            exp_guard,
            exp_pos,
            exp_strong
            ));
      if (exp_hit != 0 && pair_hit) begin
        hits++;
        check(int'(pair_guard) == exp_guard, $sformatf("guard %0d, model %0d", pair_guard, exp_guard
              ));
        check(int'(pair_pos) == exp_pos, $sformatf("position %0d, model %0d", pair_pos, exp_pos));
        check(pair_strong == 1'(exp_strong), $sformatf(
              "strength %0d, model %0d", pair_strong, exp_strong));
      end
      @(negedge clk);
      clocks++;
    end
    if (!$feof(fd)) $fatal(1, "%s: unparsed line after clock %0d", name, clocks);
    $fclose(fd);
    if (clocks == 0) $fatal(1, "%s: no clocks in the case", name);
    if (clocks != lines) $fatal(1, "%s: %0d clocks played of %0d", name, clocks, lines);
    $display("RESULT %s clocks=%0d pairs=%0d errors=%0d", name, clocks, hits, errors);
    if (errors != 0) $fatal(1, "%s: %0d errors", name, errors);
    $display("PASS %s", name);
    $finish;
  end

endmodule
