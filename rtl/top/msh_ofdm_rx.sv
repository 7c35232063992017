// Mahasimha-OFDM inner receiver. The ADC stream is conditioned, resampled to the elementary rate,
// framed into FFT windows and transformed; the carrier side then tracks, estimates the channel and
// equalizes, and the result leaves on AXI4-Stream. We hold the core in reset while the receiver is
// stopped, soft-reset or asleep, and clock each unit group only while it has work and the power
// controller allows it. At a warm wake the core leaves reset with a one-clock warm start that
// loads the retained state into the tracking unit, the TPS decoder and the input conditioning.

module msh_ofdm_rx
  import msh_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // ADC and tuner
    input  logic signed [      ADC_W-1:0] adc_i,
    input  logic signed [      ADC_W-1:0] adc_q,
    input  logic                          adc_valid,
    output logic        [     GAIN_W-1:0] tuner_gain,
    output logic                          tuner_enable,
`ifdef MSH_ANTENNAS
    // Second branch
    input  logic signed [      ADC_W-1:0] adc1_i,
    input  logic signed [      ADC_W-1:0] adc1_q,
    output logic        [     GAIN_W-1:0] tuner1_gain,
    output logic                          tuner1_enable,
`endif
    // AXI4-Stream master
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic        [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic        [AXIS_USER_W-1:0] m_axis_tuser,
    output logic                          m_axis_tlast,
    // APB4 slave
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic        [ APB_ADDR_W-1:0] paddr,
    input  logic        [ APB_DATA_W-1:0] pwdata,
    input  logic        [            3:0] pstrb,
    input  logic        [            2:0] pprot,
    output logic                          pready,
    output logic        [ APB_DATA_W-1:0] prdata,
    output logic                          pslverr,
    output logic                          irq
);

  localparam int CE_SOURCE_W = (ANTENNAS > 1) ? $clog2(ANTENNAS) : 1;

  // Resets
  logic sys_rst_n;
  logic core_rst_n;
  logic core_rst_n_raw;

  // Register file
  msh_cfg_t cfg;
  msh_status_t reg_status;
  msh_event_t reg_events;
  logic reg_soft_reset;
  logic reg_sleep_request;
  logic reg_wake_request;
  msh_branch_mask_t reg_track_branch_enable;
  logic core_run_d;
  logic core_run_q;
  logic core_run_enable;
  logic core_stopped;

  // Group clocks
  logic clk_front;
  logic clk_acq;
  logic clk_fft;
  logic clk_carrier;
  logic clk_ft;
  logic front_enable;
  logic acq_enable;
  logic fft_group_enable;
  logic carrier_enable;
  logic ft_group_enable;

  // Branch clocks of the front end and the estimators
  logic [ANTENNAS-1:0] clk_branch_front;
  logic [ANTENNAS-1:0] clk_branch_ce;
  logic [ANTENNAS-1:0] clk_branch_fft;

  // Front end
  logic signed [ANTENNAS-1:0][ADC_W-1:0] adc_branch_i;
  logic signed [ANTENNAS-1:0][ADC_W-1:0] adc_branch_q;
  msh_branch_mask_t front_branch_enable;
  // read only in the two-branch build
  /* verilator lint_off UNUSEDSIGNAL */
  msh_branch_mask_t cond_pwr_branch_busy;
  msh_branch_mask_t rsmp_pwr_branch_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  msh_branch_mask_t tuner_branch_enable;
  msh_sample_t [ANTENNAS-1:0] cond_rsmp_sample;
  logic cond_rsmp_valid;
  logic [ANTENNAS-1:0][GAIN_W-1:0] cond_tuner_gain;
  logic cond_tuner_gain_valid;
  logic signed [ANTENNAS-1:0][BRANCH_LEVEL_W-1:0] cond_reg_level;
  logic [ANTENNAS-1:0][GAIN_W-1:0] tuner_gain_q;
  logic tuner_gain_enable;
  logic cond_reg_adc_drop;
  msh_cond_retain_t [ANTENNAS-1:0] cond_loop_state;
  msh_sample_t [ANTENNAS-1:0] rsmp_out_sample;
  logic rsmp_out_valid;
  logic [SAMPLE_CNT_W-1:0] rsmp_out_count;
  logic [PREFILTER_TAPS-1:0][COEF_W-1:0] map_rsmp_coef;

  // Acquisition
  logic acq_track_done;
  logic acq_track_fail;
  msh_acq_result_t acq_track_result;
  logic acq_pwr_busy;

  // Window
  logic win_ft_move_ack;
  logic win_fft_we;
  logic [FFT_ADDR_W-1:0] win_fft_addr;
  msh_fft_word_t [ANTENNAS-1:0] win_fft_data;
  logic win_all_boundary;
  msh_sym_tag_t win_all_tag;
  logic win_reg_move;
  logic win_reg_clamp;

  // FFT
  logic fft_seq_ready;
  msh_sym_tag_t fft_seq_tag;
  logic [ANTENNAS-1:0][BFP_EXP_W-1:0] fft_seq_exponent;
  logic seq_fft_rd;
  logic [FFT_ADDR_W-3:0] seq_fft_group;
  msh_fft_word_t [ANTENNAS-1:0][3:0] fft_seq_data;
  logic fft_seq_valid;
  logic seq_fft_done;
  logic fft_ft_ready;
  logic [WIN_POS_W-1:0] fft_ft_win_pos;
  msh_branch_mask_t fft_ft_branches;
  logic [ANTENNAS-1:0][BFP_EXP_W-1:0] fft_ft_exponent;
  msh_fft_word_t [ANTENNAS-1:0] fft_ft_data;
  logic fft_ft_valid;
  // Engine activity is only observed by the FFT testbench for its duty figure
  /* verilator lint_off UNUSEDSIGNAL */
  logic fft_engine_active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fft_pwr_busy;
  logic fft_reg_overrun;

  // Carrier sequencer
  logic [CP_MAP_ADDR_W-1:0] seq_map_cp_addr;
  logic [CAR_IDX_W-1:0] map_seq_cp_data;
  logic [TPS_MAP_ADDR_W-1:0] seq_map_tps_addr;
  logic [CAR_IDX_W-1:0] map_seq_tps_data;
  msh_carrier_t [ANTENNAS-1:0] seq_all_carrier;
  msh_branch_mask_t seq_all_branch_valid;
  logic seq_all_valid;
  logic seq_all_search;
  msh_sym_tag_t seq_all_tag;
  logic seq_all_sym_start;
  logic seq_all_sym_end;

  // Tracking
  logic track_acq_start;
  logic track_acq_warm_start;
  logic signed [WARM_GATE_W-1:0] track_acq_gate_first;
  logic signed [WARM_GATE_W-1:0] track_acq_gate_last;
  msh_acq_result_t track_acq_predicted;
  logic track_acq_abort;
  logic track_win_enable;
  logic track_fft_enable;
  logic track_ft_enable;
  logic track_win_load;
  logic [SAMPLE_CNT_W-1:0] track_win_start;
  logic track_win_count_load;
  logic [SYM_CNT_W-1:0] track_win_count;
  logic [WIN_POS_W-1:0] track_win_pos;
  logic track_tps_seed_valid;
  msh_carrier_t [ANTENNAS-1:0] track_tps_seed_carrier;
  logic track_reg_attempt;
  msh_branch_state_t [ANTENNAS-1:0] track_all_branch;
  msh_branch_mask_t track_seq_capture;
  msh_weight_t [ANTENNAS-1:0] track_seq_weights;
  msh_weight_t [ANTENNAS-1:0] track_seq_roots;
  msh_branch_mask_t track_acq_branches;
  msh_branch_mask_t track_ce_drop;
  msh_branch_retain_t track_pwr_branch;
  logic track_tps_seed_bit;
  logic core_warm_start;
  msh_mode_e track_win_mode;
  msh_guard_e track_win_guard;
  logic [CP_MAP_ADDR_W-1:0] track_map_cp_addr;
  logic [CAR_IDX_W-1:0] map_track_cp_data;
  msh_mode_e track_all_mode;
  msh_guard_e track_all_guard;
  msh_rx_state_e track_all_state;
  msh_mode_e track_fft_mode;
  msh_mode_e track_seq_mode;
  msh_guard_e track_seq_guard;
  logic track_seq_search;
  logic signed [INT_OFFSET_W-1:0] track_seq_offset;
  logic [1:0] track_seq_pilot_phase;
  logic signed [NCO_FREQ_W-1:0] track_cond_nco_freq;
  logic track_cond_nco_load;
  logic signed [RATE_W-1:0] track_rsmp_rate_corr;
  logic track_rsmp_rate_load;
  logic track_ce_invalidate;
  logic track_ce_phase_valid;
  logic signed [PHASE_W-1:0] track_ce_phase_step;
  logic signed [PHASE_W-1:0] track_ce_phase_slope;
  logic track_pwr_locked;
  logic [RATE_W-1:0] track_pwr_rate;
  msh_status_t track_reg_status;
  msh_event_t track_reg_events;

  // Channel estimator and equalizer
  logic [WIENER_ADDR_W-1:0] ce_map_wiener_addr;
  logic [COEF_W-1:0] map_ce_wiener_data;
  logic ce_fft_we;
  logic [FFT_ADDR_W-2:0] ce_fft_addr;
  msh_fft_word_t [ANTENNAS-1:0] ce_fft_data;
  logic ce_fft_done;
  logic ce_fft_cancel;
  logic [WIN_POS_W-1:0] ce_fft_win_pos;
  logic [ANTENNAS-1:0][WIENER_ADDR_W-1:0] ce_branch_wiener_addr;
  logic [ANTENNAS-1:0] ce_branch_fft_we;
  logic [ANTENNAS-1:0][FFT_ADDR_W-2:0] ce_branch_fft_addr;
  logic [ANTENNAS-1:0] ce_branch_fft_done;
  logic [ANTENNAS-1:0] ce_branch_fft_cancel;
  logic [ANTENNAS-1:0][WIN_POS_W-1:0] ce_branch_fft_win_pos;
  msh_sym_tag_t [ANTENNAS-1:0] ce_branch_fft_tag;
  msh_sym_tag_t ce_fft_tag;
  logic [CE_SOURCE_W-1:0] ce_source;
  msh_eq_in_t [ANTENNAS-1:0] ce_eq_data;
  logic [ANTENNAS-1:0] ce_eq_valid;
  msh_sym_tag_t [ANTENNAS-1:0] ce_eq_tag;
  logic [ANTENNAS-1:0] ce_eq_sym_start;
  logic [ANTENNAS-1:0] ce_eq_sym_end;
  logic [ANTENNAS-1:0] ce_pwr_busy;
  logic eq_reg_truncate;
  logic eq_pwr_busy;

  // TPS decoder
  // The TPS decoder finds its carriers by flag, so the list's second read port serves the
  // tracking unit's TPS seed
  logic [TPS_MAP_ADDR_W-1:0] track_map_tps_addr;
  logic [CAR_IDX_W-1:0] map_track_tps_data;
  logic tps_track_lock;
  logic tps_track_sync_loss;
  logic tps_seq_frame_valid;
  logic [SYM_CNT_W-1:0] tps_seq_frame_offset;
  logic [TPS_BITS-1:0] tps_reg_word;
  logic [SYM_IN_FRAME_W-1:0] tps_reg_sym_in_frame;
  logic [FRAME_W-1:0] tps_reg_frame;
  logic tps_reg_lock;
  logic tps_reg_lock_event;
  logic tps_reg_syndrome;
  logic tps_reg_change;
  logic track_tps_start;

  // Fine timing
  msh_move_t ft_win_move;
  logic ft_win_move_valid;
  logic ft_win_place;
  msh_ft_pkg::msh_place_t ft_win_place_move;
  logic ft_ce_invalidate;
  logic ft_ce_target_valid;
  logic [WIN_POS_W-1:0] ft_ce_target_pos;
  logic ft_fft_rd;
  logic [FFT_ADDR_W-2:0] ft_fft_addr;
  logic ft_fft_done;
  logic ft_pwr_busy;
  logic track_ft_warm;
  msh_ft_profile_t ft_pwr_profile;
  // Only some fine timing status fields are mapped to registers
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WIN_POS_W-1:0] ft_reg_first_path;
  msh_ft_pkg::msh_ft_status_t ft_reg_status;
  /* verilator lint_on UNUSEDSIGNAL */

  logic ce_invalidate;

  // Power controller
  msh_retain_t all_pwr_retain;
  logic pwr_win_stop;
  logic pwr_ce_invalidate;
  logic pwr_eq_flush;
  logic pwr_restore;
  logic pwr_front_enable;
  logic pwr_acq_enable_allow;
  logic pwr_fft_enable;
  logic pwr_carrier_enable;
  logic pwr_ft_enable;
  // Branch groups, read in the two-branch build only; the FFT lanes share the engine's group
  /* verilator lint_off UNUSEDSIGNAL */
  msh_branch_mask_t pwr_branch_front_enable;
  msh_branch_mask_t pwr_branch_fft_enable;
  msh_branch_mask_t pwr_branch_ce_enable;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pwr_core_hold;
  logic pwr_reg_asleep;
  logic pwr_reg_sleep_discard;
  logic pwr_reg_drain_timeout;
  logic pwr_reg_wake;
  msh_retain_t pwr_all_retain;
  msh_keeper_t pwr_keeper;
  logic pwr_track_warm_start;
  // The core reset at the wake starts acquisition, so only the bound checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  logic pwr_track_cold_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic win_stopped_q;
  logic win_stop_enable;
  logic win_halt;
  logic win_enable;
  logic win_move_valid;
  logic gain_restore_q;
  logic gain_restore_enable;
  logic warm_start_q;
  logic warm_start_enable;

  // Reset tree
  msh_reset_sync u_sys_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(sys_rst_n)
  );

  // A stopped or soft-reset receiver holds its core in reset. We keep the run sense, which resets
  // to 0, so synthesis needs no flip-flop with a set pin. The flop holds through the off-time,
  // when the core is held anyway, and takes CTRL again in the wake clock, so a stop written while
  // asleep only decides whether the wake goes on.
  assign core_run_d = cfg.run & ~reg_soft_reset;
  assign core_run_enable = ~pwr_reg_asleep & (core_run_q != core_run_d);

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      core_run_q <= 1'b0;
    end else if (core_run_enable) begin
      core_run_q <= core_run_d;
    end
  end

  assign core_stopped   = ~core_run_q;

  // So does an asleep one, from the first gated clock to the wake pulses
  assign core_rst_n_raw = sys_rst_n & core_run_q & ~pwr_core_hold;

  msh_reset_sync u_core_reset_sync (
      .clk      (clk),
      .rst_n_in (core_rst_n_raw),
      .rst_n_out(core_rst_n)
  );

  // Clock gate groups; a busy flag keeps its group on, whatever the power controller says
  assign front_enable = core_run_q & pwr_front_enable;
  // The acquisition unit drops acq_pwr_busy in the clock of its done or fail pulse, so the gate
  // stays on for that clock to end the pulse
  assign acq_enable = core_run_q & ((pwr_acq_enable_allow & (track_acq_start
      | track_acq_warm_start)) | acq_pwr_busy | acq_track_done | acq_track_fail);
  assign fft_group_enable = (core_run_q & pwr_fft_enable) | fft_pwr_busy;
  assign carrier_enable = (core_run_q & pwr_carrier_enable) | eq_pwr_busy | (|ce_pwr_busy);
  assign ft_group_enable = (core_run_q & pwr_ft_enable) | ft_pwr_busy;

  msh_clock_gate u_front_clock_gate (
      .clk        (clk),
      .enable     (front_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_front)
  );

  msh_clock_gate u_acq_clock_gate (
      .clk        (clk),
      .enable     (acq_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_acq)
  );

  msh_clock_gate u_fft_clock_gate (
      .clk        (clk),
      .enable     (fft_group_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_fft)
  );

  msh_clock_gate u_ft_clock_gate (
      .clk        (clk),
      .enable     (ft_group_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_ft)
  );

  msh_clock_gate u_carrier_clock_gate (
      .clk        (clk),
      .enable     (carrier_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_carrier)
  );

  // Each branch's front end has a group of its own in the two-branch build. The units keep a
  // branch busy for a few clocks after its enable falls, so its samples in flight drain.
  if (ANTENNAS > 1) begin : g_branch_front_clock
    for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
      logic front_branch_clock_enable;

      assign front_branch_clock_enable = front_enable & (pwr_branch_front_enable[branch]
          | cond_pwr_branch_busy[branch] | rsmp_pwr_branch_busy[branch]);

      msh_clock_gate u_front_branch_clock_gate (
          .clk        (clk),
          .enable     (front_branch_clock_enable),
          .test_enable(1'b0),
          .clk_gated  (clk_branch_front[branch])
      );
    end
  end else begin : g_front_branch_clock
    assign clk_branch_front = clk_front;
  end

  // Each estimator has a group of its own in the two-branch build; the one-branch build keeps it
  // in the carrier group
  if (ANTENNAS > 1) begin : g_branch_ce_clock
    for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
      logic ce_enable;

      assign ce_enable = (core_run_q & pwr_carrier_enable & pwr_branch_ce_enable[branch])
          | ce_pwr_busy[branch];

      msh_clock_gate u_ce_clock_gate (
          .clk        (clk),
          .enable     (ce_enable),
          .test_enable(1'b0),
          .clk_gated  (clk_branch_ce[branch])
      );
    end
  end else begin : g_carrier_ce_clock
    assign clk_branch_ce = clk_carrier;
  end

  // Each FFT lane has a group of its own in the two-branch build. The controller keeps a branch's
  // lane enable up until the FFT is idle, except for a branch that left, whose lane is discarded.
  if (ANTENNAS > 1) begin : g_branch_fft_clock
    for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_branch
      logic fft_lane_enable;

      assign fft_lane_enable = fft_group_enable & pwr_branch_fft_enable[branch];

      msh_clock_gate u_fft_lane_clock_gate (
          .clk        (clk),
          .enable     (fft_lane_enable),
          .test_enable(1'b0),
          .clk_gated  (clk_branch_fft[branch])
      );
    end
  end else begin : g_fft_lane_clock
    assign clk_branch_fft = clk_fft;
  end

  // Register file
  msh_regfile u_regfile (
      .clk                    (clk),
      .rst_n                  (sys_rst_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .pready                 (pready),
      .prdata                 (prdata),
      .pslverr                (pslverr),
      .sym_boundary           (win_all_boundary),
      .rx_stopped             (core_stopped),
      .track_reg_attempt      (track_reg_attempt),
      .cfg                    (cfg),
      .reg_track_branch_enable(reg_track_branch_enable),
      .soft_reset             (reg_soft_reset),
      .sleep_request          (reg_sleep_request),
      .wake_request           (reg_wake_request),
      .irq                    (irq),
      .status                 (reg_status),
      .events                 (reg_events),
      .seq_map_cp_addr        (seq_map_cp_addr),
      .map_seq_cp_data        (map_seq_cp_data),
      .track_map_cp_addr      (track_map_cp_addr),
      .map_track_cp_data      (map_track_cp_data),
      .seq_map_tps_addr       (seq_map_tps_addr),
      .map_seq_tps_data       (map_seq_tps_data),
      .track_map_tps_addr     (track_map_tps_addr),
      .map_track_tps_data     (map_track_tps_data),
      .ce_map_wiener_addr     (ce_map_wiener_addr),
      .map_ce_wiener_data     (map_ce_wiener_data),
      .map_rsmp_coef          (map_rsmp_coef)
  );

  // Power controller
  always_comb begin
    all_pwr_retain              = '0;
    all_pwr_retain.valid        = track_pwr_locked;
    all_pwr_retain.nco_freq     = track_reg_status.nco_freq;
    all_pwr_retain.rate_corr    = track_reg_status.rate_corr;
    all_pwr_retain.tuner_gain   = tuner_gain_q;
    all_pwr_retain.mode         = track_all_mode;
    all_pwr_retain.guard        = track_all_guard;
    all_pwr_retain.int_offset   = track_reg_status.int_offset;
    all_pwr_retain.pilot_phase  = track_reg_status.pilot_phase;
    all_pwr_retain.win_pos      = win_all_tag.win_pos;
    all_pwr_retain.tps_word     = tps_reg_word;
    all_pwr_retain.tps_lock     = tps_reg_lock;
    all_pwr_retain.frame_offset = tps_seq_frame_offset;
    all_pwr_retain.cond         = cond_loop_state;
    all_pwr_retain.ft_profile   = ft_pwr_profile;
    all_pwr_retain.branch       = track_pwr_branch;
  end

  msh_power_ctrl u_power_ctrl (
      .clk                    (clk),
      .rst_n                  (sys_rst_n),
      .cfg                    (cfg),
      .reg_pwr_sleep          (reg_sleep_request),
      .reg_pwr_wake           (reg_wake_request),
      .win_all_boundary       (win_all_boundary),
      .win_all_tag            (win_all_tag),
      .track_all_state        (track_all_state),
      .track_all_branch       (track_all_branch),
      .track_pwr_locked       (track_pwr_locked),
      .track_pwr_rate         (track_pwr_rate),
      .acq_pwr_busy           (acq_pwr_busy),
      .fft_pwr_busy           (fft_pwr_busy),
      .ce_pwr_busy            (ce_pwr_busy),
      .eq_pwr_busy            (eq_pwr_busy),
      .ft_pwr_busy            (ft_pwr_busy),
      .all_pwr_retain         (all_pwr_retain),
      .pwr_win_stop           (pwr_win_stop),
      .pwr_ce_invalidate      (pwr_ce_invalidate),
      .pwr_eq_flush           (pwr_eq_flush),
      .pwr_all_retain         (pwr_all_retain),
      .pwr_restore            (pwr_restore),
      .pwr_keeper             (pwr_keeper),
      .pwr_track_warm_start   (pwr_track_warm_start),
      .pwr_track_cold_start   (pwr_track_cold_start),
      .pwr_front_enable       (pwr_front_enable),
      .pwr_acq_enable_allow   (pwr_acq_enable_allow),
      .pwr_fft_enable         (pwr_fft_enable),
      .pwr_carrier_enable     (pwr_carrier_enable),
      .pwr_ft_enable          (pwr_ft_enable),
      .pwr_branch_front_enable(pwr_branch_front_enable),
      .pwr_branch_fft_enable  (pwr_branch_fft_enable),
      .pwr_branch_ce_enable   (pwr_branch_ce_enable),
      .pwr_core_hold          (pwr_core_hold),
      .tuner_enable           (tuner_branch_enable),
      .pwr_reg_asleep         (pwr_reg_asleep),
      .pwr_reg_sleep_discard  (pwr_reg_sleep_discard),
      .pwr_reg_drain_timeout  (pwr_reg_drain_timeout),
      .pwr_reg_wake           (pwr_reg_wake)
  );

  // The window ends on the first boundary it gives while the stop is high; the next window's
  // start is a guard interval away, so dropping its enable with that boundary loses nothing
  assign win_halt = win_stopped_q | (pwr_win_stop & win_all_boundary);
  assign win_stop_enable = win_stopped_q != (win_halt & pwr_win_stop);
  assign win_enable = track_win_enable & ~win_halt;

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      win_stopped_q <= 1'b0;
    end else if (win_stop_enable) begin
      win_stopped_q <= win_halt & pwr_win_stop;
    end
  end

  // The last window takes no move, so the stopped grid and the retained position are exactly what
  // the keeper and retention take. The stop rises the clock after a boundary, so a request held
  // by fine timing is masked only from a boundary on.
  assign win_move_valid = ft_win_move_valid & ~pwr_win_stop;

  // Gain and conditioning restore and warm start wait for the core's first clock out of reset,
  // three clocks after pwr_restore. A receiver stopped or soft-reset in the wake clock, or before
  // that first clock, drops them, so a later start is a cold one. The wake clock's run value is
  // the one the run flop takes there.
  assign gain_restore_enable = pwr_restore | (gain_restore_q & (core_rst_n | core_stopped));
  assign warm_start_enable = pwr_track_warm_start | (warm_start_q & (core_rst_n | core_stopped));

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      gain_restore_q <= 1'b0;
    end else if (gain_restore_enable) begin
      gain_restore_q <= pwr_restore & core_run_d;
    end
  end

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      warm_start_q <= 1'b0;
    end else if (warm_start_enable) begin
      warm_start_q <= pwr_track_warm_start & core_run_d;
    end
  end

  assign core_warm_start = warm_start_q & core_rst_n;

  // Status and events
  always_comb begin
    reg_status = track_reg_status;
    if (pwr_reg_asleep) reg_status.rx_state = RX_SLEEP;
    reg_status.tuner_gain = tuner_gain_q[0];
    reg_status.win_pos = win_all_tag.win_pos;
    // The lane of the first branch that is on, so one branch alone reads as in release 1.0
    reg_status.fft_exponent = fft_seq_exponent[0];
    for (int branch = ANTENNAS - 1; branch >= 0; branch--) begin
      if (track_all_branch[branch].state != BRANCH_OFF) begin
        reg_status.fft_exponent = fft_seq_exponent[branch];
      end
    end
    reg_status.tps_lock = tps_reg_lock;
    reg_status.tps_word = tps_reg_word;
    reg_status.sym_in_frame = tps_reg_sym_in_frame;
    reg_status.frame = tps_reg_frame;
    reg_status.asleep = pwr_reg_asleep;
    reg_status.ft_first_path = ft_reg_first_path;
    reg_status.ft_last_move = ft_reg_status.last_move;
    reg_status.ft_energy = ft_reg_status.energy_fraction;
    for (int branch = 0; branch < ANTENNAS; branch++) begin
      reg_status.branch[branch].gain  = tuner_gain_q[branch];
      reg_status.branch[branch].level = cond_reg_level[branch];
    end
  end

  always_comb begin
    reg_events = track_reg_events;
    reg_events.adc_drop = cond_reg_adc_drop;
    reg_events.window_move = win_reg_move;
    reg_events.move_clamp = win_reg_clamp | ft_reg_status.clamp_event;
    reg_events.fft_overrun = fft_reg_overrun;
    reg_events.tps_lock = tps_reg_lock_event;
    reg_events.tps_syndrome = tps_reg_syndrome;
    reg_events.tps_change = tps_reg_change;
    // Units in reset raise no event, whatever their gated flops hold before the first clock.
    // The equalizer's output stage and the power controller are on the hardware reset and close
    // the stream or sleep while the core is held, so their events pass. The equalizer's framer
    // part of the truncate event is a flop on the core reset and reads 0 then.
    if (!core_rst_n) reg_events = '0;
    reg_events.fifo_truncate = eq_reg_truncate;
    reg_events.sleep_discard = pwr_reg_sleep_discard;
    reg_events.drain_timeout = pwr_reg_drain_timeout;
    reg_events.wake = pwr_reg_wake;
  end

  // Front end
  assign adc_branch_i[0] = adc_i;
  assign adc_branch_q[0] = adc_q;
  assign tuner_enable = tuner_branch_enable[0];
`ifdef MSH_ANTENNAS
  if (ANTENNAS != 2) begin : g_antennas_check
    $error("MSH_ANTENNAS is given only by the two-branch build, as 2");
  end
  assign adc_branch_i[1] = adc1_i;
  assign adc_branch_q[1] = adc1_q;
  assign tuner1_enable = tuner_branch_enable[1];
  assign tuner1_gain = tuner_gain_q[1];
`endif

  // A branch that is off holds its front end; the one-branch build's front end always runs
  if (ANTENNAS > 1) begin : g_front_branches
    assign front_branch_enable = pwr_branch_front_enable;
  end else begin : g_front_single
    assign front_branch_enable = '1;
  end

  msh_input_cond u_input_cond (
      .clk                    (clk_front),
      .clk_branch             (clk_branch_front),
      .rst_n                  (core_rst_n),
      .adc_i                  (adc_branch_i),
      .adc_q                  (adc_branch_q),
      .adc_valid              (adc_valid),
      .pwr_branch_front_enable(front_branch_enable),
      .cfg                    (cfg),
      .track_cond_nco_freq    (track_cond_nco_freq),
      .track_cond_nco_load    (track_cond_nco_load),
      .cond_rsmp_sample       (cond_rsmp_sample),
      .cond_rsmp_valid        (cond_rsmp_valid),
      .cond_tuner_gain        (cond_tuner_gain),
      .cond_tuner_gain_valid  (cond_tuner_gain_valid),
      .cond_gain_restore      (gain_restore_q),
      .cond_gain_restore_value(pwr_all_retain.tuner_gain),
      .cond_loop_restore      (gain_restore_q),
      .cond_loop_restore_value(pwr_all_retain.cond),
      .cond_loop_state        (cond_loop_state),
      .cond_reg_level         (cond_reg_level),
      .cond_reg_adc_drop      (cond_reg_adc_drop),
      .cond_pwr_branch_busy   (cond_pwr_branch_busy)
  );

  // The gain word lives in the always-on domain: the programmed gain while the core is stopped,
  // the front end's word once it runs. The front end's clock is gated while stopped, so its
  // outputs mean nothing until its reset has been released.
  // A manual gain written while a stopped receiver sleeps is taken in the wake clock
  assign tuner_gain_enable = ~pwr_reg_asleep & (core_stopped
      ? (tuner_gain_q != {ANTENNAS{cfg.agc_manual_gain}}) : (core_rst_n & cond_tuner_gain_valid));

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      tuner_gain_q <= '0;
    end else if (tuner_gain_enable) begin
      tuner_gain_q <= core_stopped ? {ANTENNAS{cfg.agc_manual_gain}} : cond_tuner_gain;
    end
  end

  assign tuner_gain = tuner_gain_q[0];

  msh_resampler u_resampler (
      .clk                    (clk_front),
      .clk_branch             (clk_branch_front),
      .rst_n                  (core_rst_n),
      .cond_rsmp_sample       (cond_rsmp_sample),
      .cond_rsmp_valid        (cond_rsmp_valid),
      .pwr_branch_front_enable(front_branch_enable),
      .cfg                    (cfg),
      .map_rsmp_coef          (map_rsmp_coef),
      .track_rsmp_rate_corr   (track_rsmp_rate_corr),
      .track_rsmp_rate_load   (track_rsmp_rate_load),
      .rsmp_out_sample        (rsmp_out_sample),
      .rsmp_out_valid         (rsmp_out_valid),
      .rsmp_out_count         (rsmp_out_count),
      .rsmp_pwr_branch_busy   (rsmp_pwr_branch_busy)
  );

  // Acquisition
  msh_acquisition u_acquisition (
      .clk                 (clk_acq),
      .rst_n               (core_rst_n),
      .rsmp_out_sample     (rsmp_out_sample),
      .rsmp_out_valid      (rsmp_out_valid),
      .rsmp_out_count      (rsmp_out_count),
      .cfg                 (cfg),
      .track_acq_start     (track_acq_start),
      .track_acq_warm_start(track_acq_warm_start),
      .track_acq_gate_first(track_acq_gate_first),
      .track_acq_gate_last (track_acq_gate_last),
      .track_acq_predicted (track_acq_predicted),
      .track_acq_abort     (track_acq_abort),
      .track_acq_branches  (track_acq_branches),
      .acq_track_done      (acq_track_done),
      .acq_track_fail      (acq_track_fail),
      .acq_track_result    (acq_track_result),
      .acq_pwr_busy        (acq_pwr_busy)
  );

  // Symbol window and FFT
  msh_window u_window (
      .clk                 (clk_fft),
      .rst_n               (core_rst_n),
      .rsmp_out_sample     (rsmp_out_sample),
      .rsmp_out_valid      (rsmp_out_valid),
      .rsmp_out_count      (rsmp_out_count),
      .track_win_enable    (win_enable),
      .track_win_load      (track_win_load),
      .track_win_start     (track_win_start),
      .track_win_count_load(track_win_count_load),
      .track_win_count     (track_win_count),
      .track_win_pos       (track_win_pos),
      .track_win_mode      (track_win_mode),
      .track_win_guard     (track_win_guard),
      .cfg                 (cfg),
      .ft_win_move         (ft_win_move),
      .ft_win_move_valid   (win_move_valid),
      .ft_win_place        (ft_win_place),
      .ft_win_place_move   (ft_win_place_move),
      .win_ft_move_ack     (win_ft_move_ack),
      .win_fft_we          (win_fft_we),
      .win_fft_addr        (win_fft_addr),
      .win_fft_data        (win_fft_data),
      .win_all_boundary    (win_all_boundary),
      .win_all_tag         (win_all_tag),
      .win_reg_move        (win_reg_move),
      .win_reg_clamp       (win_reg_clamp)
  );

  msh_fft u_fft (
      .clk              (clk_fft),
      .clk_branch       (clk_branch_fft),
      .rst_n            (core_rst_n),
      .track_fft_mode   (track_fft_mode),
      .fft_enable       (track_fft_enable),
      .win_fft_we       (win_fft_we),
      .win_fft_addr     (win_fft_addr),
      .win_fft_data     (win_fft_data),
      .win_all_boundary (win_all_boundary),
      .win_all_tag      (win_all_tag),
      .fft_seq_ready    (fft_seq_ready),
      .fft_seq_tag      (fft_seq_tag),
      .fft_seq_exponent (fft_seq_exponent),
      .seq_fft_rd       (seq_fft_rd),
      .seq_fft_group    (seq_fft_group),
      .fft_seq_data     (fft_seq_data),
      .fft_seq_valid    (fft_seq_valid),
      .seq_fft_done     (seq_fft_done),
      .ce_fft_we        (ce_fft_we),
      .ce_fft_addr      (ce_fft_addr),
      .ce_fft_data      (ce_fft_data),
      .ce_fft_done      (ce_fft_done),
      .ce_fft_cancel    (ce_fft_cancel),
      .ce_fft_win_pos   (ce_fft_win_pos),
      .ce_fft_tag       (ce_fft_tag),
      .fft_ft_ready     (fft_ft_ready),
      .fft_ft_win_pos   (fft_ft_win_pos),
      .fft_ft_branches  (fft_ft_branches),
      .fft_ft_exponent  (fft_ft_exponent),
      .ft_fft_rd        (ft_fft_rd),
      .ft_fft_addr      (ft_fft_addr),
      .fft_ft_data      (fft_ft_data),
      .fft_ft_valid     (fft_ft_valid),
      .ft_fft_done      (ft_fft_done),
      .fft_pwr_busy     (fft_pwr_busy),
      .fft_engine_active(fft_engine_active),
      .fft_reg_overrun  (fft_reg_overrun)
  );

  // Carrier side
  msh_carrier_seq u_carrier_seq (
      .clk                  (clk_carrier),
      .rst_n                (core_rst_n),
      .cfg                  (cfg),
      .track_seq_mode       (track_seq_mode),
      .track_seq_guard      (track_seq_guard),
      .track_seq_search     (track_seq_search),
      .track_seq_capture    (track_seq_capture),
      .track_seq_weights    (track_seq_weights),
      .track_seq_roots      (track_seq_roots),
      .track_seq_offset     (track_seq_offset),
      .track_seq_pilot_phase(track_seq_pilot_phase),
      .tps_seq_frame_valid  (tps_seq_frame_valid),
      .tps_seq_frame_offset (tps_seq_frame_offset),
      .fft_seq_ready        (fft_seq_ready),
      .fft_seq_tag          (fft_seq_tag),
      .fft_seq_exponent     (fft_seq_exponent),
      .seq_fft_rd           (seq_fft_rd),
      .seq_fft_group        (seq_fft_group),
      .fft_seq_data         (fft_seq_data),
      .fft_seq_valid        (fft_seq_valid),
      .seq_fft_done         (seq_fft_done),
      .seq_map_cp_addr      (seq_map_cp_addr),
      .map_seq_cp_data      (map_seq_cp_data),
      .seq_map_tps_addr     (seq_map_tps_addr),
      .map_seq_tps_data     (map_seq_tps_data),
      .seq_all_carrier      (seq_all_carrier),
      .seq_all_branch_valid (seq_all_branch_valid),
      .seq_all_valid        (seq_all_valid),
      .seq_all_search       (seq_all_search),
      .seq_all_tag          (seq_all_tag),
      .seq_all_sym_start    (seq_all_sym_start),
      .seq_all_sym_end      (seq_all_sym_end)
  );

  msh_sync_track u_sync_track (
      .clk                    (clk_carrier),
      .rst_n                  (core_rst_n),
      .pwr_track_warm_start   (core_warm_start),
      .pwr_track_retain       (pwr_all_retain),
      .pwr_track_keeper       (pwr_keeper),
      .cfg                    (cfg),
      .acq_track_done         (acq_track_done),
      .acq_track_fail         (acq_track_fail),
      .acq_track_result       (acq_track_result),
      .track_acq_start        (track_acq_start),
      .track_acq_warm_start   (track_acq_warm_start),
      .track_acq_predicted    (track_acq_predicted),
      .track_acq_gate_first   (track_acq_gate_first),
      .track_acq_gate_last    (track_acq_gate_last),
      .track_acq_abort        (track_acq_abort),
      .seq_all_carrier        (seq_all_carrier),
      .seq_all_branch_valid   (seq_all_branch_valid),
      .seq_all_valid          (seq_all_valid),
      .seq_all_search         (seq_all_search),
      .seq_all_tag            (seq_all_tag),
      .seq_all_sym_start      (seq_all_sym_start),
      .seq_all_sym_end        (seq_all_sym_end),
      .win_all_boundary       (win_all_boundary),
      .win_all_tag            (win_all_tag),
      .track_win_enable       (track_win_enable),
      .track_win_load         (track_win_load),
      .track_win_start        (track_win_start),
      .track_win_count_load   (track_win_count_load),
      .track_win_count        (track_win_count),
      .track_win_pos          (track_win_pos),
      .track_win_mode         (track_win_mode),
      .track_win_guard        (track_win_guard),
      .tps_track_lock         (tps_track_lock),
      .tps_track_sync_loss    (tps_track_sync_loss),
      .track_tps_start        (track_tps_start),
      .track_tps_seed_valid   (track_tps_seed_valid),
      .track_tps_seed_carrier (track_tps_seed_carrier),
      .track_tps_seed_bit     (track_tps_seed_bit),
      .track_map_cp_addr      (track_map_cp_addr),
      .map_track_cp_data      (map_track_cp_data),
      .track_map_tps_addr     (track_map_tps_addr),
      .map_track_tps_data     (map_track_tps_data),
      .track_all_mode         (track_all_mode),
      .track_all_guard        (track_all_guard),
      .track_fft_mode         (track_fft_mode),
      .track_fft_enable       (track_fft_enable),
      .track_ft_enable        (track_ft_enable),
      .track_seq_mode         (track_seq_mode),
      .track_seq_guard        (track_seq_guard),
      .track_seq_search       (track_seq_search),
      .track_seq_offset       (track_seq_offset),
      .track_seq_pilot_phase  (track_seq_pilot_phase),
      .track_cond_nco_freq    (track_cond_nco_freq),
      .track_cond_nco_load    (track_cond_nco_load),
      .track_rsmp_rate_corr   (track_rsmp_rate_corr),
      .track_rsmp_rate_load   (track_rsmp_rate_load),
      .track_ce_invalidate    (track_ce_invalidate),
      .track_ce_phase_valid   (track_ce_phase_valid),
      .track_ce_phase_step    (track_ce_phase_step),
      .track_ce_phase_slope   (track_ce_phase_slope),
      .track_pwr_locked       (track_pwr_locked),
      .track_pwr_rate         (track_pwr_rate),
      .track_ft_warm          (track_ft_warm),
      .reg_track_branch_enable(reg_track_branch_enable),
      .track_reg_attempt      (track_reg_attempt),
      .track_all_branch       (track_all_branch),
      .track_seq_capture      (track_seq_capture),
      .track_seq_weights      (track_seq_weights),
      .track_seq_roots        (track_seq_roots),
      .track_acq_branches     (track_acq_branches),
      .track_ce_drop          (track_ce_drop),
      .track_pwr_branch       (track_pwr_branch),
      .track_all_state        (track_all_state),
      .track_reg_status       (track_reg_status),
      .track_reg_events       (track_reg_events)
  );

  // A lock loss, a failed warm path, a sleep entry, a large first sampling correction and the
  // window's placement all end the symbols in flight
  assign ce_invalidate = track_reg_events.lock_loss | track_reg_events.warm_fail | pwr_ce_invalidate
      | track_ce_invalidate | ft_ce_invalidate;

  // One estimator per branch. The instances that run sweep the Wiener map and load the IFFT in
  // lockstep, so the shared strobes come from the first busy one.
  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_chan_est
    msh_chan_est #(
        .BRANCH(branch)
    ) u_chan_est (
        .clk                 (clk_branch_ce[branch]),
        .rst_n               (core_rst_n),
        .cfg                 (cfg),
        .track_all_mode      (track_all_mode),
        .track_ce_phase_valid(track_ce_phase_valid),
        .track_ce_phase_step (track_ce_phase_step),
        .track_ce_phase_slope(track_ce_phase_slope),
        .ft_ce_target_valid  (ft_ce_target_valid),
        .ft_ce_target_pos    (ft_ce_target_pos),
        .seq_all_carrier     (seq_all_carrier[branch]),
        .seq_all_valid       (seq_all_valid),
        .seq_all_search      (seq_all_search),
        .seq_all_tag         (seq_all_tag),
        .seq_all_sym_start   (seq_all_sym_start),
        .seq_all_sym_end     (seq_all_sym_end),
        .seq_all_branch_valid(seq_all_branch_valid[branch]),
        .ce_map_wiener_addr  (ce_branch_wiener_addr[branch]),
        .map_ce_wiener_data  (map_ce_wiener_data),
        .ce_fft_we           (ce_branch_fft_we[branch]),
        .ce_fft_addr         (ce_branch_fft_addr[branch]),
        .ce_fft_data         (ce_fft_data[branch]),
        .ce_fft_done         (ce_branch_fft_done[branch]),
        .ce_fft_cancel       (ce_branch_fft_cancel[branch]),
        .ce_fft_win_pos      (ce_branch_fft_win_pos[branch]),
        .ce_fft_tag          (ce_branch_fft_tag[branch]),
        .ce_eq_data          (ce_eq_data[branch]),
        .ce_eq_valid         (ce_eq_valid[branch]),
        .ce_eq_tag           (ce_eq_tag[branch]),
        .ce_eq_sym_start     (ce_eq_sym_start[branch]),
        .ce_eq_sym_end       (ce_eq_sym_end[branch]),
        .ce_pwr_busy         (ce_pwr_busy[branch]),
        .ce_invalidate       (ce_invalidate),
        .track_ce_drop       (track_ce_drop[branch]),
        .pwr_ce_warm_start   (core_warm_start)
    );
  end

  always_comb begin
    ce_source = '0;
    for (int branch = ANTENNAS - 1; branch >= 0; branch--) begin
      if (ce_pwr_busy[branch]) ce_source = CE_SOURCE_W'(branch);
    end
  end

  assign ce_map_wiener_addr = ce_branch_wiener_addr[ce_source];
  assign ce_fft_we          = ce_branch_fft_we[ce_source];
  assign ce_fft_addr        = ce_branch_fft_addr[ce_source];
  assign ce_fft_done        = ce_branch_fft_done[ce_source];
  assign ce_fft_win_pos     = ce_branch_fft_win_pos[ce_source];
  assign ce_fft_tag         = ce_branch_fft_tag[ce_source];

  // An instance that cancels is busy for that clock alone. Any other busy instance runs the load
  // in lockstep and gives its done, so a cancel reaches the FFT only when no other is busy.
  assign ce_fft_cancel      = (|ce_branch_fft_cancel) && !(|(ce_pwr_busy & ~ce_branch_fft_cancel));

  msh_equalizer u_equalizer (
      .clk            (clk_carrier),
      .rst_n          (core_rst_n),
      .out_rst_n      (sys_rst_n),
      .soft_reset     (core_stopped),
      .pwr_eq_flush   (pwr_eq_flush),
      .cfg            (cfg),
      .ce_eq_tag      (ce_eq_tag),
      .ce_eq_data     (ce_eq_data),
      .ce_eq_valid    (ce_eq_valid),
      .ce_eq_sym_start(ce_eq_sym_start),
      .ce_eq_sym_end  (ce_eq_sym_end),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .eq_reg_truncate(eq_reg_truncate),
      .eq_pwr_busy    (eq_pwr_busy)
  );

  msh_tps u_tps (
      .clk                   (clk_carrier),
      .rst_n                 (core_rst_n),
      .cfg                   (cfg),
      .track_all_mode        (track_all_mode),
      .seq_all_carrier       (seq_all_carrier),
      .seq_all_branch_valid  (seq_all_branch_valid),
      .track_all_branch      (track_all_branch),
      .seq_all_valid         (seq_all_valid),
      .seq_all_search        (seq_all_search),
      .seq_all_tag           (seq_all_tag),
      .seq_all_sym_start     (seq_all_sym_start),
      .seq_all_sym_end       (seq_all_sym_end),
      .track_tps_start       (track_tps_start),
      .track_tps_seed_valid  (track_tps_seed_valid),
      .track_tps_seed_carrier(track_tps_seed_carrier),
      .track_tps_seed_bit    (track_tps_seed_bit),
      .pwr_tps_resume        (core_warm_start),
      .pwr_tps_word          (pwr_all_retain.tps_word),
      .pwr_tps_lock          (pwr_all_retain.tps_lock),
      .pwr_tps_frame_offset  (pwr_all_retain.frame_offset),
      .tps_track_lock        (tps_track_lock),
      .tps_track_sync_loss   (tps_track_sync_loss),
      .tps_seq_frame_valid   (tps_seq_frame_valid),
      .tps_seq_frame_offset  (tps_seq_frame_offset),
      .tps_reg_word          (tps_reg_word),
      .tps_reg_sym_in_frame  (tps_reg_sym_in_frame),
      .tps_reg_frame         (tps_reg_frame),
      .tps_reg_lock          (tps_reg_lock),
      .tps_reg_lock_event    (tps_reg_lock_event),
      .tps_reg_syndrome      (tps_reg_syndrome),
      .tps_reg_change        (tps_reg_change)
  );

  msh_fine_timing u_fine_timing (
      .clk               (clk_ft),
      .rst_n             (core_rst_n),
      .cfg               (cfg),
      .track_all_mode    (track_all_mode),
      .track_all_guard   (track_all_guard),
      .ft_enable         (track_ft_enable),
      .track_ft_warm     (track_ft_warm),
      .ce_fft_done       (ce_fft_done),
      .ce_invalidate     (ce_invalidate),
      .fft_ft_ready      (fft_ft_ready),
      .fft_ft_win_pos    (fft_ft_win_pos),
      .fft_ft_exponent   (fft_ft_exponent),
      .fft_ft_branches   (fft_ft_branches),
      .ft_fft_rd         (ft_fft_rd),
      .ft_fft_addr       (ft_fft_addr),
      .fft_ft_data       (fft_ft_data),
      .fft_ft_valid      (fft_ft_valid),
      .ft_fft_done       (ft_fft_done),
      .win_all_boundary  (win_all_boundary),
      .win_all_tag       (win_all_tag),
      .ft_win_move       (ft_win_move),
      .ft_win_move_valid (ft_win_move_valid),
      .ft_win_place      (ft_win_place),
      .ft_win_place_move (ft_win_place_move),
      .win_ft_move_ack   (win_ft_move_ack),
      .ft_ce_invalidate  (ft_ce_invalidate),
      .ft_ce_target_valid(ft_ce_target_valid),
      .ft_ce_target_pos  (ft_ce_target_pos),
      .ft_reg_first_path (ft_reg_first_path),
      .ft_reg_status     (ft_reg_status),
      .ft_pwr_profile    (ft_pwr_profile),
      .ft_pwr_busy       (ft_pwr_busy)
  );

endmodule
