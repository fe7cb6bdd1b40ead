#include <cstdio>
#include <cstdlib>

// the simulation exit code carries the test result
extern "C" void smie_optarb_exit(int code) {
  std::fflush(stdout);
  std::exit(code);
}
