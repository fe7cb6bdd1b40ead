#include <cstdio>
#include <cstdlib>
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// ends the simulation with an exit code after the summary line
extern "C" void smie_crypto_exit(int code) {
  // std::exit skips the end of main, where the coverage counters are written
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  std::fflush(stdout);
  std::exit(code);
}
