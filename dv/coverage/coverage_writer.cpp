#include "verilated.h"
#include "verilated_cov.h"

// The file name comes from +verilator+coverage+file+, which every testbench passes through commandArgs.
extern "C" void coverage_write() {
  VerilatedContext* context = Verilated::threadContextp();
  context->coveragep()->write(context->coverageFilename());
}
