// The top-level harness of the RTL runs, unchanged, against the netlist in the event simulator.
// The harness runs as a coroutine on its own stack: each eval() of the stand-in model hands the
// inputs to the testbench and resumes once the netlist's outputs have settled.
#include <ucontext.h>

#include <cmath>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vmsh_ofdm_rx.h"
#include "verilated.h"

// The harness's main becomes a function that the coroutine calls
#define main msh_harness_main
#include "msh_tb_top.cpp"
#undef main

namespace {

constexpr size_t kHarnessStackBytes = 64u << 20;

ucontext_t simulator_context;
ucontext_t harness_context;
std::vector<char> harness_stack;
std::string config_arg;
MshGatePorts ports;
bool harness_done = false;
int harness_exit = -1;

void harness_body() {
  std::vector<char> name(std::begin("msh_gate"), std::end("msh_gate"));
  std::vector<char> config(config_arg.begin(), config_arg.end());
  config.push_back('\0');
  char* argv[] = {name.data(), config.data(), nullptr};
  harness_exit = msh_harness_main(2, argv);
  harness_done = true;
}

}  // namespace

void Vmsh_ofdm_rx::eval() {
  ports = *this;
  swapcontext(&harness_context, &simulator_context);
  tuner_gain = ports.tuner_gain;
  tuner_enable = ports.tuner_enable;
  m_axis_tvalid = ports.m_axis_tvalid;
  m_axis_tdata = ports.m_axis_tdata;
  m_axis_tuser = ports.m_axis_tuser;
  m_axis_tlast = ports.m_axis_tlast;
  pready = ports.pready;
  prdata = ports.prdata;
  pslverr = ports.pslverr;
  irq = ports.irq;
}

extern "C" {

void msh_gate_start(const char* config_path) {
  config_arg = std::string("+config=") + config_path;
  harness_stack.resize(kHarnessStackBytes);
  getcontext(&harness_context);
  harness_context.uc_stack.ss_sp = harness_stack.data();
  harness_context.uc_stack.ss_size = harness_stack.size();
  harness_context.uc_link = &simulator_context;
  makecontext(&harness_context, harness_body, 0);
}

// Settled outputs in, the harness's next inputs out; nonzero once the harness has finished
int msh_gate_step(int tuner_gain, int tuner_enable, int m_axis_tvalid, long long m_axis_tdata,
                  int m_axis_tuser, int m_axis_tlast, int pready, int prdata, int pslverr, int irq,
                  int* clk, int* rst_n, int* adc_i, int* adc_q, int* adc_valid,
                  int* m_axis_tready, int* psel, int* penable, int* pwrite, int* paddr,
                  int* pwdata, int* pstrb, int* pprot) {
  if (harness_done) return 1;
  ports.tuner_gain = static_cast<uint16_t>(tuner_gain);
  ports.tuner_enable = static_cast<uint8_t>(tuner_enable);
  ports.m_axis_tvalid = static_cast<uint8_t>(m_axis_tvalid);
  ports.m_axis_tdata = static_cast<uint64_t>(m_axis_tdata);
  ports.m_axis_tuser = static_cast<uint32_t>(m_axis_tuser);
  ports.m_axis_tlast = static_cast<uint8_t>(m_axis_tlast);
  ports.pready = static_cast<uint8_t>(pready);
  ports.prdata = static_cast<uint32_t>(prdata);
  ports.pslverr = static_cast<uint8_t>(pslverr);
  ports.irq = static_cast<uint8_t>(irq);
  swapcontext(&simulator_context, &harness_context);
  if (harness_done) return 1;
  *clk = ports.clk;
  *rst_n = ports.rst_n;
  *adc_i = ports.adc_i;
  *adc_q = ports.adc_q;
  *adc_valid = ports.adc_valid;
  *m_axis_tready = ports.m_axis_tready;
  *psel = ports.psel;
  *penable = ports.penable;
  *pwrite = ports.pwrite;
  *paddr = ports.paddr;
  *pwdata = static_cast<int>(ports.pwdata);
  *pstrb = ports.pstrb;
  *pprot = ports.pprot;
  return 0;
}

int msh_gate_exit_code() { return harness_exit; }
}
