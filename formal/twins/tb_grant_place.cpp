// Random run of the placement proof harness with its concurrent twins.
#include <cstdint>

#include "Vask_grant_place_proof.h"
#include "twin_bench.h"

namespace {

constexpr int ALLOCS = 4;
constexpr uint64_t RESET_EVERY = 5000;  // new pair of picked records

struct Bench : TwinBench<Vask_grant_place_proof> {
  using TwinBench::TwinBench;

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
  TwinArguments arguments = twin_arguments(argc, argv, 1000000);
  Bench bench(arguments.seed);
  auto drive = [&](uint64_t cycle) {
    if ((cycle % RESET_EVERY) == 0) bench.pick();
    bench.drive();
  };
  return run_twin(bench, arguments.cycles, RESET_EVERY, 2, drive,
                  {{"maps", [&] { return uint64_t{bench.dut->proof_map_done}; }},
                   {"pairs checked", [&] { return uint64_t{bench.dut->proof_pair_seen}; }}},
                  "no map reached the checks");
}
