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

  // Arrays up to this size are built from flops
  localparam int RAM_FLOP_MAX_BITS = 4096;

endpackage
