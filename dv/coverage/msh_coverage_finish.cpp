// $finish for coverage builds: each run writes its own coverage file

#include <cstdlib>
#include <string>
#include <unistd.h>

#include "verilated.h"

// Several runs share one working folder, and Verilator would overwrite coverage.dat in it, so
// $finish picks a fresh file in $MSH_COVERAGE_DIR before the main loop writes the counts.
void vl_finish(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
  (void)hier;
  VL_PRINTF("- %s:%d: Verilog $finish\n", filename, linenum);
  VerilatedContext* const context = Verilated::threadContextp();
  const char* const folder = std::getenv("MSH_COVERAGE_DIR");
  if (folder && *folder) {
    std::string name = std::string(folder) + "/run_XXXXXX.dat";
    const int file = mkstemps(&name[0], 4);
    if (file < 0) {
      VL_PRINTF("%%Error: cannot create a coverage file in %s\n", folder);
      std::exit(1);
    }
    close(file);
    context->coverageFilename(name);
  }
  context->gotFinish(true);
}
