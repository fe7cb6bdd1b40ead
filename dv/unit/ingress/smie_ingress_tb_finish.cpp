#include <cstdio>
#include <cstdlib>
#include "verilated.h"

static int tb_failed = 0;

extern "C" void smie_tb_status(int failed) { tb_failed = failed; }

// quiet $finish, so that the summary stays the last line, and a failing exit code
void vl_finish(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
  (void)filename;
  (void)linenum;
  (void)hier;
  Verilated::threadContextp()->gotFinish(true);
  if (tb_failed) {
    std::fflush(stdout);
    std::exit(1);
  }
}
