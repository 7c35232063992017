// FFT unit testbench. It plays the symbol window, the carrier sequencer, the channel estimator
// and fine timing, and checks every bin and CIR sample against NumPy's transforms. In the
// two-branch build every case has one input per lane, and each lane is checked on its own with
// its own exponent.
//
// Plusargs: +vectors=FILE (from fft_vectors.py),
// +test=accuracy|rate|overrun|reset|jobs|cancel|lane_off
// (lane_off in the two-branch build only, stopping lane +off_lane=A), +symbols=N,
// +period=CLOCKS (symbol period of the rate test), and the clocks per fill write, result read,
// load write and CIR read: +fill_gap, +drain_gap, +load_gap, +scan_gap. +drain_groups=G reads
// only the G groups round DC.

module msh_fft_tb;

  import msh_pkg::*;

  localparam real CLOCK_PERIOD = 15.625;
  localparam int WATCHDOG_CLOCKS = 20_000_000;
  localparam int SMALL_INPUT = 1 << 11;

  logic                                             clk = 1'b0;
  logic                                             rst_n = 1'b1;
  msh_mode_e                                        track_fft_mode = MODE_2K;
  logic                                             fft_enable = 1'b0;
  logic                                             win_fft_we = 1'b0;
  logic             [FFT_ADDR_W-1:0]                win_fft_addr = '0;
  msh_fft_word_t    [  ANTENNAS-1:0]                win_fft_data = '0;
  logic                                             win_all_boundary = 1'b0;
  msh_sym_tag_t                                     win_all_tag = '0;
  logic                                             fft_seq_ready;
  msh_sym_tag_t                                     fft_seq_tag;
  logic             [  ANTENNAS-1:0][BFP_EXP_W-1:0] fft_seq_exponent;
  logic                                             seq_fft_rd = 1'b0;
  logic             [FFT_ADDR_W-3:0]                seq_fft_group = '0;
  msh_fft_word_t    [  ANTENNAS-1:0][          3:0] fft_seq_data;
  logic                                             fft_seq_valid;
  logic                                             seq_fft_done = 1'b0;
  logic                                             ce_fft_we = 1'b0;
  logic             [FFT_ADDR_W-2:0]                ce_fft_addr = '0;
  msh_fft_word_t    [  ANTENNAS-1:0]                ce_fft_data = '0;
  logic                                             ce_fft_done = 1'b0;
  logic                                             ce_fft_cancel = 1'b0;
  logic             [ WIN_POS_W-1:0]                ce_fft_win_pos = '0;
  msh_sym_tag_t                                     ce_fft_tag = '0;
  logic                                             fft_ft_ready;
  logic             [ WIN_POS_W-1:0]                fft_ft_win_pos;
  msh_branch_mask_t                                 fft_ft_branches;
  logic             [  ANTENNAS-1:0][BFP_EXP_W-1:0] fft_ft_exponent;
  logic                                             ft_fft_rd = 1'b0;
  logic             [FFT_ADDR_W-2:0]                ft_fft_addr = '0;
  msh_fft_word_t    [  ANTENNAS-1:0]                fft_ft_data;
  logic                                             fft_ft_valid;
  logic                                             ft_fft_done = 1'b0;
  logic                                             fft_pwr_busy;
  logic                                             fft_engine_active;
  logic                                             fft_reg_overrun;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // Lane clocks, gated as the receiver's top gates them
  logic [ANTENNAS-1:0] clk_branch;
  logic [ANTENNAS-1:0] lane_on = '1;

  for (genvar lane = 0; lane < ANTENNAS; lane++) begin : g_lane_clock
    msh_clock_gate u_lane_gate (
        .clk        (clk),
        .enable     (lane_on[lane]),
        .test_enable(1'b0),
        .clk_gated  (clk_branch[lane])
    );
  end

  msh_fft dut (.*);

  // Vectors
  int     case_count;
  int     case_log2n                     [];
  int     case_load                      [];
  int     input_offset                   [];
  int     load_offset                    [];
  int     cir_offset                     [];
  int     input_largest                  [];
  int     load_largest                   [];
  int     case_weight                    [];
  int     case_root                      [];
  int     input_re                       [$       ];
  int     input_im                       [$       ];
  real    spectrum_re                    [$       ];
  real    spectrum_im                    [$       ];
  int     load_re                        [$       ];
  int     load_im                        [$       ];
  real    cir_re                         [$       ];
  real    cir_im                         [$       ];

  // Settings and results
  string  test_name;
  int     symbol_count;
  int     symbol_period;
  int     fill_gap;
  int     drain_gap;
  int     load_gap;
  int     scan_gap;
  int     drain_groups;
  int     hold_first_drain;
  longint cycle = 0;
  int     errors = 0;
  int     bins_checked = 0;
  int     cir_checked = 0;
  int     overruns = 0;
  longint active_cycles = 0;
  longint measured_cycles = 0;
  bit     measuring = 1'b0;
  real    worst_forward_lsb = -1.0;
  real    worst_inverse_lsb = -1.0;
  real    worst_small_forward_lsb = -1.0;
  real    worst_small_inverse_lsb = -1.0;
  real    sum_square_forward = 0.0;
  real    sum_square_inverse = 0.0;
  int     symbols_done = 0;
  int     drained_count = 0;
  int     active_run = 0;
  int     longest_run = 0;
  int     shortest_run = 0;
  int     cir_ready_count = 0;
  bit     cir_zero = 1'b0;
  longint boundary_cycle                 [int];
  longint worst_symbol_clocks = 0;
  int     seq_symbol;
  int     ft_symbol;
  int     seq_case;
  int     ft_case;
  int     seq_exponent                   [ANTENNAS];
  int     ft_exponent                    [ANTENNAS];
  real    lane_worst_lsb                 [ANTENNAS];
  int     seq_pending                    [$       ];
  longint seq_pending_at                 [$       ];
  int     ft_pending                     [$       ];
  longint ft_pending_at                  [$       ];
  int     expected_seq_symbols           [$       ];
  bit     lane_skipped                   [int];
  int     off_lane = ANTENNAS - 1;
  int     lane_hold_checks = 0;

  // What the channel estimator does for a symbol
  typedef enum {
    LOAD_FULL,
    LOAD_NONE,
    LOAD_DONE_ONLY,
    LOAD_NO_DONE,
    LOAD_CANCEL_DRAIN,
    LOAD_CANCEL_WAIT
  } load_plan_e;

  load_plan_e load_plan[int];

  function automatic int passes(int log2n);
    return (log2n + 1) / 2;
  endfunction

  // Error bound in LSBs of 2^exponent, per component: two per pass. An input whose largest
  // component is below 2^11 keeps the exponent near 0, and the first pass's rounding noise then
  // reaches the output with a standard deviation of sqrt(N)/6, which the second term covers at
  // six standard deviations.
  function automatic real bound_lsb(int log2n, int largest);
    real limit;
    limit = real'(2 * passes(log2n));
    if (largest < SMALL_INPUT) limit += $sqrt(real'(1 << log2n));
    return limit;
  endfunction

  function automatic int largest(int re, int im, int so_far);
    int result;
    result = so_far;
    if (re > result) result = re;
    if (-re > result) result = -re;
    if (im > result) result = im;
    if (-im > result) result = -im;
    return result;
  endfunction

  function automatic int case_of(int symbol);
    return symbol % case_count;
  endfunction

  // The one-branch build's load is not scaled; with two branches a lane's load is scaled by
  // its root, and the bound is that of the scaled input
  function automatic int scaled(int value, int root);
    longint product;
    if (ANTENNAS == 1) return value;
    product = longint'(value) * longint'(root) + 64'sd16384;
    return int'(product >>> 15);
  endfunction

  task automatic read_vectors(string path);
    int  file;
    int  count;
    int  log2n;
    int  length;
    int  re;
    int  im;
    int  weight;
    int  root;
    real value_re;
    real value_im;
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open vectors %s", path);
    end
    count = $fscanf(file, "%d", case_count);
    case_log2n   = new[case_count];
    case_load    = new[case_count];
    input_offset = new[case_count];
    load_offset  = new[case_count];
    cir_offset   = new[case_count];
    input_largest = new[case_count * ANTENNAS];
    load_largest = new[case_count * ANTENNAS];
    case_weight = new[case_count * ANTENNAS];
    case_root = new[case_count * ANTENNAS];
    for (int index = 0; index < case_count; index++) begin
      count = $fscanf(file, "%d %d", log2n, length);
      if (count != 2) begin
        $fatal(1, "bad vector header in %s", path);
      end
      for (int lane = 0; lane < ANTENNAS; lane++) begin
        case_weight[index*ANTENNAS+lane] = int'(BRANCH_WEIGHT_ONE);
        case_root[index*ANTENNAS+lane]   = int'(BRANCH_WEIGHT_ONE);
        if (ANTENNAS > 1) begin
          count = $fscanf(file, "%d %d", weight, root);
          if (count != 2) begin
            $fatal(1, "no weight and root of lane %0d in %s", lane, path);
          end
          case_weight[index*ANTENNAS+lane] = weight;
          case_root[index*ANTENNAS+lane]   = root;
        end
      end
      case_log2n[index]   = log2n;
      case_load[index]    = length;
      input_offset[index] = input_re.size();
      load_offset[index]  = load_re.size();
      cir_offset[index]   = cir_re.size();
      for (int lane = 0; lane < ANTENNAS; lane++) begin
        for (int n = 0; n < (1 << log2n); n++) begin
          count = $fscanf(file, "%d %d", re, im);
          input_re.push_back(re);
          input_im.push_back(im);
        end
        for (int n = 0; n < (1 << log2n); n++) begin
          count = $fscanf(file, "%f %f", value_re, value_im);
          spectrum_re.push_back(value_re);
          spectrum_im.push_back(value_im);
        end
        for (int n = 0; n < length; n++) begin
          count = $fscanf(file, "%d %d", re, im);
          load_re.push_back(re);
          load_im.push_back(im);
        end
        for (int n = 0; n < (1 << (log2n - 1)); n++) begin
          count = $fscanf(file, "%f %f", value_re, value_im);
          if (count != 2) begin
            $fatal(1, "vector file %s ends early", path);
          end
          cir_re.push_back(value_re);
          cir_im.push_back(value_im);
        end
      end
    end
    $fclose(file);
    for (int index = 0; index < case_count; index++) begin
      for (int lane = 0; lane < ANTENNAS; lane++) begin
        automatic int slot = index * ANTENNAS + lane;
        automatic int input_base = input_offset[index] + lane * (1 << case_log2n[index]);
        automatic int load_base = load_offset[index] + lane * case_load[index];
        input_largest[slot] = 0;
        load_largest[slot]  = 0;
        for (int n = 0; n < (1 << case_log2n[index]); n++) begin
          input_largest[slot] =
              largest(input_re[input_base+n], input_im[input_base+n], input_largest[slot]);
        end
        for (int n = 0; n < case_load[index]; n++) begin
          load_largest[slot] = largest(
              scaled(
                  load_re[load_base+n], case_root[slot]
              ),
              scaled(
                  load_im[load_base+n], case_root[slot]
              ),
              load_largest[slot]
          );
        end
      end
    end
  endtask

  function automatic msh_mode_e mode_of(int log2n);
    return (log2n == 11) ? MODE_2K : ((log2n == 12) ? MODE_4K : MODE_8K);
  endfunction

  // The stopped lane's results are not checked for a symbol that its clock missed a part of
  function automatic bit skipped(int symbol, int lane);
    return (lane == off_lane) && (ANTENNAS > 1) && lane_skipped.exists(symbol);
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  // Error of one value in LSBs of 2^exponent
  function automatic real lsb_error(int value, real expected, int exponent);
    real error;
    error = real'(value) - expected / (2.0 ** exponent);
    return (error < 0.0) ? -error : error;
  endfunction

  task automatic note_error(real error_re, real error_im, ref real worst);
    if (error_re > worst) worst = error_re;
    if (error_im > worst) worst = error_im;
  endtask

  task automatic check_bin(int case_index, int lane, int bin, msh_fft_word_t word, int exponent);
    real error_re;
    real error_im;
    real limit;
    int  offset;
    int  slot;
    slot     = case_index * ANTENNAS + lane;
    offset   = input_offset[case_index] + lane * (1 << case_log2n[case_index]) + bin;
    error_re = lsb_error(int'(word.re), spectrum_re[offset], exponent);
    error_im = lsb_error(int'(word.im), spectrum_im[offset], exponent);
    limit    = bound_lsb(case_log2n[case_index], input_largest[slot]);
    sum_square_forward += error_re * error_re + error_im * error_im;
    note_error(error_re / limit, error_im / limit, lane_worst_lsb[lane]);
    if (input_largest[slot] < SMALL_INPUT) begin
      note_error(error_re, error_im, worst_small_forward_lsb);
    end else begin
      note_error(error_re, error_im, worst_forward_lsb);
    end
    bins_checked++;
    if ($isunknown(word) || error_re > limit || error_im > limit) begin
      errors++;
      if (errors < 20) begin
        $error("case %0d lane %0d bin %0d: got (%0d, %0d), expected (%f, %f)/2^%0d", case_index,
               lane, bin, int'(word.re), int'(word.im), spectrum_re[offset], spectrum_im[offset],
               exponent);
      end
    end
  endtask

  task automatic check_cir(int case_index, int lane, int sample, msh_fft_word_t word, int exponent);
    real error_re;
    real error_im;
    real limit;
    int  offset;
    int  slot;
    slot     = case_index * ANTENNAS + lane;
    offset   = cir_offset[case_index] + lane * (1 << (case_log2n[case_index] - 1)) + sample;
    error_re = lsb_error(int'(word.re), cir_zero ? 0.0 : cir_re[offset], exponent);
    error_im = lsb_error(int'(word.im), cir_zero ? 0.0 : cir_im[offset], exponent);
    limit    = cir_zero ? 0.0 : bound_lsb(case_log2n[case_index] - 1, load_largest[slot]);
    sum_square_inverse += error_re * error_re + error_im * error_im;
    if (limit > 0.0) note_error(error_re / limit, error_im / limit, lane_worst_lsb[lane]);
    if (load_largest[slot] < SMALL_INPUT) begin
      note_error(error_re, error_im, worst_small_inverse_lsb);
    end else begin
      note_error(error_re, error_im, worst_inverse_lsb);
    end
    cir_checked++;
    if ($isunknown(word) || error_re > limit || error_im > limit) begin
      errors++;
      if (errors < 20) begin
        $error("case %0d lane %0d CIR %0d: got (%0d, %0d), expected (%f, %f)/2^%0d", case_index,
               lane, sample, int'(word.re), int'(word.im), cir_re[offset], cir_im[offset],
               exponent);
      end
    end
  endtask

  // Symbol window: fill_gap clocks per sample, boundary with the last write or one clock later
  task automatic fill_symbol(int symbol);
    int case_index;
    int size;
    case_index = case_of(symbol);
    size = 1 << case_log2n[case_index];
    // Every driver is assigned once per time step, because two assignments of one signal in
    // one step of a suspended task can land in the wrong order in Verilator
    track_fft_mode <= mode_of(case_log2n[case_index]);
    win_all_tag.count <= SYM_CNT_W'(symbol);
    win_all_tag.win_pos <= WIN_POS_W'(3 * symbol);
    for (int n = 0; n < size; n++) begin
      win_fft_we   <= 1'b1;
      win_fft_addr <= FFT_ADDR_W'(n);
      for (int lane = 0; lane < ANTENNAS; lane++) begin
        win_fft_data[lane].re <= FFT_W'(input_re[input_offset[case_index]+lane*size+n]);
        win_fft_data[lane].im <= FFT_W'(input_im[input_offset[case_index]+lane*size+n]);
      end
      win_all_boundary <= (n == size - 1) && (symbol % 2 == 0);
      @(posedge clk);
      if (fill_gap > 1) begin
        win_fft_we       <= 1'b0;
        win_all_boundary <= 1'b0;
        clocks(fill_gap - 1);
      end
    end
    win_fft_we       <= 1'b0;
    win_all_boundary <= (symbol % 2 == 1);
    if (symbol % 2 == 1) begin
      @(posedge clk);
      win_all_boundary <= 1'b0;
    end
    boundary_cycle[symbol] = cycle;
  endtask

  // Carrier sequencer and channel estimator for one symbol
  task automatic drain_symbol(int symbol);
    int case_index;
    int log2n;
    int groups;
    int first_group;
    int load_length;
    bit load_first;
    load_plan_e plan;
    case_index = case_of(symbol);
    log2n = case_log2n[case_index];
    groups = (drain_groups > 0) ? drain_groups : (1 << (log2n - 2));
    first_group = (drain_groups > 0) ? (1 << (log2n - 2)) - groups / 2 : 0;
    plan = load_plan.exists(symbol) ? load_plan[symbol] : LOAD_FULL;
    load_first = (symbol % 3 != 1) || plan != LOAD_FULL;
    load_length = (plan == LOAD_FULL || plan == LOAD_NO_DONE) ? case_load[case_index] : 0;
    // A cancelled load stops halfway, and in the drain the cancel comes while results are read
    if (plan == LOAD_CANCEL_DRAIN) load_length = case_load[case_index] / 4;
    if (plan == LOAD_CANCEL_WAIT) load_length = case_load[case_index] / 2;
    fork
      begin
        for (int index = 0; index < groups; index++) begin
          seq_fft_rd    <= 1'b1;
          seq_fft_group <= (FFT_ADDR_W - 2)'((first_group + index) % (1 << (log2n - 2)));
          @(posedge clk);
          if (drain_gap > 1) begin
            seq_fft_rd <= 1'b0;
            clocks(drain_gap - 1);
          end
        end
        seq_fft_rd <= 1'b0;
        clocks(FFT_RESULT_LATENCY + 1);
        if (!load_first) begin
          seq_fft_done <= 1'b1;
          @(posedge clk);
          seq_fft_done <= 1'b0;
        end
      end
      begin
        for (int lane = 0; lane < ANTENNAS; lane++) begin
          ce_fft_tag.weight[lane] <= msh_weight_t'(case_weight[case_index*ANTENNAS+lane]);
          ce_fft_tag.root[lane]   <= msh_weight_t'(case_root[case_index*ANTENNAS+lane]);
        end
        for (int index = 0; index < load_length; index++) begin
          ce_fft_we   <= 1'b1;
          ce_fft_addr <= (FFT_ADDR_W - 1)'(index);
          for (int lane = 0; lane < ANTENNAS; lane++) begin
            ce_fft_data[lane].re <=
                FFT_W'(load_re[load_offset[case_index]+lane*case_load[case_index]+index]);
            ce_fft_data[lane].im <=
                FFT_W'(load_im[load_offset[case_index]+lane*case_load[case_index]+index]);
          end
          @(posedge clk);
          if (load_gap > 1) begin
            ce_fft_we <= 1'b0;
            clocks(load_gap - 1);
          end
        end
        ce_fft_we <= 1'b0;
        if (plan == LOAD_CANCEL_DRAIN) begin
          @(posedge clk);
          ce_fft_cancel <= 1'b1;
          @(posedge clk);
          ce_fft_cancel <= 1'b0;
        end
      end
    join
    if (plan == LOAD_CANCEL_WAIT) begin
      seq_fft_done <= 1'b1;
      @(posedge clk);
      seq_fft_done <= 1'b0;
      clocks(20);
      ce_fft_cancel <= 1'b1;
      @(posedge clk);
      ce_fft_cancel <= 1'b0;
    end else if (plan == LOAD_NONE || plan == LOAD_NO_DONE || plan == LOAD_CANCEL_DRAIN) begin
      seq_fft_done <= 1'b1;
      @(posedge clk);
      seq_fft_done <= 1'b0;
    end else if (load_first) begin
      ce_fft_done    <= 1'b1;
      ce_fft_win_pos <= WIN_POS_W'(3 * symbol + 1);
      @(posedge clk);
      ce_fft_done  <= 1'b0;
      seq_fft_done <= 1'b1;
      @(posedge clk);
      seq_fft_done <= 1'b0;
    end else begin
      clocks(5);
      ce_fft_done    <= 1'b1;
      ce_fft_win_pos <= WIN_POS_W'(3 * symbol + 1);
      @(posedge clk);
      ce_fft_done <= 1'b0;
    end
  endtask

  // Fine timing scan of one CIR
  task automatic scan_symbol(int symbol);
    int case_index;
    int size;
    case_index = case_of(symbol);
    size = 1 << (case_log2n[case_index] - 1);
    for (int n = 0; n < size; n++) begin
      ft_fft_rd   <= 1'b1;
      ft_fft_addr <= (FFT_ADDR_W - 1)'(n);
      @(posedge clk);
      if (scan_gap > 1) begin
        ft_fft_rd <= 1'b0;
        clocks(scan_gap - 1);
      end
    end
    ft_fft_rd <= 1'b0;
    clocks(FFT_CIR_LATENCY + 1);
    ft_fft_done <= 1'b1;
    @(posedge clk);
    ft_fft_done <= 1'b0;
  endtask

  // Monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (measuring) begin
      measured_cycles <= measured_cycles + 1;
      if (fft_engine_active) active_cycles <= active_cycles + 1;
    end
    if (fft_reg_overrun) overruns <= overruns + 1;
    if (fft_engine_active) begin
      active_run <= active_run + 1;
    end else if (active_run > 0) begin
      if (active_run > longest_run) longest_run <= active_run;
      if (shortest_run == 0 || active_run < shortest_run) shortest_run <= active_run;
      active_run <= 0;
    end
    if (fft_ft_ready) cir_ready_count <= cir_ready_count + 1;
    if (cycle > WATCHDOG_CLOCKS) begin
      $fatal(1, "watchdog: %0d clocks without finishing", cycle);
    end
  end

  always @(posedge clk) begin
    if (seq_fft_rd && rst_n) begin
      seq_pending.push_back(int'(seq_fft_group));
      seq_pending_at.push_back(cycle);
    end
    if (fft_seq_valid) begin
      if (seq_pending.size() == 0) begin
        errors++;
        $error("result data without a read");
      end else begin
        automatic int group = seq_pending.pop_front();
        automatic longint at = seq_pending_at.pop_front();
        if (cycle - at != FFT_RESULT_LATENCY) begin
          errors++;
          $error("result latency %0d, expected %0d", cycle - at, FFT_RESULT_LATENCY);
        end
        for (int branch = 0; branch < ANTENNAS; branch++) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (!skipped(seq_symbol, branch)) begin
              check_bin(seq_case, branch, 4 * group + lane, fft_seq_data[branch][lane],
                        seq_exponent[branch]);
            end
          end
        end
      end
    end
    if (ft_fft_rd && rst_n) begin
      ft_pending.push_back(int'(ft_fft_addr));
      ft_pending_at.push_back(cycle);
    end
    if (fft_ft_valid) begin
      if (ft_pending.size() == 0) begin
        errors++;
        $error("CIR data without a read");
      end else begin
        automatic int sample = ft_pending.pop_front();
        automatic longint at = ft_pending_at.pop_front();
        if (cycle - at != FFT_CIR_LATENCY) begin
          errors++;
          $error("CIR latency %0d, expected %0d", cycle - at, FFT_CIR_LATENCY);
        end
        for (int branch = 0; branch < ANTENNAS; branch++) begin
          if (!skipped(ft_symbol, branch)) begin
            check_cir(ft_case, branch, sample, fft_ft_data[branch], ft_exponent[branch]);
          end
        end
      end
    end
  end

  // Carrier sequencer and channel estimator
  task automatic sequencer_loop(int symbols);
    for (int index = 0; index < symbols; index++) begin
      @(posedge clk iff fft_seq_ready);
      seq_symbol = int'(fft_seq_tag.count);
      seq_case   = case_of(seq_symbol);
      for (int lane = 0; lane < ANTENNAS; lane++) seq_exponent[lane] = int'(fft_seq_exponent[lane]);
      if (expected_seq_symbols.size() > 0) begin
        automatic int expected = expected_seq_symbols.pop_front();
        if (seq_symbol != expected) begin
          errors++;
          $error("result of symbol %0d, expected symbol %0d", seq_symbol, expected);
        end
      end
      if (index == 0 && hold_first_drain > 0) clocks(hold_first_drain);
      drain_symbol(seq_symbol);
      drained_count++;
    end
  endtask

  // Fine timing
  task automatic fine_timing_loop(int symbols);
    for (int index = 0; index < symbols; index++) begin
      @(posedge clk iff fft_ft_ready);
      ft_symbol = seq_symbol;
      cir_zero  = load_plan.exists(ft_symbol) && load_plan[ft_symbol] == LOAD_DONE_ONLY;
      ft_case   = case_of(ft_symbol);
      for (int lane = 0; lane < ANTENNAS; lane++) ft_exponent[lane] = int'(fft_ft_exponent[lane]);
      for (int lane = 0; lane < ANTENNAS; lane++) begin
        // A lane contributes when its weight in the load's tag is above zero
        automatic bit expected = (ANTENNAS == 1) || case_weight[ft_case*ANTENNAS+lane] != 0;
        if (fft_ft_branches[lane] !== expected) begin
          errors++;
          $error("CIR of symbol %0d: lane %0d contributing %b, expected %b", ft_symbol, lane,
                 fft_ft_branches[lane], expected);
        end
      end
      if (fft_ft_win_pos != WIN_POS_W'(3 * ft_symbol + 1)) begin
        errors++;
        $error("CIR window position %0d, expected %0d", fft_ft_win_pos, 3 * ft_symbol + 1);
      end
      scan_symbol(ft_symbol);
      if (boundary_cycle.exists(ft_symbol)) begin
        automatic longint span = cycle - boundary_cycle[ft_symbol];
        if (span > worst_symbol_clocks) worst_symbol_clocks = span;
        if (symbol_period > 0 && span >= symbol_period) begin
          errors++;
          $error("symbol %0d took %0d clocks, period %0d", ft_symbol, span, symbol_period);
        end
      end
      symbols_done++;
    end
  endtask

  // Window at a fixed symbol period
  task automatic window_loop(int symbols);
    longint start;
    for (int symbol = 0; symbol < symbols; symbol++) begin
      // Without a period, a symbol starts once the one before has reached its CIR scan
      if (symbol_period == 0) wait (cir_ready_count >= symbol);
      start = cycle;
      fill_symbol(symbol);
      if (symbol == 1) measuring = 1'b1;
      if (symbol == symbols - 1) measuring = 1'b0;
      if (symbol_period > 0) begin
        while (cycle - start < symbol_period) @(posedge clk);
      end
    end
  endtask

  task automatic reset_pulse();
    rst_n <= 1'b0;
    clocks(3);
    rst_n <= 1'b1;
  endtask

  task automatic report();
    $display("checked %0d bins and %0d CIR samples", bins_checked, cir_checked);
    // A negative worst error means that no input of that kind was checked
    $display("worst error: forward %.3f LSB, inverse %.3f LSB", worst_forward_lsb,
             worst_inverse_lsb);
    $display("worst error, inputs below 2^11: forward %.3f LSB, inverse %.3f LSB",
             worst_small_forward_lsb, worst_small_inverse_lsb);
    if (bins_checked > 0) begin
      $display("rms error: forward %.3f LSB, inverse %.3f LSB",
               $sqrt(sum_square_forward / (2.0 * bins_checked)), (cir_checked > 0) ? $sqrt
               (sum_square_inverse / (2.0 * cir_checked)) : 0.0);
    end
    if (measured_cycles > 0) begin
      $display("engine enabled %0d of %0d clocks (%.1f%%), longest symbol %0d clocks",
               active_cycles, measured_cycles, 100.0 * active_cycles / measured_cycles,
               worst_symbol_clocks);
    end
    $display("engine runs: longest %0d clocks, shortest %0d clocks", longest_run, shortest_run);
    $display("overruns %0d", overruns);
    if (ANTENNAS > 1) begin
      for (int lane = 0; lane < ANTENNAS; lane++) begin
        $display("lane %0d worst error: %.3f of its bound", lane, lane_worst_lsb[lane]);
      end
    end
  endtask

  // After a cancelled load with no boundary behind it: every bank free, no job, no inverse
  // transform since the drain, busy low
  task automatic check_cancelled(int symbol);
    int free_banks;
    free_banks = 0;
    for (int bank = 0; bank < msh_fft_pkg::BANKS; bank++) begin
      if (dut.role[bank] == msh_fft_pkg::ROLE_FREE || dut.role[bank] == msh_fft_pkg::ROLE_FILL) begin
        free_banks++;
      end
    end
    if (free_banks != msh_fft_pkg::BANKS || dut.job != msh_fft_pkg::JOB_IDLE || fft_pwr_busy
        || fft_engine_active || cir_ready_count != 1) begin
      errors++;
      $error("symbol %0d cancelled: roles %p, job %s, busy %b, engine %b, %0d CIRs", symbol,
             dut.role, dut.job.name(), fft_pwr_busy, fft_engine_active, cir_ready_count);
    end
  endtask

  // A lane whose clock is off holds everything the shared logic reads from it
  if (ANTENNAS > 1) begin : g_lane_hold
    localparam int SUBS = msh_fft_pkg::SUB_BANKS;

    msh_fft_word_t                                held_rd         [SUBS];
    msh_fft_word_t                                held_wr         [SUBS];
    msh_fft_word_t                                held_result     [SUBS];
    msh_fft_word_t                                held_cir        [SUBS];
    logic          [msh_fft_pkg::MAGNITUDE_W-1:0] held_magnitude;
    bit                                           off_last = 1'b0;

    always @(posedge clk) begin
      if (off_last && rst_n) begin
        lane_hold_checks++;
        for (int sub = 0; sub < SUBS; sub++) begin
          if (dut.engine_rd_data[off_lane][sub] !== held_rd[sub]
              || dut.engine_wr_data[off_lane][sub] !== held_wr[sub]
              || dut.result_data[off_lane][sub] !== held_result[sub]
              || dut.cir_data[off_lane][sub] !== held_cir[sub]
              || dut.u_engine.magnitude_q[off_lane] !== held_magnitude) begin
            errors++;
            if (errors < 20) $error("lane %0d changed while its clock was off", off_lane);
          end
        end
      end
      for (int sub = 0; sub < SUBS; sub++) begin
        held_rd[sub]     = dut.engine_rd_data[off_lane][sub];
        held_wr[sub]     = dut.engine_wr_data[off_lane][sub];
        held_result[sub] = dut.result_data[off_lane][sub];
        held_cir[sub]    = dut.cir_data[off_lane][sub];
      end
      held_magnitude = dut.u_engine.magnitude_q[off_lane];
      off_last = !lane_on[off_lane];
    end
  end

  // Reset falls before the first clock edge, so every register is reset from the start
  initial #1 rst_n = 1'b0;

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    if (!$value$plusargs("test=%s", test_name)) test_name = "accuracy";
    if (!$value$plusargs("symbols=%d", symbol_count)) symbol_count = 0;
    if (!$value$plusargs("period=%d", symbol_period)) symbol_period = 0;
    if (!$value$plusargs("fill_gap=%d", fill_gap)) fill_gap = 1;
    if (!$value$plusargs("drain_gap=%d", drain_gap)) drain_gap = 1;
    if (!$value$plusargs("load_gap=%d", load_gap)) load_gap = 1;
    if (!$value$plusargs("scan_gap=%d", scan_gap)) scan_gap = 1;
    if (!$value$plusargs("drain_groups=%d", drain_groups)) drain_groups = 0;
    if (!$value$plusargs("off_lane=%d", off_lane)) off_lane = ANTENNAS - 1;
    if (off_lane < 0 || off_lane >= ANTENNAS) $fatal(1, "no lane %0d", off_lane);
    hold_first_drain = 0;
    for (int lane = 0; lane < ANTENNAS; lane++) lane_worst_lsb[lane] = -1.0;
    read_vectors(path);
    if (symbol_count == 0) symbol_count = case_count;

    clocks(2);
    rst_n <= 1'b1;
    fft_enable <= 1'b1;
    clocks(4);

    case (test_name)
      "accuracy", "rate": begin
        for (int symbol = 0; symbol < symbol_count; symbol++) begin
          expected_seq_symbols.push_back(symbol);
        end
        fork
          window_loop(symbol_count);
          sequencer_loop(symbol_count);
          fine_timing_loop(symbol_count);
        join
      end
      "overrun": begin
        // Symbol 1 completes while symbol 0 still holds two banks and symbol 2 fills the third
        hold_first_drain = 1 << case_log2n[0];
        expected_seq_symbols = '{0, 2};
        fork
          begin
            fill_symbol(0);
            fill_symbol(1);
            wait (symbols_done == 1);
            fill_symbol(2);
          end
          sequencer_loop(2);
          fine_timing_loop(2);
        join
        if (overruns != 1) begin
          errors++;
          $error("%0d overruns, expected 1", overruns);
        end
`ifdef MSH_FFT_EXPECT_OVERRUN
        if (dut.u_fft_chk.overrun_events != 1) begin
          errors++;
          $error("checker counted %0d overruns, expected 1", dut.u_fft_chk.overrun_events);
        end
`endif
      end
      "jobs": begin
        // No load, a done without writes, and a load whose done never comes, each followed by
        // a normal symbol
        load_plan[1] = LOAD_NONE;
        load_plan[2] = LOAD_DONE_ONLY;
        load_plan[3] = LOAD_NO_DONE;
        expected_seq_symbols = '{0, 1, 2, 3, 4};
        fork
          for (int symbol = 0; symbol < 5; symbol++) begin
            wait (drained_count >= symbol);
            fill_symbol(symbol);
          end
          sequencer_loop(5);
          fine_timing_loop(3);
        join
        clocks(100);
        if (cir_ready_count != 3 || dut.job != msh_fft_pkg::JOB_IDLE) begin
          errors++;
          $error("%0d CIRs and job %s at the end, expected 3 and idle", cir_ready_count,
                 dut.job.name());
        end
      end
      "cancel": begin
        // A load cancelled in the drain and one cancelled in the load wait, each with the window
        // stopped behind it: both banks free, no inverse transform, busy low, and the next symbol
        // runs whole
        load_plan[1] = LOAD_CANCEL_DRAIN;
        load_plan[2] = LOAD_CANCEL_WAIT;
        expected_seq_symbols = '{0, 1, 2, 3};
        fork
          begin
            fill_symbol(0);
            wait (symbols_done == 1);
            for (int symbol = 1; symbol < 3; symbol++) begin
              fill_symbol(symbol);
              wait (drained_count == symbol + 1);
              clocks(50);
              check_cancelled(symbol);
            end
            fill_symbol(3);
          end
          sequencer_loop(4);
          fine_timing_loop(2);
        join
        clocks(100);
        if (cir_ready_count != 2 || dut.job != msh_fft_pkg::JOB_IDLE || fft_pwr_busy) begin
          errors++;
          $error("%0d CIRs, job %s and busy %b at the end, expected 2, idle and low",
                 cir_ready_count, dut.job.name(), fft_pwr_busy);
        end
      end
      "reset": begin
        // Reset in the middle of a transform, then a fill from the first clock after reset
        fill_symbol(0);
        @(posedge clk iff fft_engine_active);
        clocks(3 * (1 << case_log2n[0]) / 8);
        reset_pulse();
        if (fft_pwr_busy || fft_engine_active) begin
          errors++;
          $error("busy after reset");
        end
        expected_seq_symbols = '{1};
        fork
          fill_symbol(1);
          sequencer_loop(1);
          fine_timing_loop(1);
        join
        // Enable low in the middle of a transform drops the job
        fill_symbol(2);
        @(posedge clk iff fft_engine_active);
        clocks(100);
        fft_enable <= 1'b0;
        clocks(2);
        fft_enable <= 1'b1;
        @(negedge clk);
        if (fft_engine_active || dut.engine_wr_en || dut.engine_rd_en) begin
          errors++;
          $error("engine still active after enable went low");
        end
        expected_seq_symbols = '{3};
        fork
          fill_symbol(3);
          sequencer_loop(1);
          fine_timing_loop(1);
        join
      end
      "lane_off": begin
        // One lane's clock stops in the middle of symbol 1's transform and starts again with the
        // fill of symbol 3. The other lanes are checked throughout, and that lane again from
        // symbol 3.
        if (ANTENNAS == 1) $fatal(1, "lane_off needs the two-branch build");
        if (symbol_count < 4) $fatal(1, "lane_off needs four symbols");
        lane_skipped[1] = 1'b1;
        lane_skipped[2] = 1'b1;
        for (int symbol = 0; symbol < symbol_count; symbol++) begin
          expected_seq_symbols.push_back(symbol);
        end
        fork
          for (int symbol = 0; symbol < symbol_count; symbol++) begin
            wait (cir_ready_count >= symbol);
            if (symbol == 3) lane_on[off_lane] <= 1'b1;
            fill_symbol(symbol);
          end
          begin
            wait (boundary_cycle.exists(1));
            @(posedge clk iff fft_engine_active);
            clocks(3 * (1 << case_log2n[case_of(1)]) / 8);
            lane_on[off_lane] <= 1'b0;
          end
          sequencer_loop(symbol_count);
          fine_timing_loop(symbol_count);
        join
        if (lane_hold_checks == 0) begin
          errors++;
          $error("the lane's clock was never off");
        end
        $display("lane %0d held for %0d clocks", off_lane, lane_hold_checks);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    clocks(20);
    report();
    if (bins_checked == 0 || cir_checked == 0) begin
      errors++;
      $error("nothing was checked");
    end
    if (errors != 0 || (overruns != 0 && test_name != "overrun")) begin
      $fatal(1, "FAIL: %s, %0d errors", test_name, errors);
    end
    $display("PASS: %s", test_name);
    $finish;
  end

endmodule
