// Input conditioning testbench: plays a stimulus file and logs every output, drop and gain change

module tb_msh_input_cond;
  import msh_pkg::*;

  localparam int EVENT_ADC = 0;
  localparam int EVENT_NCO = 1;
  localparam int EVENT_RESET = 2;

  logic                         clk;
  logic                         rst_n;
  logic signed [     ADC_W-1:0] adc_i;
  logic signed [     ADC_W-1:0] adc_q;
  logic                         adc_valid;
  msh_cfg_t                     cfg;
  logic signed [NCO_FREQ_W-1:0] track_cond_nco_freq;
  logic                         track_cond_nco_load;
  msh_sample_t                  cond_rsmp_sample;
  logic                         cond_rsmp_valid;
  logic        [    GAIN_W-1:0] cond_tuner_gain;
  logic                         cond_reg_adc_drop;

  int                           cycle;
  int                           last_cycle;

  msh_input_cond dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .adc_i              (adc_i),
      .adc_q              (adc_q),
      .adc_valid          (adc_valid),
      .cfg                (cfg),
      .track_cond_nco_freq(track_cond_nco_freq),
      .track_cond_nco_load(track_cond_nco_load),
      .cond_rsmp_sample   (cond_rsmp_sample),
      .cond_rsmp_valid    (cond_rsmp_valid),
      .cond_tuner_gain    (cond_tuner_gain),
      .cond_reg_adc_drop  (cond_reg_adc_drop)
  );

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
    int event_cycle;
    int event_kind;
    int event_a;
    int event_b;
    logic have_event;
    logic [GAIN_W-1:0] last_gain;
    // printed from plain variables, the simulator mis-prints a struct field at bit 0
    int out_re;
    int out_im;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim=FILE");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "missing +out=FILE");
    stim = $fopen(stim_path, "r");
    if (stim == 0) $fatal(1, "cannot open %s", stim_path);
    out = $fopen(out_path, "w");
    if (out == 0) $fatal(1, "cannot open %s", out_path);

    code = $fscanf(stim, "cfg %d %d %d %d %d\n", dc_enable, iq_enable, nco_offset, manual_gain,
                   last_cycle);
    if (code != 5) $fatal(1, "bad stimulus header");
    cfg = '0;
    cfg.dc_enable = dc_enable[0];
    cfg.iq_enable = iq_enable[0];
    cfg.nco_offset = nco_offset[NCO_FREQ_W-1:0];
    cfg.agc_manual_gain = manual_gain[GAIN_W-1:0];
    cfg.rate_nominal = 32'h7000_0000;

    // a defined falling edge, whatever the start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_i = '0;
    adc_q = '0;
    track_cond_nco_load = 1'b0;
    track_cond_nco_freq = '0;
    last_gain = '0;

    have_event = $fscanf(stim, "%d %d %d %d\n", event_cycle, event_kind, event_a, event_b) == 4;
    for (cycle = 0; cycle <= last_cycle; cycle++) begin
      @(negedge clk);
      rst_n = 1'b1;
      adc_valid = 1'b0;
      adc_i = ADC_W'($urandom);
      adc_q = ADC_W'($urandom);
      track_cond_nco_load = 1'b0;
      track_cond_nco_freq = NCO_FREQ_W'($urandom);
      while (have_event && event_cycle == cycle) begin
        case (event_kind)
          EVENT_ADC: begin
            adc_valid = 1'b1;
            adc_i = event_a[ADC_W-1:0];
            adc_q = event_b[ADC_W-1:0];
          end
          EVENT_NCO: begin
            track_cond_nco_load = 1'b1;
            track_cond_nco_freq = event_a[NCO_FREQ_W-1:0];
          end
          EVENT_RESET: rst_n = 1'b0;
          default: $fatal(1, "unknown event kind %0d", event_kind);
        endcase
        have_event = $fscanf(stim, "%d %d %d %d\n", event_cycle, event_kind, event_a, event_b) == 4;
      end
      if (have_event && event_cycle < cycle) $fatal(1, "stimulus out of order at %0d", event_cycle);

      // outputs as the next rising edge sees them
      #4;
      if (cond_rsmp_valid) begin
        out_re = int'(cond_rsmp_sample.re);
        out_im = int'(cond_rsmp_sample.im);
        $fwrite(out, "O %0d %0d %0d\n", cycle, out_re, out_im);
      end
      if (cond_reg_adc_drop) $fwrite(out, "D %0d\n", cycle);
      if (cond_tuner_gain != last_gain) begin
        $fwrite(out, "G %0d %0d\n", cycle, cond_tuner_gain);
        last_gain = cond_tuner_gain;
      end
    end
    if (have_event) $fatal(1, "events left after the last cycle");
    $fwrite(out, "E %0d\n", last_cycle);
    $fclose(out);
    $fclose(stim);
    $finish;
  end

endmodule
