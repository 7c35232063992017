// Three banks of four single-port sub-banks. Every sub-bank takes its one access per clock from
// the port that owns the bank's role, so two ports never meet on one macro. Read data goes back
// to each port through the bank that held the port's role when the read was made.

module msh_fft_memory
  import msh_pkg::*;
  import msh_fft_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  msh_fft_role_e                      role          [    BANKS],
    input  logic                               fill_we,
    input  logic              [FFT_ADDR_W-1:0] fill_addr,
    input  msh_fft_word_t                      fill_data,
    input  logic                               load_we,
    input  logic              [FFT_ADDR_W-1:0] load_addr,
    input  msh_fft_word_t                      load_data,
    input  logic                               engine_rd_en,
    input  msh_fft_local_t                     engine_rd_addr[SUB_BANKS],
    output msh_fft_word_t                      engine_rd_data[SUB_BANKS],
    input  logic                               engine_wr_en,
    input  msh_fft_local_t                     engine_wr_addr[SUB_BANKS],
    input  msh_fft_word_t                      engine_wr_data[SUB_BANKS],
    input  logic                               result_en,
    input  msh_fft_local_t                     result_addr   [SUB_BANKS],
    output msh_fft_word_t                      result_data   [SUB_BANKS],
    input  logic                               cir_en,
    input  msh_fft_sub_bank_t                  cir_sub_bank,
    input  msh_fft_local_t                     cir_addr,
    output msh_fft_word_t                      cir_data      [SUB_BANKS]
);

  logic                                 ram_en        [BANKS][SUB_BANKS];
  logic                                 ram_we        [BANKS][SUB_BANKS];
  msh_fft_local_t                       ram_addr      [BANKS][SUB_BANKS];
  msh_fft_word_t                        ram_wdata     [BANKS][SUB_BANKS];
  msh_fft_word_t                        ram_rdata     [BANKS][SUB_BANKS];
  msh_fft_sub_bank_t                    fill_sub_bank;
  msh_fft_sub_bank_t                    load_sub_bank;
  logic              [BANK_INDEX_W-1:0] engine_bank;
  logic              [BANK_INDEX_W-1:0] result_bank;
  logic              [BANK_INDEX_W-1:0] cir_bank;
  logic              [BANK_INDEX_W-1:0] engine_bank_q;
  logic              [BANK_INDEX_W-1:0] result_bank_q;
  logic              [BANK_INDEX_W-1:0] cir_bank_q;

  assign fill_sub_bank = sub_bank(fill_addr);
  assign load_sub_bank = sub_bank(load_addr);

  // Port of each sub-bank by role
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int sub = 0; sub < SUB_BANKS; sub++) begin
        ram_en[bank][sub]    = 1'b0;
        ram_we[bank][sub]    = 1'b0;
        ram_addr[bank][sub]  = '0;
        ram_wdata[bank][sub] = '0;
        unique case (role[bank])
          ROLE_FILL: begin
            ram_en[bank][sub]    = fill_we && (fill_sub_bank == SUB_BANK_W'(sub));
            ram_we[bank][sub]    = 1'b1;
            ram_addr[bank][sub]  = fill_addr[FFT_ADDR_W-1:2];
            ram_wdata[bank][sub] = fill_data;
          end
          ROLE_LOAD: begin
            ram_en[bank][sub]    = load_we && (load_sub_bank == SUB_BANK_W'(sub));
            ram_we[bank][sub]    = 1'b1;
            ram_addr[bank][sub]  = load_addr[FFT_ADDR_W-1:2];
            ram_wdata[bank][sub] = load_data;
          end
          ROLE_ENGINE_READ: begin
            ram_en[bank][sub]   = engine_rd_en;
            ram_addr[bank][sub] = engine_rd_addr[sub];
          end
          ROLE_ENGINE_WRITE: begin
            ram_en[bank][sub]    = engine_wr_en;
            ram_we[bank][sub]    = 1'b1;
            ram_addr[bank][sub]  = engine_wr_addr[sub];
            ram_wdata[bank][sub] = engine_wr_data[sub];
          end
          ROLE_RESULT: begin
            ram_en[bank][sub]   = result_en;
            ram_addr[bank][sub] = result_addr[sub];
          end
          ROLE_CIR: begin
            ram_en[bank][sub]   = cir_en && (cir_sub_bank == SUB_BANK_W'(sub));
            ram_addr[bank][sub] = cir_addr;
          end
          default: begin
          end
        endcase
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar sub = 0; sub < SUB_BANKS; sub++) begin : g_sub_bank
      msh_ram_sp #(
          .DEPTH(SUB_BANK_DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[bank][sub]),
          .we   (ram_we[bank][sub]),
          .addr (ram_addr[bank][sub]),
          .wdata(ram_wdata[bank][sub]),
          .rdata(ram_rdata[bank][sub])
      );
    end
  end

  // Bank of each read port
  always_comb begin
    engine_bank = '0;
    result_bank = '0;
    cir_bank    = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (role[bank] == ROLE_ENGINE_READ) begin
        engine_bank = BANK_INDEX_W'(bank);
      end
      if (role[bank] == ROLE_RESULT) begin
        result_bank = BANK_INDEX_W'(bank);
      end
      if (role[bank] == ROLE_CIR) begin
        cir_bank = BANK_INDEX_W'(bank);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_bank_q <= '0;
      result_bank_q <= '0;
      cir_bank_q    <= '0;
    end else begin
      if (engine_rd_en) begin
        engine_bank_q <= engine_bank;
      end
      if (result_en) begin
        result_bank_q <= result_bank;
      end
      if (cir_en) begin
        cir_bank_q <= cir_bank;
      end
    end
  end

  // Read data, bank-select mux only
  always_comb begin
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      engine_rd_data[sub] = ram_rdata[0][sub];
      result_data[sub]    = ram_rdata[0][sub];
      cir_data[sub]       = ram_rdata[0][sub];
      for (int bank = 1; bank < BANKS; bank++) begin
        if (engine_bank_q == BANK_INDEX_W'(bank)) begin
          engine_rd_data[sub] = ram_rdata[bank][sub];
        end
        if (result_bank_q == BANK_INDEX_W'(bank)) begin
          result_data[sub] = ram_rdata[bank][sub];
        end
        if (cir_bank_q == BANK_INDEX_W'(bank)) begin
          cir_data[sub] = ram_rdata[bank][sub];
        end
      end
    end
  end

endmodule
