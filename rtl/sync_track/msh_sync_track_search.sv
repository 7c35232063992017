// Integer offset search. We pick two consecutive search walks A and A+1 from the carrier stream
// and let the store keep A and the products d = Y(A+1) Y*(A). The scan then sums d over the
// continual-pilot list for four candidate offsets per clock, keeps the best and the runner-up
// magnitude with the magnitude sum of the best, applies the ratio and coherence tests and
// resolves the scattered-pilot phase from the carrier power of A+1 by index modulo 12. To verify
// a retained offset m after a warm wake we run the same scan on two tracked walks with the three
// candidates m-1, m and m+1 only, and skip the pilot phase.

module msh_sync_track_search
  import msh_pkg::*;
#(
    parameter int VALUE_W = 8,
    parameter int POWER_ACC_W = 28,
    localparam int BANK_ADDR_W = $clog2((SEARCH_BINS + 3) / 4)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              search_start,
    input  logic                                              search_clear,
    input  logic                                              search_verify,
    input  logic signed  [ INT_OFFSET_W-1:0]                  verify_offset,
    input  logic         [    CAR_IDX_W-1:0]                  verify_carriers,
    input  logic         [              6:0]                  cfg_span,
    input  logic         [              7:0]                  cfg_ratio,
    input  logic         [              7:0]                  cfg_coherence,
    input  logic         [CP_MAP_ADDR_W-1:0]                  cp_base,
    input  logic         [  CP_MAP_ADDR_W:0]                  cp_len,
    // carrier stream framing
    input  logic                                              seq_all_search,
    // frame fields unused here
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_sym_tag_t                                      seq_all_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              seq_all_sym_start,
    input  logic                                              seq_all_sym_end,
    // search store
    output logic         [              1:0]                  search_store_mode,
    output logic         [              3:0]                  scan_store_rd,
    output logic         [              3:0][BANK_ADDR_W-1:0] scan_store_addr,
    input  logic         [              3:0][  2*VALUE_W-1:0] store_scan_data,
    input  logic         [             11:0][POWER_ACC_W-1:0] store_scan_power,
    // continual-pilot list
    output logic         [CP_MAP_ADDR_W-1:0]                  track_map_cp_addr,
    input  logic         [    CAR_IDX_W-1:0]                  map_track_cp_data,
    // result
    output logic                                              search_busy,
    output logic                                              search_done,
    output logic                                              search_success,
    output logic signed  [ INT_OFFSET_W-1:0]                  search_offset,
    output logic         [              1:0]                  search_pilot_phase,
    output logic         [             15:0]                  search_metric
);

  localparam int SUM_W = VALUE_W + CP_MAP_ADDR_W + 2;
  localparam int SQUARE_W = 2 * SUM_W;
  localparam int MAGNITUDE_W = SQUARE_W + 1;
  localparam int RATIO_PRODUCT_W = MAGNITUDE_W + 16;
  localparam int RUNNER_LOW_W = MAGNITUDE_W / 2;
  localparam int RUNNER_HIGH_W = MAGNITUDE_W - RUNNER_LOW_W;
  localparam int TERM_AMPLITUDE_W = VALUE_W + 1;
  localparam int AMPLITUDE_W = TERM_AMPLITUDE_W + CP_MAP_ADDR_W + 1;
  localparam int AMPLITUDE_SQUARE_W = 2 * AMPLITUDE_W;
  localparam int AMPLITUDE_LOW_W = AMPLITUDE_SQUARE_W / 2;
  localparam int AMPLITUDE_HIGH_W = AMPLITUDE_SQUARE_W - AMPLITUDE_LOW_W;
  localparam int COHERENCE_PRODUCT_W = AMPLITUDE_SQUARE_W + 16;
  localparam int COMPARE_W = (COHERENCE_PRODUCT_W > MAGNITUDE_W + 16) ? COHERENCE_PRODUCT_W
      : MAGNITUDE_W + 16;
  localparam int INDEX_W = CAR_IDX_W + 2;
  localparam int ENTRY_W = CP_MAP_ADDR_W + 1;
  localparam int OFFSET_W = INT_OFFSET_W + 1;
  localparam int PIPE = 5;
  localparam logic [1:0] MODE_NONE = 2'd0;
  localparam logic [1:0] MODE_FIRST = 2'd1;
  localparam logic [1:0] MODE_DIFF = 2'd2;

  typedef enum logic [3:0] {
    PAIR_IDLE,
    PAIR_WAIT_FIRST,
    PAIR_FIRST,
    PAIR_WAIT_SECOND,
    PAIR_SECOND,
    PAIR_SCAN,
    PAIR_FLUSH,
    PAIR_RATIO,
    PAIR_MODULO,
    PAIR_PHASE,
    PAIR_DONE
  } pair_state_e;

  typedef struct packed {
    logic signed [VALUE_W-1:0] re;
    logic signed [VALUE_W-1:0] im;
  } value_t;

  typedef struct packed {
    logic valid;
    logic entry;
    logic first;
    logic last;
    logic signed [OFFSET_W-1:0] offset;
  } scan_tag_t;

  pair_state_e state_q;
  logic [SYM_CNT_W-1:0] first_count_q;
  logic [WIN_POS_W-1:0] first_win_pos_q;
  logic [SYM_CNT_W-1:0] next_count;
  logic pair_follows;
  logic walk_start;

  // scan issue
  logic [ENTRY_W-1:0] entry_q;
  logic [ENTRY_W-1:0] entries_per_group;
  logic [6:0] group_q;
  logic [6:0] group_count;
  logic signed [OFFSET_W-1:0] group_offset_q;
  logic issue_last;
  scan_tag_t issue_tag;
  scan_tag_t tag_q[PIPE];
  logic [CAR_IDX_W-1:0] cp_q;
  logic signed [INDEX_W-1:0] scan_origin;
  logic signed [INDEX_W-1:0] scan_limit;
  logic signed [INDEX_W-1:0] scan_base;
  logic [1:0] base_low_q[2];
  logic [3:0] read_mask_q[2];

  // candidate sums
  logic [3:0][2*VALUE_W-1:0] read_q;
  logic signed [SUM_W-1:0] sum_re_q[4];
  logic signed [SUM_W-1:0] sum_im_q[4];
  logic [TERM_AMPLITUDE_W-1:0] term_amplitude_q[4];
  logic [AMPLITUDE_W-1:0] amplitude_sum_q[4];
  logic squares_valid_q;
  logic signed [OFFSET_W-1:0] squares_offset_q;
  logic [SQUARE_W-1:0] square_re_q[4];
  logic [SQUARE_W-1:0] square_im_q[4];
  logic [2:0] insert_left_q;
  logic signed [OFFSET_W-1:0] first_candidate;
  logic signed [OFFSET_W-1:0] last_candidate;
  logic [MAGNITUDE_W-1:0] insert_magnitude_q[4];
  logic signed [OFFSET_W-1:0] insert_offset_q[4];
  logic [AMPLITUDE_W-1:0] insert_amplitude_q[4];

  // best and runner-up
  logic [MAGNITUDE_W-1:0] best_q;
  logic [MAGNITUDE_W-1:0] runner_q;
  logic signed [OFFSET_W-1:0] best_offset_q;
  logic [AMPLITUDE_W-1:0] best_amplitude_q;
  logic [15:0] ratio_square_q;
  logic [1:0][1:0][RUNNER_HIGH_W+7:0] ratio_part_q;
  logic [RUNNER_HIGH_W+15:0] ratio_high_q;
  logic [RUNNER_HIGH_W+15:0] ratio_low_q;
  logic [RATIO_PRODUCT_W-1:0] ratio_product_q;
  logic [2:0] ratio_step_q;
  logic coherence_on_q;
  logic [15:0] coherence_square_q;
  logic [AMPLITUDE_SQUARE_W-1:0] amplitude_square_q;
  logic [1:0][1:0][AMPLITUDE_HIGH_W+7:0] coherence_part_q;
  logic [AMPLITUDE_HIGH_W+15:0] coherence_high_q;
  logic [AMPLITUDE_HIGH_W+15:0] coherence_low_q;
  logic [COHERENCE_PRODUCT_W-1:0] coherence_product_q;
  logic ratio_pass;
  logic coherence_pass;

  // pilot phase
  logic [7:0] class_q;
  logic [2:0] phase_step_q;
  logic [4:0] phase_class_sum;
  logic [3:0] phase_class;
  logic scan_pending;
  logic [1:0] best_phase_q;
  logic [POWER_ACC_W-1:0] best_power_q;
  logic [POWER_ACC_W-1:0] class_power;

  // Pair selection
  always_comb begin
    if (first_count_q == SYM_CNT_W'(SYM_MOD - 1)) begin
      next_count = '0;
    end else begin
      next_count = first_count_q + 1'b1;
    end
    pair_follows = (seq_all_tag.count == next_count) && (seq_all_tag.win_pos == first_win_pos_q);
  end

  // A search takes search walks, a verification tracked walks
  assign walk_start = seq_all_sym_start && (seq_all_search != search_verify);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PAIR_IDLE;
      search_store_mode <= MODE_NONE;
      first_count_q <= '0;
      first_win_pos_q <= '0;
    end else if (search_clear) begin
      state_q <= search_start ? PAIR_WAIT_FIRST : PAIR_IDLE;
      search_store_mode <= MODE_NONE;
    end else begin
      case (state_q)
        PAIR_IDLE: begin
          if (search_start) begin
            state_q <= PAIR_WAIT_FIRST;
          end
        end
        PAIR_WAIT_FIRST, PAIR_WAIT_SECOND: begin
          if (walk_start) begin
            first_count_q   <= seq_all_tag.count;
            first_win_pos_q <= seq_all_tag.win_pos;
            if (state_q == PAIR_WAIT_SECOND && pair_follows) begin
              state_q <= PAIR_SECOND;
              search_store_mode <= MODE_DIFF;
            end else begin
              state_q <= PAIR_FIRST;
              search_store_mode <= MODE_FIRST;
            end
          end
        end
        PAIR_FIRST: begin
          if (seq_all_sym_end) begin
            state_q <= PAIR_WAIT_SECOND;
            search_store_mode <= MODE_NONE;
          end
        end
        PAIR_SECOND: begin
          if (seq_all_sym_end) begin
            state_q <= PAIR_SCAN;
            search_store_mode <= MODE_NONE;
          end
        end
        PAIR_SCAN: begin
          if (issue_last && group_q == group_count - 1'b1) begin
            state_q <= PAIR_FLUSH;
          end
        end
        PAIR_FLUSH: begin
          if (!scan_pending && !squares_valid_q && insert_left_q == '0) begin
            state_q <= PAIR_RATIO;
          end
        end
        PAIR_RATIO: begin
          if (ratio_step_q == 3'd4) begin
            state_q <= search_verify ? PAIR_DONE : PAIR_MODULO;
          end
        end
        PAIR_MODULO: begin
          if (class_q < 8'd12) begin
            state_q <= PAIR_PHASE;
          end
        end
        PAIR_PHASE: begin
          if (phase_step_q == 3'd3) begin
            state_q <= PAIR_DONE;
          end
        end
        default: begin
          state_q <= PAIR_IDLE;
        end
      endcase
    end
  end

  assign search_busy = (state_q != PAIR_IDLE);

  // Candidates and where candidate 0 of a list entry sits in the walk
  always_comb begin
    if (search_verify) begin
      first_candidate = -OFFSET_W'(1);
      last_candidate = OFFSET_W'(1);
      group_count = 7'd1;
      scan_origin = '0;
      scan_limit = INDEX_W'(verify_carriers);
    end else begin
      first_candidate = -OFFSET_W'(cfg_span);
      last_candidate = OFFSET_W'(cfg_span);
      group_count = 7'((({1'b0, cfg_span} << 1) + 8'd4) >> 2);
      scan_origin = INDEX_W'(SEARCH_SPAN);
      scan_limit = INDEX_W'(SEARCH_BINS);
    end
  end

  // Scan issue: one list entry per clock, four candidates each
  assign entries_per_group = (cp_len > ENTRY_W'(4)) ? cp_len : ENTRY_W'(4);
  assign issue_last = (entry_q == entries_per_group - 1'b1);
  assign track_map_cp_addr = cp_base + CP_MAP_ADDR_W'(entry_q);
  assign issue_tag = '{
          valid: (state_q == PAIR_SCAN),
          entry: (entry_q < cp_len),
          first: (entry_q == '0),
          last: issue_last,
          offset: group_offset_q
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      group_q <= '0;
      group_offset_q <= '0;
    end else if (state_q != PAIR_SCAN) begin
      entry_q <= '0;
      group_q <= '0;
      group_offset_q <= first_candidate;
    end else if (issue_last) begin
      entry_q <= '0;
      group_q <= group_q + 1'b1;
      group_offset_q <= group_offset_q + OFFSET_W'(4);
    end else begin
      entry_q <= entry_q + 1'b1;
    end
  end

  always_comb begin
    scan_pending = 1'b0;
    for (int i = 0; i < PIPE; i++) begin
      scan_pending = scan_pending || tag_q[i].valid;
    end
  end

  // Tag pipeline: list read, store read, store data, accumulate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < PIPE; i++) begin
        tag_q[i] <= '0;
      end
    end else begin
      tag_q[0] <= issue_tag;
      for (int i = 1; i < PIPE; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_q[0].valid) begin
      cp_q <= map_track_cp_data;
    end
    if (tag_q[1].valid) begin
      base_low_q[0]  <= scan_base[1:0];
      read_mask_q[0] <= scan_store_rd;
    end
    if (tag_q[2].valid) begin
      base_low_q[1] <= base_low_q[0];
      read_mask_q[1] <= read_mask_q[0];
      read_q <= store_scan_data;
    end
  end

  // Store addresses for the four candidates
  assign scan_base = signed'(INDEX_W'(cp_q)) + scan_origin + INDEX_W'(tag_q[1].offset);

  // A candidate past the last one or outside the walk is not read, and adds zero
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      logic [1:0] lane;
      logic signed [INDEX_W-1:0] index;
      lane = 2'(b) - scan_base[1:0];
      index = scan_base + INDEX_W'(lane);
      scan_store_addr[b] = BANK_ADDR_W'(index >>> 2);
      scan_store_rd[b] = tag_q[1].valid && tag_q[1].entry
          && (tag_q[1].offset + signed'(OFFSET_W'(lane)) <= last_candidate)
          && (index >= 0) && (index < scan_limit);
    end
  end

  // Accumulate each candidate, and estimate each term's magnitude as
  // max(major, major - major / 8 + minor / 2) of its larger and smaller component magnitude
  always_ff @(posedge clk) begin
    if (tag_q[3].valid) begin
      for (int t = 0; t < 4; t++) begin
        value_t term;
        logic [VALUE_W-1:0] re_magnitude;
        logic [VALUE_W-1:0] im_magnitude;
        logic [TERM_AMPLITUDE_W-1:0] major;
        logic [TERM_AMPLITUDE_W-1:0] minor;
        logic [TERM_AMPLITUDE_W-1:0] blend;
        term = value_t'(read_q[2'(t)+base_low_q[1]]);
        if (!tag_q[3].entry || !read_mask_q[1][2'(t)+base_low_q[1]]) begin
          term = '0;
        end
        re_magnitude = term.re[VALUE_W-1] ? VALUE_W'(-term.re) : VALUE_W'(term.re);
        im_magnitude = term.im[VALUE_W-1] ? VALUE_W'(-term.im) : VALUE_W'(term.im);
        if (re_magnitude > im_magnitude) begin
          major = TERM_AMPLITUDE_W'(re_magnitude);
          minor = TERM_AMPLITUDE_W'(im_magnitude);
        end else begin
          major = TERM_AMPLITUDE_W'(im_magnitude);
          minor = TERM_AMPLITUDE_W'(re_magnitude);
        end
        blend = major - (major >> 3) + (minor >> 1);
        term_amplitude_q[t] <= (blend > major) ? blend : major;
        if (tag_q[3].first) begin
          sum_re_q[t] <= SUM_W'(term.re);
          sum_im_q[t] <= SUM_W'(term.im);
        end else begin
          sum_re_q[t] <= sum_re_q[t] + SUM_W'(term.re);
          sum_im_q[t] <= sum_im_q[t] + SUM_W'(term.im);
        end
      end
    end
  end

  // Magnitude sums, one clock behind the complex sums
  always_ff @(posedge clk) begin
    if (tag_q[4].valid) begin
      for (int t = 0; t < 4; t++) begin
        if (tag_q[4].first) begin
          amplitude_sum_q[t] <= AMPLITUDE_W'(term_amplitude_q[t]);
        end else begin
          amplitude_sum_q[t] <= amplitude_sum_q[t] + AMPLITUDE_W'(term_amplitude_q[t]);
        end
      end
    end
  end

  // Squared magnitudes at the end of each group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      squares_valid_q <= 1'b0;
    end else begin
      squares_valid_q <= tag_q[4].valid && tag_q[4].last;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_q[4].valid && tag_q[4].last) begin
      squares_offset_q <= tag_q[4].offset;
      for (int t = 0; t < 4; t++) begin
        square_re_q[t] <= SQUARE_W'(sum_re_q[t] * sum_re_q[t]);
        square_im_q[t] <= SQUARE_W'(sum_im_q[t] * sum_im_q[t]);
      end
    end
  end

  // Serial insertion into best and runner-up, four clocks per group

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_left_q <= '0;
      best_q <= '0;
      runner_q <= '0;
      best_offset_q <= '0;
      best_amplitude_q <= '0;
    end else if (state_q == PAIR_SECOND) begin
      insert_left_q <= '0;
      best_q <= '0;
      runner_q <= '0;
      best_offset_q <= '0;
      best_amplitude_q <= '0;
    end else begin
      if (squares_valid_q) begin
        insert_left_q <= 3'd4;
      end else if (insert_left_q != '0) begin
        insert_left_q <= insert_left_q - 1'b1;
      end
      if (insert_left_q != '0 && insert_offset_q[0] <= last_candidate) begin
        if (insert_magnitude_q[0] > best_q) begin
          runner_q <= best_q;
          best_q <= insert_magnitude_q[0];
          best_offset_q <= insert_offset_q[0];
          best_amplitude_q <= insert_amplitude_q[0];
        end else if (insert_magnitude_q[0] > runner_q) begin
          runner_q <= insert_magnitude_q[0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (squares_valid_q) begin
      for (int t = 0; t < 4; t++) begin
        insert_magnitude_q[t] <= MAGNITUDE_W'(square_re_q[t]) + MAGNITUDE_W'(square_im_q[t]);
        insert_offset_q[t] <= squares_offset_q + OFFSET_W'(t);
        insert_amplitude_q[t] <= amplitude_sum_q[t];
      end
    end else if (insert_left_q != '0) begin
      for (int t = 0; t < 3; t++) begin
        insert_magnitude_q[t] <= insert_magnitude_q[t+1];
        insert_offset_q[t] <= insert_offset_q[t+1];
        insert_amplitude_q[t] <= insert_amplitude_q[t+1];
      end
    end
  end

  // Ratio test: best > (ratio / 16) x runner-up on magnitudes, compared squared. The product
  // with the runner-up is built from four byte-by-half products, each registered, and two
  // registered sums, so every multiplier fits one clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_step_q <= '0;
      ratio_square_q <= '0;
      ratio_part_q <= '0;
      ratio_high_q <= '0;
      ratio_low_q <= '0;
      ratio_product_q <= '0;
    end else if (state_q != PAIR_RATIO) begin
      ratio_step_q <= '0;
    end else begin
      ratio_step_q <= ratio_step_q + 1'b1;
      case (ratio_step_q)
        3'd0: begin
          ratio_square_q <= cfg_ratio * cfg_ratio;
        end
        3'd1: begin
          for (int byte_index = 0; byte_index < 2; byte_index++) begin
            ratio_part_q[byte_index][1] <= ratio_square_q[8*byte_index+:8]
                * runner_q[MAGNITUDE_W-1:RUNNER_LOW_W];
            ratio_part_q[byte_index][0] <= ratio_square_q[8*byte_index+:8]
                * runner_q[RUNNER_LOW_W-1:0];
          end
        end
        3'd2: begin
          ratio_high_q <= ((RUNNER_HIGH_W + 16)'(ratio_part_q[1][1]) << 8)
              + (RUNNER_HIGH_W + 16)'(ratio_part_q[0][1]);
          ratio_low_q <= ((RUNNER_HIGH_W + 16)'(ratio_part_q[1][0]) << 8)
              + (RUNNER_HIGH_W + 16)'(ratio_part_q[0][0]);
        end
        default: begin
          ratio_product_q <= (RATIO_PRODUCT_W'(ratio_high_q) << RUNNER_LOW_W)
              + RATIO_PRODUCT_W'(ratio_low_q);
        end
      endcase
    end
  end

  // Coherence test: |sum d| > (coherence / 256) x sum |d| of the best, compared squared, with
  // the same split products as the ratio test. A coherence of 0 turns the test off.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coherence_on_q <= 1'b0;
      coherence_square_q <= '0;
      amplitude_square_q <= '0;
      coherence_part_q <= '0;
      coherence_high_q <= '0;
      coherence_low_q <= '0;
      coherence_product_q <= '0;
    end else if (state_q == PAIR_RATIO) begin
      case (ratio_step_q)
        3'd0: begin
          coherence_on_q <= (cfg_coherence != '0);
          coherence_square_q <= cfg_coherence * cfg_coherence;
          amplitude_square_q <= best_amplitude_q * best_amplitude_q;
        end
        3'd1: begin
          for (int byte_index = 0; byte_index < 2; byte_index++) begin
            coherence_part_q[byte_index][1] <= coherence_square_q[8*byte_index+:8]
                * amplitude_square_q[AMPLITUDE_SQUARE_W-1:AMPLITUDE_LOW_W];
            coherence_part_q[byte_index][0] <= coherence_square_q[8*byte_index+:8]
                * amplitude_square_q[AMPLITUDE_LOW_W-1:0];
          end
        end
        3'd2: begin
          coherence_high_q <= ((AMPLITUDE_HIGH_W + 16)'(coherence_part_q[1][1]) << 8)
              + (AMPLITUDE_HIGH_W + 16)'(coherence_part_q[0][1]);
          coherence_low_q <= ((AMPLITUDE_HIGH_W + 16)'(coherence_part_q[1][0]) << 8)
              + (AMPLITUDE_HIGH_W + 16)'(coherence_part_q[0][0]);
        end
        default: begin
          coherence_product_q <= (COHERENCE_PRODUCT_W'(coherence_high_q) << AMPLITUDE_LOW_W)
              + COHERENCE_PRODUCT_W'(coherence_low_q);
        end
      endcase
    end
  end

  assign ratio_pass = (RATIO_PRODUCT_W'(best_q) << 8) > ratio_product_q;
  assign coherence_pass = coherence_on_q
      && ((COMPARE_W'(best_q) << 16) > COMPARE_W'(coherence_product_q));

  // Pilot phase: class of the found offset by repeated subtraction, then the strongest of four
  assign phase_class_sum = 5'(class_q[3:0]) + 5'(3 * phase_step_q[1:0]);
  assign phase_class = (phase_class_sum >= 5'd12) ? 4'(phase_class_sum - 5'd12)
      : phase_class_sum[3:0];

  // The index never passes 11 here, but its type reaches 15, so the read is decoded
  always_comb begin
    class_power = '0;
    for (int i = 0; i < 12; i++) begin
      if (phase_class == 4'(i)) begin
        class_power = store_scan_power[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_q <= '0;
      phase_step_q <= '0;
      best_phase_q <= '0;
      best_power_q <= '0;
    end else if (state_q == PAIR_RATIO) begin
      class_q <= 8'(OFFSET_W'(SEARCH_SPAN) + best_offset_q);
      phase_step_q <= '0;
      best_power_q <= '0;
      best_phase_q <= '0;
    end else if (state_q == PAIR_MODULO) begin
      if (class_q >= 8'd12) begin
        class_q <= class_q - 8'd12;
      end
    end else if (state_q == PAIR_PHASE) begin
      phase_step_q <= phase_step_q + 1'b1;
      if (phase_step_q == 3'd0 || class_power > best_power_q) begin
        best_power_q <= class_power;
        best_phase_q <= phase_step_q[1:0];
      end
    end
  end

  // Result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_done <= 1'b0;
      search_success <= 1'b0;
      search_offset <= '0;
      search_pilot_phase <= '0;
      search_metric <= '0;
    end else begin
      search_done <= (state_q == PAIR_DONE) && !search_clear;
      if (state_q == PAIR_DONE) begin
        search_success <= (best_q != '0) && (ratio_pass || coherence_pass);
        search_offset <= search_verify ? verify_offset + INT_OFFSET_W'(best_offset_q)
            : INT_OFFSET_W'(best_offset_q);
        search_pilot_phase <= best_phase_q - first_count_q[1:0];
        search_metric <= (best_q[MAGNITUDE_W-1:16] > (MAGNITUDE_W - 16)'(16'hFFFF))
            ? 16'hFFFF : best_q[31:16];
      end
    end
  end

endmodule
