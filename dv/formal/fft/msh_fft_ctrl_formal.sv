// Formal harness of the FFT bank role table: every input is free, including the engine's
// pass and job events, and the role table must keep each role in at most one bank. Every
// branch's lane takes its banks' roles from this one table, so the proof holds for each lane.

module msh_fft_ctrl_formal
  import msh_pkg::*;
  import msh_fft_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               fft_enable,
    input logic                                               boundary,
    input msh_sym_tag_t                                       boundary_tag,
    input logic             [    LOG2_W-1:0]                  boundary_log2n,
    input logic             [  ANTENNAS-1:0][     BITS_W-1:0] boundary_bits,
    input logic                                               load_we,
    input logic             [FFT_ADDR_W-1:0]                  load_addr,
    input logic             [  ANTENNAS-1:0][MAGNITUDE_W-1:0] load_magnitude,
    input logic                                               load_done,
    input logic                                               load_cancel,
    input logic             [ WIN_POS_W-1:0]                  load_win_pos,
    input msh_branch_mask_t                                   load_branches,
    input logic                                               seq_done,
    input logic                                               ft_done,
    input logic                                               engine_pass_done,
    input logic                                               engine_job_done,
    input logic             [  ANTENNAS-1:0][  BFP_EXP_W-1:0] engine_exponent
);

  msh_fft_role_e                                    role               [BANKS];
  msh_fft_job_e                                     job;
  logic                                             queue_valid;
  logic                                             engine_clock_on;
  logic                                             engine_start;
  logic                                             engine_abort;
  logic                                             engine_inverse;
  logic             [    LOG2_W-1:0]                engine_log2n;
  logic             [  ANTENNAS-1:0][   BITS_W-1:0] engine_first_bits;
  logic                                             engine_mask_enable;
  logic                                             engine_mask_all;
  logic             [FFT_ADDR_W-1:0]                engine_mask_limit;
  logic             [    LOG2_W-1:0]                pair_log2n;
  logic                                             seq_ready;
  msh_sym_tag_t                                     seq_tag;
  logic             [  ANTENNAS-1:0][BFP_EXP_W-1:0] seq_exponent;
  logic                                             ft_ready;
  logic             [ WIN_POS_W-1:0]                ft_win_pos;
  msh_branch_mask_t                                 ft_branches;
  logic             [  ANTENNAS-1:0][BFP_EXP_W-1:0] ft_exponent;
  logic                                             overrun;

  msh_fft_ctrl u_ctrl (.*);

  // Reset in the first clock
  logic started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  logic roles_exclusive;
  logic engine_pair;
  logic load_banks;
  logic cancel_in_wait_q = 1'b0;

  always_comb begin
    roles_exclusive = 1'b1;
    for (int first = 0; first < BANKS; first++) begin
      for (int second = first + 1; second < BANKS; second++) begin
        if (role[first] == role[second] && role[first] != ROLE_FREE) begin
          roles_exclusive = 1'b0;
        end
      end
    end
  end

  // The engine runs exactly while its job holds the read and write banks
  always_comb begin
    engine_pair = 1'b0;
    for (int first = 0; first < BANKS; first++) begin
      for (int second = 0; second < BANKS; second++) begin
        if (role[first] == ROLE_ENGINE_READ && role[second] == ROLE_ENGINE_WRITE) begin
          engine_pair = 1'b1;
        end
      end
    end
  end

  // A cancel in the load wait frees the held and load banks in the same clock
  always_comb begin
    load_banks = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (role[bank] == ROLE_HELD || role[bank] == ROLE_LOAD) begin
        load_banks = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    cancel_in_wait_q <= rst_n && job == JOB_LOAD_WAIT && load_cancel;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (roles_exclusive);
      assert (engine_pair == (job == JOB_FORWARD || job == JOB_INVERSE));
      if (cancel_in_wait_q) begin
        assert (!load_banks && job != JOB_LOAD_WAIT);
      end
    end
  end

endmodule
