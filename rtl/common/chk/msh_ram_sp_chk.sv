// Assertions of the single-port RAM wrapper

module msh_ram_sp_chk #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata,
    input logic [ WIDTH-1:0] rdata
);

  // Access
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(en));
  a_access_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));
  a_write_data_known :
  assert property (@(posedge clk) en && we |-> !$isunknown(wdata));
  a_address_in_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH);

  // Read data changes only after a read; before the first read it may be unknown
  a_read_data_holds :
  assert property (@(posedge clk) !(en && !we) && !$isunknown(rdata) |=> $stable(rdata));

endmodule

bind msh_ram_sp msh_ram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_msh_ram_sp_chk (.*);
