// FFT unit: three ping-pong banks, their role table and the butterfly engine. A completed window
// is queued, transformed in place between its bank and a free one, drained by the carrier
// sequencer while the channel estimator loads the other bank, and inverse-transformed into the
// CIR for fine timing. Every port is registered once before it reaches a bank, and the engine
// runs on its own gated clock, on only while a transform is running. The two-branch build gives
// every branch its own lane of banks and datapath behind the one role table and sequencer, each
// lane on its branch clock, so the power controller can stop the lane of a branch that is off.

module msh_fft
  import msh_pkg::*;
  import msh_fft_pkg::*;
(
    input  logic                                             clk,
    // the lanes' clocks, read only in the two-branch build
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [  ANTENNAS-1:0]                clk_branch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             rst_n,
    input  msh_mode_e                                        track_fft_mode,
    input  logic                                             fft_enable,
    input  logic                                             win_fft_we,
    input  logic             [FFT_ADDR_W-1:0]                win_fft_addr,
    input  msh_fft_word_t    [  ANTENNAS-1:0]                win_fft_data,
    input  logic                                             win_all_boundary,
    input  msh_sym_tag_t                                     win_all_tag,
    output logic                                             fft_seq_ready,
    output msh_sym_tag_t                                     fft_seq_tag,
    output logic             [  ANTENNAS-1:0][BFP_EXP_W-1:0] fft_seq_exponent,
    input  logic                                             seq_fft_rd,
    input  logic             [FFT_ADDR_W-3:0]                seq_fft_group,
    output msh_fft_word_t    [  ANTENNAS-1:0][          3:0] fft_seq_data,
    output logic                                             fft_seq_valid,
    input  logic                                             seq_fft_done,
    input  logic                                             ce_fft_we,
    input  logic             [FFT_ADDR_W-2:0]                ce_fft_addr,
    input  msh_fft_word_t    [  ANTENNAS-1:0]                ce_fft_data,
    input  logic                                             ce_fft_done,
    input  logic                                             ce_fft_cancel,
    input  logic             [ WIN_POS_W-1:0]                ce_fft_win_pos,
    // Only the weights and roots of the tag are read, and only with two branches
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_sym_tag_t                                     ce_fft_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             fft_ft_ready,
    output logic             [ WIN_POS_W-1:0]                fft_ft_win_pos,
    output msh_branch_mask_t                                 fft_ft_branches,
    output logic             [  ANTENNAS-1:0][BFP_EXP_W-1:0] fft_ft_exponent,
    input  logic                                             ft_fft_rd,
    input  logic             [FFT_ADDR_W-2:0]                ft_fft_addr,
    output msh_fft_word_t    [  ANTENNAS-1:0]                fft_ft_data,
    output logic                                             fft_ft_valid,
    input  logic                                             ft_fft_done,
    output logic                                             fft_pwr_busy,
    output logic                                             fft_engine_active,
    output logic                                             fft_reg_overrun
);

  // Registered ports
  logic                                                fill_we_q;
  logic              [FFT_ADDR_W-1:0]                  fill_addr_q;
  msh_fft_word_t                                       fill_data_q          [ ANTENNAS];
  logic                                                boundary_q;
  msh_sym_tag_t                                        boundary_tag_q;
  logic              [    LOG2_W-1:0]                  boundary_log2n_q;
  logic              [  ANTENNAS-1:0][MAGNITUDE_W-1:0] fill_magnitude_q;
  logic              [  ANTENNAS-1:0][MAGNITUDE_W-1:0] fill_magnitude;
  logic              [  ANTENNAS-1:0][     BITS_W-1:0] fill_bits;
  logic                                                fill_active_q;
  logic                                                load_we_q;
  logic              [FFT_ADDR_W-1:0]                  load_addr_q;
  msh_fft_word_t                                       load_data_q          [ ANTENNAS];
  logic              [  ANTENNAS-1:0][MAGNITUDE_W-1:0] load_magnitude;
  logic                                                load_done_q;
  logic                                                load_cancel_q;
  logic              [ WIN_POS_W-1:0]                  load_win_pos_q;
  msh_branch_mask_t                                    load_branches_q;
  logic                                                seq_done_q;
  logic                                                ft_done_q;
  logic              [    LOG2_W-1:0]                  mode_log2n;

  // Role table and engine control
  msh_fft_role_e                                       role                 [    BANKS];
  msh_fft_job_e                                        job;
  logic                                                queue_valid;
  logic                                                engine_clock_on;
  logic                                                engine_start;
  logic                                                engine_abort;
  logic                                                engine_inverse;
  logic              [    LOG2_W-1:0]                  engine_log2n;
  logic              [  ANTENNAS-1:0][     BITS_W-1:0] engine_first_bits;
  logic                                                engine_mask_enable;
  logic                                                engine_mask_all;
  logic              [FFT_ADDR_W-1:0]                  engine_mask_limit;
  logic              [    LOG2_W-1:0]                  pair_log2n;
  logic                                                engine_pass_done;
  logic                                                engine_job_done;
  logic              [  ANTENNAS-1:0][  BFP_EXP_W-1:0] engine_exponent;
  logic                                                engine_clk;
  logic              [  ANTENNAS-1:0]                  lane_clk;
  logic              [  ANTENNAS-1:0]                  engine_lane_clk;
  logic                                                engine_rd_en;
  msh_fft_local_t                                      engine_rd_addr       [SUB_BANKS];
  msh_fft_word_t                                       engine_rd_data       [ ANTENNAS] [SUB_BANKS];
  logic                                                engine_wr_en;
  msh_fft_local_t                                      engine_wr_addr       [SUB_BANKS];
  msh_fft_word_t                                       engine_wr_data       [ ANTENNAS] [SUB_BANKS];

  // Result and CIR ports
  logic              [FFT_ADDR_W-1:0]                  group_address        [SUB_BANKS];
  msh_fft_sub_bank_t                                   group_bank           [SUB_BANKS];
  logic                                                result_present;
  logic                                                result_en_q;
  msh_fft_local_t                                      result_addr_q        [SUB_BANKS];
  msh_fft_sub_bank_t                                   result_lane_bank_q   [SUB_BANKS];
  logic                                                result_valid_s2_q;
  msh_fft_sub_bank_t                                   result_lane_bank_s2_q[SUB_BANKS];
  msh_fft_word_t                                       result_data          [ ANTENNAS] [SUB_BANKS];
  msh_fft_word_t                                       result_raw_q         [ ANTENNAS] [SUB_BANKS];
  msh_fft_sub_bank_t                                   result_lane_bank_s3_q[SUB_BANKS];
  logic              [FFT_ADDR_W-1:0]                  cir_address;
  logic                                                cir_present;
  logic                                                cir_en_q;
  msh_fft_sub_bank_t                                   cir_sub_bank_q;
  msh_fft_local_t                                      cir_addr_q;
  logic                                                cir_valid_s2_q;
  msh_fft_sub_bank_t                                   cir_sub_bank_s2_q;
  msh_fft_word_t                                       cir_data             [ ANTENNAS] [SUB_BANKS];
  msh_fft_word_t                                       cir_raw_q            [ ANTENNAS] [SUB_BANKS];
  msh_fft_sub_bank_t                                   cir_sub_bank_s3_q;

  // IFFT-load word of one branch, scaled by the root of its weight. The one-branch build has
  // every weight at one and keeps the word as it is.
  function automatic msh_fft_word_t load_word(input msh_fft_word_t word, input msh_weight_t root);
    logic signed   [FFT_W+BRANCH_WEIGHT_W:0] product_re;
    logic signed   [FFT_W+BRANCH_WEIGHT_W:0] product_im;
    msh_fft_word_t                           scaled;
    if (ANTENNAS == 1) begin
      return word;
    end
    product_re = $signed(word.re) * $signed({1'b0, root}) + (1 <<< (BRANCH_WEIGHT_FRAC_W - 1));
    product_im = $signed(word.im) * $signed({1'b0, root}) + (1 <<< (BRANCH_WEIGHT_FRAC_W - 1));
    scaled.re  = FFT_W'(product_re >>> BRANCH_WEIGHT_FRAC_W);
    scaled.im  = FFT_W'(product_im >>> BRANCH_WEIGHT_FRAC_W);
    return scaled;
  endfunction

  // Branches of a load: weight above zero in its tag, every branch in the one-branch build
  function automatic msh_branch_mask_t load_branches(input msh_weight_t [ANTENNAS-1:0] weight);
    msh_branch_mask_t mask;
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      mask[branch] = (ANTENNAS == 1) || (weight[branch] != '0);
    end
    return mask;
  endfunction

  // Port registers
  assign mode_log2n = (fft_log2(
      track_fft_mode
  ) > MAX_FFT_LOG2) ? LOG2_W'(MAX_FFT_LOG2) : LOG2_W'(fft_log2(
      track_fft_mode
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_we_q        <= 1'b0;
      boundary_q       <= 1'b0;
      boundary_tag_q   <= '0;
      boundary_log2n_q <= LOG2_W'(MIN_LOG2 + 1);
      load_we_q        <= 1'b0;
      load_done_q      <= 1'b0;
      load_cancel_q    <= 1'b0;
      load_win_pos_q   <= '0;
      load_branches_q  <= '0;
      seq_done_q       <= 1'b0;
      ft_done_q        <= 1'b0;
    end else begin
      fill_we_q     <= win_fft_we;
      boundary_q    <= win_all_boundary;
      load_we_q     <= ce_fft_we;
      load_done_q   <= ce_fft_done;
      load_cancel_q <= ce_fft_cancel;
      seq_done_q    <= seq_fft_done;
      ft_done_q     <= ft_fft_done;
      if (win_all_boundary) begin
        boundary_tag_q   <= win_all_tag;
        boundary_log2n_q <= mode_log2n;
      end
      if (ce_fft_done) begin
        load_win_pos_q  <= ce_fft_win_pos;
        load_branches_q <= load_branches(ce_fft_tag.weight);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_fft_we) begin
      fill_addr_q <= win_fft_addr;
    end
    if (ce_fft_we) begin
      load_addr_q <= FFT_ADDR_W'(ce_fft_addr);
    end
  end

  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_port
    always_ff @(posedge clk) begin
      if (win_fft_we) begin
        fill_data_q[branch] <= win_fft_data[branch];
      end
      if (ce_fft_we) begin
        load_data_q[branch] <= load_word(ce_fft_data[branch], ce_fft_tag.root[branch]);
      end
    end

    // Largest fill sample, for the first pass's shift
    assign fill_magnitude[branch] = fill_magnitude_q[branch] | (fill_we_q ? magnitude(
        fill_data_q[branch]
    ) : '0);
    assign fill_bits[branch] = significant_bits(fill_magnitude[branch]);
    assign load_magnitude[branch] = magnitude(load_data_q[branch]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_magnitude_q <= '0;
      fill_active_q    <= 1'b0;
    end else if (boundary_q || !fft_enable) begin
      fill_magnitude_q <= '0;
      fill_active_q    <= 1'b0;
    end else if (fill_we_q) begin
      fill_magnitude_q <= fill_magnitude;
      fill_active_q    <= 1'b1;
    end
  end

  msh_fft_ctrl u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .fft_enable        (fft_enable),
      .boundary          (boundary_q),
      .boundary_tag      (boundary_tag_q),
      .boundary_log2n    (boundary_log2n_q),
      .boundary_bits     (fill_bits),
      .load_we           (load_we_q),
      .load_addr         (load_addr_q),
      .load_magnitude    (load_magnitude),
      .load_done         (load_done_q),
      .load_cancel       (load_cancel_q),
      .load_win_pos      (load_win_pos_q),
      .load_branches     (load_branches_q),
      .seq_done          (seq_done_q),
      .ft_done           (ft_done_q),
      .engine_pass_done  (engine_pass_done),
      .engine_job_done   (engine_job_done),
      .engine_exponent   (engine_exponent),
      .role              (role),
      .job               (job),
      .queue_valid       (queue_valid),
      .engine_clock_on   (engine_clock_on),
      .engine_start      (engine_start),
      .engine_abort      (engine_abort),
      .engine_inverse    (engine_inverse),
      .engine_log2n      (engine_log2n),
      .engine_first_bits (engine_first_bits),
      .engine_mask_enable(engine_mask_enable),
      .engine_mask_all   (engine_mask_all),
      .engine_mask_limit (engine_mask_limit),
      .pair_log2n        (pair_log2n),
      .seq_ready         (fft_seq_ready),
      .seq_tag           (fft_seq_tag),
      .seq_exponent      (fft_seq_exponent),
      .ft_ready          (fft_ft_ready),
      .ft_win_pos        (fft_ft_win_pos),
      .ft_branches       (fft_ft_branches),
      .ft_exponent       (fft_ft_exponent),
      .overrun           (fft_reg_overrun)
  );

  assign fft_pwr_busy = (job != JOB_IDLE) || queue_valid || fill_active_q || fft_engine_active;

  // Engine on its own clock
  assign fft_engine_active = engine_clock_on || engine_abort;

  msh_clock_gate u_engine_gate (
      .clk        (clk),
      .enable     (fft_engine_active),
      .test_enable(1'b0),
      .clk_gated  (engine_clk)
  );

  // Lane clocks. The one-branch build keeps its lane on the unit's own clocks.
  if (ANTENNAS > 1) begin : g_lane_clock
    assign lane_clk = clk_branch;

    for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
      msh_clock_gate u_engine_lane_gate (
          .clk        (clk_branch[branch]),
          .enable     (fft_engine_active),
          .test_enable(1'b0),
          .clk_gated  (engine_lane_clk[branch])
      );
    end
  end else begin : g_unit_clock
    assign lane_clk        = clk;
    assign engine_lane_clk = engine_clk;
  end

  msh_fft_engine u_engine (
      .clk        (engine_clk),
      .clk_branch (engine_lane_clk),
      .rst_n      (rst_n),
      .start      (engine_start),
      .abort      (engine_abort),
      .inverse    (engine_inverse),
      .log2n      (engine_log2n),
      .first_bits (engine_first_bits),
      .mask_enable(engine_mask_enable),
      .mask_all   (engine_mask_all),
      .mask_limit (engine_mask_limit),
      .rd_en      (engine_rd_en),
      .rd_addr    (engine_rd_addr),
      .rd_data    (engine_rd_data),
      .wr_en      (engine_wr_en),
      .wr_addr    (engine_wr_addr),
      .wr_data    (engine_wr_data),
      .pass_done  (engine_pass_done),
      .job_done   (engine_job_done),
      .exponent   (engine_exponent)
  );

  // Result groups: bins 4g to 4g+3 differ in the top digit, so they sit in four sub-banks
  always_comb begin
    result_present = 1'b0;
    cir_present    = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (role[bank] == ROLE_RESULT) begin
        result_present = 1'b1;
      end
      if (role[bank] == ROLE_CIR) begin
        cir_present = 1'b1;
      end
    end
    for (int lane = 0; lane < SUB_BANKS; lane++) begin
      group_address[lane] = bin_address({seq_fft_group, 2'(lane)}, pair_log2n);
      group_bank[lane]    = sub_bank(group_address[lane]);
    end
    cir_address = bin_address(FFT_ADDR_W'(ft_fft_addr), pair_log2n - 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_en_q       <= 1'b0;
      result_valid_s2_q <= 1'b0;
      fft_seq_valid     <= 1'b0;
      cir_en_q          <= 1'b0;
      cir_valid_s2_q    <= 1'b0;
      fft_ft_valid      <= 1'b0;
    end else begin
      result_en_q       <= seq_fft_rd && result_present;
      result_valid_s2_q <= result_en_q;
      fft_seq_valid     <= result_valid_s2_q;
      cir_en_q          <= ft_fft_rd && cir_present;
      cir_valid_s2_q    <= cir_en_q;
      fft_ft_valid      <= cir_valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_fft_rd) begin
      for (int lane = 0; lane < SUB_BANKS; lane++) begin
        result_lane_bank_q[lane] <= group_bank[lane];
        for (int sub = 0; sub < SUB_BANKS; sub++) begin
          if (group_bank[lane] == SUB_BANK_W'(sub)) begin
            result_addr_q[sub] <= group_address[lane][FFT_ADDR_W-1:2];
          end
        end
      end
    end
    if (result_en_q) begin
      result_lane_bank_s2_q <= result_lane_bank_q;
    end
    if (result_valid_s2_q) begin
      result_raw_q          <= result_data;
      result_lane_bank_s3_q <= result_lane_bank_s2_q;
    end
    if (ft_fft_rd) begin
      cir_sub_bank_q <= sub_bank(cir_address);
      cir_addr_q     <= cir_address[FFT_ADDR_W-1:2];
    end
    if (cir_en_q) begin
      cir_sub_bank_s2_q <= cir_sub_bank_q;
    end
    if (cir_valid_s2_q) begin
      cir_raw_q         <= cir_data;
      cir_sub_bank_s3_q <= cir_sub_bank_s2_q;
    end
  end

  // Lanes back in bin order after the register, so the SRAM output sees the bank select only
  always_comb begin
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      for (int lane = 0; lane < SUB_BANKS; lane++) begin
        fft_seq_data[branch][lane] = result_raw_q[branch][result_lane_bank_s3_q[lane]];
      end
      fft_ft_data[branch] = cir_raw_q[branch][cir_sub_bank_s3_q];
    end
  end

  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_lane
    msh_fft_memory u_memory (
        .clk           (lane_clk[branch]),
        .rst_n         (rst_n),
        .role          (role),
        .fill_we       (fill_we_q),
        .fill_addr     (fill_addr_q),
        .fill_data     (fill_data_q[branch]),
        .load_we       (load_we_q),
        .load_addr     (load_addr_q),
        .load_data     (load_data_q[branch]),
        .engine_rd_en  (engine_rd_en),
        .engine_rd_addr(engine_rd_addr),
        .engine_rd_data(engine_rd_data[branch]),
        .engine_wr_en  (engine_wr_en),
        .engine_wr_addr(engine_wr_addr),
        .engine_wr_data(engine_wr_data[branch]),
        .result_en     (result_en_q),
        .result_addr   (result_addr_q),
        .result_data   (result_data[branch]),
        .cir_en        (cir_en_q),
        .cir_sub_bank  (cir_sub_bank_q),
        .cir_addr      (cir_addr_q),
        .cir_data      (cir_data[branch])
    );
  end

endmodule
