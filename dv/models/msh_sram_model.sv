// Behavioural core of the kit's single-port SRAM macros, for simulation only

module msh_sram_model #(
    parameter int ADDR_W = 10,
    parameter int DATA_W = 32
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic              read,
    input  logic [ADDR_W-1:0] addr,
    input  logic [DATA_W-1:0] wdata,
    input  logic [DATA_W-1:0] bit_mask,
    input  logic              delay_tie,
    input  logic              test_enable,
    output logic [DATA_W-1:0] rdata
);

  logic [DATA_W-1:0] memory_q[2**ADDR_W];
  logic [DATA_W-1:0] merged;

  assign merged = (memory_q[addr] & ~bit_mask) | (wdata & bit_mask);

  // A write with read enable is a write-through and returns the merged word, as the
  // datasheet's operation table gives; a write alone leaves the output as it was.
  //
  // An unknown enable may or may not have accessed the macro, so the output and every word it
  // may have written become unknown. This only arises in four-state simulation of the netlist.
  always_ff @(posedge clk) begin
    if ($isunknown(enable)) begin
      rdata <= 'x;
      if (write !== 1'b0) begin
        if ($isunknown(addr)) begin
          memory_q <= '{default: 'x};
        end else begin
          memory_q[addr] <= 'x;
        end
      end
    end else if (enable) begin
      if ($isunknown({write, read, addr}) || delay_tie !== 1'b1 || test_enable !== 1'b0) begin
        $error("%m: access with unknown controls, A_DLY not high or the test port enabled");
        rdata <= 'x;
      end else if (write) begin
        memory_q[addr] <= merged;
        if (read) begin
          rdata <= merged;
        end
      end else if (read) begin
        rdata <= memory_q[addr];
      end
    end
  end

endmodule
