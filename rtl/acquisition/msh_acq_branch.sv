// Correlators of one receive branch of the acquisition unit.
// The branch rounds its samples to 8 bits, keeps them in its own delay of MAX_FFT samples and
// forms the products r(n) r*(n-N) with their energies in the slots the shared schedule gives. The
// mode-stage sums over N/32 products and the four guard-stage sums over N/32 to N/4 products are
// kept here, and the shared correlator adds those of the branches it takes.

module msh_acq_branch
  import msh_pkg::*;
#(
    parameter int ACC_W = 28,
    parameter int P_W   = 16,
    parameter int E_W   = 16
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ctrl_clear,
    input  logic                            ctrl_guard_clear,
    input  msh_mode_e                       ctrl_mode,
    input  logic                            sched_accept,
    input  msh_sample_t                     sched_sample,
    input  logic        [              8:1] sched_stage,
    input  logic        [   FFT_ADDR_W-1:0] sched_count_s1,
    input  logic        [ MAX_FFT_LOG2-3:0] sched_count_s7,
    input  logic                            sched_mode_s1,
    // the 2K build's single lag writes before s7
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                            sched_mode_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            sched_guard_s1,
    input  logic                            sched_guard_s7,
    input  logic        [MAX_FFT_LOG2-11:0] sched_lag_filled_s1,
    // Lag 0 writes its ring in s6, before the s7 copy is taken
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [MAX_FFT_LOG2-11:0] sched_lag_filled_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            sched_guard_filled_s1,
    input  logic                            sched_guard_filled_s7,
    input  logic        [ MAX_FFT_LOG2-3:0] sched_ring_mask,
    input  logic        [ MAX_FFT_LOG2-2:0] sched_guard_products,
    output logic                            branch_product_valid,
    output logic signed [        ACC_W-1:0] branch_mode_re       [MAX_FFT_LOG2-10],
    output logic signed [        ACC_W-1:0] branch_mode_im       [MAX_FFT_LOG2-10],
    output logic        [        ACC_W-1:0] branch_mode_energy   [MAX_FFT_LOG2-10],
    output logic        [MAX_FFT_LOG2-11:0] branch_mode_ready,
    output logic signed [        ACC_W-1:0] branch_guard_re      [              4],
    output logic signed [        ACC_W-1:0] branch_guard_im      [              4],
    output logic        [        ACC_W-1:0] branch_guard_energy  [              4]
);

  localparam int LAGS = MAX_FFT_LOG2 - 10;
  localparam int Q_W = 8;
  localparam int Q_SHIFT = 5;
  localparam int Q_MAX = (1 << (Q_W - 1)) - 1;
  localparam logic signed [SAMPLE_W:0] ROUNDED_MAX = (SAMPLE_W + 1)'(Q_MAX);
  localparam int ENTRY_W = 2 * P_W + E_W;
  localparam int RING_DEPTH = MAX_FFT / 4;
  localparam int RING_ADDR_W = MAX_FFT_LOG2 - 2;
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

  int unsigned guard_log2;
  quant_t      sample_s1_q;

  assign guard_log2 = mode_log2(ctrl_mode) - 5;

  always_ff @(posedge clk) begin
    if (sched_accept) begin
      sample_s1_q.re <= quantize(sched_sample.re);
      sample_s1_q.im <= quantize(sched_sample.im);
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
    sample_ram_addr = sched_count_s1[FFT_ADDR_W-1:0];
    for (int lag = 0; lag < LAGS; lag++) begin
      if (sched_stage[1+lag]) begin
        sample_ram_en   = 1'b1;
        sample_ram_addr = sched_count_s1[FFT_ADDR_W-1:0] - FFT_ADDR_W'(2048 << lag);
      end
    end
    if (sched_stage[4]) begin
      sample_ram_en   = 1'b1;
      sample_ram_we   = 1'b1;
      sample_ram_addr = sched_count_s1[FFT_ADDR_W-1:0];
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
      if (sched_stage[2+lag]) begin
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
    if (sched_mode_s1) begin
      for (int lag = 0; lag < LAGS; lag++) begin
        if (sched_stage[3+lag]) begin
          product_in_valid = 1'b1;
          if (sched_lag_filled_s1[lag]) product_in_delayed = delayed_q[lag];
        end
      end
    end else if (sched_guard_s1 && sched_stage[5]) begin
      product_in_valid = 1'b1;
      for (int lag = 0; lag < LAGS; lag++) begin
        if ((mode_log2(ctrl_mode) == 11 + lag) && sched_guard_filled_s1) begin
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
  assign branch_product_valid = product_out_valid;

  // Mode-stage moving sums over N/32 products, one short ring per lag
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
      assign write_count  = sched_count_s7[WINDOW_LOG2-1:0];
      assign write_mode   = sched_mode_s7;
      assign write_filled = sched_lag_filled_s7[lag];
    end else begin : g_early
      assign write_count  = sched_count_s1[WINDOW_LOG2-1:0];
      assign write_mode   = sched_mode_s1;
      assign write_filled = sched_lag_filled_s1[lag];
    end

    assign ring_en   = (sched_stage[1+lag] && sched_mode_s1) || (sched_stage[6+lag] && write_mode);
    assign ring_we   = sched_stage[6+lag];
    assign ring_addr = sched_stage[6+lag] ? write_count : sched_count_s1[WINDOW_LOG2-1:0];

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
      if (sched_stage[2+lag]) begin
        oldest_q <= ring_rdata;
      end
    end

    assign update = sched_stage[6+lag] && write_mode && write_filled && product_out_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        branch_mode_re[lag]     <= '0;
        branch_mode_im[lag]     <= '0;
        branch_mode_energy[lag] <= '0;
        products_q              <= '0;
      end else if (ctrl_clear) begin
        branch_mode_re[lag]     <= '0;
        branch_mode_im[lag]     <= '0;
        branch_mode_energy[lag] <= '0;
        products_q              <= '0;
      end else if (update) begin
        if (products_q[WINDOW_LOG2]) begin
          branch_mode_re[lag] <= branch_mode_re[lag] + ACC_W'(product_entry.re)
              - ACC_W'(oldest_q.re);
          branch_mode_im[lag] <= branch_mode_im[lag] + ACC_W'(product_entry.im)
              - ACC_W'(oldest_q.im);
          branch_mode_energy[lag] <= branch_mode_energy[lag] + ACC_W'(product_entry.energy)
              - ACC_W'(oldest_q.energy);
        end else begin
          branch_mode_re[lag]     <= branch_mode_re[lag] + ACC_W'(product_entry.re);
          branch_mode_im[lag]     <= branch_mode_im[lag] + ACC_W'(product_entry.im);
          branch_mode_energy[lag] <= branch_mode_energy[lag] + ACC_W'(product_entry.energy);
          products_q              <= products_q + 1'b1;
        end
      end
    end

    assign branch_mode_ready[lag] = products_q[WINDOW_LOG2];
  end

  // Guard-stage ring of N/4 products: reads for the four sums in s3..s6, write in s8
  logic                     guard_ring_en;
  logic                     guard_ring_we;
  logic   [RING_ADDR_W-1:0] guard_ring_addr;
  entry_t                   guard_ring_rdata;
  entry_t                   guard_oldest_q   [4];
  logic                     guard_update;

  always_comb begin
    guard_ring_en   = 1'b0;
    guard_ring_we   = 1'b0;
    guard_ring_addr = sched_count_s7[RING_ADDR_W-1:0] & sched_ring_mask;
    for (int sum = 0; sum < 4; sum++) begin
      if (sched_stage[3+sum] && sched_guard_s1) begin
        guard_ring_en = 1'b1;
        guard_ring_addr = (sched_count_s1[RING_ADDR_W-1:0]
            - RING_ADDR_W'(1 << (guard_log2 + sum))) & sched_ring_mask;
      end
    end
    if (sched_stage[8] && sched_guard_s7) begin
      guard_ring_en   = 1'b1;
      guard_ring_we   = 1'b1;
      guard_ring_addr = sched_count_s7[RING_ADDR_W-1:0] & sched_ring_mask;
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
      if (sched_stage[4+sum]) begin
        guard_oldest_q[sum] <= guard_ring_rdata;
      end
    end
  end

  assign guard_update = sched_stage[8] && sched_guard_s7 && sched_guard_filled_s7
      && product_out_valid;

  for (genvar sum = 0; sum < 4; sum++) begin : g_guard_sum
    logic subtract;

    assign subtract = sched_guard_products >= (RING_ADDR_W + 1)'(1 << (guard_log2 + sum));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        branch_guard_re[sum]     <= '0;
        branch_guard_im[sum]     <= '0;
        branch_guard_energy[sum] <= '0;
      end else if (ctrl_clear || ctrl_guard_clear) begin
        branch_guard_re[sum]     <= '0;
        branch_guard_im[sum]     <= '0;
        branch_guard_energy[sum] <= '0;
      end else if (guard_update) begin
        if (subtract) begin
          branch_guard_re[sum] <= branch_guard_re[sum] + ACC_W'(product_entry.re)
              - ACC_W'(guard_oldest_q[sum].re);
          branch_guard_im[sum] <= branch_guard_im[sum] + ACC_W'(product_entry.im)
              - ACC_W'(guard_oldest_q[sum].im);
          branch_guard_energy[sum] <= branch_guard_energy[sum] + ACC_W'(product_entry.energy)
              - ACC_W'(guard_oldest_q[sum].energy);
        end else begin
          branch_guard_re[sum]     <= branch_guard_re[sum] + ACC_W'(product_entry.re);
          branch_guard_im[sum]     <= branch_guard_im[sum] + ACC_W'(product_entry.im);
          branch_guard_energy[sum] <= branch_guard_energy[sum] + ACC_W'(product_entry.energy);
        end
      end
    end
  end

endmodule
