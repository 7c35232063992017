// Shared widths, types and register map of the receiver

`ifndef MSH_MAX_FFT_LOG2
`define MSH_MAX_FFT_LOG2 13
`endif
`ifndef MSH_ADC_W
`define MSH_ADC_W 12
`endif
`ifndef MSH_CE_W
`define MSH_CE_W 12
`endif
// MSH_ANTENNAS is given only by the two-branch build (as 2), so the top can test it for its ports
`ifdef MSH_ANTENNAS
`define MSH_BRANCH_COUNT `MSH_ANTENNAS
`else
`define MSH_BRANCH_COUNT 1
`endif

package msh_pkg;

  // Build options
  localparam int MAX_FFT_LOG2 = `MSH_MAX_FFT_LOG2;
  localparam int ADC_W = `MSH_ADC_W;
  localparam int CE_W = `MSH_CE_W;
  localparam int ANTENNAS = `MSH_BRANCH_COUNT;

  localparam int MAX_FFT = 1 << MAX_FFT_LOG2;
  localparam int K_CAP = (MAX_FFT * 27) / 32;
  localparam int SEARCH_SPAN = 64;
  localparam int SEARCH_BINS = K_CAP + 2 * SEARCH_SPAN;

  // Datapath widths
  localparam int SAMPLE_W = 14;
  localparam int FFT_W = 16;
  localparam int FFT_ADDR_W = MAX_FFT_LOG2;
  localparam int BIN_W = MAX_FFT_LOG2 + 1;
  localparam int CAR_IDX_W = $clog2(SEARCH_BINS);
  localparam int GRID_IDX_W = CAR_IDX_W - 1;
  localparam int BFP_EXP_W = 5;
  localparam int PHASE_W = 16;
  localparam int NCO_FREQ_W = 24;
  localparam int RATE_W = 32;
  localparam int RATE_FRAC_W = 30;
  localparam int SAMPLE_CNT_W = 24;
  localparam int WIN_POS_W = 16;
  localparam int MOVE_W = 8;
  localparam int INT_OFFSET_W = 8;
  localparam int GAIN_W = 10;
  localparam int FT_PATH_W = 12;
  localparam int WARM_GATE_W = FT_PATH_W + 1;
  localparam int COND_DC_W = 24;
  localparam int COND_DC_STAGE_W = 3;
  localparam int COND_IQ_W = 19;
  localparam int CSI_W = 8;
  localparam int COEF_W = 16;

  // Diversity: branch weights and their roots are u1.15, so one is 2^15
  localparam int BRANCH_WEIGHT_W = 16;
  localparam int BRANCH_WEIGHT_FRAC_W = 15;
  localparam logic [BRANCH_WEIGHT_W-1:0] BRANCH_WEIGHT_ONE = 16'h8000;
  localparam int BRANCH_SETTLE_W = 8;
  localparam int BRANCH_NOISE_AVG_W = 3;
  localparam int BRANCH_SNR_FLOOR_W = 16;
  localparam int BRANCH_LEVEL_W = 16;
  localparam int BRANCH_POWER_W = 32;

  // Fixed read latencies of the FFT's result and CIR ports, in clocks from request to data
  localparam int FFT_RESULT_LATENCY = 3;
  localparam int FFT_CIR_LATENCY = 3;
  localparam int MAP_READ_LATENCY = 1;

  // Symbol counting
  localparam int SYMBOLS_PER_FRAME = 68;
  localparam int FRAMES_PER_SUPERFRAME = 4;
  localparam int SYM_MOD = SYMBOLS_PER_FRAME * FRAMES_PER_SUPERFRAME;
  localparam int SYM_CNT_W = 9;
  localparam int SYM_IN_FRAME_W = 7;
  localparam int FRAME_W = 2;
  localparam int TPS_BITS = 68;

  // Map memories
  localparam int CP_MAP_DEPTH = (MAX_FFT_LOG2 >= 13) ? 512 : ((MAX_FFT_LOG2 == 12) ? 256 : 64);
  localparam int CP_MAP_ADDR_W = $clog2(CP_MAP_DEPTH);
  localparam int TPS_MAP_DEPTH = (MAX_FFT_LOG2 >= 13) ? 128 : ((MAX_FFT_LOG2 == 12) ? 64 : 32);
  localparam int TPS_MAP_ADDR_W = $clog2(TPS_MAP_DEPTH);
  localparam int PREFILTER_TAPS = 16;
  localparam int WIENER_SETS = 16;
  localparam int WIENER_TAPS = 8;
  localparam int WIENER_DEPTH = WIENER_SETS * WIENER_TAPS;
  localparam int WIENER_ADDR_W = $clog2(WIENER_DEPTH);

  // APB
  localparam int APB_ADDR_W = 14;
  localparam int APB_DATA_W = 32;

  // AXI4-Stream output
  localparam int AXIS_DATA_W = 64;
  localparam int AXIS_USER_W = 24;
  localparam int OUT_IQ_W = 16;
  localparam int AXIS_INDEX_W = 13;

  // Transmission parameters
  typedef enum logic [1:0] {
    MODE_2K = 2'd0,
    MODE_4K = 2'd1,
    MODE_8K = 2'd2
  } msh_mode_e;

  typedef enum logic [1:0] {
    GUARD_1_32 = 2'd0,
    GUARD_1_16 = 2'd1,
    GUARD_1_8  = 2'd2,
    GUARD_1_4  = 2'd3
  } msh_guard_e;

  typedef enum logic [1:0] {
    BW_8MHZ = 2'd0,
    BW_7MHZ = 2'd1,
    BW_6MHZ = 2'd2,
    BW_5MHZ = 2'd3
  } msh_bandwidth_e;

  typedef enum logic [1:0] {
    INTERP_LINEAR = 2'd0,
    INTERP_WIENER = 2'd1,
    INTERP_HOLD   = 2'd2
  } msh_freq_interp_e;

  // Receiver state, owned by the tracking unit
  typedef enum logic [3:0] {
    RX_IDLE       = 4'd0,
    RX_ACQUIRE    = 4'd1,
    RX_SET        = 4'd2,
    RX_SEARCH     = 4'd3,
    RX_TRACK      = 4'd4,
    RX_WARM_CHECK = 4'd5,
    RX_VERIFY     = 4'd6,
    RX_SLEEP      = 4'd7
  } msh_rx_state_e;

  // Complex values
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } msh_sample_t;

  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic signed [FFT_W-1:0] im;
  } msh_fft_word_t;

  typedef struct packed {
    logic signed [CE_W-1:0] re;
    logic signed [CE_W-1:0] im;
  } msh_carrier_iq_t;

  // Diversity branches
  typedef logic [ANTENNAS-1:0] msh_branch_mask_t;
  typedef logic [BRANCH_WEIGHT_W-1:0] msh_weight_t;

  typedef enum logic [1:0] {
    BRANCH_OFF        = 2'd0,
    BRANCH_SETTLING   = 2'd1,
    BRANCH_CAPTURING  = 2'd2,
    BRANCH_IN_SERVICE = 2'd3
  } msh_branch_e;

  typedef struct packed {
    msh_branch_e state;
    logic        disable_pending;
  } msh_branch_state_t;

  // Per-symbol tag. The symbol count runs modulo SYM_MOD and is never relabelled, so it stays
  // continuous modulo 8 across its wrap and across sleep.
  typedef struct packed {
    logic [SYM_CNT_W-1:0]       count;
    logic [WIN_POS_W-1:0]       win_pos;
    logic                       frame_known;
    logic [SYM_IN_FRAME_W-1:0]  sym_in_frame;
    logic [FRAME_W-1:0]         frame;
    msh_weight_t [ANTENNAS-1:0] weight;
    msh_weight_t [ANTENNAS-1:0] root;
  } msh_sym_tag_t;

  typedef struct packed {
    logic scattered;
    logic continual;
    logic tps;
    logic first;
    logic last;
    logic prbs;
  } msh_carrier_flags_t;

  // One carrier of the post-FFT stream, one beat per two clocks at most
  typedef struct packed {
    logic [CAR_IDX_W-1:0]  index;
    logic signed [BIN_W:0] bin;
    msh_carrier_iq_t       iq;
    msh_carrier_flags_t    flags;
  } msh_carrier_t;

  // Channel estimator to equalizer
  typedef struct packed {
    logic [CAR_IDX_W-1:0] index;
    msh_carrier_iq_t      iq;
    msh_carrier_iq_t      chan;
    msh_carrier_iq_t      weighted;
    msh_carrier_flags_t   flags;
    logic                 valid_estimate;
  } msh_eq_in_t;

  // Acquisition result
  typedef struct packed {
    msh_mode_e                 mode;
    msh_guard_e                guard;
    logic [SAMPLE_CNT_W-1:0]   symbol_start;
    logic signed [PHASE_W-1:0] frac_cfo;
    logic [15:0]               quality;
    msh_branch_mask_t          branches;
  } msh_acq_result_t;

  // Window move request, in samples; positive moves the window later
  typedef logic signed [MOVE_W-1:0] msh_move_t;

  // AXI4-Stream beat
  typedef struct packed {
    logic [5:0]                 reserved;
    logic                       tag_valid;
    logic                       truncated;
    logic                       tps;
    logic                       continual;
    logic                       scattered;
    logic [AXIS_INDEX_W-1:0]    index;
    logic [CSI_W-1:0]           csi;
    logic signed [OUT_IQ_W-1:0] im;
    logic signed [OUT_IQ_W-1:0] re;
  } msh_axis_data_t;

  typedef struct packed {
    logic [AXIS_USER_W-SYM_CNT_W-SYM_IN_FRAME_W-FRAME_W-1:0] reserved;
    logic [SYM_CNT_W-1:0]                                    count;
    logic [FRAME_W-1:0]                                      frame;
    logic [SYM_IN_FRAME_W-1:0]                               sym_in_frame;
  } msh_axis_user_t;

  // Channel profile of fine timing's last decision, in samples of the window in force
  typedef struct packed {
    logic                 valid;
    logic [FT_PATH_W-1:0] first;
    logic [FT_PATH_W-1:0] spread;
  } msh_ft_profile_t;

  // Input conditioning loop state: DC estimates in 2^-7 of the Q1.15 LSB with their time-constant
  // stage, and the I/Q gain and phase correction in Q.16
  typedef struct packed {
    logic signed [COND_DC_W-1:0] dc_i;
    logic signed [COND_DC_W-1:0] dc_q;
    logic [COND_DC_STAGE_W-1:0]  dc_stage;
    logic signed [COND_IQ_W-1:0] iq_gain;
    logic signed [COND_IQ_W-1:0] iq_phase;
  } msh_cond_retain_t;

  // Branch state kept through sleep
  typedef struct packed {
    msh_branch_mask_t                 enable;
    msh_branch_state_t [ANTENNAS-1:0] state;
    msh_weight_t [ANTENNAS-1:0]       weight;
    msh_weight_t [ANTENNAS-1:0]       root;
  } msh_branch_retain_t;

  // State kept by the power controller through sleep
  typedef struct packed {
    logic                            valid;
    logic signed [NCO_FREQ_W-1:0]    nco_freq;
    logic signed [RATE_W-1:0]        rate_corr;
    logic [ANTENNAS-1:0][GAIN_W-1:0] tuner_gain;
    msh_mode_e                       mode;
    msh_guard_e                      guard;
    logic signed [INT_OFFSET_W-1:0]  int_offset;
    logic [1:0]                      pilot_phase;
    logic [WIN_POS_W-1:0]            win_pos;
    logic [TPS_BITS-1:0]             tps_word;
    logic                            tps_lock;
    logic [SYM_CNT_W-1:0]            frame_offset;
    msh_ft_profile_t                 ft_profile;
    msh_cond_retain_t [ANTENNAS-1:0] cond;
    msh_branch_retain_t              branch;
  } msh_retain_t;

  // Symbol timing kept through sleep, handed to the tracking unit at wake
  typedef struct packed {
    logic [SYM_CNT_W-1:0]    sym_count;
    logic [SAMPLE_CNT_W-1:0] samples_to_boundary;
  } msh_keeper_t;

  // Configuration, as applied at a symbol boundary or at once while stopped
  typedef struct packed {
    // control
    logic                          run;
    logic                          warm_start;
    msh_bandwidth_e                bandwidth;
    logic                          mode_auto;
    msh_mode_e                     mode;
    logic                          guard_auto;
    msh_guard_e                    guard;
    // carrier layout
    logic [CAR_IDX_W-1:0]          carriers_2k;
    logic [CAR_IDX_W-1:0]          carriers_4k;
    logic [CAR_IDX_W-1:0]          carriers_8k;
    logic [CP_MAP_ADDR_W-1:0]      cp_base_2k;
    logic [CP_MAP_ADDR_W:0]        cp_len_2k;
    logic [CP_MAP_ADDR_W-1:0]      cp_base_4k;
    logic [CP_MAP_ADDR_W:0]        cp_len_4k;
    logic [CP_MAP_ADDR_W-1:0]      cp_base_8k;
    logic [CP_MAP_ADDR_W:0]        cp_len_8k;
    logic [TPS_MAP_ADDR_W-1:0]     tps_base_2k;
    logic [TPS_MAP_ADDR_W:0]       tps_len_2k;
    logic [TPS_MAP_ADDR_W-1:0]     tps_base_4k;
    logic [TPS_MAP_ADDR_W:0]       tps_len_4k;
    logic [TPS_MAP_ADDR_W-1:0]     tps_base_8k;
    logic [TPS_MAP_ADDR_W:0]       tps_len_8k;
    logic [15:0]                   prbs_poly;
    logic [15:0]                   prbs_seed;
    logic [15:0]                   pilot_boost;
    // input conditioning and AGC
    logic                          dc_enable;
    logic                          iq_enable;
    logic                          agc_enable;
    logic [GAIN_W-1:0]             agc_manual_gain;
    logic [15:0]                   agc_target;
    logic [3:0]                    agc_shift;
    logic signed [NCO_FREQ_W-1:0]  nco_offset;
    // resampler
    logic [RATE_W-1:0]             rate_nominal;
    // acquisition
    logic [15:0]                   acq_mode_threshold;
    logic [15:0]                   acq_guard_threshold;
    logic [7:0]                    acq_timeout;
    // integer search
    logic [6:0]                    search_span;
    logic [7:0]                    search_ratio;
    logic [3:0]                    search_retries;
    logic [7:0]                    search_coherence;
    // loops
    logic [3:0]                    carrier_kp_shift;
    logic [3:0]                    carrier_ki_shift;
    logic [3:0]                    sampling_kp_shift;
    logic [3:0]                    sampling_ki_shift;
    logic [7:0]                    lock_loss_count;
    // fine timing
    logic [MOVE_W-2:0]             move_bound;
    logic [15:0]                   ft_threshold;
    logic [SAMPLE_CNT_W-1:0]       ft_margin;
    // channel estimator and equalizer
    msh_freq_interp_e              freq_interp;
    logic [15:0]                   csi_scale;
    // TPS
    logic [14:0]                   tps_parity_poly;
    logic [7:0]                    tps_loss_count;
    // power
    logic [31:0]                   wake_time;
    logic [23:0]                   tuner_lead;
    logic [23:0]                   drain_timeout;
    // diversity
    msh_branch_mask_t              branch_enable;
    logic [BRANCH_SETTLE_W-1:0]    settle;
    logic [BRANCH_NOISE_AVG_W-1:0] noise_avg;
    logic [BRANCH_SNR_FLOOR_W-1:0] snr_floor;
  } msh_cfg_t;

  // Status of one diversity branch
  typedef struct packed {
    logic [GAIN_W-1:0]                gain;
    msh_branch_state_t                state;
    logic                             averaged;
    logic                             qualified;
    msh_weight_t                      weight;
    logic signed [BRANCH_LEVEL_W-1:0] level;
    logic [BRANCH_POWER_W-1:0]        noise;
    logic [BRANCH_POWER_W-1:0]        pilot;
  } msh_branch_status_t;

  // Status reported to the register file
  typedef struct packed {
    msh_rx_state_e                     rx_state;
    logic                              acq_done;
    logic                              search_done;
    logic                              track_lock;
    logic                              tps_lock;
    logic                              asleep;
    msh_acq_result_t                   acq;
    logic signed [INT_OFFSET_W-1:0]    int_offset;
    logic [1:0]                        pilot_phase;
    logic signed [NCO_FREQ_W-1:0]      nco_freq;
    logic signed [RATE_W-1:0]          rate_corr;
    logic [GAIN_W-1:0]                 tuner_gain;
    logic [WIN_POS_W-1:0]              win_pos;
    logic [TPS_BITS-1:0]               tps_word;
    logic [SYM_IN_FRAME_W-1:0]         sym_in_frame;
    logic [FRAME_W-1:0]                frame;
    logic [BFP_EXP_W-1:0]              fft_exponent;
    logic [15:0]                       search_metric;
    logic signed [15:0]                ft_first_path;
    msh_move_t                         ft_last_move;
    logic [7:0]                        ft_energy;
    msh_branch_status_t [ANTENNAS-1:0] branch;
  } msh_status_t;

  // Event pulses, each one clock wide; they feed counters and interrupt status
  typedef struct packed {
    logic adc_drop;
    logic acq_done;
    logic acq_fail;
    logic search_fail;
    logic lock_loss;
    logic warm_fail;
    logic move_clamp;
    logic window_move;
    logic fft_overrun;
    logic fifo_truncate;
    logic tps_lock;
    logic tps_syndrome;
    logic tps_change;
    logic sleep_discard;
    logic drain_timeout;
    logic wake;
  } msh_event_t;

  localparam int EVENT_COUNT = $bits(msh_event_t);

  // Register map, byte offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 14'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 14'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 14'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_MODE = 14'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_CARRIERS_2K = 14'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_CARRIERS_4K = 14'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_CARRIERS_8K = 14'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_CP_LIST_2K = 14'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_CP_LIST_4K = 14'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_CP_LIST_8K = 14'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_TPS_LIST_2K = 14'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_TPS_LIST_4K = 14'h0034;
  localparam logic [APB_ADDR_W-1:0] REG_TPS_LIST_8K = 14'h0038;
  localparam logic [APB_ADDR_W-1:0] REG_PRBS = 14'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_PILOT_BOOST = 14'h0044;
  localparam logic [APB_ADDR_W-1:0] REG_COND = 14'h0050;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_TARGET = 14'h0054;
  localparam logic [APB_ADDR_W-1:0] REG_NCO_OFFSET = 14'h0058;
  localparam logic [APB_ADDR_W-1:0] REG_RATE_NOMINAL = 14'h005C;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ = 14'h0060;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_TIMEOUT = 14'h0064;
  localparam logic [APB_ADDR_W-1:0] REG_SEARCH = 14'h0068;
  localparam logic [APB_ADDR_W-1:0] REG_LOOPS = 14'h006C;
  localparam logic [APB_ADDR_W-1:0] REG_FINE_TIMING = 14'h0070;
  localparam logic [APB_ADDR_W-1:0] REG_FT_MARGIN = 14'h0074;
  localparam logic [APB_ADDR_W-1:0] REG_EQUALIZER = 14'h0078;
  localparam logic [APB_ADDR_W-1:0] REG_TPS = 14'h007C;
  localparam logic [APB_ADDR_W-1:0] REG_WAKE_TIME = 14'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_TUNER_LEAD = 14'h0084;
  localparam logic [APB_ADDR_W-1:0] REG_DRAIN_TIMEOUT = 14'h0088;
  localparam logic [APB_ADDR_W-1:0] REG_SLEEP = 14'h008C;
  localparam logic [APB_ADDR_W-1:0] REG_BRANCH_ENABLE = 14'h0090;
  localparam logic [APB_ADDR_W-1:0] REG_DIVERSITY = 14'h0094;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 14'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_RESULT = 14'h0104;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_TIMING = 14'h0108;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_CFO = 14'h010C;
  localparam logic [APB_ADDR_W-1:0] REG_OFFSET = 14'h0110;
  localparam logic [APB_ADDR_W-1:0] REG_NCO_FREQ = 14'h0114;
  localparam logic [APB_ADDR_W-1:0] REG_RATE_CORR = 14'h0118;
  localparam logic [APB_ADDR_W-1:0] REG_GAIN = 14'h011C;
  localparam logic [APB_ADDR_W-1:0] REG_WINDOW = 14'h0120;
  localparam logic [APB_ADDR_W-1:0] REG_TPS_WORD0 = 14'h0124;
  localparam logic [APB_ADDR_W-1:0] REG_TPS_WORD1 = 14'h0128;
  localparam logic [APB_ADDR_W-1:0] REG_TPS_WORD2 = 14'h012C;
  localparam logic [APB_ADDR_W-1:0] REG_TPS_POSITION = 14'h0130;
  localparam logic [APB_ADDR_W-1:0] REG_FINE_TIMING_STATUS = 14'h0134;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 14'h0140;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 14'h0144;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE = 14'h0180;
  localparam logic [APB_ADDR_W-1:0] REG_BRANCH_BASE = 14'h01C0;
  localparam int REG_BRANCH_STRIDE = 16;
  localparam logic [APB_ADDR_W-1:0] REG_BRANCH_STATUS = 14'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_BRANCH_LEVEL = 14'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_BRANCH_NOISE = 14'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_BRANCH_PILOT = 14'h000C;
  localparam int BUILD_TWO_BRANCH_BIT = 12;
  localparam logic [APB_ADDR_W-1:0] MAP_CP_BASE = 14'h1000;
  localparam logic [APB_ADDR_W-1:0] MAP_TPS_BASE = 14'h1800;
  localparam logic [APB_ADDR_W-1:0] MAP_PREFILTER_BASE = 14'h1C00;
  localparam logic [APB_ADDR_W-1:0] MAP_WIENER_BASE = 14'h2000;

  localparam logic [31:0] ID_VALUE = 32'h4D53_4801;

  // Helpers
  function automatic int unsigned fft_log2(msh_mode_e mode);
    case (mode)
      MODE_2K: return 11;
      MODE_4K: return 12;
      default: return 13;
    endcase
  endfunction

endpackage
