// Testbench of msh_window: plays the stimulus events and checks every output against the model.
// In the two-branch build the second branch carries samples of its own, checked on its FFT lane.

module tb_window;
  import msh_pkg::*;

  localparam int CLOCK_HALF = 5;
  localparam int MAX_EVENTS = 256;
  localparam int CLOCKS_PER_ADC = 4;
  localparam int UNIT = 1000000;
  localparam int RATIO = 1749913;

  logic                             clk;
  logic                             rst_n;
  msh_sample_t   [    ANTENNAS-1:0] rsmp_out_sample;
  logic                             rsmp_out_valid;
  logic          [SAMPLE_CNT_W-1:0] rsmp_out_count;
  logic                             track_win_enable;
  logic                             track_win_load;
  logic          [SAMPLE_CNT_W-1:0] track_win_start;
  msh_mode_e                        track_win_mode;
  msh_guard_e                       track_win_guard;
  msh_cfg_t                         cfg;
  msh_move_t                        ft_win_move;
  logic                             ft_win_move_valid;
  logic                             win_ft_move_ack;
  logic                             win_fft_we;
  logic          [  FFT_ADDR_W-1:0] win_fft_addr;
  msh_fft_word_t [    ANTENNAS-1:0] win_fft_data;
  logic                             win_all_boundary;
  msh_sym_tag_t                     win_all_tag;
  logic                             win_reg_move;
  logic                             win_reg_clamp;

  msh_window u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rsmp_out_sample     (rsmp_out_sample),
      .rsmp_out_valid      (rsmp_out_valid),
      .rsmp_out_count      (rsmp_out_count),
      .track_win_enable    (track_win_enable),
      .track_win_load      (track_win_load),
      .track_win_start     (track_win_start),
      .track_win_count_load(1'b0),
      .track_win_count     ('0),
      .track_win_pos       ('0),
      .track_win_mode      (track_win_mode),
      .track_win_guard     (track_win_guard),
      .cfg                 (cfg),
      .ft_win_move         (ft_win_move),
      .ft_win_move_valid   (ft_win_move_valid),
      .ft_win_place        (1'b0),
      .ft_win_place_move   ('0),
      .win_ft_move_ack     (win_ft_move_ack),
      .win_fft_we          (win_fft_we),
      .win_fft_addr        (win_fft_addr),
      .win_fft_data        (win_fft_data),
      .win_all_boundary    (win_all_boundary),
      .win_all_tag         (win_all_tag),
      .win_reg_move        (win_reg_move),
      .win_reg_clamp       (win_reg_clamp)
  );

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  // Sample content, the same function of the count as in the model
  function automatic msh_sample_t sample_of(input int count);
    msh_sample_t value;
    value.re = SAMPLE_W'((count * 37 + 11) % 16384 - 8192);
    value.im = SAMPLE_W'((count * 101 + 7) % 16384 - 8192);
    return value;
  endfunction

  // Branches after the first, with samples unrelated to the first branch's
  function automatic msh_sample_t branch_sample_of(input int branch, input int count);
    msh_sample_t value;
    if (branch == 0) return sample_of(count);
    value.re = SAMPLE_W'((count * 53 + 29 * branch) % 16384 - 8192);
    value.im = SAMPLE_W'((count * 89 + 3 * branch) % 16384 - 8192);
    return value;
  endfunction

  // Stimulus events
  int    event_index [MAX_EVENTS];
  string event_kind  [MAX_EVENTS];
  int    event_a     [MAX_EVENTS];
  int    event_b     [MAX_EVENTS];
  int    event_c     [MAX_EVENTS];
  int    events;
  int    count0;
  int    length;

  // Expected output, one item at a time
  int    expect_fd;
  string expect_kind;
  int    expect_a;
  int    expect_b;
  int    expect_c;
  int    run_left;
  int    errors;
  int    writes;
  int    boundaries;
  int    moves;
  int    clamps;
  bit    expect_done;

  task automatic next_expected();
    if ($fscanf(expect_fd, "%s %d %d %d\n", expect_kind, expect_a, expect_b, expect_c) != 4) begin
      expect_done = 1'b1;
      expect_kind = "";
    end
    if (expect_kind == "R") run_left = expect_c;
  endtask

  task automatic fail(input string what);
    errors++;
    $error("window: %s", what);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Output checks, in the order the model lists them
  always @(posedge clk) begin
    if (rst_n && win_fft_we) begin
      msh_sample_t expected_sample;
      writes++;
      if (expect_kind != "R") begin
        fail($sformatf("unexpected fill write at %0d", win_fft_addr));
      end else begin
        if (int'(win_fft_addr) != expect_a)
          fail($sformatf("fill address %0d, expected %0d", win_fft_addr, expect_a));
        for (int branch = 0; branch < ANTENNAS; branch++) begin
          expected_sample = branch_sample_of(branch, expect_b);
          if (win_fft_data[branch].re != FFT_W'(expected_sample.re)
              || win_fft_data[branch].im != FFT_W'(expected_sample.im)) begin
            fail($sformatf("fill data of branch %0d at %0d", branch, win_fft_addr));
          end
        end
        run_left--;
        expect_a++;
        expect_b = (expect_b + 1) % (1 << SAMPLE_CNT_W);
        if (run_left == 0) next_expected();
      end
    end
    if (rst_n && win_ft_move_ack) begin
      moves++;
      if (win_reg_clamp) clamps++;
      if (expect_kind != "M") fail("unexpected move");
      else begin
        if (int'(win_reg_clamp) != expect_b) fail("clamp flag");
        expected_move = expect_a;
        next_expected();
      end
    end
    if (rst_n && win_all_boundary) begin
      boundaries++;
      if (expect_kind != "B") fail("unexpected boundary");
      else begin
        if (int'(win_all_tag.count) != expect_a)
          fail($sformatf("tag count %0d, expected %0d", win_all_tag.count, expect_a));
        if (int'(win_all_tag.win_pos) != expect_b)
          fail($sformatf("win_pos %0d, expected %0d", win_all_tag.win_pos, expect_b));
        if (win_all_tag.frame_known || win_all_tag.sym_in_frame != 0 || win_all_tag.frame != 0)
          fail("frame fields not zero");
        next_expected();
      end
    end
  end

  // Move requester: raises the oldest queued request two clocks after a sample at the earliest,
  // holds it until the acknowledge
  int move_queue[$];
  bit outstanding;
  int clocks_since_sample;
  int expected_move;
  bit acked;

  always @(posedge clk) begin
    if (win_ft_move_ack) acked <= 1'b1;
  end

  always @(negedge clk) begin
    clocks_since_sample++;
    if (acked) begin
      acked = 1'b0;
      outstanding = 1'b0;
      ft_win_move_valid = 1'b0;
    end else if (!outstanding && move_queue.size() != 0 && clocks_since_sample >= 2) begin
      outstanding = 1'b1;
      ft_win_move = MOVE_W'(move_queue.pop_front());
      ft_win_move_valid = 1'b1;
    end
  end

  initial begin
    int fd;
    int distance;
    string kind;
    int index;
    int a;
    int b;
    int c;
    string events_path;
    string expect_path;
    if (!$value$plusargs("events=%s", events_path)) $fatal(1, "missing +events");
    if (!$value$plusargs("expect=%s", expect_path)) $fatal(1, "missing +expect");
    if (!$value$plusargs("count0=%d", count0)) $fatal(1, "missing +count0");
    if (!$value$plusargs("length=%d", length)) $fatal(1, "missing +length");

    fd = $fopen(events_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", events_path);
    events = 0;
    while ($fscanf(
        fd, "%d %s %d %d %d\n", index, kind, a, b, c
    ) == 5) begin
      event_index[events] = index;
      event_kind[events] = kind;
      event_a[events] = a;
      event_b[events] = b;
      event_c[events] = c;
      events++;
    end
    $fclose(fd);
    expect_fd = $fopen(expect_path, "r");
    if (expect_fd == 0) $fatal(1, "cannot open %s", expect_path);
    expect_done = 1'b0;
    next_expected();

    cfg = '0;
    rsmp_out_valid = 1'b0;
    rsmp_out_sample = '0;
    rsmp_out_count = '0;
    track_win_enable = 1'b0;
    track_win_load = 1'b0;
    track_win_start = '0;
    track_win_mode = MODE_2K;
    track_win_guard = GUARD_1_32;
    ft_win_move = '0;
    ft_win_move_valid = 1'b0;
    outstanding = 1'b0;
    acked = 1'b0;
    clocks_since_sample = 0;
    errors = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    distance = UNIT;
    for (int sample = 0, next_event = 0; sample < length; sample ++) begin
      int gap;
      bit reset_now;
      gap = 0;
      do begin
        gap += CLOCKS_PER_ADC;
        distance -= UNIT;
      end while (distance >= UNIT);
      distance += RATIO;
      repeat (gap - 1) @(negedge clk);

      // Events before this sample
      reset_now = 1'b0;
      for (int scan = next_event; scan < events && event_index[scan] == sample; scan++) begin
        if (event_kind[scan] == "reset") reset_now = 1'b1;
      end
      if (reset_now) begin
        // reset in mid-stream; the sample and a load come in the first clock after it
        rst_n = 1'b0;
        outstanding = 1'b0;
        ft_win_move_valid = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
      while (next_event < events && event_index[next_event] == sample) begin
        case (event_kind[next_event])
          "enable": track_win_enable = 1'(event_a[next_event]);
          "bound":  cfg.move_bound = (MOVE_W - 1)'(event_a[next_event]);
          "load": begin
            track_win_load  = 1'b1;
            track_win_start = SAMPLE_CNT_W'(event_a[next_event]);
            track_win_mode  = msh_mode_e'(event_b[next_event]);
            track_win_guard = msh_guard_e'(event_c[next_event]);
          end
          "move":   move_queue.push_back(event_a[next_event]);
          default:  ;
        endcase
        next_event++;
      end

      rsmp_out_valid = 1'b1;
      rsmp_out_count = SAMPLE_CNT_W'(count0 + sample);
      for (int branch = 0; branch < ANTENNAS; branch++) begin
        rsmp_out_sample[branch] = branch_sample_of(branch, (count0 + sample) % (1 << SAMPLE_CNT_W));
      end
      clocks_since_sample = 0;
      @(negedge clk);
      rsmp_out_valid = 1'b0;
      track_win_load = 1'b0;
    end
    repeat (20) @(negedge clk);
    if (!expect_done) fail($sformatf("model output left over, next item %s", expect_kind));
    $display("RESULT window writes=%0d boundaries=%0d moves=%0d clamps=%0d", writes, boundaries,
             moves, clamps);
    if (errors != 0) $fatal(1, "window: %0d errors", errors);
    $display("PASS window");
    $finish;
  end

endmodule
