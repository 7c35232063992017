// Stand-in for the SRAM macro wrapper in proofs: read data is free on every clock, so a property
// proven with it holds whatever the memory returns.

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

  (* anyseq *) logic [MACRO_WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
