// Clock, reset and cycle limit for the directed tests that close mutation survivors.
#include <cstdio>
#include <cstdlib>
#include <memory>

#include "Vtb.h"
#include "verilated.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  long limit = 200000;
  const char* arg = context->commandArgsPlusMatch("cycles=");
  if (arg && *arg) limit = std::atol(arg + 8);

  auto top = std::make_unique<Vtb>(context.get());
  top->clk = 0;
  top->rst_n = 0;
  top->eval();

  // RUN
  // Outputs hold random values until the first clock edge in reset, so done is read only
  // after reset has been released.
  long cycle = 0;
  while (cycle < limit && (cycle <= 4 || !top->done) && !context->gotFinish()) {
    if (cycle == 4) top->rst_n = 1;
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
    context->timeInc(1);
    ++cycle;
  }
  top->final();

  if (!top->done) {
    std::printf("FAIL cycle %ld: cycle limit reached before the test finished\n", cycle);
    return 1;
  }
  return top->failed ? 1 : 0;
}
