// Simulator hooks of the correlator testbench

#include <cstdio>
#include <cstdlib>

#include "verilated.h"

extern "C" {

// assertion failures counted by the simulator
int tb_error_count() { return Verilated::threadContextp()->errorCount(); }

void tb_exit(int code) {
  std::fflush(stdout);
  std::exit(code);
}

}  // extern "C"
