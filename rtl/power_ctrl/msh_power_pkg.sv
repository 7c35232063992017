// Sleep sequencer states of the power controller

package msh_power_pkg;

  typedef enum logic [3:0] {
    PWR_AWAKE     = 4'd0,
    PWR_COUNT     = 4'd1,
    PWR_STOP      = 4'd2,
    PWR_EMPTY     = 4'd3,
    PWR_SETTLE    = 4'd4,
    PWR_DRAIN     = 4'd5,
    PWR_FLUSH     = 4'd6,
    PWR_IDLE_WAIT = 4'd7,
    PWR_ASLEEP    = 4'd8
  } msh_power_state_e;

  // Boundaries after the request that complete the symbols in flight
  localparam int EXTRA_SYMBOLS = 3;
  localparam int EXTRA_W = $clog2(EXTRA_SYMBOLS + 1);

endpackage
