// TPS seed from the search store. Once the cold search has found m, we walk the TPS list and
// send the decoder each TPS carrier of A+1 from the value array, with its pilot PRBS bit and
// turned on by the integer offset's phase step so it matches the first tracked symbol A+2. The
// products d = Y(A+1) Y*(A) at the same carriers are summed, turned back by that step, and the
// sign of the real part goes out with the last carrier as the differential bit of A+1. Each
// branch's value goes out on its own seed carrier, and the bit comes from the summed products.

module msh_sync_track_seed
  import msh_pkg::*;
  import msh_common_pkg::msh_turn32_t;
  import msh_common_pkg::turn32_rotation;
#(
    parameter int VALUE_W = 8,
    localparam int BANK_ADDR_W = $clog2((SEARCH_BINS + 3) / 4)
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            seed_start,
    input  logic                                                            seed_abort,
    input  logic signed  [  INT_OFFSET_W-1:0]                               seed_offset,
    input  msh_guard_e                                                      seed_guard,
    input  logic         [     CAR_IDX_W-1:0]                               seed_carriers,
    input  logic         [TPS_MAP_ADDR_W-1:0]                               tps_base,
    input  logic         [  TPS_MAP_ADDR_W:0]                               tps_len,
    input  logic         [              15:0]                               cfg_prbs_seed,
    input  logic         [              15:0]                               cfg_prbs_poly,
    // TPS list
    output logic         [TPS_MAP_ADDR_W-1:0]                               track_map_tps_addr,
    input  logic         [     CAR_IDX_W-1:0]                               map_track_tps_data,
    // search store
    output logic                                                            seed_store_rd,
    output logic         [   BANK_ADDR_W-1:0]                               seed_store_addr,
    output logic         [               1:0]                               seed_store_bank,
    input  logic         [      ANTENNAS-1:0][          3:0][2*VALUE_W-1:0] store_seed_value,
    input  logic         [               3:0][2*VALUE_W-1:0]                store_seed_product,
    // TPS decoder
    output logic                                                            seed_busy,
    output logic                                                            track_tps_seed_valid,
    output msh_carrier_t [      ANTENNAS-1:0]                               track_tps_seed_carrier,
    output logic                                                            track_tps_seed_bit
);

  localparam int ROTATION_W = msh_common_pkg::TURN32_W;
  localparam int ROTATION_FRAC = msh_common_pkg::TURN32_FRAC_W;
  localparam int PRODUCT_W = VALUE_W + ROTATION_W;
  localparam int ROTATED_SHIFT = ROTATION_FRAC - (CE_W - VALUE_W);
  localparam int SUM_W = 2 * VALUE_W + TPS_MAP_ADDR_W;
  localparam int BIT_PRODUCT_W = SUM_W + ROTATION_W;
  localparam int SUM_LOW_W = SUM_W / 2;
  localparam int PART_W = SUM_W - SUM_LOW_W + ROTATION_W;
  localparam int INDEX_W = CAR_IDX_W + 2;
  localparam logic signed [PRODUCT_W:0] CE_MAX = (PRODUCT_W + 1)'((1 << (CE_W - 1)) - 1);
  localparam logic signed [PRODUCT_W:0] CE_MIN = -(PRODUCT_W + 1)'(1 << (CE_W - 1));

  typedef enum logic [3:0] {
    SEED_IDLE,
    SEED_LIST,
    SEED_WAIT,
    SEED_PRBS,
    SEED_READ,
    SEED_DATA,
    SEED_ROTATE,
    SEED_EMIT,
    SEED_BIT,
    SEED_BIT_SUM,
    SEED_LAST
  } seed_state_e;

  typedef struct packed {
    logic signed [VALUE_W-1:0] re;
    logic signed [VALUE_W-1:0] im;
  } value_t;

  function automatic logic signed [CE_W-1:0] to_carrier(input logic signed [PRODUCT_W:0] sum);
    logic signed [PRODUCT_W:0] rounded;
    rounded = (sum + ((PRODUCT_W + 1)'(1) <<< (ROTATED_SHIFT - 1))) >>> ROTATED_SHIFT;
    if (rounded > CE_MAX) begin
      return CE_MAX[CE_W-1:0];
    end else if (rounded < CE_MIN) begin
      return CE_MIN[CE_W-1:0];
    end
    return rounded[CE_W-1:0];
  endfunction

  seed_state_e state_q;
  logic [TPS_MAP_ADDR_W:0] entry_q;
  logic last_entry;
  logic [CAR_IDX_W-1:0] carrier_q;
  logic [CAR_IDX_W-1:0] position_q;
  logic [15:0] prbs_q;
  logic [4:0] step_q;
  msh_turn32_t forward_q;
  msh_turn32_t backward_q;
  logic signed [INDEX_W-1:0] walk_index;
  logic [1:0] bank_q;
  value_t [ANTENNAS-1:0] value_q;
  value_t product_q;
  logic signed [ANTENNAS-1:0][PRODUCT_W-1:0] rr_q;
  logic signed [ANTENNAS-1:0][PRODUCT_W-1:0] ii_q;
  logic signed [ANTENNAS-1:0][PRODUCT_W-1:0] ri_q;
  logic signed [ANTENNAS-1:0][PRODUCT_W-1:0] ir_q;
  logic signed [SUM_W-1:0] sum_re_q;
  logic signed [SUM_W-1:0] sum_im_q;
  logic signed [PART_W-1:0] bit_re_high_q;
  logic signed [PART_W-1:0] bit_re_low_q;
  logic signed [PART_W-1:0] bit_im_high_q;
  logic signed [PART_W-1:0] bit_im_low_q;
  logic signed [BIT_PRODUCT_W-1:0] bit_re_q;
  logic signed [BIT_PRODUCT_W-1:0] bit_im_q;
  logic [CAR_IDX_W-1:0] half_band;
  logic signed [BIN_W:0] first_bin;

  assign last_entry = (entry_q + 1'b1 == tps_len);
  assign track_map_tps_addr = tps_base + TPS_MAP_ADDR_W'(entry_q);
  assign half_band = (seed_carriers - 1'b1) >> 1;
  assign first_bin = (BIN_W + 1)'(seed_offset) - (BIN_W + 1)'(half_band);

  // Carrier k of the list sits at k + 64 + m in the search walk
  assign walk_index = signed'(INDEX_W'(carrier_q)) + INDEX_W'(SEARCH_SPAN) + INDEX_W'(seed_offset);
  assign seed_store_rd = (state_q == SEED_READ);
  assign seed_store_addr = BANK_ADDR_W'(walk_index >>> 2);
  assign seed_store_bank = walk_index[1:0];
  assign seed_busy = (state_q != SEED_IDLE);

  // Sequence, one list entry at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEED_IDLE;
      entry_q <= '0;
    end else if (seed_abort) begin
      state_q <= SEED_IDLE;
    end else begin
      case (state_q)
        SEED_IDLE: begin
          if (seed_start && tps_len != '0) begin
            state_q <= SEED_LIST;
            entry_q <= '0;
          end
        end
        SEED_LIST: begin
          state_q <= SEED_WAIT;
        end
        SEED_WAIT: begin
          // an entry below the PRBS position or past the band ends the seed
          if (map_track_tps_data < position_q || map_track_tps_data >= seed_carriers) begin
            state_q <= SEED_IDLE;
          end else begin
            state_q <= SEED_PRBS;
          end
        end
        SEED_PRBS: begin
          if (position_q == carrier_q) begin
            state_q <= SEED_READ;
          end
        end
        SEED_READ: begin
          state_q <= SEED_DATA;
        end
        SEED_DATA: begin
          state_q <= SEED_ROTATE;
        end
        SEED_ROTATE: begin
          state_q <= SEED_EMIT;
        end
        SEED_EMIT: begin
          if (last_entry) begin
            state_q <= SEED_BIT;
          end else begin
            state_q <= SEED_LIST;
            entry_q <= entry_q + 1'b1;
          end
        end
        SEED_BIT: begin
          state_q <= SEED_BIT_SUM;
        end
        SEED_BIT_SUM: begin
          state_q <= SEED_LAST;
        end
        default: begin
          state_q <= SEED_IDLE;
        end
      endcase
    end
  end

  // Offset phase step of one symbol, (m << guard) mod 32 turns of 1/32, and the PRBS walk
  always_ff @(posedge clk) begin
    if (seed_start) begin
      step_q <= 5'(seed_offset) << seed_guard;
    end
    if (state_q == SEED_LIST) begin
      forward_q  <= turn32_rotation(-step_q);
      backward_q <= turn32_rotation(step_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      prbs_q <= '0;
    end else if (seed_start) begin
      position_q <= '0;
      prbs_q <= cfg_prbs_seed;
    end else if (state_q == SEED_PRBS && position_q != carrier_q) begin
      position_q <= position_q + 1'b1;
      prbs_q <= {^(prbs_q & cfg_prbs_poly), prbs_q[15:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SEED_WAIT) begin
      carrier_q <= map_track_tps_data;
    end
    if (state_q == SEED_READ) begin
      bank_q <= seed_store_bank;
    end
  end

  // Store data straight into registers
  always_ff @(posedge clk) begin
    if (state_q == SEED_DATA) begin
      for (int a = 0; a < ANTENNAS; a++) begin
        value_q[a] <= value_t'(store_seed_value[a][bank_q]);
      end
      product_q <= value_t'(store_seed_product[bank_q]);
    end
  end

  // Value turned forward by one step, products summed
  for (genvar a = 0; a < ANTENNAS; a++) begin : g_rotate
    always_ff @(posedge clk) begin
      if (state_q == SEED_ROTATE) begin
        rr_q[a] <= value_q[a].re * forward_q.re;
        ii_q[a] <= value_q[a].im * forward_q.im;
        ri_q[a] <= value_q[a].re * forward_q.im;
        ir_q[a] <= value_q[a].im * forward_q.re;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (seed_start) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (state_q == SEED_ROTATE) begin
      sum_re_q <= sum_re_q + SUM_W'(product_q.re);
      sum_im_q <= sum_im_q + SUM_W'(product_q.im);
    end
  end

  // Bit: real part of the sum turned back by one step, each product in two halves of the sum
  always_ff @(posedge clk) begin
    if (state_q == SEED_BIT) begin
      bit_re_high_q <= signed'(sum_re_q[SUM_W-1:SUM_LOW_W]) * backward_q.re;
      bit_re_low_q  <= signed'({1'b0, sum_re_q[SUM_LOW_W-1:0]}) * backward_q.re;
      bit_im_high_q <= signed'(sum_im_q[SUM_W-1:SUM_LOW_W]) * backward_q.im;
      bit_im_low_q  <= signed'({1'b0, sum_im_q[SUM_LOW_W-1:0]}) * backward_q.im;
    end
    if (state_q == SEED_BIT_SUM) begin
      bit_re_q <= (BIT_PRODUCT_W'(bit_re_high_q) <<< SUM_LOW_W) + BIT_PRODUCT_W'(bit_re_low_q);
      bit_im_q <= (BIT_PRODUCT_W'(bit_im_high_q) <<< SUM_LOW_W) + BIT_PRODUCT_W'(bit_im_low_q);
    end
  end

  // Decoder port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_tps_seed_valid <= 1'b0;
      track_tps_seed_bit   <= 1'b0;
    end else begin
      track_tps_seed_valid <= !seed_abort && ((state_q == SEED_EMIT && !last_entry)
          || state_q == SEED_LAST);
      if (state_q == SEED_LAST) begin
        track_tps_seed_bit <= (BIT_PRODUCT_W + 1)'(bit_re_q) < (BIT_PRODUCT_W + 1)'(bit_im_q);
      end
    end
  end

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_emit
    always_ff @(posedge clk) begin
      if (state_q == SEED_EMIT) begin
        track_tps_seed_carrier[a] <= '0;
        track_tps_seed_carrier[a].index <= carrier_q;
        track_tps_seed_carrier[a].bin <= first_bin + (BIN_W + 1)'(carrier_q);
        track_tps_seed_carrier[a].iq.re <= to_carrier(
            (PRODUCT_W + 1)'(signed'(rr_q[a])) - (PRODUCT_W + 1)'(signed'(ii_q[a]))
        );
        track_tps_seed_carrier[a].iq.im <= to_carrier(
            (PRODUCT_W + 1)'(signed'(ri_q[a])) + (PRODUCT_W + 1)'(signed'(ir_q[a]))
        );
        track_tps_seed_carrier[a].flags.tps <= 1'b1;
        track_tps_seed_carrier[a].flags.prbs <= prbs_q[0];
        track_tps_seed_carrier[a].flags.last <= last_entry;
      end
    end
  end

endmodule
