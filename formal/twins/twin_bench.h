#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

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

// A proof signal summed over the cycles out of reset. A run passes only when every count is above zero.
struct TwinCount {
  const char* name;
  std::function<uint64_t()> sample;
  uint64_t total = 0;
};

// Reset is held for the first reset_cycles of every reset_every cycles. drive(cycle) sets the
// inputs before each rising edge.
template <typename Bench, typename Drive>
int run_twin(Bench& bench, uint64_t cycles, uint64_t reset_every, uint64_t reset_cycles, Drive drive,
             std::vector<TwinCount> counts, const char* failure) {
  for (uint64_t cycle = 0; cycle < cycles; cycle++) {
    bool in_reset = (cycle % reset_every) < reset_cycles;
    bench.dut->rst_n = !in_reset;
    drive(cycle);
    bench.dut->eval();
    if (!in_reset) {
      for (TwinCount& count : counts) count.total += count.sample();
    }
    bench.step();
    if (bench.context->gotFinish()) break;
  }
  bench.dut->final();

  bool reached = true;
  for (size_t i = 0; i < counts.size(); i++) {
    std::printf("%s%s %llu", i == 0 ? "" : ", ", counts[i].name,
                static_cast<unsigned long long>(counts[i].total));
    reached = reached && counts[i].total != 0;
  }
  std::printf("\n");
  if (!reached) {
    std::printf("FAIL %s\n", failure);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
