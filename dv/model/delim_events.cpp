#include "delim_events.h"

#include <algorithm>
#include <cstdlib>

#include "register_model.h"

namespace ask {

namespace {

constexpr uint64_t kRowDelay = 5;  // an outcome reaches its row in T + 5
constexpr uint64_t kRangingDelay = 2;  // seen by reads from c + 3
constexpr uint64_t kIrqMargin = 8;
constexpr uint64_t kReportsKept = 4;  // frames

constexpr uint32_t drift_entry(int terminal, uint64_t frame, int offset) {
  return (uint32_t(terminal & 0x7F) << 24) | (uint32_t(frame & 0xFF) << 16) |
         (uint32_t(offset) & 0xFFFF);
}

constexpr uint32_t ranging_entry(uint64_t frame, uint32_t word) {
  return (uint32_t(frame & 0x7FFF) << 16) | (word & 0xFFFF);
}

constexpr uint32_t kIrqEventMask = 0x0FF00000;

}  // namespace

DelimEvents::DelimEvents(const Sizes& sizes, const RegisterModel& registers,
                         const GrantModel& grants)
    : sizes_(sizes), registers_(registers), grants_(grants) {
  reset();
}

void DelimEvents::reset() {
  int ports = sizes_.num_ports;
  reports_.assign(ports, {});
  rows_.assign(ports, std::vector<TerminalDrift>(kTerminalsPerPort));
  queues_.assign(ports, std::vector<Queue>(2));
  pending_.clear();
  clears_.clear();
  irq_events_.clear();
  irq_clears_.clear();
  pushed_[0] = pushed_[1] = 0;
}

uint64_t DelimEvents::resolve_tag(int tag, uint64_t cycle) const {
  uint64_t now = cycle / kFrameCycles;
  uint64_t back = (now - uint64_t(tag)) & 3;
  return now >= back ? now - back : now;
}

uint64_t DelimEvents::outcome_cycle(int port, uint64_t frame, int burst) const {
  const PortMap* map = grants_.map(port, frame);
  if (map == nullptr || !map->built || map->selection == Selection::Empty) return 0;
  if (burst < 0 || burst >= int(map->bursts.size())) return 0;
  uint64_t words = uint64_t(map->bursts[burst].span_last) + map->config.report_lag + 1;
  uint64_t last_cycle = frame * kFrameCycles + words * map->config.step() - 1;  // T
  return last_cycle + kRowDelay;
}

uint64_t DelimEvents::ranging_push_cycle(uint64_t presented) const {
  return presented + kRangingDelay;
}

// PER CYCLE
void DelimEvents::tick(uint64_t cycle) {
  uint64_t frame = cycle / kFrameCycles;
  if (cycle % kFrameCycles == 0) {
    for (int p = 0; p < sizes_.num_ports; p++) {
      const PortMap* map = grants_.map(p, frame);
      if (map == nullptr || !map->built || map->selection == Selection::Empty) continue;
      for (size_t k = 0; k < map->bursts.size(); k++) {
        pending_.push_back({p, frame, int(k), outcome_cycle(p, frame, int(k))});
      }
      while (!reports_[p].empty() && reports_[p].begin()->first + kReportsKept < frame) {
        reports_[p].erase(reports_[p].begin());
      }
    }
  }

  // A clear in the cycle an outcome reaches the row goes first.
  while (!clears_.empty() && clears_.front().cycle <= cycle) {
    rows_[clears_.front().port][clears_.front().terminal] = TerminalDrift();
    clears_.pop_front();
  }

  // Outcomes landing together apply the earlier frame first.
  std::vector<Pending> due;
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (it->cycle <= cycle) {
      due.push_back(*it);
      it = pending_.erase(it);
    } else {
      ++it;
    }
  }
  std::stable_sort(due.begin(), due.end(), [](const Pending& a, const Pending& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.frame < b.frame;
  });
  for (const Pending& pending : due) close(pending);
}

void DelimEvents::delimiter_report(int port, int tag, uint32_t word, uint64_t cycle) {
  if (!(registers_.value(port_base(port) + kPortCtrl) & 1)) return;
  uint64_t frame = resolve_tag(tag, cycle);
  const PortMap* owner = grants_.map(port, frame);
  if (owner == nullptr || !owner->built) return;
  if (word < owner->quiet) {
    push(port, DelimQueue::Ranging, {cycle + kRangingDelay, frame, ranging_entry(frame, word)});
    add_irq(irq_ranging(port), cycle + kRangingDelay);
    return;
  }
  reports_[port][frame].push_back({word, cycle});
}

