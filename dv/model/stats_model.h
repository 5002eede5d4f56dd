#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "frame.h"

namespace ask {

// SNAPSHOT TIMING
constexpr uint64_t kStatVlanLag = 4;     // a frame with A <= W + 4 is in the snapshot
constexpr uint64_t kStatVlanDone = 7;    // stat_busy reads zero from W + 7
constexpr uint64_t kStatIdDone = 516;    // and from W + 516 for a per-ID row
constexpr uint64_t kStatChargeDelay = 3;  // first grant record charged at S + 3

enum VlanCounter {
  kGreenBytes,
  kGreenFrames,
  kYellowBytes,
  kYellowFrames,
  kRedBytes,
  kRedFrames,
  kVlanCounters
};

enum IdCounter { kGrantedWords, kGrantedFrames, kIdCounters };

enum AggregateCounter { kAggregateRedBytes, kAggregateRedFrames, kAggregateCounters };

struct StatRow {
  uint64_t value[kVlanCounters] = {0, 0, 0, 0, 0, 0};

  bool operator==(const StatRow& other) const {
    for (int i = 0; i < kVlanCounters; i++) {
      if (value[i] != other.value[i]) return false;
    }
    return true;
  }
  bool operator!=(const StatRow& other) const { return !(*this == other); }
};

// Per-VLAN, per-ID and per-aggregate counters, kept as dated events so that a row can be
// evaluated as a snapshot at any cycle, clears included.
class StatsModel {
 public:
  void reset();

  // UPDATES
  // Counts a decided frame at its admission cycle, when the rules count it at all,
  // in its VID and, when the aggregate turned it red, in its aggregate.
  bool add_frame(const Frame& frame);
  void add_grant(int port, int alloc, uint32_t words, uint64_t cycle);
  // Every update in a cycle up to and including the one given is cleared.
  void clear_vlan(int vid, uint64_t cycle);
  void clear_id(int port, int alloc, uint64_t cycle);
  void clear_aggregate(int aggregate, uint64_t cycle);

  // ROWS
  // The row with every update in a cycle up to and including the one given.
  StatRow vlan_row(int vid, uint64_t cycle) const;
  StatRow id_row(int port, int alloc, uint64_t cycle) const;
  StatRow aggregate_row(int aggregate, uint64_t cycle) const;
  // Cycles in which a row changes, for tests that aim a command at an update.
  std::vector<uint64_t> vlan_update_cycles(int vid) const;
  std::vector<uint64_t> id_update_cycles(int port, int alloc) const;
  std::vector<uint64_t> aggregate_update_cycles(int aggregate) const;

  static int id_key(int port, int alloc) { return port * 512 + alloc; }
  static VlanCounter bytes_counter(Color color);  // its frames counter follows it

 private:
  struct Update {
    uint64_t cycle;
    int counter;
    uint64_t amount;
  };
  struct Counters {
    std::vector<Update> updates;
    std::vector<uint64_t> clears;
  };

  static StatRow evaluate(const Counters& counters, uint64_t cycle);
  static std::vector<uint64_t> update_cycles(const Counters& counters);

  std::map<int, Counters> vlans_;
  std::map<int, Counters> ids_;
  std::map<int, Counters> aggregates_;
};

}  // namespace ask
