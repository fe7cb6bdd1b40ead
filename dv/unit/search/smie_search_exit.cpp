#include <cstdio>
#include <cstdlib>

// ends the simulation with an exit code after the summary line
extern "C" void smie_search_exit(int code) {
  std::fflush(stdout);
  std::exit(code);
}
