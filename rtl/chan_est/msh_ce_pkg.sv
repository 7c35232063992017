// Constants and records private to the channel estimator

package msh_ce_pkg;

  import msh_pkg::*;

  // Carriers the incoming stream waits before it is written over the delayed symbol. The Wiener
  // window reaches four grid positions (11 carriers) above the carrier, and a grid value is ready
  // 17 clocks after its carrier came in, so 14 is the least look-ahead that keeps it in time.
  localparam int LOOKAHEAD = 14;

  localparam int GRID_CAP = (K_CAP - 1) / 3 + 1;
  localparam int GRID_ADDR_W = $clog2(GRID_CAP);
  localparam int RING_SLOTS = 3;
  localparam int RING_DEPTH = RING_SLOTS * K_CAP;
  localparam int RING_ADDR_W = $clog2(RING_DEPTH);
  localparam int PILOT_SLOTS = 2;
  localparam int GRID_CLASSES = 4;

  // Reciprocal of the pilot boost, unsigned with 14 fraction bits
  localparam int BOOST_FRAC_W = 14;
  localparam int RECIP_W = 17;

  localparam int RECIP_LATENCY = 6;

  // Interpolation weights in quarters of a pilot period
  localparam int WEIGHT_W = 3;

  // Clocks from the last flush strobe until every pipeline has emptied
  localparam int TAIL_CLOCKS = 32;

  // Frequency interpolation window: grid positions g-3 to g+4 around carrier 3g+r, coefficients
  // signed Q2.14, and a grid buffer of 16 values by grid index
  localparam int WINDOW_LEFT = 3;
  localparam int COEF_FRAC_W = 14;
  localparam int GRID_BUFFER = 16;
  localparam int GRID_BUFFER_W = $clog2(GRID_BUFFER);

  // Fraction bits that a grid value keeps from its target window turn until its estimate is
  // turned back
  localparam int TURN_FRAC_W = 4;
  localparam int CE_FINE_W = CE_W + TURN_FRAC_W;

  // Wiener map layout: sets 0 to 2 by phase, then nine edge cases (3 to 11) by distance from the
  // edge
  localparam int EDGE_SET_BASE = 3;
  localparam int SET_W = $clog2(WIENER_SETS);

  typedef struct packed {
    msh_carrier_t          carrier;
    logic [GRID_IDX_W-1:0] grid;
    logic [1:0]            residue;
  } ce_lookahead_t;

  // What travels beside a delayed carrier through the data rotator
  typedef struct packed {
    logic [CAR_IDX_W-1:0]  index;
    msh_carrier_flags_t    flags;
    logic [GRID_IDX_W-1:0] grid;
    logic [1:0]            residue;
  } ce_delay_meta_t;

  // One time-interpolated pilot-grid value
  typedef struct packed {
    logic [GRID_IDX_W-1:0] grid;
    logic                  epoch;
    logic                  estimate_valid;
    msh_carrier_iq_t       iq;
  } ce_grid_value_t;

  // A grid value turned to the target window, with TURN_FRAC_W fraction bits
  typedef struct packed {
    logic signed [CE_FINE_W-1:0] re;
    logic signed [CE_FINE_W-1:0] im;
  } ce_fine_iq_t;

  typedef struct packed {
    logic [GRID_IDX_W-1:0] grid;
    logic                  epoch;
    logic                  estimate_valid;
    ce_fine_iq_t           iq;
  } ce_turned_grid_t;

  // Weights of one grid class: stored slots 0 and 1 and the bypassed current pilot
  typedef struct packed {
    logic                valid;
    logic [WEIGHT_W-1:0] slot0;
    logic [WEIGHT_W-1:0] slot1;
    logic [WEIGHT_W-1:0] current;
  } ce_weights_t;

  typedef logic signed [COEF_W-1:0] ce_coef_t;

  // Held pilots: up to three symbols from the target, turned in four bands of bins
  localparam int HOLD_STEPS = 3;
  localparam int BANDS = 4;
  localparam int BAND_W = 2;
  localparam int COEF_GAIN_W = RECIP_W + 1;

  // Reciprocal of the boost, turned by a phase where the pilot is held
  typedef struct packed {
    logic signed [COEF_GAIN_W-1:0] re;
    logic signed [COEF_GAIN_W-1:0] im;
  } ce_gain_t;

  // Distance of a class's held source: none, or d = 1 to 3 after or before the target
  typedef struct packed {
    logic       held;
    logic       early;
    logic [1:0] distance;
  } hold_code_t;

endpackage
