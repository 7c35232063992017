// Assertions of one branch of the input conditioning

module msh_input_cond_branch_chk
  import msh_pkg::*;
#(
    parameter int DIFF_W = 18
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  enable,
    input logic                                  start,
    input logic                                  take,
    input logic                                  cfg_agc_enable,
    input logic             [        GAIN_W-1:0] cfg_agc_manual_gain,
    input logic                                  cond_gain_restore,
    input logic             [        GAIN_W-1:0] cond_gain_restore_value,
    input logic                                  cond_tuner_gain_valid,
    input logic                                  u_agc_update,
    input logic                                  u_agc_power_log_valid,
    input logic                                  u_agc_target_log_valid,
    input logic             [        GAIN_W-1:0] cond_tuner_gain,
    input logic signed      [BRANCH_LEVEL_W-1:0] cond_reg_level,
    input logic                                  cfg_dc_enable,
    input logic                                  cfg_iq_enable,
    input logic                                  loop_restore,
    input msh_cond_retain_t                      loop_restore_value,
    input msh_cond_retain_t                      cond_loop_state,
    input logic signed      [        DIFF_W-1:0] dc_i_s2_q,
    input logic signed      [        DIFF_W-1:0] dc_q_s2_q
);

  // holdoff and block of the AGC, in accepted samples
  localparam int AGC_SAMPLES_PER_UPDATE = 32 + 256;
  localparam logic [COND_DC_STAGE_W-1:0] DC_LAST_STAGE = 6;
  // I/Q correction range in Q.16: gain from 1/2 to 2, phase within 1/2
  localparam logic signed [COND_IQ_W-1:0] IQ_GAIN_MIN = COND_IQ_W'(1 << 15);
  localparam logic signed [COND_IQ_W-1:0] IQ_GAIN_MAX = COND_IQ_W'((1 << 17) - 1);
  localparam logic signed [COND_IQ_W-1:0] IQ_PHASE_MAX = COND_IQ_W'(1 << 15);
  // retained DC estimate in 2^-7 of the data LSB, rounded half up to the LSB
  localparam int DC_RETAIN_FRAC = 7;
  localparam logic signed [COND_DC_W:0] DC_RETAIN_HALF = (COND_DC_W + 1)'(1 << (DC_RETAIN_FRAC - 1));

  logic [9:0] samples_since_change_q;
  msh_cond_retain_t restore_value_q;
  logic gain_restore;
  logic dc_restore_in_range;
  logic iq_restore_in_range;
  logic dc_state_restored;
  logic iq_state_restored;
  logic signed [DIFF_W-1:0] dc_i_restored_estimate;
  logic signed [DIFF_W-1:0] dc_q_restored_estimate;

  assign gain_restore = enable && cond_gain_restore;

  // Samples taken since the last update, restore, start or manual clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_since_change_q <= '0;
    end else if (u_agc_update || gain_restore || !cfg_agc_enable) begin
      samples_since_change_q <= '0;
    end else if (start) begin
      samples_since_change_q <= 10'(take);
    end else if (take && samples_since_change_q != '1) begin
      samples_since_change_q <= samples_since_change_q + 1'b1;
    end
  end

  // A branch that is off takes nothing and keeps its word
  a_off_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !take);
  a_off_holds_word :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> $stable(
      cond_tuner_gain
  ) && $stable(
      cond_tuner_gain_valid
  ));

  // Manual gain
  a_gain_follows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      cond_tuner_gain_valid && enable
  ) && !$past(
      cfg_agc_enable
  ) |-> cond_tuner_gain == $past(
      cfg_agc_manual_gain
  ));

  // Gain word valid from the second enabled clock after reset, and kept
  a_gain_valid_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cond_tuner_gain_valid && enable |=> cond_tuner_gain_valid);
  a_gain_valid_kept :
  assert property (@(posedge clk) disable iff (!rst_n) cond_tuner_gain_valid |=> cond_tuner_gain_valid);

  // Loop updates: a restore loads its word, a start the manual word, and the word moves only by
  // an update, a restore or a start
  a_restore_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      cond_tuner_gain_valid && cfg_agc_enable && gain_restore |=>
      cond_tuner_gain == $past(
      cond_gain_restore_value
  ));
  a_start_loads_manual :
  assert property (@(posedge clk) disable iff (!rst_n)
      cond_tuner_gain_valid && cfg_agc_enable && start && !gain_restore |=>
      cond_tuner_gain == $past(
      cfg_agc_manual_gain
  ));
  a_auto_word_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      cond_tuner_gain_valid && cfg_agc_enable && !u_agc_update && !gain_restore && !start |=>
      $stable(
      cond_tuner_gain
  ));

  // At most one update per holdoff and block
  a_update_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_agc_update |-> samples_since_change_q >= 10'(AGC_SAMPLES_PER_UPDATE));

  // Both logarithms meet
  a_log_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_agc_power_log_valid == u_agc_target_log_valid);

  // The level moves only at an update, and a start clears it
  a_level_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !u_agc_update && !start |=> $stable(
      cond_reg_level
  ));
  a_level_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> cond_reg_level == '0);

  // A restore or start of an enabled loop shows its state in the next clock, values in range
  assign dc_restore_in_range = loop_restore_value.dc_stage <= DC_LAST_STAGE;
  assign iq_restore_in_range = loop_restore_value.iq_gain >= IQ_GAIN_MIN &&
      loop_restore_value.iq_gain <= IQ_GAIN_MAX &&
      loop_restore_value.iq_phase >= -IQ_PHASE_MAX &&
      loop_restore_value.iq_phase <= IQ_PHASE_MAX;
  assign dc_state_restored = cond_loop_state.dc_i == restore_value_q.dc_i &&
      cond_loop_state.dc_q == restore_value_q.dc_q &&
      cond_loop_state.dc_stage == restore_value_q.dc_stage;
  assign iq_state_restored = cond_loop_state.iq_gain == restore_value_q.iq_gain &&
      cond_loop_state.iq_phase == restore_value_q.iq_phase;

  always_ff @(posedge clk) begin
    if (loop_restore) restore_value_q <= loop_restore_value;
  end

  a_restore_dc :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_restore && cfg_dc_enable && dc_restore_in_range |=> dc_state_restored);
  // The estimate in force for the first sample after a restore is the retained one, rounded
  assign dc_i_restored_estimate = DIFF_W'(((COND_DC_W + 1)'(loop_restore_value.dc_i)
      + DC_RETAIN_HALF) >>> DC_RETAIN_FRAC);
  assign dc_q_restored_estimate = DIFF_W'(((COND_DC_W + 1)'(loop_restore_value.dc_q)
      + DC_RETAIN_HALF) >>> DC_RETAIN_FRAC);

  a_restore_dc_estimate :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_restore && cfg_dc_enable |=>
      dc_i_s2_q == $past(
      dc_i_restored_estimate
  ) && dc_q_s2_q == $past(
      dc_q_restored_estimate
  ));
  a_restore_iq :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_restore && cfg_iq_enable && iq_restore_in_range |=> iq_state_restored);

endmodule

bind msh_input_cond_branch msh_input_cond_branch_chk #(
    .DIFF_W(DIFF_W)
) u_msh_input_cond_branch_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .enable                 (enable),
    .start                  (start),
    .take                   (take),
    .cfg_agc_enable         (cfg.agc_enable),
    .cfg_agc_manual_gain    (cfg.agc_manual_gain),
    .cond_gain_restore      (cond_gain_restore),
    .cond_gain_restore_value(cond_gain_restore_value),
    .cond_tuner_gain_valid  (cond_tuner_gain_valid),
    .u_agc_update           (u_agc.update),
    .u_agc_power_log_valid  (u_agc.power_log_valid),
    .u_agc_target_log_valid (u_agc.target_log_valid),
    .cond_tuner_gain        (cond_tuner_gain),
    .cond_reg_level         (cond_reg_level),
    .cfg_dc_enable          (cfg.dc_enable),
    .cfg_iq_enable          (cfg.iq_enable),
    .loop_restore           (loop_restore),
    .loop_restore_value     (loop_restore_value),
    .cond_loop_state        (cond_loop_state),
    .dc_i_s2_q              (dc_i_s2_q),
    .dc_q_s2_q              (dc_q_s2_q)
);
