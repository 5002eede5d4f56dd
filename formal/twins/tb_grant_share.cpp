// Random run of the share proof harness with its concurrent twins.
#include <cstdint>
#include <cstdio>

#include "Vask_grant_share_proof.h"
#include "twin_bench.h"

namespace {

constexpr uint64_t RESET_EVERY = 20000;
constexpr int ALLOCS = 2;
constexpr int WORDS_BITS = 3;  // as the harness offers them

struct Bench : TwinBench<Vask_grant_share_proof> {
  using TwinBench::TwinBench;

  // Rows and registers are drawn every cycle and taken by the harness at the clear.
  void drive() {
    dut->env_clear = draw(4) == 0;
    dut->env_grant = draw(2);
    dut->env_done = draw(2);
    dut->env_start = draw(2);
    dut->env_place_idle = draw(4) != 0;
    dut->env_rotate = draw(ALLOCS);
    dut->env_overhead = draw(4);
    dut->env_frame_words = draw(64);
    dut->env_quiet_words = draw(3) == 0 ? draw(64) : 0;
    uint32_t terminal = 0, report_req = 0, guaranteed = 0, non_assured = 0, best_effort = 0;
    uint32_t weight = 0, maximum = 0, granted = 0;
    for (int i = 0; i < ALLOCS; i++) {
      terminal |= draw(2) << i;
      report_req |= draw(2) << i;
      guaranteed |= draw(1u << WORDS_BITS) << (WORDS_BITS * i);
      non_assured |= (draw(3) == 0 ? 0 : draw(1u << WORDS_BITS)) << (WORDS_BITS * i);
      best_effort |= (draw(3) == 0 ? 0 : draw(1u << WORDS_BITS)) << (WORDS_BITS * i);
      weight |= draw(4) << (2 * i);
      maximum |= draw(2u << WORDS_BITS) << ((WORDS_BITS + 1) * i);
      granted |= draw(1u << WORDS_BITS) << (WORDS_BITS * i);
    }
    dut->env_row_terminal = terminal;
    dut->env_row_report_req = report_req;
    dut->env_row_guaranteed = guaranteed;
    dut->env_row_non_assured = non_assured;
    dut->env_row_best_effort = best_effort;
    dut->env_row_weight = weight;
    dut->env_row_maximum = maximum;
    dut->env_row_granted = granted;
  }
};

}  // namespace

int main(int argc, char** argv) {
  TwinArguments arguments = twin_arguments(argc, argv, 1000000);
  uint64_t cycles = arguments.cycles;
  Bench bench(arguments.seed);

  uint64_t maps = 0;
  uint64_t rounds = 0;
  uint64_t extensions = 0;
  for (uint64_t cycle = 0; cycle < cycles; cycle++) {
    bool in_reset = (cycle % RESET_EVERY) < 2;
    bench.dut->rst_n = !in_reset;
    bench.drive();
    bench.dut->eval();
    if (!in_reset) {
      maps += bench.dut->proof_map_done;
      rounds += bench.dut->proof_round_seen;
      extensions += bench.dut->proof_extension_seen;
    }
    bench.step();
    if (bench.context->gotFinish()) break;
  }
  bench.dut->final();
  std::printf("maps %llu, weighted round grants %llu, extensions %llu\n",
              static_cast<unsigned long long>(maps), static_cast<unsigned long long>(rounds),
              static_cast<unsigned long long>(extensions));
  if (maps == 0 || rounds == 0 || extensions == 0) {
    std::printf("FAIL the checks were not reached\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
