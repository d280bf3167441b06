// Coverage dump for C++ harnesses

#include <cstdio>
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Write to PL_COVERAGE_FILE, else to the context's coverage file name. The harness may
// make its own context, so take it from the calling scope rather than the thread.
extern "C" void pl_coverage_write() {
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope->symsp()->_vm_contextp__;
  const char* file = std::getenv("PL_COVERAGE_FILE");
  std::string name = file && *file ? file : context->coverageFilename();
  context->coveragep()->write(name);
}
