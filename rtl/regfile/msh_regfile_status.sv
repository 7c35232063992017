// Read-only registers: identity, build, receiver status and branch status
module msh_regfile_status
  import msh_pkg::*;
  import msh_regfile_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [APB_ADDR_W-1:0] apb_addr,
    input  logic                         apb_read_commit,
    output logic                         decode_hit,
    output logic        [APB_DATA_W-1:0] read_data,
    // The branch fields are read in the two-branch build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_status_t                  status
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int TPS_HOLD_W = TPS_BITS - APB_DATA_W;
  localparam bit TWO_BRANCH = ANTENNAS > 1;

  logic [TPS_HOLD_W-1:0] tps_hold_q;
  logic                  branch_hit;
  logic [APB_DATA_W-1:0] branch_data;

  // Branch status, four words per branch from REG_BRANCH_BASE, two-branch build only
  always_comb begin
    branch_hit  = 1'b0;
    branch_data = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      if (TWO_BRANCH && ({apb_addr[APB_ADDR_W-1:4], 4'b0000} ==
                         REG_BRANCH_BASE + APB_ADDR_W'(a * REG_BRANCH_STRIDE))) begin
        branch_hit = 1'b1;
        case (apb_addr[3:0])
          REG_BRANCH_STATUS[3:0]: begin
            branch_data[BRANCH_STATUS_GAIN_LSB+:GAIN_W] = status.branch[a].gain;
            branch_data[BRANCH_STATUS_ENABLED_LSB] = status.branch[a].state.state != BRANCH_OFF;
            branch_data[BRANCH_STATUS_SETTLING_LSB] =
                status.branch[a].state.state == BRANCH_SETTLING;
            branch_data[BRANCH_STATUS_IN_SERVICE_LSB] =
                status.branch[a].state.state == BRANCH_IN_SERVICE;
            branch_data[BRANCH_STATUS_DISABLE_PENDING_LSB] = status.branch[a].state.disable_pending;
            branch_data[BRANCH_STATUS_AVERAGED_LSB] = status.branch[a].averaged;
            branch_data[BRANCH_STATUS_QUALIFIED_LSB] = status.branch[a].qualified;
            // A branch that is off shows no weight, whatever the tracking unit still holds
            if (status.branch[a].state.state != BRANCH_OFF) begin
              branch_data[BRANCH_STATUS_WEIGHT_LSB+:BRANCH_WEIGHT_W] = status.branch[a].weight;
            end
          end
          REG_BRANCH_LEVEL[3:0]:
          branch_data[BRANCH_LEVEL_LEVEL_LSB+:BRANCH_LEVEL_W] = status.branch[a].level;
          REG_BRANCH_NOISE[3:0]: branch_data = APB_DATA_W'(status.branch[a].noise);
          default: branch_data = APB_DATA_W'(status.branch[a].pilot);
        endcase
      end
    end
  end

  always_comb begin
    read_data  = '0;
    decode_hit = 1'b1;
    case (apb_addr)
      REG_ID: read_data = ID_VALUE;
      REG_BUILD: begin
        read_data[BUILD_MAX_FFT_LOG2_LSB+:BUILD_FIELD_W] = BUILD_FIELD_W'(MAX_FFT_LOG2);
        read_data[BUILD_ADC_W_LSB+:BUILD_FIELD_W] = BUILD_FIELD_W'(ADC_W);
        read_data[BUILD_CE_W_LSB+:BUILD_FIELD_W] = BUILD_FIELD_W'(CE_W);
        read_data[BUILD_K_CAP_LSB+:BUILD_K_CAP_W] = BUILD_K_CAP_W'(K_CAP);
        read_data[BUILD_TWO_BRANCH_BIT] = TWO_BRANCH;
      end
      REG_STATUS: begin
        read_data[STATUS_RX_STATE_LSB+:$bits(msh_rx_state_e)] = status.rx_state;
        read_data[STATUS_ACQ_DONE_LSB] = status.acq_done;
        read_data[STATUS_SEARCH_DONE_LSB] = status.search_done;
        read_data[STATUS_TRACK_LOCK_LSB] = status.track_lock;
        read_data[STATUS_TPS_LOCK_LSB] = status.tps_lock;
        read_data[STATUS_ASLEEP_LSB] = status.asleep;
        read_data[STATUS_PILOT_PHASE_LSB+:$bits(status.pilot_phase)] = status.pilot_phase;
      end
      REG_ACQ_RESULT: begin
        read_data[ACQ_RESULT_MODE_LSB+:$bits(status.acq.mode)] = status.acq.mode;
        read_data[ACQ_RESULT_GUARD_LSB+:$bits(status.acq.guard)] = status.acq.guard;
        read_data[ACQ_RESULT_QUALITY_LSB+:$bits(status.acq.quality)] = status.acq.quality;
      end
      REG_ACQ_TIMING: read_data[SAMPLE_CNT_W-1:0] = status.acq.symbol_start;
      REG_ACQ_CFO:
      read_data = {{(APB_DATA_W - PHASE_W) {status.acq.frac_cfo[PHASE_W-1]}}, status.acq.frac_cfo};
      REG_OFFSET: begin
        read_data[OFFSET_INT_OFFSET_LSB+:OFFSET_INT_OFFSET_W] = {
          {(OFFSET_INT_OFFSET_W - INT_OFFSET_W) {status.int_offset[INT_OFFSET_W-1]}},
          status.int_offset
        };
        read_data[OFFSET_SEARCH_METRIC_LSB+:$bits(status.search_metric)] = status.search_metric;
      end
      REG_NCO_FREQ:
      read_data = {{(APB_DATA_W - NCO_FREQ_W) {status.nco_freq[NCO_FREQ_W-1]}}, status.nco_freq};
      REG_RATE_CORR: read_data = status.rate_corr;
      REG_GAIN: read_data[GAIN_W-1:0] = status.tuner_gain;
      REG_WINDOW: begin
        read_data[WINDOW_WIN_POS_LSB+:WIN_POS_W] = status.win_pos;
        read_data[WINDOW_FFT_EXPONENT_LSB+:BFP_EXP_W] = status.fft_exponent;
      end
      REG_TPS_WORD0: read_data = status.tps_word[APB_DATA_W-1:0];
      REG_TPS_WORD1: read_data = tps_hold_q[APB_DATA_W-1:0];
      REG_TPS_WORD2: read_data[TPS_HOLD_W-APB_DATA_W-1:0] = tps_hold_q[TPS_HOLD_W-1:APB_DATA_W];
      REG_TPS_POSITION: begin
        read_data[TPS_POSITION_SYM_IN_FRAME_LSB+:SYM_IN_FRAME_W] = status.sym_in_frame;
        read_data[TPS_POSITION_FRAME_LSB+:FRAME_W] = status.frame;
      end
      REG_FINE_TIMING_STATUS: begin
        read_data[FINE_TIMING_STATUS_FIRST_PATH_LSB+:$bits(status.ft_first_path)] =
            status.ft_first_path;
        read_data[FINE_TIMING_STATUS_LAST_MOVE_LSB+:MOVE_W] = status.ft_last_move;
        read_data[FINE_TIMING_STATUS_ENERGY_LSB+:$bits(status.ft_energy)] = status.ft_energy;
      end
      default: begin
        decode_hit = branch_hit;
        read_data  = branch_data;
      end
    endcase
  end

  // upper TPS bits held for a torn-free read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tps_hold_q <= '0;
    end else if (apb_read_commit && apb_addr == REG_TPS_WORD0) begin
      tps_hold_q <= status.tps_word[TPS_BITS-1:APB_DATA_W];
    end
  end

endmodule
