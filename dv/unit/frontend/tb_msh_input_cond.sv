// Input conditioning testbench: plays a stimulus file through a tuner model per branch and logs
// every output, drop, gain change and level change

module tb_msh_input_cond;
  import msh_pkg::*;

  localparam int EVENT_ADC = 0;
  localparam int EVENT_NCO = 1;
  localparam int EVENT_RESET = 2;
  localparam int EVENT_ANALOG = 3;
  localparam int EVENT_AGC = 4;
  localparam int EVENT_RESTORE = 5;
  localparam int EVENT_SNAPSHOT = 6;
  localparam int EVENT_LOOP_RESTORE = 7;
  localparam int EVENT_ENABLE = 8;
  // per-branch events of branch b carry kind + b * EVENT_BRANCH_STEP
  localparam int EVENT_BRANCH_STEP = 16;
  localparam int TUNER_WORDS = 1 << GAIN_W;
  localparam int TUNER_SHIFT = 36;
  localparam int MAX_CYCLES = 1 << 22;
  localparam longint ADC_MAX = (longint'(1) <<< (ADC_W - 1)) - 1;

  logic clk;
  logic rst_n;
  logic signed [ANTENNAS-1:0][ADC_W-1:0] adc_i;
  logic signed [ANTENNAS-1:0][ADC_W-1:0] adc_q;
  logic adc_valid;
  msh_branch_mask_t pwr_branch_front_enable;
  msh_cfg_t cfg;
  logic signed [NCO_FREQ_W-1:0] track_cond_nco_freq;
  logic track_cond_nco_load;
  logic cond_gain_restore;
  logic [ANTENNAS-1:0][GAIN_W-1:0] cond_gain_restore_value;
  logic cond_loop_restore;
  msh_cond_retain_t [ANTENNAS-1:0] cond_loop_restore_value;
  msh_cond_retain_t [ANTENNAS-1:0] cond_loop_state;
  // the retention register of the power controller
  msh_cond_retain_t [ANTENNAS-1:0] retained;
  msh_sample_t [ANTENNAS-1:0] cond_rsmp_sample;
  logic cond_rsmp_valid;
  logic [ANTENNAS-1:0][GAIN_W-1:0] cond_tuner_gain;
  logic cond_tuner_gain_valid;
  logic signed [ANTENNAS-1:0][BRANCH_LEVEL_W-1:0] cond_reg_level;
  logic cond_reg_adc_drop;
  logic [ANTENNAS-1:0] clk_branch;
  msh_branch_mask_t cond_pwr_branch_busy;

  // tuner: gain table in Q.16 and the word each branch's tuner holds in each clock
  longint tuner_table[TUNER_WORDS];
  logic [GAIN_W-1:0] tuner_word[ANTENNAS][MAX_CYCLES];

  int cycle;
  int last_cycle;

  msh_input_cond dut (
      .clk                    (clk),
      .clk_branch             (clk_branch),
      .rst_n                  (rst_n),
      .adc_i                  (adc_i),
      .adc_q                  (adc_q),
      .adc_valid              (adc_valid),
      .pwr_branch_front_enable(pwr_branch_front_enable),
      .cfg                    (cfg),
      .track_cond_nco_freq    (track_cond_nco_freq),
      .track_cond_nco_load    (track_cond_nco_load),
      .cond_gain_restore      (cond_gain_restore),
      .cond_gain_restore_value(cond_gain_restore_value),
      .cond_loop_restore      (cond_loop_restore),
      .cond_loop_restore_value(cond_loop_restore_value),
      .cond_loop_state        (cond_loop_state),
      .cond_rsmp_sample       (cond_rsmp_sample),
      .cond_rsmp_valid        (cond_rsmp_valid),
      .cond_tuner_gain        (cond_tuner_gain),
      .cond_tuner_gain_valid  (cond_tuner_gain_valid),
      .cond_reg_level         (cond_reg_level),
      .cond_reg_adc_drop      (cond_reg_adc_drop),
      .cond_pwr_branch_busy   (cond_pwr_branch_busy)
  );

  // Branch clocks as the top gates them, so a branch that is off really stops
  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch_clock
    msh_clock_gate u_branch_clock_gate (
        .clk        (clk),
        .enable     (pwr_branch_front_enable[branch] | cond_pwr_branch_busy[branch]),
        .test_enable(1'b0),
        .clk_gated  (clk_branch[branch])
    );
  end

  // Tuner law from the table, then the ADC's rounding and clipping
  function automatic logic signed [ADC_W-1:0] tuner_adc(int level, logic [GAIN_W-1:0] word);
    longint scaled;
    scaled = longint'(level) * tuner_table[word] * ADC_MAX;
    scaled = (scaled + (longint'(1) <<< (TUNER_SHIFT - 1))) >>> TUNER_SHIFT;
    if (scaled > ADC_MAX) scaled = ADC_MAX;
    if (scaled < -ADC_MAX) scaled = -ADC_MAX;
    return ADC_W'(scaled);
  endfunction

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
    int dc_enable;
    int iq_enable;
    int nco_offset;
    int manual_gain;
    int agc_enable;
    int agc_target;
    int agc_shift;
    int tuner_delay;
    int tuner_start;
    logic [GAIN_W-1:0] held_word[ANTENNAS];
    int event_cycle;
    int event_kind;
    int event_branch;
    int event_a;
    int event_b;
    logic have_event;
    logic [GAIN_W-1:0] last_gain[ANTENNAS];
    int last_level[ANTENNAS];
    int level;
    // printed from plain variables, the simulator mis-prints a struct field at bit 0
    int out_re;
    int out_im;
    int state_dc_i;
    int state_dc_q;
    int state_dc_stage;
    int state_gain;
    int state_phase;
    logic snapshot;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim=FILE");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "missing +out=FILE");
    stim = $fopen(stim_path, "r");
    if (stim == 0) $fatal(1, "cannot open %s", stim_path);
    out = $fopen(out_path, "w");
    if (out == 0) $fatal(1, "cannot open %s", out_path);

    code = $fscanf(
        stim,
        "cfg %d %d %d %d %d %d %d %d %d %d\n",
        dc_enable,
        iq_enable,
        nco_offset,
        manual_gain,
        last_cycle,
        agc_enable,
        agc_target,
        agc_shift,
        tuner_delay,
        tuner_start
    );
    if (code != 10) $fatal(1, "bad stimulus header");
    if (last_cycle >= MAX_CYCLES || tuner_delay < 1) $fatal(1, "bad run length or tuner delay");
    for (int word = 0; word < TUNER_WORDS; word++) begin
      if ($fscanf(stim, "%d", tuner_table[word]) != 1) $fatal(1, "bad tuner table");
    end
    cfg = '0;
    cfg.dc_enable = dc_enable[0];
    cfg.iq_enable = iq_enable[0];
    cfg.nco_offset = nco_offset[NCO_FREQ_W-1:0];
    cfg.agc_manual_gain = manual_gain[GAIN_W-1:0];
    cfg.agc_enable = agc_enable[0];
    cfg.agc_target = agc_target[15:0];
    cfg.agc_shift = agc_shift[3:0];
    cfg.rate_nominal = 32'h7000_0000;

    // a defined falling edge, whatever the start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_i = '0;
    adc_q = '0;
    pwr_branch_front_enable = '1;
    track_cond_nco_load = 1'b0;
    track_cond_nco_freq = '0;
    cond_gain_restore = 1'b0;
    cond_gain_restore_value = '0;
    cond_loop_restore = 1'b0;
    cond_loop_restore_value = '0;
    retained = '0;
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      last_gain[branch]  = '0;
      last_level[branch] = 0;
      held_word[branch]  = GAIN_W'(tuner_start);
    end

    have_event = $fscanf(stim, "%d %d %d %d\n", event_cycle, event_kind, event_a, event_b) == 4;
    for (cycle = 0; cycle <= last_cycle; cycle++) begin
      @(negedge clk);
      rst_n = 1'b1;
      adc_valid = 1'b0;
      track_cond_nco_load = 1'b0;
      track_cond_nco_freq = NCO_FREQ_W'($urandom);
      cond_gain_restore = 1'b0;
      cond_loop_restore = 1'b0;
      for (int branch = 0; branch < ANTENNAS; branch++) begin
        adc_i[branch] = ADC_W'($urandom);
        adc_q[branch] = ADC_W'($urandom);
        cond_gain_restore_value[branch] = GAIN_W'($urandom);
        cond_loop_restore_value[branch] = $bits(msh_cond_retain_t)'({$urandom, $urandom, $urandom});
      end
      snapshot = 1'b0;
      while (have_event && event_cycle == cycle) begin
        event_branch = event_kind / EVENT_BRANCH_STEP;
        event_kind   = event_kind % EVENT_BRANCH_STEP;
        if (event_branch >= ANTENNAS) $fatal(1, "event for branch %0d in this build", event_branch);
        case (event_kind)
          EVENT_ADC: begin
            adc_valid = 1'b1;
            adc_i[event_branch] = event_a[ADC_W-1:0];
            adc_q[event_branch] = event_b[ADC_W-1:0];
          end
          EVENT_NCO: begin
            track_cond_nco_load = 1'b1;
            track_cond_nco_freq = event_a[NCO_FREQ_W-1:0];
          end
          EVENT_RESET: rst_n = 1'b0;
          EVENT_ANALOG: begin
            adc_valid = 1'b1;
            adc_i[event_branch] = tuner_adc(
                event_a,
                cycle >= tuner_delay ? tuner_word[event_branch][cycle-tuner_delay] :
                    GAIN_W'(tuner_start)
            );
            adc_q[event_branch] = tuner_adc(
                event_b,
                cycle >= tuner_delay ? tuner_word[event_branch][cycle-tuner_delay] :
                    GAIN_W'(tuner_start)
            );
          end
          EVENT_AGC: begin
            cfg.agc_enable = event_a[0];
            cfg.agc_shift = event_a[4:1];
            cfg.agc_manual_gain = event_b[GAIN_W-1:0];
          end
          EVENT_RESTORE: begin
            cond_gain_restore = 1'b1;
            cond_gain_restore_value[event_branch] = event_a[GAIN_W-1:0];
          end
          EVENT_SNAPSHOT: snapshot = 1'b1;
          EVENT_LOOP_RESTORE: begin
            cond_loop_restore = 1'b1;
            cond_loop_restore_value = retained;
          end
          EVENT_ENABLE: pwr_branch_front_enable = event_a[ANTENNAS-1:0];
          default: $fatal(1, "unknown event kind %0d", event_kind);
        endcase
        have_event = $fscanf(stim, "%d %d %d %d\n", event_cycle, event_kind, event_a, event_b) == 4;
      end
      if (have_event && event_cycle < cycle) $fatal(1, "stimulus out of order at %0d", event_cycle);

      // outputs as the next rising edge sees them
      #4;
      if (cond_rsmp_valid) begin
        out_re = int'(cond_rsmp_sample[0].re);
        out_im = int'(cond_rsmp_sample[0].im);
        $fwrite(out, "O %0d %0d %0d\n", cycle, out_re, out_im);
        for (int branch = 1; branch < ANTENNAS; branch++) begin
          out_re = int'(cond_rsmp_sample[branch].re);
          out_im = int'(cond_rsmp_sample[branch].im);
          $fwrite(out, "P %0d %0d %0d %0d\n", branch, cycle, out_re, out_im);
        end
      end
      if (cond_reg_adc_drop) $fwrite(out, "D %0d\n", cycle);
      if (snapshot) begin
        retained = cond_loop_state;
        state_dc_i = int'(cond_loop_state[0].dc_i);
        state_dc_q = int'(cond_loop_state[0].dc_q);
        state_dc_stage = int'(cond_loop_state[0].dc_stage);
        state_gain = int'(cond_loop_state[0].iq_gain);
        state_phase = int'(cond_loop_state[0].iq_phase);
        $fwrite(out, "S %0d %0d %0d %0d %0d %0d\n", cycle, state_dc_i, state_dc_q, state_dc_stage,
                state_gain, state_phase);
      end
      for (int branch = 0; branch < ANTENNAS; branch++) begin
        if (cond_tuner_gain[branch] != last_gain[branch]) begin
          if (branch == 0) $fwrite(out, "G %0d %0d\n", cycle, cond_tuner_gain[0]);
          else $fwrite(out, "H %0d %0d %0d\n", branch, cycle, cond_tuner_gain[branch]);
          last_gain[branch] = cond_tuner_gain[branch];
        end
        level = int'($signed(cond_reg_level[branch]));
        if (level != last_level[branch]) begin
          $fwrite(out, "L %0d %0d %0d\n", branch, cycle, level);
          last_level[branch] = level;
        end

        // the word register of the top, which keeps its word while the gain is not valid
        if (cond_tuner_gain_valid) held_word[branch] = cond_tuner_gain[branch];
        tuner_word[branch][cycle] = held_word[branch];
      end
    end
    if (have_event) $fatal(1, "events left after the last cycle");
    $fwrite(out, "E %0d\n", last_cycle);
    $fclose(out);
    $fclose(stim);
    $finish;
  end

endmodule
