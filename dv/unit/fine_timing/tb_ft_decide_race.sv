// Directed cases of the move decision around events in the decision's own clocks

module tb_ft_decide_race;
  import msh_pkg::*;
  import msh_ft_pkg::*;

  logic                            clk;
  logic                            rst_n;
  logic                            ft_enable;
  logic                            cir_start;
  logic                            scan_valid;
  msh_ft_scan_t                    scan_result;
  logic                            win_all_boundary;
  logic            [WIN_POS_W-1:0] boundary_win_pos;
  msh_move_t                       ft_win_move;
  logic                            ft_win_move_valid;
  logic                            ft_win_place;
  msh_place_t                      ft_win_place_move;
  logic                            win_ft_move_ack;
  logic                            ft_ce_invalidate;
  logic                            decide_busy;
  logic                            in_band;
  logic                            spread_over_guard;
  logic                            clamped;
  logic                            clamp_event;
  logic                            withdraw_event;
  msh_ft_profile_t                 ft_pwr_profile;
  logic                            target_valid;
  logic            [WIN_POS_W-1:0] target_pos;
  logic                            placing;
  int                              failures;

  msh_ft_decide u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .mode             (MODE_2K),
      .guard            (GUARD_1_32),
      .move_bound       (7'd16),
      .margin           (SAMPLE_CNT_W'(8)),
      .ft_enable        (ft_enable),
      .track_ft_warm    (1'b0),
      .cir_start        (cir_start),
      .cir_win_pos      (16'd100),
      .cir_fill         (FILL_W'(4)),
      .placing          (placing),
      .scan_valid       (scan_valid),
      .scan_result      (scan_result),
      .win_all_boundary (win_all_boundary),
      .boundary_win_pos (boundary_win_pos),
      .ft_win_move      (ft_win_move),
      .ft_win_move_valid(ft_win_move_valid),
      .ft_win_place     (ft_win_place),
      .ft_win_place_move(ft_win_place_move),
      .win_ft_move_ack  (win_ft_move_ack),
      .ft_ce_invalidate (ft_ce_invalidate),
      .decide_busy      (decide_busy),
      .in_band          (in_band),
      .spread_over_guard(spread_over_guard),
      .clamped          (clamped),
      .clamp_event      (clamp_event),
      .withdraw_event   (withdraw_event),
      .ft_pwr_profile   (ft_pwr_profile),
      .target_valid     (target_valid),
      .target_pos       (target_pos)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic restart();
    rst_n = 1'b0;
    ft_enable = 1'b0;
    cir_start = 1'b0;
    scan_valid = 1'b0;
    win_all_boundary = 1'b0;
    boundary_win_pos = 16'd100;
    win_ft_move_ack = 1'b0;
    // single path at bin 60 (40 samples), spread of 6 bins, window 100
    scan_result = '{
        found: 1'b1,
        peak_bin: 60,
        first_bin: 60,
        last_bin: 66,
        energy_fraction: 8'd255,
        win_pos: 16'd100,
        exponent: '0
    };
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic boundary();
    win_all_boundary <= 1'b1;
    @(posedge clk);
    win_all_boundary <= 1'b0;
  endtask

  // Watch the request port for a while after a decision
  task automatic watch(input string name, input logic expect_request, input logic expect_place,
                       input int expect_move);
    logic seen;
    logic seen_place;
    int   seen_move;
    seen = 1'b0;
    seen_place = 1'b0;
    seen_move = 0;
    repeat (16) begin
      @(posedge clk);
      if (ft_win_move_valid && !seen) begin
        seen = 1'b1;
        seen_place = ft_win_place;
        seen_move = int'(ft_win_place_move);
      end
    end
    $display("%s: request %0d place %0d move %0d (expected request %0d place %0d move %0d)", name,
             seen, seen_place, seen_move, expect_request, expect_place, expect_move);
    if ((seen != expect_request) || (seen && ((seen_place != expect_place)
        || (seen_move != expect_move)))) begin
      $display("%s: FAIL", name);
      failures++;
    end else begin
      $display("%s: PASS", name);
    end
  endtask

  task automatic decide(input logic signed [CIR_BIN_W-1:0] first_bin,
                        input logic [WIN_POS_W-1:0] win_pos);
    scan_result.first_bin = first_bin;
    scan_result.peak_bin  = first_bin;
    scan_result.last_bin  = first_bin + 6;
    scan_result.win_pos   = win_pos;
    scan_valid <= 1'b1;
    @(posedge clk);
    scan_valid <= 1'b0;
  endtask

  task automatic acknowledge();
    win_ft_move_ack <= 1'b1;
    @(posedge clk);
    win_ft_move_ack <= 1'b0;
  endtask

  task automatic expect_value(input string name, input int seen, input int expected);
    $display("%s: %0d (expected %0d)", name, seen, expected);
    if (seen != expected) begin
      $display("%s: FAIL", name);
      failures++;
    end
  endtask

  string test_name;

  initial begin
    failures = 0;
    if (!$value$plusargs("case=%s", test_name)) $fatal(1, "missing +case");

    case (test_name)
      // Enable high through the decision gives the placement, floor((120-24+1)/3) = 32
      "enable_before": begin
        restart();
        ft_enable <= 1'b1;
        boundary();
        repeat (3) @(posedge clk);
        scan_valid <= 1'b1;
        @(posedge clk);
        scan_valid <= 1'b0;
        watch("enable_before", 1'b1, 1'b1, 32);
      end

      // Enable rises two clocks after the decision starts: the first decision with the enable
      // high must be the placement or nothing, never a bounded move before the placement
      "enable_mid_decision": begin
        restart();
        boundary();
        repeat (3) @(posedge clk);
        scan_valid <= 1'b1;
        @(posedge clk);
        scan_valid <= 1'b0;
        @(posedge clk);
        ft_enable <= 1'b1;
        watch("enable_mid_decision", 1'b0, 1'b0, 0);
        // the next decision is the placement
        decide(16'sd60, 16'd100);
        watch("enable_mid_decision_next", 1'b1, 1'b1, 32);
      end

      // First boundary after reset in the clock the decision starts: the position was unknown
      // when the decision took it, and a boundary arrived during the decision, so no request
      "boundary_in_start_clock": begin
        restart();
        ft_enable <= 1'b1;
        @(posedge clk);
        scan_valid <= 1'b1;
        win_all_boundary <= 1'b1;
        @(posedge clk);
        scan_valid <= 1'b0;
        win_all_boundary <= 1'b0;
        watch("boundary_in_start_clock", 1'b0, 1'b0, 0);
      end

      // The clamp flag follows the last request. Placement +32, then a first path at bin 90 of
      // window 132 asks for floor((180-24+1)/3) = 52, clamped to the bound of 16, then a path at
      // bin 12 of window 148 is in the band and asks for nothing, so the flag stays set.
      "clamp_last_request": begin
        restart();
        ft_enable <= 1'b1;
        boundary();
        decide(16'sd60, 16'd100);
        watch("clamp_placement", 1'b1, 1'b1, 32);
        acknowledge();
        boundary_win_pos <= 16'd100;
        boundary();
        decide(16'sd90, 16'd132);
        watch("clamp_bounded", 1'b1, 1'b0, 16);
        expect_value("clamp_after_bounded", int'(clamped), 1);
        acknowledge();
        boundary_win_pos <= 16'd132;
        boundary();
        decide(16'sd12, 16'd148);
        watch("clamp_in_band", 1'b0, 1'b0, 0);
        expect_value("clamp_after_in_band", int'(clamped), 1);
      end

      // The profile describes the window in force. The placement decision reads a first path of
      // 120/3 = 40 samples. A second CIR of window 100 with its first path at bin 63 starts while
      // the +32 placement is pending, and the acknowledge arrives during it, so its profile is
      // dropped (40 stays). A third decision on the same CIR reads (126 - 3 * 32) / 3 = 10.
      "profile_ack_mid": begin
        restart();
        ft_enable <= 1'b1;
        boundary();
        decide(16'sd60, 16'd100);
        watch("profile_placement", 1'b1, 1'b1, 32);
        expect_value("profile_first_placement", int'(ft_pwr_profile.first), 40);
        decide(16'sd63, 16'd100);
        @(posedge clk);
        acknowledge();
        watch("profile_pending", 1'b0, 1'b0, 0);
        expect_value("profile_first_ack_mid", int'(ft_pwr_profile.first), 40);
        decide(16'sd63, 16'd100);
        watch("profile_after", 1'b0, 1'b0, 0);
        expect_value("profile_first_after", int'(ft_pwr_profile.first), 10);
        expect_value("profile_spread_after", int'(ft_pwr_profile.spread), 4);
      end

      default: $fatal(1, "unknown case %s", test_name);
    endcase

    if (failures != 0) $fatal(1, "%s: %0d failures", test_name, failures);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
