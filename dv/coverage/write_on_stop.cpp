#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// replaces the library's vl_stop, built with -DVL_USER_STOP; a failing test ($fatal, $stop, a
// failed assertion or the watchdog) would otherwise exit before main() writes its coverage data
void vl_stop(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
  VerilatedContext* const context = Verilated::threadContextp();
  if (context->gotFinish() && !context->executingFinal()) return;
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  vl_fatal(filename, linenum, hier, "Verilog $stop");
}
