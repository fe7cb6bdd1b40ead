#include <cstdio>
#include <cstdlib>
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// the simulation exit code carries the test result
extern "C" void smie_optarb_exit(int code) {
  // std::exit skips the end of main, where the coverage counters are written
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  std::fflush(stdout);
  std::exit(code);
}
