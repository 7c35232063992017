// Top-level test on the netlist: the harness of the RTL runs drives the ports through DPI-C, and
// every output port must be known on every clock from the reset release on.

module tb_msh_gate_top;
  import msh_pkg::*;

  import "DPI-C" context function void msh_gate_start(input string config_path);
  import "DPI-C" context function int msh_gate_step(
    input int tuner_gain,
    input int tuner_enable,
    input int m_axis_tvalid,
    input longint m_axis_tdata,
    input int m_axis_tuser,
    input int m_axis_tlast,
    input int pready,
    input int prdata,
    input int pslverr,
    input int irq,
    output int clk,
    output int rst_n,
    output int adc_i,
    output int adc_q,
    output int adc_valid,
    output int m_axis_tready,
    output int psel,
    output int penable,
    output int pwrite,
    output int paddr,
    output int pwdata,
    output int pstrb,
    output int pprot
  );
  import "DPI-C" function int msh_gate_exit_code();

  // one harness evaluation per half period of 64 MHz
  localparam realtime HALF_PERIOD = 7.8125ns;
  localparam int REPORT_LIMIT = 20;
  localparam longint PROGRESS_EVALUATIONS = 64'd65536;

  typedef struct packed {
    logic [GAIN_W-1:0]      tuner_gain;
    logic                   tuner_enable;
    logic                   m_axis_tvalid;
    logic [AXIS_DATA_W-1:0] m_axis_tdata;
    logic [AXIS_USER_W-1:0] m_axis_tuser;
    logic                   m_axis_tlast;
    logic                   pready;
    logic [APB_DATA_W-1:0]  prdata;
    logic                   pslverr;
    logic                   irq;
  } outputs_t;

  logic                         clk;
  logic                         rst_n;
  logic signed [     ADC_W-1:0] adc_i;
  logic signed [     ADC_W-1:0] adc_q;
  logic                         adc_valid;
  logic                         m_axis_tready;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic        [APB_ADDR_W-1:0] paddr;
  logic        [APB_DATA_W-1:0] pwdata;
  logic        [           3:0] pstrb;
  logic        [           2:0] pprot;
  outputs_t                     dut_outputs;

  msh_ofdm_rx u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .adc_valid    (adc_valid),
      .tuner_gain   (dut_outputs.tuner_gain),
      .tuner_enable (dut_outputs.tuner_enable),
      .m_axis_tvalid(dut_outputs.m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (dut_outputs.m_axis_tdata),
      .m_axis_tuser (dut_outputs.m_axis_tuser),
      .m_axis_tlast (dut_outputs.m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (dut_outputs.pready),
      .prdata       (dut_outputs.prdata),
      .pslverr      (dut_outputs.pslverr),
      .irq          (dut_outputs.irq)
  );

  longint evaluations;
  longint checked;
  int     unknown_outputs;
  bit     reset_seen;

  // Unknown bits of the outputs, by port
  function automatic string unknown_ports(outputs_t value);
    string names = "";
    if ($isunknown(value.tuner_gain)) names = {names, " tuner_gain"};
    if ($isunknown(value.tuner_enable)) names = {names, " tuner_enable"};
    if ($isunknown(value.m_axis_tvalid)) names = {names, " m_axis_tvalid"};
    if ($isunknown(value.m_axis_tdata)) names = {names, " m_axis_tdata"};
    if ($isunknown(value.m_axis_tuser)) names = {names, " m_axis_tuser"};
    if ($isunknown(value.m_axis_tlast)) names = {names, " m_axis_tlast"};
    if ($isunknown(value.pready)) names = {names, " pready"};
    if ($isunknown(value.prdata)) names = {names, " prdata"};
    if ($isunknown(value.pslverr)) names = {names, " pslverr"};
    if ($isunknown(value.irq)) names = {names, " irq"};
    return names;
  endfunction

  initial begin
    string config_path;
    int    clk_next;
    int    rst_n_next;
    int    adc_i_next;
    int    adc_q_next;
    int    adc_valid_next;
    int    tready_next;
    int    psel_next;
    int    penable_next;
    int    pwrite_next;
    int    paddr_next;
    int    pwdata_next;
    int    pstrb_next;
    int    pprot_next;
    int    exit_code;

    if (!$value$plusargs("config=%s", config_path)) $fatal(1, "FAIL no +config=FILE");
    evaluations     = 0;
    checked         = 0;
    unknown_outputs = 0;
    reset_seen      = 1'b0;
    msh_gate_start(config_path);

    // Inputs stay unknown until the harness's first evaluation, and nothing is initialized
    forever begin
      if (msh_gate_step(
              int'(dut_outputs.tuner_gain),
              int'(dut_outputs.tuner_enable),
              int'(dut_outputs.m_axis_tvalid),
              longint'(dut_outputs.m_axis_tdata),
              int'(dut_outputs.m_axis_tuser),
              int'(dut_outputs.m_axis_tlast),
              int'(dut_outputs.pready),
              int'(dut_outputs.prdata),
              int'(dut_outputs.pslverr),
              int'(dut_outputs.irq),
              clk_next,
              rst_n_next,
              adc_i_next,
              adc_q_next,
              adc_valid_next,
              tready_next,
              psel_next,
              penable_next,
              pwrite_next,
              paddr_next,
              pwdata_next,
              pstrb_next,
              pprot_next
          ) != 0) begin
        break;
      end
      clk           = clk_next[0];
      rst_n         = rst_n_next[0];
      adc_i         = adc_i_next[ADC_W-1:0];
      adc_q         = adc_q_next[ADC_W-1:0];
      adc_valid     = adc_valid_next[0];
      m_axis_tready = tready_next[0];
      psel          = psel_next[0];
      penable       = penable_next[0];
      pwrite        = pwrite_next[0];
      paddr         = paddr_next[APB_ADDR_W-1:0];
      pwdata        = pwdata_next;
      pstrb         = pstrb_next[3:0];
      pprot         = pprot_next[2:0];
      #(HALF_PERIOD);

      // the run must start from unknown state, or the check below proves nothing
      if (evaluations == 0 && !$isunknown(dut_outputs)) begin
        $fatal(1, "FAIL x-check: outputs known before the first reset, not a start from X");
      end
      evaluations++;
      if (evaluations % PROGRESS_EVALUATIONS == 0) begin
        $display("progress: clock %0d", evaluations / 2);
        $fflush();
      end
      if (!rst_n) reset_seen = 1'b1;
      if (rst_n && reset_seen) begin
        checked++;
        if ($isunknown(dut_outputs)) begin
          unknown_outputs++;
          if (unknown_outputs <= REPORT_LIMIT) begin
            $display("FAIL x-check: clock %0d (clk %b), after a reset release, unknown:%s",
                     evaluations / 2, clk, unknown_ports(dut_outputs));
          end
        end
      end
    end

    exit_code = msh_gate_exit_code();
    $display("x-check: %0d evaluations, %0d after a reset release, %0d with an unknown output",
             evaluations, checked, unknown_outputs);
    if (checked == 0) begin
      $error("FAIL x-check: no evaluation after a reset release");
    end
    if (unknown_outputs != 0) begin
      $error("FAIL x-check: %0d evaluations with an unknown output after the reset release",
             unknown_outputs);
    end
    if (exit_code != 0) begin
      $error("FAIL harness exit %0d", exit_code);
    end
    $finish;
  end

endmodule
