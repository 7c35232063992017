// Unit testbench of the register file, checked cycle by cycle against a register model
// written from doc/registers.rst.

module tb_msh_regfile;
  import msh_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_MODE = MAX_FFT_LOG2 - 11;
  localparam bit CP_IN_SRAM = MAX_FFT_LOG2 >= 13;
  localparam int WAIT_LIMIT = 2000;
  localparam int ERROR_LIMIT = 20;
  localparam int PORTS = 5;
  localparam int PORT_SEQ_CP = 0;
  localparam int PORT_TRACK_CP = 1;
  localparam int PORT_SEQ_TPS = 2;
  localparam int PORT_TRACK_TPS = 3;
  localparam int PORT_WIENER = 4;

  // Register offsets and fields, as the register chapter gives them
  localparam int A_ID = 'h000;
  localparam int A_BUILD = 'h004;
  localparam int A_CTRL = 'h008;
  localparam int A_MODE = 'h00C;
  localparam int A_CARRIERS_2K = 'h010;
  localparam int A_CARRIERS_4K = 'h014;
  localparam int A_CARRIERS_8K = 'h018;
  localparam int A_CP_LIST_2K = 'h020;
  localparam int A_CP_LIST_4K = 'h024;
  localparam int A_CP_LIST_8K = 'h028;
  localparam int A_TPS_LIST_2K = 'h030;
  localparam int A_TPS_LIST_4K = 'h034;
  localparam int A_TPS_LIST_8K = 'h038;
  localparam int A_PRBS = 'h040;
  localparam int A_PILOT_BOOST = 'h044;
  localparam int A_COND = 'h050;
  localparam int A_AGC_TARGET = 'h054;
  localparam int A_NCO_OFFSET = 'h058;
  localparam int A_RATE_NOMINAL = 'h05C;
  localparam int A_ACQ = 'h060;
  localparam int A_ACQ_TIMEOUT = 'h064;
  localparam int A_SEARCH = 'h068;
  localparam int A_LOOPS = 'h06C;
  localparam int A_FINE_TIMING = 'h070;
  localparam int A_FT_MARGIN = 'h074;
  localparam int A_EQUALIZER = 'h078;
  localparam int A_TPS = 'h07C;
  localparam int A_WAKE_TIME = 'h080;
  localparam int A_TUNER_LEAD = 'h084;
  localparam int A_DRAIN_TIMEOUT = 'h088;
  localparam int A_SLEEP = 'h08C;
  localparam int A_BRANCH_ENABLE = 'h090;
  localparam int A_DIVERSITY = 'h094;
  localparam int A_STATUS = 'h100;
  localparam int A_ACQ_RESULT = 'h104;
  localparam int A_ACQ_TIMING = 'h108;
  localparam int A_ACQ_CFO = 'h10C;
  localparam int A_OFFSET = 'h110;
  localparam int A_NCO_FREQ = 'h114;
  localparam int A_RATE_CORR = 'h118;
  localparam int A_GAIN = 'h11C;
  localparam int A_WINDOW = 'h120;
  localparam int A_TPS_WORD0 = 'h124;
  localparam int A_TPS_WORD1 = 'h128;
  localparam int A_TPS_WORD2 = 'h12C;
  localparam int A_TPS_POSITION = 'h130;
  localparam int A_FINE_TIMING_STATUS = 'h134;
  localparam int A_IRQ_STATUS = 'h140;
  localparam int A_IRQ_ENABLE = 'h144;
  localparam int A_COUNTER = 'h180;
  localparam int A_BRANCH = 'h1C0;
  localparam bit TWO_BRANCH = ANTENNAS > 1;
  localparam int A_MAP_CP = 'h1000;
  localparam int A_MAP_TPS = 'h1800;
  localparam int A_MAP_PREFILTER = 'h1C00;
  localparam int A_MAP_WIENER = 'h2000;
  localparam int A_MAP_WIENER_ACTIVE = 'h2200;

  typedef enum int {
    R_NONE,
    R_READ_ONLY,
    R_STAGED,
    R_NOW,
    R_CTRL,
    R_SLEEP,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_COUNTER,
    M_CP,
    M_TPS,
    M_PREFILTER,
    M_WIENER,
    M_WIENER_ACTIVE
  } target_e;

  // ---------------------------------------------------------------------------------------------
  // Design under test

  logic                                              clk;
  logic                                              rst_n;
  logic                                              psel;
  logic                                              penable;
  logic                                              pwrite;
  logic             [    APB_ADDR_W-1:0]             paddr;
  logic             [    APB_DATA_W-1:0]             pwdata;
  logic             [               3:0]             pstrb;
  logic             [               2:0]             pprot;
  logic                                              pready;
  logic             [    APB_DATA_W-1:0]             prdata;
  logic                                              pslverr;
  logic                                              sym_boundary;
  logic                                              rx_stopped;
  logic                                              track_reg_attempt;
  msh_cfg_t                                          cfg;
  msh_branch_mask_t                                  reg_track_branch_enable;
  logic                                              soft_reset;
  logic                                              sleep_request;
  logic                                              wake_request;
  logic                                              irq;
  msh_status_t                                       status;
  msh_event_t                                        events;
  logic             [ CP_MAP_ADDR_W-1:0]             seq_map_cp_addr;
  logic             [     CAR_IDX_W-1:0]             map_seq_cp_data;
  logic             [ CP_MAP_ADDR_W-1:0]             track_map_cp_addr;
  logic             [     CAR_IDX_W-1:0]             map_track_cp_data;
  logic             [TPS_MAP_ADDR_W-1:0]             seq_map_tps_addr;
  logic             [     CAR_IDX_W-1:0]             map_seq_tps_data;
  logic             [TPS_MAP_ADDR_W-1:0]             track_map_tps_addr;
  logic             [     CAR_IDX_W-1:0]             map_track_tps_data;
  logic             [ WIENER_ADDR_W-1:0]             ce_map_wiener_addr;
  logic             [        COEF_W-1:0]             map_ce_wiener_data;
  logic             [PREFILTER_TAPS-1:0][COEF_W-1:0] map_rsmp_coef;

  msh_regfile u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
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
      .sym_boundary           (sym_boundary),
      .rx_stopped             (rx_stopped),
      .track_reg_attempt      (track_reg_attempt),
      .cfg                    (cfg),
      .reg_track_branch_enable(reg_track_branch_enable),
      .soft_reset             (soft_reset),
      .sleep_request          (sleep_request),
      .wake_request           (wake_request),
      .irq                    (irq),
      .status                 (status),
      .events                 (events),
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

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // ---------------------------------------------------------------------------------------------
  // Random numbers: our own generator, so every simulator replays the same test from one seed

  longint unsigned rng_state;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks_cfg;
  int unsigned checks_response;
  int unsigned checks_read;
  int unsigned checks_port;
  int unsigned checks_output;

  function automatic int unsigned random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : random32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= ERROR_LIMIT) $fatal(1, "too many errors");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Register model

  bit [31:0] m_word[64];
  bit [31:0] m_applied[64];
  bit [31:0] m_branch_applied;
  bit m_swap_pending;
  bit m_bank;
  bit [15:0] m_count[16];
  bit [15:0] m_irq_status;
  bit [15:0] m_irq_enable;
  bit m_irq;
  bit [35:0] m_tps_hold;
  bit m_sleep_pulse;
  bit m_wake_pulse;
  bit m_ready;
  int m_phase;
  bit [31:0] m_map_rdata;
  bit m_map_rdata_known;
  bit m_cp_first;
  bit m_cp_after_write;
  bit [CP_MAP_ADDR_W-1:0] m_cp_previous[2];

  bit [CAR_IDX_W-1:0] m_cp[CP_MAP_DEPTH];
  bit m_cp_known[CP_MAP_DEPTH];
  bit [CAR_IDX_W-1:0] m_tps[TPS_MAP_DEPTH];
  bit m_tps_known[TPS_MAP_DEPTH];
  bit [COEF_W-1:0] m_prefilter[PREFILTER_TAPS];
  // 8 MHz set of doc/frontend.rst, the reset value of the prefilter map (doc/registers.rst)
  localparam int PREFILTER_RESET_SET[PREFILTER_TAPS] = '{
      18711,
      10074,
      -2184,
      -2510,
      1769,
      724,
      -1224,
      0,
      701,
      -233,
      -308,
      220,
      84,
      -124,
      0,
      40
  };
  bit m_prefilter_known[PREFILTER_TAPS];
  bit [COEF_W-1:0] m_wiener[2][WIENER_DEPTH];
  bit m_wiener_known[2][WIENER_DEPTH];

  bit [31:0] m_port_expect[PORTS];
  bit m_port_expect_valid[PORTS];

  // effects of the current clock, gathered before the model state moves on
  bit [15:0] step_irq_clear;
  bit [15:0] step_counter_clear;
  bit step_swap_request;
  bit step_sleep;
  bit step_wake;
  bit step_tps_capture;
  bit step_cp_write;

  function automatic bit [15:0] carriers_reset(int count);
    return (count <= K_CAP) ? 16'(count) : 16'd0;
  endfunction

  function automatic target_e target_of(int addr);
    int word;
    word = addr & ~3;
    if (word >= A_MAP_CP && word < A_MAP_CP + 4 * CP_MAP_DEPTH) return M_CP;
    if (word >= A_MAP_TPS && word < A_MAP_TPS + 4 * TPS_MAP_DEPTH) return M_TPS;
    if (word >= A_MAP_PREFILTER && word < A_MAP_PREFILTER + 4 * PREFILTER_TAPS) return M_PREFILTER;
    if (word >= A_MAP_WIENER && word < A_MAP_WIENER + 4 * WIENER_DEPTH) return M_WIENER;
    if (word >= A_MAP_WIENER_ACTIVE && word < A_MAP_WIENER_ACTIVE + 4 * WIENER_DEPTH)
      return M_WIENER_ACTIVE;
    if (word >= A_COUNTER && word < A_COUNTER + 4 * 16) return R_COUNTER;
    if (word >= A_BRANCH && word < A_BRANCH + 16 * ANTENNAS)
      return TWO_BRANCH ? R_READ_ONLY : R_NONE;
    if (word == A_DIVERSITY) return TWO_BRANCH ? R_STAGED : R_NONE;
    case (word)
      A_ID, A_BUILD, A_STATUS, A_ACQ_RESULT, A_ACQ_TIMING, A_ACQ_CFO, A_OFFSET, A_NCO_FREQ,
      A_RATE_CORR, A_GAIN, A_WINDOW, A_TPS_WORD0, A_TPS_WORD1, A_TPS_WORD2, A_TPS_POSITION,
      A_FINE_TIMING_STATUS:
      return R_READ_ONLY;
      A_CTRL: return R_CTRL;
      A_SLEEP: return R_SLEEP;
      A_WAKE_TIME, A_TUNER_LEAD, A_DRAIN_TIMEOUT: return R_NOW;
      A_IRQ_STATUS: return R_IRQ_STATUS;
      A_IRQ_ENABLE: return R_IRQ_ENABLE;
      A_MODE, A_CARRIERS_2K, A_CARRIERS_4K, A_CARRIERS_8K, A_CP_LIST_2K, A_CP_LIST_4K,
      A_CP_LIST_8K, A_TPS_LIST_2K, A_TPS_LIST_4K, A_TPS_LIST_8K, A_PRBS, A_PILOT_BOOST, A_COND,
      A_AGC_TARGET, A_NCO_OFFSET, A_RATE_NOMINAL, A_ACQ, A_ACQ_TIMEOUT, A_SEARCH, A_LOOPS,
      A_FINE_TIMING, A_FT_MARGIN, A_EQUALIZER, A_TPS, A_BRANCH_ENABLE:
      return R_STAGED;
      default: return R_NONE;
    endcase
  endfunction

  // bits held by a settings register
  function automatic bit [31:0] field_mask(int word);
    case (word)
      A_CTRL: return 32'h0000_0003;
      A_MODE: return 32'h0003_1313;
      A_CARRIERS_2K, A_CARRIERS_4K, A_CARRIERS_8K: return 32'h0000_FFFF;
      A_PILOT_BOOST, A_AGC_TARGET: return 32'h0000_FFFF;
      A_COND: return 32'h03FF_00F7;
      A_NCO_OFFSET, A_LOOPS, A_FT_MARGIN, A_TUNER_LEAD, A_DRAIN_TIMEOUT: return 32'h00FF_FFFF;
      A_ACQ_TIMEOUT: return 32'h0000_00FF;
      A_SEARCH: return 32'h0FFF_FF7F;
      A_FINE_TIMING: return 32'hFFFF_007F;
      A_EQUALIZER: return 32'hFFFF_0003;
      A_TPS: return 32'h00FF_3FFF;
      A_SLEEP: return 32'h0000_0100;
      A_BRANCH_ENABLE: return 32'((1 << ANTENNAS) - 1);
      A_DIVERSITY: return 32'hFFFF_07FF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic bit [31:0] reset_value(int word);
    case (word)
      A_MODE: return 32'h0000_1010;
      A_CARRIERS_2K: return 32'(carriers_reset(1705));
      A_CARRIERS_4K: return 32'(carriers_reset(3409));
      A_CARRIERS_8K: return 32'(carriers_reset(6817));
      A_PRBS: return 32'h07FF_00A0;
      A_PILOT_BOOST: return 32'h0000_5555;
      A_COND: return 32'h0200_0017;
      A_AGC_TARGET: return 32'h0000_028F;
      A_RATE_NOMINAL: return 32'h7000_0000;
      A_ACQ: return 32'h8000_8000;
      A_ACQ_TIMEOUT: return 32'h0000_0010;
      A_SEARCH: return 32'h0E03_3040;
      A_LOOPS: return 32'h0008_2344;
      A_FINE_TIMING: return 32'h0400_0010;
      A_FT_MARGIN: return 32'h0000_0008;
      A_EQUALIZER: return 32'h0100_0000;
      A_TPS: return 32'h0004_0377;
      A_TUNER_LEAD: return 32'h0000_FA00;
      A_DRAIN_TIMEOUT: return 32'h0001_0000;
      A_SLEEP: return 32'h0000_0100;
      A_BRANCH_ENABLE: return 32'h0000_0001;
      A_DIVERSITY: return 32'h0400_0308;
      default: return 32'h0;
    endcase
  endfunction

  // 1 to 27/32 of the mode's FFT size, and 0 to K_CAP for a mode beyond the build
  localparam int CARRIERS_LIMIT[3] = '{1728, 3456, 6912};

  function automatic bit carriers_refused(int mode, int count);
    if (mode > MAX_MODE) return count > K_CAP;
    return count == 0 || count > CARRIERS_LIMIT[mode];
  endfunction

  function automatic bit list_beyond(bit [31:0] value, int depth);
    int base;
    int length;
    base   = int'(value[15:0]);
    length = int'(value[31:16]);
    return base >= depth || base + length > depth;
  endfunction

  // build checks of the register chapter
  function automatic bit setting_refused(int word, bit [31:0] value);
    case (word)
      A_MODE: return int'(value[9:8]) > MAX_MODE;
      A_CARRIERS_2K, A_CARRIERS_4K, A_CARRIERS_8K:
      return carriers_refused((word - A_CARRIERS_2K) / 4, int'(value[15:0]));
      A_CP_LIST_2K, A_CP_LIST_4K, A_CP_LIST_8K: return list_beyond(value, CP_MAP_DEPTH);
      A_TPS_LIST_2K, A_TPS_LIST_4K, A_TPS_LIST_8K: return list_beyond(value, TPS_MAP_DEPTH);
      A_SEARCH: return int'(value[6:0]) > 64;
      A_EQUALIZER: return value[1:0] == 2'd3;
      A_BRANCH_ENABLE: return value[1:0] == 2'd0 || (int'(value[1:0]) >> ANTENNAS) != 0;
      A_DIVERSITY: return value[7:0] == 8'd0;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit [31:0] lane_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit [31:0] sign_extend(bit [31:0] value, int width);
    bit [31:0] result;
    result = value;
    for (int b = width; b < 32; b++) result[b] = value[width-1];
    return result;
  endfunction

  // BRANCHa_STATUS, LEVEL, NOISE and PILOT as the register chapter lays them out
  function automatic bit [31:0] branch_read(int branch, int index);
    msh_branch_status_t b;
    bit [31:0] value;
    bit enabled;
    b = status.branch[branch];
    enabled = b.state.state != BRANCH_OFF;
    value = '0;
    case (index)
      0: begin
        value[9:0] = b.gain;
        value[10] = enabled;
        value[11] = b.state.state == BRANCH_SETTLING;
        value[12] = b.state.state == BRANCH_IN_SERVICE;
        value[13] = b.state.disable_pending;
        value[14] = b.averaged;
        value[15] = b.qualified;
        value[31:16] = enabled ? b.weight : 16'd0;
      end
      1: value[15:0] = b.level;
      2: value = b.noise;
      default: value = b.pilot;
    endcase
    return value;
  endfunction

  function automatic bit [31:0] status_read(int word);
    bit [31:0] value;
    value = '0;
    case (word)
      A_ID: value = 32'h4D53_4801;
      A_BUILD:
      value = 32'(MAX_FFT_LOG2) | (32'(ADC_W) << 4) | (32'(CE_W) << 8) | (32'(K_CAP) << 16) |
          (32'(TWO_BRANCH) << 12);
      A_STATUS: begin
        value[3:0] = status.rx_state;
        value[4] = status.acq_done;
        value[5] = status.search_done;
        value[6] = status.track_lock;
        value[7] = status.tps_lock;
        value[8] = status.asleep;
        value[13:12] = status.pilot_phase;
      end
      A_ACQ_RESULT:
      value = 32'(status.acq.mode) | (32'(status.acq.guard) << 4) | (32'(status.acq.quality) << 16);
      A_ACQ_TIMING: value = 32'(status.acq.symbol_start);
      A_ACQ_CFO: value = sign_extend(32'(status.acq.frac_cfo), 16);
      A_OFFSET:
      value = (sign_extend(32'(status.int_offset), 8) & 32'hFFFF) |
          (32'(status.search_metric) << 16);
      A_NCO_FREQ: value = sign_extend(32'(status.nco_freq), 24);
      A_RATE_CORR: value = 32'(status.rate_corr);
      A_GAIN: value = 32'(status.tuner_gain);
      A_WINDOW: value = 32'(status.win_pos) | (32'(status.fft_exponent) << 16);
      A_TPS_WORD0: value = status.tps_word[31:0];
      A_TPS_WORD1: value = m_tps_hold[31:0];
      A_TPS_WORD2: value = 32'(m_tps_hold[35:32]);
      A_TPS_POSITION: value = 32'(status.sym_in_frame) | (32'(status.frame) << 8);
      A_FINE_TIMING_STATUS:
      value = {
        status.ft_energy, 8'(unsigned'(status.ft_last_move)), 16'(unsigned'(status.ft_first_path))
      };
      default: value = '0;
    endcase
    if (TWO_BRANCH && word >= A_BRANCH && word < A_BRANCH + 16 * ANTENNAS) begin
      value = branch_read((word - A_BRANCH) / 16, ((word - A_BRANCH) % 16) / 4);
    end
    return value;
  endfunction

  function automatic bit [31:0] register_read(int word);
    case (target_of(
        word
    ))
      R_READ_ONLY: return status_read(word);
      R_CTRL: return m_word[A_CTRL/4] | (32'(m_swap_pending) << 8) | (32'(m_bank) << 9);
      R_IRQ_STATUS: return 32'(m_irq_status);
      R_IRQ_ENABLE: return 32'(m_irq_enable);
      R_COUNTER: return 32'(m_count[(word-A_COUNTER)/4]);
      default: return m_word[word/4];
    endcase
  endfunction

  // settings the applied copy shows on the cfg port
  function automatic msh_cfg_t expected_cfg();
    msh_cfg_t c;
    bit [31:0] w;
    c = '0;
    c.run = m_word[A_CTRL/4][0];
    c.warm_start = m_word[A_SLEEP/4][8];
    c.wake_time = m_word[A_WAKE_TIME/4];
    c.tuner_lead = m_word[A_TUNER_LEAD/4][23:0];
    c.drain_timeout = m_word[A_DRAIN_TIMEOUT/4][23:0];
    w = m_applied[A_MODE/4];
    c.bandwidth = msh_bandwidth_e'(w[1:0]);
    c.mode_auto = w[4];
    c.mode = msh_mode_e'(w[9:8]);
    c.guard_auto = w[12];
    c.guard = msh_guard_e'(w[17:16]);
    c.carriers_2k = CAR_IDX_W'(m_applied[A_CARRIERS_2K/4]);
    c.carriers_4k = CAR_IDX_W'(m_applied[A_CARRIERS_4K/4]);
    c.carriers_8k = CAR_IDX_W'(m_applied[A_CARRIERS_8K/4]);
    c.cp_base_2k = CP_MAP_ADDR_W'(m_applied[A_CP_LIST_2K/4]);
    c.cp_len_2k = (CP_MAP_ADDR_W + 1)'(m_applied[A_CP_LIST_2K/4] >> 16);
    c.cp_base_4k = CP_MAP_ADDR_W'(m_applied[A_CP_LIST_4K/4]);
    c.cp_len_4k = (CP_MAP_ADDR_W + 1)'(m_applied[A_CP_LIST_4K/4] >> 16);
    c.cp_base_8k = CP_MAP_ADDR_W'(m_applied[A_CP_LIST_8K/4]);
    c.cp_len_8k = (CP_MAP_ADDR_W + 1)'(m_applied[A_CP_LIST_8K/4] >> 16);
    c.tps_base_2k = TPS_MAP_ADDR_W'(m_applied[A_TPS_LIST_2K/4]);
    c.tps_len_2k = (TPS_MAP_ADDR_W + 1)'(m_applied[A_TPS_LIST_2K/4] >> 16);
    c.tps_base_4k = TPS_MAP_ADDR_W'(m_applied[A_TPS_LIST_4K/4]);
    c.tps_len_4k = (TPS_MAP_ADDR_W + 1)'(m_applied[A_TPS_LIST_4K/4] >> 16);
    c.tps_base_8k = TPS_MAP_ADDR_W'(m_applied[A_TPS_LIST_8K/4]);
    c.tps_len_8k = (TPS_MAP_ADDR_W + 1)'(m_applied[A_TPS_LIST_8K/4] >> 16);
    c.prbs_poly = m_applied[A_PRBS/4][15:0];
    c.prbs_seed = m_applied[A_PRBS/4][31:16];
    c.pilot_boost = m_applied[A_PILOT_BOOST/4][15:0];
    w = m_applied[A_COND/4];
    c.dc_enable = w[0];
    c.iq_enable = w[1];
    c.agc_enable = w[2];
    c.agc_shift = w[7:4];
    c.agc_manual_gain = w[25:16];
    c.agc_target = m_applied[A_AGC_TARGET/4][15:0];
    c.nco_offset = m_applied[A_NCO_OFFSET/4][23:0];
    c.rate_nominal = m_applied[A_RATE_NOMINAL/4];
    c.acq_mode_threshold = m_applied[A_ACQ/4][15:0];
    c.acq_guard_threshold = m_applied[A_ACQ/4][31:16];
    c.acq_timeout = m_applied[A_ACQ_TIMEOUT/4][7:0];
    w = m_applied[A_SEARCH/4];
    c.search_span = w[6:0];
    c.search_ratio = w[15:8];
    c.search_retries = w[19:16];
    c.search_coherence = w[27:20];
    w = m_applied[A_LOOPS/4];
    c.carrier_kp_shift = w[3:0];
    c.carrier_ki_shift = w[7:4];
    c.sampling_kp_shift = w[11:8];
    c.sampling_ki_shift = w[15:12];
    c.lock_loss_count = w[23:16];
    c.move_bound = m_applied[A_FINE_TIMING/4][6:0];
    c.ft_threshold = m_applied[A_FINE_TIMING/4][31:16];
    c.ft_margin = m_applied[A_FT_MARGIN/4][23:0];
    c.freq_interp = msh_freq_interp_e'(m_applied[A_EQUALIZER/4][1:0]);
    c.csi_scale = m_applied[A_EQUALIZER/4][31:16];
    c.tps_parity_poly = {1'b0, m_applied[A_TPS/4][13:0]};
    c.tps_loss_count = m_applied[A_TPS/4][23:16];
    c.branch_enable = msh_branch_mask_t'(m_branch_applied);
    c.settle = m_applied[A_DIVERSITY/4][7:0];
    c.noise_avg = m_applied[A_DIVERSITY/4][10:8];
    c.snr_floor = m_applied[A_DIVERSITY/4][31:16];
    return c;
  endfunction

  task automatic model_hard_reset();
    for (int i = 0; i < 64; i++) begin
      m_word[i] = reset_value(i * 4);
      m_applied[i] = reset_value(i * 4);
    end
    m_branch_applied = reset_value(A_BRANCH_ENABLE);
    m_swap_pending = 1'b0;
    m_bank = 1'b0;
    foreach (m_count[i]) m_count[i] = '0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_irq = 1'b0;
    m_tps_hold = '0;
    m_sleep_pulse = 1'b0;
    m_wake_pulse = 1'b0;
    m_ready = 1'b0;
    m_phase = 0;
    m_cp_first = 1'b1;
    m_cp_after_write = 1'b0;
    foreach (m_port_expect_valid[p]) m_port_expect_valid[p] = 1'b0;
    foreach (m_prefilter[t]) begin
      m_prefilter[t] = PREFILTER_RESET_SET[t];
      m_prefilter_known[t] = 1'b1;
    end
  endtask

  // outcome of a write in its first access cycle
  function automatic bit write_refused(int addr, bit [31:0] data, bit [3:0] strb);
    int word;
    bit [31:0] merged;
    word = addr & ~3;
    case (target_of(
        word
    ))
      R_NONE, R_READ_ONLY, M_WIENER_ACTIVE: return 1'b1;
      M_CP, M_TPS, M_PREFILTER: return m_word[A_CTRL/4][0];
      M_WIENER: return m_swap_pending;
      R_STAGED: begin
        merged = (m_word[word/4] & ~lane_mask(strb)) | (data & lane_mask(strb));
        return setting_refused(word, merged);
      end
      default: return 1'b0;
    endcase
  endfunction

  task automatic register_write(int addr, bit [31:0] data, bit [3:0] strb);
    int word;
    bit [31:0] lanes;
    bit [31:0] merged;
    word   = addr & ~3;
    lanes  = lane_mask(strb);
    merged = (register_read(word) & ~lanes) | (data & lanes);
    case (target_of(
        word
    ))
      R_STAGED, R_NOW: m_word[word/4] = merged & field_mask(word);
      R_CTRL: begin
        m_word[word/4] = merged & field_mask(word);
        step_swap_request = strb[1] && data[8];
      end
      R_SLEEP: begin
        m_word[word/4] = merged & field_mask(word);
        step_sleep = strb[0] && data[0] && !data[1];
        step_wake = strb[0] && data[1];
      end
      R_IRQ_STATUS: step_irq_clear = 16'(data & lanes);
      R_IRQ_ENABLE: m_irq_enable = 16'(merged);
      R_COUNTER: step_counter_clear[(word-A_COUNTER)/4] = 1'b1;
      default: ;
    endcase
  endtask

  task automatic map_write(int addr, bit [31:0] data);
    int index;
    index = ((addr & ~3) & 'h1FF) / 4;
    case (target_of(
        addr
    ))
      M_CP: begin
        index = (addr - A_MAP_CP) / 4;
        m_cp[index] = CAR_IDX_W'(data);
        m_cp_known[index] = 1'b1;
        step_cp_write = 1'b1;
      end
      M_TPS: begin
        index = (addr - A_MAP_TPS) / 4;
        m_tps[index] = CAR_IDX_W'(data);
        m_tps_known[index] = 1'b1;
      end
      M_PREFILTER: begin
        index = (addr - A_MAP_PREFILTER) / 4;
        m_prefilter[index] = COEF_W'(data);
        m_prefilter_known[index] = 1'b1;
      end
      M_WIENER: begin
        index = (addr - A_MAP_WIENER) / 4;
        m_wiener[!m_bank][index] = COEF_W'(data);
        m_wiener_known[!m_bank][index] = 1'b1;
      end
      default: ;
    endcase
  endtask

  task automatic map_read(int addr);
    int index;
    m_map_rdata = '0;
    m_map_rdata_known = 1'b1;
    case (target_of(
        addr
    ))
      M_CP: begin
        index = (addr - A_MAP_CP) / 4;
        m_map_rdata = 32'(m_cp[index]);
        m_map_rdata_known = m_cp_known[index];
      end
      M_TPS: begin
        index = (addr - A_MAP_TPS) / 4;
        m_map_rdata = 32'(m_tps[index]);
        m_map_rdata_known = m_tps_known[index];
      end
      M_PREFILTER: begin
        index = (addr - A_MAP_PREFILTER) / 4;
        m_map_rdata = 32'(m_prefilter[index]);
        m_map_rdata_known = m_prefilter_known[index];
      end
      M_WIENER: begin
        index = (addr - A_MAP_WIENER) / 4;
        m_map_rdata = 32'(m_wiener[!m_bank][index]);
        m_map_rdata_known = m_wiener_known[!m_bank][index];
      end
      M_WIENER_ACTIVE: begin
        index = (addr - A_MAP_WIENER_ACTIVE) / 4;
        m_map_rdata = 32'(m_wiener[m_bank][index]);
        m_map_rdata_known = m_wiener_known[m_bank][index];
      end
      default: ;
    endcase
  endtask

  function automatic bit map_taken(target_e target, bit write);
    bit busy0;
    bit busy1;
    if (target != M_CP || !CP_IN_SRAM) return 1'b1;
    busy0 = m_cp_first || m_cp_after_write || seq_map_cp_addr != m_cp_previous[0];
    busy1 = m_cp_first || m_cp_after_write || track_map_cp_addr != m_cp_previous[1];
    return write ? (!busy0 && !busy1) : (!busy0 || !busy1);
  endfunction

  task automatic check_ports();
    bit [31:0] actual[PORTS];
    actual[PORT_SEQ_CP] = 32'(map_seq_cp_data);
    actual[PORT_TRACK_CP] = 32'(map_track_cp_data);
    actual[PORT_SEQ_TPS] = 32'(map_seq_tps_data);
    actual[PORT_TRACK_TPS] = 32'(map_track_tps_data);
    actual[PORT_WIENER] = 32'(map_ce_wiener_data);
    for (int p = 0; p < PORTS; p++) begin
      if (m_port_expect_valid[p]) begin
        checks_port++;
        if (actual[p] !== m_port_expect[p]) begin
          fail($sformatf("read port %0d gave %h, expected %h", p, actual[p], m_port_expect[p]));
        end
      end
    end
    for (int t = 0; t < PREFILTER_TAPS; t++) begin
      if (m_prefilter_known[t]) begin
        checks_port++;
        if (map_rsmp_coef[t] !== m_prefilter[t]) begin
          fail($sformatf("prefilter tap %0d is %h, expected %h", t, map_rsmp_coef[t], m_prefilter[t]
               ));
        end
      end
    end
  endtask

  task automatic next_port_expectations();
    m_port_expect[PORT_SEQ_CP] = 32'(m_cp[seq_map_cp_addr]);
    m_port_expect_valid[PORT_SEQ_CP] = m_cp_known[seq_map_cp_addr];
    m_port_expect[PORT_TRACK_CP] = 32'(m_cp[track_map_cp_addr]);
    m_port_expect_valid[PORT_TRACK_CP] = m_cp_known[track_map_cp_addr];
    m_port_expect[PORT_SEQ_TPS] = 32'(m_tps[seq_map_tps_addr]);
    m_port_expect_valid[PORT_SEQ_TPS] = m_tps_known[seq_map_tps_addr];
    m_port_expect[PORT_TRACK_TPS] = 32'(m_tps[track_map_tps_addr]);
    m_port_expect_valid[PORT_TRACK_TPS] = m_tps_known[track_map_tps_addr];
    m_port_expect[PORT_WIENER] = 32'(m_wiener[m_bank][ce_map_wiener_addr]);
    m_port_expect_valid[PORT_WIENER] = m_wiener_known[m_bank][ce_map_wiener_addr];
  endtask

  // one clock of the model: check what the design shows now, then take the clock edge
  task automatic model_clock();
    bit window;
    bit access;
    bit expect_ready;
    bit expect_error;
    bit [31:0] expect_data;
    bit expect_data_known;
    target_e target;
    int word;
    bit irq_next;
    msh_cfg_t expect_cfg;

    step_irq_clear = '0;
    step_counter_clear = '0;
    step_swap_request = 1'b0;
    step_sleep = 1'b0;
    step_wake = 1'b0;
    step_tps_capture = 1'b0;
    step_cp_write = 1'b0;

    // outputs of the current clock
    expect_cfg = expected_cfg();
    checks_cfg++;
    if (cfg !== expect_cfg) fail($sformatf("cfg is %h, expected %h", cfg, expect_cfg));
    checks_output++;
    if (reg_track_branch_enable !== msh_branch_mask_t'(m_branch_applied)) begin
      fail($sformatf(
           "applied branch mask %b, expected %b", reg_track_branch_enable, m_branch_applied));
    end
    checks_output++;
    if (soft_reset !== m_word[A_CTRL/4][1]) fail("soft_reset differs");
    if (sleep_request !== m_sleep_pulse) fail("sleep_request differs");
    if (wake_request !== m_wake_pulse) fail("wake_request differs");
    if (irq !== m_irq) fail($sformatf("irq is %b, expected %b", irq, m_irq));
    check_ports();

    // consumer reads of this clock see the maps before this clock's writes
    next_port_expectations();
    irq_next = |(m_irq_status & m_irq_enable);

    window = sym_boundary || !m_word[A_CTRL/4][0] || rx_stopped;
    access = psel && penable && m_ready;
    expect_ready = 1'b0;
    expect_error = 1'b0;
    expect_data = '0;
    expect_data_known = 1'b0;
    word = int'(paddr) & ~3;
    target = target_of(word);

    // APB transfer
    if (access) begin
      if (m_phase == 0) begin
        if (pwrite && write_refused(word, pwdata, pstrb) || target == R_NONE) begin
          expect_ready = 1'b1;
          expect_error = 1'b1;
        end else if (target < M_CP) begin
          expect_ready = 1'b1;
          if (pwrite) begin
            register_write(word, pwdata, pstrb);
          end else begin
            expect_data = register_read(word);
            expect_data_known = 1'b1;
            step_tps_capture = word == A_TPS_WORD0;
          end
        end else if (map_taken(target, pwrite)) begin
          if (pwrite) map_write(word, pwdata);
          m_phase = 1;
        end
      end else if (m_phase == 1) begin
        if (!pwrite) map_read(word);
        m_phase = 2;
      end else begin
        expect_ready = 1'b1;
        expect_data = m_map_rdata;
        expect_data_known = m_map_rdata_known;
        m_phase = 0;
      end
    end

    checks_response++;
    if (pready !== expect_ready) begin
      fail($sformatf("pready is %b, expected %b at %h", pready, expect_ready, paddr));
    end else if (expect_ready) begin
      if (pslverr !== expect_error) begin
        fail($sformatf(
             "pslverr is %b, expected %b at %h write %b", pslverr, expect_error, paddr, pwrite));
      end
      if (!pwrite && !expect_error && expect_data_known) begin
        checks_read++;
        if (prdata !== expect_data) begin
          fail($sformatf("read of %h gave %h, expected %h", paddr, prdata, expect_data));
        end
      end
    end

    // clock edge
    if (step_tps_capture) m_tps_hold = status.tps_word[67:32];
    if (window && (m_swap_pending || step_swap_request)) begin
      m_bank = !m_bank;
      m_swap_pending = 1'b0;
    end else if (step_swap_request) begin
      m_swap_pending = 1'b1;
    end
    if (window) m_applied = m_word;
    if (window || track_reg_attempt) m_branch_applied = m_word[A_BRANCH_ENABLE/4];

    m_irq_status = (m_irq_status & ~step_irq_clear) | 16'(events);
    for (int i = 0; i < 16; i++) begin
      if (step_counter_clear[i]) m_count[i] = 16'(events[i]);
      else if (events[i] && m_count[i] != 16'hFFFF) m_count[i]++;
    end
    m_irq = irq_next;
    m_sleep_pulse = step_sleep;
    m_wake_pulse = step_wake;

    m_cp_previous[0] = seq_map_cp_addr;
    m_cp_previous[1] = track_map_cp_addr;
    m_cp_first = 1'b0;
    m_cp_after_write = step_cp_write;
    m_ready = 1'b1;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      checks_response++;
      if (pready !== 1'b0) fail("pready high in reset");
      model_hard_reset();
    end else begin
      model_clock();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus

  int boundary_percent;
  int attempt_percent;
  bit manual_attempt;
  int stopped_toggle_permille;
  int event_percent;
  int status_percent;
  int port_move_percent[PORTS];
  bit [15:0] event_force;
  bit manual_boundary;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    sym_boundary = 1'b0;
    track_reg_attempt = 1'b0;
    rx_stopped = 1'b0;
    status = '0;
    events = '0;
    seq_map_cp_addr = '0;
    track_map_cp_addr = '0;
    seq_map_tps_addr = '0;
    track_map_tps_addr = '0;
    ce_map_wiener_addr = '0;
  end

  always @(negedge clk) begin
    if (!manual_boundary) sym_boundary <= chance(boundary_percent);
    if (!manual_attempt) track_reg_attempt <= chance(attempt_percent);
    if (random_below(1000) < stopped_toggle_permille) rx_stopped <= !rx_stopped;
    for (int i = 0; i < EVENT_COUNT; i++) begin
      events[i] <= event_force[i] || chance(event_percent);
    end
    if (chance(status_percent)) begin
      status <= random_status();
    end
    if (chance(port_move_percent[PORT_SEQ_CP])) seq_map_cp_addr <= CP_MAP_ADDR_W'(random32());
    if (chance(port_move_percent[PORT_TRACK_CP])) track_map_cp_addr <= CP_MAP_ADDR_W'(random32());
    if (chance(port_move_percent[PORT_SEQ_TPS])) seq_map_tps_addr <= TPS_MAP_ADDR_W'(random32());
    if (chance(port_move_percent[PORT_TRACK_TPS]))
      track_map_tps_addr <= TPS_MAP_ADDR_W'(random32());
    if (chance(port_move_percent[PORT_WIENER])) ce_map_wiener_addr <= WIENER_ADDR_W'(random32());
  end

  function automatic msh_status_t random_status();
    logic [$bits(msh_status_t)-1:0] value;
    for (int b = 0; b < $bits(msh_status_t); b++) value[b] = random32() % 2 == 1;
    return value;
  endfunction

  bit apb_aborted;
  bit apb_chain;
  bit apb_held;

  task automatic quiet_stimulus();
    boundary_percent = 0;
    attempt_percent = 0;
    manual_attempt = 1'b0;
    stopped_toggle_permille = 0;
    event_percent = 0;
    status_percent = 0;
    foreach (port_move_percent[p]) port_move_percent[p] = 0;
    event_force = '0;
    manual_boundary = 1'b0;
    idle(0);
  endtask

  // idle clocks, after closing a bus that the last transfer held
  task automatic idle(int clocks);
    if (apb_held) begin
      psel <= 1'b0;
      apb_held = 1'b0;
    end
    repeat (clocks) @(negedge clk);
  endtask

  // One APB4 transfer, with its setup in the clock after the call's negedge. With apb_chain set,
  // psel stays high after the completion and the next call must follow in the same negedge, so
  // its setup phase comes in the clock right after this transfer's access phase.
  task automatic apb_transfer(bit write, int addr, bit [31:0] data, bit [3:0] strb,
                              output bit [31:0] rdata, output bit error);
    int waited;
    apb_aborted = 1'b0;
    if (!apb_held) @(negedge clk);
    apb_held = 1'b0;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= APB_ADDR_W'(addr);
    pwdata <= write ? data : random32();
    pstrb <= write ? strb : 4'b0000;
    pprot <= 3'(random32());
    @(negedge clk);
    penable <= 1'b1;
    waited = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        apb_aborted = 1'b1;
        break;
      end
      if (pready) break;
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "transfer at %h never completed", addr);
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    penable <= 1'b0;
    if (apb_chain && !apb_aborted) apb_held = 1'b1;
    else psel <= 1'b0;
    apb_chain = 1'b0;
  endtask

  // a held bus must be taken by the next setup before the clock edge
  always @(posedge clk) begin
    if (apb_held) fail("psel held after a completion with no transfer following");
  end

  // setup phases right after a completion
  int unsigned count_back_to_back;
  bit completed_before;
  always @(posedge clk) begin
    if (rst_n && completed_before && psel && !penable) count_back_to_back++;
    completed_before = rst_n && psel && penable && pready;
  end

  bit [31:0] last_rdata;
  bit last_error;

  int back_to_back_percent = 35;

  // Transfers of random traffic, back-to-back or after 1 to 4 idle clocks. After a back-to-back
  // one the next action must be a transfer, idle() or quiet_stimulus(), which closes the bus.
  task automatic traffic_transfer(bit write, int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    int gap;
    if (chance(back_to_back_percent)) gap = 0;
    else if (chance(50)) gap = 1;
    else gap = 2 + random_below(3);
    apb_chain = gap == 0;
    apb_transfer(write, addr, data, strb, last_rdata, last_error);
    if (gap > 1) idle(gap - 1);
  endtask

  task automatic traffic_write(int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    traffic_transfer(1'b1, addr, data, strb);
  endtask

  task automatic traffic_read(int addr);
    traffic_transfer(1'b0, addr, 32'h0, 4'h0);
  endtask

  task automatic write_register(int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    apb_transfer(1'b1, addr, data, strb, last_rdata, last_error);
  endtask

  task automatic read_register(int addr);
    apb_transfer(1'b0, addr, 32'h0, 4'h0, last_rdata, last_error);
  endtask

  task automatic expect_error(bit expected, string what);
    if (last_error !== expected)
      fail($sformatf("%s: pslverr %b, expected %b", what, last_error, expected));
  endtask

  task automatic hard_reset(int clocks);
    @(negedge clk);
    rst_n <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests

  int settings_list[$];
  int all_registers[$];

  task automatic build_lists();
    settings_list = {
      A_CTRL,
      A_MODE,
      A_CARRIERS_2K,
      A_CARRIERS_4K,
      A_CARRIERS_8K,
      A_CP_LIST_2K,
      A_CP_LIST_4K,
      A_CP_LIST_8K,
      A_TPS_LIST_2K,
      A_TPS_LIST_4K,
      A_TPS_LIST_8K,
      A_PRBS,
      A_PILOT_BOOST,
      A_COND,
      A_AGC_TARGET,
      A_NCO_OFFSET,
      A_RATE_NOMINAL,
      A_ACQ,
      A_ACQ_TIMEOUT,
      A_SEARCH,
      A_LOOPS,
      A_FINE_TIMING,
      A_FT_MARGIN,
      A_EQUALIZER,
      A_TPS,
      A_WAKE_TIME,
      A_TUNER_LEAD,
      A_DRAIN_TIMEOUT,
      A_SLEEP,
      A_IRQ_ENABLE,
      A_BRANCH_ENABLE
    };
    if (TWO_BRANCH) settings_list.push_back(A_DIVERSITY);
    all_registers = settings_list;
    all_registers = {
      all_registers,
      A_ID,
      A_BUILD,
      A_STATUS,
      A_ACQ_RESULT,
      A_ACQ_TIMING,
      A_ACQ_CFO,
      A_OFFSET,
      A_NCO_FREQ,
      A_RATE_CORR,
      A_GAIN,
      A_WINDOW,
      A_TPS_WORD0,
      A_TPS_WORD1,
      A_TPS_WORD2,
      A_TPS_POSITION,
      A_FINE_TIMING_STATUS,
      A_IRQ_STATUS
    };
    for (int i = 0; i < 16; i++) all_registers.push_back(A_COUNTER + 4 * i);
    if (TWO_BRANCH) begin
      for (int i = 0; i < 4 * ANTENNAS; i++) all_registers.push_back(A_BRANCH + 4 * i);
    end
  endtask

  // every register reads its reset value, including the doc's fixed values
  task automatic test_reset_values();
    msh_cfg_t reset_cfg;
    quiet_stimulus();
    status_percent = 50;
    foreach (all_registers[i]) read_register(all_registers[i]);
    read_register(A_ID);
    if (last_rdata !== 32'h4D53_4801) fail("ID value");
    read_register(A_PRBS);
    if (last_rdata !== 32'h07FF_00A0) fail("PRBS reset value");
    reset_cfg = cfg;
    if (reset_cfg.tps_parity_poly !== 15'h0377) fail("parity polynomial reset");
    if (reset_cfg.rate_nominal !== 32'h7000_0000) fail("nominal rate reset");
    if (reset_cfg.pilot_boost !== 16'h5555) fail("pilot boost reset");
  endtask

  // every settings register with all ones, all zeros, random values and random strobes
  task automatic test_masks();
    quiet_stimulus();
    foreach (settings_list[i]) begin
      if (settings_list[i] == A_CTRL) continue;
      write_register(settings_list[i], 32'hFFFF_FFFF);
      read_register(settings_list[i]);
      write_register(settings_list[i], 32'h0000_0000);
      read_register(settings_list[i]);
      repeat (6) begin
        write_register(settings_list[i], random32(), 4'(random32()));
        read_register(settings_list[i]);
      end
      write_register(settings_list[i], reset_value(settings_list[i]));
    end
    write_register(A_IRQ_ENABLE, 32'h0);
    write_register(A_CTRL, 32'h0000_0002);
    read_register(A_CTRL);
    write_register(A_CTRL, 32'h0000_0000);
  endtask

  // staged settings wait for the boundary while running and apply at once while stopped
  task automatic test_shadow();
    bit [1:0] old_bandwidth;
    quiet_stimulus();
    manual_boundary = 1'b1;
    write_register(A_MODE, 32'h0000_0001);
    idle(1);
    if (cfg.bandwidth !== BW_7MHZ) fail("stopped write not applied at once");
    write_register(A_CTRL, 32'h1);
    old_bandwidth = cfg.bandwidth;
    write_register(A_MODE, 32'h0000_0003);
    write_register(A_RATE_NOMINAL, 32'h8000_0000);
    idle(20);
    if (cfg.bandwidth !== old_bandwidth) fail("staged write applied before the boundary");
    if (cfg.rate_nominal !== 32'h7000_0000) fail("staged rate applied before the boundary");
    @(negedge clk);
    sym_boundary <= 1'b1;
    @(negedge clk);
    sym_boundary <= 1'b0;
    if (cfg.bandwidth !== BW_5MHZ) fail("staged write not applied at the boundary");
    if (cfg.rate_nominal !== 32'h8000_0000) fail("staged rate not applied at the boundary");

    // write completing in the boundary clock joins that apply
    write_boundary_same_clock(A_MODE, 32'h0000_0002);
    idle(1);
    if (cfg.bandwidth !== BW_6MHZ) fail("write in the boundary clock missed the apply");

    // rx_stopped applies at once
    write_register(A_MODE, 32'h0000_0000);
    idle(3);
    if (cfg.bandwidth !== BW_6MHZ) fail("applied without boundary");
    @(negedge clk);
    rx_stopped <= 1'b1;
    @(negedge clk);
    rx_stopped <= 1'b0;
    if (cfg.bandwidth !== BW_8MHZ) fail("rx_stopped did not apply");

    // run low applies at once
    write_register(A_MODE, 32'h0000_0001);
    idle(3);
    if (cfg.bandwidth !== BW_8MHZ) fail("applied while running");
    write_register(A_CTRL, 32'h0);
    idle(2);
    if (cfg.bandwidth !== BW_7MHZ) fail("stop did not apply");
    write_register(A_MODE, reset_value(A_MODE));
    write_register(A_RATE_NOMINAL, reset_value(A_RATE_NOMINAL));
    manual_boundary = 1'b0;
  endtask

  task automatic write_boundary_same_clock(int addr, bit [31:0] data);
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= APB_ADDR_W'(addr);
    pwdata <= data;
    pstrb <= 4'hF;
    @(negedge clk);
    penable <= 1'b1;
    sym_boundary <= 1'b1;
    @(posedge clk);
    if (!pready) fail("register write waited");
    @(negedge clk);
    sym_boundary <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // each refusal of the register chapter, and nothing changes
  task automatic test_errors();
    int unmapped[$];
    quiet_stimulus();
    manual_boundary = 1'b1;
    unmapped = {
      'h01C,
      'h048,
      'h094,
      'h098,
      'h0FC,
      'h134,
      'h148,
      'h17C,
      'h1C0,
      'h1CC,
      'h1DC,
      'h0FFC,
      A_MAP_CP + 4 * CP_MAP_DEPTH,
      A_MAP_TPS + 4 * TPS_MAP_DEPTH,
      A_MAP_PREFILTER + 4 * PREFILTER_TAPS,
      A_MAP_WIENER_ACTIVE + 4 * WIENER_DEPTH,
      'h3FFC
    };
    foreach (unmapped[i]) begin
      if (target_of(unmapped[i]) != R_NONE) continue;
      read_register(unmapped[i]);
      expect_error(1'b1, "unmapped read");
      write_register(unmapped[i], 32'hFFFF_FFFF);
      expect_error(1'b1, "unmapped write");
    end
    foreach (all_registers[i]) begin
      if (target_of(all_registers[i]) == R_READ_ONLY) begin
        write_register(all_registers[i], 32'hA5A5_5A5A);
        expect_error(1'b1, "read-only write");
      end
    end
    write_register(A_MAP_WIENER_ACTIVE, 32'h1234);
    expect_error(1'b1, "active Wiener bank write");

    // build checks
    write_register(A_MODE, 32'h0000_1310);
    expect_error(1'b1, "mode 3");
    write_register(A_MODE, 32'((MAX_MODE + 1) << 8) | 32'h1010);
    expect_error(1'b1, "mode beyond the build");
    write_register(A_MODE, 32'(MAX_MODE << 8) | 32'h1010);
    expect_error(1'b0, "largest mode");
    write_register(A_CARRIERS_2K, 32'(K_CAP + 1));
    expect_error(1'b1, "carriers above K_CAP");
    write_register(A_CARRIERS_8K, 32'(K_CAP));
    expect_error(1'b0, "carriers at K_CAP");
    write_register(A_CARRIERS_4K, 32'h0000_FFFF, 4'b0010);
    expect_error(1'b1, "carriers upper byte");
    write_register(A_CP_LIST_2K, 32'(CP_MAP_DEPTH));
    expect_error(1'b1, "list base at the depth");
    write_register(A_CP_LIST_4K, 32'((1 << 16) | (CP_MAP_DEPTH - 1)));
    expect_error(1'b0, "list ending at the depth");
    write_register(A_CP_LIST_8K, 32'((2 << 16) | (CP_MAP_DEPTH - 1)));
    expect_error(1'b1, "list beyond the depth");
    write_register(A_TPS_LIST_2K, 32'((TPS_MAP_DEPTH + 1) << 16));
    expect_error(1'b1, "TPS list length");
    write_register(A_TPS_LIST_8K, 32'(TPS_MAP_DEPTH << 16));
    expect_error(1'b0, "TPS list whole map");
    write_register(A_SEARCH, 32'd65);
    expect_error(1'b1, "span above 64");
    write_register(A_EQUALIZER, 32'h3);
    expect_error(1'b1, "reserved interpolation");

    // map writes against a running consumer
    write_register(A_CTRL, 32'h1);
    write_register(A_MAP_CP, 32'h5);
    expect_error(1'b1, "CP write while running");
    write_register(A_MAP_TPS + 4, 32'h5);
    expect_error(1'b1, "TPS write while running");
    write_register(A_MAP_PREFILTER + 8, 32'h5);
    expect_error(1'b1, "prefilter write while running");
    write_register(A_MAP_WIENER + 8, 32'h77);
    expect_error(1'b0, "Wiener write while running");
    write_register(A_CTRL, 32'h101);
    read_register(A_CTRL);
    if (last_rdata[8] !== 1'b1) fail("swap not pending");
    write_register(A_MAP_WIENER + 8, 32'h78);
    expect_error(1'b1, "Wiener write while a swap is pending");
    @(negedge clk);
    sym_boundary <= 1'b1;
    @(negedge clk);
    sym_boundary <= 1'b0;
    write_register(A_MAP_WIENER + 8, 32'h79);
    expect_error(1'b0, "Wiener write after the swap");
    write_register(A_CTRL, 32'h0);
    foreach (settings_list[i]) read_register(settings_list[i]);
    manual_boundary = 1'b0;
  endtask

  // per-mode carrier counts at and beyond their limits, in every build
  task automatic test_carriers();
    int addr;
    int limit;
    quiet_stimulus();
    for (int mode = 0; mode < 3; mode++) begin
      addr = A_CARRIERS_2K + 4 * mode;
      if (mode <= MAX_MODE) begin
        limit = CARRIERS_LIMIT[mode];
        write_register(addr, 32'(limit));
        expect_error(1'b0, $sformatf("carriers of mode %0d at its limit", mode));
        write_register(addr, 32'(limit + 1));
        expect_error(1'b1, $sformatf("carriers of mode %0d above its limit", mode));
        read_register(addr);
        if (last_rdata !== 32'(limit)) fail("refused carrier count changed the register");
        write_register(addr, 32'h0);
        expect_error(1'b1, $sformatf("no carriers in mode %0d", mode));
        write_register(addr, 32'h1);
        expect_error(1'b0, $sformatf("one carrier in mode %0d", mode));
        write_register(addr, 32'h0001_0000 | 32'(limit));
        expect_error(1'b0, $sformatf("carriers of mode %0d with reserved bits", mode));
      end else begin
        write_register(addr, 32'(K_CAP));
        expect_error(1'b0, $sformatf("carriers of mode %0d beyond the build at K_CAP", mode));
        write_register(addr, 32'(K_CAP + 1));
        expect_error(1'b1, $sformatf("carriers of mode %0d beyond the build above K_CAP", mode));
        write_register(addr, 32'h0);
        expect_error(1'b0, $sformatf("no carriers in mode %0d beyond the build", mode));
      end
      read_register(addr);
      write_register(addr, reset_value(addr));
    end
  endtask

  // saturation at 0xFFFF, clear on write, a clear in the clock of an event
  task automatic test_counters();
    quiet_stimulus();
    event_force = 16'h0001;
    idle(65540);
    event_force = '0;
    idle(2);
    read_register(A_COUNTER);
    if (last_rdata !== 32'h0000_FFFF) fail("counter did not saturate");
    write_register(A_COUNTER, 32'h0);
    read_register(A_COUNTER);
    if (last_rdata !== 32'h0) fail("counter did not clear");
    event_force = 16'h8000;
    write_register(A_COUNTER + 4 * 15, 32'h0, 4'h0);
    event_force = '0;
    read_register(A_COUNTER + 4 * 15);
    event_percent = 5;
    repeat (200) begin
      if (chance(30)) traffic_write(A_COUNTER + 4 * random_below(16), random32(), 4'(random32()));
      else traffic_read(A_COUNTER + 4 * random_below(16));
    end
    event_percent = 0;
  endtask

  // sticky W1C status and the registered interrupt line
  task automatic test_interrupts();
    quiet_stimulus();
    write_register(A_IRQ_STATUS, 32'hFFFF);
    write_register(A_IRQ_ENABLE, 32'h0010);
    @(negedge clk);
    event_force = 16'h0010;
    @(negedge clk);
    event_force = '0;
    idle(3);
    if (irq !== 1'b1) fail("irq not raised");
    read_register(A_IRQ_STATUS);
    write_register(A_IRQ_STATUS, 32'h0010, 4'h2);
    if (irq !== 1'b1) fail("W1C in an unstrobed lane cleared");
    write_register(A_IRQ_STATUS, 32'h0010);
    idle(2);
    if (irq !== 1'b0) fail("irq not cleared");
    event_percent = 3;
    repeat (300) begin
      case (random_below(
          4
      ))
        0: traffic_write(A_IRQ_STATUS, random32(), 4'(random32()));
        1: traffic_write(A_IRQ_ENABLE, random32(), 4'(random32()));
        default: traffic_read(A_IRQ_STATUS);
      endcase
    end
    event_percent = 0;
    write_register(A_IRQ_ENABLE, 32'h0);
    write_register(A_IRQ_STATUS, 32'hFFFF);
  endtask

  // load both banks through the inactive window, swap at boundaries, read through the port
  task automatic test_wiener();
    quiet_stimulus();
    manual_boundary = 1'b1;
    port_move_percent[PORT_WIENER] = 100;
    for (int bank = 0; bank < 2; bank++) begin
      for (int i = 0; i < WIENER_DEPTH; i++) write_register(A_MAP_WIENER + 4 * i, random32());
      write_register(A_CTRL, 32'h100);
    end
    for (int i = 0; i < WIENER_DEPTH; i++) begin
      read_register(A_MAP_WIENER + 4 * i);
      read_register(A_MAP_WIENER_ACTIVE + 4 * i);
    end
    write_register(A_CTRL, 32'h1);
    repeat (6) begin
      write_register(A_MAP_WIENER + 4 * random_below(WIENER_DEPTH), random32());
      write_register(A_CTRL, 32'h101);
      write_register(A_MAP_WIENER, random32());
      idle(random_below(20));
      @(negedge clk);
      sym_boundary <= 1'b1;
      @(negedge clk);
      sym_boundary <= 1'b0;
      idle(10);
      repeat (10) traffic_read(A_MAP_WIENER_ACTIVE + 4 * random_below(WIENER_DEPTH));
    end
    write_register(A_CTRL, 32'h0);
    manual_boundary = 1'b0;
    port_move_percent[PORT_WIENER] = 0;
  endtask

  // lists and prefilter loaded while stopped, then read by every port and over APB while running
  task automatic test_map_ports();
    quiet_stimulus();
    for (int i = 0; i < CP_MAP_DEPTH; i++) write_register(A_MAP_CP + 4 * i, random32());
    for (int i = 0; i < TPS_MAP_DEPTH; i++) write_register(A_MAP_TPS + 4 * i, random32());
    for (int i = 0; i < PREFILTER_TAPS; i++) write_register(A_MAP_PREFILTER + 4 * i, random32());
    for (int i = 0; i < WIENER_DEPTH; i++) write_register(A_MAP_WIENER + 4 * i, random32());
    write_register(A_CTRL, 32'h100);
    for (int i = 0; i < CP_MAP_DEPTH; i++) read_register(A_MAP_CP + 4 * i);
    write_register(A_CTRL, 32'h1);
    foreach (port_move_percent[p]) port_move_percent[p] = 100;
    port_move_percent[PORT_TRACK_CP] = 30;
    repeat (400) begin
      case (random_below(
          4
      ))
        0: traffic_read(A_MAP_CP + 4 * random_below(CP_MAP_DEPTH));
        1: traffic_read(A_MAP_TPS + 4 * random_below(TPS_MAP_DEPTH));
        2: traffic_read(settings_list[random_below(settings_list.size())]);
        default: traffic_read(A_MAP_PREFILTER + 4 * random_below(PREFILTER_TAPS));
      endcase
    end
    port_move_percent[PORT_SEQ_CP]   = 20;
    port_move_percent[PORT_TRACK_CP] = 100;
    repeat (200) traffic_read(A_MAP_CP + 4 * random_below(CP_MAP_DEPTH));
    write_register(A_CTRL, 32'h0);
    port_move_percent[PORT_SEQ_CP]   = 50;
    port_move_percent[PORT_TRACK_CP] = 50;
    repeat (300) begin
      case (random_below(
          5
      ))
        0, 1: traffic_write(A_MAP_CP + 4 * random_below(CP_MAP_DEPTH), random32());
        2: traffic_write(A_MAP_TPS + 4 * random_below(TPS_MAP_DEPTH), random32());
        3: traffic_read(A_MAP_TPS + 4 * random_below(TPS_MAP_DEPTH));
        default: traffic_read(A_MAP_CP + 4 * random_below(CP_MAP_DEPTH));
      endcase
    end
    quiet_stimulus();
  endtask

  // sleep and wake pulses, soft reset level, TPS word through the holding register
  task automatic test_power_and_tps();
    int sleeps;
    int wakes;
    quiet_stimulus();
    write_register(A_WAKE_TIME, 32'h0012_3456);
    write_register(A_SLEEP, 32'h1);
    write_register(A_SLEEP, 32'h2);
    write_register(A_SLEEP, 32'h3);
    write_register(A_SLEEP, 32'h1, 4'h2);
    write_register(A_SLEEP, 32'h0);
    read_register(A_SLEEP);
    write_register(A_CTRL, 32'h2);
    idle(5);
    if (soft_reset !== 1'b1) fail("soft_reset not held");
    read_register(A_WAKE_TIME);
    write_register(A_CTRL, 32'h0);
    status_percent = 100;
    repeat (20) begin
      read_register(A_TPS_WORD0);
      read_register(A_TPS_WORD1);
      read_register(A_TPS_WORD2);
      read_register(A_TPS_POSITION);
      read_register(A_FINE_TIMING_STATUS);
    end
    status_percent = 0;
  endtask

  // Setup phases right after completions: a read after each write to the same register, refusals
  // between accepted transfers, map reads and writes waiting for their consumers, and a long
  // unbroken burst. A closing transfer takes the bus after each chain.
  task automatic test_back_to_back();
    int addr;
    int index;
    quiet_stimulus();
    back_to_back_percent = 100;
    foreach (settings_list[i]) begin
      if (settings_list[i] == A_CTRL) continue;
      traffic_write(settings_list[i], random32(), 4'(random32()));
      traffic_read(settings_list[i]);
    end
    foreach (all_registers[i]) begin
      if (target_of(all_registers[i]) != R_READ_ONLY) continue;
      traffic_write(all_registers[i], random32());
      traffic_read(A_PRBS);
      traffic_read(all_registers[i]);
    end
    read_register(A_PRBS);

    // maps while stopped, consumers moving
    foreach (port_move_percent[p]) port_move_percent[p] = 60;
    repeat (150) begin
      index = random_below(CP_MAP_DEPTH);
      traffic_write(A_MAP_CP + 4 * index, random32());
      traffic_read(A_MAP_CP + 4 * index);
      index = random_below(TPS_MAP_DEPTH);
      traffic_write(A_MAP_TPS + 4 * index, random32());
      traffic_read(A_MAP_TPS + 4 * index);
      traffic_read(A_MAP_CP + 4 * random_below(CP_MAP_DEPTH));
      traffic_write(A_MAP_WIENER + 4 * random_below(WIENER_DEPTH), random32());
      traffic_read(A_MAP_WIENER + 4 * random_below(WIENER_DEPTH));
      traffic_read(A_MAP_PREFILTER + 4 * random_below(PREFILTER_TAPS));
    end
    read_register(A_CTRL);

    // running: map writes refused, reads wait for both consumers, settings staged
    write_register(A_CTRL, 32'h1);
    port_move_percent[PORT_SEQ_CP] = 90;
    port_move_percent[PORT_TRACK_CP] = 90;
    boundary_percent = 5;
    status_percent = 30;
    event_percent = 3;
    repeat (150) begin
      index = random_below(CP_MAP_DEPTH);
      traffic_read(A_MAP_CP + 4 * index);
      traffic_write(A_MAP_CP + 4 * index, random32());
      traffic_read(A_MAP_CP + 4 * random_below(CP_MAP_DEPTH));
      traffic_write(settings_list[1+random_below(settings_list.size()-1)], random32());
      traffic_read(all_registers[random_below(all_registers.size())]);
      traffic_write(A_IRQ_STATUS, random32());
    end
    read_register(A_CTRL);

    // one unbroken burst over the whole address space
    boundary_percent = 2;
    stopped_toggle_permille = 20;
    foreach (port_move_percent[p]) port_move_percent[p] = 40;
    repeat (1000) random_transfer();
    quiet_stimulus();
    back_to_back_percent = 35;
    write_register(A_CTRL, 32'h0);
    write_register(A_IRQ_ENABLE, 32'h0);
  endtask

  task automatic random_transfer();
    int addr;
    bit write;
    case (random_below(
        10
    ))
      0, 1, 2: addr = settings_list[random_below(settings_list.size())];
      3: addr = all_registers[random_below(all_registers.size())];
      4: addr = A_MAP_CP + 4 * random_below(CP_MAP_DEPTH + 2);
      5: addr = A_MAP_TPS + 4 * random_below(TPS_MAP_DEPTH + 2);
      6: addr = A_MAP_PREFILTER + 4 * random_below(PREFILTER_TAPS + 2);
      7: addr = A_MAP_WIENER + 4 * random_below(2 * WIENER_DEPTH + 2);
      8: addr = random_below(1 << APB_ADDR_W);
      default: addr = A_COUNTER + 4 * random_below(16);
    endcase
    addr  = addr | random_below(4);
    write = chance(50);
    traffic_transfer(write, addr, random32(), 4'(random32()));
  endtask

  task automatic test_random(int transfers);
    quiet_stimulus();
    boundary_percent = 2;
    attempt_percent = 1;
    stopped_toggle_permille = 20;
    event_percent = 2;
    status_percent = 20;
    foreach (port_move_percent[p]) port_move_percent[p] = 40;
    repeat (transfers) random_transfer();
    quiet_stimulus();
    write_register(A_CTRL, 32'h0);
  endtask

  // Branch registers with the register chapter's values: reset, refusals, staging of the mask and
  // its apply at a boundary and at a cold attempt start, branch status, and what the one-branch
  // build maps
  task automatic pulse_attempt();
    @(negedge clk);
    track_reg_attempt <= 1'b1;
    @(negedge clk);
    track_reg_attempt <= 1'b0;
  endtask

  task automatic pulse_boundary();
    @(negedge clk);
    sym_boundary <= 1'b1;
    @(negedge clk);
    sym_boundary <= 1'b0;
  endtask

  task automatic expect_mask(int mask, string what);
    checks_output++;
    if (reg_track_branch_enable !== msh_branch_mask_t'(mask) ||
        cfg.branch_enable !== msh_branch_mask_t'(mask)) begin
      fail($sformatf(
           "%s: applied mask %b (cfg %b), expected %0d",
           what,
           reg_track_branch_enable,
           cfg.branch_enable,
           mask
           ));
    end
  endtask

  task automatic expect_read(int addr, bit [31:0] value, string what);
    read_register(addr);
    expect_error(1'b0, what);
    if (last_rdata !== value) fail($sformatf("%s: read %h, expected %h", what, last_rdata, value));
  endtask

  task automatic test_branch_registers();
    msh_status_t s;
    quiet_stimulus();
    manual_boundary = 1'b1;
    manual_attempt  = 1'b1;
    @(negedge clk);
    rx_stopped <= 1'b0;

    // Reset values
    expect_read(A_BRANCH_ENABLE, 32'h0000_0001, "BRANCH_ENABLE reset");
    expect_mask(1, "reset");
    read_register(A_BUILD);
    if (last_rdata[12] !== TWO_BRANCH) fail("BUILD.TWO_BRANCH");
    if (cfg.settle !== 8'd8 || cfg.noise_avg !== 3'd3 || cfg.snr_floor !== 16'h0400) begin
      fail("DIVERSITY reset on the cfg port");
    end

    // Refusals that hold in both builds
    write_register(A_BRANCH_ENABLE, 32'h0);
    expect_error(1'b1, "empty mask");
    write_register(A_BRANCH_ENABLE, 32'h1);
    expect_error(1'b0, "mask 1");
    write_register(A_BRANCH_ENABLE, 32'h4);
    expect_error(1'b1, "mask with bit 2 only, ENABLE 0");

    if (!TWO_BRANCH) begin
      write_register(A_BRANCH_ENABLE, 32'h2);
      expect_error(1'b1, "mask for a branch the build lacks");
      write_register(A_BRANCH_ENABLE, 32'h3);
      expect_error(1'b1, "mask 3 in the one-branch build");
      expect_read(A_BRANCH_ENABLE, 32'h0000_0001, "BRANCH_ENABLE after refusals");
      read_register(A_DIVERSITY);
      expect_error(1'b1, "DIVERSITY read in the one-branch build");
      write_register(A_DIVERSITY, 32'h0400_0308);
      expect_error(1'b1, "DIVERSITY write in the one-branch build");
      for (int addr = A_BRANCH; addr < A_BRANCH + 32; addr += 4) begin
        read_register(addr);
        expect_error(1'b1, "branch status read in the one-branch build");
      end
      expect_mask(1, "one-branch build");
    end else begin
      expect_read(A_DIVERSITY, 32'h0400_0308, "DIVERSITY reset");
      write_register(A_DIVERSITY, 32'h1234_0700);
      expect_error(1'b1, "SETTLE 0");
      expect_read(A_DIVERSITY, 32'h0400_0308, "DIVERSITY after a refusal");

      // Staged while running: read back at once, applied at a boundary
      write_register(A_CTRL, 32'h1);
      write_register(A_BRANCH_ENABLE, 32'h3);
      expect_error(1'b0, "mask 3");
      expect_read(A_BRANCH_ENABLE, 32'h0000_0003, "staging copy");
      write_register(A_DIVERSITY, 32'h0800_0510);
      idle(10);
      expect_mask(1, "before the boundary");
      if (cfg.settle !== 8'd8) fail("DIVERSITY applied before the boundary");
      pulse_boundary();
      expect_mask(3, "after the boundary");
      if (cfg.settle !== 8'h10 || cfg.noise_avg !== 3'd5 || cfg.snr_floor !== 16'h0800) begin
        fail("DIVERSITY not applied at the boundary");
      end

      // Applied at a cold attempt start, which leaves the other settings staged
      write_register(A_BRANCH_ENABLE, 32'h2);
      write_register(A_DIVERSITY, 32'h0400_0301);
      idle(5);
      expect_mask(3, "before the attempt");
      pulse_attempt();
      expect_mask(2, "after the attempt start");
      if (cfg.settle !== 8'h10) fail("DIVERSITY applied at an attempt start");
      pulse_boundary();
      if (cfg.settle !== 8'h01) fail("DIVERSITY not applied at the next boundary");

      // Reserved bits are dropped
      write_register(A_BRANCH_ENABLE, 32'hFFFF_FFF1);
      expect_error(1'b0, "mask 1 with reserved bits");
      expect_read(A_BRANCH_ENABLE, 32'h0000_0001, "reserved bits read 0");
      pulse_attempt();
      expect_mask(1, "mask 1 at an attempt start");

      // Branch status read back
      s = '0;
      s.branch[0].gain = 10'h155;
      s.branch[0].state.state = BRANCH_IN_SERVICE;
      s.branch[0].state.disable_pending = 1'b1;
      s.branch[0].averaged = 1'b1;
      s.branch[0].weight = 16'h6666;
      s.branch[0].level = -16'sd300;
      s.branch[0].noise = 32'h8765_4321;
      s.branch[0].pilot = 32'h0BAD_F00D;
      s.branch[1].gain = 10'h2AA;
      s.branch[1].state.state = BRANCH_OFF;
      s.branch[1].qualified = 1'b1;
      s.branch[1].weight = 16'h1234;
      s.branch[1].level = 16'sd1000;
      s.branch[1].noise = 32'h1;
      s.branch[1].pilot = 32'h2;
      status = s;
      expect_read(A_BRANCH + 0, 32'h6666_7555, "BRANCH0_STATUS in service, disable pending");
      expect_read(A_BRANCH + 4, 32'h0000_FED4, "BRANCH0_LEVEL");
      expect_read(A_BRANCH + 8, 32'h8765_4321, "BRANCH0_NOISE");
      expect_read(A_BRANCH + 12, 32'h0BAD_F00D, "BRANCH0_PILOT");
      expect_read(A_BRANCH + 16, 32'h0000_82AA, "BRANCH1_STATUS off, weight hidden");
      expect_read(A_BRANCH + 20, 32'h0000_03E8, "BRANCH1_LEVEL");
      expect_read(A_BRANCH + 24, 32'h0000_0001, "BRANCH1_NOISE");
      expect_read(A_BRANCH + 28, 32'h0000_0002, "BRANCH1_PILOT");
      s.branch[1].state.state = BRANCH_SETTLING;
      status = s;
      expect_read(A_BRANCH + 16, 32'h1234_8EAA, "BRANCH1_STATUS settling");
      s.branch[1].state.state = BRANCH_CAPTURING;
      status = s;
      expect_read(A_BRANCH + 16, 32'h1234_86AA, "BRANCH1_STATUS capturing");
      for (int addr = A_BRANCH; addr < A_BRANCH + 32; addr += 4) begin
        write_register(addr, 32'h0);
        expect_error(1'b1, "branch status write");
      end
      read_register(A_BRANCH + 32);
      expect_error(1'b1, "beyond the branch status");
      write_register(A_DIVERSITY, 32'h0400_0308);
      write_register(A_CTRL, 32'h0);
      status = '0;
    end
    manual_boundary = 1'b0;
    manual_attempt  = 1'b0;
  endtask

  // hard reset in the middle of traffic, then an access in the first clock after it
  task automatic test_reset_in_traffic(int rounds);
    for (int round = 0; round < rounds; round++) begin
      quiet_stimulus();
      boundary_percent = 3;
      event_percent = 3;
      status_percent = 30;
      foreach (port_move_percent[p]) port_move_percent[p] = 30;
      fork
        begin
          forever random_transfer();
        end
        begin
          idle(20 + random_below(200));
        end
      join_any
      disable fork;
      apb_chain = 1'b0;
      apb_held  = 1'b0;
      // the transfer in flight is cut by the reset, in the same negedge the traffic stopped
      rst_n <= 1'b0;
      psel <= 1'b0;
      penable <= 1'b0;
      repeat (1 + random_below(3)) @(negedge clk);
      if (round % 2 == 0) begin
        // setup in the first clock after reset
        rst_n  <= 1'b1;
        psel   <= 1'b1;
        pwrite <= round % 4 == 0;
        paddr  <= APB_ADDR_W'(A_PRBS);
        pwdata <= 32'h1234_5678;
        pstrb  <= 4'hF;
        @(negedge clk);
        penable <= 1'b1;
      end else begin
        // setup in the last clock of reset, access in the first clock after it
        psel   <= 1'b1;
        pwrite <= 1'b0;
        paddr  <= APB_ADDR_W'(A_RATE_NOMINAL);
        pstrb  <= 4'h0;
        @(negedge clk);
        rst_n   <= 1'b1;
        penable <= 1'b1;
      end
      do @(posedge clk); while (!pready);
      if (pslverr) fail("access after reset refused");
      @(negedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
      read_register(A_PRBS);
      read_register(A_CTRL);
    end
    quiet_stimulus();
  endtask


  // An access whose setup or access phase falls in the first clock after a hardware reset
  task automatic reset_then_access(bit access_first, bit write, int addr, bit [31:0] data);
    @(negedge clk);
    rst_n   <= 1'b0;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(negedge clk);
    if (access_first) begin
      psel   <= 1'b1;
      pwrite <= write;
      paddr  <= APB_ADDR_W'(addr);
      pwdata <= data;
      pstrb  <= write ? 4'hF : 4'h0;
      @(negedge clk);
      rst_n   <= 1'b1;
      penable <= 1'b1;
    end else begin
      @(negedge clk);
      rst_n  <= 1'b1;
      psel   <= 1'b1;
      pwrite <= write;
      paddr  <= APB_ADDR_W'(addr);
      pwdata <= data;
      pstrb  <= write ? 4'hF : 4'h0;
      @(negedge clk);
      penable <= 1'b1;
    end
    do @(posedge clk); while (!pready);
    last_rdata = prdata;
    last_error = pslverr;
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // A register read whose access cycle is the clock of an event pulse. The force is set a little
  // after the negedge, so the stimulus takes it at the next negedge, not at this one.
  task automatic read_in_event_clock(int addr, bit [15:0] bits);
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= APB_ADDR_W'(addr);
    pstrb <= 4'h0;
    #1 event_force = bits;
    @(negedge clk);
    penable <= 1'b1;
    #1 event_force = '0;
    @(posedge clk);
    if (!pready) fail("register read waited");
    if (events !== msh_event_t'(bits)) fail("event not in the access clock");
    last_rdata = prdata;
    last_error = pslverr;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Requests that meet on one clock: a swap in the boundary clock, a swap written again while
  // pending in the boundary clock, an enable written over a set status bit, counter and status
  // reads in the clock of an event, a map write right after the stop, and map accesses in the
  // first clock after a reset
  task automatic test_corners();
    bit bank_before;
    int index;
    quiet_stimulus();
    manual_boundary = 1'b1;
    port_move_percent[PORT_WIENER] = 100;
    @(negedge clk);
    rx_stopped <= 1'b0;

    write_register(A_CTRL, 32'h1);
    read_register(A_CTRL);
    bank_before = last_rdata[9];
    write_boundary_same_clock(A_CTRL, 32'h101);
    read_register(A_CTRL);
    if (last_rdata[8] !== 1'b0) fail("swap written in the boundary clock seen pending");
    if (last_rdata[9] === bank_before) fail("swap written in the boundary clock not taken");

    bank_before = last_rdata[9];
    write_register(A_CTRL, 32'h101);
    write_boundary_same_clock(A_CTRL, 32'h101);
    read_register(A_CTRL);
    if (last_rdata[8] !== 1'b0) fail("second swap request left pending");
    if (last_rdata[9] === bank_before) fail("pending swap not taken at the boundary");
    idle(2);
    read_register(A_CTRL);
    if (last_rdata[9] === bank_before) fail("second swap request toggled the bank again");

    write_register(A_IRQ_ENABLE, 32'h0);
    write_register(A_IRQ_STATUS, 32'hFFFF);
    @(negedge clk);
    event_force = 16'h0008;
    @(negedge clk);
    event_force = '0;
    idle(4);
    if (irq !== 1'b0) fail("irq raised by a disabled bit");
    write_register(A_IRQ_ENABLE, 32'h0008);
    if (irq !== 1'b0) fail("irq raised in the clock after the enable write");
    idle(1);
    if (irq !== 1'b1) fail("irq not raised by the enable of a set bit");
    write_register(A_IRQ_ENABLE, 32'h0);
    write_register(A_IRQ_STATUS, 32'hFFFF);

    // reads in the clock of an event return the state before it
    write_register(A_COUNTER + 4 * 5, 32'h0);
    read_in_event_clock(A_COUNTER + 4 * 5, 16'h0020);
    if (last_rdata !== 32'h0) fail("counter read in the event clock saw the event");
    read_register(A_COUNTER + 4 * 5);
    if (last_rdata !== 32'h1) fail("counter missed the event of a read clock");
    write_register(A_IRQ_STATUS, 32'hFFFF);
    read_in_event_clock(A_IRQ_STATUS, 16'h0400);
    if (last_rdata !== 32'h0) fail("IRQ_STATUS read in the event clock saw the event");
    read_register(A_IRQ_STATUS);
    if (last_rdata !== 32'h0400) fail("IRQ_STATUS missed the event of a read clock");
    write_register(A_IRQ_STATUS, 32'hFFFF);

    back_to_back_percent = 100;
    traffic_write(A_CTRL, 32'h0);
    traffic_write(A_MAP_CP + 8, 32'h0155);
    write_register(A_MAP_TPS + 8, 32'h0066);
    expect_error(1'b0, "map write right after the stop");
    back_to_back_percent = 35;

    port_move_percent[PORT_WIENER] = 0;
    for (int i = 0; i < 4; i++) begin
      write_register(A_MAP_WIENER + 4 * i, random32());
      write_register(A_MAP_CP + 4 * i, random32());
    end
    write_register(A_CTRL, 32'h100);
    for (int round = 0; round < 8; round++) begin
      index = round % 4;
      case (round / 2)
        0: reset_then_access(round % 2 == 1, 1'b0, A_MAP_CP + 4 * index, 32'h0);
        1: reset_then_access(round % 2 == 1, 1'b0, A_MAP_WIENER_ACTIVE + 4 * index, 32'h0);
        2: reset_then_access(round % 2 == 1, 1'b1, A_MAP_CP + 4 * index, random32());
        default: reset_then_access(round % 2 == 1, 1'b1, A_MAP_WIENER + 4 * index, random32());
      endcase
      expect_error(1'b0, "map access in the first clock after reset");
      read_register(A_MAP_CP + 4 * index);
      read_register(A_MAP_WIENER + 4 * index);
    end
    manual_boundary = 1'b0;
    quiet_stimulus();
  endtask

  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    quiet_stimulus();
    build_lists();
    rst_n = 1'b0;
    idle(4);
    rst_n <= 1'b1;
    idle(2);

    if (test_name == "all" || test_name == "reset_values") begin
      $display("test reset_values at clock %0d", cycle);
      test_reset_values();
    end
    if (test_name == "all" || test_name == "masks") begin
      $display("test masks at clock %0d", cycle);
      test_masks();
    end
    if (test_name == "all" || test_name == "shadow") begin
      $display("test shadow at clock %0d", cycle);
      test_shadow();
    end
    if (test_name == "all" || test_name == "errors") begin
      $display("test errors at clock %0d", cycle);
      test_errors();
    end
    if (test_name == "all" || test_name == "carriers") begin
      $display("test carriers at clock %0d", cycle);
      test_carriers();
    end
    if (test_name == "all" || test_name == "interrupts") begin
      $display("test interrupts at clock %0d", cycle);
      test_interrupts();
    end
    if (test_name == "all" || test_name == "wiener") begin
      $display("test wiener at clock %0d", cycle);
      test_wiener();
    end
    if (test_name == "all" || test_name == "map_ports") begin
      $display("test map_ports at clock %0d", cycle);
      test_map_ports();
    end
    if (test_name == "all" || test_name == "power_tps") begin
      $display("test power_tps at clock %0d", cycle);
      test_power_and_tps();
    end
    if (test_name == "all" || test_name == "back_to_back") begin
      $display("test back_to_back at clock %0d", cycle);
      test_back_to_back();
    end
    if (test_name == "all" || test_name == "random") begin
      $display("test random at clock %0d", cycle);
      test_random(4000);
    end
    if (test_name == "all" || test_name == "reset_traffic") begin
      $display("test reset_traffic at clock %0d", cycle);
      test_reset_in_traffic(12);
    end
    if (test_name == "all" || test_name == "corners") begin
      $display("test corners at clock %0d", cycle);
      test_corners();
    end
    if (test_name == "all" || test_name == "branches") begin
      $display("test branches at clock %0d", cycle);
      test_branch_registers();
    end
    if (test_name == "all" || test_name == "counters") begin
      $display("test counters at clock %0d", cycle);
      test_counters();
    end
    idle(5);

    $display("checks: cfg %0d, responses %0d, read data %0d, ports %0d, outputs %0d", checks_cfg,
             checks_response, checks_read, checks_port, checks_output);
    $display("checks: back-to-back setups %0d", count_back_to_back);
    if (test_name == "all" && (checks_read < 1000 || checks_cfg < 50000 || checks_port < 10000 ||
                               count_back_to_back < 2000)) begin
      fail("too few checks ran");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_msh_regfile seed %0d build MAX_FFT_LOG2=%0d ANTENNAS=%0d", seed,
             MAX_FFT_LOG2, ANTENNAS);
    $finish;
  end

  // cycle watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 2_000_000;
    wait (cycle > limit);
    $fatal(1, "watchdog: %0d clocks", limit);
  end

endmodule
