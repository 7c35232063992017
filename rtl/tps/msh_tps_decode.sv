// Fast TPS decode. We keep the last 68 differential bits, and when either sync word appears we
// assemble the word of one frame from the bits held and those still to come, and recompute its
// parity. A lock stands once a codeword in its framing has a zero syndrome, checked at detection
// when the frame before is held whole, and a false sync word is dropped at its first codeword.
// While searching, 66 bits that end a frame after s2 to s16 of a sync word are checked as a
// whole codeword with s1 taken from that sync word, and a zero syndrome locks at once.

module msh_tps_decode
  import msh_pkg::*;
#(
    parameter int PARITY_BITS = 14,
    parameter int LOSS_W      = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      tps_decode_restart,
    input  logic                      pwr_tps_resume,
    input  logic [      TPS_BITS-1:0] pwr_tps_word,
    input  logic                      pwr_tps_lock,
    input  logic [     SYM_CNT_W-1:0] pwr_tps_frame_offset,
    input  logic [   PARITY_BITS-1:0] cfg_tps_parity_poly,
    input  logic [        LOSS_W-1:0] cfg_tps_loss_count,
    // differential bits
    input  logic                      diff_decode_valid,
    input  logic                      diff_decode_ok,
    input  logic                      diff_decode_bit,
    input  logic [     SYM_CNT_W-1:0] diff_decode_count,
    // results
    output logic                      decode_tps_lock,
    output logic                      decode_tps_sync_loss,
    output logic                      decode_tps_frame_valid,
    output logic [     SYM_CNT_W-1:0] decode_tps_frame_offset,
    output logic [      TPS_BITS-1:0] decode_tps_word,
    output logic [SYM_IN_FRAME_W-1:0] decode_tps_sym_in_frame,
    output logic [       FRAME_W-1:0] decode_tps_frame,
    output logic                      decode_tps_lock_event,
    output logic                      decode_tps_syndrome,
    output logic                      decode_tps_change
);

  localparam logic [15:0] SYNC_EVEN = 16'b0011_0101_1110_1110;
  localparam logic [15:0] SYNC_ODD = ~SYNC_EVEN;
  localparam int SYNC_LAST = 16;
  localparam int INFO_FIRST = 17;
  localparam int INFO_LAST = 53;
  localparam int FRAME_MSB = 23;
  localparam int FRAME_LSB = 24;
  localparam int CELL_FIRST = 40;
  localparam int CELL_LAST = 47;
  localparam int CELL_BITS = CELL_LAST - CELL_FIRST + 1;
  localparam int PARITY_FIRST = INFO_LAST + 1;
  localparam int LAST_BIT = TPS_BITS - 1;
  // With the newest bit taken as s67, s2 to s16 lie at ages 65 to 51
  localparam int FRAME_END_BITS = LAST_BIT - 1;
  localparam int FRAME_END_SYNC_AGE = LAST_BIT - SYNC_LAST;
  localparam int SYNC_TAIL_BITS = SYNC_LAST - 1;
  // A bit s_i of the frame before the detected sync word is this many bits older than s16
  localparam int PREVIOUS_FRAME_AGE = SYMBOLS_PER_FRAME + SYNC_LAST;
  localparam int FILL_W = $clog2(TPS_BITS + 1);
  localparam int POSITION_W = SYM_CNT_W + 1;
  localparam int COMMON_BITS = (FRAME_MSB - INFO_FIRST) + (CELL_FIRST - FRAME_LSB - 1)
      + (INFO_LAST - CELL_LAST);

  typedef enum logic [1:0] {
    STATE_SEARCH   = 2'd0,
    STATE_ASSEMBLE = 2'd1,
    STATE_PARITY   = 2'd2,
    STATE_LOCKED   = 2'd3
  } state_e;

  state_e                         state_q;
  logic                           flush;
  logic                           resume;
  logic                           resume_known;
  logic                           resume_odd;
  logic   [         TPS_BITS-2:0] history_q;
  logic   [           FILL_W-1:0] fill_q;
  logic   [         TPS_BITS-1:0] history_next;
  logic   [           FILL_W-1:0] fill_next;

  logic                           valid_s1_q;
  logic                           ok_s1_q;
  logic                           bit_s1_q;
  logic   [        SYM_CNT_W-1:0] count_s1_q;
  logic   [        SYM_CNT_W-1:0] position_s1_q;
  logic   [        SYM_CNT_W-1:0] count_negated_s1_q;
  logic                           valid_s2_q;
  logic                           ok_s2_q;
  logic                           bit_s2_q;
  logic   [        SYM_CNT_W-1:0] count_s2_q;
  logic   [        SYM_CNT_W-1:0] count_negated_s2_q;
  logic   [   SYM_IN_FRAME_W-1:0] sym_s2_q;
  logic                           odd_s2_q;

  logic   [        SYM_CNT_W-1:0] offset_q;
  logic                           frame_odd_q;
  logic                           cell_previous_q;
  logic                           msb_q;
  logic                           msb_known_q;
  logic   [ INFO_LAST:INFO_FIRST] assembled_q;
  logic   [ INFO_LAST:INFO_FIRST] known_q;
  logic                           complete;
  logic                           assemble_bit;
  logic                           match_even;
  logic                           match_odd;
  logic                           detect;
  logic   [          FRAME_W-1:0] frame_found;
  logic   [          FRAME_W-1:0] frame_word;
  logic                           word_odd;
  logic   [         TPS_BITS-1:0] built;
  logic   [         TPS_BITS-1:0] built_q;
  logic                           built_odd_q;
  logic                           previous_check_q;
  logic   [LAST_BIT:PARITY_FIRST] previous_parity_q;
  logic                           previous_lsb_q;
  logic   [LAST_BIT:PARITY_FIRST] parity_bits;
  logic                           previous_mismatch;
  logic                           lock_take;
  logic                           lock_refuse;
  logic                           provisional_q;
  logic                           codeword_bad;
  logic                           provisional_drop;

  logic   [           LOSS_W-1:0] miss_q;
  logic   [           LOSS_W-1:0] miss_next;
  logic   [           LOSS_W-1:0] loss_limit;
  logic                           sync_check;
  logic                           sync_full;
  logic                           sync_decide;
  logic                           resumed_q;
  logic                           sync_hit;
  logic                           codeword_check;
  logic   [         TPS_BITS-1:0] received;
  logic   [         TPS_BITS-1:0] received_q;
  logic                           received_odd_q;
  logic                           syndrome_pending_q;
  logic   [   SYNC_TAIL_BITS-1:0] sync_tail;
  logic                           end_match_even;
  logic                           end_match_odd;
  logic                           frame_end_start;
  logic                           end_pending_q;
  logic                           frame_end_take;
  logic                           syndrome_start;
  logic                           received_s1;
  logic   [        SYM_CNT_W-1:0] frame_end_position;

  logic                           parity_start;
  logic                           parity_done;
  logic   [      PARITY_BITS-1:0] parity_remainder;
  logic                           syndrome_done;
  logic   [      PARITY_BITS-1:0] syndrome_remainder;

  logic                           publish;
  logic   [         TPS_BITS-1:0] publish_word;
  logic                           publish_odd;
  logic   [      COMMON_BITS-1:0] publish_common;
  logic   [        CELL_BITS-1:0] publish_cell;
  logic                           change;
  logic   [         TPS_BITS-1:0] word_q;
  logic   [      COMMON_BITS-1:0] common_q;
  logic                           common_valid_q;
  logic   [        CELL_BITS-1:0] cell_q             [2];
  logic                           cell_valid_q       [2];

  logic                           lock_q;
  logic                           lock_event_q;
  logic                           sync_loss_q;
  logic                           syndrome_q;
  logic                           change_q;
  logic                           latest_known_q;
  logic   [        SYM_CNT_W-1:0] latest_count_q;
  logic   [        SYM_CNT_W-1:0] position_next;
  logic                           position_enable;
  logic   [        SYM_CNT_W-1:0] latest_position_q;
  logic   [   SYM_IN_FRAME_W-1:0] sym_in_frame_next;
  logic   [          FRAME_W-1:0] frame_next;
  logic                           frame_enable;
  logic   [   SYM_IN_FRAME_W-1:0] sym_in_frame_q;
  logic   [          FRAME_W-1:0] frame_q;

  // Position arithmetic on values below the superframe length, without a modulo operator
  function automatic logic [SYM_CNT_W-1:0] position_add(input logic [SYM_CNT_W-1:0] a,
                                                        input logic [SYM_CNT_W-1:0] b);
    logic [POSITION_W-1:0] sum;
    sum = POSITION_W'(a) + POSITION_W'(b);
    if (sum >= POSITION_W'(SYM_MOD)) begin
      sum = sum - POSITION_W'(SYM_MOD);
    end
    return sum[SYM_CNT_W-1:0];
  endfunction

  function automatic logic [FRAME_W+SYM_IN_FRAME_W-1:0] position_split(
      input logic [SYM_CNT_W-1:0] position);
    logic [  FRAME_W-1:0] frame;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SYM_CNT_W-1:0] symbol;
    /* verilator lint_on UNUSEDSIGNAL */
    frame  = '0;
    symbol = position;
    for (int step = FRAMES_PER_SUPERFRAME - 1; step > 0; step--) begin
      if (frame == '0 && position >= SYM_CNT_W'(step * SYMBOLS_PER_FRAME)) begin
        frame  = FRAME_W'(step);
        symbol = position - SYM_CNT_W'(step * SYMBOLS_PER_FRAME);
      end
    end
    return {frame, symbol[SYM_IN_FRAME_W-1:0]};
  endfunction

  // A start wins over a wake in the same clock; both empty the history. The wake comes in the
  // first clock after reset, so no bit is in flight then.
  assign flush = tps_decode_restart || pwr_tps_resume;
  assign resume = pwr_tps_resume && !tps_decode_restart;

  // A decoded word always holds a sync word, so a zero one means nothing was retained
  assign resume_known = |pwr_tps_word[SYNC_LAST:1];
  assign resume_odd = pwr_tps_word[FRAME_LSB];

  // Bit position in the superframe, from the count and the frame offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      valid_s1_q <= diff_decode_valid && !tps_decode_restart;
      valid_s2_q <= valid_s1_q && !tps_decode_restart;
    end
  end

  always_ff @(posedge clk) begin
    if (diff_decode_valid) begin
      ok_s1_q            <= diff_decode_ok;
      bit_s1_q           <= diff_decode_bit;
      count_s1_q         <= diff_decode_count;
      position_s1_q      <= position_add(diff_decode_count, offset_q);
      count_negated_s1_q <= SYM_CNT_W'(SYM_MOD) - diff_decode_count;
    end
    if (valid_s1_q) begin
      ok_s2_q              <= ok_s1_q;
      bit_s2_q             <= bit_s1_q;
      count_s2_q           <= count_s1_q;
      count_negated_s2_q   <= count_negated_s1_q;
      {odd_s2_q, sym_s2_q} <= position_split(position_s1_q) [SYM_IN_FRAME_W:0];
    end
  end

  // History of differential bits, newest in bit 0
  assign history_next = {history_q, ok_s2_q && bit_s2_q};
  assign fill_next = !ok_s2_q ? '0 : (fill_q == FILL_W'(TPS_BITS)) ? fill_q : fill_q + FILL_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
      fill_q    <= '0;
    end else if (flush) begin
      fill_q <= '0;
    end else if (valid_s2_q) begin
      history_q <= history_next[TPS_BITS-2:0];
      fill_q    <= fill_next;
    end
  end

  // Sync word detection
  assign match_even = history_next[SYNC_LAST-1:0] == SYNC_EVEN;
  assign match_odd = history_next[SYNC_LAST-1:0] == SYNC_ODD;
  assign detect = valid_s2_q && state_q == STATE_SEARCH && fill_next >= FILL_W'(SYNC_LAST)
      && (match_even || match_odd);

  // One frame's word: the detected frame, or the one before when its cell byte is all stored
  assign complete = state_q == STATE_ASSEMBLE && msb_known_q
      && (&known_q[FRAME_MSB-1:INFO_FIRST]) && (&known_q[INFO_LAST:FRAME_LSB+1]);
  assign frame_found = {msb_q, frame_odd_q};
  assign frame_word = cell_previous_q ? frame_found - FRAME_W'(1) : frame_found;
  assign word_odd = frame_word[0];

  always_comb begin
    built = '0;
    for (int i = 1; i <= SYNC_LAST; i++) begin
      built[i] = word_odd ? SYNC_ODD[SYNC_LAST-i] : SYNC_EVEN[SYNC_LAST-i];
    end
    for (int i = INFO_FIRST; i <= INFO_LAST; i++) begin
      built[i] = assembled_q[i];
    end
    built[FRAME_MSB] = frame_word[1];
    built[FRAME_LSB] = frame_word[0];
  end

  assign parity_start = complete;

  // Which bits of the word are known, and of which frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_odd_q      <= 1'b0;
      cell_previous_q  <= 1'b0;
      msb_known_q      <= 1'b0;
      known_q          <= '0;
      previous_check_q <= 1'b0;
    end else if (detect) begin
      frame_odd_q      <= match_odd;
      cell_previous_q  <= fill_next > FILL_W'(PREVIOUS_FRAME_AGE - CELL_FIRST);
      msb_known_q      <= fill_next > FILL_W'(PREVIOUS_FRAME_AGE - FRAME_MSB);
      previous_check_q <= fill_next > FILL_W'(PREVIOUS_FRAME_AGE - INFO_FIRST);
      for (int i = INFO_FIRST; i <= INFO_LAST; i++) begin
        known_q[i] <= fill_next > FILL_W'(PREVIOUS_FRAME_AGE - i);
      end
      if (fill_next <= FILL_W'(PREVIOUS_FRAME_AGE - CELL_FIRST)) begin
        known_q[CELL_LAST:CELL_FIRST] <= '0;
      end
    end else if (assemble_bit) begin
      for (int i = INFO_FIRST; i <= INFO_LAST; i++) begin
        if (sym_s2_q == SYM_IN_FRAME_W'(i)) begin
          known_q[i] <= 1'b1;
        end
      end
      if (sym_s2_q == SYM_IN_FRAME_W'(FRAME_MSB)) begin
        msb_known_q <= 1'b1;
      end
    end
  end

  // The bits themselves, and s24 and the parity of the frame before for the check at detection
  assign assemble_bit = valid_s2_q && state_q == STATE_ASSEMBLE && ok_s2_q;

  always_ff @(posedge clk) begin
    if (detect) begin
      msb_q          <= history_next[PREVIOUS_FRAME_AGE-FRAME_MSB] ^ !match_odd;
      previous_lsb_q <= history_next[PREVIOUS_FRAME_AGE-FRAME_LSB];
      for (int i = INFO_FIRST; i <= INFO_LAST; i++) begin
        assembled_q[i] <= history_next[PREVIOUS_FRAME_AGE-i];
      end
      for (int i = PARITY_FIRST; i <= LAST_BIT; i++) begin
        previous_parity_q[i] <= history_next[PREVIOUS_FRAME_AGE-i];
      end
    end else if (assemble_bit) begin
      for (int i = INFO_FIRST; i <= INFO_LAST; i++) begin
        if (sym_s2_q == SYM_IN_FRAME_W'(i) && !known_q[i]) begin
          assembled_q[i] <= bit_s2_q;
        end
      end
      if (sym_s2_q == SYM_IN_FRAME_W'(FRAME_MSB) && !msb_known_q) begin
        msb_q <= bit_s2_q;
      end
    end
    if (complete) begin
      built_q     <= built;
      built_odd_q <= word_odd;
    end
  end

  // Superframe position of count 0; the frame number's high bit may come later. A frame-end lock
  // puts the checked bit, still the newest, at s67 of the codeword's frame.
  assign frame_end_position = SYM_CNT_W'(LAST_BIT)
      + (received_q[FRAME_MSB] ? SYM_CNT_W'(2 * SYMBOLS_PER_FRAME) : '0)
      + (received_q[FRAME_LSB] ? SYM_CNT_W'(SYMBOLS_PER_FRAME) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
    end else if (resume) begin
      offset_q <= pwr_tps_frame_offset;
    end else if (detect) begin
      offset_q <= position_add(
          count_negated_s2_q,
          SYM_CNT_W'(SYNC_LAST) + (match_odd ? SYM_CNT_W'(SYMBOLS_PER_FRAME) : '0)
      );
    end else if (complete && msb_q) begin
      offset_q <= position_add(offset_q, SYM_CNT_W'(2 * SYMBOLS_PER_FRAME));
    end else if (frame_end_take) begin
      offset_q <= position_add(count_negated_s2_q, frame_end_position);
    end
  end

  // Checks once locked
  assign sync_check = valid_s2_q && state_q == STATE_LOCKED
      && sym_s2_q == SYM_IN_FRAME_W'(SYNC_LAST);
  assign sync_full = fill_next >= FILL_W'(SYNC_LAST);
  assign sync_hit = sync_full && history_next[SYNC_LAST-1:0] == (odd_s2_q ? SYNC_ODD : SYNC_EVEN);

  // After a wake the first sync words may be only partly received, and they decide nothing
  assign sync_decide = sync_check && (sync_full || !resumed_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resumed_q <= 1'b0;
    end else if (tps_decode_restart) begin
      resumed_q <= 1'b0;
    end else if (resume) begin
      resumed_q <= pwr_tps_lock;
    end else if (sync_decide) begin
      resumed_q <= 1'b0;
    end
  end

  assign loss_limit = (cfg_tps_loss_count == '0) ? LOSS_W'(1) : cfg_tps_loss_count;
  assign miss_next = miss_q + LOSS_W'(1);
  assign codeword_check = valid_s2_q && state_q == STATE_LOCKED
      && sym_s2_q == SYM_IN_FRAME_W'(LAST_BIT) && fill_next >= FILL_W'(LAST_BIT);

  always_comb begin
    received = '0;
    for (int i = 1; i < TPS_BITS; i++) begin
      received[i] = history_next[TPS_BITS-1-i];
    end
  end

  // Frame end while searching: s2 to s16 of either sync word at ages 65 to 51, none missing since
  // s2. A sync word detected in the same bit wins.
  assign sync_tail = history_next[FRAME_END_SYNC_AGE+:SYNC_TAIL_BITS];
  assign end_match_even = sync_tail == SYNC_EVEN[SYNC_TAIL_BITS-1:0];
  assign end_match_odd = sync_tail == SYNC_ODD[SYNC_TAIL_BITS-1:0];
  assign frame_end_start = valid_s2_q && state_q == STATE_SEARCH && !detect
      && fill_next >= FILL_W'(FRAME_END_BITS) && (end_match_even || end_match_odd);

  // s1 is not received there, so it comes from the matched sync word
  assign received_s1 = frame_end_start ? end_match_odd : received[1];
  assign syndrome_start = codeword_check || frame_end_start;

  always_ff @(posedge clk) begin
    if (syndrome_start) begin
      received_q     <= {received[TPS_BITS-1:2], received_s1, received[0]};
      received_odd_q <= frame_end_start ? end_match_odd : odd_s2_q;
    end
  end

  msh_tps_bch #(
      .CODE_BITS  (TPS_BITS - 1),
      .PARITY_BITS(PARITY_BITS)
  ) u_parity (
      .clk                 (clk),
      .rst_n               (rst_n),
      .decode_bch_start    (parity_start),
      .decode_bch_bits     (built[TPS_BITS-1:1]),
      .decode_bch_poly     (cfg_tps_parity_poly),
      .bch_decode_done     (parity_done),
      .bch_decode_remainder(parity_remainder)
  );

  msh_tps_bch #(
      .CODE_BITS  (TPS_BITS - 1),
      .PARITY_BITS(PARITY_BITS)
  ) u_syndrome (
      .clk                 (clk),
      .rst_n               (rst_n),
      .decode_bch_start    (syndrome_start),
      .decode_bch_bits     ({received[TPS_BITS-1:2], received_s1}),
      .decode_bch_poly     (cfg_tps_parity_poly),
      .bch_decode_done     (syndrome_done),
      .bch_decode_remainder(syndrome_remainder)
  );

  // With the frame before held whole, the assembled word is that frame's, and the held s24 and
  // parity must equal the derived ones. Otherwise the sync word was false and no lock is taken.
  always_comb begin
    for (int i = 0; i < PARITY_BITS; i++) begin
      parity_bits[PARITY_FIRST+i] = parity_remainder[PARITY_BITS-1-i];
    end
  end

  assign previous_mismatch = previous_check_q
      && (parity_bits != previous_parity_q || built_q[FRAME_LSB] != previous_lsb_q);
  assign lock_take = state_q == STATE_PARITY && parity_done && !previous_mismatch;
  assign lock_refuse = state_q == STATE_PARITY && parity_done && previous_mismatch;

  // A lock without that check stands once a codeword in its framing has a zero syndrome, and the
  // first one with a nonzero syndrome drops it
  assign codeword_bad = syndrome_pending_q && syndrome_done && syndrome_remainder != '0;
  assign provisional_drop = codeword_bad && provisional_q;

  // A frame-end codeword locks when its syndrome is zero and its s24 agrees with the sync word,
  // and a failed one is dropped silently because no sync word was received
  assign frame_end_take = end_pending_q && syndrome_done && syndrome_remainder == '0
      && received_q[FRAME_LSB] == received_odd_q;

  // Decoder state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= STATE_SEARCH;
      miss_q             <= '0;
      lock_q             <= 1'b0;
      provisional_q      <= 1'b0;
      lock_event_q       <= 1'b0;
      sync_loss_q        <= 1'b0;
      syndrome_pending_q <= 1'b0;
      end_pending_q      <= 1'b0;
    end else if (tps_decode_restart) begin
      state_q            <= STATE_SEARCH;
      miss_q             <= '0;
      lock_q             <= 1'b0;
      provisional_q      <= 1'b0;
      lock_event_q       <= 1'b0;
      sync_loss_q        <= 1'b0;
      syndrome_pending_q <= 1'b0;
      end_pending_q      <= 1'b0;
    end else if (resume) begin
      state_q            <= pwr_tps_lock ? STATE_LOCKED : STATE_SEARCH;
      miss_q             <= '0;
      lock_q             <= pwr_tps_lock;
      provisional_q      <= 1'b0;
      lock_event_q       <= 1'b0;
      sync_loss_q        <= 1'b0;
      syndrome_pending_q <= 1'b0;
      end_pending_q      <= 1'b0;
    end else begin
      lock_event_q <= 1'b0;
      sync_loss_q  <= 1'b0;
      if (frame_end_start) begin
        end_pending_q <= 1'b1;
      end else if (syndrome_done) begin
        end_pending_q <= 1'b0;
      end
      if (codeword_check) begin
        syndrome_pending_q <= 1'b1;
      end else if (syndrome_done) begin
        syndrome_pending_q <= 1'b0;
      end
      if (syndrome_pending_q && syndrome_done) begin
        provisional_q <= 1'b0;
      end
      case (state_q)
        STATE_SEARCH: begin
          if (frame_end_take) begin
            state_q       <= STATE_LOCKED;
            lock_q        <= 1'b1;
            provisional_q <= 1'b0;
            lock_event_q  <= 1'b1;
            miss_q        <= '0;
          end else if (detect) begin
            state_q <= STATE_ASSEMBLE;
          end
        end
        STATE_ASSEMBLE: begin
          if (valid_s2_q && !ok_s2_q) begin
            state_q <= STATE_SEARCH;
          end else if (complete) begin
            state_q <= STATE_PARITY;
          end
        end
        STATE_PARITY: begin
          if (lock_refuse) begin
            state_q <= STATE_SEARCH;
          end else if (lock_take) begin
            state_q       <= STATE_LOCKED;
            lock_q        <= 1'b1;
            provisional_q <= !previous_check_q;
            lock_event_q  <= 1'b1;
            miss_q        <= '0;
          end
        end
        default: begin
          if (provisional_drop) begin
            state_q <= STATE_SEARCH;
            lock_q  <= 1'b0;
            miss_q  <= '0;
          end else if (sync_decide) begin
            if (sync_hit) begin
              miss_q <= '0;
            end else if (miss_next >= loss_limit) begin
              state_q            <= STATE_SEARCH;
              lock_q             <= 1'b0;
              provisional_q      <= 1'b0;
              sync_loss_q        <= 1'b1;
              miss_q             <= '0;
              syndrome_pending_q <= 1'b0;
            end else begin
              miss_q <= miss_next;
            end
          end
        end
      endcase
    end
  end

  // Published word and field-change compare; the cell byte is compared within its frame parity
  assign publish = lock_take || frame_end_take
      || (syndrome_pending_q && syndrome_done && syndrome_remainder == '0);

  always_comb begin
    publish_word = received_q;
    publish_odd  = received_odd_q;
    if (state_q == STATE_PARITY) begin
      publish_word = built_q;
      publish_odd = built_odd_q;
      publish_word[LAST_BIT:PARITY_FIRST] = parity_bits;
    end
    publish_common = {
      publish_word[FRAME_MSB-1:INFO_FIRST],
      publish_word[CELL_FIRST-1:FRAME_LSB+1],
      publish_word[INFO_LAST:CELL_LAST+1]
    };
    publish_cell = publish_word[CELL_LAST:CELL_FIRST];
  end

  assign change = (common_valid_q && publish_common != common_q)
      || (cell_valid_q[publish_odd] && publish_cell != cell_q[publish_odd]);

  // A dropped provisional lock published a false word, so the next word is compared with none
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q          <= '0;
      common_q        <= '0;
      common_valid_q  <= 1'b0;
      cell_q[0]       <= '0;
      cell_q[1]       <= '0;
      cell_valid_q[0] <= 1'b0;
      cell_valid_q[1] <= 1'b0;
      change_q        <= 1'b0;
      syndrome_q      <= 1'b0;
    end else begin
      change_q   <= publish && change && !flush;
      syndrome_q <= (codeword_bad || lock_refuse) && !flush;
      if (pwr_tps_resume) begin
        word_q <= pwr_tps_word;
        common_q <= {
          pwr_tps_word[FRAME_MSB-1:INFO_FIRST],
          pwr_tps_word[CELL_FIRST-1:FRAME_LSB+1],
          pwr_tps_word[INFO_LAST:CELL_LAST+1]
        };
        common_valid_q <= resume_known;
        cell_q[resume_odd] <= pwr_tps_word[CELL_LAST:CELL_FIRST];
        cell_valid_q[resume_odd] <= resume_known;
        cell_valid_q[!resume_odd] <= 1'b0;
      end else if (publish && !tps_decode_restart) begin
        word_q                    <= publish_word;
        common_q                  <= publish_common;
        common_valid_q            <= 1'b1;
        cell_q[publish_odd]       <= publish_cell;
        cell_valid_q[publish_odd] <= 1'b1;
      end else if (provisional_drop && !tps_decode_restart) begin
        common_valid_q  <= 1'b0;
        cell_valid_q[0] <= 1'b0;
        cell_valid_q[1] <= 1'b0;
      end
    end
  end

  // Position of the latest symbol for the registers, in two stages. Each stage loads only when
  // its value changes, which keeps the timing of a free-running pipeline.
  assign position_next   = position_add(latest_count_q, offset_q);
  assign position_enable = position_next != latest_position_q;

  always_comb begin
    {frame_next, sym_in_frame_next} = '0;
    if (lock_q && latest_known_q) begin
      {frame_next, sym_in_frame_next} = position_split(latest_position_q);
    end
  end

  assign frame_enable = {frame_next, sym_in_frame_next} != {frame_q, sym_in_frame_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest_known_q    <= 1'b0;
      latest_count_q    <= '0;
      latest_position_q <= '0;
      sym_in_frame_q    <= '0;
      frame_q           <= '0;
    end else begin
      if (pwr_tps_resume) begin
        latest_known_q <= 1'b0;
      end else if (valid_s2_q) begin
        latest_known_q <= 1'b1;
        latest_count_q <= count_s2_q;
      end
      if (position_enable) begin
        latest_position_q <= position_next;
      end
      if (frame_enable) begin
        frame_q        <= frame_next;
        sym_in_frame_q <= sym_in_frame_next;
      end
    end
  end

  assign decode_tps_lock         = lock_q;
  assign decode_tps_sync_loss    = sync_loss_q;
  assign decode_tps_frame_valid  = lock_q;
  assign decode_tps_frame_offset = offset_q;
  assign decode_tps_word         = word_q;
  assign decode_tps_sym_in_frame = sym_in_frame_q;
  assign decode_tps_frame        = frame_q;
  assign decode_tps_lock_event   = lock_event_q;
  assign decode_tps_syndrome     = syndrome_q;
  assign decode_tps_change       = change_q;

endmodule
