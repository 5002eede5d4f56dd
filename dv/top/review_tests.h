#pragma once

#include <string>

namespace ask {

class Harness;

// Runs the review-case test of that name and returns false when there is none.
bool run_review_test(const std::string& name, Harness& harness, int* status);

}  // namespace ask
