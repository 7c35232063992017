// Bank role table and job sequencer of the FFT. Every bank holds exactly one role, and the roles
// move as the symbol goes through fill, queue, forward transform, drain with the IFFT load,
// inverse transform and CIR scan. One symbol at a time owns the engine, and one completed symbol
// may wait in the queue for a scratch bank. We apply the events of a clock in a fixed order
// (engine, load, consumers, boundary, fill, start), each step seeing the roles left by the last.

module msh_fft_ctrl
  import msh_pkg::*;
  import msh_fft_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               fft_enable,
    input  logic                                               boundary,
    input  msh_sym_tag_t                                       boundary_tag,
    input  logic             [    LOG2_W-1:0]                  boundary_log2n,
    input  logic             [  ANTENNAS-1:0][     BITS_W-1:0] boundary_bits,
    input  logic                                               load_we,
    input  logic             [FFT_ADDR_W-1:0]                  load_addr,
    input  logic             [  ANTENNAS-1:0][MAGNITUDE_W-1:0] load_magnitude,
    input  logic                                               load_done,
    input  logic                                               load_cancel,
    input  logic             [ WIN_POS_W-1:0]                  load_win_pos,
    input  msh_branch_mask_t                                   load_branches,
    input  logic                                               seq_done,
    input  logic                                               ft_done,
    input  logic                                               engine_pass_done,
    input  logic                                               engine_job_done,
    input  logic             [  ANTENNAS-1:0][  BFP_EXP_W-1:0] engine_exponent,
    output msh_fft_role_e                                      role              [BANKS],
    output msh_fft_job_e                                       job,
    output logic                                               queue_valid,
    output logic                                               engine_clock_on,
    output logic                                               engine_start,
    output logic                                               engine_abort,
    output logic                                               engine_inverse,
    output logic             [    LOG2_W-1:0]                  engine_log2n,
    output logic             [  ANTENNAS-1:0][     BITS_W-1:0] engine_first_bits,
    output logic                                               engine_mask_enable,
    output logic                                               engine_mask_all,
    output logic             [FFT_ADDR_W-1:0]                  engine_mask_limit,
    output logic             [    LOG2_W-1:0]                  pair_log2n,
    output logic                                               seq_ready,
    output msh_sym_tag_t                                       seq_tag,
    output logic             [  ANTENNAS-1:0][  BFP_EXP_W-1:0] seq_exponent,
    output logic                                               ft_ready,
    output logic             [ WIN_POS_W-1:0]                  ft_win_pos,
    output msh_branch_mask_t                                   ft_branches,
    output logic             [  ANTENNAS-1:0][  BFP_EXP_W-1:0] ft_exponent,
    output logic                                               overrun
);

  msh_fft_role_e                                        role_d           [BANKS];
  msh_fft_job_e                                         job_d;
  logic                                                 queue_valid_d;
  logic             [BANK_INDEX_W-1:0]                  queue_bank_q;
  logic             [BANK_INDEX_W-1:0]                  queue_bank_d;
  msh_sym_tag_t                                         queue_tag_q;
  msh_sym_tag_t                                         queue_tag_d;
  logic             [      LOG2_W-1:0]                  queue_log2n_q;
  logic             [      LOG2_W-1:0]                  queue_log2n_d;
  logic             [    ANTENNAS-1:0][     BITS_W-1:0] queue_bits_q;
  logic             [    ANTENNAS-1:0][     BITS_W-1:0] queue_bits_d;
  msh_sym_tag_t                                         job_tag_q;
  msh_sym_tag_t                                         job_tag_d;
  logic             [      LOG2_W-1:0]                  pair_log2n_d;
  logic                                                 load_any_q;
  logic                                                 load_any_d;
  logic             [  FFT_ADDR_W-1:0]                  load_max_q;
  logic             [  FFT_ADDR_W-1:0]                  load_max_d;
  logic             [    ANTENNAS-1:0][MAGNITUDE_W-1:0] load_magnitude_q;
  logic             [    ANTENNAS-1:0][MAGNITUDE_W-1:0] load_magnitude_d;
  logic                                                 load_done_q;
  logic                                                 load_done_d;
  logic             [   WIN_POS_W-1:0]                  load_win_pos_q;
  logic             [   WIN_POS_W-1:0]                  load_win_pos_d;
  msh_branch_mask_t                                     load_branches_q;
  msh_branch_mask_t                                     load_branches_d;
  logic                                                 clock_on_d;
  logic                                                 start_d;
  logic                                                 inverse_d;
  logic             [      LOG2_W-1:0]                  start_log2n_d;
  logic             [    ANTENNAS-1:0][     BITS_W-1:0] start_bits_d;
  logic                                                 mask_enable_d;
  logic                                                 mask_all_d;
  logic             [  FFT_ADDR_W-1:0]                  mask_limit_d;
  logic                                                 seq_ready_d;
  msh_sym_tag_t                                         seq_tag_d;
  logic             [    ANTENNAS-1:0][  BFP_EXP_W-1:0] seq_exponent_d;
  logic                                                 ft_ready_d;
  logic             [   WIN_POS_W-1:0]                  ft_win_pos_d;
  msh_branch_mask_t                                     ft_branches_d;
  logic             [    ANTENNAS-1:0][  BFP_EXP_W-1:0] ft_exponent_d;
  logic                                                 overrun_d;
  logic                                                 fill_found;
  logic             [BANK_INDEX_W-1:0]                  fill_bank;
  logic                                                 free_found;
  logic             [BANK_INDEX_W-1:0]                  free_bank;

  // Role moves of one clock
  always_comb begin
    role_d           = role;
    job_d            = job;
    queue_valid_d    = queue_valid;
    queue_bank_d     = queue_bank_q;
    queue_tag_d      = queue_tag_q;
    queue_log2n_d    = queue_log2n_q;
    queue_bits_d     = queue_bits_q;
    job_tag_d        = job_tag_q;
    pair_log2n_d     = pair_log2n;
    load_any_d       = load_any_q;
    load_max_d       = load_max_q;
    load_magnitude_d = load_magnitude_q;
    load_done_d      = load_done_q;
    load_win_pos_d   = load_win_pos_q;
    load_branches_d  = load_branches_q;
    clock_on_d       = engine_clock_on;
    start_d          = 1'b0;
    inverse_d        = engine_inverse;
    start_log2n_d    = engine_log2n;
    start_bits_d     = engine_first_bits;
    mask_enable_d    = engine_mask_enable;
    mask_all_d       = engine_mask_all;
    mask_limit_d     = engine_mask_limit;
    seq_ready_d      = 1'b0;
    seq_tag_d        = seq_tag;
    seq_exponent_d   = seq_exponent;
    ft_ready_d       = 1'b0;
    ft_win_pos_d     = ft_win_pos;
    ft_branches_d    = ft_branches;
    ft_exponent_d    = ft_exponent;
    overrun_d        = 1'b0;
    fill_found       = 1'b0;
    fill_bank        = '0;
    free_found       = 1'b0;
    free_bank        = '0;

    if (!fft_enable) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        role_d[bank] = ROLE_FREE;
      end
      job_d         = JOB_IDLE;
      queue_valid_d = 1'b0;
      clock_on_d    = 1'b0;
    end else begin

      // Engine
      if (engine_pass_done) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (role[bank] == ROLE_ENGINE_READ) begin
            role_d[bank] = ROLE_ENGINE_WRITE;
          end else if (role[bank] == ROLE_ENGINE_WRITE) begin
            role_d[bank] = ROLE_ENGINE_READ;
          end
        end
      end
      if (engine_job_done && job == JOB_FORWARD) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (role[bank] == ROLE_ENGINE_WRITE) begin
            role_d[bank] = ROLE_RESULT;
          end else if (role[bank] == ROLE_ENGINE_READ) begin
            role_d[bank] = ROLE_LOAD;
          end
        end
        job_d            = JOB_DRAIN;
        clock_on_d       = 1'b0;
        seq_ready_d      = 1'b1;
        seq_tag_d        = job_tag_q;
        seq_exponent_d   = engine_exponent;
        load_any_d       = 1'b0;
        load_max_d       = '0;
        load_magnitude_d = '0;
        load_done_d      = 1'b0;
      end
      if (engine_job_done && job == JOB_INVERSE) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (role[bank] == ROLE_ENGINE_WRITE) begin
            role_d[bank] = ROLE_CIR;
          end else if (role[bank] == ROLE_ENGINE_READ) begin
            role_d[bank] = ROLE_FREE;
          end
        end
        job_d         = JOB_CIR;
        clock_on_d    = 1'b0;
        ft_ready_d    = 1'b1;
        ft_win_pos_d  = load_win_pos_q;
        ft_branches_d = load_branches_q;
        ft_exponent_d = engine_exponent;
      end

      // IFFT load. A cancel forgets the load so far, so the drain's end frees both banks.
      if (job == JOB_DRAIN || job == JOB_LOAD_WAIT) begin
        if (load_cancel) begin
          load_any_d       = 1'b0;
          load_max_d       = '0;
          load_magnitude_d = '0;
          load_done_d      = 1'b0;
        end
        if (load_we) begin
          load_any_d = 1'b1;
          for (int branch = 0; branch < ANTENNAS; branch++) begin
            load_magnitude_d[branch] = load_magnitude_d[branch] | load_magnitude[branch];
          end
          if (!load_any_d || load_addr > load_max_d) begin
            load_max_d = load_addr;
          end
        end
        if (load_done) begin
          load_done_d    = 1'b1;
          load_win_pos_d = load_win_pos;
          load_branches_d = load_branches;
        end
      end

      // Drain, load and scan ends
      if ((job == JOB_DRAIN && seq_done) || (job == JOB_LOAD_WAIT && load_done)) begin
        if (load_done_d) begin
          for (int bank = 0; bank < BANKS; bank++) begin
            if (role[bank] == ROLE_LOAD) begin
              role_d[bank] = ROLE_ENGINE_READ;
            end else if (role[bank] == ROLE_RESULT || role[bank] == ROLE_HELD) begin
              role_d[bank] = ROLE_ENGINE_WRITE;
            end
          end
          job_d         = JOB_INVERSE;
          clock_on_d    = 1'b1;
          start_d       = 1'b1;
          inverse_d     = 1'b1;
          start_log2n_d = pair_log2n - 1'b1;
          for (int branch = 0; branch < ANTENNAS; branch++) begin
            start_bits_d[branch] = significant_bits(load_magnitude_d[branch]);
          end
          mask_enable_d = 1'b1;
          mask_all_d    = !load_any_d;
          mask_limit_d  = load_max_d;
        end else if (load_any_d) begin
          for (int bank = 0; bank < BANKS; bank++) begin
            if (role[bank] == ROLE_RESULT) begin
              role_d[bank] = ROLE_HELD;
            end
          end
          job_d = JOB_LOAD_WAIT;
        end else begin
          for (int bank = 0; bank < BANKS; bank++) begin
            if (role[bank] == ROLE_RESULT || role[bank] == ROLE_LOAD) begin
              role_d[bank] = ROLE_FREE;
            end
          end
          job_d = JOB_IDLE;
        end
      end else if (job == JOB_LOAD_WAIT && (boundary || load_cancel)) begin
        // The load will not finish, so we give its banks to the new symbol
        for (int bank = 0; bank < BANKS; bank++) begin
          if (role[bank] == ROLE_HELD || role[bank] == ROLE_LOAD) begin
            role_d[bank] = ROLE_FREE;
          end
        end
        job_d = JOB_IDLE;
      end
      if (job == JOB_CIR && ft_done) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (role[bank] == ROLE_CIR) begin
            role_d[bank] = ROLE_FREE;
          end
        end
        job_d = JOB_IDLE;
      end

      // Symbol complete: queue it, or drop it when no bank is free for the next fill
      for (int bank = BANKS - 1; bank >= 0; bank--) begin
        if (role_d[bank] == ROLE_FILL) begin
          fill_found = 1'b1;
          fill_bank  = BANK_INDEX_W'(bank);
        end
        if (role_d[bank] == ROLE_FREE) begin
          free_found = 1'b1;
          free_bank  = BANK_INDEX_W'(bank);
        end
      end
      if (boundary) begin
        if (fill_found && free_found && !queue_valid) begin
          role_d[fill_bank] = ROLE_QUEUED;
          role_d[free_bank] = ROLE_FILL;
          queue_valid_d     = 1'b1;
          queue_bank_d      = fill_bank;
          queue_tag_d       = boundary_tag;
          queue_log2n_d     = boundary_log2n;
          queue_bits_d      = boundary_bits;
        end else begin
          overrun_d = 1'b1;
        end
      end else if (!fill_found && free_found) begin
        role_d[free_bank] = ROLE_FILL;
      end

      // Forward start, once a scratch bank is free
      free_found = 1'b0;
      for (int bank = BANKS - 1; bank >= 0; bank--) begin
        if (role_d[bank] == ROLE_FREE) begin
          free_found = 1'b1;
          free_bank  = BANK_INDEX_W'(bank);
        end
      end
      if (job_d == JOB_IDLE && queue_valid_d && free_found) begin
        role_d[queue_bank_d] = ROLE_ENGINE_READ;
        role_d[free_bank]    = ROLE_ENGINE_WRITE;
        queue_valid_d        = 1'b0;
        job_d                = JOB_FORWARD;
        job_tag_d            = queue_tag_d;
        pair_log2n_d         = queue_log2n_d;
        clock_on_d           = 1'b1;
        start_d              = 1'b1;
        inverse_d            = 1'b0;
        start_log2n_d        = queue_log2n_d;
        start_bits_d         = queue_bits_d;
        mask_enable_d        = 1'b0;
        mask_all_d           = 1'b0;
        mask_limit_d         = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        role[bank] <= ROLE_FREE;
      end
      job                <= JOB_IDLE;
      queue_valid        <= 1'b0;
      queue_bank_q       <= '0;
      queue_tag_q        <= '0;
      queue_log2n_q      <= LOG2_W'(MIN_LOG2);
      queue_bits_q       <= '0;
      job_tag_q          <= '0;
      pair_log2n         <= LOG2_W'(MIN_LOG2 + 1);
      load_any_q         <= 1'b0;
      load_max_q         <= '0;
      load_magnitude_q   <= '0;
      load_done_q        <= 1'b0;
      load_win_pos_q     <= '0;
      load_branches_q    <= '0;
      engine_clock_on    <= 1'b0;
      engine_start       <= 1'b0;
      engine_abort       <= 1'b0;
      engine_inverse     <= 1'b0;
      engine_log2n       <= LOG2_W'(MIN_LOG2);
      engine_first_bits  <= '0;
      engine_mask_enable <= 1'b0;
      engine_mask_all    <= 1'b0;
      engine_mask_limit  <= '0;
      seq_ready          <= 1'b0;
      seq_tag            <= '0;
      seq_exponent       <= '0;
      ft_ready           <= 1'b0;
      ft_win_pos         <= '0;
      ft_branches        <= '0;
      ft_exponent        <= '0;
      overrun            <= 1'b0;
    end else begin
      role               <= role_d;
      job                <= job_d;
      queue_valid        <= queue_valid_d;
      queue_bank_q       <= queue_bank_d;
      queue_tag_q        <= queue_tag_d;
      queue_log2n_q      <= queue_log2n_d;
      queue_bits_q       <= queue_bits_d;
      job_tag_q          <= job_tag_d;
      pair_log2n         <= pair_log2n_d;
      load_any_q         <= load_any_d;
      load_max_q         <= load_max_d;
      load_magnitude_q   <= load_magnitude_d;
      load_done_q        <= load_done_d;
      load_win_pos_q     <= load_win_pos_d;
      load_branches_q    <= load_branches_d;
      engine_clock_on    <= clock_on_d;
      engine_start       <= start_d;
      engine_abort       <= !fft_enable && engine_clock_on;
      engine_inverse     <= inverse_d;
      engine_log2n       <= start_log2n_d;
      engine_first_bits  <= start_bits_d;
      engine_mask_enable <= mask_enable_d;
      engine_mask_all    <= mask_all_d;
      engine_mask_limit  <= mask_limit_d;
      seq_ready          <= seq_ready_d;
      seq_tag            <= seq_tag_d;
      seq_exponent       <= seq_exponent_d;
      ft_ready           <= ft_ready_d;
      ft_win_pos         <= ft_win_pos_d;
      ft_branches        <= ft_branches_d;
      ft_exponent        <= ft_exponent_d;
      overrun            <= overrun_d;
    end
  end

endmodule
