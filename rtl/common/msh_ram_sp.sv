// Single-port RAM with a registered read of one clock latency.
// An array of up to RAM_FLOP_MAX_BITS bits is a flop array. A larger one is tiled from one SRAM
// macro type of the kit, chosen at elaboration for the least area with a 10 um halo round every
// macro, unless MACRO_DEPTH and MACRO_WIDTH name one. Read data of a macro tiling is the macro
// output through the bank-select mux only, so the caller must register rdata before any logic.

module msh_ram_sp #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32,
    parameter int MACRO_DEPTH = 0,
    parameter int MACRO_WIDTH = 0,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam bit USE_FLOPS = DEPTH * WIDTH <= msh_common_pkg::RAM_FLOP_MAX_BITS;

  // Single-port macros of the kit: depth, width, and outline in units of 10 nm
  localparam int MACRO_TYPES = 18;
  localparam int HALO = 1000;

  function automatic int macro_depth(input int index);
    case (index)
      0: return 64;
      1, 2, 3, 4, 5: return 256;
      6, 7, 8, 9: return 512;
      10, 11, 12, 13: return 1024;
      14: return 2048;
      15, 16: return 4096;
      default: return 8192;
    endcase
  endfunction

  function automatic int macro_width(input int index);
    case (index)
      1, 6, 10, 15: return 8;
      2, 7, 11, 16: return 16;
      3, 8, 12, 17: return 32;
      4: return 48;
      default: return 64;
    endcase
  endfunction

  function automatic longint macro_height(input int index);
    case (index)
      0: return 6436;
      1: return 7410;
      2, 3, 4, 5: return 11878;
      6: return 11038;
      7, 8, 9: return 19134;
      10, 11, 12, 13: return 33646;
      14: return 62670;
      default: return 61830;
    endcase
  endfunction

  function automatic longint macro_outline_width(input int index);
    case (index)
      10: return 14688;
      1, 2, 6, 7, 11, 15: return 23680;
      3, 8, 12, 16: return 41664;
      4: return 59648;
      17: return 152016;
      default: return 78448;
    endcase
  endfunction

  function automatic longint tiling_cost(input int index);
    int rows;
    int columns;
    rows = (DEPTH + macro_depth(index) - 1) / macro_depth(index);
    columns = (WIDTH + macro_width(index) - 1) / macro_width(index);
    return longint'(rows * columns) * (macro_height(
        index
    ) + 2 * HALO) * (macro_outline_width(
        index
    ) + 2 * HALO);
  endfunction

  function automatic int best_macro();
    int best;
    best = 0;
    for (int index = 1; index < MACRO_TYPES; index++) begin
      if (tiling_cost(index) < tiling_cost(best)) begin
        best = index;
      end
    end
    return best;
  endfunction

  localparam int CHOSEN = best_macro();
  localparam int TILE_DEPTH = (MACRO_DEPTH > 0) ? MACRO_DEPTH : macro_depth(CHOSEN);
  localparam int TILE_WIDTH = (MACRO_WIDTH > 0) ? MACRO_WIDTH : macro_width(CHOSEN);

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] read_table[2**ADDR_W];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory_q[addr] <= wdata;
      end
    end

    // Addresses past the end read zero, so the read mux has no undefined input
    for (genvar entry = 0; entry < 2 ** ADDR_W; entry++) begin : g_read_table
      if (entry < DEPTH) begin : g_used
        assign read_table[entry] = memory_q[entry];
      end else begin : g_unused
        assign read_table[entry] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata_q <= read_table[addr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macros
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int PADDED_W = COLUMNS * TILE_WIDTH;
    localparam int BANK_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [TILE_ADDR_W-1:0] word;
    logic [       ROWS-1:0] row_enable;
    logic [   PADDED_W-1:0] wdata_padded;
    logic [   PADDED_W-1:0] rdata_row      [ROWS];
    // Padding columns are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PADDED_W-1:0] rdata_selected;
    /* verilator lint_on UNUSEDSIGNAL */

    assign word = TILE_ADDR_W'(addr);
    assign wdata_padded = PADDED_W'(wdata);

    // Bank of the access, remembered for the read mux
    if (ROWS > 1) begin : g_banks
      logic [BANK_W-1:0] bank;
      logic [BANK_W-1:0] bank_q;

      assign bank = BANK_W'(addr >> TILE_ADDR_W);

      for (genvar row = 0; row < ROWS; row++) begin : g_enable
        assign row_enable[row] = en && (bank == BANK_W'(row));
      end

      always_ff @(posedge clk) begin
        if (en && !we) begin
          bank_q <= bank;
        end
      end

      // Bank numbers past the last row select zero, so the mux has no undefined input
      logic [PADDED_W-1:0] bank_rdata[2**BANK_W];

      for (genvar row = 0; row < 2 ** BANK_W; row++) begin : g_mux_input
        if (row < ROWS) begin : g_used
          assign bank_rdata[row] = rdata_row[row];
        end else begin : g_unused
          assign bank_rdata[row] = '0;
        end
      end

      assign rdata_selected = bank_rdata[bank_q];
    end else begin : g_one_bank
      assign row_enable = en;
      assign rdata_selected = rdata_row[0];
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        msh_ram_macro #(
            .MACRO_DEPTH(TILE_DEPTH),
            .MACRO_WIDTH(TILE_WIDTH)
        ) u_macro (
            .clk   (clk),
            .enable(row_enable[row]),
            .write (we),
            .addr  (word),
            .wdata (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .rdata (rdata_row[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign rdata = rdata_selected[WIDTH-1:0];
  end

endmodule
