// Latencies and limits of the shared RTL blocks

package msh_common_pkg;

  // Clocks from an accepted input to its result
  localparam int RAM_SP_READ_LATENCY = 1;
  localparam int CMUL_LATENCY = 3;
  localparam int SINCOS_LATENCY = 5;
  localparam int ROTATOR_PHASE_LATENCY = 1;
  localparam int ROTATOR_LATENCY = ROTATOR_PHASE_LATENCY + SINCOS_LATENCY + CMUL_LATENCY;

  // A complex multiplier with its b operand split adds a clock
  function automatic int cmul_latency(input int b_low_w);
    return (b_low_w > 0) ? CMUL_LATENCY + 1 : CMUL_LATENCY;
  endfunction

  // Pre-rotation, one iteration per stage, three gain product stages, saturation
  function automatic int cordic_vec_latency(input int iterations);
    return 1 + iterations + 4;
  endfunction

  // Rotations by whole 32ths of a turn, Q1.14
  localparam int TURN32_W = 16;
  localparam int TURN32_FRAC_W = 14;
  localparam int TURN32_STEPS_W = 5;

  typedef struct packed {
    logic signed [TURN32_W-1:0] re;
    logic signed [TURN32_W-1:0] im;
  } msh_turn32_t;

  // e^{-j 2 pi p / 32}
  function automatic msh_turn32_t turn32_rotation(input logic [TURN32_STEPS_W-1:0] phase);
    msh_turn32_t base;
    msh_turn32_t quadrant;
    case (phase[2:0])
      3'd0: base = '{re: 16'sd16384, im: 16'sd0};
      3'd1: base = '{re: 16'sd16069, im: -16'sd3196};
      3'd2: base = '{re: 16'sd15137, im: -16'sd6270};
      3'd3: base = '{re: 16'sd13623, im: -16'sd9102};
      3'd4: base = '{re: 16'sd11585, im: -16'sd11585};
      3'd5: base = '{re: 16'sd9102, im: -16'sd13623};
      3'd6: base = '{re: 16'sd6270, im: -16'sd15137};
      default: base = '{re: 16'sd3196, im: -16'sd16069};
    endcase
    // each quadrant multiplies by -j
    case (phase[4:3])
      2'd0: quadrant = base;
      2'd1: quadrant = '{re: base.im, im: -base.re};
      2'd2: quadrant = '{re: -base.re, im: -base.im};
      default: quadrant = '{re: -base.im, im: base.re};
    endcase
    return quadrant;
  endfunction

  // Arrays up to this size are built from flops
  localparam int RAM_FLOP_MAX_BITS = 4096;

endpackage
