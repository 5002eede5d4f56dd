// Random run of the map proof harness with its concurrent twins.
#include <algorithm>
#include <cstdint>
#include <cstdio>

#include "Vask_grant_map_proof.h"
#include "twin_bench.h"

namespace {

constexpr uint64_t RESET_EVERY = 20000;
constexpr int WORDS_BITS = 9;  // as the harness offers them
constexpr int FRAMES_LEFT = 2;

struct Bench : TwinBench<Vask_grant_map_proof> {
  using TwinBench::TwinBench;

  // Small words most of the time, so that some maps fit and some are cut.
  uint64_t words() { return draw(4) == 0 ? draw(1u << WORDS_BITS) : draw(64); }

  // Registers are drawn per cycle and taken at the pass start.
  void drive() {
    dut->env_frame_start = draw(16) == 0;
    dut->env_frame_number = static_cast<uint32_t>(random());
    dut->env_rate_low = draw(4) == 0;
    dut->env_guard_words = draw(256);
    dut->env_preamble_words = draw(256);
    dut->env_delimiter_words = draw(256);
    dut->env_quiet_period_log = draw(8);
    dut->env_quiet_phase = draw(128);
    dut->env_quiet_length = draw(2) ? 0 : (draw(8) == 0 ? draw(65536) : draw(128));
    dut->env_request_active = draw(8) != 0;
    dut->env_request_terminal = draw(4);
    dut->env_request_report_req = draw(2);
    dut->env_request_bin = draw(FRAMES_LEFT);
    dut->env_request_poll = draw(4) == 0 ? words() : 0;
    dut->env_request_budget = words();
    dut->env_request_assured_budget = words();
    dut->env_request_guaranteed = draw(3) == 0 ? 0 : words();
    dut->env_request_non_assured = draw(2) ? 0 : words();
    dut->env_request_best_effort = draw(2) ? 0 : words();
    dut->env_request_weight = draw(256);
    dut->env_request_maximum = draw(3) == 0 ? 0 : words() + 64;
  }
};

}  // namespace

int main(int argc, char** argv) {
  TwinArguments arguments = twin_arguments(argc, argv, 400000);
  uint64_t cycles = arguments.cycles;
  Bench bench(arguments.seed);

  uint64_t maps = 0;
  uint64_t grants = 0;
  uint64_t extensions = 0;
  uint64_t pass_cycle = 0;
  uint64_t longest_pass = 0;
  bool in_pass = false;
  int dones = 0;
  for (uint64_t cycle = 0; cycle < cycles; cycle++) {
    bool in_reset = (cycle % RESET_EVERY) < 4;
    bench.dut->rst_n = !in_reset;
    bench.drive();
    bench.dut->eval();
    if (in_reset) {
      in_pass = false;
    } else {
      if (bench.dut->proof_pass_start) {
        in_pass = true;
        pass_cycle = cycle;
        dones = 0;
      }
      maps += bench.dut->proof_map_done;
      grants += bench.dut->proof_grant_seen;
      extensions += bench.dut->proof_extension_seen;
      if (in_pass && bench.dut->proof_map_done && ++dones == 2) {
        longest_pass = std::max(longest_pass, cycle - pass_cycle + 1);
        in_pass = false;
      }
    }
    bench.step();
    if (bench.context->gotFinish()) break;
  }
  bench.dut->final();
  std::printf("maps %llu, grants %llu, extensions %llu, longest pass %llu cycles\n",
              static_cast<unsigned long long>(maps), static_cast<unsigned long long>(grants),
              static_cast<unsigned long long>(extensions),
              static_cast<unsigned long long>(longest_pass));
  if (maps == 0 || grants == 0 || extensions == 0) {
    std::printf("FAIL the checks were not reached\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
