// Map memory with consumer read ports and an APB port.
// A small map is a flop array. A larger one is one single-port SRAM per consumer port, all written
// together, where a copy is read only when its port's address changes and its last entry is held.
// An APB read takes a copy that is free in that clock, a write waits until every copy is free, and
// the read data is registered in the clock after the grant.
module msh_regfile_map #(
    parameter  int DEPTH      = 128,
    parameter  int WIDTH      = 13,
    parameter  int READ_PORTS = 2,
    localparam int ADDR_W     = $clog2(DEPTH)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [READ_PORTS-1:0][ADDR_W-1:0] port_addr,
    output logic [READ_PORTS-1:0][ WIDTH-1:0] port_data,
    input  logic                              apb_request,
    input  logic                              apb_write,
    input  logic [    ADDR_W-1:0]             apb_addr,
    input  logic [     WIDTH-1:0]             apb_wdata,
    output logic                              apb_grant,
    output logic [     WIDTH-1:0]             apb_rdata
);

  logic             apb_read_q;
  logic [WIDTH-1:0] apb_rdata_q;

  // read granted in the clock before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_read_q <= 1'b0;
    end else if (apb_read_q || (apb_grant && !apb_write)) begin
      apb_read_q <= apb_grant && !apb_write;
    end
  end

  assign apb_rdata = apb_rdata_q;

  localparam bit USE_RAM = (DEPTH * WIDTH) > msh_common_pkg::RAM_FLOP_MAX_BITS;

  if (USE_RAM) begin : g_ram
    logic [READ_PORTS-1:0]            port_read;
    logic [READ_PORTS-1:0]            apb_read_select;
    logic [READ_PORTS-1:0]            apb_read_select_q;
    logic [READ_PORTS-1:0][WIDTH-1:0] ram_rdata;

    // first free copy serves a read
    always_comb begin
      apb_read_select = '0;
      for (int p = READ_PORTS - 1; p >= 0; p--) begin
        if (!port_read[p]) begin
          apb_read_select = '0;
          apb_read_select[p] = 1'b1;
        end
      end
    end

    assign apb_grant = apb_request & (apb_write ? ~(|port_read) : ~(&port_read));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        apb_read_select_q <= '0;
      end else if (apb_grant && !apb_write) begin
        apb_read_select_q <= apb_read_select;
      end
    end

    for (genvar p = 0; p < READ_PORTS; p++) begin : g_copy
      logic              held_valid_q;
      logic [ADDR_W-1:0] held_addr_q;
      logic              port_read_q;
      logic [ WIDTH-1:0] held_data_q;
      logic              ram_en;
      logic [ADDR_W-1:0] ram_addr;

      assign port_read[p] = !held_valid_q || port_addr[p] != held_addr_q;

      // An APB write makes every port read its entry again on the next clock.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_valid_q <= 1'b0;
          held_addr_q  <= '0;
        end else if (port_read[p] || apb_grant) begin
          held_valid_q <= !(apb_grant && apb_write);
          held_addr_q  <= port_addr[p];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_read_q <= 1'b0;
        end else if (port_read[p] || port_read_q) begin
          port_read_q <= port_read[p];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_data_q <= '0;
        end else if (port_read_q) begin
          held_data_q <= ram_rdata[p];
        end
      end

      assign ram_en   = port_read[p] | (apb_grant & (apb_write | apb_read_select[p]));
      assign ram_addr = port_read[p] ? port_addr[p] : apb_addr;

      msh_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (apb_grant & apb_write),
          .addr (ram_addr),
          .wdata(apb_wdata),
          .rdata(ram_rdata[p])
      );

      assign port_data[p] = port_read_q ? ram_rdata[p] : held_data_q;
    end

    // The copy select is the only logic between an SRAM output and the APB read register.
    logic [WIDTH-1:0] apb_copy_rdata;

    always_comb begin
      apb_copy_rdata = '0;
      for (int p = 0; p < READ_PORTS; p++) begin
        if (apb_read_select_q[p]) apb_copy_rdata = ram_rdata[p];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        apb_rdata_q <= '0;
      end else if (apb_read_q) begin
        apb_rdata_q <= apb_copy_rdata;
      end
    end

  end else begin : g_flops
    logic [WIDTH-1:0] entry_q[DEPTH];

    assign apb_grant = apb_request;

    always_ff @(posedge clk) begin
      if (apb_request && apb_write) begin
        entry_q[apb_addr] <= apb_wdata;
      end
    end

    for (genvar p = 0; p < READ_PORTS; p++) begin : g_port
      logic [WIDTH-1:0] data_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          data_q <= '0;
        end else begin
          data_q <= entry_q[port_addr[p]];
        end
      end

      assign port_data[p] = data_q;
    end

    // the APB address holds through the access
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        apb_rdata_q <= '0;
      end else if (apb_read_q) begin
        apb_rdata_q <= entry_q[apb_addr];
      end
    end
  end

endmodule
