// Carrier sequencer. We drain each FFT result bank in ascending carrier order, one carrier every two
// clocks, reading four-bin groups two ahead into a pair of flop slots. Each carrier loses the block
// exponent, is derotated by the integer offset's per-symbol phase (a multiple of 1/32 turn kept in
// a register that only ever steps by the count difference) and gets its pilot flags and PRBS bit.
// In the two-branch build both FFT lanes are read in the same clock, each branch's value takes its
// own lane's exponent and the common phase, and a branch that does not capture carries zero.

module msh_carrier_seq
  import msh_pkg::*;
  import msh_common_pkg::CMUL_LATENCY;
  import msh_common_pkg::msh_turn32_t;
  import msh_common_pkg::turn32_rotation;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // the sequencer reads only the carrier layout and PRBS fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_cfg_t                                             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // tracking and TPS
    input  msh_mode_e                                            track_seq_mode,
    input  msh_guard_e                                           track_seq_guard,
    input  logic                                                 track_seq_search,
    // not read in the one-branch build, whose branch always captures
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_branch_mask_t                                     track_seq_capture,
    input  msh_weight_t      [      ANTENNAS-1:0]                track_seq_weights,
    input  msh_weight_t      [      ANTENNAS-1:0]                track_seq_roots,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed      [  INT_OFFSET_W-1:0]                track_seq_offset,
    input  logic             [               1:0]                track_seq_pilot_phase,
    input  logic                                                 tps_seq_frame_valid,
    input  logic             [     SYM_CNT_W-1:0]                tps_seq_frame_offset,
    // FFT result port
    input  logic                                                 fft_seq_ready,
    // frame fields of the FFT tag, and in the two-branch build its weights, are replaced here
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_sym_tag_t                                         fft_seq_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [      ANTENNAS-1:0][BFP_EXP_W-1:0] fft_seq_exponent,
    output logic                                                 seq_fft_rd,
    output logic             [    FFT_ADDR_W-3:0]                seq_fft_group,
    input  msh_fft_word_t    [      ANTENNAS-1:0][          3:0] fft_seq_data,
    // checked against the fixed latency in the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                                 fft_seq_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                 seq_fft_done,
    // map memories
    output logic             [ CP_MAP_ADDR_W-1:0]                seq_map_cp_addr,
    input  logic             [     CAR_IDX_W-1:0]                map_seq_cp_data,
    output logic             [TPS_MAP_ADDR_W-1:0]                seq_map_tps_addr,
    input  logic             [     CAR_IDX_W-1:0]                map_seq_tps_data,
    // carrier stream
    output msh_carrier_t     [      ANTENNAS-1:0]                seq_all_carrier,
    output msh_branch_mask_t                                     seq_all_branch_valid,
    output logic                                                 seq_all_valid,
    output logic                                                 seq_all_search,
    output msh_sym_tag_t                                         seq_all_tag,
    output logic                                                 seq_all_sym_start,
    output logic                                                 seq_all_sym_end
);

  localparam int ROTATION_W = msh_common_pkg::TURN32_W;
  localparam int ROTATION_FRAC_W = msh_common_pkg::TURN32_FRAC_W;
  localparam int PHASE_STEPS_W = msh_common_pkg::TURN32_STEPS_W;
  localparam int SHIFT_W = 6;
  localparam int LANES = $size(fft_seq_data[0]);
  localparam int LANE_W = $clog2(LANES);
  localparam int GROUP_W = FFT_ADDR_W - LANE_W;
  localparam int SLOTS = 2;
  localparam int CREDIT_W = $clog2(SLOTS + 1);
  localparam int PILOT_PHASE_W = $bits(track_seq_pilot_phase);
  localparam int SCATTERED_STEP = 3;
  localparam int SCATTERED_PERIOD = 12;
  localparam int SCATTERED_W = $clog2(SCATTERED_PERIOD);
  localparam logic [SCATTERED_W-1:0] SCATTERED_LAST = SCATTERED_W'(SCATTERED_PERIOD - 1);
  localparam int PRBS_W = $bits(cfg.prbs_seed);
  localparam logic [SYM_CNT_W-1:0] SYM_MOD_VALUE = SYM_CNT_W'(SYM_MOD);
  localparam logic [SYM_CNT_W-1:0] FRAME_LEN = SYM_CNT_W'(SYMBOLS_PER_FRAME);
  localparam logic signed [ROTATION_W-1:0] ROTATION_ONE = ROTATION_W'(1 << ROTATION_FRAC_W);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_SETUP,
    SEQ_START,
    SEQ_WALK
  } seq_state_e;

  typedef struct packed {
    logic [CAR_IDX_W-1:0] index;
    logic signed [BIN_W:0] bin;
    msh_carrier_flags_t flags;
    logic last;
  } carrier_meta_t;

  seq_state_e state_q;
  logic ready_pending_q;

  // per-symbol settings
  msh_mode_e mode_q;
  msh_guard_e guard_q;
  logic search_q;
  logic signed [INT_OFFSET_W-1:0] offset_q;
  logic [PILOT_PHASE_W-1:0] pilot_phase_q;
  logic [ANTENNAS-1:0][BFP_EXP_W-1:0] exponent_q;
  msh_branch_mask_t capture_q;
  msh_sym_tag_t tag_q;

  // branch settings
  msh_branch_mask_t capture;
  msh_weight_t [ANTENNAS-1:0] weights;
  msh_weight_t [ANTENNAS-1:0] roots;
  logic drain_take;

  // derived walk geometry
  logic [CAR_IDX_W-1:0] carriers;
  logic [CAR_IDX_W-1:0] walk_length;
  logic signed [BIN_W:0] walk_start_bin;
  logic [FFT_ADDR_W-1:0] fft_mask;
  logic [FFT_ADDR_W-1:0] walk_start_addr;
  logic [CAR_IDX_W-1:0] walk_groups;
  logic [CP_MAP_ADDR_W-1:0] cp_base;
  logic [CP_MAP_ADDR_W:0] cp_len;
  logic [TPS_MAP_ADDR_W-1:0] tps_base;
  logic [TPS_MAP_ADDR_W:0] tps_len;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ANTENNAS-1:0][SHIFT_W-1:0] exponent_shifts;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SCATTERED_W-1:0] scattered_start_q;

  // offset phase
  logic [PHASE_STEPS_W-1:0] offset_phase_q;
  logic phase_tracked_q;
  logic [SYM_CNT_W-1:0] phase_count_q;
  logic signed [INT_OFFSET_W-1:0] phase_offset_q;
  // only the low bits count modulo one turn
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SYM_CNT_W-1:0] count_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PHASE_STEPS_W-1:0] phase_product;
  logic [PHASE_STEPS_W-1:0] phase_step;
  msh_turn32_t rotation_q;

  // superframe position
  logic [SYM_CNT_W:0] position_sum;
  logic [SYM_CNT_W-1:0] position;
  logic [FRAME_W-1:0] frame_number;
  logic [SYM_CNT_W-1:0] frame_start;

  // group reads
  logic [GROUP_W-1:0] read_group_q;
  logic [CAR_IDX_W-1:0] read_left_q;
  logic read_slot_q;
  logic [CREDIT_W-1:0] read_credit_q;
  logic read_issue;
  logic [FFT_RESULT_LATENCY-1:0] read_pending_q;
  logic [FFT_RESULT_LATENCY-1:0] read_pending_slot_q;
  msh_fft_word_t [ANTENNAS-1:0][LANES-1:0] slot_data_q[SLOTS];
  logic [SLOTS-1:0] slot_full_q;
  logic return_valid;
  logic return_slot;

  // carrier emission
  logic [CAR_IDX_W-1:0] emit_index_q;
  logic [CAR_IDX_W-1:0] emit_left_q;
  logic signed [BIN_W:0] emit_bin_q;
  logic [LANE_W-1:0] emit_lane_q;
  logic emit_slot_q;
  logic emit_gap_q;
  logic [SCATTERED_W-1:0] emit_mod12_q;
  logic [PRBS_W-1:0] prbs_q;
  logic emit;
  logic emit_group_end;
  logic emit_last;
  logic cp_match;
  logic tps_match;
  logic [CAR_IDX_W-1:0] cp_head;
  logic cp_head_valid;
  logic [CAR_IDX_W-1:0] tps_head;
  logic tps_head_valid;
  logic list_start;
  carrier_meta_t emit_meta;

  // pipeline
  logic valid_s1_q;
  carrier_meta_t meta_s1_q;
  logic valid_s2_q;
  carrier_meta_t meta_s2_q;
  logic [CMUL_LATENCY-1:0] meta_valid_q;
  carrier_meta_t meta_pipe_q[CMUL_LATENCY];
  carrier_meta_t meta_out;
  // every lane's multiplier gives the same valid, and lane 0's is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ANTENNAS-1:0] rotated_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_last_q;

  // Mode settings
  always_comb begin
    case (mode_q)
      MODE_2K: begin
        carriers = cfg.carriers_2k;
        fft_mask = FFT_ADDR_W'((1 << fft_log2(MODE_2K)) - 1);
        cp_base  = cfg.cp_base_2k;
        cp_len   = cfg.cp_len_2k;
        tps_base = cfg.tps_base_2k;
        tps_len  = cfg.tps_len_2k;
      end
      MODE_4K: begin
        carriers = cfg.carriers_4k;
        fft_mask = FFT_ADDR_W'((1 << fft_log2(MODE_4K)) - 1);
        cp_base  = cfg.cp_base_4k;
        cp_len   = cfg.cp_len_4k;
        tps_base = cfg.tps_base_4k;
        tps_len  = cfg.tps_len_4k;
      end
      default: begin
        carriers = cfg.carriers_8k;
        fft_mask = FFT_ADDR_W'((1 << fft_log2(MODE_8K)) - 1);
        cp_base  = cfg.cp_base_8k;
        cp_len   = cfg.cp_len_8k;
        tps_base = cfg.tps_base_8k;
        tps_len  = cfg.tps_len_8k;
      end
    endcase
  end

  // Walk geometry
  always_comb begin
    logic signed [BIN_W:0] half_band;
    logic [CAR_IDX_W-1:0] carriers_less_one;
    logic [CAR_IDX_W+1:0] group_span;
    carriers_less_one = carriers - 1'b1;
    half_band = (BIN_W + 1)'(carriers_less_one >> 1);
    if (search_q) begin
      walk_length = carriers + CAR_IDX_W'(2 * SEARCH_SPAN);
      walk_start_bin = -half_band - (BIN_W + 1)'(SEARCH_SPAN);
    end else begin
      walk_length = carriers;
      walk_start_bin = -half_band + (BIN_W + 1)'(offset_q);
    end
    walk_start_addr = FFT_ADDR_W'(walk_start_bin) & fft_mask;
    group_span = (CAR_IDX_W + 2)'(walk_start_addr[LANE_W-1:0]) + (CAR_IDX_W + 2)'(walk_length)
        - 1'b1;
    walk_groups = CAR_IDX_W'(group_span >> LANE_W) + 1'b1;
  end

  // Offset phase step: m times the count difference, in turns of 1/32 scaled by the guard
  always_comb begin
    if (tag_q.count >= phase_count_q) begin
      count_step = tag_q.count - phase_count_q;
    end else begin
      count_step = tag_q.count + SYM_MOD_VALUE - phase_count_q;
    end
    phase_product = PHASE_STEPS_W'(offset_q[PHASE_STEPS_W-1:0] * count_step[PHASE_STEPS_W-1:0]);
    phase_step = phase_product << guard_q;
  end

  // Superframe position without a divide
  always_comb begin
    position_sum = (SYM_CNT_W + 1)'(fft_seq_tag.count) + (SYM_CNT_W + 1)'(tps_seq_frame_offset);
    if (position_sum >= (SYM_CNT_W + 1)'(SYM_MOD)) begin
      position = SYM_CNT_W'(position_sum - (SYM_CNT_W + 1)'(SYM_MOD));
    end else begin
      position = SYM_CNT_W'(position_sum);
    end
    if (position >= 3 * FRAME_LEN) begin
      frame_number = FRAME_W'(3);
      frame_start  = 3 * FRAME_LEN;
    end else if (position >= 2 * FRAME_LEN) begin
      frame_number = FRAME_W'(2);
      frame_start  = 2 * FRAME_LEN;
    end else if (position >= FRAME_LEN) begin
      frame_number = FRAME_W'(1);
      frame_start  = FRAME_LEN;
    end else begin
      frame_number = FRAME_W'(0);
      frame_start  = '0;
    end
  end

  // Symbol control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      ready_pending_q <= 1'b0;
    end else begin
      if (fft_seq_ready && state_q != SEQ_IDLE) begin
        ready_pending_q <= 1'b1;
      end else if (state_q == SEQ_IDLE) begin
        ready_pending_q <= 1'b0;
      end
      case (state_q)
        SEQ_IDLE: begin
          if (fft_seq_ready || ready_pending_q) begin
            state_q <= SEQ_SETUP;
          end
        end
        SEQ_SETUP: begin
          state_q <= SEQ_START;
        end
        SEQ_START: begin
          state_q <= SEQ_WALK;
        end
        default: begin
          if (out_last_q) begin
            state_q <= SEQ_IDLE;
          end
        end
      endcase
    end
  end

  // Branch settings
  if (ANTENNAS == 1) begin : g_one_branch
    // the window's tag holds weight and root one
    assign capture = '1;
    assign weights = fft_seq_tag.weight;
    assign roots   = fft_seq_tag.root;
  end else begin : g_branches
    assign capture = track_seq_capture;
    assign weights = track_seq_weights;
    assign roots   = track_seq_roots;
  end

  // Settings taken at the start of a drain
  assign drain_take = (state_q == SEQ_IDLE) && (fft_seq_ready || ready_pending_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_2K;
      guard_q <= GUARD_1_32;
      search_q <= 1'b1;
      offset_q <= '0;
      pilot_phase_q <= '0;
      exponent_q <= '0;
      capture_q <= '0;
      tag_q <= '0;
    end else if (drain_take) begin
      mode_q <= track_seq_mode;
      guard_q <= track_seq_guard;
      search_q <= track_seq_search;
      offset_q <= track_seq_search ? '0 : track_seq_offset;
      pilot_phase_q <= track_seq_pilot_phase;
      exponent_q <= fft_seq_exponent;
      capture_q <= capture;
      tag_q <= '{
          count: fft_seq_tag.count,
          win_pos: fft_seq_tag.win_pos,
          frame_known: tps_seq_frame_valid,
          sym_in_frame: tps_seq_frame_valid ? SYM_IN_FRAME_W'(position - frame_start) : '0,
          frame: tps_seq_frame_valid ? frame_number : '0,
          weight: weights,
          root: roots
      };
    end
  end

  // First scattered pilot, 3 ((count + pilot_phase) mod 4)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scattered_start_q <= '0;
    end else if (state_q == SEQ_SETUP) begin
      scattered_start_q <= SCATTERED_W'(SCATTERED_STEP
          * (PILOT_PHASE_W'(tag_q.count[PILOT_PHASE_W-1:0] + pilot_phase_q)));
    end
  end

  // Offset phase register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_phase_q  <= '0;
      phase_tracked_q <= 1'b0;
      phase_count_q   <= '0;
      phase_offset_q  <= '0;
    end else if (state_q == SEQ_SETUP) begin
      phase_tracked_q <= !search_q;
      phase_count_q   <= tag_q.count;
      phase_offset_q  <= offset_q;
      if (search_q || !phase_tracked_q || offset_q != phase_offset_q) begin
        offset_phase_q <= '0;
      end else begin
        offset_phase_q <= offset_phase_q + phase_step;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotation_q <= '{re: ROTATION_ONE, im: '0};
    end else if (state_q == SEQ_START) begin
      rotation_q <= turn32_rotation(offset_phase_q);
    end
  end

  // Group reads, two slots ahead
  assign read_issue = (state_q == SEQ_WALK) && (read_left_q != '0) && (read_credit_q != '0);
  assign return_valid = read_pending_q[FFT_RESULT_LATENCY-1];
  assign return_slot = read_pending_slot_q[FFT_RESULT_LATENCY-1];
  assign seq_fft_rd = read_issue;
  assign seq_fft_group = read_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_group_q <= '0;
      read_left_q <= '0;
      read_slot_q <= 1'b0;
      read_credit_q <= '0;
      read_pending_q <= '0;
      read_pending_slot_q <= '0;
      slot_full_q <= '0;
    end else begin
      read_pending_q <= FFT_RESULT_LATENCY'({read_pending_q, read_issue});
      read_pending_slot_q <= FFT_RESULT_LATENCY'({read_pending_slot_q, read_slot_q});
      if (state_q == SEQ_START) begin
        read_group_q  <= walk_start_addr[FFT_ADDR_W-1:LANE_W];
        read_left_q   <= walk_groups;
        read_slot_q   <= 1'b0;
        read_credit_q <= CREDIT_W'(SLOTS);
        slot_full_q   <= '0;
      end else begin
        if (read_issue) begin
          read_group_q <= (read_group_q + 1'b1) & fft_mask[FFT_ADDR_W-1:LANE_W];
          read_left_q  <= read_left_q - 1'b1;
          read_slot_q  <= !read_slot_q;
        end
        if (read_issue && !(emit && emit_group_end)) begin
          read_credit_q <= read_credit_q - 1'b1;
        end else if (!read_issue && emit && emit_group_end) begin
          read_credit_q <= read_credit_q + 1'b1;
        end
        for (int s = 0; s < SLOTS; s++) begin
          if (return_valid && return_slot == 1'(s)) begin
            slot_full_q[s] <= 1'b1;
          end else if (emit && emit_group_end && emit_slot_q == 1'(s)) begin
            slot_full_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (return_valid) begin
      slot_data_q[return_slot] <= fft_seq_data;
    end
  end

  // Lists
  assign list_start = (state_q == SEQ_SETUP);

  msh_carrier_seq_list #(
      .ADDR_W(CP_MAP_ADDR_W)
  ) u_cp_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .list_start     (list_start),
      .list_base      (cp_base),
      .list_len       (search_q ? '0 : cp_len),
      .list_consume   (cp_match),
      .list_head      (cp_head),
      .list_head_valid(cp_head_valid),
      .list_map_addr  (seq_map_cp_addr),
      .map_list_data  (map_seq_cp_data)
  );

  msh_carrier_seq_list #(
      .ADDR_W(TPS_MAP_ADDR_W)
  ) u_tps_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .list_start     (list_start),
      .list_base      (tps_base),
      .list_len       (search_q ? '0 : tps_len),
      .list_consume   (tps_match),
      .list_head      (tps_head),
      .list_head_valid(tps_head_valid),
      .list_map_addr  (seq_map_tps_addr),
      .map_list_data  (map_seq_tps_data)
  );

  // Carrier emission, one per two clocks
  assign emit = (state_q == SEQ_WALK) && (emit_left_q != '0) && slot_full_q[emit_slot_q]
      && !emit_gap_q;
  assign emit_last = (emit_left_q == CAR_IDX_W'(1));
  assign emit_group_end = (emit_lane_q == LANE_W'(LANES - 1)) || emit_last;
  assign cp_match = emit && cp_head_valid && (cp_head == emit_index_q);
  assign tps_match = emit && tps_head_valid && (tps_head == emit_index_q);
  assign seq_fft_done = emit && emit_last;

  always_comb begin
    emit_meta = '0;
    emit_meta.index = emit_index_q;
    emit_meta.bin = emit_bin_q;
    emit_meta.last = emit_last;
    if (!search_q) begin
      emit_meta.flags.scattered = (emit_mod12_q == scattered_start_q);
      emit_meta.flags.continual = cp_head_valid && (cp_head == emit_index_q);
      emit_meta.flags.tps = tps_head_valid && (tps_head == emit_index_q);
      emit_meta.flags.first = (emit_index_q == '0);
      emit_meta.flags.last = emit_last;
      emit_meta.flags.prbs = prbs_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_index_q <= '0;
      emit_left_q <= '0;
      emit_bin_q <= '0;
      emit_lane_q <= '0;
      emit_slot_q <= 1'b0;
      emit_gap_q <= 1'b0;
      emit_mod12_q <= '0;
      prbs_q <= '0;
    end else if (state_q == SEQ_START) begin
      emit_index_q <= '0;
      emit_left_q <= walk_length;
      emit_bin_q <= walk_start_bin;
      emit_lane_q <= walk_start_addr[LANE_W-1:0];
      emit_slot_q <= 1'b0;
      emit_gap_q <= 1'b0;
      emit_mod12_q <= '0;
      prbs_q <= cfg.prbs_seed;
    end else if (emit) begin
      emit_index_q <= emit_index_q + 1'b1;
      emit_left_q <= emit_left_q - 1'b1;
      emit_bin_q <= emit_bin_q + 1'b1;
      emit_lane_q <= emit_lane_q + 1'b1;
      emit_gap_q <= 1'b1;
      emit_mod12_q <= (emit_mod12_q == SCATTERED_LAST) ? '0 : emit_mod12_q + 1'b1;
      prbs_q <= {^(prbs_q & cfg.prbs_poly), prbs_q[PRBS_W-1:1]};
      if (emit_group_end) begin
        emit_slot_q <= !emit_slot_q;
      end
    end else if (emit_gap_q) begin
      emit_gap_q <= 1'b0;
    end
  end

  // Marker stages 1 and 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      meta_s1_q <= emit_meta;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      meta_s2_q <= meta_s1_q;
    end
  end

  // Branch lanes
  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_lane
    msh_carrier_iq_t rotated;

    msh_carrier_seq_lane #(
        .SHIFT_W   (SHIFT_W),
        .ROTATION_W(ROTATION_W)
    ) u_lane (
        .clk           (clk),
        .rst_n         (rst_n),
        .lane_setup    (state_q == SEQ_SETUP),
        .lane_mode     (mode_q),
        .lane_exponent (exponent_q[branch]),
        .lane_capture  (capture_q[branch]),
        .lane_emit     (emit),
        .lane_group    (slot_data_q[emit_slot_q][branch]),
        .lane_select   (emit_lane_q),
        .lane_valid_s1 (valid_s1_q),
        .lane_valid_s2 (valid_s2_q),
        .lane_rotation (rotation_q),
        .lane_shift    (exponent_shifts[branch]),
        .lane_out_valid(rotated_valid[branch]),
        .lane_out_iq   (rotated)
    );

    assign seq_all_carrier[branch] = '{
            index: meta_out.index,
            bin: meta_out.bin,
            iq: rotated,
            flags: meta_out.flags
        };
  end

  assign seq_all_valid = rotated_valid[0];

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      meta_pipe_q[0] <= meta_s2_q;
    end
    for (int stage = 1; stage < CMUL_LATENCY; stage++) begin
      if (meta_valid_q[stage-1]) begin
        meta_pipe_q[stage] <= meta_pipe_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
      out_last_q   <= 1'b0;
    end else begin
      meta_valid_q <= {meta_valid_q[CMUL_LATENCY-2:0], valid_s2_q};
      out_last_q   <= seq_all_valid && meta_out.last;
    end
  end

  assign meta_out = meta_pipe_q[CMUL_LATENCY-1];

  // Framing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_all_sym_start <= 1'b0;
      seq_all_sym_end   <= 1'b0;
    end else begin
      seq_all_sym_start <= (state_q == SEQ_START);
      seq_all_sym_end   <= out_last_q;
    end
  end

  assign seq_all_tag = tag_q;
  assign seq_all_branch_valid = capture_q;
  assign seq_all_search = search_q;

endmodule
