#pragma once

#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "frame.h"
#include "reg_map.h"
#include "row.h"

namespace ask {

class RegisterModel;

constexpr uint32_t kWordsHigh = 38880;
constexpr uint32_t kWordsLow = 9720;
constexpr uint32_t kPassTarget = 30000;
constexpr int kMaxIntervalLog = 6;

enum class Outcome { None = 0, OnTime = 1, OutOfWindow = 2, Missing = 3 };
enum class Selection { Full, Fallback, Empty, Either };

// IRQ_STATUS bits owned by the grant path
constexpr uint32_t irq_pass_late(int port) { return 1u << port; }
constexpr uint32_t irq_clipped(int port) { return 1u << (4 + port); }
constexpr uint32_t irq_delim_fault(int port) { return 1u << (8 + port); }
constexpr uint32_t irq_ranging(int port) { return 1u << (12 + port); }
constexpr uint32_t kIrqGrantMask = 0xFFFFu | kIrqReportIgnored;

constexpr uint64_t kScaleOne = 65536;
constexpr uint64_t kEstimateMax = 0xFFFFFFFFu;
constexpr uint32_t kUsedWordsMax = 65535;
constexpr uint64_t kReportEpochFrames = 1024;
constexpr size_t kHandoverReadAhead = 4;    // records read and not yet taken
constexpr uint32_t kHandoverFirstValid = 3;  // cycles after HANDOVER_CYCLE
constexpr uint64_t kHandoverSettle = 8;      // cycles of ready low before a cut

struct Profile {
  uint32_t monitor_step = 0;
  uint32_t maximum = 0;      // words per frame
  uint32_t non_assured = 0;  // words per frame
  uint32_t assured = 0;      // words per service interval
  uint32_t fixed = 0;        // words per service interval
  int weight = 0;
  int phase = 0;
  int interval_log = 0;
  int group = 0;
  int terminal = 0;
  int mode = 0;  // 0 status reporting, 1 traffic monitoring
  bool enable = false;

  Row row() const;
  static Profile from_row(const Row& row);
  int interval() const {
    return 1 << (interval_log > kMaxIntervalLog ? kMaxIntervalLog : interval_log);
  }
};

// Port registers as a pass reads them
struct PortConfig {
  bool enable = true;
  bool rate_low = false;
  uint32_t guard = 4;
  uint32_t preamble = 3;
  uint32_t delimiter = 1;
  uint32_t tolerance = 4;
  uint32_t strobe_offset = 1;
  int quiet_period_log = 0;
  uint32_t quiet_phase = 0;
  uint32_t quiet_length = 0;
  uint32_t deadline = 34000;
  uint32_t fault_limit = 3;
  uint32_t report_lag = 64;
  uint32_t idle_words = 0;

  uint32_t overhead() const { return guard + preamble + delimiter; }
  uint32_t words() const { return rate_low ? kWordsLow : kWordsHigh; }
  uint32_t step() const { return rate_low ? 4 : 1; }
  // The active registers, or the shadows that the next apply will make active.
  static PortConfig read(const RegisterModel& registers, int port, bool shadows = false);
};

struct Grant {
  int alloc = 0;
  int terminal = 0;
  uint32_t start = 0;
  uint32_t size = 0;
  bool report_req = false;
};

struct Burst {
  int terminal = 0;
  uint32_t begin = 0;      // B
  uint32_t delimiter = 0;  // D
  uint32_t end = 0;        // first word after its last grant
  uint32_t span_first = 0;
  uint32_t span_last = 0;
};

// One record of the grant stream
struct GrantRecord {
  int alloc = 0;
  uint32_t start = 0;
  uint32_t size = 0;
  bool report_req = false;
  bool quiet = false;
  bool last = false;
  bool fallback = false;
  uint64_t cycle = 0;
};

// One ID in one pass, all in words
struct AllocPass {
  bool active = false;
  bool report = false;  // status-reporting poll, q = 1
  int terminal = 0;
  int frames_left = 0;
  int weight = 0;
  uint64_t maximum = 0;
  uint64_t demand = 0;          // d
  uint64_t poll = 0;            // q, one report word or none
  uint64_t fixed_budget = 0;    // bf before the pass
  uint64_t assured_budget = 0;  // ba before the pass
  uint64_t guaranteed = 0;      // G
  uint64_t non_assured = 0;     // N
  uint64_t best_effort = 0;     // B
  uint64_t granted_guaranteed = 0;   // g
  uint64_t granted_non_assured = 0;  // n
  uint64_t granted_best_effort = 0;  // b
  uint64_t fill = 0;                 // f
  uint64_t extension = 0;            // e

