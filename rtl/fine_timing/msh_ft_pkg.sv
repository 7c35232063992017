// Types private to the fine timing unit

package msh_ft_pkg;
  import msh_pkg::*;

  // CIR geometry: N/2 bins of 2/3 sample, the top eighth read as negative delays
  localparam int CIR_ADDR_W = FFT_ADDR_W - 1;
  localparam int CIR_BIN_W = FFT_ADDR_W;
  // Profile bin, one bit wider when two lanes are summed
  localparam int MAG_W = 2 * FFT_W + ((ANTENNAS > 1) ? 1 : 0);
  localparam int ENERGY_W = MAG_W + CIR_ADDR_W;
  localparam int FRACTION_W = 8;

  // Decision arithmetic, in thirds of a sample
  localparam int THIRD_W = 20;
  localparam int MARGIN_W = 12;

  // Drift through a sleep that the window must take without intersymbol interference
  localparam int DRIFT_SAMPLES = 2;

  // Pilot grid: four scattered-pilot classes, counted from the last channel estimator drop
  localparam int GRID_CLASSES = 4;
  localparam int FILL_W = 3;

  // Placement raises the threshold to -6 dB on a grid of three classes, whose aliases lie
  // 9.5 dB below the path they copy
  localparam logic [15:0] PLACE_THRESHOLD = 16'h4000;

  // Placement move, up to a guard length either way
  localparam int PLACE_W = MAX_FFT_LOG2 + 1;
  typedef logic signed [PLACE_W-1:0] msh_place_t;

  // One scanned CIR
  typedef struct packed {
    logic                        found;
    logic signed [CIR_BIN_W-1:0] peak_bin;
    logic signed [CIR_BIN_W-1:0] first_bin;
    logic signed [CIR_BIN_W-1:0] last_bin;
    logic [FRACTION_W-1:0]       energy_fraction;
    logic [WIN_POS_W-1:0]        win_pos;
    logic [BFP_EXP_W-1:0]        exponent;
  } msh_ft_scan_t;

  // Status towards the register file
  typedef struct packed {
    logic                        valid;
    logic                        found;
    logic                        spread_over_guard;
    logic                        in_band;
    logic                        request_pending;
    logic                        clamped;
    logic                        clamp_event;
    logic                        withdraw_event;
    msh_move_t                   last_move;
    logic [FRACTION_W-1:0]       energy_fraction;
    logic signed [CIR_BIN_W-1:0] peak_bin;
    logic signed [CIR_BIN_W-1:0] last_bin;
    logic [BFP_EXP_W-1:0]        exponent;
  } msh_ft_status_t;

endpackage
