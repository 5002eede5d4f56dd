#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <stdexcept>
#include <string>

#include "commit_tests.h"
#include "delim_tests.h"
#include "grant_tests.h"
#include "harness.h"
#include "modes_tests.h"
#include "review_tests.h"
#include "stats_tests.h"
#include "tests.h"

#ifndef ASK_NUM_PORTS
#define ASK_NUM_PORTS 4
#define ASK_ALLOCS_PER_PORT 512
#define ASK_NUM_POLICERS 4096
#define ASK_NUM_CELLS 8192
#endif

namespace {

std::string plusarg(int argc, char** argv, const char* name, const char* fallback) {
  std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; i++) {
    if (strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  }
  return fallback;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = plusarg(argc, argv, "test", "");
  uint32_t seed = uint32_t(strtoul(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0));

  ask::Sizes sizes;
  sizes.num_ports = ASK_NUM_PORTS;
  sizes.allocs_per_port = ASK_ALLOCS_PER_PORT;
  sizes.num_policers = ASK_NUM_POLICERS;
  sizes.num_cells = ASK_NUM_CELLS;

  ask::Harness harness(argc, argv, sizes, seed);
  printf("test %s seed %u ports %d cells %d\n", test.c_str(), seed, sizes.num_ports,
         sizes.num_cells);

  int status = 1;
  try {
    if (test == "regs") {
      status = ask::test_regs(harness);
    } else if (test == "line_rate") {
      status = ask::test_line_rate(harness, false);
    } else if (test == "line_rate_one_context") {
      status = ask::test_line_rate(harness, true);
    } else if (test == "policer_rewrite") {
      status = ask::test_policer_rewrite(harness);
    } else if (test == "tags") {
      status = ask::test_tags(harness);
    } else if (test == "errors") {
      status = ask::test_errors(harness);
    } else if (test == "truncation") {
      status = ask::test_truncation(harness);
    } else if (test == "uplink") {
      status = ask::test_uplink(harness);
    } else if (test == "uplink_rate") {
      status = ask::test_uplink_rate(harness);
    } else if (test == "reset") {
      status = ask::test_reset(harness);
    } else if (test == "random") {
      status = ask::test_random(harness, 0);
    } else if (test == "random_config") {
      status = ask::test_random(harness, 1);
    } else if (test == "random_short") {
      status = ask::test_random(harness, 2);
    } else if (!ask::run_grant_test(test, harness, &status) &&
               !ask::run_review_test(test, harness, &status) &&
               !ask::run_stats_test(test, harness, &status) &&
               !ask::run_delim_test(test, harness, &status) &&
               !ask::run_commit_test(test, harness, &status) &&
               !ask::run_commit_frame_test(test, harness, &status) &&
               !ask::run_modes_test(test, harness, &status) &&
               !ask::run_aggregate_test(test, harness, &status) &&
               !ask::run_aggregate_target_test(test, harness, &status)) {
      printf("unknown test '%s'\n", test.c_str());
      return 2;
    }
  } catch (const std::exception& error) {
    status = harness.finish(test, std::string("stopped: ") + error.what());
    status = status == 0 ? 1 : status;
  }
  return status;
}
