// Random run of the placement proof harness with its concurrent twins.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "Vask_grant_place_proof.h"
#include "verilated.h"

namespace {

constexpr int ALLOCS = 4;
constexpr uint64_t RESET_EVERY = 5000;  // new pair of picked records

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vask_grant_place_proof> dut;
  std::mt19937_64 random;

  explicit Bench(uint64_t seed) : context(new VerilatedContext), random(seed) {
    dut.reset(new Vask_grant_place_proof(context.get()));
  }

  uint64_t draw(uint64_t limit) { return random() % limit; }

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

  // Offers that do not fit are dropped by the harness, so sizes run past the frame.
  void drive() {
    dut->env_map_start = draw(4) == 0;
    dut->env_kind_full = draw(2);
    dut->env_overhead = draw(8) == 0 ? draw(768) : draw(16);
    dut->env_quiet_words = draw(2) ? 0 : draw(400);
    dut->env_frame_words = draw(8) == 0 ? draw(65536) : 200 + draw(2000);
    dut->env_grant_valid = draw(4) != 0;
    dut->env_grant_alloc = draw(ALLOCS);
    dut->env_grant_terminal = draw(4);
    dut->env_grant_report_req = draw(2);
    dut->env_grant_size = draw(4) == 0 ? 0 : (draw(16) == 0 ? draw(65536) : draw(600));
    dut->env_grant_extend = draw(6) == 0;
    dut->env_grant_extra = draw(300);
    dut->env_scan = draw(2);
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 1000000;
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
    bool in_reset = (cycle % RESET_EVERY) < 2;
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
