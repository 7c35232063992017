// Constants and records private to the equalizer

package msh_eq_pkg;

  import msh_pkg::*;

  // Channel power, its normalized mantissa and the reciprocal. The power and the product Y H* are
  // sums over the branches, so each branch beyond the first takes a bit.
  localparam int BRANCH_SUM_W = $clog2(ANTENNAS);
  localparam int POWER_W = 2 * CE_W + BRANCH_SUM_W;
  localparam int EXP_W = $clog2(POWER_W);
  localparam int MANT_W = 18;
  localparam int RECIP_FRAC_W = 16;
  localparam int RECIP_W = RECIP_FRAC_W + 1;
  localparam int SEED_BITS = 6;
  localparam int RECIP_LATENCY = 7;

  // Output I/Q carry 11 fraction bits, and CSI is (|H|^2 * csi_scale) >> CSI_SHIFT, so a channel of
  // the carrier format's unit magnitude 2^(CE_W-4) gives a CSI of csi_scale in every build
  localparam int OUT_FRAC_W = 11;
  localparam int CSI_SHIFT = 2 * CE_W - 8;
  // Width of the CSI_SCALE register field
  localparam int CSI_SCALE_W = 16;

  localparam int FIFO_DEPTH = 64;
  localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_COUNT_W = FIFO_ADDR_W + 1;

  // Flop queue between the FIFO RAM and the AXI4-Stream port
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Tag fields that travel with each beat
  typedef struct packed {
    logic                      frame_known;
    logic [SYM_CNT_W-1:0]      count;
    logic [FRAME_W-1:0]        frame;
    logic [SYM_IN_FRAME_W-1:0] sym_in_frame;
  } eq_tag_t;

  // One FIFO entry: the whole output beat
  typedef struct packed {
    logic           last;
    msh_axis_user_t user;
    msh_axis_data_t data;
  } eq_beat_t;

  localparam int BEAT_W = $bits(eq_beat_t);

endpackage
