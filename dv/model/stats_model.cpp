#include "stats_model.h"

#include <algorithm>

namespace ask {

void StatsModel::reset() {
  vlans_.clear();
  ids_.clear();
  aggregates_.clear();
}

VlanCounter StatsModel::bytes_counter(Color color) {
  switch (color) {
    case Color::Green:
      return kGreenBytes;
    case Color::Yellow:
      return kYellowBytes;
    default:
      return kRedBytes;
  }
}

// A red frame that was re-marked counts as yellow. Frames stopped before
// their policer op never reach the counters.
bool StatsModel::add_frame(const Frame& frame) {
  Color color = frame.color;
  switch (frame.verdict) {
    case Verdict::RedDrop:
      color = Color::Red;
      break;
    case Verdict::Admitted:
    case Verdict::AdmitDrop:
      if (color == Color::Red) color = Color::Yellow;
      break;
    default:
      return false;
  }
  int bytes = bytes_counter(color);
  Counters& counters = vlans_[frame.vid];
  counters.updates.push_back({frame.admit_cycle, bytes, frame.length});
  counters.updates.push_back({frame.admit_cycle, bytes + 1, 1});

  if (frame.aggregate_red) {
    Counters& aggregate = aggregates_[frame.aggregate];
    aggregate.updates.push_back({frame.admit_cycle, kAggregateRedBytes, frame.length});
    aggregate.updates.push_back({frame.admit_cycle, kAggregateRedFrames, 1});
  }
  return true;
}

void StatsModel::add_grant(int port, int alloc, uint32_t words, uint64_t cycle) {
  if (words == 0) return;
  Counters& counters = ids_[id_key(port, alloc)];
  counters.updates.push_back({cycle, kGrantedWords, words});
  counters.updates.push_back({cycle, kGrantedFrames, 1});
}

void StatsModel::clear_vlan(int vid, uint64_t cycle) { vlans_[vid].clears.push_back(cycle); }

void StatsModel::clear_id(int port, int alloc, uint64_t cycle) {
  ids_[id_key(port, alloc)].clears.push_back(cycle);
}

void StatsModel::clear_aggregate(int aggregate, uint64_t cycle) {
  aggregates_[aggregate].clears.push_back(cycle);
}

StatRow StatsModel::evaluate(const Counters& counters, uint64_t cycle) {
  uint64_t cleared = 0;
  bool any_clear = false;
  for (uint64_t clear : counters.clears) {
    if (clear <= cycle && (!any_clear || clear > cleared)) {
      cleared = clear;
      any_clear = true;
    }
  }
  StatRow row;
  for (const Update& update : counters.updates) {
    if (update.cycle > cycle || (any_clear && update.cycle <= cleared)) continue;
    row.value[update.counter] += update.amount;
  }
  return row;
}

StatRow StatsModel::vlan_row(int vid, uint64_t cycle) const {
  auto found = vlans_.find(vid);
  return found == vlans_.end() ? StatRow() : evaluate(found->second, cycle);
}

StatRow StatsModel::id_row(int port, int alloc, uint64_t cycle) const {
  auto found = ids_.find(id_key(port, alloc));
  return found == ids_.end() ? StatRow() : evaluate(found->second, cycle);
}

StatRow StatsModel::aggregate_row(int aggregate, uint64_t cycle) const {
  auto found = aggregates_.find(aggregate);
  return found == aggregates_.end() ? StatRow() : evaluate(found->second, cycle);
}

std::vector<uint64_t> StatsModel::update_cycles(const Counters& counters) {
  std::vector<uint64_t> cycles;
  for (const Update& update : counters.updates) cycles.push_back(update.cycle);
  std::sort(cycles.begin(), cycles.end());
  cycles.erase(std::unique(cycles.begin(), cycles.end()), cycles.end());
  return cycles;
}

std::vector<uint64_t> StatsModel::vlan_update_cycles(int vid) const {
  auto found = vlans_.find(vid);
  return found == vlans_.end() ? std::vector<uint64_t>() : update_cycles(found->second);
}

std::vector<uint64_t> StatsModel::id_update_cycles(int port, int alloc) const {
  auto found = ids_.find(id_key(port, alloc));
  return found == ids_.end() ? std::vector<uint64_t>() : update_cycles(found->second);
}

std::vector<uint64_t> StatsModel::aggregate_update_cycles(int aggregate) const {
  auto found = aggregates_.find(aggregate);
  return found == aggregates_.end() ? std::vector<uint64_t>() : update_cycles(found->second);
}

}  // namespace ask
