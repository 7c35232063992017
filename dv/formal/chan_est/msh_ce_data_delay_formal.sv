// Formal harness of the channel estimator's delay ring: the stream, the flush bubbles, the clear
// and the per-symbol settings are free, and no ring address may be written unless the symbol
// stored there was read from the same address one clock before. The settings of a symbol only
// change away from a ring access, as the estimator's sequence guarantees. A side read of another
// slot comes only while no delayed symbol is read. The build is the
// smallest one the package allows (32-point transform, 27 carriers, 81 ring entries).

module msh_ce_data_delay_formal
  import msh_pkg::*;
  import msh_ce_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          clear,
    input logic          [          1:0] ring_slot,
    input logic                          read_enable,
    input logic                          side_enable,
    input logic          [          1:0] side_slot,
    input logic signed   [WIN_POS_W-1:0] delta,
    input logic          [          3:0] window_log2,
    input logic                          strobe,
    input logic                          push_valid,
    input ce_lookahead_t                 push_entry
);

  logic                              out_valid;
  msh_carrier_iq_t                   out_iq;
  ce_delay_meta_t                    out_meta;
  msh_carrier_iq_t                   out_current;
  logic                              started_q = 1'b0;
  logic                              strobe_q;
  logic                              read_enable_q;
  logic                              side_enable_q;
  logic            [            1:0] side_slot_q;
  logic            [            1:0] ring_slot_q;
  logic                              previous_read_q;
  logic            [RING_ADDR_W-1:0] previous_addr_q;

  msh_ce_data_delay u_delay (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .ring_slot  (ring_slot),
      .read_enable(read_enable),
      .side_enable(side_enable),
      .side_slot  (side_slot),
      .delta      (delta),
      .window_log2(window_log2),
      .strobe     (strobe),
      .push_valid (push_valid),
      .push_entry (push_entry),
      .out_valid  (out_valid),
      .out_iq     (out_iq),
      .out_meta   (out_meta),
      .out_current(out_current)
  );

  always @(posedge clk) begin
    started_q       <= 1'b1;
    strobe_q        <= strobe;
    read_enable_q   <= read_enable;
    side_enable_q   <= side_enable;
    side_slot_q     <= side_slot;
    ring_slot_q     <= ring_slot;
    previous_read_q <= u_delay.ring_read;
    previous_addr_q <= u_delay.ring_addr;
  end

  // Environment
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (ring_slot != 2'd3);
    assume (side_slot != 2'd3 && side_slot != ring_slot);
    assume (!(read_enable && side_enable));
    assume (32'(push_entry.carrier.index) < K_CAP);
    if (started_q) begin
      assume (!(strobe && strobe_q));
      if (strobe_q) begin
        assume (read_enable == read_enable_q && ring_slot == ring_slot_q
                && side_enable == side_enable_q && side_slot == side_slot_q);
      end
    end
  end

  // No address is written before the symbol stored there has been read
  always_comb begin
    if (started_q && rst_n) begin
      assert (!(u_delay.ring_write_q && u_delay.read_enable)
              || (previous_read_q && previous_addr_q == u_delay.write_addr_q));
    end
  end

endmodule