// OUTCOMES
void DelimEvents::close(const Pending& pending) {
  const PortMap* map = grants_.map(pending.port, pending.frame);
  if (map == nullptr) return;
  const Burst& burst = map->bursts[pending.burst];
  uint64_t last_counted = pending.cycle - kRowDelay - 1;  // T - 1
  int32_t tolerance = int32_t(map->config.tolerance);

  // The latest on-time report gives the offset.
  bool on_time = false;
  int offset = 0;
  auto found = reports_[pending.port].find(pending.frame);
  if (found != reports_[pending.port].end()) {
    for (const Report& report : found->second) {
      if (report.cycle > last_counted) continue;
      if (report.word < burst.span_first || report.word > burst.span_last) continue;
      int32_t distance = int32_t(report.word) - int32_t(burst.delimiter);
      if (std::abs(distance) > tolerance) continue;
      on_time = true;
      offset = distance;
    }
  }
  if (!on_time) return;

  TerminalDrift& row = rows_[pending.port][burst.terminal];
  row.offset = offset;
  uint32_t limit = registers_.value(port_base(pending.port) + kPortDriftLimit) & 0xFF;
  if (limit == 0 || uint32_t(std::abs(offset)) < limit) return;
  row.drift = true;
  push(pending.port, DelimQueue::Drift,
       {pending.cycle, pending.frame, drift_entry(burst.terminal, pending.frame, offset)});
  add_irq(irq_drift(pending.port), pending.cycle);
}

bool DelimEvents::outcome_due(uint64_t first, uint64_t last) const {
  for (const Pending& pending : pending_) {
    if (pending.cycle >= first && pending.cycle <= last) return true;
  }
  return false;
}

void DelimEvents::terminal_cleared(int port, int terminal, uint64_t write_cycle) {
  clears_.push_back({port, terminal, write_cycle + 1});
}

// EVENT QUEUES
void DelimEvents::push(int port, DelimQueue queue, const Push& entry) {
  Queue& target = queue_of(port, queue);
  auto after = std::upper_bound(target.arriving.begin(), target.arriving.end(), entry,
                                [](const Push& a, const Push& b) {
                                  return a.cycle != b.cycle ? a.cycle < b.cycle
                                                            : a.frame < b.frame;
                                });
  target.arriving.insert(after, entry);
  pushed_[int(queue)]++;
}

// A push made in cycle P is seen by reads from P + 1, and after a read in cycle P.
void DelimEvents::settle(Queue& queue, uint64_t read_cycle) {
  while (!queue.arriving.empty() && queue.arriving.front().cycle < read_cycle) {
    if (int(queue.entries.size()) < kDelimQueueDepth) {
      queue.entries.push_back(queue.arriving.front().value);
    } else {
      queue.dropped = (queue.dropped + 1) & 0xFFFF;
    }
    queue.arriving.pop_front();
  }
}

uint32_t DelimEvents::read_event(int port, DelimQueue queue, uint64_t read_cycle) {
  Queue& target = queue_of(port, queue);
  settle(target, read_cycle);
  if (target.entries.empty()) return 0;
  uint32_t value = target.entries.front() | kDelimEventValid;
  target.entries.pop_front();
  return value;
}

uint32_t DelimEvents::read_status(int port, DelimQueue queue, uint64_t read_cycle) {
  Queue& target = queue_of(port, queue);
  settle(target, read_cycle);
  return uint32_t(target.entries.size()) | (target.dropped << 16);
}

// INTERRUPTS
void DelimEvents::add_irq(uint32_t bits, uint64_t cycle) { irq_events_.push_back({bits, cycle}); }

void DelimEvents::irq_cleared(uint32_t bits, uint64_t cycle) {
  for (int bit = 0; bit < 32; bit++) {
    if ((bits >> bit) & 1) irq_clears_[bit] = cycle;
  }
}

void DelimEvents::irq_expected(uint64_t cycle, uint32_t* value, uint32_t* known) const {
  *value = 0;
  *known = 0;
  for (int bit = 0; bit < 32; bit++) {
    uint32_t mask = 1u << bit;
    if (!(kIrqEventMask & mask)) continue;
    if (bit >= 20 && (bit - 20) % 4 >= sizes_.num_ports) continue;
    auto clear = irq_clears_.find(bit);
    bool was_cleared = clear != irq_clears_.end();
    bool set = false;
    bool unsure = false;
    for (const IrqEvent& event : irq_events_) {
      if (!(event.bits & mask) || event.cycle > cycle + kIrqMargin) continue;
      if (was_cleared && event.cycle + kIrqMargin < clear->second) continue;
      bool before_read = event.cycle + kIrqMargin < cycle;
      bool after_clear = !was_cleared || event.cycle > clear->second + kIrqMargin;
      if (before_read && after_clear) {
        set = true;
      } else {
        unsure = true;
      }
    }
    if (set) *value |= mask;
    if (set || !unsure) *known |= mask;
  }
}

}  // namespace ask
