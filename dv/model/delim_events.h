#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "grant_model.h"
#include "reg_map.h"

namespace ask {

class RegisterModel;

constexpr int kDelimQueueDepth = 16;
constexpr uint32_t kDelimEventValid = 1u << 31;

enum class DelimQueue { Drift, Ranging };

// Offset and drift flag of a terminal row, beside the fields the grant model keeps.
struct TerminalDrift {
  int offset = 0;
  bool drift = false;
};

// Drift events, ranging reports and their per-port queues, on top of the grant model's maps.
class DelimEvents {
 public:
  DelimEvents(const Sizes& sizes, const RegisterModel& registers, const GrantModel& grants);

  void reset();

  // EVENTS IN CYCLE ORDER
  // Called after the grant model has ticked the same cycle.
  void tick(uint64_t cycle);
  void delimiter_report(int port, int tag, uint32_t word, uint64_t cycle);
  // A terminal row written in cycle W, which clears the row in W + 1.
  void terminal_cleared(int port, int terminal, uint64_t write_cycle);
  void irq_cleared(uint32_t bits, uint64_t cycle);

  // REGISTER READS
  // Reads must be applied in the order of their AR handshake cycles.
  uint32_t read_event(int port, DelimQueue queue, uint64_t read_cycle);
  uint32_t read_status(int port, DelimQueue queue, uint64_t read_cycle);

  // RESULTS
  const TerminalDrift& row(int port, int terminal) const { return rows_[port][terminal]; }
  // Drift and handover_cut bits of IRQ_STATUS read in cycle C, with the bits whose value is known.
  void irq_expected(uint64_t cycle, uint32_t* value, uint32_t* known) const;
  void add_irq(uint32_t bits, uint64_t cycle);
  // True when an outcome lands in the cycles given.
  bool outcome_due(uint64_t first, uint64_t last) const;
  // Cycle of the push of a ranging report presented in the cycle given.
  uint64_t ranging_push_cycle(uint64_t presented) const;
  // Cycle T + 5 of burst k of a frame's map, or zero when the map has no such burst.
  uint64_t outcome_cycle(int port, uint64_t frame, int burst) const;
  uint64_t events_pushed(DelimQueue queue) const { return pushed_[int(queue)]; }

 private:
  struct Report {
    uint32_t word;
    uint64_t cycle;
  };
  struct Pending {
    int port;
    uint64_t frame;
    int burst;
    uint64_t cycle;  // T + 5
  };
  struct Push {
    uint64_t cycle;  // first cycle in which a read sees it, less one
    uint64_t frame;
    uint32_t value;
  };
  struct Queue {
    std::deque<Push> arriving;  // by cycle, then frame
    std::deque<uint32_t> entries;
    uint32_t dropped = 0;
  };
  struct IrqEvent {
    uint32_t bits;
    uint64_t cycle;
  };
  struct Clear {
    int port;
    int terminal;
    uint64_t cycle;  // W + 1
  };

  void close(const Pending& pending);
  void push(int port, DelimQueue queue, const Push& entry);
  void settle(Queue& queue, uint64_t read_cycle);
  Queue& queue_of(int port, DelimQueue queue) { return queues_[port][int(queue)]; }
  uint64_t resolve_tag(int tag, uint64_t cycle) const;

  Sizes sizes_;
  const RegisterModel& registers_;
  const GrantModel& grants_;
  std::vector<std::map<uint64_t, std::vector<Report>>> reports_;
  std::vector<std::vector<TerminalDrift>> rows_;
  std::vector<std::vector<Queue>> queues_;
  std::deque<Pending> pending_;
  std::deque<Clear> clears_;
  std::vector<IrqEvent> irq_events_;
  std::map<int, uint64_t> irq_clears_;
  uint64_t pushed_[2] = {0, 0};
};

}  // namespace ask
