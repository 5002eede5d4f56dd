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
  bool color_aware = false;  // enable on an aggregate
  u128 tc = 0;  // 2^-32 bytes
  u128 tp = 0;
  uint32_t last = 0;
};

// Two-rate three-color marker contexts with configuration ops in maintenance slots.
// The VLAN policers and the aggregates each use one.
class PolicerModel {
 public:
  explicit PolicerModel(int contexts);

  void reset();

  // A configuration row written by a table command in cycle W.
  void stage_config(int policer, const Row& row, uint64_t write_cycle);

  // Applies every staged row whose maintenance op falls at or before the cycle.
  void run_config_ops(uint64_t cycle);

  // Colour and debit in one op, as a policer without an aggregate.
  Color police(int policer, uint32_t length, bool dei, uint64_t cycle);

  // OPS IN TWO STEPS
  // Refills the context to the cycle and colours the frame without a debit.
  Color mark(int policer, uint32_t length, bool dei, uint64_t cycle);
  // The same, always colour-aware, with an entry colour in place of DEI.
  Color mark_aware(int context, uint32_t length, Color entry, uint64_t cycle);
  void debit(int context, uint32_t length, Color color);

  const PolicerContext& context(int policer) const { return contexts_[policer]; }
  int size() const { return int(contexts_.size()); }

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

// One frame op through the VLAN lane and the aggregate lane.
struct LaneResult {
  Color vlan = Color::Green;       // c1
  Color entry = Color::Green;      // e
  Color aggregate = Color::Green;  // c2
  Color final = Color::Green;      // f
  bool took_aggregate = false;
  bool drop = false;
  bool aggregate_red = false;  // counted in the aggregate's red counters
};

LaneResult police_lanes(PolicerModel& vlans, PolicerModel& aggregates, int policer,
                        int aggregate, bool aggregate_bit, uint32_t length, bool dei,
                        uint64_t cycle);

Color worse(Color a, Color b);

}  // namespace ask
