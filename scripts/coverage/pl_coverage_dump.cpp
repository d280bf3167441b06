// Coverage data of one run

#include <cstdio>
#include <cstdlib>
#include <string>
#include <sys/stat.h>
#include <unistd.h>

#include "svdpi.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

std::string data_file;

// Take the context from the calling scope, because a harness may make its own
VerilatedContext* scope_context() {
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  return scope->symsp()->_vm_contextp__;
}

}  // namespace

// Create this run's data file when the test runner asks for counts. The file exists from
// the first cycle, so a run that never reaches its final block leaves it empty, and the
// report can tell that run from one that was never started.
extern "C" void pl_coverage_open() {
  const char* folder = std::getenv("PL_COVERAGE_DIR");
  const char* test = std::getenv("PL_COVERAGE_TEST");
  if (!folder || !*folder || !test || !*test) return;
  std::string pattern = std::string(folder) + "/" + test + ".XXXXXX.dat";
  int handle = mkstemps(&pattern[0], 4);
  if (handle < 0) {
    std::fprintf(stderr, "coverage: cannot create a data file in %s\n", folder);
    std::exit(3);
  }
  fchmod(handle, 0644);
  close(handle);
  data_file = pattern;
  scope_context()->coverageFilename(data_file);
}

// Write the counts, also for harnesses whose main never does
extern "C" void pl_coverage_write() {
#if VM_COVERAGE
  if (!data_file.empty()) scope_context()->coveragep()->write(data_file);
#endif
}
