// Differential demodulation of the TPS carriers. Each TPS carrier of a tracked symbol is read
// against the same carrier of the previous symbol, kept in a small store, and that previous value
// is first rotated to the current window position. The real parts of the products are summed over
// the symbol, and the sign of the sum is the differential bit, given out after the symbol ends.
// Each branch has its own store and rotator, and a branch's products count in a symbol when it is
// in service and captured both that symbol and the one before.

module msh_tps_diff
  import msh_pkg::*;
#(
    parameter int FFT_LOG2_W = $clog2(MAX_FFT_LOG2 + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              tps_diff_restart,
    input  logic             [FFT_LOG2_W-1:0] tps_diff_fft_log2,
    // carrier stream
    input  msh_carrier_t     [  ANTENNAS-1:0] seq_all_carrier,
    input  msh_branch_mask_t                  seq_all_branch_valid,
    input  logic                              seq_all_valid,
    input  logic                              seq_all_search,
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_sym_tag_t                      seq_all_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              seq_all_sym_start,
    input  logic                              seq_all_sym_end,
    // seed from the integer search store
    input  logic                              track_tps_seed_valid,
    input  msh_carrier_t     [  ANTENNAS-1:0] track_tps_seed_carrier,
    input  logic                              track_tps_seed_bit,
    // branches in service in the measurements
    input  msh_branch_mask_t                  track_tps_service,
    // one result per tracked symbol
    output logic                              diff_decode_valid,
    output logic                              diff_decode_ok,
    output logic                              diff_decode_bit,
    output logic             [ SYM_CNT_W-1:0] diff_decode_count
);

  import msh_common_pkg::ROTATOR_LATENCY;

  localparam int ADDR_W = TPS_MAP_ADDR_W;
  localparam int VALUE_W = 2 * CE_W;
  localparam int PRODUCT_W = 2 * CE_W;
  localparam int SUM_W = PRODUCT_W + 1 + $clog2(ANTENNAS);
  localparam int TAG_W = VALUE_W + 1;
  localparam int ACC_W = SUM_W + ADDR_W + 1;
  // Clocks from a carrier's arrival to its sum, when the end marker must follow it
  localparam int END_DELAY = ROTATOR_LATENCY + 2;

  typedef struct packed {
    logic                 ok;
    logic [SYM_CNT_W-1:0] count;
  } end_meta_t;

  logic                                              running_q;
  logic                                              sym_open_q;
  logic                                              current_ok_q;
  logic             [      SYM_CNT_W-1:0]            current_count_q;
  logic             [      WIN_POS_W-1:0]            current_win_q;
  logic signed      [      WIN_POS_W-1:0]            delta_q;
  logic                                              previous_valid_q;
  logic                                              previous_seed_q;
  logic             [      SYM_CNT_W-1:0]            previous_count_q;
  logic             [      WIN_POS_W-1:0]            previous_win_q;
  logic             [           ADDR_W:0]            previous_carriers_q;
  logic             [           ADDR_W:0]            ordinal_q;
  msh_branch_mask_t                                  current_branches_q;
  msh_branch_mask_t                                  previous_branches_q;

  logic                                              stream_take;
  logic                                              seed_take;
  logic                                              take;
  logic                                              seed_last;
  logic                                              feed;
  logic                                              symbol_start;
  logic                                              symbol_end;
  logic             [      SYM_CNT_W-1:0]            previous_count_next;
  // only the index and flags of branch 0 are read, the bin and flags are the same in every branch
  /* verilator lint_off UNUSEDSIGNAL */
  msh_carrier_t     [       ANTENNAS-1:0]            carrier;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                              write_s1_q;
  logic                                              feed_s1_q;
  logic signed      [            BIN_W:0]            bin_s1_q;
  logic             [         ADDR_W-1:0]            address_s1_q;
  logic                                              ram_enable;
  logic             [         ADDR_W-1:0]            ram_address;

  // every branch's rotator gives the same valid, and branch 0's is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [       ANTENNAS-1:0]            rotated_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [ROTATOR_LATENCY-1:0]            flight_q;
  logic                                              product_valid_s2_q;
  logic signed      [       ANTENNAS-1:0][SUM_W-1:0] branch_sum_s2;
  logic signed      [          SUM_W-1:0]            symbol_sum_s2;
  logic                                              sum_valid_s3_q;
  logic signed      [          SUM_W-1:0]            sum_s3_q;
  logic signed      [          ACC_W-1:0]            accumulator_q;
  logic signed      [          ACC_W-1:0]            metric;

  logic                                              end_valid_q         [END_DELAY];
  end_meta_t                                         end_meta_q          [END_DELAY];
  logic                                              result_valid_q;
  logic                                              result_ok_q;
  logic                                              result_bit_q;
  logic             [      SYM_CNT_W-1:0]            result_count_q;

  function automatic logic signed [CE_W-1:0] negate_saturated(input logic signed [CE_W-1:0] value);
    if (value == {1'b1, {(CE_W - 1) {1'b0}}}) begin
      return {1'b0, {(CE_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  // Symbol framing
  assign symbol_start = running_q && seq_all_sym_start && !seq_all_search;
  assign symbol_end = sym_open_q && seq_all_sym_end;
  assign previous_count_next = (previous_count_q == SYM_CNT_W'(SYM_MOD - 1)) ? '0
      : previous_count_q + SYM_CNT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q           <= 1'b0;
      sym_open_q          <= 1'b0;
      current_ok_q        <= 1'b0;
      current_count_q     <= '0;
      current_win_q       <= '0;
      delta_q             <= '0;
      previous_valid_q    <= 1'b0;
      previous_seed_q     <= 1'b0;
      previous_count_q    <= '0;
      previous_win_q      <= '0;
      previous_carriers_q <= '0;
      current_branches_q  <= '0;
      previous_branches_q <= '0;
    end else if (tps_diff_restart) begin
      running_q        <= 1'b1;
      sym_open_q       <= 1'b0;
      previous_valid_q <= 1'b0;
      previous_seed_q  <= 1'b0;
    end else begin
      if (symbol_start) begin
        sym_open_q <= 1'b1;
        current_count_q <= seq_all_tag.count;
        current_win_q <= seq_all_tag.win_pos;
        current_ok_q    <= previous_valid_q
            && (previous_seed_q || seq_all_tag.count == previous_count_next)
            && |(previous_branches_q & seq_all_branch_valid & track_tps_service);
        current_branches_q <= previous_branches_q & seq_all_branch_valid & track_tps_service;
        // the search runs with the window frozen, so a seed shares the next symbol's window
        delta_q <= previous_seed_q ? '0 : previous_win_q - seq_all_tag.win_pos;
      end else if (symbol_end) begin
        sym_open_q          <= 1'b0;
        previous_valid_q    <= 1'b1;
        previous_seed_q     <= 1'b0;
        previous_count_q    <= current_count_q;
        previous_win_q      <= current_win_q;
        previous_carriers_q <= ordinal_q;
        previous_branches_q <= seq_all_branch_valid;
      end else if (seed_last) begin
        previous_valid_q    <= 1'b1;
        previous_seed_q     <= 1'b1;
        previous_carriers_q <= ordinal_q + (ADDR_W + 1)'(1);
        previous_branches_q <= track_tps_service;
      end
    end
  end

  // Carrier intake, PRBS sign removed
  assign stream_take = sym_open_q && seq_all_valid && seq_all_carrier[0].flags.tps;
  assign seed_take = running_q && track_tps_seed_valid && !sym_open_q;
  assign take = stream_take || seed_take;
  assign seed_last = seed_take && track_tps_seed_carrier[0].flags.last;
  assign carrier = seed_take ? track_tps_seed_carrier : seq_all_carrier;
  assign feed = stream_take && current_ok_q && ordinal_q < previous_carriers_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordinal_q  <= '0;
      write_s1_q <= 1'b0;
      feed_s1_q  <= 1'b0;
    end else begin
      write_s1_q <= take && !tps_diff_restart;
      feed_s1_q  <= feed && !tps_diff_restart;
      if (tps_diff_restart || symbol_start || seed_last) begin
        ordinal_q <= '0;
      end else if (take && ordinal_q[ADDR_W] == 1'b0) begin
        ordinal_q <= ordinal_q + (ADDR_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      bin_s1_q     <= carrier[0].bin;
      address_s1_q <= ordinal_q[ADDR_W-1:0];
    end
  end

  // Previous-symbol store: read on arrival, write the new value one clock later
  assign ram_enable  = take || write_s1_q;
  assign ram_address = write_s1_q ? address_s1_q : ordinal_q[ADDR_W-1:0];

  // Branch stores, rotators and products
  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
    logic signed [     CE_W-1:0] corrected_re;
    logic signed [     CE_W-1:0] corrected_im;
    logic        [  VALUE_W-1:0] value_s1_q;
    logic                        counted_s1_q;
    logic        [  VALUE_W-1:0] ram_rdata;
    logic signed [     CE_W-1:0] rotated_re;
    logic signed [     CE_W-1:0] rotated_im;
    logic        [    TAG_W-1:0] rotated_current;
    logic signed [     CE_W-1:0] current_re;
    logic signed [     CE_W-1:0] current_im;
    logic                        counted_s2_q;
    logic signed [PRODUCT_W-1:0] product_re_s2_q;
    logic signed [PRODUCT_W-1:0] product_im_s2_q;

    always_comb begin
      corrected_re = carrier[branch].iq.re;
      corrected_im = carrier[branch].iq.im;
      if (carrier[0].flags.prbs) begin
        corrected_re = negate_saturated(carrier[branch].iq.re);
        corrected_im = negate_saturated(carrier[branch].iq.im);
      end
    end

    always_ff @(posedge clk) begin
      if (take) begin
        value_s1_q   <= {corrected_re, corrected_im};
        counted_s1_q <= current_branches_q[branch];
      end
    end

    msh_ram_sp #(
        .DEPTH(TPS_MAP_DEPTH),
        .WIDTH(VALUE_W)
    ) u_previous (
        .clk  (clk),
        .en   (ram_enable),
        .we   (write_s1_q),
        .addr (ram_address),
        .wdata(value_s1_q),
        .rdata(ram_rdata)
    );

    // Previous value to the current window; the current value rides along as the tag
    msh_rotator #(
        .DATA_W(CE_W),
        .TAG_W (TAG_W)
    ) u_rotator (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (feed_s1_q),
        .in_re      (ram_rdata[VALUE_W-1-:CE_W]),
        .in_im      (ram_rdata[CE_W-1:0]),
        .in_bin     (bin_s1_q),
        .in_delta   (delta_q),
        .in_fft_log2(tps_diff_fft_log2),
        .in_tag     ({counted_s1_q, value_s1_q}),
        .out_valid  (rotated_valid[branch]),
        .out_re     (rotated_re),
        .out_im     (rotated_im),
        .out_tag    (rotated_current)
    );

    assign current_re = rotated_current[VALUE_W-1-:CE_W];
    assign current_im = rotated_current[CE_W-1:0];

    // Real part of current times conjugate previous
    always_ff @(posedge clk) begin
      if (rotated_valid[0] && flight_q[ROTATOR_LATENCY-1]) begin
        counted_s2_q    <= rotated_current[VALUE_W];
        product_re_s2_q <= current_re * rotated_re;
        product_im_s2_q <= current_im * rotated_im;
      end
    end

    assign branch_sum_s2[branch] = counted_s2_q
        ? SUM_W'(product_re_s2_q) + SUM_W'(product_im_s2_q) : '0;
  end

  // The rotators' own valids run on through a restart, so a copy beside them is cleared and
  // gates their output. A carrier taken before the restart then never reaches the new sum.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (tps_diff_restart) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[ROTATOR_LATENCY-2:0], feed_s1_q};
    end
  end

  // Sum over the branches; s2 and s3 follow the rotators
  always_comb begin
    symbol_sum_s2 = '0;
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      symbol_sum_s2 = symbol_sum_s2 + branch_sum_s2[branch];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_s2_q <= 1'b0;
      sum_valid_s3_q     <= 1'b0;
    end else begin
      product_valid_s2_q <= rotated_valid[0] && flight_q[ROTATOR_LATENCY-1] && !tps_diff_restart;
      sum_valid_s3_q     <= product_valid_s2_q && !tps_diff_restart;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid_s2_q) begin
      sum_s3_q <= symbol_sum_s2;
    end
  end

  // Symbol end marker, delayed past the last carrier's sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < END_DELAY; stage++) begin
        end_valid_q[stage] <= 1'b0;
      end
    end else begin
      end_valid_q[0] <= symbol_end && !tps_diff_restart;
      for (int stage = 1; stage < END_DELAY; stage++) begin
        end_valid_q[stage] <= end_valid_q[stage-1] && !tps_diff_restart;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_end) begin
      end_meta_q[0] <= '{ok: current_ok_q, count: current_count_q};
    end
    for (int stage = 1; stage < END_DELAY; stage++) begin
      if (end_valid_q[stage-1]) begin
        end_meta_q[stage] <= end_meta_q[stage-1];
      end
    end
  end

  // Sum over the symbol
  assign metric = accumulator_q + (sum_valid_s3_q ? ACC_W'(sum_s3_q) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_q <= '0;
    end else if (tps_diff_restart || end_valid_q[END_DELAY-1]) begin
      accumulator_q <= '0;
    end else if (sum_valid_s3_q) begin
      accumulator_q <= metric;
    end
  end

  // Result per symbol, or the seed's bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_ok_q    <= 1'b0;
      result_bit_q   <= 1'b0;
      result_count_q <= '0;
    end else begin
      result_valid_q <= !tps_diff_restart && (end_valid_q[END_DELAY-1] || seed_last);
      if (end_valid_q[END_DELAY-1]) begin
        result_ok_q    <= end_meta_q[END_DELAY-1].ok;
        result_bit_q   <= metric < 0;
        result_count_q <= end_meta_q[END_DELAY-1].count;
      end else if (seed_last) begin
        result_ok_q  <= 1'b1;
        result_bit_q <= track_tps_seed_bit;
      end
    end
  end

  assign diff_decode_valid = result_valid_q;
  assign diff_decode_ok    = result_ok_q;
  assign diff_decode_bit   = result_bit_q;
  assign diff_decode_count = result_count_q;

endmodule
