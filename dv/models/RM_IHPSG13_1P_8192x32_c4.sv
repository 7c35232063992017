// Simulation model of the kit's 8192 x 32 single-port SRAM macro

module RM_IHPSG13_1P_8192x32_c4 (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [12:0] A_ADDR,
    input logic [31:0] A_DIN,
    input logic A_DLY,
    output logic [31:0] A_DOUT
);

  msh_sram_model #(
      .ADDR_W(13),
      .DATA_W(32)
  ) u_model (
      .clk(A_CLK),
      .enable(A_MEN),
      .write(A_WEN),
      .read(A_REN),
      .addr(A_ADDR),
      .wdata(A_DIN),
      .bit_mask({32{1'b1}}),
      .delay_tie(A_DLY),
      .test_enable(1'b0),
      .rdata(A_DOUT)
  );

endmodule
