#pragma once

#include <string>

namespace ask {

class Harness;

// Runs the commit protocol test of that name, false when there is none.
bool run_commit_test(const std::string& name, Harness& harness, int* status);

// The frame-path tests of the commit, false when there is none of that name.
bool run_commit_frame_test(const std::string& name, Harness& harness, int* status);

// Aggregate rows through the commit, false when there is none of that name.
bool run_commit_aggregate_test(const std::string& name, Harness& harness, int* status);

}  // namespace ask
