#pragma once

#include <string>

namespace ask {

class Harness;

// Runs the run-time mode test of that name, false when there is none.
bool run_modes_test(const std::string& name, Harness& harness, int* status);

}  // namespace ask
