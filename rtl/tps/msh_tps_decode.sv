// Fast TPS decode. We keep the last 68 differential bits and watch for either sync word. When one
// appears we know where every stored bit sits in its frame, so we assemble the word of one frame
// (its own sync word, frame number and cell identifier byte, the information bits that do not
// change between frames from wherever they were received) and recompute its parity. Once locked
// we check the sync word of every frame, the syndrome of every received codeword, and publish
// each codeword with a zero syndrome as the new word. A warm wake gives back the word, lock and
// frame offset of before sleep with an empty history, and the lock then stands or falls by the
// sync words that follow.

module msh_tps_decode
  import msh_pkg::*;
#(
    parameter int PARITY_BITS = 14
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_restart,
    input  logic                      in_resume,
    input  logic [      TPS_BITS-1:0] in_resume_word,
    input  logic                      in_resume_lock,
    input  logic [     SYM_CNT_W-1:0] in_resume_offset,
    input  logic [   PARITY_BITS-1:0] in_poly,
    input  logic [               7:0] in_loss_count,
    // differential bits
    input  logic                      in_valid,
    input  logic                      in_ok,
    input  logic                      in_bit,
    input  logic [     SYM_CNT_W-1:0] in_count,
    // results
    output logic                      out_lock,
    output logic                      out_sync_loss,
    output logic                      out_frame_valid,
    output logic [     SYM_CNT_W-1:0] out_frame_offset,
    output logic [      TPS_BITS-1:0] out_word,
    output logic [SYM_IN_FRAME_W-1:0] out_sym_in_frame,
    output logic [       FRAME_W-1:0] out_frame,
    output logic                      out_lock_event,
    output logic                      out_syndrome,
    output logic                      out_change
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
  localparam int PARITY_FIRST = INFO_LAST + 1;
  localparam int LAST_BIT = TPS_BITS - 1;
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

  state_e                        state_q;
  logic                          flush;
  logic                          resume;
  logic                          resume_known;
  logic                          resume_odd;
  logic   [        TPS_BITS-2:0] history_q;
  logic   [          FILL_W-1:0] fill_q;
  logic   [        TPS_BITS-1:0] history_next;
  logic   [          FILL_W-1:0] fill_next;

  logic                          valid_s1_q;
  logic                          ok_s1_q;
  logic                          bit_s1_q;
  logic   [       SYM_CNT_W-1:0] count_s1_q;
  logic   [       SYM_CNT_W-1:0] position_s1_q;
  logic   [       SYM_CNT_W-1:0] count_negated_s1_q;
  logic                          valid_s2_q;
  logic                          ok_s2_q;
  logic                          bit_s2_q;
  logic   [       SYM_CNT_W-1:0] count_s2_q;
  logic   [       SYM_CNT_W-1:0] count_negated_s2_q;
  logic   [  SYM_IN_FRAME_W-1:0] sym_s2_q;
  logic                          odd_s2_q;

  logic   [       SYM_CNT_W-1:0] offset_q;
  logic                          frame_odd_q;
  logic                          cell_previous_q;
  logic                          msb_q;
  logic                          msb_known_q;
  logic   [INFO_LAST:INFO_FIRST] assembled_q;
  logic   [INFO_LAST:INFO_FIRST] known_q;
  logic                          complete;
  logic                          match_even;
  logic                          match_odd;
  logic                          detect;
  logic   [         FRAME_W-1:0] frame_found;
  logic   [         FRAME_W-1:0] frame_word;
  logic                          word_odd;
  logic   [        TPS_BITS-1:0] built;
  logic   [        TPS_BITS-1:0] built_q;
  logic                          built_odd_q;

  logic   [                 7:0] miss_q;
  logic   [                 7:0] miss_next;
  logic   [                 7:0] loss_limit;
  logic                          sync_check;
  logic                          sync_full;
  logic                          sync_decide;
  logic                          resumed_q;
  logic                          sync_hit;
  logic                          codeword_check;
  logic   [        TPS_BITS-1:0] received;
  logic   [        TPS_BITS-1:0] received_q;
  logic                          received_odd_q;
  logic                          syndrome_pending_q;

  logic                          parity_start;
  logic                          parity_done;
  logic   [     PARITY_BITS-1:0] parity_remainder;
  logic                          syndrome_done;
  logic   [     PARITY_BITS-1:0] syndrome_remainder;

  logic                          publish;
  logic   [        TPS_BITS-1:0] publish_word;
  logic                          publish_odd;
  logic   [     COMMON_BITS-1:0] publish_common;
  logic   [                 7:0] publish_cell;
  logic                          change;
  logic   [        TPS_BITS-1:0] word_q;
  logic   [     COMMON_BITS-1:0] common_q;
  logic                          common_valid_q;
  logic   [                 7:0] cell_q             [2];
  logic                          cell_valid_q       [2];

  logic                          lock_q;
  logic                          lock_event_q;
  logic                          sync_loss_q;
  logic                          syndrome_q;
  logic                          change_q;
  logic                          latest_known_q;
  logic   [       SYM_CNT_W-1:0] latest_count_q;
  logic   [       SYM_CNT_W-1:0] latest_position_q;
  logic   [  SYM_IN_FRAME_W-1:0] sym_in_frame_q;
  logic   [         FRAME_W-1:0] frame_q;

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
  assign flush = in_restart || in_resume;
  assign resume = in_resume && !in_restart;

  // A decoded word always holds a sync word, so a zero one means nothing was retained
  assign resume_known = |in_resume_word[SYNC_LAST:1];
  assign resume_odd = in_resume_word[FRAME_LSB];

  // Bit position in the superframe, from the count and the frame offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      valid_s1_q <= in_valid && !in_restart;
      valid_s2_q <= valid_s1_q && !in_restart;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      ok_s1_q            <= in_ok;
      bit_s1_q           <= in_bit;
      count_s1_q         <= in_count;
      position_s1_q      <= position_add(in_count, offset_q);
      count_negated_s1_q <= SYM_CNT_W'(SYM_MOD) - in_count;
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

  always_ff @(posedge clk) begin
    if (detect) begin
      frame_odd_q     <= match_odd;
      cell_previous_q <= fill_next > FILL_W'(PREVIOUS_FRAME_AGE - CELL_FIRST);
      msb_known_q     <= fill_next > FILL_W'(PREVIOUS_FRAME_AGE - FRAME_MSB);
      msb_q           <= history_next[PREVIOUS_FRAME_AGE-FRAME_MSB] ^ !match_odd;
      for (int i = INFO_FIRST; i <= INFO_LAST; i++) begin
        assembled_q[i] <= history_next[PREVIOUS_FRAME_AGE-i];
        known_q[i]     <= fill_next > FILL_W'(PREVIOUS_FRAME_AGE - i);
      end
      if (fill_next <= FILL_W'(PREVIOUS_FRAME_AGE - CELL_FIRST)) begin
        known_q[CELL_LAST:CELL_FIRST] <= '0;
      end
    end else if (valid_s2_q && state_q == STATE_ASSEMBLE && ok_s2_q) begin
      for (int i = INFO_FIRST; i <= INFO_LAST; i++) begin
        if (sym_s2_q == SYM_IN_FRAME_W'(i) && !known_q[i]) begin
          assembled_q[i] <= bit_s2_q;
          known_q[i]     <= 1'b1;
        end
      end
      if (sym_s2_q == SYM_IN_FRAME_W'(FRAME_MSB) && !msb_known_q) begin
        msb_q       <= bit_s2_q;
        msb_known_q <= 1'b1;
      end
    end
    if (complete) begin
      built_q     <= built;
      built_odd_q <= word_odd;
    end
  end

  // Superframe position of count 0; the frame number's high bit may come later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
    end else if (resume) begin
      offset_q <= in_resume_offset;
    end else if (detect) begin
      offset_q <= position_add(
          count_negated_s2_q,
          SYM_CNT_W'(SYNC_LAST) + (match_odd ? SYM_CNT_W'(SYMBOLS_PER_FRAME) : '0)
      );
    end else if (complete && msb_q) begin
      offset_q <= position_add(offset_q, SYM_CNT_W'(2 * SYMBOLS_PER_FRAME));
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
    end else if (in_restart) begin
      resumed_q <= 1'b0;
    end else if (resume) begin
      resumed_q <= in_resume_lock;
    end else if (sync_decide) begin
      resumed_q <= 1'b0;
    end
  end

  assign loss_limit = (in_loss_count == '0) ? 8'd1 : in_loss_count;
  assign miss_next = miss_q + 8'd1;
  assign codeword_check = valid_s2_q && state_q == STATE_LOCKED
      && sym_s2_q == SYM_IN_FRAME_W'(LAST_BIT) && fill_next >= FILL_W'(LAST_BIT);

  always_comb begin
    received = '0;
    for (int i = 1; i < TPS_BITS; i++) begin
      received[i] = history_next[TPS_BITS-1-i];
    end
  end

  always_ff @(posedge clk) begin
    if (codeword_check) begin
      received_q     <= received;
      received_odd_q <= odd_s2_q;
    end
  end

  msh_tps_bch #(
      .CODE_BITS  (TPS_BITS - 1),
      .PARITY_BITS(PARITY_BITS)
  ) u_parity (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_start     (parity_start),
      .in_bits      (built[TPS_BITS-1:1]),
      .in_poly      (in_poly),
      .out_done     (parity_done),
      .out_remainder(parity_remainder)
  );

  msh_tps_bch #(
      .CODE_BITS  (TPS_BITS - 1),
      .PARITY_BITS(PARITY_BITS)
  ) u_syndrome (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_start     (codeword_check),
      .in_bits      (received[TPS_BITS-1:1]),
      .in_poly      (in_poly),
      .out_done     (syndrome_done),
      .out_remainder(syndrome_remainder)
  );

  // Decoder state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= STATE_SEARCH;
      miss_q             <= '0;
      lock_q             <= 1'b0;
      lock_event_q       <= 1'b0;
      sync_loss_q        <= 1'b0;
      syndrome_pending_q <= 1'b0;
    end else if (in_restart) begin
      state_q            <= STATE_SEARCH;
      miss_q             <= '0;
      lock_q             <= 1'b0;
      lock_event_q       <= 1'b0;
      sync_loss_q        <= 1'b0;
      syndrome_pending_q <= 1'b0;
    end else if (resume) begin
      state_q            <= in_resume_lock ? STATE_LOCKED : STATE_SEARCH;
      miss_q             <= '0;
      lock_q             <= in_resume_lock;
      lock_event_q       <= 1'b0;
      sync_loss_q        <= 1'b0;
      syndrome_pending_q <= 1'b0;
    end else begin
      lock_event_q <= 1'b0;
      sync_loss_q  <= 1'b0;
      if (codeword_check) begin
        syndrome_pending_q <= 1'b1;
      end else if (syndrome_done) begin
        syndrome_pending_q <= 1'b0;
      end
      case (state_q)
        STATE_SEARCH: begin
          if (detect) begin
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
          if (parity_done) begin
            state_q      <= STATE_LOCKED;
            lock_q       <= 1'b1;
            lock_event_q <= 1'b1;
            miss_q       <= '0;
          end
        end
        default: begin
          if (sync_decide) begin
            if (sync_hit) begin
              miss_q <= '0;
            end else if (miss_next >= loss_limit) begin
              state_q            <= STATE_SEARCH;
              lock_q             <= 1'b0;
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
  assign publish = (state_q == STATE_PARITY && parity_done)
      || (syndrome_pending_q && syndrome_done && syndrome_remainder == '0);

  always_comb begin
    publish_word = received_q;
    publish_odd  = received_odd_q;
    if (state_q == STATE_PARITY) begin
      publish_word = built_q;
      publish_odd  = built_odd_q;
      for (int i = 0; i < PARITY_BITS; i++) begin
        publish_word[PARITY_FIRST+i] = parity_remainder[PARITY_BITS-1-i];
      end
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
      syndrome_q <= syndrome_pending_q && syndrome_done && syndrome_remainder != '0 && !flush;
      if (in_resume) begin
        word_q <= in_resume_word;
        common_q <= {
          in_resume_word[FRAME_MSB-1:INFO_FIRST],
          in_resume_word[CELL_FIRST-1:FRAME_LSB+1],
          in_resume_word[INFO_LAST:CELL_LAST+1]
        };
        common_valid_q <= resume_known;
        cell_q[resume_odd] <= in_resume_word[CELL_LAST:CELL_FIRST];
        cell_valid_q[resume_odd] <= resume_known;
        cell_valid_q[!resume_odd] <= 1'b0;
      end else if (publish && !in_restart) begin
        word_q                    <= publish_word;
        common_q                  <= publish_common;
        common_valid_q            <= 1'b1;
        cell_q[publish_odd]       <= publish_cell;
        cell_valid_q[publish_odd] <= 1'b1;
      end
    end
  end

  // Position of the latest symbol for the registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest_known_q    <= 1'b0;
      latest_count_q    <= '0;
      latest_position_q <= '0;
      sym_in_frame_q    <= '0;
      frame_q           <= '0;
    end else begin
      if (in_resume) begin
        latest_known_q <= 1'b0;
      end else if (valid_s2_q) begin
        latest_known_q <= 1'b1;
        latest_count_q <= count_s2_q;
      end
      latest_position_q <= position_add(latest_count_q, offset_q);
      if (lock_q && latest_known_q) begin
        {frame_q, sym_in_frame_q} <= position_split(latest_position_q);
      end else begin
        {frame_q, sym_in_frame_q} <= '0;
      end
    end
  end

  assign out_lock         = lock_q;
  assign out_sync_loss    = sync_loss_q;
  assign out_frame_valid  = lock_q;
  assign out_frame_offset = offset_q;
  assign out_word         = word_q;
  assign out_sym_in_frame = sym_in_frame_q;
  assign out_frame        = frame_q;
  assign out_lock_event   = lock_event_q;
  assign out_syndrome     = syndrome_q;
  assign out_change       = change_q;

endmodule
