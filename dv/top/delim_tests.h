#pragma once

#include <string>

namespace ask {

class Harness;

// Runs the event-queue, handover-cut, policer-index or suppression test of that name, false when
// there is none.
bool run_delim_test(const std::string& name, Harness& harness, int* status);

int test_grant_suppress_pass_start(Harness& harness);

}  // namespace ask
