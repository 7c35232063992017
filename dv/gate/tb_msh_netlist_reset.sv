// Netlist reset check: the synthesized receiver, started from unknown state, must drive every
// control output to a known value by the reset release and keep it known while samples arrive.

module tb_msh_netlist_reset;
  import msh_pkg::*;

  localparam int RESET_CLOCKS = 16;
  localparam int SETTLE_CLOCKS = 0;
  localparam int CHECK_CLOCKS = 2000;
  localparam int ADC_PERIOD = 4;

  logic                          clk;
  logic                          rst_n;
  logic signed [      ADC_W-1:0] adc_i;
  logic signed [      ADC_W-1:0] adc_q;
  logic                          adc_valid;
  logic        [     GAIN_W-1:0] tuner_gain;
  logic                          tuner_enable;
  logic                          m_axis_tvalid;
  logic                          m_axis_tready;
  logic        [AXIS_DATA_W-1:0] m_axis_tdata;
  logic        [AXIS_USER_W-1:0] m_axis_tuser;
  logic                          m_axis_tlast;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic        [ APB_ADDR_W-1:0] paddr;
  logic        [ APB_DATA_W-1:0] pwdata;
  logic        [            3:0] pstrb;
  logic        [            2:0] pprot;
  logic                          pready;
  logic        [ APB_DATA_W-1:0] prdata;
  logic                          pslverr;
  logic                          irq;

  int                            errors;
  int                            clocks;

  msh_ofdm_rx u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .adc_valid    (adc_valid),
      .tuner_gain   (tuner_gain),
      .tuner_enable (tuner_enable),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // 64 MHz
  initial begin
    clk = 1'b0;
    forever #7.8125 clk = !clk;
  end

  // Quiet ports, a known ADC stream
  initial begin
    rst_n         = 1'b0;
    adc_i         = '0;
    adc_q         = '0;
    adc_valid     = 1'b0;
    m_axis_tready = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    errors        = 0;
    clocks        = 0;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      clocks    <= clocks + 1;
      adc_valid <= ((clocks % ADC_PERIOD) == 0);
      adc_i     <= ADC_W'(clocks * 7);
      adc_q     <= ADC_W'(clocks * 3);
    end
  end

  // Control outputs
  always @(negedge clk) begin
    if (rst_n && (clocks >= SETTLE_CLOCKS)) begin
      if ($isunknown({tuner_enable, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq})) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("clock %0d after release: tuner_enable %b tvalid %b tlast %b pready %b", clocks,
                   tuner_enable, m_axis_tvalid, m_axis_tlast, pready);
          $display("  pslverr %b irq %b", pslverr, irq);
        end
      end
      if (m_axis_tvalid === 1'b1 && $isunknown({m_axis_tuser, m_axis_tdata})) begin
        errors = errors + 1;
        if (errors <= 10) $display("clock %0d after release: unknown beat", clocks);
      end
    end
    if (clocks == CHECK_CLOCKS) begin
      if (errors == 0) begin
        $display("PASS netlist reset: control outputs known from clock %0d to %0d after release",
                 SETTLE_CLOCKS, CHECK_CLOCKS);
      end else begin
        $error("netlist reset: %0d clocks with an unknown control output", errors);
      end
      $finish;
    end
  end

endmodule
