// Assertions on the FFT unit: bank roles, the port contract and the overrun event

module msh_fft_chk
  import msh_pkg::*;
  import msh_fft_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              fft_enable,
    input msh_mode_e                         track_fft_mode,
    input msh_fft_role_e                     role              [    BANKS],
    input msh_fft_job_e                      job,
    input logic                              queue_valid,
    input logic                              seq_fft_rd,
    input logic                              seq_fft_done,
    input logic                              ce_fft_we,
    input logic                              ce_fft_done,
    input logic                              ce_fft_cancel,
    input logic                              ft_fft_rd,
    input logic                              ft_fft_done,
    input logic                              load_we_q,
    input logic                              load_cancel_q,
    input logic                              fft_seq_ready,
    input logic                              fft_ft_ready,
    input logic                              fft_engine_active,
    input logic                              engine_start,
    input logic                              engine_job_done,
    input logic                              engine_rd_en,
    input logic                              engine_wr_en,
    input logic                              result_en_q,
    input msh_fft_sub_bank_t                 result_lane_bank_q[SUB_BANKS],
    input logic                              fft_reg_overrun,
    input logic              [BFP_EXP_W-1:0] fft_seq_exponent,
    input logic              [BFP_EXP_W-1:0] fft_ft_exponent
);

  // Longest job: seven passes of N/4 butterflies, each with its pipeline drain
  localparam int JOB_CLOCKS_MAX = 7 * (MAX_FFT / 4 + 16);

  function automatic int holders(msh_fft_role_e wanted, msh_fft_role_e roles[BANKS]);
    int count;
    count = 0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (roles[bank] == wanted) count++;
    end
    return count;
  endfunction

  logic roles_exclusive;
  logic roles_match_job;
  logic result_group_spread;
  int   engine_clocks;

  // No role but free is held by two banks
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

  // The job state names exactly the roles its symbol holds
  always_comb begin
    unique case (job)
      JOB_FORWARD, JOB_INVERSE: begin
        roles_match_job = holders(ROLE_ENGINE_READ, role) == 1 &&
            holders(ROLE_ENGINE_WRITE, role) == 1 && holders(ROLE_RESULT, role) == 0 && holders(
            ROLE_LOAD, role) == 0 && holders(ROLE_HELD, role) == 0 && holders(ROLE_CIR, role) == 0;
      end
      JOB_DRAIN: begin
        roles_match_job = holders(ROLE_RESULT, role) == 1 && holders(ROLE_LOAD, role) == 1 &&
            holders(ROLE_ENGINE_READ, role) == 0 && holders(ROLE_ENGINE_WRITE, role) == 0 &&
            holders(ROLE_HELD, role) == 0 && holders(ROLE_CIR, role) == 0;
      end
      JOB_LOAD_WAIT: begin
        roles_match_job = holders(ROLE_HELD, role) == 1 && holders(ROLE_LOAD, role) == 1 &&
            holders(ROLE_ENGINE_READ, role) == 0 && holders(ROLE_ENGINE_WRITE, role) == 0 &&
            holders(ROLE_RESULT, role) == 0 && holders(ROLE_CIR, role) == 0;
      end
      JOB_CIR: begin
        roles_match_job = holders(ROLE_CIR, role) == 1 && holders(ROLE_ENGINE_READ, role) == 0 &&
            holders(ROLE_ENGINE_WRITE, role) == 0 && holders(ROLE_RESULT, role) == 0 &&
            holders(ROLE_LOAD, role) == 0 && holders(ROLE_HELD, role) == 0;
      end
      default: begin
        roles_match_job = holders(ROLE_ENGINE_READ, role) == 0 &&
            holders(ROLE_ENGINE_WRITE, role) == 0 && holders(ROLE_RESULT, role) == 0 && holders(
            ROLE_LOAD, role) == 0 && holders(ROLE_HELD, role) == 0 && holders(ROLE_CIR, role) == 0;
      end
    endcase
    roles_match_job = roles_match_job && (holders(ROLE_QUEUED, role) == (queue_valid ? 1 : 0));
  end

  // Four bins of a result group come from four sub-banks
  always_comb begin
    result_group_spread = 1'b1;
    for (int first = 0; first < SUB_BANKS; first++) begin
      for (int second = first + 1; second < SUB_BANKS; second++) begin
        if (result_lane_bank_q[first] == result_lane_bank_q[second]) begin
          result_group_spread = 1'b0;
        end
      end
    end
  end

  // Formal form: one expression per clocked assertion
  assert property (@(posedge clk) !rst_n || roles_exclusive)
  else $error("two banks hold one role: %p", role);

  assert property (@(posedge clk) !rst_n || roles_match_job)
  else $error("roles %p do not match job %s", role, job.name());

  // Bank roles and ports
  a_roles_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) roles_exclusive);

  a_group_spread :
  assert property (@(posedge clk) disable iff (!rst_n) result_en_q |-> result_group_spread);

  a_result_read_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fft_rd |-> holders(
      ROLE_RESULT, role
  ) == 1);

  a_cir_read_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) ft_fft_rd |-> holders(ROLE_CIR, role) == 1);

  a_load_into_load_bank :
  assert property (@(posedge clk) disable iff (!rst_n) load_we_q |-> holders(ROLE_LOAD, role) == 1);

  a_drain_done_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fft_done |-> job == JOB_DRAIN);

  a_scan_done_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) ft_fft_done |-> job == JOB_CIR);

  a_load_done_once_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ce_fft_done |-> job == JOB_DRAIN || job == JOB_LOAD_WAIT);

  // A cancel in the load wait frees the held and load banks at once
  logic load_banks_free;

  assign load_banks_free = holders(ROLE_HELD, role) == 0 && holders(ROLE_LOAD, role) == 0;

  a_cancel_ends_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job == JOB_LOAD_WAIT && load_cancel_q
                   |=> load_banks_free && job != JOB_LOAD_WAIT);

  // A load ends with its done or its cancel, never both
  a_load_cancel_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(ce_fft_cancel && ce_fft_done));

  a_mode_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) fft_log2(track_fft_mode) <= MAX_FFT_LOG2);

  // Events and handshakes
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fft_seq_ready |=> !fft_seq_ready);

  a_ready_starts_drain :
  assert property (@(posedge clk) disable iff (!rst_n) fft_seq_ready |-> job == JOB_DRAIN);

  a_cir_ready_starts_scan :
  assert property (@(posedge clk) disable iff (!rst_n) fft_ft_ready |-> job == JOB_CIR);

  // The engine touches the banks only with its clock on
  a_engine_quiet_when_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !fft_engine_active |-> !engine_rd_en && !engine_wr_en);

  a_engine_starts_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) engine_start |-> fft_engine_active);

  // Every job ends within its bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_clocks <= 0;
    end else if (engine_start || engine_job_done || !fft_enable) begin
      engine_clocks <= 0;
    end else if (fft_engine_active) begin
      engine_clocks <= engine_clocks + 1;
    end
  end

  a_job_progress :
  assert property (@(posedge clk) disable iff (!rst_n) engine_clocks <= JOB_CLOCKS_MAX);

  // A legal configuration never overruns. The overrun test counts the event instead.
