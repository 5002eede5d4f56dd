#pragma once

#include <string>

namespace ask {

class Harness;

// Runs the grant-path test of that name and returns false when there is none.
bool run_grant_test(const std::string& name, Harness& harness, int* status);
bool run_grant_class_test(const std::string& name, Harness& harness, int* status);
bool run_grant_traffic_test(const std::string& name, Harness& harness, int* status);
bool run_commit_grant_test(const std::string& name, Harness& harness, int* status);
bool run_grant_review_test(const std::string& name, Harness& harness, int* status);

}  // namespace ask
