// Register field positions and setting limits of the register file

package msh_regfile_pkg;

  // BUILD
  localparam int BUILD_MAX_FFT_LOG2_LSB = 0;
  localparam int BUILD_ADC_W_LSB = 4;
  localparam int BUILD_CE_W_LSB = 8;
  localparam int BUILD_K_CAP_LSB = 16;
  localparam int BUILD_FIELD_W = 4;
  localparam int BUILD_K_CAP_W = 16;

  // CTRL
  localparam int CTRL_RUN_LSB = 0;
  localparam int CTRL_SOFT_RESET_LSB = 1;
  localparam int CTRL_WIENER_SWAP_LSB = 8;
  localparam int CTRL_WIENER_BANK_LSB = 9;

  // MODE
  localparam int MODE_BANDWIDTH_LSB = 0;
  localparam int MODE_MODE_AUTO_LSB = 4;
  localparam int MODE_MODE_LSB = 8;
  localparam int MODE_GUARD_AUTO_LSB = 12;
  localparam int MODE_GUARD_LSB = 16;

  // CARRIERS_2K, _4K, _8K
  localparam int CARRIERS_COUNT_LSB = 0;
  localparam int CARRIERS_COUNT_W = 16;

  // CP_LIST and TPS_LIST
  localparam int LIST_BASE_LSB = 0;
  localparam int LIST_LENGTH_LSB = 16;
  localparam int LIST_FIELD_W = 16;

  // PRBS
  localparam int PRBS_POLY_LSB = 0;
  localparam int PRBS_SEED_LSB = 16;

  // COND
  localparam int COND_DC_ENABLE_LSB = 0;
  localparam int COND_IQ_ENABLE_LSB = 1;
  localparam int COND_AGC_ENABLE_LSB = 2;
  localparam int COND_AGC_SHIFT_LSB = 4;
  localparam int COND_AGC_MANUAL_GAIN_LSB = 16;

  // ACQ
  localparam int ACQ_MODE_THRESHOLD_LSB = 0;
  localparam int ACQ_GUARD_THRESHOLD_LSB = 16;

  // SEARCH
  localparam int SEARCH_SPAN_LSB = 0;
  localparam int SEARCH_RATIO_LSB = 8;
  localparam int SEARCH_RETRIES_LSB = 16;
  localparam int SEARCH_COHERENCE_LSB = 20;

  // LOOPS
  localparam int LOOPS_CARRIER_KP_SHIFT_LSB = 0;
  localparam int LOOPS_CARRIER_KI_SHIFT_LSB = 4;
  localparam int LOOPS_SAMPLING_KP_SHIFT_LSB = 8;
  localparam int LOOPS_SAMPLING_KI_SHIFT_LSB = 12;
  localparam int LOOPS_LOCK_LOSS_COUNT_LSB = 16;

  // FINE_TIMING
  localparam int FINE_TIMING_MOVE_BOUND_LSB = 0;
  localparam int FINE_TIMING_THRESHOLD_LSB = 16;

  // EQUALIZER
  localparam int EQUALIZER_FREQ_INTERP_LSB = 0;
  localparam int EQUALIZER_CSI_SCALE_LSB = 16;

  // TPS, whose x^14 term is implied
  localparam int TPS_PARITY_POLY_LSB = 0;
  localparam int TPS_PARITY_POLY_W = 14;
  localparam int TPS_LOSS_COUNT_LSB = 16;

  // SLEEP
  localparam int SLEEP_SLEEP_REQUEST_LSB = 0;
  localparam int SLEEP_WAKE_REQUEST_LSB = 1;
  localparam int SLEEP_WARM_START_LSB = 8;

  // BRANCH_ENABLE
  localparam int BRANCH_ENABLE_ENABLE_LSB = 0;
  localparam int BRANCH_ENABLE_ENABLE_W = 2;

  // DIVERSITY
  localparam int DIVERSITY_SETTLE_LSB = 0;
  localparam int DIVERSITY_NOISE_AVG_LSB = 8;
  localparam int DIVERSITY_SNR_FLOOR_LSB = 16;

  // STATUS
  localparam int STATUS_RX_STATE_LSB = 0;
  localparam int STATUS_ACQ_DONE_LSB = 4;
  localparam int STATUS_SEARCH_DONE_LSB = 5;
  localparam int STATUS_TRACK_LOCK_LSB = 6;
  localparam int STATUS_TPS_LOCK_LSB = 7;
  localparam int STATUS_ASLEEP_LSB = 8;
  localparam int STATUS_PILOT_PHASE_LSB = 12;

  // ACQ_RESULT
  localparam int ACQ_RESULT_MODE_LSB = 0;
  localparam int ACQ_RESULT_GUARD_LSB = 4;
  localparam int ACQ_RESULT_QUALITY_LSB = 16;

  // OFFSET, the integer offset sign-extended to its field
  localparam int OFFSET_INT_OFFSET_LSB = 0;
  localparam int OFFSET_INT_OFFSET_W = 16;
  localparam int OFFSET_SEARCH_METRIC_LSB = 16;

  // WINDOW
  localparam int WINDOW_WIN_POS_LSB = 0;
  localparam int WINDOW_FFT_EXPONENT_LSB = 16;

  // TPS_POSITION
  localparam int TPS_POSITION_SYM_IN_FRAME_LSB = 0;
  localparam int TPS_POSITION_FRAME_LSB = 8;

  // FINE_TIMING_STATUS
  localparam int FINE_TIMING_STATUS_FIRST_PATH_LSB = 0;
  localparam int FINE_TIMING_STATUS_LAST_MOVE_LSB = 16;
  localparam int FINE_TIMING_STATUS_ENERGY_LSB = 24;

  // BRANCHa_STATUS and BRANCHa_LEVEL
  localparam int BRANCH_STATUS_GAIN_LSB = 0;
  localparam int BRANCH_STATUS_ENABLED_LSB = 10;
  localparam int BRANCH_STATUS_SETTLING_LSB = 11;
  localparam int BRANCH_STATUS_IN_SERVICE_LSB = 12;
  localparam int BRANCH_STATUS_DISABLE_PENDING_LSB = 13;
  localparam int BRANCH_STATUS_AVERAGED_LSB = 14;
  localparam int BRANCH_STATUS_QUALIFIED_LSB = 15;
  localparam int BRANCH_STATUS_WEIGHT_LSB = 16;
  localparam int BRANCH_LEVEL_LEVEL_LSB = 0;

  // Largest active carrier count of a mode: 27/32 of its FFT size (1728, 3456, 6912)
  function automatic int carriers_limit(int mode);
    return ((2048 << mode) * 27) / 32;
  endfunction

endpackage
