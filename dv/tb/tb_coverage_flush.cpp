#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// called by tb_fail ahead of $fatal, which ends the run without the coverage write of a normal finish
extern "C" void tb_coverage_flush() {
#if VM_COVERAGE
  VerilatedContext* context = Verilated::threadContextp();
  context->coveragep()->write(context->coverageFilename());
#endif
}
