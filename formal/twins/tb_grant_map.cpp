// Random run of the map proof harness with its concurrent twins.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "Vask_grant_map_proof.h"
#include "verilated.h"

namespace {

constexpr int ALLOCS = 4;
constexpr uint64_t RESET_EVERY = 20000;  // new pair of picked records

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vask_grant_map_proof> dut;
  std::mt19937_64 random;

  explicit Bench(uint64_t seed) : context(new VerilatedContext), random(seed) {
    dut.reset(new Vask_grant_map_proof(context.get()));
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

  void pick() {
    dut->pick_a = draw(ALLOCS);
    do {
      dut->pick_b = draw(ALLOCS);
    } while (dut->pick_b == dut->pick_a);
  }

  // Registers are drawn per cycle and taken at the pass start.
  void drive() {
    dut->env_frame_start = draw(64) == 0;
    dut->env_frame_number = static_cast<uint32_t>(random());
    dut->env_rate_low = draw(4) == 0;
    dut->env_guard_words = draw(256);
    dut->env_preamble_words = draw(256);
    dut->env_delimiter_words = draw(256);
    dut->env_quiet_period_log = draw(8);
    dut->env_quiet_phase = draw(128);
    dut->env_quiet_length = draw(2) ? 0 : (draw(8) == 0 ? draw(65536) : draw(4096));
    dut->env_request_active = draw(8) != 0;
    dut->env_request_terminal = draw(128);
    dut->env_request_report_req = draw(2);
    dut->env_request_bin = draw(64);
    dut->env_request_budget = draw(1u << 22);
    dut->env_request_guaranteed = draw(4) == 0 ? draw(1u << 23) : draw(16000);
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 400000;
  for (int i = 1; i < argc; i++) {
    std::string arg(argv[i]);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
    if (arg.rfind("+cycles=", 0) == 0) cycles = std::strtoull(arg.c_str() + 8, nullptr, 10);
  }
  Verilated::commandArgs(argc, argv);
  Bench bench(seed);

  uint64_t maps = 0;
  uint64_t pairs = 0;
  for (uint64_t cycle = 0; cycle < cycles; cycle++) {
    bool in_reset = (cycle % RESET_EVERY) < 4;
    bench.dut->rst_n = !in_reset;
    if ((cycle % RESET_EVERY) == 0) bench.pick();
    bench.drive();
    bench.dut->eval();
    if (!in_reset) {
      maps += bench.dut->proof_map_done;
      pairs += bench.dut->proof_pair_seen;
    }
    bench.step();
    if (bench.context->gotFinish()) break;
  }
  bench.dut->final();
  std::printf("maps %llu, pairs checked %llu\n", static_cast<unsigned long long>(maps),
              static_cast<unsigned long long>(pairs));
  if (maps == 0 || pairs == 0) {
    std::printf("FAIL no map reached the checks\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
