// Random run of the engine proof harness with its concurrent twins.
#include <cstdint>

#include "Vask_grant_engine_proof.h"
#include "twin_bench.h"

namespace {

constexpr uint64_t RESET_EVERY = 20000;
constexpr int ALLOCS = 2;
constexpr int TERMS = 2;
constexpr int WORDS_BITS = 3;  // as the harness offers them
constexpr int FRAMES_LEFT = 2;

struct Bench : TwinBench<Vask_grant_engine_proof> {
  using TwinBench::TwinBench;

  uint64_t words() { return draw(3) == 0 ? 0 : draw(1u << WORDS_BITS); }

  void drive() {
    dut->env_frame_start = draw(4) == 0;
    dut->env_frame_number = static_cast<uint32_t>(random());
    dut->env_rate_low = draw(4) == 0;
    dut->env_guard_words = draw(4);
    dut->env_preamble_words = draw(4);
    dut->env_delimiter_words = draw(4);
    dut->env_quiet_period_log = draw(8);
    dut->env_quiet_phase = draw(128);
    dut->env_quiet_length = draw(2) ? 0 : draw(64);
    dut->env_request_active = draw(8) != 0;
    dut->env_request_terminal = draw(TERMS);
    dut->env_request_report_req = draw(2);
    dut->env_request_bin = draw(FRAMES_LEFT);
    dut->env_request_poll = words();
    dut->env_request_budget = words();
    dut->env_request_assured_budget = words();
    dut->env_request_guaranteed = words();
    dut->env_request_non_assured = words();
    dut->env_request_best_effort = words();
    dut->env_request_weight = draw(4);
    dut->env_request_maximum = draw(2u << WORDS_BITS);

    // Stand-ins of the cut, the sweep, the share and placement
    dut->env_cut_done = draw(3) == 0;
    dut->env_cut_fits = draw(2);
    dut->env_cut_level = draw(FRAMES_LEFT);
    dut->env_cut_assured = draw(2);
    dut->env_cut_left = draw(4u << WORDS_BITS);
    dut->env_cut_open = draw(1u << TERMS);
    dut->env_grant_read = draw(2);
    dut->env_grant_read_alloc = draw(ALLOCS);
    dut->env_grant_size = draw(1u << WORDS_BITS);
    dut->env_grant_complete = draw(2);
    dut->env_share_done = draw(8) == 0;
    dut->env_share_read = draw(2);
    dut->env_share_read_alloc = draw(ALLOCS);
    dut->env_share_grant = draw(3) == 0;
    dut->env_share_grant_alloc = draw(ALLOCS);
    dut->env_share_grant_terminal = draw(TERMS);
    dut->env_share_grant_report_req = draw(2);
    dut->env_share_grant_size = draw(4u << WORDS_BITS);
    dut->env_share_grant_extend = draw(4) == 0;
    dut->env_share_grant_extra = draw(4u << WORDS_BITS);
    dut->env_place_busy = draw(3) == 0;
  }
};

}  // namespace

int main(int argc, char** argv) {
  TwinArguments arguments = twin_arguments(argc, argv, 1000000);
  Bench bench(arguments.seed);
  return run_twin(bench, arguments.cycles, RESET_EVERY, 2, [&](uint64_t) { bench.drive(); },
                  {{"maps", [&] { return uint64_t{bench.dut->proof_map_done}; }},
                   {"share reads checked", [&] { return uint64_t{bench.dut->proof_share_read}; }},
                   {"full-map grants", [&] { return uint64_t{bench.dut->proof_full_grant}; }}},
                  "the checks were not reached");
}
