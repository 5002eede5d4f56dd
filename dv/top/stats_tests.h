#pragma once

#include <string>

namespace ask {

class Harness;

int test_stats_vlan(Harness& harness);
int test_stats_race(Harness& harness);
int test_stats_grant(Harness& harness);
int test_uplink_gapless(Harness& harness);
int test_reclaim_stress(Harness& harness);

// Runs the named statistics or uplink test. Returns false when the name is not one of them.
bool run_stats_test(const std::string& name, Harness& harness, int* status);

}  // namespace ask
