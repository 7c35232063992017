// Search store. Carriers are kept at 8+8 bits in four banks interleaved by index modulo 4. The
// first search symbol is written, the second reads its predecessor, writes itself and stores the
// product d = Y(l) Y*(l-1) in a second array for the offset scan, while its power is summed by
// index modulo 12. In tracking the same read-then-write serves the continual pilots of the loop.
// Between the search and the first tracked walk the TPS seed reads both arrays. Each branch has
// its own value array, and the products and powers of the branches in service are summed exactly
// before the product array and the loop, so one branch in service gives the release values.

module msh_sync_track_store
  import msh_pkg::*;
#(
    parameter int VALUE_W = 8,
    parameter int PRODUCT_SHIFT = 5,
    parameter int POWER_ACC_W = 28,
    localparam int BANK_DEPTH = (SEARCH_BINS + 3) / 4,
    localparam int BANK_ADDR_W = $clog2(BANK_DEPTH),
    localparam int BRANCH_PRODUCT_W = 2 * VALUE_W + 1,
    localparam int PRODUCT_W = BRANCH_PRODUCT_W + $clog2(ANTENNAS),
    localparam int POWER_W = BRANCH_PRODUCT_W + $clog2(ANTENNAS)
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] store_mode,
    // of the flags only the continual one matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input msh_carrier_t [ANTENNAS-1:0] seq_all_carrier,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic seq_all_valid,
    input logic seq_all_sym_start,
    // branches summed at the symbol start; the one-branch build always sums its branch
    /* verilator lint_off UNUSEDSIGNAL */
    input msh_branch_mask_t store_service,
    /* verilator lint_on UNUSEDSIGNAL */
    // scan read port
    input logic [3:0] scan_store_rd,
    input logic [3:0][BANK_ADDR_W-1:0] scan_store_addr,
    output logic [3:0][2*VALUE_W-1:0] store_scan_data,
    // carrier power by index modulo 12
    output logic [11:0][POWER_ACC_W-1:0] store_scan_power,
    // TPS seed read port, while no walk runs
    input logic seed_store_rd,
    input logic [BANK_ADDR_W-1:0] seed_store_addr,
    input logic [1:0] seed_store_bank,
    output logic [ANTENNAS-1:0][3:0][2*VALUE_W-1:0] store_seed_value,
    // continual-pilot products for the carrier loop
    output logic store_loop_valid,
    output logic signed [PRODUCT_W-1:0] store_loop_product_re,
    output logic signed [PRODUCT_W-1:0] store_loop_product_im,
    output logic [POWER_W-1:0] store_loop_power,
    output logic [1:0] store_loop_side,
    // each branch's own product and powers, for its noise and pilot sums
    output logic signed [ANTENNAS-1:0][BRANCH_PRODUCT_W-1:0] store_noise_product_re,
    output logic signed [ANTENNAS-1:0][BRANCH_PRODUCT_W-1:0] store_noise_product_im,
    output logic [ANTENNAS-1:0][BRANCH_PRODUCT_W-1:0] store_noise_power,
    output logic [ANTENNAS-1:0][BRANCH_PRODUCT_W-1:0] store_noise_previous_power,
    output logic signed [BIN_W:0] store_noise_bin
);

  localparam int VALUE_SHIFT = CE_W - VALUE_W;
  localparam logic [1:0] MODE_FIRST = 2'd1;
  localparam logic [1:0] MODE_DIFF = 2'd2;
  localparam logic [1:0] MODE_PILOTS = 2'd3;

  typedef struct packed {
    logic signed [VALUE_W-1:0] re;
    logic signed [VALUE_W-1:0] im;
  } value_t;

  // Round and saturate to VALUE_W
  function automatic logic signed [VALUE_W-1:0] quantize(input logic signed [PRODUCT_W+1:0] value,
                                                         input int shift);
    logic signed [PRODUCT_W+1:0] rounded;
    rounded = (value + ((PRODUCT_W + 2)'(1) <<< (shift - 1))) >>> shift;
    if (rounded > (PRODUCT_W + 2)'((1 << (VALUE_W - 1)) - 1)) begin
      return VALUE_W'((1 << (VALUE_W - 1)) - 1);
    end else if (rounded < -(PRODUCT_W + 2)'(1 << (VALUE_W - 1))) begin
      return VALUE_W'(-(1 << (VALUE_W - 1)));
    end else begin
      return rounded[VALUE_W-1:0];
    end
  endfunction

  logic in_read;
  logic in_write;
  value_t [ANTENNAS-1:0] in_value;
  logic [3:0] mod12_q;
  logic sym_start_q;
  msh_branch_mask_t service_q;

  logic c1_write_q;
  logic c1_use_q;
  logic [CAR_IDX_W-1:0] c1_index_q;
  logic [1:0] c1_side_q;
  logic [1:0] c2_side_q;
  logic [1:0] c3_side_q;
  logic [1:0] c4_side_q;
  logic [3:0] c1_mod12_q;
  value_t [ANTENNAS-1:0] c1_value_q;

  logic c2_use_q;
  logic [CAR_IDX_W-1:0] c2_index_q;
  logic [3:0] c2_mod12_q;
  value_t [ANTENNAS-1:0] c2_value_q;
  value_t [ANTENNAS-1:0] c2_previous_q;

  logic c3_use_q;
  logic [CAR_IDX_W-1:0] c3_index_q;
  logic [3:0] c3_mod12_q;
  logic signed [ANTENNAS-1:0][2*VALUE_W-1:0] c3_rr_q;
  logic signed [ANTENNAS-1:0][2*VALUE_W-1:0] c3_ii_q;
  logic signed [ANTENNAS-1:0][2*VALUE_W-1:0] c3_ir_q;
  logic signed [ANTENNAS-1:0][2*VALUE_W-1:0] c3_ri_q;
  logic signed [ANTENNAS-1:0][2*VALUE_W-1:0] c3_power_re_q;
  logic signed [ANTENNAS-1:0][2*VALUE_W-1:0] c3_power_im_q;

  logic c4_use_q;
  logic [CAR_IDX_W-1:0] c4_index_q;
  logic [3:0] c4_mod12_q;
  logic signed [PRODUCT_W-1:0] c4_re_q;
  logic signed [PRODUCT_W-1:0] c4_im_q;
  logic [POWER_W-1:0] c4_power_q;
  logic signed [PRODUCT_W-1:0] c3_re_sum;
  logic signed [PRODUCT_W-1:0] c3_im_sum;
  logic [POWER_W-1:0] c3_power_sum;
  logic [1:0] mode_c1_q;
  logic [1:0] mode_c2_q;
  logic [1:0] mode_c3_q;
  logic [1:0] mode_c4_q;

  logic [3:0] value_en;
  logic [3:0] value_we;
  logic [3:0][BANK_ADDR_W-1:0] value_addr;
  logic [ANTENNAS-1:0][3:0][2*VALUE_W-1:0] value_rdata;
  logic [3:0] product_en;
  logic [3:0] product_we;
  logic [3:0][BANK_ADDR_W-1:0] product_addr;
  logic [2*VALUE_W-1:0] product_wdata;
  logic c4_product_write;

  // Carrier entry: index, bin and flags are shared and taken from the first entry
  assign in_read = seq_all_valid && (store_mode == MODE_DIFF
      || (store_mode == MODE_PILOTS && seq_all_carrier[0].flags.continual));
  assign in_write = seq_all_valid && (store_mode == MODE_FIRST || in_read);

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_entry
    assign in_value[a] = '{
            re: quantize((PRODUCT_W + 2)'(seq_all_carrier[a].iq.re), VALUE_SHIFT),
            im: quantize((PRODUCT_W + 2)'(seq_all_carrier[a].iq.im), VALUE_SHIFT)
        };
  end

  // The mode of a symbol is registered with its start, so clear one clock later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_start_q <= 1'b0;
    end else begin
      sym_start_q <= seq_all_sym_start;
    end
  end

  if (ANTENNAS > 1) begin : g_service
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        service_q <= '0;
      end else if (seq_all_sym_start) begin
        service_q <= store_service;
      end
    end
  end else begin : g_single_service
    assign service_q = '1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mod12_q <= '0;
    end else if (seq_all_sym_start) begin
      mod12_q <= '0;
    end else if (seq_all_valid) begin
      mod12_q <= (mod12_q == 4'd11) ? 4'd0 : mod12_q + 1'b1;
    end
  end

  // Stage pipeline control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_write_q <= 1'b0;
      c1_use_q   <= 1'b0;
      c2_use_q   <= 1'b0;
      c3_use_q   <= 1'b0;
      c4_use_q   <= 1'b0;
      mode_c1_q  <= '0;
      mode_c2_q  <= '0;
      mode_c3_q  <= '0;
      mode_c4_q  <= '0;
    end else begin
      c1_write_q <= in_write;
      c1_use_q   <= in_read;
      c2_use_q   <= c1_use_q;
      c3_use_q   <= c2_use_q;
      c4_use_q   <= c3_use_q;
      // The mode travels with its carrier, because the search ends a walk's mode right after the
      // walk's last carrier, while that carrier is still in the pipeline
      mode_c1_q  <= store_mode;
      mode_c2_q  <= mode_c1_q;
      mode_c3_q  <= mode_c2_q;
      mode_c4_q  <= mode_c3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_write) begin
      c1_index_q <= seq_all_carrier[0].index;
      c1_side_q  <= {seq_all_carrier[0].bin > 0, seq_all_carrier[0].bin < 0};
      c1_mod12_q <= mod12_q;
      c1_value_q <= in_value;
    end
    if (c1_use_q) begin
      c2_index_q <= c1_index_q;
      c2_side_q  <= c1_side_q;
      c2_mod12_q <= c1_mod12_q;
      c2_value_q <= c1_value_q;
      for (int a = 0; a < ANTENNAS; a++) begin
        c2_previous_q[a] <= value_t'(value_rdata[a][c1_index_q[1:0]]);
      end
    end
    if (c2_use_q) begin
      c3_index_q <= c2_index_q;
      c3_side_q  <= c2_side_q;
      c3_mod12_q <= c2_mod12_q;
    end
    if (c3_use_q) begin
      c4_index_q <= c3_index_q;
      c4_side_q  <= c3_side_q;
      c4_mod12_q <= c3_mod12_q;
      c4_re_q    <= c3_re_sum;
      c4_im_q    <= c3_im_sum;
      c4_power_q <= c3_power_sum;
    end
  end

  // Products and powers of each branch
  for (genvar a = 0; a < ANTENNAS; a++) begin : g_product
    always_ff @(posedge clk) begin
      if (c2_use_q) begin
        c3_rr_q[a] <= c2_value_q[a].re * c2_previous_q[a].re;
        c3_ii_q[a] <= c2_value_q[a].im * c2_previous_q[a].im;
        c3_ir_q[a] <= c2_value_q[a].im * c2_previous_q[a].re;
        c3_ri_q[a] <= c2_value_q[a].re * c2_previous_q[a].im;
        c3_power_re_q[a] <= c2_value_q[a].re * c2_value_q[a].re;
        c3_power_im_q[a] <= c2_value_q[a].im * c2_value_q[a].im;
      end
    end
  end

  // Sums over the branches in service
  always_comb begin
    c3_re_sum = '0;
    c3_im_sum = '0;
    c3_power_sum = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      if (service_q[a]) begin
        c3_re_sum = c3_re_sum + PRODUCT_W'(signed'(c3_rr_q[a])) + PRODUCT_W'(signed'(c3_ii_q[a]));
        c3_im_sum = c3_im_sum + PRODUCT_W'(signed'(c3_ir_q[a])) - PRODUCT_W'(signed'(c3_ri_q[a]));
        c3_power_sum = c3_power_sum + POWER_W'(unsigned'(c3_power_re_q[a]))
            + POWER_W'(unsigned'(c3_power_im_q[a]));
      end
    end
  end

  // Value arrays: read at entry, write back one clock later. The branches share addresses.
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      value_en[b] = (in_read && seq_all_carrier[0].index[1:0] == 2'(b))
          || (c1_write_q && c1_index_q[1:0] == 2'(b))
          || (seed_store_rd && seed_store_bank == 2'(b));
      value_we[b] = c1_write_q && c1_index_q[1:0] == 2'(b);
      if (value_we[b]) begin
        value_addr[b] = BANK_ADDR_W'(c1_index_q >> 2);
      end else if (in_read) begin
        value_addr[b] = BANK_ADDR_W'(seq_all_carrier[0].index >> 2);
      end else begin
        value_addr[b] = seed_store_addr;
      end
    end
  end

  assign store_seed_value = value_rdata;

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_branch
    for (genvar b = 0; b < 4; b++) begin : g_value_bank
      msh_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(2 * VALUE_W)
      ) u_value (
          .clk  (clk),
          .en   (value_en[b]),
          .we   (value_we[b]),
          .addr (value_addr[b]),
          .wdata(c1_value_q[a]),
          .rdata(value_rdata[a][b])
      );
    end
  end

  // Product array: written in the difference symbol, read by the scan
  assign c4_product_write = c4_use_q && mode_c4_q == MODE_DIFF;
  assign product_wdata = {
    quantize((PRODUCT_W + 2)'(c4_re_q), PRODUCT_SHIFT),
    quantize((PRODUCT_W + 2)'(c4_im_q), PRODUCT_SHIFT)
  };

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      product_we[b] = c4_product_write && c4_index_q[1:0] == 2'(b);
      product_en[b] = product_we[b] || scan_store_rd[b]
          || (seed_store_rd && seed_store_bank == 2'(b));
      if (product_we[b]) begin
        product_addr[b] = BANK_ADDR_W'(c4_index_q >> 2);
      end else if (scan_store_rd[b]) begin
        product_addr[b] = scan_store_addr[b];
      end else begin
        product_addr[b] = seed_store_addr;
      end
    end
  end

  for (genvar b = 0; b < 4; b++) begin : g_product_bank
    msh_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(2 * VALUE_W)
    ) u_product (
        .clk  (clk),
        .en   (product_en[b]),
        .we   (product_we[b]),
        .addr (product_addr[b]),
        .wdata(product_wdata),
        .rdata(store_scan_data[b])
    );
  end

  // Pilot power by index modulo 12
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_scan_power <= '0;
    end else if (sym_start_q && store_mode == MODE_DIFF) begin
      store_scan_power <= '0;
    end else if (c4_product_write) begin
      for (int i = 0; i < 12; i++) begin
        if (c4_mod12_q == 4'(i)) begin
          store_scan_power[i] <= store_scan_power[i] + POWER_ACC_W'(c4_power_q);
        end
      end
    end
  end

  // Loop output
  assign store_loop_valid = c4_use_q && mode_c4_q == MODE_PILOTS;
  assign store_loop_product_re = c4_re_q;
  assign store_loop_product_im = c4_im_q;
  assign store_loop_power = c4_power_q;
  assign store_loop_side = c4_side_q;

  // Per-branch terms of the noise sums, registered beside the summed ones
  if (ANTENNAS > 1) begin : g_noise_terms
    logic signed [ANTENNAS-1:0][2*VALUE_W-1:0] c3_previous_re_q;
    logic signed [ANTENNAS-1:0][2*VALUE_W-1:0] c3_previous_im_q;
    logic signed [BIN_W:0] c1_bin_q;
    logic signed [BIN_W:0] c2_bin_q;
    logic signed [BIN_W:0] c3_bin_q;

    always_ff @(posedge clk) begin
      if (in_write) begin
        c1_bin_q <= seq_all_carrier[0].bin;
      end
      if (c1_use_q) begin
        c2_bin_q <= c1_bin_q;
      end
      if (c2_use_q) begin
        c3_bin_q <= c2_bin_q;
      end
      if (c3_use_q) begin
        store_noise_bin <= c3_bin_q;
      end
    end

    for (genvar a = 0; a < ANTENNAS; a++) begin : g_branch_terms
      always_ff @(posedge clk) begin
        if (c2_use_q) begin
          c3_previous_re_q[a] <= c2_previous_q[a].re * c2_previous_q[a].re;
          c3_previous_im_q[a] <= c2_previous_q[a].im * c2_previous_q[a].im;
        end
        if (c3_use_q) begin
          store_noise_product_re[a] <= BRANCH_PRODUCT_W'(signed'(c3_rr_q[a]))
              + BRANCH_PRODUCT_W'(signed'(c3_ii_q[a]));
          store_noise_product_im[a] <= BRANCH_PRODUCT_W'(signed'(c3_ir_q[a]))
              - BRANCH_PRODUCT_W'(signed'(c3_ri_q[a]));
          store_noise_power[a] <= BRANCH_PRODUCT_W'(unsigned'(c3_power_re_q[a]))
              + BRANCH_PRODUCT_W'(unsigned'(c3_power_im_q[a]));
          store_noise_previous_power[a] <= BRANCH_PRODUCT_W'(unsigned'(c3_previous_re_q[a]))
              + BRANCH_PRODUCT_W'(unsigned'(c3_previous_im_q[a]));
        end
      end
    end
  end else begin : g_single_terms
    // One branch: no noise sums, so no extra registers
    assign store_noise_product_re = '0;
    assign store_noise_product_im = '0;
    assign store_noise_power = '0;
    assign store_noise_previous_power = '0;
    assign store_noise_bin = '0;
  end

endmodule
