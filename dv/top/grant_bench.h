#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "grant_framer.h"
#include "grant_model.h"

class Vask_top;

namespace ask {

class Harness;

// The grant record on a port's outputs in this cycle.
GrantRecord sample_grant(Vask_top* top, int port, uint64_t cycle);
// Equal in every field the port drives, the cycle aside.
bool same_record(const GrantRecord& a, const GrantRecord& b);

// Grant-path checker around the harness: records, strobes, windows, reports and tables.
class GrantBench {
 public:
  explicit GrantBench(Harness& harness);

  void reset(bool wait_init = true);
  // Requires the first record of every map exactly at HANDOVER_CYCLE, not just from it.
  void set_handover_exact(bool exact) { handover_exact_ = exact; }
  // Percentage of cycles in which the framer accepts a grant record.
  void set_ready_percent(int percent) { ready_percent_ = percent; }
  Harness& harness() { return harness_; }
  GrantModel& model() { return model_; }
  GrantFramer& framer(int port) { return *framers_[port]; }
  // Reports of two IDs in frame, then a report of the colliding ID in every cycle of the next
  // frame's pass, each with its own word count from words_base on. Returns that next frame.
  uint64_t schedule_report_collision(uint64_t frame, int colliding_terminal, int colliding,
                                     int other_terminal, int other, uint32_t words_base);
  int ports() const;
  uint64_t frame() const;
  uint32_t frame_cycle() const;

  // CONFIGURATION
  // Rows are staged and port registers written to their shadows, and all of it reaches the
  // block at the next commit. A full staged-write queue is committed before the next row.
  void write_profile(int port, int index, const Profile& profile);
  void write_group_scaling(int group, uint32_t lower, uint32_t upper);
  void write_port(int port, uint32_t offset, uint32_t value);
  void clear_terminal(int port, int terminal);
  void stage_row(int table, uint32_t index, const Row& row);
  // Writes COMMIT, in the cycle given when it is not zero, and runs past the pass start of the
  // apply unless told not to wait. Returns the frame of the apply.
  uint64_t commit(uint64_t cycle = 0, bool wait = true);
  uint64_t write_register(uint32_t address, uint32_t data);

  // RUNNING
  void run_to(uint64_t frame, uint32_t frame_cycle = 0);

  // CHECKS
  void check_irq();
  void clear_irq(uint32_t bits);
  void check_terminal_row(int port, int terminal);
  void check_demand_row(int port, int alloc);
  uint32_t read_pass_cycles();
  // Fixed and assured words of every enabled ID over its whole service intervals in frames
  // first to last. Returns the intervals checked.
  int check_service(int port, uint64_t first, uint64_t last);
  // W - Qw - sum(grants) - OH * bursts of a map, from its records.
  int64_t unallocated(int port, uint64_t frame) const;
  // Worst unallocated figure over the maps whose demand exceeded their capacity.
  int64_t worst_unallocated() const { return worst_unallocated_; }
  int worst_unallocated_port() const { return worst_port_; }
  uint64_t worst_unallocated_frame() const { return worst_frame_; }
  uint64_t oversubscribed_maps() const { return oversubscribed_maps_; }
  const std::vector<GrantRecord>* records(int port, uint64_t frame) const;
  uint64_t maps_compared() const { return maps_compared_; }
  uint64_t clipped_compared() const { return clipped_compared_; }
  uint64_t grants_compared() const { return grants_compared_; }
  uint64_t cycles_checked() const { return strobe_cycles_; }

 private:
  struct Collect {
    std::vector<GrantRecord> records;
    bool started = false;
    bool done = false;
  };
  struct Expected {
    bool valid = false;
    bool rate_low = false;
    uint32_t step = 1;
    std::vector<int16_t> window;  // terminal whose window covers the word, or -1
    std::vector<uint8_t> strobe;
    uint64_t mismatches = 0;
  };

  void monitor(uint64_t cycle);
  void sample_reports(uint64_t cycle);
  void sample_records(int port, uint64_t cycle);
  void finish_map(int port, uint64_t frame);
  int compare(int port, const PortMap& map, const std::vector<GrantRecord>& seen);
  void check_invariants(int port, const PortMap& map, const std::vector<GrantRecord>& seen);
  void adopt(PortMap* map, const std::vector<GrantRecord>& seen);
  void expect_frame(int port, uint64_t frame);
  void check_burst_signals(int port, uint64_t cycle);
  void close_frame(int port, uint64_t frame);
  void sample_yellow(uint64_t cycle);
  void measure(int port, const PortMap& map);

  Harness& harness_;
  GrantModel model_;
  std::vector<std::unique_ptr<GrantFramer>> framers_;
  std::vector<std::map<uint64_t, Collect>> seen_;
  std::vector<Expected> expected_;
  bool handover_exact_ = false;
  int ready_percent_ = 100;
  std::vector<bool> holding_;
  std::vector<GrantRecord> held_;
  uint64_t maps_compared_ = 0;
  uint64_t clipped_compared_ = 0;
  uint64_t grants_compared_ = 0;
  uint64_t strobe_cycles_ = 0;
  int64_t worst_unallocated_ = -1;
  int worst_port_ = -1;
  uint64_t worst_frame_ = 0;
  uint64_t oversubscribed_maps_ = 0;
  uint64_t staged_cycles_ = 0;  // replay slots of the rows staged since the last commit
  struct Release {
    uint64_t cycle;
    int group;
    uint64_t bytes;
  };
  std::vector<Release> releases_;  // yellow first beats of the last few cycles
  const Frame* next_out_ = nullptr;  // selected frame awaiting its first beat
};

// NOTES
std::string compared_note(const GrantBench& bench);
std::string worst_note(const GrantBench& bench);  // maps over capacity

}  // namespace ask
