// Random run of the share proof harness with its concurrent twins.
#include <cstdint>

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
  Bench bench(arguments.seed);
  return run_twin(bench, arguments.cycles, RESET_EVERY, 2, [&](uint64_t) { bench.drive(); },
                  {{"maps", [&] { return uint64_t{bench.dut->proof_map_done}; }},
                   {"weighted round grants", [&] { return uint64_t{bench.dut->proof_round_seen}; }},
                   {"extensions", [&] { return uint64_t{bench.dut->proof_extension_seen}; }}},
                  "the checks were not reached");
}
