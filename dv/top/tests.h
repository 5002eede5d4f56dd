#pragma once

#include <string>

namespace ask {

class Harness;

int test_regs(Harness& harness);
int test_line_rate(Harness& harness, bool one_context);
int test_policer_rewrite(Harness& harness);
int test_tags(Harness& harness);
int test_errors(Harness& harness);
int test_truncation(Harness& harness);
int test_uplink(Harness& harness);
int test_uplink_rate(Harness& harness);
int test_reset(Harness& harness);
int test_random(Harness& harness, int variant);

// Runs the hierarchical policing test of that name and returns false when there is none.
bool run_aggregate_test(const std::string& name, Harness& harness, int* status);

// Runs the aggregate lane's line-rate, accuracy, commit or reset test, false when there is none.
bool run_aggregate_target_test(const std::string& name, Harness& harness, int* status);

}  // namespace ask
