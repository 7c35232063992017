// TPS decoder. The differential stage turns the TPS carriers of each tracked symbol into one bit,
// and the decode stage finds the frame in those bits, assembles and checks the TPS word and keeps
// the frame position. The decoder runs from the acquisition-complete pulse, optionally seeded with
// the TPS carriers and the differential bit of the last search symbol, or from a warm wake, where
// it takes back the word, lock and frame offset it had before sleep. In the two-branch build the
// differential products of the branches in service are summed before the bit is taken.

module msh_tps
  import msh_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  msh_mode_e                              track_all_mode,
    // carrier stream
    input  msh_carrier_t      [      ANTENNAS-1:0] seq_all_carrier,
    // the one-branch build always captures and is always in service
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_branch_mask_t                       seq_all_branch_valid,
    input  msh_branch_state_t [      ANTENNAS-1:0] track_all_branch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   seq_all_valid,
    input  logic                                   seq_all_search,
    input  msh_sym_tag_t                           seq_all_tag,
    input  logic                                   seq_all_sym_start,
    input  logic                                   seq_all_sym_end,
    // tracking
    input  logic                                   track_tps_start,
    input  logic                                   track_tps_seed_valid,
    input  msh_carrier_t      [      ANTENNAS-1:0] track_tps_seed_carrier,
    input  logic                                   track_tps_seed_bit,
    // warm wake
    input  logic                                   pwr_tps_resume,
    input  logic              [      TPS_BITS-1:0] pwr_tps_word,
    input  logic                                   pwr_tps_lock,
    input  logic              [     SYM_CNT_W-1:0] pwr_tps_frame_offset,
    output logic                                   tps_track_lock,
    output logic                                   tps_track_sync_loss,
    // carrier sequencer
    output logic                                   tps_seq_frame_valid,
    output logic              [     SYM_CNT_W-1:0] tps_seq_frame_offset,
    // register file
    output logic              [      TPS_BITS-1:0] tps_reg_word,
    output logic              [SYM_IN_FRAME_W-1:0] tps_reg_sym_in_frame,
    output logic              [       FRAME_W-1:0] tps_reg_frame,
    output logic                                   tps_reg_lock,
    output logic                                   tps_reg_lock_event,
    output logic                                   tps_reg_syndrome,
    output logic                                   tps_reg_change
);

  localparam int PARITY_BITS = 14;
  localparam int FFT_LOG2_W = $clog2(MAX_FFT_LOG2 + 1);

  logic             [FFT_LOG2_W-1:0] fft_log2_q;
  logic                              diff_decode_valid;
  logic                              diff_decode_ok;
  logic                              diff_decode_bit;
  logic             [ SYM_CNT_W-1:0] diff_decode_count;
  logic                              lock;
  logic                              diff_restart;
  msh_branch_mask_t                  branch_valid;
  msh_branch_mask_t                  branch_service;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_log2_q <= FFT_LOG2_W'(MAX_FFT_LOG2);
    end else if (seq_all_sym_start) begin
      fft_log2_q <= FFT_LOG2_W'(fft_log2(track_all_mode));
    end
  end

  // Branches in the sum
  if (ANTENNAS == 1) begin : g_one_branch
    assign branch_valid   = '1;
    assign branch_service = '1;
  end else begin : g_branches
    assign branch_valid = seq_all_branch_valid;
    for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_service
      assign branch_service[branch] = (track_all_branch[branch].state == BRANCH_IN_SERVICE);
    end
  end

  // Neither start nor wake has a previous symbol
  assign diff_restart = track_tps_start || pwr_tps_resume;

  msh_tps_diff #(
      .FFT_LOG2_W(FFT_LOG2_W)
  ) u_diff (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tps_diff_restart      (diff_restart),
      .tps_diff_fft_log2     (fft_log2_q),
      .seq_all_carrier       (seq_all_carrier),
      .seq_all_branch_valid  (branch_valid),
      .seq_all_valid         (seq_all_valid),
      .seq_all_search        (seq_all_search),
      .seq_all_tag           (seq_all_tag),
      .seq_all_sym_start     (seq_all_sym_start),
      .seq_all_sym_end       (seq_all_sym_end),
      .track_tps_seed_valid  (track_tps_seed_valid),
      .track_tps_seed_carrier(track_tps_seed_carrier),
      .track_tps_seed_bit    (track_tps_seed_bit),
      .track_tps_service     (branch_service),
      .diff_decode_valid     (diff_decode_valid),
      .diff_decode_ok        (diff_decode_ok),
      .diff_decode_bit       (diff_decode_bit),
      .diff_decode_count     (diff_decode_count)
  );

  msh_tps_decode #(
      .PARITY_BITS(PARITY_BITS),
      .LOSS_W     ($bits(cfg.tps_loss_count))
  ) u_decode (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tps_decode_restart     (track_tps_start),
      .pwr_tps_resume         (pwr_tps_resume),
      .pwr_tps_word           (pwr_tps_word),
      .pwr_tps_lock           (pwr_tps_lock),
      .pwr_tps_frame_offset   (pwr_tps_frame_offset),
      .cfg_tps_parity_poly    (cfg.tps_parity_poly[PARITY_BITS-1:0]),
      .cfg_tps_loss_count     (cfg.tps_loss_count),
      .diff_decode_valid      (diff_decode_valid),
      .diff_decode_ok         (diff_decode_ok),
      .diff_decode_bit        (diff_decode_bit),
      .diff_decode_count      (diff_decode_count),
      .decode_tps_lock        (lock),
      .decode_tps_sync_loss   (tps_track_sync_loss),
      .decode_tps_frame_valid (tps_seq_frame_valid),
      .decode_tps_frame_offset(tps_seq_frame_offset),
      .decode_tps_word        (tps_reg_word),
      .decode_tps_sym_in_frame(tps_reg_sym_in_frame),
      .decode_tps_frame       (tps_reg_frame),
      .decode_tps_lock_event  (tps_reg_lock_event),
      .decode_tps_syndrome    (tps_reg_syndrome),
      .decode_tps_change      (tps_reg_change)
  );

  assign tps_track_lock = lock;
  assign tps_reg_lock   = lock;

endmodule
