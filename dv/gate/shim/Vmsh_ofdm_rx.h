// Stand-in for the verilated model: the harness sets the input fields and calls eval(), which
// hands them to the simulator and returns once the netlist's outputs have settled
#pragma once

#include <cstdint>

class VerilatedContext;

struct MshGatePorts {
  // inputs
  uint8_t clk = 0;
  uint8_t rst_n = 1;
  uint16_t adc_i = 0;
  uint16_t adc_q = 0;
  uint8_t adc_valid = 0;
  uint8_t m_axis_tready = 0;
  uint8_t psel = 0;
  uint8_t penable = 0;
  uint8_t pwrite = 0;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;

  // outputs
  uint16_t tuner_gain = 0;
  uint8_t tuner_enable = 0;
  uint8_t m_axis_tvalid = 0;
  uint64_t m_axis_tdata = 0;
  uint32_t m_axis_tuser = 0;
  uint8_t m_axis_tlast = 0;
  uint8_t pready = 0;
  uint32_t prdata = 0;
  uint8_t pslverr = 0;
  uint8_t irq = 0;
};

class Vmsh_ofdm_rx : public MshGatePorts {
 public:
  explicit Vmsh_ofdm_rx(VerilatedContext*) {}
  void eval();
  void final() {}
};
