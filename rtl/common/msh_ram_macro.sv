// One SRAM macro of the kit behind a plain single-port interface, with its test pins tied off

// Every macro with a built-in test port has the same pins, so one instance text serves them all
`define MSH_RAM_MACRO_BIST(NAME) \
    NAME u_macro ( \
        .A_CLK      (clk), \
        .A_MEN      (enable), \
        .A_WEN      (write), \
        .A_REN      (read), \
        .A_ADDR     (addr), \
        .A_DIN      (wdata), \
        .A_DLY      (1'b1), \
        .A_DOUT     (rdata), \
        .A_BM       ({MACRO_WIDTH{1'b1}}), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR({ADDR_W{1'b0}}), \
        .A_BIST_DIN ({MACRO_WIDTH{1'b0}}), \
        .A_BIST_BM  ({MACRO_WIDTH{1'b0}}) \
    );

module msh_ram_macro #(
    parameter int MACRO_DEPTH = 1024,
    parameter int MACRO_WIDTH = 32,
    localparam int ADDR_W = $clog2(MACRO_DEPTH)
) (
    input  logic                   clk,
    input  logic                   enable,
    input  logic                   write,
    input  logic [     ADDR_W-1:0] addr,
    input  logic [MACRO_WIDTH-1:0] wdata,
    output logic [MACRO_WIDTH-1:0] rdata
);

  logic read;

  // A read and a write in one access would be a write-through, which we never ask for
  assign read = ~write;

  // A_DLY must be tied high, and the built-in test port stays unused
  if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_64x64
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 8) begin : g_256x8
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_256x8_c3_bm_bist)
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 16) begin : g_256x16
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 48) begin : g_256x48
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_256x48_c2_bm_bist)
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : g_256x64
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : g_512x8
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_512x8_c3_bm_bist)
  end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 16) begin : g_512x16
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 32) begin : g_512x32
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 64) begin : g_512x64
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 8) begin : g_1024x8
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_1024x8_c2_bm_bist)
  end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 16) begin : g_1024x16
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 32) begin : g_1024x32
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 64) begin : g_1024x64
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 64) begin : g_2048x64
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else if (MACRO_DEPTH == 4096 && MACRO_WIDTH == 8) begin : g_4096x8
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_4096x8_c3_bm_bist)
  end else if (MACRO_DEPTH == 4096 && MACRO_WIDTH == 16) begin : g_4096x16
    `MSH_RAM_MACRO_BIST(RM_IHPSG13_1P_4096x16_c3_bm_bist)
  end else if (MACRO_DEPTH == 8192 && MACRO_WIDTH == 32) begin : g_8192x32
    RM_IHPSG13_1P_8192x32_c4 u_macro (
        .A_CLK (clk),
        .A_MEN (enable),
        .A_WEN (write),
        .A_REN (read),
        .A_ADDR(addr),
        .A_DIN (wdata),
        .A_DLY (1'b1),
        .A_DOUT(rdata)
    );
  end else begin : g_unknown
    $error("msh_ram_macro: no SRAM macro of this depth and width");
  end

endmodule

`undef MSH_RAM_MACRO_BIST
