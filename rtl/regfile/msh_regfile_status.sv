// Read-only registers: identity, build and receiver status
module msh_regfile_status
  import msh_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [APB_ADDR_W-1:0] apb_addr,
    input  logic                         apb_read_commit,
    output logic                         decode_hit,
    output logic        [APB_DATA_W-1:0] read_data,
    input  msh_status_t                  status
);

  localparam int TPS_HOLD_W = TPS_BITS - 32;

  logic [TPS_HOLD_W-1:0] tps_hold_q;

  always_comb begin
    read_data  = '0;
    decode_hit = 1'b1;
    case (apb_addr)
      REG_ID: read_data = ID_VALUE;
      REG_BUILD: begin
        read_data[3:0]   = 4'(MAX_FFT_LOG2);
        read_data[7:4]   = 4'(ADC_W);
        read_data[11:8]  = 4'(CE_W);
        read_data[31:16] = 16'(K_CAP);
      end
      REG_STATUS: begin
        read_data[3:0] = status.rx_state;
        read_data[4] = status.acq_done;
        read_data[5] = status.search_done;
        read_data[6] = status.track_lock;
        read_data[7] = status.tps_lock;
        read_data[8] = status.asleep;
        read_data[13:12] = status.pilot_phase;
      end
      REG_ACQ_RESULT: begin
        read_data[1:0]   = status.acq.mode;
        read_data[5:4]   = status.acq.guard;
        read_data[31:16] = status.acq.quality;
      end
      REG_ACQ_TIMING: read_data[SAMPLE_CNT_W-1:0] = status.acq.symbol_start;
      REG_ACQ_CFO:
      read_data = {{(32 - PHASE_W) {status.acq.frac_cfo[PHASE_W-1]}}, status.acq.frac_cfo};
      REG_OFFSET: begin
        read_data[15:0] = {
          {(16 - INT_OFFSET_W) {status.int_offset[INT_OFFSET_W-1]}}, status.int_offset
        };
        read_data[31:16] = status.search_metric;
      end
      REG_NCO_FREQ:
      read_data = {{(32 - NCO_FREQ_W) {status.nco_freq[NCO_FREQ_W-1]}}, status.nco_freq};
      REG_RATE_CORR: read_data = status.rate_corr;
      REG_GAIN: read_data[GAIN_W-1:0] = status.tuner_gain;
      REG_WINDOW: begin
        read_data[WIN_POS_W-1:0] = status.win_pos;
        read_data[16+:BFP_EXP_W] = status.fft_exponent;
      end
      REG_TPS_WORD0: read_data = status.tps_word[31:0];
      REG_TPS_WORD1: read_data = tps_hold_q[31:0];
      REG_TPS_WORD2: read_data[TPS_HOLD_W-33:0] = tps_hold_q[TPS_HOLD_W-1:32];
      REG_TPS_POSITION: begin
        read_data[SYM_IN_FRAME_W-1:0] = status.sym_in_frame;
        read_data[8+:FRAME_W] = status.frame;
      end
      REG_FINE_TIMING_STATUS: begin
        read_data[15:0]  = status.ft_first_path;
        read_data[23:16] = status.ft_last_move;
        read_data[31:24] = status.ft_energy;
      end
      default: decode_hit = 1'b0;
    endcase
  end

  // upper TPS bits held for a torn-free read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tps_hold_q <= '0;
    end else if (apb_read_commit && apb_addr == REG_TPS_WORD0) begin
      tps_hold_q <= status.tps_word[TPS_BITS-1:32];
    end
  end

endmodule
