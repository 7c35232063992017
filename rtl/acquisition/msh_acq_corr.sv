// Cyclic-prefix correlators of the acquisition unit.
// Every sample is rounded to 8 bits and kept in a delay of MAX_FFT samples. In the mode stage we
// correlate it with the sample N earlier for every mode of the build, over N/32 samples. In the
// guard stage the products at the chosen lag go into a ring of N/4 entries, from which four moving
// sums of N/32 to N/4 products are kept, and each sample sends up to four sums down the lane.
// During a gate the entry after the guard's sum can carry a sharpened sum instead: the sum over
// the last Ng products less half the sum over the Ng before them. It falls steeply after the first
// path ends, so a strong echo no longer spreads its peak over the delay between the paths.

module msh_acq_corr
  import msh_pkg::*;
#(
    parameter int CORR_W = 20
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  msh_sample_t                    rsmp_out_sample,
    input  logic                           rsmp_out_valid,
    input  logic        [SAMPLE_CNT_W-1:0] rsmp_out_count,
    input  logic                           ctrl_start,
    input  logic                           ctrl_run,
    input  logic                           ctrl_mode_stage,
    input  logic                           ctrl_guard_stage,
    input  logic                           ctrl_guard_clear,
    input  logic                           ctrl_sharpen,
    input  msh_guard_e                     ctrl_guard,
    input  msh_mode_e                      ctrl_mode,
    output logic                           corr_accept,
    output logic        [SAMPLE_CNT_W-1:0] corr_accept_count,
    output logic        [SAMPLE_CNT_W-1:0] corr_latest_count,
    output logic                           corr_guard_full,
    output logic                           lane_valid,
    output logic        [             1:0] lane_index,
    output logic                           lane_ready,
    output logic signed [      CORR_W-1:0] lane_re,
    output logic signed [      CORR_W-1:0] lane_im,
    output logic        [      CORR_W-1:0] lane_energy,
    output logic        [SAMPLE_CNT_W-1:0] lane_pos
);

  localparam int LAGS = MAX_FFT_LOG2 - 10;
  localparam int Q_W = 8;
  localparam int Q_SHIFT = 5;
  localparam int Q_MAX = (1 << (Q_W - 1)) - 1;
  localparam logic signed [SAMPLE_W:0] ROUNDED_MAX = (SAMPLE_W + 1)'(Q_MAX);
  localparam int P_W = 16;
  localparam int E_W = 16;
  localparam int ENTRY_W = 2 * P_W + E_W;
  localparam int RING_DEPTH = MAX_FFT / 4;
  localparam int RING_ADDR_W = MAX_FFT_LOG2 - 2;
  localparam int ACC_W = P_W + RING_ADDR_W + 1;
  localparam int INDEX_W = MAX_FFT_LOG2 + 1;
  localparam int STAGES = 13;
  localparam int SCALE_BASE = 3;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_ADDR_W = 2;
  localparam int ISSUE_CLOCKS = 6;
  localparam int CMUL_LATENCY = msh_common_pkg::CMUL_LATENCY;

  typedef struct packed {
    logic signed [Q_W-1:0] re;
    logic signed [Q_W-1:0] im;
  } quant_t;

  typedef struct packed {
    logic signed [P_W-1:0] re;
    logic signed [P_W-1:0] im;
    logic [E_W-1:0]        energy;
  } entry_t;

  // Quantization to 8 bits, symmetric so a conjugate never overflows
  function automatic logic signed [Q_W-1:0] quantize(input logic signed [SAMPLE_W-1:0] value);
    logic signed [SAMPLE_W:0] rounded;
    rounded = ($signed({value[SAMPLE_W-1], value}) + (SAMPLE_W + 1)'(1 << (Q_SHIFT - 1))) >>>
        Q_SHIFT;
    if (rounded > ROUNDED_MAX) return Q_W'(Q_MAX);
    if (rounded < -ROUNDED_MAX) return Q_W'(-Q_MAX);
    return rounded[Q_W-1:0];
  endfunction

  function automatic int unsigned mode_log2(input msh_mode_e mode);
    int unsigned size_log2;
    size_log2 = fft_log2(mode);
    return (size_log2 > MAX_FFT_LOG2) ? MAX_FFT_LOG2 : size_log2;
  endfunction

  // Input queue. The resampler can deliver two samples four clocks apart, so we queue them and
  // start one every ISSUE_CLOCKS clocks, which also keeps up with a rate above one per 7 clocks.
  // A start clears every sum and drops the samples queued or in flight, and the next sample still
  // waits out the spacing of the last one issued.
  typedef struct packed {
    msh_sample_t sample;
    logic [SAMPLE_CNT_W-1:0] count;
  } queued_t;

  queued_t                            queue_q       [QUEUE_DEPTH];
  logic    [        QUEUE_ADDR_W-1:0] queue_read_q;
  logic    [        QUEUE_ADDR_W-1:0] queue_write_q;
  logic    [          QUEUE_ADDR_W:0] queue_used_q;
  logic    [$clog2(ISSUE_CLOCKS)-1:0] issue_wait_q;
  logic                               push;
  // Observed by the bound checker, which asserts it never happens
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               clear;
  logic                               accept;
  queued_t                            head;
  logic    [             INDEX_W-1:0] since_start_q;
  logic    [              STAGES-1:1] stage_q;

  assign clear = ctrl_start;
  assign push = rsmp_out_valid && ctrl_run && !ctrl_start
      && (queue_used_q != (QUEUE_ADDR_W + 1)'(QUEUE_DEPTH));
  assign accept = (queue_used_q != '0) && (issue_wait_q == '0) && !ctrl_start;
  assign head = queue_q[queue_read_q];
  assign corr_accept = accept;
  assign corr_accept_count = head.count;
  assign overflow = rsmp_out_valid && ctrl_run && !ctrl_start
      && (queue_used_q == (QUEUE_ADDR_W + 1)'(QUEUE_DEPTH));

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[queue_write_q] <= '{sample : rsmp_out_sample, count: rsmp_out_count};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_used_q  <= '0;
      issue_wait_q  <= '0;
    end else if (clear) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_used_q  <= '0;
      // The spacing keeps counting through a start, so samples stay six clocks apart across a
      // restart and the RAM slot schedule needs no exception for it
      if (issue_wait_q != '0) issue_wait_q <= issue_wait_q - 1'b1;
    end else begin
      if (push) queue_write_q <= queue_write_q + 1'b1;
      if (accept) queue_read_q <= queue_read_q + 1'b1;
      if (push && !accept) queue_used_q <= queue_used_q + 1'b1;
      else if (!push && accept) queue_used_q <= queue_used_q - 1'b1;
      if (accept) issue_wait_q <= ($clog2(ISSUE_CLOCKS))'(ISSUE_CLOCKS - 1);
      else if (issue_wait_q != '0) issue_wait_q <= issue_wait_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q     <= '0;
      corr_latest_count <= '0;
    end else begin
      if (clear) begin
        since_start_q <= '0;
      end else if (accept && (since_start_q != '1)) begin
        since_start_q <= since_start_q + 1'b1;
      end
      if (push) begin
        corr_latest_count <= rsmp_out_count;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (clear) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:1], accept};
    end
  end

  // Per-sample state, taken at the input and copied again in s6, before the next sample enters
  quant_t                         sample_s1_q;
  logic        [SAMPLE_CNT_W-1:0] count_s1_q;
  logic                           mode_s1_q;
  logic                           guard_s1_q;
  logic        [        LAGS-1:0] lag_filled_s1_q;
  logic                           guard_filled_s1_q;
  logic        [SAMPLE_CNT_W-1:0] count_s7_q;
  logic                           mode_s7_q;
  logic                           guard_s7_q;
  logic                           guard_filled_s7_q;
  // Lag 0 writes its ring in s6, before this copy is taken
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        LAGS-1:0] lag_filled_s7_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ RING_ADDR_W-1:0] ring_mask_q;
  int unsigned                    guard_log2;

  assign guard_log2 = mode_log2(ctrl_mode) - 5;

  always_ff @(posedge clk) begin
    if (accept) begin
      sample_s1_q.re <= quantize(head.sample.re);
      sample_s1_q.im <= quantize(head.sample.im);
      count_s1_q     <= head.count;
      mode_s1_q      <= ctrl_mode_stage;
      guard_s1_q     <= ctrl_guard_stage;
      for (int lag = 0; lag < LAGS; lag++) begin
        lag_filled_s1_q[lag] <= since_start_q >= INDEX_W'(2048 << lag);
      end
      guard_filled_s1_q <= since_start_q >= INDEX_W'(1 << mode_log2(ctrl_mode));
      ring_mask_q       <= RING_ADDR_W'((1 << (mode_log2(ctrl_mode) - 2)) - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[6]) begin
      count_s7_q        <= count_s1_q;
      mode_s7_q         <= mode_s1_q;
      guard_s7_q        <= guard_s1_q;
      guard_filled_s7_q <= guard_filled_s1_q;
      lag_filled_s7_q   <= lag_filled_s1_q;
    end
  end

  // Sample delay: reads of the LAGS lags in s1..s3, write in s4
  logic                    sample_ram_en;
  logic                    sample_ram_we;
  logic   [FFT_ADDR_W-1:0] sample_ram_addr;
  quant_t                  sample_ram_rdata;
  quant_t                  delayed_q        [LAGS];

  always_comb begin
    sample_ram_en   = 1'b0;
    sample_ram_we   = 1'b0;
    sample_ram_addr = count_s1_q[FFT_ADDR_W-1:0];
    for (int lag = 0; lag < LAGS; lag++) begin
      if (stage_q[1+lag]) begin
        sample_ram_en   = 1'b1;
        sample_ram_addr = count_s1_q[FFT_ADDR_W-1:0] - FFT_ADDR_W'(2048 << lag);
      end
    end
    if (stage_q[4]) begin
      sample_ram_en   = 1'b1;
      sample_ram_we   = 1'b1;
      sample_ram_addr = count_s1_q[FFT_ADDR_W-1:0];
    end
  end

  msh_ram_sp #(
      .DEPTH(MAX_FFT),
      .WIDTH(2 * Q_W)
  ) u_sample_ram (
      .clk  (clk),
      .en   (sample_ram_en),
      .we   (sample_ram_we),
      .addr (sample_ram_addr),
      .wdata(sample_s1_q),
      .rdata(sample_ram_rdata)
  );

  for (genvar lag = 0; lag < LAGS; lag++) begin : g_delayed
    always_ff @(posedge clk) begin
      if (stage_q[2+lag]) begin
        delayed_q[lag] <= sample_ram_rdata;
      end
    end
  end

  // Products r(n) r*(n-N) and energies |r(n)|^2 + |r(n-N)|^2, in s3..s5 for the mode lags and
  // in s5 for the guard lag
  logic                           product_in_valid;
  quant_t                         product_in_delayed;
  logic                           product_out_valid;
  logic signed [         P_W-1:0] product_re;
  logic signed [         P_W-1:0] product_im;
  logic        [         E_W-1:0] energy_q           [CMUL_LATENCY];
  logic        [CMUL_LATENCY-2:0] energy_valid_q;
  entry_t                         product_entry;

  // Until the delay holds N samples its output was never written, so we multiply by zero instead
  always_comb begin
    product_in_valid   = 1'b0;
    product_in_delayed = '0;
    if (mode_s1_q) begin
      for (int lag = 0; lag < LAGS; lag++) begin
        if (stage_q[3+lag]) begin
          product_in_valid = 1'b1;
          if (lag_filled_s1_q[lag]) product_in_delayed = delayed_q[lag];
        end
      end
    end else if (guard_s1_q && stage_q[5]) begin
      product_in_valid = 1'b1;
      for (int lag = 0; lag < LAGS; lag++) begin
        if ((mode_log2(ctrl_mode) == 11 + lag) && guard_filled_s1_q) begin
          product_in_delayed = delayed_q[lag];
        end
      end
    end
  end

  msh_cmul #(
      .A_W  (Q_W),
      .B_W  (Q_W),
      .OUT_W(P_W),
      .SHIFT(0)
  ) u_product (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (product_in_valid),
      .in_a_re  (sample_s1_q.re),
      .in_a_im  (sample_s1_q.im),
      .in_b_re  (product_in_delayed.re),
      .in_b_im  (-product_in_delayed.im),
      .out_valid(product_out_valid),
      .out_re   (product_re),
      .out_im   (product_im)
  );

  always_ff @(posedge clk) begin
    if (product_in_valid) begin
      energy_q[0] <= E_W'(sample_s1_q.re * sample_s1_q.re) + E_W'(sample_s1_q.im * sample_s1_q.im)
          + E_W'(product_in_delayed.re * product_in_delayed.re)
          + E_W'(product_in_delayed.im * product_in_delayed.im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_valid_q <= '0;
    end else begin
      energy_valid_q <= {energy_valid_q[CMUL_LATENCY-3:0], product_in_valid};
    end
  end

  for (genvar step = 1; step < CMUL_LATENCY; step++) begin : g_energy_delay
    always_ff @(posedge clk) begin
      if (energy_valid_q[step-1]) begin
        energy_q[step] <= energy_q[step-1];
      end
    end
  end

  assign product_entry = '{re: product_re, im: product_im, energy: energy_q[CMUL_LATENCY-1]};

  // Mode-stage moving sums over N/32 products, one short ring per lag
  logic signed [ACC_W-1:0] mode_sum_re_q[LAGS];
  logic signed [ACC_W-1:0] mode_sum_im_q[LAGS];
  logic        [ACC_W-1:0] mode_energy_q[LAGS];
  logic                    mode_ready_q [LAGS];

  for (genvar lag = 0; lag < LAGS; lag++) begin : g_lag
    localparam int WINDOW_LOG2 = 6 + lag;
    localparam int WINDOW = 1 << WINDOW_LOG2;

    logic                     ring_en;
    logic                     ring_we;
    logic   [WINDOW_LOG2-1:0] ring_addr;
    entry_t                   ring_rdata;
    entry_t                   oldest_q;
    logic   [  WINDOW_LOG2:0] products_q;
    logic                     update;
    logic                     write_mode;
    logic                     write_filled;
    logic   [WINDOW_LOG2-1:0] write_count;

    // Read the oldest product in s(1+lag), write the new one in s(6+lag) at the same address
    if (6 + lag >= 7) begin : g_late
      assign write_count  = count_s7_q[WINDOW_LOG2-1:0];
      assign write_mode   = mode_s7_q;
      assign write_filled = lag_filled_s7_q[lag];
    end else begin : g_early
      assign write_count  = count_s1_q[WINDOW_LOG2-1:0];
      assign write_mode   = mode_s1_q;
      assign write_filled = lag_filled_s1_q[lag];
    end

    assign ring_en   = (stage_q[1+lag] && mode_s1_q) || (stage_q[6+lag] && write_mode);
    assign ring_we   = stage_q[6+lag];
    assign ring_addr = stage_q[6+lag] ? write_count : count_s1_q[WINDOW_LOG2-1:0];

    msh_ram_sp #(
        .DEPTH(WINDOW),
        .WIDTH(ENTRY_W)
    ) u_ring (
        .clk  (clk),
        .en   (ring_en),
        .we   (ring_we),
        .addr (ring_addr),
        .wdata(product_entry),
        .rdata(ring_rdata)
    );

    always_ff @(posedge clk) begin
      if (stage_q[2+lag]) begin
        oldest_q <= ring_rdata;
      end
    end

    assign update = stage_q[6+lag] && write_mode && write_filled && product_out_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mode_sum_re_q[lag] <= '0;
        mode_sum_im_q[lag] <= '0;
        mode_energy_q[lag] <= '0;
        products_q         <= '0;
      end else if (clear) begin
        mode_sum_re_q[lag] <= '0;
        mode_sum_im_q[lag] <= '0;
        mode_energy_q[lag] <= '0;
        products_q         <= '0;
      end else if (update) begin
        if (products_q[WINDOW_LOG2]) begin
          mode_sum_re_q[lag] <= mode_sum_re_q[lag] + ACC_W'(product_entry.re) - ACC_W'(oldest_q.re);
          mode_sum_im_q[lag] <= mode_sum_im_q[lag] + ACC_W'(product_entry.im) - ACC_W'(oldest_q.im);
          mode_energy_q[lag] <= mode_energy_q[lag] + ACC_W'(product_entry.energy)
              - ACC_W'(oldest_q.energy);
        end else begin
          mode_sum_re_q[lag] <= mode_sum_re_q[lag] + ACC_W'(product_entry.re);
          mode_sum_im_q[lag] <= mode_sum_im_q[lag] + ACC_W'(product_entry.im);
          mode_energy_q[lag] <= mode_energy_q[lag] + ACC_W'(product_entry.energy);
          products_q         <= products_q + 1'b1;
        end
      end
    end

    assign mode_ready_q[lag] = products_q[WINDOW_LOG2];
  end

  // Guard-stage ring of N/4 products: reads for the four sums in s3..s6, write in s8
  logic                          guard_ring_en;
  logic                          guard_ring_we;
  logic        [RING_ADDR_W-1:0] guard_ring_addr;
  entry_t                        guard_ring_rdata;
  entry_t                        guard_oldest_q   [4];
  logic signed [      ACC_W-1:0] guard_sum_re_q   [4];
  logic signed [      ACC_W-1:0] guard_sum_im_q   [4];
  logic        [      ACC_W-1:0] guard_energy_q   [4];
  logic        [  RING_ADDR_W:0] guard_products_q;
  logic                          guard_update;

  always_comb begin
    guard_ring_en   = 1'b0;
    guard_ring_we   = 1'b0;
    guard_ring_addr = count_s7_q[RING_ADDR_W-1:0] & ring_mask_q;
    for (int sum = 0; sum < 4; sum++) begin
      if (stage_q[3+sum] && guard_s1_q) begin
        guard_ring_en = 1'b1;
        guard_ring_addr = (count_s1_q[RING_ADDR_W-1:0] - RING_ADDR_W'(1 << (guard_log2 + sum)))
            & ring_mask_q;
      end
    end
    if (stage_q[8] && guard_s7_q) begin
      guard_ring_en   = 1'b1;
      guard_ring_we   = 1'b1;
      guard_ring_addr = count_s7_q[RING_ADDR_W-1:0] & ring_mask_q;
    end
  end

  msh_ram_sp #(
      .DEPTH(RING_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_guard_ring (
      .clk  (clk),
      .en   (guard_ring_en),
      .we   (guard_ring_we),
      .addr (guard_ring_addr),
      .wdata(product_entry),
      .rdata(guard_ring_rdata)
  );

  for (genvar sum = 0; sum < 4; sum++) begin : g_guard_oldest
    always_ff @(posedge clk) begin
      if (stage_q[4+sum]) begin
        guard_oldest_q[sum] <= guard_ring_rdata;
      end
    end
  end

  assign guard_update = stage_q[8] && guard_s7_q && guard_filled_s7_q && product_out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_products_q <= '0;
    end else if (clear || ctrl_guard_clear) begin
      guard_products_q <= '0;
    end else if (guard_update && (guard_products_q <= (RING_ADDR_W + 1)'(ring_mask_q))) begin
      guard_products_q <= guard_products_q + 1'b1;
    end
  end

  for (genvar sum = 0; sum < 4; sum++) begin : g_guard_sum
    logic subtract;

    assign subtract = guard_products_q >= (RING_ADDR_W + 1)'(1 << (guard_log2 + sum));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        guard_sum_re_q[sum] <= '0;
        guard_sum_im_q[sum] <= '0;
        guard_energy_q[sum] <= '0;
      end else if (clear || ctrl_guard_clear) begin
        guard_sum_re_q[sum] <= '0;
        guard_sum_im_q[sum] <= '0;
        guard_energy_q[sum] <= '0;
      end else if (guard_update) begin
        if (subtract) begin
          guard_sum_re_q[sum] <= guard_sum_re_q[sum] + ACC_W'(product_entry.re)
              - ACC_W'(guard_oldest_q[sum].re);
          guard_sum_im_q[sum] <= guard_sum_im_q[sum] + ACC_W'(product_entry.im)
              - ACC_W'(guard_oldest_q[sum].im);
          guard_energy_q[sum] <= guard_energy_q[sum] + ACC_W'(product_entry.energy)
              - ACC_W'(guard_oldest_q[sum].energy);
        end else begin
          guard_sum_re_q[sum] <= guard_sum_re_q[sum] + ACC_W'(product_entry.re);
          guard_sum_im_q[sum] <= guard_sum_im_q[sum] + ACC_W'(product_entry.im);
          guard_energy_q[sum] <= guard_energy_q[sum] + ACC_W'(product_entry.energy);
        end
      end
    end
  end

  assign corr_guard_full = guard_products_q > (RING_ADDR_W + 1)'(ring_mask_q);

  // Sharpened guard sum (3 c_G - c_2G) / 2 with the energy of c_G, sent in the slot of c_2G and
  // scaled by its shift, so the normalized value is that of c_G - c_early / 2. GI 1/4 has no
  // longer sum.
  function automatic logic signed [ACC_W-1:0] sharpened(input logic signed [ACC_W-1:0] short_sum,
                                                        input logic signed [ACC_W-1:0] long_sum);
    logic signed [ACC_W+1:0] wide;
    wide = ((ACC_W + 2)'(short_sum) <<< 1) + (ACC_W + 2)'(short_sum) - (ACC_W + 2)'(long_sum);
    return ACC_W'(wide >>> 1);
  endfunction

  logic                    sharpen;
  logic signed [ACC_W-1:0] sharp_re;
  logic signed [ACC_W-1:0] sharp_im;
  logic        [ACC_W-1:0] sharp_energy;
  int unsigned             guard_index;

  assign guard_index = int'(ctrl_guard);
  assign sharpen = ctrl_sharpen && (ctrl_guard != GUARD_1_4);

  always_comb begin
    sharp_re     = '0;
    sharp_im     = '0;
    sharp_energy = '0;
    for (int sum = 0; sum < 3; sum++) begin
      if (guard_index == sum) begin
        sharp_re     = sharpened(guard_sum_re_q[sum], guard_sum_re_q[sum+1]);
        sharp_im     = sharpened(guard_sum_im_q[sum], guard_sum_im_q[sum+1]);
        sharp_energy = guard_energy_q[sum];
      end
    end
  end

  // Lane: one scaled sum per clock in s9..s12, down to about 2^16 per product
  logic        [      1:0] lane_pick;
  logic                    lane_pick_valid;
  logic                    lane_pick_ready;
  logic signed [ACC_W-1:0] lane_pick_re;
  logic signed [ACC_W-1:0] lane_pick_im;
  logic        [ACC_W-1:0] lane_pick_energy;
  int unsigned             lane_pick_shift;

  always_comb begin
    lane_pick        = 2'd0;
    lane_pick_valid  = 1'b0;
    lane_pick_ready  = 1'b0;
    lane_pick_re     = '0;
    lane_pick_im     = '0;
    lane_pick_energy = '0;
    lane_pick_shift  = 0;
    for (int sum = 0; sum < 4; sum++) begin
      if (stage_q[9+sum]) begin
        lane_pick = 2'(sum);
        if (guard_s7_q) begin
          lane_pick_valid  = 1'b1;
          lane_pick_ready  = guard_products_q >= (RING_ADDR_W + 1)'(1 << (guard_log2 + sum));
          lane_pick_re     = guard_sum_re_q[sum];
          lane_pick_im     = guard_sum_im_q[sum];
          lane_pick_energy = guard_energy_q[sum];
          lane_pick_shift  = guard_log2 + sum - SCALE_BASE;
          if (sharpen && (guard_index + 1 == sum)) begin
            lane_pick_re     = sharp_re;
            lane_pick_im     = sharp_im;
            lane_pick_energy = sharp_energy;
          end
        end
      end
    end
    for (int lag = 0; lag < LAGS; lag++) begin
      if (stage_q[9+lag] && mode_s7_q) begin
        lane_pick_valid  = 1'b1;
        lane_pick_ready  = mode_ready_q[lag];
        lane_pick_re     = mode_sum_re_q[lag];
        lane_pick_im     = mode_sum_im_q[lag];
        lane_pick_energy = mode_energy_q[lag];
        lane_pick_shift  = 6 + lag - SCALE_BASE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= 1'b0;
    end else begin
      lane_valid <= lane_pick_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_pick_valid) begin
      lane_index  <= lane_pick;
      lane_ready  <= lane_pick_ready;
      lane_re     <= CORR_W'(lane_pick_re >>> lane_pick_shift);
      lane_im     <= CORR_W'(lane_pick_im >>> lane_pick_shift);
      lane_energy <= CORR_W'(lane_pick_energy >> lane_pick_shift);
      lane_pos    <= count_s7_q;
    end
  end

endmodule
