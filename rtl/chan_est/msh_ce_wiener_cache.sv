// Flop copy of the active Wiener bank. The map has one read port, so we sweep all 128 entries
// into flops while the estimator is idle between symbols with the Wiener map selected, and the
// FIR then reads a whole set in one clock. A symbol's drain starts a forward transform after the boundary at which the
// register file swaps banks, so the cache holds the new bank long before it is used.

module msh_ce_wiener_cache
  import msh_pkg::*;
  import msh_ce_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sweep,
    // map read port, one clock latency
    output logic     [WIENER_ADDR_W-1:0] map_addr,
    input  logic     [       COEF_W-1:0] map_data,
    // one set to the FIR
    input  logic     [        SET_W-1:0] set_index,
    output ce_coef_t [  WIENER_TAPS-1:0] set_coefs,
    output logic                         filled
);

  localparam logic [WIENER_ADDR_W-1:0] LAST_ADDR = WIENER_ADDR_W'(WIENER_DEPTH - 1);

  logic     [WIENER_ADDR_W-1:0]                  addr_q;
  logic     [WIENER_ADDR_W-1:0]                  write_addr_q;
  logic                                          read_pending_q;
  logic                                          filled_q;
  ce_coef_t [  WIENER_SETS-1:0][WIENER_TAPS-1:0] cache_q;

  // Address sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q         <= '0;
      write_addr_q   <= '0;
      read_pending_q <= 1'b0;
      filled_q       <= 1'b0;
    end else begin
      read_pending_q <= sweep;
      if (sweep) begin
        addr_q       <= (addr_q == LAST_ADDR) ? '0 : addr_q + 1'b1;
        write_addr_q <= addr_q;
      end
      if (read_pending_q && write_addr_q == LAST_ADDR) begin
        filled_q <= 1'b1;
      end
    end
  end

  // Coefficient flops, written one clock after their read
  always_ff @(posedge clk) begin
    for (int set = 0; set < WIENER_SETS; set++) begin
      for (int tap = 0; tap < WIENER_TAPS; tap++) begin
        if (read_pending_q && write_addr_q == WIENER_ADDR_W'(set * WIENER_TAPS + tap)) begin
          cache_q[set][tap] <= map_data;
        end
      end
    end
  end

  assign map_addr  = addr_q;
  assign set_coefs = cache_q[set_index];
  assign filled    = filled_q;

endmodule
