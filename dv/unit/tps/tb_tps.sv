// Testbench of the TPS decoder: replays the command file written by gen_tps_cases.py

`timescale 1ns / 1ps

module tb_tps;
  import msh_pkg::*;

  localparam int PERIOD = 400;
  localparam real LOCK_LIMIT = 84.0;
  // The seed adds the bits of A+1 and A+2, so the latest lock must come at least a symbol earlier
  localparam real SEED_GAIN = 1.0;
  // Symbol periods a provisional lock on a false sync word can last (doc/tps.rst, Fast decode)
  localparam real FALSE_LOCK_LIMIT = 50.0;

  logic                                   clk;
  logic                                   rst_n;
  msh_cfg_t                               cfg;
  msh_mode_e                              track_all_mode;
  msh_carrier_t      [      ANTENNAS-1:0] seq_all_carrier;
  msh_branch_mask_t                       seq_all_branch_valid;
  msh_branch_state_t [      ANTENNAS-1:0] track_all_branch;
  logic                                   seq_all_valid;
  logic                                   seq_all_search;
  msh_sym_tag_t                           seq_all_tag;
  logic                                   seq_all_sym_start;
  logic                                   seq_all_sym_end;
  logic                                   track_tps_start;
  logic                                   track_tps_seed_valid;
  msh_carrier_t      [      ANTENNAS-1:0] track_tps_seed_carrier;
  logic                                   track_tps_seed_bit;
  logic                                   pwr_tps_resume;
  logic              [      TPS_BITS-1:0] pwr_tps_word;
  logic                                   pwr_tps_lock;
  logic              [     SYM_CNT_W-1:0] pwr_tps_frame_offset;
  logic                                   tps_track_lock;
  logic                                   tps_track_sync_loss;
  logic                                   tps_seq_frame_valid;
  logic              [     SYM_CNT_W-1:0] tps_seq_frame_offset;
  logic              [      TPS_BITS-1:0] tps_reg_word;
  logic              [SYM_IN_FRAME_W-1:0] tps_reg_sym_in_frame;
  logic              [       FRAME_W-1:0] tps_reg_frame;
  logic                                   tps_reg_lock;
  logic                                   tps_reg_lock_event;
  logic                                   tps_reg_syndrome;
  logic                                   tps_reg_change;

  msh_tps u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .track_all_mode        (track_all_mode),
      .seq_all_carrier       (seq_all_carrier),
      .seq_all_branch_valid  (seq_all_branch_valid),
      .track_all_branch      (track_all_branch),
      .seq_all_valid         (seq_all_valid),
      .seq_all_search        (seq_all_search),
      .seq_all_tag           (seq_all_tag),
      .seq_all_sym_start     (seq_all_sym_start),
      .seq_all_sym_end       (seq_all_sym_end),
      .track_tps_start       (track_tps_start),
      .track_tps_seed_valid  (track_tps_seed_valid),
      .track_tps_seed_carrier(track_tps_seed_carrier),
      .track_tps_seed_bit    (track_tps_seed_bit),
      .pwr_tps_resume        (pwr_tps_resume),
      .pwr_tps_word          (pwr_tps_word),
      .pwr_tps_lock          (pwr_tps_lock),
      .pwr_tps_frame_offset  (pwr_tps_frame_offset),
      .tps_track_lock        (tps_track_lock),
      .tps_track_sync_loss   (tps_track_sync_loss),
      .tps_seq_frame_valid   (tps_seq_frame_valid),
      .tps_seq_frame_offset  (tps_seq_frame_offset),
      .tps_reg_word          (tps_reg_word),
      .tps_reg_sym_in_frame  (tps_reg_sym_in_frame),
      .tps_reg_frame         (tps_reg_frame),
      .tps_reg_lock          (tps_reg_lock),
      .tps_reg_lock_event    (tps_reg_lock_event),
      .tps_reg_syndrome      (tps_reg_syndrome),
      .tps_reg_change        (tps_reg_change)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Event counts since the last check
  longint cycle = 0;
  int     lock_total = 0;
  int     syndrome_total = 0;
  int     change_total = 0;
  int     loss_total = 0;
  int     lock_events;
  int     syndrome_events;
  int     change_events;
  int     loss_events;
  int     lock_seen;
  int     syndrome_seen;
  int     change_seen;
  int     loss_seen;
  longint lock_cycle;

  // Clocks from the symbol end to each event, largest seen
  longint end_cycle = 0;
  longint latency_lock = 0;
  longint latency_syndrome = 0;
  longint latency_change = 0;
  longint latency_loss = 0;
  always @(posedge clk) begin
    if (seq_all_sym_end) end_cycle <= cycle;
    if (rst_n && tps_reg_lock_event && cycle - end_cycle > latency_lock)
      latency_lock <= cycle - end_cycle;
    if (rst_n && tps_reg_syndrome && cycle - end_cycle > latency_syndrome)
      latency_syndrome <= cycle - end_cycle;
    if (rst_n && tps_reg_change && cycle - end_cycle > latency_change)
      latency_change <= cycle - end_cycle;
    if (rst_n && tps_track_sync_loss && cycle - end_cycle > latency_loss)
      latency_loss <= cycle - end_cycle;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      lock_total     <= lock_total + int'(tps_reg_lock_event);
      syndrome_total <= syndrome_total + int'(tps_reg_syndrome);
      change_total   <= change_total + int'(tps_reg_change);
      loss_total     <= loss_total + int'(tps_track_sync_loss);
      if (tps_reg_lock_event) begin
        lock_cycle <= cycle;
      end
    end
  end

  // Test state
  int                    fd;
  int                    errors;
  int                    checks;
  int                    cases;
  string                 case_name;
  longint                start_cycle;
  longint                symbol_cycle;
  real                   lock_periods;
  real                   worst_bounded;
  real                   worst_unbounded;
  int                    bounded_locks;
  // Lock of each start position of the sweep, with and without the seed
  real                   sweep_lock             [2] [SYMBOLS_PER_FRAME];
  bit                    sweep_seen             [2] [SYMBOLS_PER_FRAME];
  real                   sweep_worst            [2];
  int                    wakes = 0;
  // Words the transmitter sent in this case, when the command file lists them
  logic   [TPS_BITS-1:0] sent_words             [$];
  // Locks on a word never sent: count, longest, and the latest true lock after one
  int                    false_locks = 0;
  int                    false_cases = 0;
  bit                    false_open = 1'b0;
  bit                    false_in_case = 1'b0;
  bit                    false_overdue = 1'b0;
  longint                false_cycle;
  real                   false_longest = 0.0;
  real                   true_after_false = 0.0;

  // Differential bits, printed with +trace
  bit                    trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && rst_n && u_dut.diff_decode_valid) begin
      $display("bit ok %0b value %0b count %0d state %0d fill %0d", u_dut.diff_decode_ok,
               u_dut.diff_decode_bit, u_dut.diff_decode_count, u_dut.u_decode.state_q,
               u_dut.u_decode.fill_q);
    end
  end

  // Frame number and cell identifier byte of every new word in the cell identifier cases
  logic [TPS_BITS-1:0] word_seen = '0;
  logic [7:0] cell_byte;
  always_comb begin
    for (int i = 0; i < 8; i++) cell_byte[7-i] = tps_reg_word[40+i];
  end
  always @(posedge clk) begin
    if (rst_n && tps_reg_word != word_seen) begin
      word_seen <= tps_reg_word;
      if (case_name.substr(0, 6) == "cell_id" && tps_reg_word != '0) begin
        $display("%s: word of frame %0d, cell identifier byte %02h", case_name,
                 {tps_reg_word[23], tps_reg_word[24]} + 1, cell_byte);
      end
    end
  end

  // A locked word must be one the transmitter sent, except on a provisional lock, which must end
  // within the limit
  real false_periods;
  always @(posedge clk) begin
    if (sent_words.size() > 0 && rst_n && tps_reg_lock && !(tps_reg_word inside {sent_words})) begin
      if (!false_open) begin
        false_open  = 1'b1;
        false_cycle = cycle;
        false_locks++;
        if (!false_in_case) false_cases++;
        false_in_case = 1'b1;
        $display("%s: false lock with word %017h", case_name, tps_reg_word);
      end else if (!false_overdue && real'(cycle - false_cycle) > FALSE_LOCK_LIMIT * PERIOD) begin
        false_overdue = 1'b1;
        fail($sformatf(
             "locked word %017h was never transmitted, held over %0.0f symbols",
             tps_reg_word,
             FALSE_LOCK_LIMIT
             ));
      end
    end else if (false_open) begin
      false_open = 1'b0;
      false_overdue = 1'b0;
      false_periods = real'(cycle - false_cycle) / real'(PERIOD);
      $display("%s: false lock ended after %0.2f symbol periods", case_name, false_periods);
      if (false_periods > false_longest) false_longest = false_periods;
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) begin
      $display("ERROR %s cycle %0d: %s", case_name, cycle, what);
    end
  endtask

  // Inputs change on the falling edge
  task automatic idle_inputs();
    seq_all_valid        = 1'b0;
    seq_all_sym_start    = 1'b0;
    seq_all_sym_end      = 1'b0;
    track_tps_start      = 1'b0;
    track_tps_seed_valid = 1'b0;
    pwr_tps_resume       = 1'b0;
  endtask

  task automatic step();
    @(negedge clk);
    idle_inputs();
  endtask

  // one value per branch, then the bin and flags that every branch shares
  task automatic carrier_fields(output msh_carrier_t [ANTENNAS-1:0] carrier);
    int re, im, bin, tps, prbs;
    carrier = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      void'($fscanf(fd, "%d %d", re, im));
      carrier[a].iq.re = CE_W'(re);
      carrier[a].iq.im = CE_W'(im);
    end
    void'($fscanf(fd, "%d %d %d", bin, tps, prbs));
    for (int a = 0; a < ANTENNAS; a++) begin
      carrier[a].bin = (BIN_W + 1)'(bin);
      carrier[a].flags.tps = tps[0];
      carrier[a].flags.prbs = prbs[0];
    end
  endtask

  task automatic check_symbol();
    int t, lock_event, syndrome, change, loss, lock, offset, sym, frame, bound;
    logic [TPS_BITS-1:0] word;
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %h %d %d %d %d",
        t,
        lock_event,
        syndrome,
        change,
        loss,
        lock,
        word,
        offset,
        sym,
        frame,
        bound
    ));
    while (cycle - symbol_cycle < PERIOD) step();
    lock_events     = lock_total - lock_seen;
    syndrome_events = syndrome_total - syndrome_seen;
    change_events   = change_total - change_seen;
    loss_events     = loss_total - loss_seen;
    lock_seen       = lock_total;
    syndrome_seen   = syndrome_total;
    change_seen     = change_total;
    loss_seen       = loss_total;
    checks++;
    if (lock_events != lock_event)
      fail($sformatf("symbol %0d: %0d lock events, expected %0d", t, lock_events, lock_event));
    if (syndrome_events != syndrome)
      fail($sformatf("symbol %0d: %0d syndrome events, expected %0d", t, syndrome_events, syndrome
           ));
    if (change_events != change)
      fail($sformatf("symbol %0d: %0d change events, expected %0d", t, change_events, change));
    if (loss_events != loss)
      fail($sformatf("symbol %0d: %0d sync losses, expected %0d", t, loss_events, loss));
    if (tps_reg_lock != lock[0] || tps_track_lock != lock[0] || tps_seq_frame_valid != lock[0])
      fail($sformatf("symbol %0d: lock %0b, expected %0d", t, tps_reg_lock, lock));
    if (tps_reg_word !== word)
      fail($sformatf("symbol %0d: word %017h, expected %017h", t, tps_reg_word, word));
    if (lock != 0) begin
      if (tps_seq_frame_offset != SYM_CNT_W'(offset))
        fail($sformatf("symbol %0d: frame offset %0d, expected %0d", t, tps_seq_frame_offset, offset
             ));
      if (tps_reg_sym_in_frame != SYM_IN_FRAME_W'(sym) || tps_reg_frame != FRAME_W'(frame))
        fail($sformatf(
             "symbol %0d: position %0d/%0d, expected %0d/%0d",
             t,
             tps_reg_frame,
             tps_reg_sym_in_frame,
             frame,
             sym
             ));
    end
    if (lock_event != 0 && lock_events == 1) begin
      lock_periods = real'(lock_cycle - start_cycle) / real'(PERIOD);
      $display("%s: lock %0.2f symbol periods after start, word %017h", case_name, lock_periods,
               tps_reg_word);
      if (case_name.substr(0, 5) == "sweep_") begin
        int unseeded;
        int position;
        unseeded = int'(case_name.substr(0, 14) == "sweep_unseeded_");
        position = case_name.substr(case_name.len() - 2, case_name.len() - 1).atoi();
        sweep_lock[unseeded][position] = lock_periods;
        sweep_seen[unseeded][position] = 1'b1;
      end
      if (false_in_case && tps_reg_word inside {sent_words}) begin
        $display("%s: true lock %0.2f symbol periods after start, after a false one", case_name,
                 lock_periods);
        if (lock_periods > true_after_false) true_after_false = lock_periods;
      end
      if (bound == 1) begin
        bounded_locks++;
        if (lock_periods > worst_bounded) worst_bounded = lock_periods;
        if (lock_periods > LOCK_LIMIT) fail($sformatf("lock after %0.2f symbols", lock_periods));
      end else if (bound == 2 && lock_periods > worst_unbounded) begin
        worst_unbounded = lock_periods;
      end
    end
  endtask

  initial begin
    string path;
    string command;
    msh_carrier_t [ANTENNAS-1:0] carrier;
    int count, win, search, mode, poly, loss, last, bit_value, dummy, lock_value, offset_value;

    // falling edge at once, so the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    errors = 0;
    checks = 0;
    cases = 0;
    worst_bounded = 0.0;
    worst_unbounded = 0.0;
    bounded_locks = 0;
    lock_seen = 0;
    syndrome_seen = 0;
    change_seen = 0;
    loss_seen = 0;
    cfg = '0;
    track_all_mode = MODE_2K;
    seq_all_carrier = '0;
    seq_all_branch_valid = '1;
    track_all_branch = {ANTENNAS{BRANCH_IN_SERVICE, 1'b0}};
    seq_all_search = 1'b0;
    seq_all_tag = '0;
    track_tps_seed_carrier = '0;
    track_tps_seed_bit = 1'b0;
    pwr_tps_word = '0;
    pwr_tps_lock = 1'b0;
    pwr_tps_frame_offset = '0;
    idle_inputs();
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases file");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    repeat (3) @(negedge clk);

    forever begin
      if ($fscanf(fd, "%s", command) != 1) begin
        fail("command file ends without Q");
        break;
      end
      if (command == "Q") break;
      case (command)
        "C": begin
          void'($fscanf(fd, "%s", case_name));
          cases++;
          sent_words.delete();
          false_in_case = 1'b0;
        end
        "V": begin
          int sent_count;
          logic [TPS_BITS-1:0] sent_word;
          void'($fscanf(fd, "%d", sent_count));
          for (int n = 0; n < sent_count; n++) begin
            void'($fscanf(fd, "%h", sent_word));
            sent_words.push_back(sent_word);
          end
        end
        "P": begin
          void'($fscanf(fd, "%d %d %d %d", mode, poly, loss, dummy));
          track_all_mode = msh_mode_e'(mode);
          cfg.tps_parity_poly = 15'(poly);
          cfg.tps_loss_count = 8'(loss);
        end
        "R": begin
          // reset, with the next command's input in the first clock after it
          rst_n = 1'b0;
          idle_inputs();
          repeat (3) @(negedge clk);
          if (tps_reg_lock !== 1'b0 || tps_reg_word !== '0 || tps_seq_frame_valid !== 1'b0)
            fail("outputs not cleared in reset");
          rst_n = 1'b1;
        end
        "U": begin
          // warm wake: retained word, lock and frame offset, one clock
          void'($fscanf(fd, "%h %d %d", pwr_tps_word, lock_value, offset_value));
          pwr_tps_lock = lock_value[0];
          pwr_tps_frame_offset = SYM_CNT_W'(offset_value);
          pwr_tps_resume = 1'b1;
          step();
          if (tps_reg_lock !== lock_value[0] || tps_reg_word !== pwr_tps_word)
            fail("retained lock or word not taken back at the wake");
          if (lock_value != 0 && tps_seq_frame_offset !== SYM_CNT_W'(offset_value))
            fail("retained frame offset not taken back at the wake");
          wakes++;
        end
        "S": begin
          track_tps_start = 1'b1;
          start_cycle = cycle;
          step();
        end
        "D": begin
          carrier_fields(carrier);
          void'($fscanf(fd, "%d %d", last, bit_value));
          for (int a = 0; a < ANTENNAS; a++) carrier[a].flags.last = last[0];
          track_tps_seed_carrier = carrier;
          track_tps_seed_bit = bit_value[0];
          track_tps_seed_valid = 1'b1;
          step();
          step();
        end
        "B": begin
          // each branch's valid bit and service from this symbol on
          int valid_value, service_value;
          for (int a = 0; a < ANTENNAS; a++) begin
            void'($fscanf(fd, "%d %d", valid_value, service_value));
            seq_all_branch_valid[a] = valid_value[0];
            track_all_branch[a] = '{
                state: service_value[0] ? BRANCH_IN_SERVICE : BRANCH_CAPTURING,
                disable_pending: 1'b0
            };
          end
        end
        "Y": begin
          void'($fscanf(fd, "%d %d %d", count, win, search));
          symbol_cycle = cycle;
          seq_all_tag = '{count: SYM_CNT_W'(count), win_pos: WIN_POS_W'(win), default: '0};
          seq_all_search = search[0];
          seq_all_sym_start = 1'b1;
          step();
          step();
        end
        "K": begin
          carrier_fields(carrier);
          seq_all_carrier = carrier;
          seq_all_valid   = 1'b1;
          step();
          step();
          if ($urandom_range(7) == 0) step();
        end
        "Z": begin
          seq_all_sym_end = 1'b1;
          step();
        end
        "G": begin
          int gap;
          void'($fscanf(fd, "%d", gap));
          repeat (gap) step();
        end
        "X": check_symbol();
        "W": begin
          symbol_cycle = cycle;
          while (cycle - symbol_cycle < PERIOD) step();
        end
        "E": begin
          while (cycle - symbol_cycle < PERIOD) step();
        end
        default: begin
          fail({"unknown command ", command});
          break;
        end
      endcase
    end

    // Latest lock of the sweep, with and without the seed. The two-branch case list has no sweep.
    if (ANTENNAS == 1) begin
      sweep_worst[0] = 0.0;
      sweep_worst[1] = 0.0;
      for (int position = 0; position < SYMBOLS_PER_FRAME; position++) begin
        if (!sweep_seen[0][position] || !sweep_seen[1][position])
          fail($sformatf("sweep start %0d did not lock with and without the seed", position));
        for (int unseeded = 0; unseeded < 2; unseeded++)
        if (sweep_lock[unseeded][position] > sweep_worst[unseeded])
          sweep_worst[unseeded] = sweep_lock[unseeded][position];
      end
      $display(
          "sweep: latest lock over the %0d start positions %0.2f symbol periods after start %s",
          SYMBOLS_PER_FRAME, sweep_worst[0], "with the seed");
      $display(
          "sweep: latest lock over the %0d start positions %0.2f symbol periods after start %s",
          SYMBOLS_PER_FRAME, sweep_worst[1], "without the seed");
      if (sweep_worst[1] - sweep_worst[0] < SEED_GAIN)
        fail($sformatf("the seed brings the latest lock less than %0.1f symbol earlier", SEED_GAIN
             ));
    end
    $display("TPS decoder: %0d cases, %0d symbol checks, %0d warm wakes, %0d errors", cases,
             checks, wakes, errors);
    $display("lock: worst %0.2f symbol periods after start over %0d seeded starts (limit %0.0f)",
             worst_bounded, bounded_locks, LOCK_LIMIT);
    $display("lock: worst %0.2f symbol periods after start without the seed", worst_unbounded);
    $display("false: %0d locks on an unsent word in %0d cases, longest %0.2f symbol periods %s",
             false_locks, false_cases, false_longest, $sformatf("(limit %0.0f)", FALSE_LOCK_LIMIT));
    $display("false: latest true lock after a false one %0.2f symbol periods after start",
             true_after_false);
    $display("latency: clocks from the symbol end to lock %0d, syndrome %0d, change %0d, loss %0d",
             latency_lock, latency_syndrome, latency_change, latency_loss);
    if (errors == 0 && checks > 0) $display("PASS tb_tps");
    else $display("FAIL tb_tps");
    $finish;
  end

endmodule
