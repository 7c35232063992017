// Stand-in for the Verilator runtime header, so that the top-level harness drives the netlist
// in the event simulator through msh_gate_dpi.cpp
#pragma once

#include <cstdint>
#include <cstring>
#include <string>
#include <vector>

class VerilatedContext {
 public:
  void commandArgs(int argc, char** argv) { args_.assign(argv, argv + argc); }

  // "+NAME..." as Verilator returns it, or an empty string
  const char* commandArgsPlusMatch(const char* prefix) {
    const std::string wanted = std::string("+") + prefix;
    for (const std::string& arg : args_)
      if (arg.compare(0, wanted.size(), wanted) == 0) {
        match_ = arg;
        return match_.c_str();
      }
    return "";
  }

  // The netlist has no bound checkers, and time is kept by the simulator
  void assertOn(bool) {}
  void timeInc(uint64_t) {}

 private:
  std::vector<std::string> args_;
  std::string match_;
};
