// Assertions on the FFT banks: each sub-bank is reached only by the port of its bank's role

module msh_fft_memory_chk
  import msh_pkg::*;
  import msh_fft_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input msh_fft_role_e role        [BANKS],
    input logic          ram_en      [BANKS][SUB_BANKS],
    input logic          ram_we      [BANKS][SUB_BANKS],
    input logic          engine_rd_en,
    input logic          engine_wr_en,
    input logic          result_en,
    input logic          fill_we,
    input logic          load_we,
    input logic          cir_en
);

  logic writes_by_role;
  logic reads_by_role;
  logic requests_land;

  always_comb begin
    writes_by_role = 1'b1;
    reads_by_role  = 1'b1;
    requests_land  = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int sub = 0; sub < SUB_BANKS; sub++) begin
        if (ram_en[bank][sub] && ram_we[bank][sub] && role[bank] != ROLE_FILL
            && role[bank] != ROLE_ENGINE_WRITE && role[bank] != ROLE_LOAD) begin
          writes_by_role = 1'b0;
        end
        if (ram_en[bank][sub] && !ram_we[bank][sub] && role[bank] != ROLE_ENGINE_READ
            && role[bank] != ROLE_RESULT && role[bank] != ROLE_CIR) begin
          reads_by_role = 1'b0;
        end
        if ((role[bank] == ROLE_ENGINE_READ && engine_rd_en && !ram_en[bank][sub])
            || (role[bank] == ROLE_ENGINE_WRITE && engine_wr_en && !ram_en[bank][sub])
            || (role[bank] == ROLE_RESULT && result_en && !ram_en[bank][sub])) begin
          requests_land = 1'b0;
        end
      end
    end
  end

  a_writes_by_role :
  assert property (@(posedge clk) disable iff (!rst_n) writes_by_role);

  a_reads_by_role :
  assert property (@(posedge clk) disable iff (!rst_n) reads_by_role);

  a_requests_land :
  assert property (@(posedge clk) disable iff (!rst_n) requests_land);

  a_fill_has_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_we |-> role[0] == ROLE_FILL || role[1] == ROLE_FILL || role[2] == ROLE_FILL);

  a_load_has_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_we |-> role[0] == ROLE_LOAD || role[1] == ROLE_LOAD || role[2] == ROLE_LOAD);

  a_cir_has_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cir_en |-> role[0] == ROLE_CIR || role[1] == ROLE_CIR || role[2] == ROLE_CIR);

endmodule
