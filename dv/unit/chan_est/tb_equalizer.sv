// Equalizer testbench: plays an equalizer stimulus file with tready patterns and resets, and logs
// every handshaked beat

module tb_equalizer;
  import msh_pkg::*;

  logic                             clk = 1'b0;
  logic                             hard_rst_n = 1'b1;
  logic                             soft_reset = 1'b0;
  logic                             flush = 1'b0;
  logic                             core_rst_n;
  msh_cfg_t                         cfg;
  msh_eq_in_t     [   ANTENNAS-1:0] eq_data;
  logic           [   ANTENNAS-1:0] eq_valid = '0;
  msh_sym_tag_t   [   ANTENNAS-1:0] eq_tag;
  logic           [   ANTENNAS-1:0] eq_sym_start = '0;
  logic           [   ANTENNAS-1:0] eq_sym_end = '0;
  // branches whose estimators send, and the weights their tags carry
  logic           [   ANTENNAS-1:0] send_mask;
  msh_weight_t    [   ANTENNAS-1:0] weights;
  logic                             tvalid;
  logic                             tready = 1'b0;
  logic           [AXIS_DATA_W-1:0] tdata;
  logic           [AXIS_USER_W-1:0] tuser;
  logic                             tlast;
  logic                             truncate;
  logic                             busy;
  int                               ready_mode = 0;
  int                               log_file;
  int                               stimulus;
  longint                           cycle = 0;
  msh_axis_data_t                   beat;
  msh_axis_user_t                   user;
  logic                             flush_watch = 1'b0;
  int                               flush_beats = 0;

  always #5 clk = ~clk;

  // Latency of the first carrier into an empty FIFO with tready high
  longint first_in_cycle = -1;
  int     latency = -1;

  always @(posedge clk) begin
    if (hard_rst_n && eq_valid != '0 && first_in_cycle < 0) first_in_cycle = cycle;
    if (hard_rst_n && tvalid && latency < 0 && first_in_cycle >= 0) begin
      latency = int'(cycle - first_in_cycle);
    end
  end

  // The core reset is asserted by the hardware reset and by the soft reset
  assign core_rst_n = hard_rst_n && !soft_reset;

  msh_equalizer u_dut (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .out_rst_n      (hard_rst_n),
      .soft_reset     (soft_reset),
      .pwr_eq_flush   (flush),
      .cfg            (cfg),
      .ce_eq_tag      (eq_tag),
      .ce_eq_data     (eq_data),
      .ce_eq_valid    (eq_valid),
      .ce_eq_sym_start(eq_sym_start),
      .ce_eq_sym_end  (eq_sym_end),
      .m_axis_tvalid  (tvalid),
      .m_axis_tready  (tready),
      .m_axis_tdata   (tdata),
      .m_axis_tuser   (tuser),
      .m_axis_tlast   (tlast),
      .eq_reg_truncate(truncate),
      .eq_pwr_busy    (busy)
  );

  assign beat = tdata[$bits(msh_axis_data_t)-1:0];
  assign user = tuser;

  function automatic int wide(input logic signed [15:0] value);
    return int'(value);
  endfunction

  // Stall the sink and wait until a beat is presented
  task automatic stall_presented();
    ready_mode = 3;
    while (!tvalid) @(negedge clk);
    @(negedge clk);
  endtask

  // Soft reset for a number of clocks, logged as such
  task automatic soft_reset_for(input int clocks);
    $fdisplay(log_file, "K");
    soft_reset = 1'b1;
    repeat (clocks) @(negedge clk);
    soft_reset = 1'b0;
  endtask

  // Downstream
  always @(negedge clk) begin
    case (ready_mode)
      0: tready <= 1'b1;
      1: tready <= ($urandom % 2) == 0;
      2: tready <= ($urandom % 5) == 0;
      4: tready <= ($urandom % 4) != 0;
      default: tready <= 1'b0;
    endcase
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > 64'd5000000) $fatal(1, "watchdog");
    if (hard_rst_n && tvalid && tready) begin
      $fdisplay(log_file, "A %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", wide(beat.re),
                wide(beat.im), beat.csi, beat.index, beat.tps, beat.continual, beat.scattered,
                beat.truncated, beat.tag_valid, user.count, user.frame, user.sym_in_frame, tlast);
    end
    if (truncate) $fdisplay(log_file, "X");
    // Combined channel power and Y G* of each carrier, as they enter the reciprocal
    if (core_rst_n && u_dut.u_datapath.marker_q[2].valid) begin
      $fdisplay(log_file, "M %0d %0d %0d", u_dut.u_datapath.power_s2_q, u_dut.u_datapath.z_re_q[2],
                u_dut.u_datapath.z_im_q[2]);
    end
    if (flush_watch && tvalid && tready) flush_beats++;
    if (!hard_rst_n && tvalid) $error("tvalid during hardware reset");
  end

  initial begin
    string path;
    string kind;
    int code;
    int a, b, c, d, e, f, g;
    int mask;
    int weighted_re, weighted_im, estimate_valid;
    if (!$value$plusargs("stimulus=%s", path)) $fatal(1, "no +stimulus");
    stimulus = $fopen(path, "r");
    if (!$value$plusargs("log=%s", path)) $fatal(1, "no +log");
    log_file = $fopen(path, "w");
    // A real edge, so that four-state simulators apply the asynchronous reset before any clock
    #1 hard_rst_n = 1'b0;
    cfg = '0;
    cfg.csi_scale = 16'h0014;
    eq_data = '0;
    eq_tag = '0;
    mask = 1;
    void'($value$plusargs("mask=%d", mask));
    send_mask = ANTENNAS'(mask);
    weights   = '0;
    for (int branch = 0; branch < ANTENNAS; branch++) weights[branch] = BRANCH_WEIGHT_ONE;
    repeat (4) @(negedge clk);
    hard_rst_n = 1'b1;
    repeat (4) @(negedge clk);
    forever begin
      code = $fscanf(stimulus, "%s", kind);
      if (code != 1) $fatal(1, "stimulus ended without Q");
      if (kind == "Q") break;
      case (kind)
        "T": begin
          code = $fscanf(stimulus, "%d", a);
          ready_mode = a;
        end
        "G": begin
          code = $fscanf(stimulus, "%d", a);
          repeat (a) @(negedge clk);
        end
        "S": begin
          code = $fscanf(stimulus, "%d %d %d %d", a, b, c, d);
          for (int branch = 0; branch < ANTENNAS; branch++) begin
            eq_tag[branch] = '0;
            eq_tag[branch].count = SYM_CNT_W'(a);
            eq_tag[branch].sym_in_frame = SYM_IN_FRAME_W'(b);
            eq_tag[branch].frame = FRAME_W'(c);
            eq_tag[branch].frame_known = d[0];
            eq_tag[branch].weight = weights;
          end
          eq_sym_start = send_mask;
          @(negedge clk);
          eq_sym_start = '0;
        end
        "C": begin
          // One carrier, the same on every sending branch, with G = H as at a weight of one
          code = $fscanf(stimulus, "%d %d %d %d %d %d %d", a, b, c, d, e, f, g);
          for (int branch = 0; branch < ANTENNAS; branch++) begin
            eq_data[branch].index = CAR_IDX_W'(a);
            eq_data[branch].iq.re = CE_W'(b);
            eq_data[branch].iq.im = CE_W'(c);
            eq_data[branch].chan.re = CE_W'(d);
            eq_data[branch].chan.im = CE_W'(e);
            eq_data[branch].weighted = eq_data[branch].chan;
            eq_data[branch].flags = 6'(f);
            eq_data[branch].valid_estimate = g[0];
          end
          eq_valid = send_mask;
          @(negedge clk);
          eq_valid = '0;
          @(negedge clk);
        end
        "W": begin
          // Sending branches and the weights of the following symbols
          code = $fscanf(stimulus, "%d", a);
          send_mask = ANTENNAS'(a);
          for (int branch = 0; branch < ANTENNAS; branch++) begin
            code = $fscanf(stimulus, "%d", b);
            weights[branch] = msh_weight_t'(b);
          end
        end
        "N": begin
          // One carrier with its own values on each branch: Y, H, G and the estimate's valid flag
          code = $fscanf(stimulus, "%d %d", a, f);
          for (int branch = 0; branch < ANTENNAS; branch++) begin
            code = $fscanf(
                stimulus,
                "%d %d %d %d %d %d %d",
                b,
                c,
                d,
                e,
                weighted_re,
                weighted_im,
                estimate_valid
            );
            eq_data[branch].index = CAR_IDX_W'(a);
            eq_data[branch].flags = 6'(f);
            eq_data[branch].iq.re = CE_W'(b);
            eq_data[branch].iq.im = CE_W'(c);
            eq_data[branch].chan.re = CE_W'(d);
            eq_data[branch].chan.im = CE_W'(e);
            eq_data[branch].weighted.re = CE_W'(weighted_re);
            eq_data[branch].weighted.im = CE_W'(weighted_im);
            eq_data[branch].valid_estimate = estimate_valid[0];
          end
          eq_valid = send_mask;
          @(negedge clk);
          eq_valid = '0;
          @(negedge clk);
        end
        "E": begin
          eq_sym_end = send_mask;
          @(negedge clk);
          eq_sym_end = '0;
        end
        "K": begin
          // Soft reset while a beat is presented and tready is low
          code = $fscanf(stimulus, "%d", a);
          stall_presented();
          $fdisplay(log_file, "K");
          soft_reset = 1'b1;
          repeat (12) @(negedge clk);
          if (!tvalid) $error("presented beat dropped by the soft reset");
          ready_mode = 1;
          repeat (a) @(negedge clk);
          if (tvalid) $error("tvalid high after the soft reset closed the stream");
          soft_reset = 1'b0;
        end
        "F": begin
          // Flush while a beat is presented and tready is low
          code = $fscanf(stimulus, "%d", a);
          stall_presented();
          $fdisplay(log_file, "F");
          flush = 1'b1;
          flush_watch = 1'b1;
          flush_beats = 0;
          @(negedge clk);
          flush = 1'b0;
          repeat (a) begin
            if (!tvalid) $error("presented beat dropped by the flush");
            if (!busy) $error("busy low with beats left after the flush");
            @(negedge clk);
          end
          ready_mode = 1;
          while (busy) @(negedge clk);
          flush_watch = 1'b0;
          $fdisplay(log_file, "D %0d", flush_beats);
          repeat (20) @(negedge clk);
          if (tvalid) $error("beat from behind the flush presented");
        end
        "P": begin
          // Flush pulse in the stream, whatever is presented
          $fdisplay(log_file, "P");
          flush = 1'b1;
          @(negedge clk);
          flush = 1'b0;
        end
        "R": begin
          // Soft reset that ends while the presented beat still waits for tready
          code = $fscanf(stimulus, "%d", a);
          stall_presented();
          soft_reset_for(a);
        end
        "Y": begin
          // Soft reset in the stream, whatever is presented
          code = $fscanf(stimulus, "%d", a);
          soft_reset_for(a);
        end
        "Z": begin
          // Soft reset held with nothing left to send
          code = $fscanf(stimulus, "%d", a);
          soft_reset = 1'b1;
          repeat (a) @(negedge clk);
          $fdisplay(log_file, "B %0d %0d", busy, tvalid);
          soft_reset = 1'b0;
        end
        "H": begin
          code = $fscanf(stimulus, "%d", a);
          hard_rst_n = 1'b0;
          $fdisplay(log_file, "H");
          repeat (a) @(negedge clk);
          hard_rst_n = 1'b1;
        end
        default: $fatal(1, "bad stimulus line %s", kind);
      endcase
    end
    ready_mode = 1;
    repeat (50) @(negedge clk);
    while (busy) @(negedge clk);
    repeat (10) @(negedge clk);
    $fdisplay(log_file, "L %0d", latency);
    $fclose(log_file);
    $display("latency carrier in to tvalid %0d clocks", latency);
    $display("TB DONE");
    $finish;
  end

endmodule
