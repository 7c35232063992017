// Branch testbench of the two-branch build: weight division and root, noise and pilot sums, and
// branch control, each against the script's model values
`timescale 1ns / 1ps

module tb_sync_track_branch;
  import msh_pkg::*;

  localparam int NOISE_W = 34;
  localparam int PRODUCT_W = 17;

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;
  int   fd;

  always #5 clk = !clk;

  function automatic longint read_long();
    longint v;
    if ($fscanf(fd, "%d", v) != 1) $fatal(1, "script ended early");
    return v;
  endfunction

  function automatic real read_real();
    real v;
    if ($fscanf(fd, "%f", v) != 1) $fatal(1, "script ended early");
    return v;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors < 20) $error("%s", message);
  endtask

  // Weight and root
  logic weight_start;
  logic [NOISE_W-1:0] weight_noise_min;
  logic [NOISE_W-1:0] weight_noise;
  logic weight_done;
  msh_weight_t weight_value;
  msh_weight_t weight_root;

  msh_sync_track_weight #(
      .NOISE_W(NOISE_W)
  ) u_weight (
      .clk             (clk),
      .rst_n           (rst_n),
      .weight_start    (weight_start),
      .weight_noise_min(weight_noise_min),
      .weight_noise    (weight_noise),
      .weight_done     (weight_done),
      .weight_value    (weight_value),
      .weight_root     (weight_root)
  );

  // Noise and pilot sums
  logic noise_clear;
  logic term_valid;
  logic signed [PRODUCT_W-1:0] term_re;
  logic signed [PRODUCT_W-1:0] term_im;
  logic [PRODUCT_W-1:0] term_power;
  logic [PRODUCT_W-1:0] term_previous_power;
  logic signed [BIN_W:0] term_bin;
  logic [3:0] term_fft_log2;
  logic pass_start;
  logic signed [PHASE_W-1:0] pass_phase;
  logic signed [PHASE_W-1:0] pass_slope;
  logic noise_valid;
  logic [NOISE_W-1:0] noise_sum;
  logic [NOISE_W-1:0] noise_pilot;

  msh_sync_track_noise #(
      .PRODUCT_W(PRODUCT_W),
      .SUM_W    (NOISE_W)
  ) u_noise (
      .clk                (clk),
      .rst_n              (rst_n),
      .noise_clear        (noise_clear),
      .term_valid         (term_valid),
      .term_re            (term_re),
      .term_im            (term_im),
      .term_power         (term_power),
      .term_previous_power(term_previous_power),
      .term_bin           (term_bin),
      .term_move          ('0),
      .term_fft_log2      (term_fft_log2),
      .pass_start         (pass_start),
      .pass_phase         (pass_phase),
      .pass_slope         (pass_slope),
      .noise_valid        (noise_valid),
      .noise_sum          (noise_sum),
      .noise_pilot        (noise_pilot)
  );

  // Branch control
  msh_branch_mask_t cfg_enable;
  logic [BRANCH_SETTLE_W-1:0] cfg_settle;
  logic [BRANCH_NOISE_AVG_W-1:0] cfg_noise_avg;
  logic [BRANCH_SNR_FLOOR_W-1:0] cfg_snr_floor;
  logic branch_attempt;
  logic branch_acquired;
  msh_branch_mask_t branch_participants;
  logic branch_boundary;
  msh_branch_mask_t measure_valid;
  logic [ANTENNAS-1:0][NOISE_W-1:0] measure_noise;
  logic [ANTENNAS-1:0][NOISE_W-1:0] measure_pilot;
  msh_branch_state_t [ANTENNAS-1:0] branch_state;
  msh_weight_t [ANTENNAS-1:0] branch_weight;
  msh_weight_t [ANTENNAS-1:0] branch_root;
  msh_branch_mask_t branch_averaged;
  msh_branch_mask_t branch_qualified;
  /* verilator lint_off UNUSEDSIGNAL */
  msh_branch_mask_t branch_capture;
  msh_branch_mask_t branch_service;
  msh_branch_mask_t branch_acq;
  msh_branch_mask_t branch_drop;
  logic [ANTENNAS-1:0][NOISE_W-1:0] branch_noise;
  logic [ANTENNAS-1:0][NOISE_W-1:0] branch_pilot;
  msh_branch_retain_t branch_retain_out;
  /* verilator lint_on UNUSEDSIGNAL */

  msh_sync_track_branch #(
      .NOISE_W(NOISE_W)
  ) u_branch (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_enable         (cfg_enable),
      .cfg_settle         (cfg_settle),
      .cfg_noise_avg      (cfg_noise_avg),
      .cfg_snr_floor      (cfg_snr_floor),
      .branch_attempt     (branch_attempt),
      .branch_acquired    (branch_acquired),
      .branch_participants(branch_participants),
      .branch_warm_restore(1'b0),
      .branch_retain      ('0),
      .branch_warm_accept (1'b0),
      .branch_warm_passed ('0),
      .branch_warm_fail   (1'b0),
      .branch_boundary    (branch_boundary),
      .measure_valid      (measure_valid),
      .measure_noise      (measure_noise),
      .measure_pilot      (measure_pilot),
      .branch_state       (branch_state),
      .branch_capture     (branch_capture),
      .branch_service     (branch_service),
      .branch_weight      (branch_weight),
      .branch_root        (branch_root),
      .branch_acq         (branch_acq),
      .branch_drop        (branch_drop),
      .branch_averaged    (branch_averaged),
      .branch_qualified   (branch_qualified),
      .branch_noise       (branch_noise),
      .branch_pilot       (branch_pilot),
      .branch_retain_out  (branch_retain_out)
  );

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  int pilots_re  [512];
  int pilots_im  [512];
  int previous_re[512];
  int previous_im[512];
  int pilot_bins [512];

  initial begin
    string path;
    string command;
    automatic int weights = 0;
    automatic int noises = 0;
    automatic int boundaries = 0;
    automatic real worst_noise = 0.0;

    if (ANTENNAS != 2) $fatal(1, "the branch test needs the two-branch build");
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    weight_start = 1'b0;
    noise_clear = 1'b0;
    term_valid = 1'b0;
    pass_start = 1'b0;
    term_re = '0;
    term_im = '0;
    term_power = '0;
    term_previous_power = '0;
    term_bin = '0;
    term_fft_log2 = 4'd11;
    pass_phase = '0;
    pass_slope = '0;
    cfg_enable = '0;
    cfg_settle = '0;
    cfg_noise_avg = '0;
    cfg_snr_floor = '0;
    branch_attempt = 1'b0;
    branch_acquired = 1'b0;
    branch_participants = '0;
    branch_boundary = 1'b0;
    measure_valid = '0;
    measure_noise = '0;
    measure_pilot = '0;
    if (!$value$plusargs("cases=%s", path)) path = "branch_cases.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    forever begin
      if ($fscanf(fd, "%s", command) != 1) $fatal(1, "script ended without end");
      if (command == "end") begin
        automatic int want_weights = int'(read_long());
        automatic int want_noises = int'(read_long());
        automatic int want_boundaries = int'(read_long());
        if (weights != want_weights || noises != want_noises || boundaries != want_boundaries) begin
          fail($sformatf(
               "ran %0d %0d %0d cases, script has %0d %0d %0d",
               weights,
               noises,
               boundaries,
               want_weights,
               want_noises,
               want_boundaries
               ));
        end
        break;
      end
      case (command)
        "weight": begin
          automatic longint n_min = read_long();
          automatic longint n = read_long();
          automatic int want_weight = int'(read_long());
          automatic int want_root = int'(read_long());
          automatic int waited = 0;
          @(negedge clk);
          weight_noise_min = NOISE_W'(n_min);
          weight_noise = NOISE_W'(n);
          weight_start = 1'b1;
          @(negedge clk);
          weight_start = 1'b0;
          while (!weight_done && waited < 60) begin
            @(negedge clk);
            waited++;
          end
          if (!weight_done) begin
            fail($sformatf("weight of %0d / %0d not done in 60 clocks", n_min, n));
          end else if (int'(weight_value) != want_weight || int'(weight_root) != want_root) begin
            fail($sformatf(
                 "weight of %0d / %0d: %0d root %0d, want %0d root %0d",
                 n_min,
                 n,
                 weight_value,
                 weight_root,
                 want_weight,
                 want_root
                 ));
          end
          weights++;
        end
        "noise": begin
          int length;
          real want_noise;
          longint want_pilot;
          real bound;
          real difference;
          automatic int waited = 0;
          term_fft_log2 = 4'(read_long());
          length = int'(read_long());
          pass_phase = PHASE_W'(read_long());
          pass_slope = PHASE_W'(read_long());
          want_noise = read_real();
          want_pilot = read_long();
          bound = read_real();
          for (int j = 0; j < length; j++) begin
            pilots_re[j]   = int'(read_long());
            pilots_im[j]   = int'(read_long());
            previous_re[j] = int'(read_long());
            previous_im[j] = int'(read_long());
            pilot_bins[j]  = int'(read_long());
          end
          pulse(noise_clear);
          for (int j = 0; j < length; j++) begin
            term_valid = 1'b1;
            term_re = PRODUCT_W'(pilots_re[j] * previous_re[j] + pilots_im[j] * previous_im[j]);
            term_im = PRODUCT_W'(pilots_im[j] * previous_re[j] - pilots_re[j] * previous_im[j]);
            term_power = PRODUCT_W'(pilots_re[j] * pilots_re[j] + pilots_im[j] * pilots_im[j]);
            term_previous_power = PRODUCT_W'(previous_re[j] * previous_re[j]
                + previous_im[j] * previous_im[j]);
            term_bin = (BIN_W + 1)'(pilot_bins[j]);
            @(negedge clk);
            term_valid = 1'b0;
            @(negedge clk);
          end
          repeat (40) @(negedge clk);
          pass_start = 1'b1;
          @(negedge clk);
          pass_start = 1'b0;
          while (!noise_valid && waited < length + 100) begin
            @(negedge clk);
            waited++;
          end
          difference = real'(noise_sum) - want_noise;
          if (difference < 0.0) difference = -difference;
          if (!noise_valid) begin
            fail("noise sums not done");
          end else if (longint'(noise_pilot) != want_pilot || difference > bound) begin
            fail($sformatf(
                 "noise sums %0d %0d, want %0.1f within %0.1f and %0d",
                 noise_sum,
                 noise_pilot,
                 want_noise,
                 bound,
                 want_pilot
                 ));
          end else begin
            $display("noise sums: %0d pilots, noise %0d against %0.1f (bound %0.1f), pilot %0d",
                     length, noise_sum, want_noise, bound, noise_pilot);
          end
          if (difference > worst_noise) worst_noise = difference;
          noises++;
        end
        "cfg": begin
          cfg_settle = BRANCH_SETTLE_W'(read_long());
          cfg_noise_avg = BRANCH_NOISE_AVG_W'(read_long());
          cfg_snr_floor = BRANCH_SNR_FLOOR_W'(read_long());
          repeat (2) @(negedge clk);
        end
        "enable": begin
          cfg_enable = msh_branch_mask_t'(read_long());
        end
        "attempt": begin
          pulse(branch_attempt);
        end
        "acquired": begin
          branch_participants = msh_branch_mask_t'(read_long());
          pulse(branch_acquired);
        end
        "measure": begin
          automatic int a = int'(read_long());
          @(negedge clk);
          measure_valid = '0;
          measure_valid[a] = 1'b1;
          measure_noise[a] = NOISE_W'(read_long());
          measure_pilot[a] = NOISE_W'(read_long());
          @(negedge clk);
          measure_valid = '0;
          repeat (4) @(negedge clk);
        end
        "boundary": begin
          int want[2][6];
          for (int a = 0; a < 2; a++) begin
            for (int f = 0; f < 6; f++) want[a][f] = int'(read_long());
          end
          pulse(branch_boundary);
          repeat (50) @(negedge clk);
          for (int a = 0; a < 2; a++) begin
            if (int'(branch_state[a].state) != want[a][0]
                || int'(branch_state[a].disable_pending) != want[a][1]
                || int'(branch_weight[a]) != want[a][2] || int'(branch_root[a]) != want[a][3]
                || int'(branch_averaged[a]) != want[a][4]
                || int'(branch_qualified[a]) != want[a][5]) begin
              fail($sformatf(
                   "boundary %0d branch %0d: state %0d pending %0d weight %0d root %0d averaged %0d qualified %0d, want %0d %0d %0d %0d %0d %0d",
                   boundaries,
                   a,
                   branch_state[a].state,
                   branch_state[a].disable_pending,
                   branch_weight[a],
                   branch_root[a],
                   branch_averaged[a],
                   branch_qualified[a],
                   want[a][0],
                   want[a][1],
                   want[a][2],
                   want[a][3],
                   want[a][4],
                   want[a][5]
                   ));
            end
          end
          boundaries++;
        end
        default: $fatal(1, "unknown command %s", command);
      endcase
    end
    $fclose(fd);
    $display("weights: %0d divisions and roots exact", weights);
    $display("noise sums: %0d symbols, largest noise difference %0.1f", noises, worst_noise);
    $display("branches: %0d boundaries of states, weights and qualification", boundaries);
    if (errors != 0 || weights == 0 || noises == 0 || boundaries == 0) begin
      $error("branch test FAILED: %0d errors", errors);
    end else begin
      $display("branch test PASSED");
    end
    $finish;
  end

endmodule
