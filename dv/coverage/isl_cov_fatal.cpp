// Fatal exit that keeps the coverage data

#include <cstdio>
#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

// Write the data before exiting on $fatal, a failed assertion or $error, which skip the write at
// the end of main. The run still exits 1, so the test still fails unless it is a listed known
// failure.
void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) {
  (void)hier;
  VerilatedContext* const context = Verilated::threadContextp();
  context->gotError(true);
  context->gotFinish(true);
  if (filename && filename[0]) {
    VL_PRINTF("%%Error: %s:%d: %s\n", filename, linenum, msg);
  } else {
    VL_PRINTF("%%Error: %s\n", msg);
  }
  Verilated::runFlushCallbacks();

  context->coveragep()->write();
  VL_PRINTF("Aborting...\n");
  Verilated::runFlushCallbacks();
  Verilated::runExitCallbacks();
  std::exit(1);
}
