#pragma once

#include <cstdint>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "verilated.h"

template <typename Model>
struct TwinBench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Model> dut;
  std::mt19937_64 random;

  explicit TwinBench(uint64_t seed) : context(new VerilatedContext), random(seed) {
    dut.reset(new Model(context.get()));
  }

  uint64_t draw(uint64_t limit) { return random() % limit; }

  // Inputs have settled before the rising edge.
  void step() {
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
  }
};

struct TwinArguments {
  uint64_t seed = 1;
  uint64_t cycles = 0;
};

// +seed=N and +cycles=N, then the simulator's own arguments
inline TwinArguments twin_arguments(int argc, char** argv, uint64_t default_cycles) {
  TwinArguments arguments;
  arguments.cycles = default_cycles;
  for (int i = 1; i < argc; i++) {
    std::string arg(argv[i]);
    if (arg.rfind("+seed=", 0) == 0) arguments.seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
    if (arg.rfind("+cycles=", 0) == 0) {
      arguments.cycles = std::strtoull(arg.c_str() + 8, nullptr, 10);
    }
  }
  Verilated::commandArgs(argc, argv);
  return arguments;
}
