#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "frame.h"
#include "row.h"

namespace ask {

using u128 = unsigned __int128;

struct PolicerContext {
  uint64_t cir = 0;  // bytes per cycle, 32 fractional bits
  uint64_t pir = 0;
  uint64_t cbs = 0;  // bytes
  uint64_t pbs = 0;
  bool red_drop = false;
  bool color_aware = false;
  u128 tc = 0;  // 2^-32 bytes
  u128 tp = 0;
  uint32_t last = 0;
};

// Two-rate three-color marker contexts with configuration ops in maintenance slots.
class PolicerModel {
 public:
  explicit PolicerModel(int contexts);

  void reset();

  // A configuration row written by a table command in cycle W.
  void stage_config(int policer, const Row& row, uint64_t write_cycle);

  // Applies every staged row whose maintenance op falls at or before the cycle.
  void run_config_ops(uint64_t cycle);

  Color police(int policer, uint32_t length, bool dei, uint64_t cycle);

  const PolicerContext& context(int policer) const { return contexts_[policer]; }

  // Buckets the context would hold after a refill to the cycle.
  PolicerContext refilled(int policer, uint64_t cycle) const;

  static uint64_t config_cycle(uint64_t write_cycle);

 private:
  struct Staged {
    int policer;
    Row row;
  };

  static void refill(PolicerContext& context, uint64_t cycle);

  std::vector<PolicerContext> contexts_;
  std::multimap<uint64_t, Staged> staged_;
};

}  // namespace ask
