// Random run of the cell proof harness with its concurrent twins.
#include <cstdint>
#include <cstdio>

#include "Vask_cells_proof.h"
#include "twin_bench.h"

namespace {

constexpr int NUM_CELLS = 4;
constexpr uint64_t RESET_EVERY = 5000;  // new picked cell

enum Uplink { UPLINK_RANDOM, UPLINK_OPEN, UPLINK_STALLED };

struct Bench : TwinBench<Vask_cells_proof> {
  using TwinBench::TwinBench;

  // Each stretch leans toward filling, draining or mixing so that the lists run empty at times.
  void drive(int mood, Uplink uplink) {
    dut->env_cell_req = draw(4) < static_cast<uint64_t>(mood == 0 ? 3 : 1);
    dut->env_bank = draw(2);
    dut->env_row = (mood == 2) ? draw(4) != 0 : draw(4) == 0;
    dut->env_row_first = draw(2);
    dut->env_row_index = draw(4);
    dut->env_close_good = draw(4) == 0;
    dut->env_close_bad = draw(8) == 0;
    dut->env_decide = draw(2);
    dut->env_admit = draw(5) != 0;
    dut->env_queue = draw(2);
    dut->env_pop = draw(4) < static_cast<uint64_t>(mood == 0 ? 1 : 3);
    dut->env_pop_queue = draw(2);
    dut->env_tail_bytes = draw(128);
    switch (uplink) {
      case UPLINK_OPEN: dut->env_row_ready = 1; break;
      case UPLINK_STALLED: dut->env_row_ready = draw(16) == 0; break;
      default: dut->env_row_ready = draw(2); break;
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  TwinArguments arguments = twin_arguments(argc, argv, 400000);
  uint64_t cycles = arguments.cycles;
  Bench bench(arguments.seed);

  uint64_t handouts = 0;
  uint64_t returns = 0;
  uint64_t releases = 0;
  uint64_t pops = 0;
  uint64_t held_while_released = 0;
  uint64_t released_at = 0;
  uint64_t open_cycles = 0;
  uint64_t longest_return = 0;
  uint64_t longest_open_return = 0;
  bool released = false;
  int mood = 0;
  Uplink uplink = UPLINK_RANDOM;
  for (uint64_t cycle = 0; cycle < cycles; cycle++) {
    bool in_reset = (cycle % RESET_EVERY) < 4;
    bench.dut->rst_n = !in_reset;
    if ((cycle % RESET_EVERY) == 0) bench.dut->pick_cell = bench.draw(NUM_CELLS);
    if ((cycle % 300) == 0) mood = static_cast<int>(bench.draw(3));
    // Stalls chain over several draws, so rows wait far beyond the bound in cycles.
    if ((cycle % 100) == 0) uplink = static_cast<Uplink>(bench.draw(3));
    bench.drive(mood, uplink);
    bench.dut->eval();
    if (!in_reset) {
      handouts += bench.dut->proof_handout;
      returns += bench.dut->proof_return;
      releases += bench.dut->proof_release;
      pops += bench.dut->proof_pop_pick;
      if (bench.dut->proof_return && released) {
        released = false;
        if (cycle - released_at > longest_return) longest_return = cycle - released_at;
        if (open_cycles > longest_open_return) longest_open_return = open_cycles;
      }
      if (released) {
        held_while_released += bench.dut->proof_row_held_back;
        open_cycles += !bench.dut->proof_row_held_back;
      }
      if (bench.dut->proof_release && !bench.dut->proof_return && !released) {
        released = true;
        released_at = cycle;
        open_cycles = 0;
      }
    } else {
      released = false;
    }
    bench.step();
    if (bench.context->gotFinish()) break;
  }
  bench.dut->final();
  std::printf("picked cell handed out %llu, given up %llu, returned %llu, popped with its frame %llu\n",
              static_cast<unsigned long long>(handouts), static_cast<unsigned long long>(releases),
              static_cast<unsigned long long>(returns), static_cast<unsigned long long>(pops));
  std::printf("longest wait from release to return %llu cycles, %llu open cycles\n",
              static_cast<unsigned long long>(longest_return),
              static_cast<unsigned long long>(longest_open_return));
  std::printf("rows held back while the picked cell was released %llu cycles\n",
              static_cast<unsigned long long>(held_while_released));
  if (handouts == 0 || returns == 0 || pops == 0) {
    std::printf("FAIL the picked cell never went round\n");
    return 1;
  }
  if (longest_return <= 64) {
    std::printf("FAIL no return waited longer than the bound in cycles\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
