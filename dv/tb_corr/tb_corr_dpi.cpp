// Simulator hooks of the correlator testbench

#include <cstdio>
#include <cstdlib>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

extern "C" {

// assertion failures counted by the simulator
int tb_error_count() { return Verilated::threadContextp()->errorCount(); }

// exit() skips the end of the generated main, so coverage is written here
void tb_exit(int code) {
  std::fflush(stdout);
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  std::exit(code);
}

}  // extern "C"
