// Receiver settings: staging copy, applied copy, and the control bits that act at once.
// APB writes land in the staging copy, and the whole copy moves to the applied copy at a symbol
// boundary, or on any clock while the receiver is stopped. A write in the applying clock is
// forwarded into that apply. Settings beyond the build are refused before they reach either copy.
// The branch mask has an applied copy of its own, which also takes the staging copy at the start
// of every cold acquisition attempt.
module msh_regfile_cfg
  import msh_pkg::*;
  import msh_regfile_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic             [APB_ADDR_W-1:0] apb_addr,
    input  logic             [APB_DATA_W-1:0] apb_wdata,
    input  logic             [           3:0] apb_strb,
    input  logic                              apb_write_commit,
    output logic                              decode_hit,
    output logic                              write_refused,
    output logic             [APB_DATA_W-1:0] read_data,
    input  logic                              sym_boundary,
    input  logic                              rx_stopped,
    input  logic                              track_reg_attempt,
    output msh_cfg_t                          cfg,
    output msh_branch_mask_t                  reg_track_branch_enable,
    output logic                              soft_reset,
    output logic                              sleep_request,
    output logic                              wake_request,
    output logic                              wiener_bank,
    output logic                              wiener_swap_pending
);

  localparam int MAX_MODE = MAX_FFT_LOG2 - 11;
  localparam int CARRIERS_2K = 1705;
  localparam int CARRIERS_4K = 3409;
  localparam int CARRIERS_8K = 6817;

  function automatic logic [CAR_IDX_W-1:0] carriers_reset(int count);
    return (count <= K_CAP) ? CAR_IDX_W'(count) : '0;
  endfunction

  function automatic msh_cfg_t cfg_reset();
    msh_cfg_t value;
    value = '0;
    value.mode_auto = 1'b1;
    value.guard_auto = 1'b1;
    value.carriers_2k = carriers_reset(CARRIERS_2K);
    value.carriers_4k = carriers_reset(CARRIERS_4K);
    value.carriers_8k = carriers_reset(CARRIERS_8K);
    value.prbs_poly = 16'h00A0;
    value.prbs_seed = 16'h07FF;
    value.pilot_boost = 16'h5555;
    value.dc_enable = 1'b1;
    value.iq_enable = 1'b1;
    value.agc_enable = 1'b1;
    value.agc_shift = 4'd1;
    value.agc_manual_gain = GAIN_W'(10'h200);
    value.agc_target = 16'h028F;
    value.rate_nominal = 32'h7000_0000;
    value.acq_mode_threshold = 16'h8000;
    value.acq_guard_threshold = 16'h8000;
    value.acq_timeout = 8'd16;
    value.search_span = 7'd64;
    value.search_ratio = 8'h30;
    value.search_retries = 4'd3;
    value.search_coherence = 8'hE0;
    value.carrier_kp_shift = 4'd4;
    value.carrier_ki_shift = 4'd4;
    value.sampling_kp_shift = 4'd3;
    value.sampling_ki_shift = 4'd2;
    value.lock_loss_count = 8'd8;
    value.move_bound = (MOVE_W - 1)'(16);
    value.ft_threshold = 16'h0400;
    value.ft_margin = SAMPLE_CNT_W'(8);
    value.csi_scale = 16'h0100;
    value.tps_parity_poly = 15'h0377;
    value.tps_loss_count = 8'd4;
    value.tuner_lead = 24'd64000;
    value.drain_timeout = 24'h01_0000;
    value.warm_start = 1'b1;
    value.branch_enable = msh_branch_mask_t'(1);
    value.settle = BRANCH_SETTLE_W'(8);
    value.noise_avg = BRANCH_NOISE_AVG_W'(3);
    value.snr_floor = BRANCH_SNR_FLOOR_W'(16'h0400);
    return value;
  endfunction

  function automatic logic list_beyond(logic [APB_DATA_W-1:0] word, int depth);
    logic [LIST_FIELD_W-1:0] base;
    logic [LIST_FIELD_W-1:0] length;
    base   = word[LIST_BASE_LSB+:LIST_FIELD_W];
    length = word[LIST_LENGTH_LSB+:LIST_FIELD_W];
    return (32'(base) >= depth) || ((32'(base) + 32'(length)) > depth);
  endfunction

  // A mode beyond the build is never selected, and its count keeps the limit K_CAP with 0 allowed
  function automatic logic carriers_refused(logic [CARRIERS_COUNT_W-1:0] count, msh_mode_e mode);
    if (int'(mode) > MAX_MODE) return 32'(count) > K_CAP;
    return count == '0 || 32'(count) > carriers_limit(int'(mode));
  endfunction

  // An empty mask, or a bit for a branch the build lacks
  function automatic logic branch_mask_refused(logic [BRANCH_ENABLE_ENABLE_W-1:0] mask);
    return (mask == '0) || ((32'(mask) >> ANTENNAS) != 0);
  endfunction

  localparam msh_cfg_t CFG_RESET = cfg_reset();
  localparam bit TWO_BRANCH = ANTENNAS > 1;

  msh_cfg_t                          stage_q;
  msh_cfg_t                          stage_d;
  msh_cfg_t                          stage_next;
  msh_cfg_t                          applied_q;
  logic                              stage_dirty_q;
  logic                              stage_write;
  logic                              apply_window;
  logic                              soft_reset_q;
  logic                              bank_q;
  logic                              swap_pending_q;
  logic                              swap_request;
  logic                              sleep_write;
  logic                              sleep_request_q;
  logic                              wake_request_q;
  logic             [APB_DATA_W-1:0] strobe_mask;
  logic             [APB_DATA_W-1:0] write_word;
  msh_branch_mask_t                  branch_applied_q;
  logic                              branch_apply;

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{apb_strb[b]}};
  end

  // readback of the staging copy
  always_comb begin
    read_data  = '0;
    decode_hit = 1'b1;
    case (apb_addr)
      REG_CTRL: begin
        read_data[CTRL_RUN_LSB] = stage_q.run;
        read_data[CTRL_SOFT_RESET_LSB] = soft_reset_q;
        read_data[CTRL_WIENER_SWAP_LSB] = swap_pending_q;
        read_data[CTRL_WIENER_BANK_LSB] = bank_q;
      end
      REG_MODE: begin
        read_data[MODE_BANDWIDTH_LSB+:$bits(msh_bandwidth_e)] = stage_q.bandwidth;
        read_data[MODE_MODE_AUTO_LSB] = stage_q.mode_auto;
        read_data[MODE_MODE_LSB+:$bits(msh_mode_e)] = stage_q.mode;
        read_data[MODE_GUARD_AUTO_LSB] = stage_q.guard_auto;
        read_data[MODE_GUARD_LSB+:$bits(msh_guard_e)] = stage_q.guard;
      end
      REG_CARRIERS_2K:   read_data[CARRIERS_COUNT_LSB+:CAR_IDX_W] = stage_q.carriers_2k;
      REG_CARRIERS_4K:   read_data[CARRIERS_COUNT_LSB+:CAR_IDX_W] = stage_q.carriers_4k;
      REG_CARRIERS_8K:   read_data[CARRIERS_COUNT_LSB+:CAR_IDX_W] = stage_q.carriers_8k;
      REG_CP_LIST_2K: begin
        read_data[LIST_BASE_LSB+:CP_MAP_ADDR_W]     = stage_q.cp_base_2k;
        read_data[LIST_LENGTH_LSB+:CP_MAP_ADDR_W+1] = stage_q.cp_len_2k;
      end
      REG_CP_LIST_4K: begin
        read_data[LIST_BASE_LSB+:CP_MAP_ADDR_W]     = stage_q.cp_base_4k;
        read_data[LIST_LENGTH_LSB+:CP_MAP_ADDR_W+1] = stage_q.cp_len_4k;
      end
      REG_CP_LIST_8K: begin
        read_data[LIST_BASE_LSB+:CP_MAP_ADDR_W]     = stage_q.cp_base_8k;
        read_data[LIST_LENGTH_LSB+:CP_MAP_ADDR_W+1] = stage_q.cp_len_8k;
      end
      REG_TPS_LIST_2K: begin
        read_data[LIST_BASE_LSB+:TPS_MAP_ADDR_W]     = stage_q.tps_base_2k;
        read_data[LIST_LENGTH_LSB+:TPS_MAP_ADDR_W+1] = stage_q.tps_len_2k;
      end
      REG_TPS_LIST_4K: begin
        read_data[LIST_BASE_LSB+:TPS_MAP_ADDR_W]     = stage_q.tps_base_4k;
        read_data[LIST_LENGTH_LSB+:TPS_MAP_ADDR_W+1] = stage_q.tps_len_4k;
      end
      REG_TPS_LIST_8K: begin
        read_data[LIST_BASE_LSB+:TPS_MAP_ADDR_W]     = stage_q.tps_base_8k;
        read_data[LIST_LENGTH_LSB+:TPS_MAP_ADDR_W+1] = stage_q.tps_len_8k;
      end
      REG_PRBS: begin
        read_data[PRBS_POLY_LSB+:$bits(stage_q.prbs_poly)] = stage_q.prbs_poly;
        read_data[PRBS_SEED_LSB+:$bits(stage_q.prbs_seed)] = stage_q.prbs_seed;
      end
      REG_PILOT_BOOST:   read_data = APB_DATA_W'(stage_q.pilot_boost);
      REG_COND: begin
        read_data[COND_DC_ENABLE_LSB] = stage_q.dc_enable;
        read_data[COND_IQ_ENABLE_LSB] = stage_q.iq_enable;
        read_data[COND_AGC_ENABLE_LSB] = stage_q.agc_enable;
        read_data[COND_AGC_SHIFT_LSB+:$bits(stage_q.agc_shift)] = stage_q.agc_shift;
        read_data[COND_AGC_MANUAL_GAIN_LSB+:GAIN_W] = stage_q.agc_manual_gain;
      end
      REG_AGC_TARGET:    read_data = APB_DATA_W'(stage_q.agc_target);
      REG_NCO_OFFSET:    read_data[NCO_FREQ_W-1:0] = stage_q.nco_offset;
      REG_RATE_NOMINAL:  read_data = stage_q.rate_nominal;
      REG_ACQ: begin
        read_data[ACQ_MODE_THRESHOLD_LSB+:$bits(stage_q.acq_mode_threshold)] =
            stage_q.acq_mode_threshold;
        read_data[ACQ_GUARD_THRESHOLD_LSB+:$bits(stage_q.acq_guard_threshold)] =
            stage_q.acq_guard_threshold;
      end
      REG_ACQ_TIMEOUT:   read_data = APB_DATA_W'(stage_q.acq_timeout);
      REG_SEARCH: begin
        read_data[SEARCH_SPAN_LSB+:$bits(stage_q.search_span)] = stage_q.search_span;
        read_data[SEARCH_RATIO_LSB+:$bits(stage_q.search_ratio)] = stage_q.search_ratio;
        read_data[SEARCH_RETRIES_LSB+:$bits(stage_q.search_retries)] = stage_q.search_retries;
        read_data[SEARCH_COHERENCE_LSB+:$bits(stage_q.search_coherence)] = stage_q.search_coherence;
      end
      REG_LOOPS: begin
        read_data[LOOPS_CARRIER_KP_SHIFT_LSB+:$bits(stage_q.carrier_kp_shift)] =
            stage_q.carrier_kp_shift;
        read_data[LOOPS_CARRIER_KI_SHIFT_LSB+:$bits(stage_q.carrier_ki_shift)] =
            stage_q.carrier_ki_shift;
        read_data[LOOPS_SAMPLING_KP_SHIFT_LSB+:$bits(stage_q.sampling_kp_shift)] =
            stage_q.sampling_kp_shift;
        read_data[LOOPS_SAMPLING_KI_SHIFT_LSB+:$bits(stage_q.sampling_ki_shift)] =
            stage_q.sampling_ki_shift;
        read_data[LOOPS_LOCK_LOSS_COUNT_LSB+:$bits(stage_q.lock_loss_count)] =
            stage_q.lock_loss_count;
      end
      REG_FINE_TIMING: begin
        read_data[FINE_TIMING_MOVE_BOUND_LSB+:MOVE_W-1] = stage_q.move_bound;
        read_data[FINE_TIMING_THRESHOLD_LSB+:$bits(stage_q.ft_threshold)] = stage_q.ft_threshold;
      end
      REG_FT_MARGIN:     read_data = APB_DATA_W'(stage_q.ft_margin);
      REG_EQUALIZER: begin
        read_data[EQUALIZER_FREQ_INTERP_LSB+:$bits(msh_freq_interp_e)] = stage_q.freq_interp;
        read_data[EQUALIZER_CSI_SCALE_LSB+:$bits(stage_q.csi_scale)]   = stage_q.csi_scale;
      end
      REG_TPS: begin
        read_data[TPS_PARITY_POLY_LSB+:TPS_PARITY_POLY_W] =
            stage_q.tps_parity_poly[TPS_PARITY_POLY_W-1:0];
        read_data[TPS_LOSS_COUNT_LSB+:$bits(stage_q.tps_loss_count)] = stage_q.tps_loss_count;
      end
      REG_WAKE_TIME:     read_data = stage_q.wake_time;
      REG_TUNER_LEAD:    read_data = APB_DATA_W'(stage_q.tuner_lead);
      REG_DRAIN_TIMEOUT: read_data = APB_DATA_W'(stage_q.drain_timeout);
      REG_SLEEP:         read_data[SLEEP_WARM_START_LSB] = stage_q.warm_start;
      REG_BRANCH_ENABLE: read_data[BRANCH_ENABLE_ENABLE_LSB+:ANTENNAS] = stage_q.branch_enable;
      REG_DIVERSITY: begin
        if (TWO_BRANCH) begin
          read_data[DIVERSITY_SETTLE_LSB+:BRANCH_SETTLE_W] = stage_q.settle;
          read_data[DIVERSITY_NOISE_AVG_LSB+:BRANCH_NOISE_AVG_W] = stage_q.noise_avg;
          read_data[DIVERSITY_SNR_FLOOR_LSB+:BRANCH_SNR_FLOOR_W] = stage_q.snr_floor;
        end else begin
          decode_hit = 1'b0;
        end
      end
      default:           decode_hit = 1'b0;
    endcase
  end

  assign write_word = (read_data & ~strobe_mask) | (apb_wdata & strobe_mask);

  // new staging copy and build checks
  always_comb begin
    stage_d = stage_q;
    write_refused = 1'b0;
    case (apb_addr)
      REG_CTRL: stage_d.run = write_word[CTRL_RUN_LSB];
      REG_MODE: begin
        stage_d.bandwidth =
            msh_bandwidth_e'(write_word[MODE_BANDWIDTH_LSB+:$bits(msh_bandwidth_e)]);
        stage_d.mode_auto = write_word[MODE_MODE_AUTO_LSB];
        stage_d.mode = msh_mode_e'(write_word[MODE_MODE_LSB+:$bits(msh_mode_e)]);
        stage_d.guard_auto = write_word[MODE_GUARD_AUTO_LSB];
        stage_d.guard = msh_guard_e'(write_word[MODE_GUARD_LSB+:$bits(msh_guard_e)]);
        write_refused = 32'(write_word[MODE_MODE_LSB+:$bits(msh_mode_e)]) > MAX_MODE;
      end
      REG_CARRIERS_2K: begin
        stage_d.carriers_2k = write_word[CARRIERS_COUNT_LSB+:CAR_IDX_W];
        write_refused = carriers_refused(write_word[CARRIERS_COUNT_LSB+:CARRIERS_COUNT_W], MODE_2K);
      end
      REG_CARRIERS_4K: begin
        stage_d.carriers_4k = write_word[CARRIERS_COUNT_LSB+:CAR_IDX_W];
        write_refused = carriers_refused(write_word[CARRIERS_COUNT_LSB+:CARRIERS_COUNT_W], MODE_4K);
      end
      REG_CARRIERS_8K: begin
        stage_d.carriers_8k = write_word[CARRIERS_COUNT_LSB+:CAR_IDX_W];
        write_refused = carriers_refused(write_word[CARRIERS_COUNT_LSB+:CARRIERS_COUNT_W], MODE_8K);
      end
      REG_CP_LIST_2K: begin
        stage_d.cp_base_2k = write_word[LIST_BASE_LSB+:CP_MAP_ADDR_W];
        stage_d.cp_len_2k = write_word[LIST_LENGTH_LSB+:CP_MAP_ADDR_W+1];
        write_refused = list_beyond(write_word, CP_MAP_DEPTH);
      end
      REG_CP_LIST_4K: begin
        stage_d.cp_base_4k = write_word[LIST_BASE_LSB+:CP_MAP_ADDR_W];
        stage_d.cp_len_4k = write_word[LIST_LENGTH_LSB+:CP_MAP_ADDR_W+1];
        write_refused = list_beyond(write_word, CP_MAP_DEPTH);
      end
      REG_CP_LIST_8K: begin
        stage_d.cp_base_8k = write_word[LIST_BASE_LSB+:CP_MAP_ADDR_W];
        stage_d.cp_len_8k = write_word[LIST_LENGTH_LSB+:CP_MAP_ADDR_W+1];
        write_refused = list_beyond(write_word, CP_MAP_DEPTH);
      end
      REG_TPS_LIST_2K: begin
        stage_d.tps_base_2k = write_word[LIST_BASE_LSB+:TPS_MAP_ADDR_W];
        stage_d.tps_len_2k = write_word[LIST_LENGTH_LSB+:TPS_MAP_ADDR_W+1];
        write_refused = list_beyond(write_word, TPS_MAP_DEPTH);
      end
      REG_TPS_LIST_4K: begin
        stage_d.tps_base_4k = write_word[LIST_BASE_LSB+:TPS_MAP_ADDR_W];
        stage_d.tps_len_4k = write_word[LIST_LENGTH_LSB+:TPS_MAP_ADDR_W+1];
        write_refused = list_beyond(write_word, TPS_MAP_DEPTH);
      end
      REG_TPS_LIST_8K: begin
        stage_d.tps_base_8k = write_word[LIST_BASE_LSB+:TPS_MAP_ADDR_W];
        stage_d.tps_len_8k = write_word[LIST_LENGTH_LSB+:TPS_MAP_ADDR_W+1];
        write_refused = list_beyond(write_word, TPS_MAP_DEPTH);
      end
      REG_PRBS: begin
        stage_d.prbs_poly = write_word[PRBS_POLY_LSB+:$bits(stage_q.prbs_poly)];
        stage_d.prbs_seed = write_word[PRBS_SEED_LSB+:$bits(stage_q.prbs_seed)];
      end
      REG_PILOT_BOOST: stage_d.pilot_boost = write_word[$bits(stage_q.pilot_boost)-1:0];
      REG_COND: begin
        stage_d.dc_enable = write_word[COND_DC_ENABLE_LSB];
        stage_d.iq_enable = write_word[COND_IQ_ENABLE_LSB];
        stage_d.agc_enable = write_word[COND_AGC_ENABLE_LSB];
        stage_d.agc_shift = write_word[COND_AGC_SHIFT_LSB+:$bits(stage_q.agc_shift)];
        stage_d.agc_manual_gain = write_word[COND_AGC_MANUAL_GAIN_LSB+:GAIN_W];
      end
      REG_AGC_TARGET: stage_d.agc_target = write_word[$bits(stage_q.agc_target)-1:0];
      REG_NCO_OFFSET: stage_d.nco_offset = write_word[NCO_FREQ_W-1:0];
      REG_RATE_NOMINAL: stage_d.rate_nominal = write_word;
      REG_ACQ: begin
        stage_d.acq_mode_threshold =
            write_word[ACQ_MODE_THRESHOLD_LSB+:$bits(stage_q.acq_mode_threshold)];
        stage_d.acq_guard_threshold =
            write_word[ACQ_GUARD_THRESHOLD_LSB+:$bits(stage_q.acq_guard_threshold)];
      end
      REG_ACQ_TIMEOUT: stage_d.acq_timeout = write_word[$bits(stage_q.acq_timeout)-1:0];
      REG_SEARCH: begin
        stage_d.search_span = write_word[SEARCH_SPAN_LSB+:$bits(stage_q.search_span)];
        stage_d.search_ratio = write_word[SEARCH_RATIO_LSB+:$bits(stage_q.search_ratio)];
        stage_d.search_retries = write_word[SEARCH_RETRIES_LSB+:$bits(stage_q.search_retries)];
        stage_d.search_coherence =
            write_word[SEARCH_COHERENCE_LSB+:$bits(stage_q.search_coherence)];
        write_refused = 32'(write_word[SEARCH_SPAN_LSB+:$bits(stage_q.search_span)]) > SEARCH_SPAN;
      end
      REG_LOOPS: begin
        stage_d.carrier_kp_shift =
            write_word[LOOPS_CARRIER_KP_SHIFT_LSB+:$bits(stage_q.carrier_kp_shift)];
        stage_d.carrier_ki_shift =
            write_word[LOOPS_CARRIER_KI_SHIFT_LSB+:$bits(stage_q.carrier_ki_shift)];
        stage_d.sampling_kp_shift =
            write_word[LOOPS_SAMPLING_KP_SHIFT_LSB+:$bits(stage_q.sampling_kp_shift)];
        stage_d.sampling_ki_shift =
            write_word[LOOPS_SAMPLING_KI_SHIFT_LSB+:$bits(stage_q.sampling_ki_shift)];
        stage_d.lock_loss_count =
            write_word[LOOPS_LOCK_LOSS_COUNT_LSB+:$bits(stage_q.lock_loss_count)];
      end
      REG_FINE_TIMING: begin
        stage_d.move_bound   = write_word[FINE_TIMING_MOVE_BOUND_LSB+:MOVE_W-1];
        stage_d.ft_threshold = write_word[FINE_TIMING_THRESHOLD_LSB+:$bits(stage_q.ft_threshold)];
      end
      REG_FT_MARGIN: stage_d.ft_margin = write_word[SAMPLE_CNT_W-1:0];
      REG_EQUALIZER: begin
        stage_d.freq_interp =
            msh_freq_interp_e'(write_word[EQUALIZER_FREQ_INTERP_LSB+:$bits(msh_freq_interp_e)]);
        stage_d.csi_scale = write_word[EQUALIZER_CSI_SCALE_LSB+:$bits(stage_q.csi_scale)];
        write_refused = &write_word[EQUALIZER_FREQ_INTERP_LSB+:$bits(msh_freq_interp_e)];
      end
      REG_TPS: begin
        stage_d.tps_parity_poly = {1'b0, write_word[TPS_PARITY_POLY_LSB+:TPS_PARITY_POLY_W]};
        stage_d.tps_loss_count  = write_word[TPS_LOSS_COUNT_LSB+:$bits(stage_q.tps_loss_count)];
      end
      REG_WAKE_TIME: stage_d.wake_time = write_word;
      REG_TUNER_LEAD: stage_d.tuner_lead = write_word[$bits(stage_q.tuner_lead)-1:0];
      REG_DRAIN_TIMEOUT: stage_d.drain_timeout = write_word[$bits(stage_q.drain_timeout)-1:0];
      REG_SLEEP: stage_d.warm_start = write_word[SLEEP_WARM_START_LSB];
      REG_BRANCH_ENABLE: begin
        stage_d.branch_enable = write_word[BRANCH_ENABLE_ENABLE_LSB+:ANTENNAS];
        write_refused =
            branch_mask_refused(write_word[BRANCH_ENABLE_ENABLE_LSB+:BRANCH_ENABLE_ENABLE_W]);
      end
      REG_DIVERSITY: begin
        stage_d.settle = write_word[DIVERSITY_SETTLE_LSB+:BRANCH_SETTLE_W];
        stage_d.noise_avg = write_word[DIVERSITY_NOISE_AVG_LSB+:BRANCH_NOISE_AVG_W];
        stage_d.snr_floor = write_word[DIVERSITY_SNR_FLOOR_LSB+:BRANCH_SNR_FLOOR_W];
        write_refused = write_word[DIVERSITY_SETTLE_LSB+:BRANCH_SETTLE_W] == '0;
      end
      default: ;
    endcase
  end

  assign stage_write  = apb_write_commit & decode_hit;
  assign stage_next   = stage_write ? stage_d : stage_q;
  assign apply_window = sym_boundary | ~stage_q.run | rx_stopped;

  // staging and applied copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= CFG_RESET;
    end else if (stage_write) begin
      stage_q <= stage_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_dirty_q <= 1'b0;
    end else if (stage_write || apply_window) begin
      stage_dirty_q <= ~apply_window;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= CFG_RESET;
    end else if (apply_window && (stage_dirty_q || stage_write)) begin
      applied_q <= stage_next;
    end
  end

  // Branch mask, also applied at every cold attempt start
  assign branch_apply = apply_window | track_reg_attempt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      branch_applied_q <= CFG_RESET.branch_enable;
    end else if (branch_apply) begin
      branch_applied_q <= stage_next.branch_enable;
    end
  end

  assign reg_track_branch_enable = branch_applied_q;

  // immediate fields bypass the applied copy
  always_comb begin
    cfg = applied_q;
    cfg.branch_enable = branch_applied_q;
    cfg.run = stage_q.run;
    cfg.warm_start = stage_q.warm_start;
    cfg.wake_time = stage_q.wake_time;
    cfg.tuner_lead = stage_q.tuner_lead;
    cfg.drain_timeout = stage_q.drain_timeout;
  end

  // soft reset level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_reset_q <= 1'b0;
    end else if (stage_write && apb_addr == REG_CTRL) begin
      soft_reset_q <= write_word[CTRL_SOFT_RESET_LSB];
    end
  end

  // Wiener bank swap
  assign swap_request = stage_write && apb_addr == REG_CTRL && apb_strb[CTRL_WIENER_SWAP_LSB/8]
      && apb_wdata[CTRL_WIENER_SWAP_LSB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pending_q <= 1'b0;
      bank_q <= 1'b0;
    end else if (apply_window && (swap_pending_q || swap_request)) begin
      swap_pending_q <= 1'b0;
      bank_q <= ~bank_q;
    end else if (swap_request) begin
      swap_pending_q <= 1'b1;
    end
  end

  // sleep and wake pulses
  assign sleep_write = stage_write && apb_addr == REG_SLEEP && apb_strb[SLEEP_SLEEP_REQUEST_LSB/8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sleep_request_q <= 1'b0;
      wake_request_q  <= 1'b0;
    end else if (sleep_write || sleep_request_q || wake_request_q) begin
      sleep_request_q <= sleep_write && apb_wdata[SLEEP_SLEEP_REQUEST_LSB]
          && !apb_wdata[SLEEP_WAKE_REQUEST_LSB];
      wake_request_q <= sleep_write && apb_wdata[SLEEP_WAKE_REQUEST_LSB];
    end
  end

  assign soft_reset = soft_reset_q;
  assign sleep_request = sleep_request_q;
  assign wake_request = wake_request_q;
  assign wiener_bank = bank_q;
  assign wiener_swap_pending = swap_pending_q;

endmodule
