// Resampler testbench: plays a stimulus file and logs every output sample with its count

module tb_msh_resampler;
  import msh_pkg::*;

  localparam int EVENT_SAMPLE = 0;
  localparam int EVENT_RATE = 1;
  localparam int EVENT_RESET = 2;
  localparam int EVENT_ENABLE = 3;
  // per-branch events of branch b carry kind + b * EVENT_BRANCH_STEP
  localparam int EVENT_BRANCH_STEP = 16;

  logic                                              clk;
  logic                                              rst_n;
  msh_sample_t      [      ANTENNAS-1:0]             cond_rsmp_sample;
  logic                                              cond_rsmp_valid;
  msh_branch_mask_t                                  pwr_branch_front_enable;
  msh_cfg_t                                          cfg;
  logic             [PREFILTER_TAPS-1:0][COEF_W-1:0] map_rsmp_coef;
  logic signed      [        RATE_W-1:0]             track_rsmp_rate_corr;
  logic                                              track_rsmp_rate_load;
  msh_sample_t      [      ANTENNAS-1:0]             rsmp_out_sample;
  logic                                              rsmp_out_valid;
  logic             [  SAMPLE_CNT_W-1:0]             rsmp_out_count;
  logic             [      ANTENNAS-1:0]             clk_branch;
  msh_branch_mask_t                                  rsmp_pwr_branch_busy;

  int                                                cycle;
  int                                                last_cycle;

  msh_resampler dut (
      .clk                    (clk),
      .clk_branch             (clk_branch),
      .rst_n                  (rst_n),
      .cond_rsmp_sample       (cond_rsmp_sample),
      .cond_rsmp_valid        (cond_rsmp_valid),
      .pwr_branch_front_enable(pwr_branch_front_enable),
      .cfg                    (cfg),
      .map_rsmp_coef          (map_rsmp_coef),
      .track_rsmp_rate_corr   (track_rsmp_rate_corr),
      .track_rsmp_rate_load   (track_rsmp_rate_load),
      .rsmp_out_sample        (rsmp_out_sample),
      .rsmp_out_valid         (rsmp_out_valid),
      .rsmp_out_count         (rsmp_out_count),
      .rsmp_pwr_branch_busy   (rsmp_pwr_branch_busy)
  );

  // Branch clocks as the top gates them, so a branch that is off really stops
  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch_clock
    msh_clock_gate u_branch_clock_gate (
        .clk        (clk),
        .enable     (pwr_branch_front_enable[branch] | rsmp_pwr_branch_busy[branch]),
        .test_enable(1'b0),
        .clk_gated  (clk_branch[branch])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    last_cycle = 0;
    cycle = 0;
    wait (last_cycle > 0);
    forever begin
      @(posedge clk);
      if (cycle > last_cycle + 16) $fatal(1, "watchdog: stimulus did not finish");
    end
  end

  initial begin
    string stim_path;
    string out_path;
    int stim;
    int out;
    int code;
    longint rate_nominal;
    int coef_value;
    int event_cycle;
    int event_kind;
    int event_branch;
    longint event_a;
    longint event_b;
    logic have_event;
    // printed from plain variables, the simulator mis-prints a struct field at bit 0
    int out_re;
    int out_im;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim=FILE");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "missing +out=FILE");
    stim = $fopen(stim_path, "r");
    if (stim == 0) $fatal(1, "cannot open %s", stim_path);
    out = $fopen(out_path, "w");
    if (out == 0) $fatal(1, "cannot open %s", out_path);

    code = $fscanf(stim, "cfg %d %d\n", rate_nominal, last_cycle);
    if (code != 2) $fatal(1, "bad stimulus header");
    cfg = '0;
    cfg.rate_nominal = rate_nominal[RATE_W-1:0];
    for (int tap = 0; tap < PREFILTER_TAPS; tap++) begin
      code = $fscanf(stim, "%d", coef_value);
      if (code != 1) $fatal(1, "bad coefficient %0d", tap);
      map_rsmp_coef[tap] = coef_value[COEF_W-1:0];
    end

    // a defined falling edge, whatever the start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cond_rsmp_valid = 1'b0;
    cond_rsmp_sample = '0;
    pwr_branch_front_enable = '1;
    track_rsmp_rate_load = 1'b0;
    track_rsmp_rate_corr = '0;

    have_event = $fscanf(stim, "%d %d %d %d\n", event_cycle, event_kind, event_a, event_b) == 4;
    for (cycle = 0; cycle <= last_cycle; cycle++) begin
      @(negedge clk);
      rst_n = 1'b1;
      cond_rsmp_valid = 1'b0;
      for (int branch = 0; branch < ANTENNAS; branch++) begin
        cond_rsmp_sample[branch] = msh_sample_t'($urandom);
      end
      track_rsmp_rate_load = 1'b0;
      track_rsmp_rate_corr = RATE_W'($urandom);
      while (have_event && event_cycle == cycle) begin
        event_branch = event_kind / EVENT_BRANCH_STEP;
        event_kind   = event_kind % EVENT_BRANCH_STEP;
        if (event_branch >= ANTENNAS) $fatal(1, "event for branch %0d in this build", event_branch);
        case (event_kind)
          EVENT_SAMPLE: begin
            cond_rsmp_valid = 1'b1;
            cond_rsmp_sample[event_branch].re = event_a[SAMPLE_W-1:0];
            cond_rsmp_sample[event_branch].im = event_b[SAMPLE_W-1:0];
          end
          EVENT_RATE: begin
            track_rsmp_rate_load = 1'b1;
            track_rsmp_rate_corr = event_a[RATE_W-1:0];
          end
          EVENT_RESET: rst_n = 1'b0;
          EVENT_ENABLE: pwr_branch_front_enable = event_a[ANTENNAS-1:0];
          default: $fatal(1, "unknown event kind %0d", event_kind);
        endcase
        have_event = $fscanf(stim, "%d %d %d %d\n", event_cycle, event_kind, event_a, event_b) == 4;
      end
      if (have_event && event_cycle < cycle) $fatal(1, "stimulus out of order at %0d", event_cycle);

      // outputs as the next rising edge sees them
      #4;
      if (rsmp_out_valid) begin
        out_re = int'(rsmp_out_sample[0].re);
        out_im = int'(rsmp_out_sample[0].im);
        $fwrite(out, "O %0d %0d %0d %0d\n", cycle, rsmp_out_count, out_re, out_im);
        for (int branch = 1; branch < ANTENNAS; branch++) begin
          out_re = int'(rsmp_out_sample[branch].re);
          out_im = int'(rsmp_out_sample[branch].im);
          $fwrite(out, "P %0d %0d %0d %0d %0d\n", branch, cycle, rsmp_out_count, out_re, out_im);
        end
      end
    end
    if (have_event) $fatal(1, "events left after the last cycle");
    $fwrite(out, "E %0d\n", last_cycle);
    $fclose(out);
    $fclose(stim);
    $finish;
  end

endmodule