  uint64_t requested() const { return guaranteed + non_assured + best_effort; }
  uint64_t total() const {
    return granted_guaranteed + granted_non_assured + granted_best_effort + fill + extension;
  }
};

struct PortMap {
  uint64_t frame = 0;
  bool built = false;    // false for the empty maps of frames 0 and 1
  bool exposed = false;  // a demand it used is not settled yet, so only invariants hold
  bool clipped = false;
  bool oversubscribed = false;  // a request was still not met after the fill
  uint32_t unallocated = 0;     // F - e
  uint32_t pass_delay = 0;      // P - F of the pass that built it
  PortConfig config;
  uint32_t quiet = 0;
  std::vector<Grant> grants;  // the selected map, in start order
  std::vector<Burst> bursts;
  std::vector<Grant> full_grants;
  std::vector<Grant> guaranteed_grants;  // the fallback map
  std::vector<int> alloc_terminal;  // terminal of every index, as the pass read it
  std::vector<AllocPass> ids;
  std::vector<uint32_t> scale;  // s of every congestion group
  Selection selection = Selection::Full;
  bool selection_known = true;

  uint32_t words() const { return config.words(); }
  uint32_t words_of(int alloc) const;
  uint32_t data_words_of(int alloc) const;  // less one report word per report_req grant
  std::vector<GrantRecord> records(bool fallback) const;
  void place();
  void choose(Selection chosen);
};

struct TerminalState {
  uint32_t faults = 0;
  Outcome last = Outcome::None;
  bool suppressed = false;
};

struct DemandReport {
  bool reported = false;
  uint32_t report = 0;
  uint64_t frame = 0;      // t
  uint64_t presented = 0;  // cycle
};

// The latest report, and the latest one presented in an earlier frame than it.
struct DemandState : DemandReport {
  DemandReport earlier;
};

struct IrqEvent {
  uint32_t bits;
  uint64_t earliest;
  uint64_t latest;
};

// Grant path of ask_top: passes, map selection, demand and delimiter outcomes.
class GrantModel {
 public:
  GrantModel(const Sizes& sizes, const RegisterModel& registers);

  void reset();

  // EVENTS IN CYCLE ORDER
  void tick(uint64_t cycle);
  void queue_report(int port, int alloc, int tag, uint32_t words, uint64_t cycle);
  void frame_word(int port, const FramerWord& word, uint64_t cycle);
  // Yellow depth Y of a congestion group, as the next pass samples it.
  void set_group_yellow(int group, uint64_t bytes) { group_yellow_[group] = bytes; }
  void delimiter_report(int port, int tag, uint32_t word, uint64_t cycle);
  // An apply at frame start F whose rows hold the pass back to cycle P.
  void apply(uint64_t frame_start, uint64_t pass_start);
  // A terminal row written in cycle W, which clears the row in W + 1.
  void terminal_cleared(int port, int terminal, uint64_t write_cycle);
  void irq_cleared(uint32_t bits, uint64_t cycle);

  // Deadline outcome that a test forces for one port and map frame.
  void expect_selection(int port, uint64_t frame, Selection selection);
  void resolve_selection(int port, uint64_t frame, Selection selection);

  // RESULTS
  const Sizes& sizes() const { return sizes_; }
  const PortMap* map(int port, uint64_t frame) const;
  PortMap* map(int port, uint64_t frame);
  uint32_t budget(int port, int index) const { return budget_[port][index]; }
  uint32_t assured_budget(int port, int index) const { return assured_budget_[port][index]; }
  uint64_t estimate(int port, int index) const { return estimate_[port][index]; }
  bool pending_poll(int port, int index) const { return pending_poll_[port][index]; }
  uint32_t used_words(int port, int index, uint64_t frame) const;
  uint64_t group_yellow(int group) const { return group_yellow_[group]; }
  static uint32_t congestion_scale(uint64_t yellow, uint32_t lower, uint32_t upper);
  // IDs of a port in the serving order of map frame M.
  static std::vector<int> serving_order(uint64_t map_frame, int allocs);
  const TerminalState& terminal(int port, int terminal) const {
    return terminals_[port][terminal];
  }
  uint32_t reports_ignored(int port) const { return ignored_[port]; }

  // Demand row as read in frame K before its deadline, with no report since frame K began.
  bool demand_row(int port, int alloc, uint64_t frame, uint32_t* report, uint32_t* charged,
                  int* tag) const;

