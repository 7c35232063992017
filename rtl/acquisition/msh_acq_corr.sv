// Cyclic-prefix correlators of the acquisition unit.
// Every branch keeps its own sample delay and sums (msh_acq_branch), and this module runs the
// shared schedule: the input queue, the slots of each sample, and the lane that sends the sums one
// per clock to the peak tracker. In the mode stage each branch sends its own mode sums. In the
// guard stage the four guard sums are those of the member branches added together, and during a
// gate the entry after the guard's sum can carry a sharpened sum instead: the sum over the last Ng
// products less half the sum over the Ng before them. It falls steeply after the first path ends,
// so a strong echo no longer spreads its peak over the delay between the paths. A warm check of
// two branches also sends each member's own matched sum, in slots after the shared ones.

module msh_acq_corr
  import msh_pkg::*;
#(
    parameter int CORR_W   = 20,
    parameter int BRANCH_W = 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  msh_sample_t      [    ANTENNAS-1:0] rsmp_out_sample,
    input  logic                                rsmp_out_valid,
    input  logic             [SAMPLE_CNT_W-1:0] rsmp_out_count,
    input  logic                                ctrl_start,
    input  logic                                ctrl_run,
    input  logic                                ctrl_mode_stage,
    input  logic                                ctrl_guard_stage,
    input  logic                                ctrl_guard_clear,
    input  logic                                ctrl_sharpen,
    input  msh_guard_e                          ctrl_guard,
    input  msh_mode_e                           ctrl_mode,
    input  msh_branch_mask_t                    ctrl_members,
    input  msh_branch_mask_t                    ctrl_own,
    output logic                                corr_accept,
    output logic             [SAMPLE_CNT_W-1:0] corr_accept_count,
    output logic             [SAMPLE_CNT_W-1:0] corr_latest_count,
    output logic                                corr_guard_full,
    output logic                                lane_valid,
    output logic             [             1:0] lane_index,
    output logic             [    BRANCH_W-1:0] lane_branch,
    output logic                                lane_mode,
    output logic                                lane_ready,
    output logic signed      [      CORR_W-1:0] lane_re,
    output logic signed      [      CORR_W-1:0] lane_im,
    output logic             [      CORR_W-1:0] lane_energy,
    output logic             [SAMPLE_CNT_W-1:0] lane_pos
);

  localparam int LAGS = MAX_FFT_LOG2 - 10;
  localparam int P_W = 16;
  localparam int E_W = 16;
  localparam int RING_ADDR_W = MAX_FFT_LOG2 - 2;
  localparam int ACC_W = P_W + RING_ADDR_W + 1;
  localparam int SUM_W = ACC_W + $clog2(ANTENNAS);
  localparam int INDEX_W = MAX_FFT_LOG2 + 1;
  // Two branches send their mode sums in turn and a warm check adds the members' own sums, so
  // the lane reaches two clocks further
  localparam int MODE_SLOTS = 9 + LAGS * ANTENNAS;
  localparam int OWN_SLOTS = (ANTENNAS > 1) ? 13 + ANTENNAS : 13;
  localparam int STAGES = (MODE_SLOTS > OWN_SLOTS) ? MODE_SLOTS : OWN_SLOTS;
  localparam int OWN_FIRST = 13;
  localparam int SCALE_BASE = 3;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_ADDR_W = 2;
  localparam int ISSUE_CLOCKS = 6;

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
    msh_sample_t [ANTENNAS-1:0] sample;
    logic [SAMPLE_CNT_W-1:0]    count;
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

  // Per-sample state, taken at the input and copied again in s6, before the next sample enters.
  // The slots from s13 on belong to the next sample's s7, so they read a third copy from s12.
  logic        [SAMPLE_CNT_W-1:0] count_s1_q;
  logic                           mode_s1_q;
  logic                           guard_s1_q;
  logic        [        LAGS-1:0] lag_filled_s1_q;
  logic                           guard_filled_s1_q;
  logic        [SAMPLE_CNT_W-1:0] count_s7_q;
  logic                           mode_s7_q;
  logic                           guard_s7_q;
  logic                           guard_filled_s7_q;
  logic        [SAMPLE_CNT_W-1:0] count_s13_q;
  logic                           mode_s13_q;
  logic                           guard_s13_q;
  logic        [        LAGS-1:0] lag_filled_s7_q;
  logic        [ RING_ADDR_W-1:0] ring_mask_q;
  int unsigned                    guard_log2;

  assign guard_log2 = mode_log2(ctrl_mode) - 5;

  always_ff @(posedge clk) begin
    if (accept) begin
      count_s1_q <= head.count;
      mode_s1_q  <= ctrl_mode_stage;
      guard_s1_q <= ctrl_guard_stage;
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

  always_ff @(posedge clk) begin
    if (stage_q[12]) begin
      count_s13_q <= count_s7_q;
      mode_s13_q  <= mode_s7_q;
      guard_s13_q <= guard_s7_q;
    end
  end

  // Branch correlators
  // Every branch sees the same schedule, so the first one's product valid stands for all
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ ANTENNAS-1:0] product_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [    ACC_W-1:0] mode_re          [ANTENNAS] [LAGS];
  logic signed [    ACC_W-1:0] mode_im          [ANTENNAS] [LAGS];
  logic        [    ACC_W-1:0] mode_energy      [ANTENNAS] [LAGS];
  logic        [     LAGS-1:0] mode_ready       [ANTENNAS];
  logic signed [    ACC_W-1:0] guard_re         [ANTENNAS] [   4];
  logic signed [    ACC_W-1:0] guard_im         [ANTENNAS] [   4];
  logic        [    ACC_W-1:0] guard_energy     [ANTENNAS] [   4];
  logic        [RING_ADDR_W:0] guard_products_q;
  logic                        guard_update;

  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
    msh_acq_branch #(
        .ACC_W(ACC_W),
        .P_W  (P_W),
        .E_W  (E_W)
    ) u_branch (
        .clk                  (clk),
        .rst_n                (rst_n),
        .ctrl_clear           (clear),
        .ctrl_guard_clear     (ctrl_guard_clear),
        .ctrl_mode            (ctrl_mode),
        .sched_accept         (accept),
        .sched_sample         (head.sample[branch]),
        .sched_stage          (stage_q[8:1]),
        .sched_count_s1       (count_s1_q[FFT_ADDR_W-1:0]),
        .sched_count_s7       (count_s7_q[RING_ADDR_W-1:0]),
        .sched_mode_s1        (mode_s1_q),
        .sched_mode_s7        (mode_s7_q),
        .sched_guard_s1       (guard_s1_q),
        .sched_guard_s7       (guard_s7_q),
        .sched_lag_filled_s1  (lag_filled_s1_q),
        .sched_lag_filled_s7  (lag_filled_s7_q),
        .sched_guard_filled_s1(guard_filled_s1_q),
        .sched_guard_filled_s7(guard_filled_s7_q),
        .sched_ring_mask      (ring_mask_q),
        .sched_guard_products (guard_products_q),
        .branch_product_valid (product_valid[branch]),
        .branch_mode_re       (mode_re[branch]),
        .branch_mode_im       (mode_im[branch]),
        .branch_mode_energy   (mode_energy[branch]),
        .branch_mode_ready    (mode_ready[branch]),
        .branch_guard_re      (guard_re[branch]),
        .branch_guard_im      (guard_im[branch]),
        .branch_guard_energy  (guard_energy[branch])
    );
  end

  assign guard_update = stage_q[8] && guard_s7_q && guard_filled_s7_q && product_valid[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_products_q <= '0;
    end else if (clear || ctrl_guard_clear) begin
      guard_products_q <= '0;
    end else if (guard_update && (guard_products_q <= (RING_ADDR_W + 1)'(ring_mask_q))) begin
      guard_products_q <= guard_products_q + 1'b1;
    end
  end

  assign corr_guard_full = guard_products_q > (RING_ADDR_W + 1)'(ring_mask_q);

  // Member sums. Two members add up to twice a branch's range, so their sum is halved, which
  // leaves the normalized correlation as it is.
  logic signed [SUM_W-1:0] member_re    [4];
  logic signed [SUM_W-1:0] member_im    [4];
  logic        [SUM_W-1:0] member_energy[4];
  int unsigned             member_shift;

  always_comb begin
    member_shift = ($countones(ctrl_members) > 1) ? 1 : 0;
    for (int sum = 0; sum < 4; sum++) begin
      member_re[sum]     = '0;
      member_im[sum]     = '0;
      member_energy[sum] = '0;
      for (int branch = 0; branch < ANTENNAS; branch++) begin
        if (ctrl_members[branch]) begin
          member_re[sum]     = member_re[sum] + SUM_W'(guard_re[branch][sum]);
          member_im[sum]     = member_im[sum] + SUM_W'(guard_im[branch][sum]);
          member_energy[sum] = member_energy[sum] + SUM_W'(guard_energy[branch][sum]);
        end
      end
    end
  end

  // Sharpened guard sum (3 c_G - c_2G) / 2 with the energy of c_G, sent in the slot of c_2G and
  // scaled by its shift, so the normalized value is that of c_G - c_early / 2. GI 1/4 has no
  // longer sum.
  function automatic logic signed [SUM_W-1:0] sharpened(input logic signed [SUM_W-1:0] short_sum,
                                                        input logic signed [SUM_W-1:0] long_sum);
    logic signed [SUM_W+1:0] wide;
    wide = ((SUM_W + 2)'(short_sum) <<< 1) + (SUM_W + 2)'(short_sum) - (SUM_W + 2)'(long_sum);
    return SUM_W'(wide >>> 1);
  endfunction

  logic                    sharpen;
  logic signed [SUM_W-1:0] sharp_re;
  logic signed [SUM_W-1:0] sharp_im;
  logic        [SUM_W-1:0] sharp_energy;
  int unsigned             guard_index;

  assign guard_index = int'(ctrl_guard);
  assign sharpen = ctrl_sharpen && (ctrl_guard != GUARD_1_4);

  always_comb begin
    sharp_re     = '0;
    sharp_im     = '0;
    sharp_energy = '0;
    for (int sum = 0; sum < 3; sum++) begin
      if (guard_index == sum) begin
        sharp_re     = sharpened(member_re[sum], member_re[sum+1]);
        sharp_im     = sharpened(member_im[sum], member_im[sum+1]);
        sharp_energy = member_energy[sum];
      end
    end
  end

  // Lane: one scaled sum per clock from s9 on, down to about 2^16 per product. A warm check with
  // own sums sends the members' matched sum alone in s9..s12, because the own sums take the other
  // indices.
  logic        [             1:0] lane_pick;
  logic        [    BRANCH_W-1:0] lane_pick_branch;
  logic                           lane_pick_mode;
  logic                           lane_pick_valid;
  logic                           lane_pick_ready;
  logic signed [       SUM_W-1:0] lane_pick_re;
  logic signed [       SUM_W-1:0] lane_pick_im;
  logic        [       SUM_W-1:0] lane_pick_energy;
  logic        [SAMPLE_CNT_W-1:0] lane_pick_pos;
  int unsigned                    lane_pick_shift;
  logic                           own_only;

  assign own_only = ctrl_own != '0;

  always_comb begin
    lane_pick        = 2'd0;
    lane_pick_branch = '0;
    lane_pick_mode   = 1'b0;
    lane_pick_valid  = 1'b0;
    lane_pick_ready  = 1'b0;
    lane_pick_re     = '0;
    lane_pick_im     = '0;
    lane_pick_energy = '0;
    lane_pick_pos    = count_s7_q;
    lane_pick_shift  = 0;
    for (int sum = 0; sum < 4; sum++) begin
      if (stage_q[9+sum]) begin
        lane_pick = 2'(sum);
        if (guard_s7_q && (!own_only || (guard_index == sum))) begin
          lane_pick_valid  = 1'b1;
          lane_pick_ready  = guard_products_q >= (RING_ADDR_W + 1)'(1 << (guard_log2 + sum));
          lane_pick_re     = member_re[sum];
          lane_pick_im     = member_im[sum];
          lane_pick_energy = member_energy[sum];
          lane_pick_shift  = guard_log2 + sum - SCALE_BASE + member_shift;
          if (sharpen && (guard_index + 1 == sum)) begin
            lane_pick_re     = sharp_re;
            lane_pick_im     = sharp_im;
            lane_pick_energy = sharp_energy;
          end
        end
      end
    end
    // Own matched sums of a warm check, at the indices after the guard's
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      if ((ANTENNAS > 1) && stage_q[OWN_FIRST+branch] && guard_s13_q && ctrl_own[branch]) begin
        lane_pick        = 2'(guard_index + 1 + branch);
        lane_pick_branch = BRANCH_W'(branch);
        lane_pick_valid  = 1'b1;
        lane_pick_ready  = guard_products_q >= (RING_ADDR_W + 1)'(1 << (guard_log2 + guard_index));
        lane_pick_re     = SUM_W'(guard_re[branch][ctrl_guard]);
        lane_pick_im     = SUM_W'(guard_im[branch][ctrl_guard]);
        lane_pick_energy = SUM_W'(guard_energy[branch][ctrl_guard]);
        lane_pick_pos    = count_s13_q;
        lane_pick_shift  = guard_log2 + guard_index - SCALE_BASE;
      end
    end
    // Mode sums, branch by branch
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      for (int lag = 0; lag < LAGS; lag++) begin
        if (stage_q[9+branch*LAGS+lag] && ((9 + branch * LAGS + lag < OWN_FIRST) ? mode_s7_q
                                                                                   : mode_s13_q))
        begin
          lane_pick        = 2'(lag);
          lane_pick_branch = BRANCH_W'(branch);
          lane_pick_mode   = 1'b1;
          lane_pick_valid  = 1'b1;
          lane_pick_ready  = mode_ready[branch][lag];
          lane_pick_re     = SUM_W'(mode_re[branch][lag]);
          lane_pick_im     = SUM_W'(mode_im[branch][lag]);
          lane_pick_energy = SUM_W'(mode_energy[branch][lag]);
          lane_pick_pos    = (9 + branch * LAGS + lag < OWN_FIRST) ? count_s7_q : count_s13_q;
          lane_pick_shift  = 6 + lag - SCALE_BASE;
        end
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
      lane_branch <= lane_pick_branch;
      lane_mode   <= lane_pick_mode;
      lane_ready  <= lane_pick_ready;
      lane_re     <= CORR_W'(lane_pick_re >>> lane_pick_shift);
      lane_im     <= CORR_W'(lane_pick_im >>> lane_pick_shift);
      lane_energy <= CORR_W'(lane_pick_energy >> lane_pick_shift);
      lane_pos    <= lane_pick_pos;
    end
  end

endmodule
