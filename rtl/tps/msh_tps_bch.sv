// Serial polynomial divider for the TPS code. We shift s1 to s67 in, one bit per clock, and keep
// the remainder modulo the programmed generator. A codeword gives its syndrome this way, and the
// information bits followed by fourteen zeros give the parity bits.

module msh_tps_bch
  import msh_pkg::*;
#(
    parameter int CODE_BITS   = TPS_BITS - 1,
    parameter int PARITY_BITS = 14
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   decode_bch_start,
    input  logic [  CODE_BITS-1:0] decode_bch_bits,
    input  logic [PARITY_BITS-1:0] decode_bch_poly,
    output logic                   bch_decode_done,
    output logic [PARITY_BITS-1:0] bch_decode_remainder
);

  localparam int COUNT_W = $clog2(CODE_BITS + 1);

  logic [  CODE_BITS-1:0] shift_q;
  logic [PARITY_BITS-1:0] poly_q;
  logic [PARITY_BITS-1:0] remainder_q;
  logic [    COUNT_W-1:0] left_q;
  logic                   done_q;
  logic                   busy;

  assign busy = left_q != '0;

  // Bit counter and done pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= busy && left_q == COUNT_W'(1);
      if (decode_bch_start) begin
        left_q <= COUNT_W'(CODE_BITS);
      end else if (busy) begin
        left_q <= left_q - COUNT_W'(1);
      end
    end
  end

  // Division, bit 0 first
  always_ff @(posedge clk) begin
    if (decode_bch_start) begin
      shift_q     <= decode_bch_bits;
      poly_q      <= decode_bch_poly;
      remainder_q <= '0;
    end else if (busy) begin
      shift_q <= shift_q >> 1;
      remainder_q <= {remainder_q[PARITY_BITS-2:0], shift_q[0]}
          ^ (remainder_q[PARITY_BITS-1] ? poly_q : '0);
    end
  end

  assign bch_decode_done      = done_q;
  assign bch_decode_remainder = remainder_q;

endmodule
