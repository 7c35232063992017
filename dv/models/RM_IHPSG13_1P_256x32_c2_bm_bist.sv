// Simulation model of the kit's 256 x 32 single-port SRAM macro

module RM_IHPSG13_1P_256x32_c2_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [7:0] A_ADDR,
    input logic [31:0] A_DIN,
    input logic A_DLY,
    output logic [31:0] A_DOUT,
    input logic [31:0] A_BM,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [7:0] A_BIST_ADDR,
    input logic [31:0] A_BIST_DIN,
    input logic [31:0] A_BIST_BM
);

  msh_sram_model #(
      .ADDR_W(8),
      .DATA_W(32)
  ) u_model (
      .clk(A_CLK),
      .enable(A_MEN),
      .write(A_WEN),
      .read(A_REN),
      .addr(A_ADDR),
      .wdata(A_DIN),
      .bit_mask(A_BM),
      .delay_tie(A_DLY),
      .test_enable(A_BIST_EN),
      .rdata(A_DOUT)
  );

  // The test port is checked to be disabled and otherwise not modelled
  /* verilator lint_off UNUSEDSIGNAL */
  logic test_port_unused;
  assign test_port_unused = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                              A_BIST_BM};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
