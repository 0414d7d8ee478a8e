// Assertion failure count for the FFT testbench
#include "verilated.h"

extern "C" {

int tb_error_count() { return Verilated::threadContextp()->errorCount(); }

}  // extern "C"