`ifdef MSH_FFT_EXPECT_OVERRUN
  int overrun_events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_events <= 0;
    end else if (fft_reg_overrun) begin
      overrun_events <= overrun_events + 1;
    end
  end

  // The only place the overrun event can be counted
  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) fft_reg_overrun);
`else
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !fft_reg_overrun);
`endif

  // Cover points: each transform size with its exponent at zero, between, and at least the
  // transform's log2 size (the growth of a full-scale tone)
  logic [BFP_EXP_W-1:0] forward_log2;
  logic [BFP_EXP_W-1:0] inverse_log2;

  assign forward_log2 = BFP_EXP_W'(fft_log2(track_fft_mode));
  assign inverse_log2 = forward_log2 - 1'b1;

  c_fwd_2k_exp_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_seq_ready && track_fft_mode == MODE_2K && fft_seq_exponent == '0);
  c_fwd_2k_exp_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_seq_ready && track_fft_mode == MODE_2K && fft_seq_exponent != '0 && fft_seq_exponent < forward_log2);
  c_fwd_2k_exp_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_seq_ready && track_fft_mode == MODE_2K && fft_seq_exponent >= forward_log2);
  c_inv_1k_exp_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_ft_ready && track_fft_mode == MODE_2K && fft_ft_exponent == '0);
  c_inv_1k_exp_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_ft_ready && track_fft_mode == MODE_2K && fft_ft_exponent != '0 && fft_ft_exponent < inverse_log2);
  c_inv_1k_exp_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_ft_ready && track_fft_mode == MODE_2K && fft_ft_exponent >= inverse_log2);
  c_fwd_4k_exp_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_seq_ready && track_fft_mode == MODE_4K && fft_seq_exponent == '0);
  c_fwd_4k_exp_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_seq_ready && track_fft_mode == MODE_4K && fft_seq_exponent != '0 && fft_seq_exponent < forward_log2);
  c_fwd_4k_exp_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_seq_ready && track_fft_mode == MODE_4K && fft_seq_exponent >= forward_log2);
  c_inv_2k_exp_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_ft_ready && track_fft_mode == MODE_4K && fft_ft_exponent == '0);
  c_inv_2k_exp_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_ft_ready && track_fft_mode == MODE_4K && fft_ft_exponent != '0 && fft_ft_exponent < inverse_log2);
  c_inv_2k_exp_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_ft_ready && track_fft_mode == MODE_4K && fft_ft_exponent >= inverse_log2);
  c_fwd_8k_exp_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_seq_ready && track_fft_mode == MODE_8K && fft_seq_exponent == '0);
  c_fwd_8k_exp_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_seq_ready && track_fft_mode == MODE_8K && fft_seq_exponent != '0 && fft_seq_exponent < forward_log2);
  c_fwd_8k_exp_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_seq_ready && track_fft_mode == MODE_8K && fft_seq_exponent >= forward_log2);
  c_inv_4k_exp_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_ft_ready && track_fft_mode == MODE_8K && fft_ft_exponent == '0);
  c_inv_4k_exp_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_ft_ready && track_fft_mode == MODE_8K && fft_ft_exponent != '0 && fft_ft_exponent < inverse_log2);
  c_inv_4k_exp_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      fft_ft_ready && track_fft_mode == MODE_8K && fft_ft_exponent >= inverse_log2);

endmodule
