// Bank roles, job states and address maps of the FFT engine

package msh_fft_pkg;

  import msh_pkg::*;

  localparam int BANKS = 3;
  localparam int SUB_BANKS = 4;
  localparam int BANK_INDEX_W = 2;
  localparam int SUB_BANK_W = 2;
  localparam int LOCAL_W = FFT_ADDR_W - 2;
  localparam int SUB_BANK_DEPTH = MAX_FFT / SUB_BANKS;
  localparam int WORD_W = 2 * FFT_W;
  localparam int LOG2_W = 4;
  localparam int MIN_LOG2 = 10;
  localparam int BITS_W = 4;
  localparam int SHIFT_W = 2;
  localparam int MAGNITUDE_W = FFT_W - 1;

  // Twiddle angles are counted on the grid of the largest supported size
  localparam int ANGLE_W = 13;
  localparam int TWIDDLE_W = 18;
  localparam int TWIDDLE_FRAC = 16;

  typedef enum logic [3:0] {
    ROLE_FREE         = 4'd0,
    ROLE_FILL         = 4'd1,
    ROLE_QUEUED       = 4'd2,
    ROLE_ENGINE_READ  = 4'd3,
    ROLE_ENGINE_WRITE = 4'd4,
    ROLE_RESULT       = 4'd5,
    ROLE_LOAD         = 4'd6,
    ROLE_HELD         = 4'd7,
    ROLE_CIR          = 4'd8
  } msh_fft_role_e;

  typedef enum logic [2:0] {
    JOB_IDLE      = 3'd0,
    JOB_FORWARD   = 3'd1,
    JOB_DRAIN     = 3'd2,
    JOB_LOAD_WAIT = 3'd3,
    JOB_INVERSE   = 3'd4,
    JOB_CIR       = 3'd5
  } msh_fft_job_e;

  typedef logic [LOCAL_W-1:0] msh_fft_local_t;
  typedef logic [SUB_BANK_W-1:0] msh_fft_sub_bank_t;

  // Sum of the base-4 digits modulo 4
  function automatic msh_fft_sub_bank_t sub_bank(input logic [FFT_ADDR_W-1:0] address);
    logic [FFT_ADDR_W+1:0] padded;
    msh_fft_sub_bank_t total;
    padded = {2'b00, address};
    total  = '0;
    for (int digit = 0; digit < (FFT_ADDR_W + 1) / 2; digit++) begin
      total = total + padded[2*digit+:2];
    end
    return total;
  endfunction

  // Address that holds bin k (or CIR sample k) after the last pass of a 2^log2n transform
  function automatic logic [FFT_ADDR_W-1:0] bin_address(input logic [FFT_ADDR_W-1:0] k,
                                                        input logic [LOG2_W-1:0] log2n);
    logic [FFT_ADDR_W-1:0] address;
    address = '0;
    for (int size = MIN_LOG2; size <= MAX_FFT_LOG2; size++) begin
      if (log2n == LOG2_W'(size)) begin
        for (int stage = 0; stage < size / 2; stage++) begin
          address[size-2-2*stage+:2] = k[2*stage+:2];
        end
        if (size % 2 == 1) begin
          address[0] = k[size-1];
        end
      end
    end
    return address;
  endfunction

  // One's complement magnitude, enough for the block exponent
  function automatic logic [MAGNITUDE_W-1:0] magnitude(input msh_fft_word_t word);
    logic [MAGNITUDE_W-1:0] re_abs;
    logic [MAGNITUDE_W-1:0] im_abs;
    re_abs = word.re[FFT_W-1] ? ~word.re[MAGNITUDE_W-1:0] : word.re[MAGNITUDE_W-1:0];
    im_abs = word.im[FFT_W-1] ? ~word.im[MAGNITUDE_W-1:0] : word.im[MAGNITUDE_W-1:0];
    return re_abs | im_abs;
  endfunction

  // Number of significant bits of an OR of magnitudes
  function automatic logic [BITS_W-1:0] significant_bits(input logic [MAGNITUDE_W-1:0] value);
    logic [BITS_W-1:0] bits;
    bits = '0;
    for (int bit_index = 0; bit_index < MAGNITUDE_W; bit_index++) begin
      if (value[bit_index]) begin
        bits = BITS_W'(bit_index + 1);
      end
    end
    return bits;
  endfunction

endpackage
