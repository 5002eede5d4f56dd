#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "admission.h"
#include "frame.h"
#include "policer.h"
#include "reg_map.h"
#include "row.h"
#include "scheduler.h"

namespace ask {

struct PortCounters {
  uint32_t runt = 0;
  uint32_t fcs = 0;
  uint32_t oversize = 0;
  uint32_t member = 0;
  uint32_t malformed = 0;
  uint32_t truncated = 0;
};

struct FrameCounters {
  std::vector<PortCounters> port;
  uint32_t vlan_invalid = 0;
  uint32_t admit = 0;
  uint32_t red = 0;
  uint64_t aggregate_red = 0;  // frames its aggregate turned red
  uint64_t frames_ended = 0;
  uint64_t frames_decided = 0;  // admitted, refused or red-dropped
  uint64_t frames_admitted = 0;
  uint64_t colors[3] = {0, 0, 0};  // admitted green, yellow, re-marked red
};

// Frame path of ask_top from framer words to uplink order and egress bytes.
class FrameModel {
 public:
  explicit FrameModel(const Sizes& sizes);

  void reset();

  // When set, the buffer may truncate frames the model cannot name, so
  // admission and uplink order are left to the scoreboard's loose check.
  void set_truncation_possible(bool possible) { truncation_possible_ = possible; }
  bool truncation_possible() const { return truncation_possible_; }

  // CONFIGURATION
  void set_port_enable(int port, bool enable) { ports_[port].enable = enable; }
  void set_max_length(int port, uint32_t length) { ports_[port].max_length = length; }
  // An apply copies RESERVE_CELLS in cycle F - 1 before that cycle's
  // admissions run, so the value waits for the end of the next tick.
  void set_reserve(uint32_t reserve) {
    reserve_ = reserve;
    reserve_waiting_ = true;
  }
  void write_table(int table, uint32_t index, const Row& row, uint64_t write_cycle);
  const Row& vlan_row(int vid) const { return vlan_rows_[vid]; }

  // PORT EVENTS
  void framer_word(int port, const FramerWord& word, uint64_t cycle);
  Frame* first_beat(uint64_t cycle);
  void tick(uint64_t cycle);

  // RESULTS
  const FrameCounters& counters() const { return counters_; }
  uint32_t irq_bits() const { return irq_bits_; }
  const AdmissionModel& admission() const { return admission_; }
  const PolicerModel& policer() const { return policer_; }
  const PolicerModel& aggregates() const { return aggregates_; }
  Frame* frame_by_id(uint64_t id);
  const std::deque<Frame*>& selected() const { return selected_; }
  size_t frames_waiting() const;
  uint64_t slot_cycle(int port, uint64_t end_cycle) const;

 private:
  enum Phase { kRelease, kLookup, kPolice, kAdmit, kJoin };

  struct PortState {
    bool enable = true;
    uint32_t max_length = 1522;
    bool open = false;
    uint32_t words = 0;
    FramerWord first;
    std::vector<uint8_t> bytes;
  };

  struct PendingVlan {
    uint64_t visible_cycle;
    int vid;
    Row row;
  };

  void end_frame(int port, const FramerWord& last, uint64_t cycle);
  void schedule(uint64_t cycle, Phase phase, Frame* frame);
  void lookup(Frame* frame, uint64_t cycle);
  void police(Frame* frame, uint64_t cycle);
  void admit(Frame* frame);

  Sizes sizes_;
  bool truncation_possible_ = false;
  std::vector<PortState> ports_;
  std::vector<Row> membership_rows_;
  std::vector<Row> vlan_rows_;
  std::deque<PendingVlan> pending_vlan_;
  PolicerModel policer_;
  PolicerModel aggregates_;
  AdmissionModel admission_;
  SchedulerModel scheduler_;

  std::map<uint64_t, std::vector<std::pair<Phase, Frame*>>> events_;
  std::vector<std::unique_ptr<Frame>> frames_;
  std::map<uint64_t, Frame*> by_id_;
  std::deque<Frame*> selected_;
  uint64_t next_selection_ = 0;
  bool awaiting_first_beat_ = false;

  uint32_t reserve_ = 0;
  bool reserve_waiting_ = false;

  FrameCounters counters_;
  uint32_t irq_bits_ = 0;
  uint64_t next_id_ = 1;
};

uint64_t frame_id_of(const std::vector<uint8_t>& bytes);
constexpr size_t kFrameIdOffset = 36;

}  // namespace ask
