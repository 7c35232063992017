// Coverage builds: every run writes its counts to a file of its own

#include <cstdlib>
#include <string>
#include <unistd.h>

#include "verilated.h"

// Several runs share one working folder, and Verilator would overwrite coverage.dat in it, so the
// counts go to a fresh file in $MSH_COVERAGE_DIR. Without the variable the default name stands.
void msh_coverage_pick_file(VerilatedContext* context) {
  const char* const folder = std::getenv("MSH_COVERAGE_DIR");
  if (!folder || !*folder) return;
  std::string name = std::string(folder) + "/run_XXXXXX.dat";
  const int file = mkstemps(&name[0], 4);
  if (file < 0) {
    VL_PRINTF("%%Error: cannot create a coverage file in %s\n", folder);
    std::exit(1);
  }
  close(file);
  context->coverageFilename(name);
}

// $finish of a testbench built with --binary, whose main loop then writes the counts
void vl_finish(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
  (void)hier;
  VL_PRINTF("- %s:%d: Verilog $finish\n", filename, linenum);
  VerilatedContext* const context = Verilated::threadContextp();
  msh_coverage_pick_file(context);
  context->gotFinish(true);
}
