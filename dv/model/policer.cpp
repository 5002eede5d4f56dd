#include "policer.h"

namespace ask {

PolicerModel::PolicerModel(int contexts) : contexts_(contexts) {}

void PolicerModel::reset() {
  for (PolicerContext& context : contexts_) context = PolicerContext();
  staged_.clear();
}

uint64_t PolicerModel::config_cycle(uint64_t write_cycle) {
  uint64_t cycle = write_cycle + 2;
  return (cycle + 3) & ~uint64_t(3);
}

void PolicerModel::stage_config(int policer, const Row& row, uint64_t write_cycle) {
  staged_.insert({config_cycle(write_cycle), Staged{policer, row}});
}

void PolicerModel::refill(PolicerContext& context, uint64_t cycle) {
  uint32_t now = uint32_t(cycle);
  uint64_t elapsed = uint32_t(now - context.last);
  if (elapsed > (uint64_t(1) << 31)) elapsed = uint64_t(1) << 31;

  u128 committed_full = u128(context.cbs) << 32;
  u128 peak_full = u128(context.pbs) << 32;
  u128 tc = context.tc + u128(context.cir) * elapsed;
  u128 tp = context.tp + u128(context.pir) * elapsed;
  context.tc = tc < committed_full ? tc : committed_full;
  context.tp = tp < peak_full ? tp : peak_full;
  context.last = now;
}

PolicerContext PolicerModel::refilled(int policer, uint64_t cycle) const {
  PolicerContext context = contexts_[policer];
  refill(context, cycle);
  return context;
}

void PolicerModel::run_config_ops(uint64_t cycle) {
  while (!staged_.empty() && staged_.begin()->first <= cycle) {
    uint64_t op_cycle = staged_.begin()->first;
    Staged staged = staged_.begin()->second;
    staged_.erase(staged_.begin());

    PolicerContext& context = contexts_[staged.policer];
    refill(context, op_cycle);

    const Row& row = staged.row;
    context.cir = row.get(0, 35);
    context.pir = row.get(35, 35);
    context.cbs = row.get(70, 24);
    context.pbs = row.get(94, 24);
    context.red_drop = row.get(118, 1);
    context.color_aware = row.get(119, 1);
    u128 committed_full = u128(context.cbs) << 32;
    u128 peak_full = u128(context.pbs) << 32;
    if (row.get(120, 1)) {
      context.tc = committed_full;
      context.tp = peak_full;
    } else {
      if (context.tc > committed_full) context.tc = committed_full;
      if (context.tp > peak_full) context.tp = peak_full;
    }
  }
}

Color PolicerModel::mark(int policer, uint32_t length, bool dei, uint64_t cycle) {
  run_config_ops(cycle);
  PolicerContext& context = contexts_[policer];
  refill(context, cycle);

  u128 bytes = u128(length) << 32;
  if (context.tp < bytes) return Color::Red;
  if (context.color_aware && dei) return Color::Yellow;
  if (context.tc < bytes) return Color::Yellow;
  return Color::Green;
}

Color PolicerModel::mark_aware(int context_index, uint32_t length, Color entry, uint64_t cycle) {
  run_config_ops(cycle);
  PolicerContext& context = contexts_[context_index];
  refill(context, cycle);

  u128 bytes = u128(length) << 32;
  if (entry == Color::Red || context.tp < bytes) return Color::Red;
  if (entry == Color::Yellow || context.tc < bytes) return Color::Yellow;
  return Color::Green;
}

void PolicerModel::debit(int context_index, uint32_t length, Color color) {
  PolicerContext& context = contexts_[context_index];
  u128 bytes = u128(length) << 32;
  if (color == Color::Red) return;
  context.tp -= bytes;
  if (color == Color::Green) context.tc -= bytes;
}

Color PolicerModel::police(int policer, uint32_t length, bool dei, uint64_t cycle) {
  Color color = mark(policer, length, dei, cycle);
  debit(policer, length, color);
  return color;
}

Color worse(Color a, Color b) { return int(a) > int(b) ? a : b; }

// BOTH LANES
LaneResult police_lanes(PolicerModel& vlans, PolicerModel& aggregates, int policer,
                        int aggregate, bool aggregate_bit, uint32_t length, bool dei,
                        uint64_t cycle) {
  LaneResult result;
  result.vlan = vlans.mark(policer, length, dei, cycle);
  bool vlan_drop = vlans.context(policer).red_drop;
  result.entry = result.vlan == Color::Red && !vlan_drop ? Color::Yellow : result.vlan;

  aggregates.run_config_ops(cycle);
  result.took_aggregate = aggregate_bit && aggregates.context(aggregate).color_aware;
  result.aggregate = result.entry;
  if (result.took_aggregate) {
    result.aggregate = aggregates.mark_aware(aggregate, length, result.entry, cycle);
    aggregates.debit(aggregate, length, result.aggregate);
  }
  result.final = worse(result.vlan, result.aggregate);
  vlans.debit(policer, length, result.final);

  bool aggregate_drop = result.took_aggregate && result.aggregate == Color::Red &&
                        aggregates.context(aggregate).red_drop;
  result.drop = (result.vlan == Color::Red && vlan_drop) || aggregate_drop;
  result.aggregate_red = result.took_aggregate && result.aggregate == Color::Red &&
                         result.entry != Color::Red;
  return result;
}

}  // namespace ask
