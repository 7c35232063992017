// Three-symbol data delay. Each incoming carrier waits LOOKAHEAD strobes in a flop FIFO and is then
// written to the ring address that was read one clock before for the delayed symbol, so every
// carrier slot costs exactly one read and one write. The delayed carrier is rotated from its own
// window to the current one. While no delayed symbol is in the ring the read may take another
// slot instead (the side read), and the current carrier then travels beside the one read.

module msh_ce_data_delay
  import msh_pkg::*;
  import msh_ce_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    // per symbol
    input  logic            [          1:0] ring_slot,
    input  logic                            read_enable,
    input  logic                            side_enable,
    input  logic            [          1:0] side_slot,
    input  logic signed     [WIN_POS_W-1:0] delta,
    input  logic            [          3:0] window_log2,
    // a strobe pushes an incoming carrier or, while flushing, a bubble
    input  logic                            strobe,
    input  logic                            push_valid,
    input  ce_lookahead_t                   push_entry,
    // delayed carrier
    output logic                            out_valid,
    output msh_carrier_iq_t                 out_iq,
    output ce_delay_meta_t                  out_meta,
    output msh_carrier_iq_t                 out_current
);

  localparam int META_W = $bits(ce_delay_meta_t);
  localparam int TAG_W = META_W + 2 * CE_W;
  localparam logic [RING_ADDR_W-1:0] SLOT_BASE1 = RING_ADDR_W'(K_CAP);
  localparam logic [RING_ADDR_W-1:0] SLOT_BASE2 = RING_ADDR_W'(2 * K_CAP);

  ce_lookahead_t                     lookahead_q       [LOOKAHEAD];
  logic            [  LOOKAHEAD-1:0] lookahead_valid_q;
  ce_lookahead_t                     leaving;
  logic                              leaving_valid;
  logic            [RING_ADDR_W-1:0] slot_base;
  logic            [RING_ADDR_W-1:0] read_base;
  msh_carrier_iq_t                   current_s1_q;
  msh_carrier_iq_t                   current_s2_q;
  logic            [RING_ADDR_W-1:0] ring_addr;
  logic            [RING_ADDR_W-1:0] write_addr_q;
  logic                              ring_read;
  logic                              ring_write_q;
  logic            [     2*CE_W-1:0] write_data_q;
  logic            [     2*CE_W-1:0] ring_rdata;
  logic                              read_s1_q;
  logic                              read_s2_q;
  ce_delay_meta_t                    meta_s1_q;
  ce_delay_meta_t                    meta_s2_q;
  msh_carrier_iq_t                   data_s2_q;
  logic signed     [        BIN_W:0] bin_s1_q;
  logic signed     [        BIN_W:0] bin_s2_q;
  logic                              ring_en;
  logic            [      TAG_W-1:0] rotated_tag;

  assign leaving       = lookahead_q[LOOKAHEAD-1];
  assign leaving_valid = strobe && lookahead_valid_q[LOOKAHEAD-1];

  // Look-ahead FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookahead_valid_q <= '0;
    end else if (clear) begin
      lookahead_valid_q <= '0;
    end else if (strobe) begin
      lookahead_valid_q <= {lookahead_valid_q[LOOKAHEAD-2:0], push_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (strobe) begin
      lookahead_q[0] <= push_entry;
      for (int position = 1; position < LOOKAHEAD; position++) begin
        lookahead_q[position] <= lookahead_q[position-1];
      end
    end
  end

  // Ring access: read the delayed symbol, then write the leaving carrier to the same address
  always_comb begin
    case (ring_slot)
      2'd1: slot_base = SLOT_BASE1;
      2'd2: slot_base = SLOT_BASE2;
      default: slot_base = '0;
    endcase
    case (side_slot)
      2'd1: read_base = SLOT_BASE1;
      2'd2: read_base = SLOT_BASE2;
      default: read_base = '0;
    endcase
  end

  assign ring_read = leaving_valid && (read_enable || side_enable);
  assign ring_en = ring_read || ring_write_q;
  assign ring_addr = ring_write_q ? write_addr_q
      : (read_enable ? slot_base : read_base) + RING_ADDR_W'(leaving.carrier.index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_write_q <= 1'b0;
    end else begin
      ring_write_q <= leaving_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (leaving_valid) begin
      write_addr_q <= slot_base + RING_ADDR_W'(leaving.carrier.index);
      write_data_q <= leaving.carrier.iq;
    end
  end

  msh_ram_sp #(
      .DEPTH(RING_DEPTH),
      .WIDTH(2 * CE_W)
  ) u_ring (
      .clk  (clk),
      .en   (ring_en),
      .we   (ring_write_q),
      .addr (ring_addr),
      .wdata(write_data_q),
      .rdata(ring_rdata)
  );

  // Read data registered, then rotated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1_q <= 1'b0;
      read_s2_q <= 1'b0;
    end else begin
      read_s1_q <= ring_read && !clear;
      read_s2_q <= read_s1_q && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_read) begin
      meta_s1_q.index   <= leaving.carrier.index;
      meta_s1_q.flags   <= leaving.carrier.flags;
      meta_s1_q.grid    <= leaving.grid;
      meta_s1_q.residue <= leaving.residue;
      bin_s1_q          <= leaving.carrier.bin;
      current_s1_q      <= leaving.carrier.iq;
    end
    if (read_s1_q) begin
      meta_s2_q    <= meta_s1_q;
      bin_s2_q     <= bin_s1_q;
      data_s2_q    <= ring_rdata;
      current_s2_q <= current_s1_q;
    end
  end

  msh_rotator #(
      .DATA_W(CE_W),
      .TAG_W (TAG_W)
  ) u_rotate (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (read_s2_q),
      .in_re      (data_s2_q.re),
      .in_im      (data_s2_q.im),
      .in_bin     (bin_s2_q),
      .in_delta   (delta),
      .in_fft_log2(window_log2),
      .in_tag     ({meta_s2_q, current_s2_q}),
      .out_valid  (out_valid),
      .out_re     (out_iq.re),
      .out_im     (out_iq.im),
      .out_tag    (rotated_tag)
  );

  assign out_meta    = rotated_tag[TAG_W-1-:META_W];
  assign out_current = rotated_tag[2*CE_W-1:0];

endmodule
