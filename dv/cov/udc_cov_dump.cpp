#include <unistd.h>

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Every model writes its own file, because one harness process can build and
// destroy several models, each with its own context and counters.
extern "C" void udc_cov_write() {
  static int written = 0;
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope ? scope->contextp() : Verilated::threadContextp();
  const char* dir = std::getenv("UDC_COVERAGE_DIR");
  std::string name = context->coverageFilename();
  if (dir && *dir) {
    name = std::string(dir) + "/" + std::to_string(getpid()) + "_" + std::to_string(written) + ".dat";
  }
  ++written;
  context->coveragep()->write(name);
}
