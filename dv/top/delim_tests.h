#pragma once

#include <string>

namespace ask {

class Harness;

// Runs the event-queue, handover-cut or policer-index test of that name, false when there is none.
bool run_delim_test(const std::string& name, Harness& harness, int* status);

}  // namespace ask