  // IRQ_STATUS read in cycle C: bits known set, and bits whose value is known.
  void irq_expected(uint64_t cycle, uint32_t* value, uint32_t* known) const;

  // Outcomes not yet recorded, so a test can avoid reading a terminal row near one.
  bool outcome_due(uint64_t first, uint64_t last) const;

  uint64_t frame_of(uint64_t cycle) const { return cycle / kFrameCycles; }
  // Cycle P in which the pass of a frame starts.
  uint64_t pass_start(uint64_t frame) const;

 private:
  struct PendingOutcome {
    int port;
    uint64_t frame;
    int burst;
    uint64_t cycle;  // T + 5, when the outcome reaches the terminal row
  };
  struct PendingClear {
    int port;
    int terminal;
    uint64_t cycle;  // W + 1
  };
  struct DelimiterSeen {
    uint32_t word;
    uint64_t cycle;
  };

  void run_pass(uint64_t frame, uint64_t cycle);
  PortMap build_map(int port, uint64_t map_frame, uint64_t pass_cycle);
  void select(int port, uint64_t frame, uint64_t cycle);
  void record_outcome(const PendingOutcome& pending);
  void add_irq(uint32_t bits, uint64_t earliest, uint64_t latest);
  uint64_t resolve_tag(int tag, uint64_t cycle) const;
  bool profile_enabled(int port, int alloc) const;
  uint64_t status_demand(int port, int alloc, uint64_t pass_frame, bool* known) const;
  static bool report_fresh(const DemandReport& report, uint64_t pass_frame);
  void update_estimates(int port, uint64_t pass_frame, uint32_t idle_words);

  Sizes sizes_;
  const RegisterModel& registers_;
  std::vector<std::vector<uint32_t>> budget_;
  std::vector<std::vector<uint32_t>> assured_budget_;
  std::vector<std::vector<uint64_t>> estimate_;
  std::vector<std::vector<bool>> pending_poll_;
  std::vector<std::map<uint64_t, std::vector<uint32_t>>> used_;
  std::vector<uint64_t> group_yellow_;
  std::vector<std::vector<TerminalState>> terminals_;
  std::vector<std::vector<DemandState>> demand_;
  std::vector<std::map<uint64_t, PortMap>> maps_;
  std::vector<std::map<uint64_t, Selection>> forced_;
  std::vector<std::map<uint64_t, std::vector<DelimiterSeen>>> delimiters_;
  std::deque<PendingOutcome> outcomes_;
  std::deque<PendingClear> clears_;
  std::map<uint64_t, uint64_t> pass_starts_;  // frame start F to P
  std::vector<uint32_t> ignored_;
  std::vector<IrqEvent> irq_events_;
  std::map<uint32_t, uint64_t> irq_clears_;  // bit to the cycle of its last clear
};

// Grant records that one port offers its framer, map after map. A handover still running at
// the next start is cut: the records it has read are still offered and the rest are dropped.
class HandoverStream {
 public:
  struct Due {
    GrantRecord record;
    uint64_t map_frame = 0;
    uint64_t earliest = 0;  // first cycle in which it may be valid
  };
  struct Cut {
    uint64_t map_frame = 0;
    uint64_t cycle = 0;  // handover start that cut it
    size_t read = 0;     // records read before the cut, all still offered
    size_t length = 0;
  };

  HandoverStream(const GrantModel& grants, const RegisterModel& registers, int port);

  void reset();
  // Every cycle out of reset, after the grant model, before the record of that cycle is taken.
  void tick(uint64_t cycle, bool ready);
  // The record the port must offer next, or null when it owes none.
  const Due* next() const;
  // The framer took the record that next() gave.
  void accept();

  const std::vector<Cut>& cuts() const { return cuts_; }
  // Handover starts at which the records read, or the map itself, are not known.
  uint64_t unsettled() const { return unsettled_; }

 private:
  void start(uint64_t cycle);

  const GrantModel& grants_;
  const RegisterModel& registers_;
  int port_;
  std::deque<Due> read_;    // read and not yet taken, at most kHandoverReadAhead
  std::deque<Due> unread_;  // the rest of the running map
  uint64_t running_ = 0;
  size_t running_length_ = 0;
  uint64_t last_ready_ = 0;  // last cycle with ready high
  std::vector<Cut> cuts_;
  uint64_t unsettled_ = 0;
};

}  // namespace ask
