// Unit testbench for ask_map and ask_dem with a reference model of the grant path.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <iterator>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "Vtb_mapdem.h"
#include "verilated.h"

namespace {

constexpr int kPorts = 4;
constexpr int kAllocs = 512;
constexpr int kTerminals = 128;
constexpr int kGroups = 32;
constexpr int kTableProfile = 6;
constexpr int kTableGroupScale = 7;
constexpr int kTableDemand = 8;
constexpr uint64_t kInitLimit = 8192 + 4096;
constexpr uint64_t kAckLimit = 20000;

// 128-bit table row
struct Row {
  uint64_t lo = 0;
  uint64_t hi = 0;

  void set(int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      uint64_t one = (value >> i) & 1;
      uint64_t& word = bit < 64 ? lo : hi;
      int pos = bit & 63;
      word = (word & ~(uint64_t{1} << pos)) | (one << pos);
    }
  }

  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      uint64_t word = bit < 64 ? lo : hi;
      value |= ((word >> (bit & 63)) & 1) << i;
    }
    return value;
  }

  bool operator==(const Row& other) const { return lo == other.lo && hi == other.hi; }
};

template <std::size_t N>
void set_wide(VlWide<N>& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = uint32_t{1} << (bit & 31);
    if ((value >> i) & 1) {
      wide[bit >> 5] |= mask;
    } else {
      wide[bit >> 5] &= ~mask;
    }
  }
}

template <std::size_t N>
Row get_row(const VlWide<N>& wide) {
  Row row;
  row.lo = uint64_t{wide[0]} | (uint64_t{wide[1]} << 32);
  row.hi = uint64_t{wide[2]} | (uint64_t{wide[3]} << 32);
  return row;
}

void set_bits(uint64_t& word, int lsb, int width, uint64_t value) {
  uint64_t mask = ((width == 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1)) << lsb;
  word = (word & ~mask) | ((value << lsb) & mask);
}

// PROFILE ROW
struct Profile {
  bool enable = false;
  int mode = 0;  // 0 status reporting, 1 traffic monitoring
  int terminal = 0;
  int group = 0;
  int interval_log = 0;
  int phase = 0;
  int weight = 0;
  uint32_t fixed = 0;
  uint32_t assured = 0;
  uint32_t non_assured = 0;
  uint32_t maximum = 0;
  uint32_t monitor_step = 0;

  Row pack() const {
    Row row;
    row.set(0, 16, monitor_step);
    row.set(16, 16, maximum);
    row.set(32, 16, non_assured);
    row.set(48, 22, assured);
    row.set(70, 22, fixed);
    row.set(92, 8, weight);
    row.set(100, 6, phase);
    row.set(106, 3, interval_log);
    row.set(109, 5, group);
    row.set(114, 7, terminal);
    row.set(121, 1, mode);
    row.set(122, 1, enable);
    return row;
  }
};

struct Request {
  uint64_t due = 0;
  int port = 0;
  int alloc = 0;
  bool active = false;
  int terminal = 0;
  bool report_req = false;
  int frames_left = 0;
  uint32_t budget = 0;
  uint32_t assured_budget = 0;
  uint32_t poll = 0;
  uint32_t guaranteed = 0;
  uint32_t non_assured = 0;
  uint32_t best_effort = 0;
  int weight = 0;
  uint32_t maximum = 0;
};

// GROUP SCALING ROW
struct ScaleRow {
  uint32_t lower = 0;
  uint32_t upper = 0;

  Row pack() const {
    Row row;
    row.set(0, 21, lower);
    row.set(21, 21, upper);
    return row;
  }

  // A replayed write carries K, computed by the register block at staging, in bits 74:42.
  // A row that needs no divide carries zero there.
  Row command() const {
    Row row = pack();
    if (upper > lower) row.set(42, 33, (uint64_t{1} << 32) / (upper - lower));
    return row;
  }
};

// Scale of a group from its row and yellow depth, as the interface note defines it.
uint32_t group_scale(const ScaleRow& row, uint32_t yellow) {
  if (row.upper == 0 || yellow <= row.lower) return 65536;
  if (yellow >= row.upper) return 0;
  uint64_t reciprocal = (uint64_t{1} << 32) / (row.upper - row.lower);
  return static_cast<uint32_t>((uint64_t{row.upper - yellow} * reciprocal) >> 16);
}

uint32_t scale_words(uint64_t words, uint32_t scale) {
  return static_cast<uint32_t>((words * scale) >> 16);
}

struct CfgCommand {
  bool write = false;
  int table = 0;
  uint32_t index = 0;
  Row data;
  std::function<void(bool error, const Row& rdata, uint64_t cycle)> done;
};

class Bench {
 public:
  Bench(int argc, char** argv) : context_(new VerilatedContext), top_(nullptr) {
    context_->commandArgs(argc, argv);
    top_.reset(new Vtb_mapdem{context_.get()});
  }

  ~Bench() { top_->final(); }

  // CHECKS
  void check(bool ok, const char* what, uint64_t expected, uint64_t seen) {
    checks_++;
    if (!ok) {
      failures_++;
      if (failures_ <= 40) {
        std::printf("FAIL cycle %llu %s expected %llu seen %llu\n",
                    static_cast<unsigned long long>(cycle_), what,
                    static_cast<unsigned long long>(expected),
                    static_cast<unsigned long long>(seen));
      }
    }
  }

  void check_eq(const char* what, uint64_t expected, uint64_t seen) {
    check(expected == seen, what, expected, seen);
  }

  int finish(const char* name) {
    std::printf("%s: %ld checks, %ld failures\n", name, checks_, failures_);
    if (checks_ == 0) {
      std::printf("FAIL no check was made\n");
      return 1;
    }
    return failures_ == 0 ? 0 : 1;
  }

  // CLOCK
  // Inputs are driven before the low phase, outputs are sampled in it, then the edge.
  void reset() {
    top_->rst_n = 0;
    top_->clk = 0;
    clear_inputs();
    // Suppression rows hold their value between steps and start clear, as after a reset.
    for (int word = 0; word < kPorts * kTerminals / 32; word++) top_->suppressed[word] = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) {
      top_->clk = 1;
      top_->eval();
      top_->clk = 0;
      top_->eval();
    }
    top_->rst_n = 1;
    cycle_ = 0;
  }

  void clear_inputs() {
    top_->frame_start = 0;
    top_->pass_start = 0;
    top_->sweep_valid = 0;
    top_->budget_valid = 0;
    top_->report_valid = 0;
    top_->charge_valid = 0;
    top_->read_valid = 0;
    top_->used_valid = 0;
    top_->tb_demand_valid = 0;
    top_->cfg_valid = 0;
  }

  void step(const std::function<void()>& drive, const std::function<void()>& monitor) {
    clear_inputs();
    drive_timebase();
    drive_cfg();
    if (drive) drive();
    top_->clk = 0;
    top_->eval();
    monitor_cfg();
    if (cycle_hook_) cycle_hook_();
    if (monitor) monitor();
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }

  // TIMEBASE
  void drive_timebase() {
    top_->frame_start = (cycle_ % frame_len_) == 0;
    top_->pass_start = (cycle_ % frame_len_) == pass_delay_;
    top_->frame_number = static_cast<uint32_t>(cycle_ / frame_len_);
  }

  uint64_t frame_of(uint64_t cycle) const { return cycle / frame_len_; }
  uint64_t frame_cycle(uint64_t cycle) const { return cycle % frame_len_; }

  // CONFIGURATION BUS
  // The request is held until an ack and then dropped for one cycle, as the register block does.
  void drive_cfg() {
    if (cfg_gap_) {
      cfg_gap_ = false;
      return;
    }
    if (cfg_queue_.empty()) return;
    const CfgCommand& command = cfg_queue_.front();
    if (!cfg_active_) {
      cfg_active_ = true;
      cfg_start_ = cycle_;
      if (cfg_start_hook_) cfg_start_hook_(command, cycle_);
    }
    top_->cfg_valid = 1;
    top_->cfg_write = command.write;
    top_->cfg_table = command.table;
    top_->cfg_index = command.index;
    for (int i = 0; i < 4; i++) top_->cfg_data[i] = 0;
    set_wide(top_->cfg_data, 0, 64, command.data.lo);
    set_wide(top_->cfg_data, 64, 64, command.data.hi);
  }

  void monitor_cfg() {
    bool map_ack = top_->map_ack;
    bool dem_ack = top_->dem_ack;
    if (!cfg_active_) {
      check(!map_ack && !dem_ack, "ack with no request", 0, map_ack | (dem_ack << 1));
      return;
    }
    const CfgCommand& command = cfg_queue_.front();
    bool map_owner = command.table == kTableProfile || command.table == kTableGroupScale;
    bool dem_owner = command.table == kTableDemand;
    if (map_ack || dem_ack) {
      check(map_ack == map_owner && dem_ack == dem_owner, "ack from the owner only",
            map_owner | (dem_owner << 1), map_ack | (dem_ack << 1));
      bool error = map_ack ? top_->map_error : top_->dem_error;
      Row rdata = map_ack ? get_row(top_->map_rdata) : get_row(top_->dem_rdata);
      CfgCommand finished = command;
      cfg_queue_.pop_front();
      cfg_active_ = false;
      cfg_gap_ = true;
      if (finished.done) finished.done(error, rdata, cycle_);
    } else if (cycle_ - cfg_start_ > kAckLimit) {
      check(false, "table command never acknowledged", 1, 0);
      cfg_queue_.pop_front();
      cfg_active_ = false;
      cfg_gap_ = true;
    }
  }

  bool cfg_idle() const { return cfg_queue_.empty() && !cfg_active_; }

  void wait_cfg_idle() {
    while (!cfg_idle()) step(nullptr, nullptr);
  }

  void wait_init() {
    uint64_t start = cycle_;
    while (!(top_->map_init_done && top_->dem_init_done) && cycle_ - start < kInitLimit) {
      step(nullptr, nullptr);
    }
    check(top_->map_init_done && top_->dem_init_done, "init_done within the clear limit", 1, 0);
  }

  // GROUP SCALING ROWS
  // Each acknowledged write is kept with its ack cycle, so the rows of any frame can be found.
  struct ScaleWrite {
    uint64_t ack = 0;
    int group = 0;
    ScaleRow row;
  };
  std::vector<ScaleWrite> scale_writes_;
  long scale_acks_at_start_ = 0;
  long scale_refused_ = 0;

  void write_scale_row(int group, const ScaleRow& row) {
    CfgCommand command;
    command.write = true;
    command.table = kTableGroupScale;
    command.index = static_cast<uint32_t>(group);
    command.data = row.command();
    // A row whose upper threshold is set but not above the lower one is refused.
    bool refused = row.upper != 0 && row.upper <= row.lower;
    command.done = [this, group, row, refused](bool error, const Row&, uint64_t cycle) {
      check_eq("group scaling write error", refused, error);
      scale_refused_ += refused;
      if (refused) return;
      scale_writes_.push_back({cycle, group, row});
      scale_acks_at_start_ += (frame_cycle(cycle) + frame_len_ - pass_delay_) % frame_len_ <= 1;
    };
    cfg_queue_.push_back(command);
  }

  // Rows acknowledged before the given cycle.
  std::vector<ScaleRow> scale_rows_before(uint64_t cycle) const {
    std::vector<ScaleRow> rows(kGroups);
    for (const ScaleWrite& write : scale_writes_) {
      if (write.ack < cycle) rows[write.group] = write.row;
    }
    return rows;
  }

  // TESTS
  int run_map();
  int run_dem();
  int run_report_age();
  void table_errors();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_mapdem> top_;
  std::mt19937_64 rng_{12345};
  uint64_t cycle_ = 0;
  uint64_t frame_len_ = 400;
  uint64_t pass_delay_ = 0;  // pass start in this frame cycle, after a commit's replay
  long checks_ = 0;
  long failures_ = 0;
  std::deque<CfgCommand> cfg_queue_;
  bool cfg_active_ = false;
  bool cfg_gap_ = false;
  uint64_t cfg_start_ = 0;
  std::function<void(const CfgCommand&, uint64_t)> cfg_start_hook_;
  std::function<void()> cycle_hook_;  // runs in the monitor phase of every cycle

  uint32_t random(uint32_t limit) { return static_cast<uint32_t>(rng_() % limit); }
  bool chance(int percent) { return random(100) < static_cast<uint32_t>(percent); }
};

// TABLE ERRORS AND GROUP SCALING ROWS
void Bench::table_errors() {
  auto expect_error = [this](bool write, int table, uint32_t index, const char* what) {
    CfgCommand command;
    command.write = write;
    command.table = table;
    command.index = index;
    command.done = [this, what](bool error, const Row&, uint64_t) { check_eq(what, 1, error); };
    cfg_queue_.push_back(command);
  };
  expect_error(true, kTableProfile, kPorts * kAllocs, "profile write past the last port");
  expect_error(false, kTableProfile, 0xffff, "profile read past the last port");
  expect_error(true, kTableGroupScale, kGroups, "group scaling write past the last group");
  expect_error(false, kTableGroupScale, 0x100, "group scaling read past the last group");
  expect_error(true, kTableDemand, 5, "demand table is read-only");
  expect_error(false, kTableDemand, kPorts * kAllocs, "demand read past the last port");

  std::vector<Row> rows(kGroups);
  for (int group = 0; group < kGroups; group += 3) {
    ScaleRow row;
    row.lower = random(1u << 20);
    row.upper = chance(20) ? 0 : row.lower + 1 + random(1u << 20);
    rows[group] = row.pack();
    write_scale_row(group, row);
    write_scale_row(group, ScaleRow{row.lower + 5, row.lower + 5});
  }
  for (int group = 0; group < kGroups; group++) {
    CfgCommand command;
    command.table = kTableGroupScale;
    command.index = group;
    Row expected = rows[group];
    command.done = [this, expected](bool error, const Row& rdata, uint64_t) {
      check_eq("group scaling read error", 0, error);
      check_eq("group scaling row low", expected.lo, rdata.lo);
      check_eq("group scaling row high", expected.hi, rdata.hi);
    };
    cfg_queue_.push_back(command);
  }
  wait_cfg_idle();
}

// MAPPER
int Bench::run_map() {
  reset();
  top_->demand_from_tb = 1;
  for (int group = 0; group < kGroups; group++) set_wide(top_->group_yellow, group * 21, 21, 0);
  wait_init();
  table_errors();

  std::vector<std::vector<Profile>> profiles(kPorts, std::vector<Profile>(kAllocs));
  std::vector<std::vector<uint32_t>> budgets(kPorts, std::vector<uint32_t>(kAllocs, 0));
  std::vector<std::vector<uint32_t>> assured_budgets(kPorts, std::vector<uint32_t>(kAllocs, 0));
  std::vector<std::vector<bool>> pending_polls(kPorts, std::vector<bool>(kAllocs, false));
  std::vector<std::vector<bool>> suppressed(kPorts, std::vector<bool>(kTerminals, false));
  std::vector<std::vector<bool>> pass_suppressed = suppressed;  // as the last pass start took it

  auto drive_suppressed = [this, &suppressed]() {
    for (int port = 0; port < kPorts; port++) {
      for (int terminal = 0; terminal < kTerminals; terminal++) {
        set_wide(top_->suppressed, port * kTerminals + terminal, 1, suppressed[port][terminal]);
      }
    }
  };

  // IDS UNDER TEST
  // Every interval log from 0 to 7 is used; 7 is served as 64 frames.
  std::vector<std::pair<int, int>> ids;
  for (int port = 0; port < kPorts; port++) {
    std::vector<int> allocs = {0, kAllocs - 1};
    while (allocs.size() < 40) {
      int alloc = static_cast<int>(random(kAllocs));
      bool seen = false;
      for (int other : allocs) seen |= other == alloc;
      if (!seen) allocs.push_back(alloc);
    }
    for (int alloc : allocs) ids.push_back({port, alloc});
  }
  std::sort(ids.begin(), ids.end());

  auto random_profile = [this](int index) {
    Profile profile;
    profile.enable = !chance(10);
    profile.mode = chance(30) ? 1 : 0;
    profile.terminal = static_cast<int>(random(kTerminals));
    profile.group = static_cast<int>(random(kGroups));
    profile.interval_log = index % 8;
    profile.phase = static_cast<int>(random(64));
    profile.weight = static_cast<int>(random(256));
    profile.fixed = chance(5) ? (1u << 22) - 2 : random(5000);
    profile.assured = chance(10) ? random(1u << 22) : random(8000);
    profile.non_assured = chance(20) ? random(1u << 16) : random(6000);
    profile.maximum = chance(30) ? random(1u << 16) : 4000 + random(30000);
    profile.monitor_step = chance(10) ? 0xffff - random(4) : random(3000);
    return profile;
  };

  auto write_profile = [this, &profiles](int port, int alloc, const Profile& profile) {
    CfgCommand command;
    command.write = true;
    command.table = kTableProfile;
    command.index = static_cast<uint32_t>(512 * port + alloc);
    command.data = profile.pack();
    command.done = [this, &profiles, port, alloc, profile](bool error, const Row&, uint64_t) {
      check_eq("profile write error", 0, error);
      profiles[port][alloc] = profile;
    };
    cfg_queue_.push_back(command);
  };

  auto read_profile = [this, &profiles](int port, int alloc) {
    CfgCommand command;
    command.table = kTableProfile;
    command.index = static_cast<uint32_t>(512 * port + alloc);
    command.done = [this, &profiles, port, alloc](bool error, const Row& rdata, uint64_t) {
      Row expected = profiles[port][alloc].pack();
      check_eq("profile read error", 0, error);
      check_eq("profile row low", expected.lo, rdata.lo);
      check_eq("profile row high", expected.hi, rdata.hi);
    };
    cfg_queue_.push_back(command);
  };

  for (std::size_t i = 0; i < ids.size(); i++) {
    write_profile(ids[i].first, ids[i].second, random_profile(static_cast<int>(i)));
  }
  wait_cfg_idle();
  for (auto [port, alloc] : ids) read_profile(port, alloc);
  wait_cfg_idle();

  // YELLOW DEPTHS AND SCALES
  // Depths move every few cycles. The scales of each frame come from the rows acknowledged
  // before its pass start and the depths driven in its first cycle.
  std::vector<uint32_t> yellow(kGroups, 0);
  std::vector<uint32_t> yellow_at_start(kGroups, 0);
  std::map<uint64_t, std::vector<uint32_t>> frame_scales;
  long scale_full = 0;
  long scale_zero = 0;
  long scale_between = 0;
  long scale_off = 0;
  long scale_span_one = 0;  // span 1, where no depth lies between the thresholds
  long scale_span_two = 0;  // span 2 with the depth between, half scale
  long scale_span_large = 0;  // span of 2^20 or more with the depth between

  auto drive_yellow = [this, &yellow]() {
    for (int group = 0; group < kGroups; group++) {
      set_wide(top_->group_yellow, group * 21, 21, yellow[group]);
    }
  };

  auto move_yellow = [this, &yellow]() {
    const std::vector<ScaleRow> rows = scale_rows_before(cycle_ + 1);
    for (int group = 0; group < kGroups; group++) {
      if (!chance(20)) continue;
      const ScaleRow& row = rows[group];
      uint32_t pick = random(6);
      if (pick == 0) {
        yellow[group] = row.lower;
      } else if (pick == 1) {
        yellow[group] = row.upper;
      } else if (pick == 2 && row.upper > row.lower + 1) {
        yellow[group] = row.lower + 1 + random(row.upper - row.lower - 1);
      } else if (pick == 3 && row.upper > 0) {
        yellow[group] = row.upper - 1;
      } else {
        yellow[group] = random(1u << 21);
      }
    }
  };

  // The scale model runs in the monitor phase of every pass start.
  auto sample_scales = [&]() {
    if (frame_cycle(cycle_) == 0) yellow_at_start = yellow;
    if (frame_cycle(cycle_) != pass_delay_) return;
    const std::vector<ScaleRow> rows = scale_rows_before(cycle_);
    std::vector<uint32_t> scales(kGroups);
    for (int group = 0; group < kGroups; group++) {
      scales[group] = group_scale(rows[group], yellow_at_start[group]);
      scale_off += rows[group].upper == 0;
      scale_full += scales[group] == 65536;
      scale_zero += scales[group] == 0;
      scale_between += scales[group] > 0 && scales[group] < 65536;
      uint32_t span = rows[group].upper > rows[group].lower ? rows[group].upper - rows[group].lower : 0;
      bool between = yellow_at_start[group] > rows[group].lower &&
                     yellow_at_start[group] < rows[group].upper;
      scale_span_one += span == 1;
      scale_span_two += span == 2 && between;
      scale_span_large += span >= (1u << 20) && between;
    }
    frame_scales[frame_of(cycle_)] = scales;
  };

  // A pass takes the suppression rows as they are driven in its start cycle.
  auto sample_suppression = [&]() {
    if (frame_cycle(cycle_) == pass_delay_) pass_suppressed = suppressed;
  };
  auto sample_pass_start = [&]() {
    sample_scales();
    sample_suppression();
  };

  // Rows for the divider at span 1, 2 and large spans, and scaling off.
  auto special_rows = [this](int round) {
    std::vector<std::pair<int, ScaleRow>> rows;
    rows.push_back({1, ScaleRow{1000, 1001}});
    rows.push_back({2, ScaleRow{5000, 5002}});
    rows.push_back({4, ScaleRow{0, (1u << 21) - 1}});
    rows.push_back({5, ScaleRow{7, (1u << 21) - 1}});
    rows.push_back({7, ScaleRow{300000, 0}});
    rows.push_back({8, ScaleRow{60000, 50000}});
    rows.push_back({10, ScaleRow{0, 1}});
    rows.push_back({11, ScaleRow{1u << 20, (1u << 20) + 3}});
    for (int group = 12; group < kGroups; group += 2) {
      uint32_t lower = random(1u << 20);
      uint32_t span = (round + group) % 3 == 0 ? 1 + random(64) : 1 + random(1u << 20);
      rows.push_back({group, ScaleRow{lower, lower + span}});
    }
    return rows;
  };
  cycle_hook_ = sample_pass_start;
  for (auto [group, row] : special_rows(0)) write_scale_row(group, row);
  wait_cfg_idle();

  // DEMAND CHOICE
  // Demand lands on and around each budget edge, as well as at random and at the top.
  auto pick_demand = [this](const Request& request, const Profile& profile) -> uint32_t {
    uint64_t fixed = request.budget;
    uint64_t assured = request.assured_budget;
    uint64_t edges[] = {0, fixed, fixed + assured, fixed + assured + profile.non_assured,
                        fixed + assured + profile.non_assured + profile.maximum};
    uint32_t pick = random(10);
    if (pick < 5) {
      int64_t value = static_cast<int64_t>(edges[random(5)]) + static_cast<int64_t>(random(7)) - 3;
      return static_cast<uint32_t>(std::max<int64_t>(0, value));
    }
    if (pick == 5) return 0xffffffffu - random(3);
    if (pick == 6) return static_cast<uint32_t>(rng_());
    return random(90000);
  };

  // FRAMES
  std::deque<Request> expected;
  std::deque<std::pair<uint64_t, uint32_t>> demands;  // cycle, demand for the mapper
  std::deque<std::pair<uint64_t, Request>> budget_writes;  // cycle, request it answers
  long sweeps = 0;
  long polls = 0;
  long probes = 0;
  long pending_offered = 0;  // a poll asked for again after pos = 0
  long pending_dropped = 0;  // a pending poll cleared because the ID did not take part
  long polls_missed = 0;
  long probes_scaled_zero = 0;  // probe words beyond the budgets in a group at scale 0
  long probes_scaled_between = 0;
  long clipped = 0;
  long opened = 0;
  long suppressed_seen = 0;
  long suppression_changed = 0;  // the row differs from its pass start copy
  long assured_granted = 0;
  long assured_carried = 0;
  long non_assured_scaled = 0;
  long best_effort_seen = 0;
  long best_effort_capped = 0;
  uint64_t first_frame = 1000;
  int frames = 140;

  auto model_request = [&](int port, int alloc, uint64_t map_frame, uint32_t demand,
                           uint32_t scale) {
    const Profile& profile = profiles[port][alloc];
    int interval_log = profile.interval_log > 6 ? 6 : profile.interval_log;
    int64_t interval = int64_t{1} << interval_log;
    int64_t pos = ((static_cast<int64_t>(map_frame) - profile.phase) % interval + interval) %
                  interval;
    Request request;
    request.port = port;
    request.alloc = alloc;
    request.budget = pos == 0 ? profile.fixed : budgets[port][alloc];
    request.assured_budget = pos == 0 ? profile.assured : assured_budgets[port][alloc];
    // The copy is read two cycles after the sweep, so a sweep in the cycle before a pass start
    // already sees the copy of that pass.
    bool copy_next = frame_cycle(cycle_ + 1) == pass_delay_;
    bool is_suppressed = (copy_next ? suppressed : pass_suppressed)[port][profile.terminal];
    suppression_changed += profile.enable && is_suppressed != suppressed[port][profile.terminal];
    request.active = profile.enable && !is_suppressed;
    bool pending = pending_polls[port][alloc];
    bool poll_due = profile.mode == 0 && (pos == 0 || pending);
    request.report_req = request.active && poll_due;
    request.frames_left = static_cast<int>(interval - pos);
    request.terminal = profile.terminal;
    request.weight = profile.weight;
    request.maximum = profile.maximum;
    if (request.active) {
      uint64_t poll = poll_due ? 1 : 0;
      uint64_t probe = profile.mode == 1 && pos == 0 ? profile.monitor_step : 0;
      uint64_t probed_demand = uint64_t{demand} + probe;
      uint64_t fixed = request.budget;
      uint64_t assured = request.assured_budget;
      uint64_t left = probed_demand > fixed ? probed_demand - fixed : 0;
      uint64_t assured_words = std::min<uint64_t>(assured, left);
      uint64_t guaranteed = poll + fixed + assured_words;
      uint64_t non_assured = std::min<uint64_t>(profile.non_assured, left - assured_words);
      uint64_t scaled_non_assured = scale_words(non_assured, scale);
      int64_t room = static_cast<int64_t>(profile.maximum) - static_cast<int64_t>(guaranteed) -
                     static_cast<int64_t>(scaled_non_assured);
      uint64_t room_words = room > 0 ? static_cast<uint64_t>(room) : 0;
      uint64_t best_effort =
          scale_words(std::min<uint64_t>(room_words, left - assured_words - non_assured), scale);
      request.poll = static_cast<uint32_t>(poll);
      request.guaranteed = static_cast<uint32_t>(guaranteed);
      request.non_assured = static_cast<uint32_t>(scaled_non_assured);
      request.best_effort = static_cast<uint32_t>(best_effort);
      probes += probe > 0;
      bool probe_beyond = probe > 0 && probed_demand > fixed + assured &&
                          demand < fixed + assured + profile.non_assured;
      probes_scaled_zero += probe_beyond && scale == 0;
      probes_scaled_between += probe_beyond && scale > 0 && scale < 65536;
      pending_offered += poll > 0 && pos != 0;
      assured_granted += assured_words > 0;
      assured_carried += assured_words > 0 && pos != 0;
      non_assured_scaled += scaled_non_assured > 0 && scale > 0 && scale < 65536;
      best_effort_seen += best_effort > 0;
      best_effort_capped += best_effort > 0 && room_words < left - assured_words - non_assured;
    }
    pending_dropped += !request.active && pending && demand != 0;
    opened += pos == 0;
    polls += request.report_req;
    suppressed_seen += profile.enable && is_suppressed;
    return request;
  };

  auto check_request = [this](const Request& want) {
    check_eq("request active", want.active, top_->request_active);
    check_eq("request report_req", want.report_req, top_->request_report_req);
    check_eq("request budget", want.budget, top_->request_budget);
    check_eq("request assured budget", want.assured_budget, top_->request_assured_budget);
    check_eq("request poll", want.poll, top_->request_poll);
    check_eq("request guaranteed", want.guaranteed, top_->request_guaranteed);
    check_eq("request non_assured", want.non_assured, top_->request_non_assured);
    check_eq("request best_effort", want.best_effort, top_->request_best_effort);
    check_eq("request frames_left", static_cast<uint64_t>(want.frames_left),
             top_->request_frames_left);
    check_eq("request terminal", static_cast<uint64_t>(want.terminal), top_->request_terminal);
    check_eq("request weight", static_cast<uint64_t>(want.weight), top_->request_weight);
    check_eq("request maximum", want.maximum, top_->request_maximum);
  };

  // SUPPRESSION CHANGING MID-SWEEP
  // Eight IDs on one terminal of port 1 and two on the same terminal of port 2 are swept in
  // every pass while the port 1 row changes at set cycles of the pass. A pass answers from the
  // rows of its start cycle, so a change in that cycle counts and one a cycle later does not.
  const int kChangingPort = 1;
  const int kSteadyPort = 2;
  const int kDirectedTerminal = 77;
  const uint64_t kNoChange = ~uint64_t{0};
  long failures_before_directed = failures_;
  long directed_answers = 0;
  long directed_served = 0;
  long directed_changed = 0;  // answers read after the row had changed in the pass
  std::vector<std::pair<int, int>> directed;
  for (int port : {kChangingPort, kSteadyPort}) {
    std::size_t wanted = directed.size() + (port == kChangingPort ? 8 : 2);
    for (int alloc = 1; directed.size() < wanted; alloc++) {
      if (!std::binary_search(ids.begin(), ids.end(), std::make_pair(port, alloc))) {
        directed.push_back({port, alloc});
      }
    }
  }
  // Port 2's IDs sit among port 1's, so the port select is exercised mid-sweep too.
  std::rotate(directed.begin() + 4, directed.begin() + 8, directed.begin() + 9);
  for (auto [port, alloc] : directed) {
    Profile profile;
    profile.enable = true;
    profile.terminal = kDirectedTerminal;
    profile.weight = 1;
    profile.fixed = 10;
    profile.assured = 5;
    profile.maximum = 100;
    write_profile(port, alloc, profile);
  }
  wait_cfg_idle();

  auto drive_row = [&](int port, bool value) {
    suppressed[port][kDirectedTerminal] = value;
    set_wide(top_->suppressed, port * kTerminals + kDirectedTerminal, 1, value);
  };
  drive_row(kChangingPort, false);
  drive_row(kSteadyPort, false);

  auto directed_pass = [&](uint64_t change_offset, bool value, bool served) {
    while (frame_cycle(cycle_) != pass_delay_) step(nullptr, nullptr);
    uint64_t start = cycle_;
    uint64_t map_frame = frame_of(cycle_);
    std::deque<Request> answers;
    std::deque<std::pair<uint64_t, uint32_t>> demand_due;
    std::size_t next = 0;
    while (next < directed.size() || !answers.empty()) {
      if (cycle_ - start == change_offset) drive_row(kChangingPort, value);
      bool sweep_now = cycle_ - start >= 2 && next < directed.size();
      int port = sweep_now ? directed[next].first : 0;
      int alloc = sweep_now ? directed[next].second : 0;
      step(
          [&]() {
            if (sweep_now) {
              top_->sweep_valid = 1;
              top_->sweep_port = port;
              top_->sweep_alloc = alloc;
              top_->sweep_frame = static_cast<uint32_t>(map_frame);
            }
            if (!demand_due.empty() && demand_due.front().first == cycle_) {
              top_->tb_demand_valid = 1;
              top_->tb_demand = demand_due.front().second;
              demand_due.pop_front();
            }
          },
          [&]() {
            if (sweep_now) {
              uint32_t scale = frame_scales[frame_of(cycle_)][0];
              Request request = model_request(port, alloc, map_frame, 12, scale);
              request.due = cycle_ + 4;
              answers.push_back(request);
              demand_due.push_back({cycle_ + 2, 12});
              directed_changed += suppressed[port][kDirectedTerminal] !=
                                  pass_suppressed[port][kDirectedTerminal];
              next++;
            }
            bool due = !answers.empty() && answers.front().due == cycle_;
            check_eq("directed request valid", due, top_->request_valid);
            if (due) {
              const Request& want = answers.front();
              check_request(want);
              check_eq("directed ID served as at the pass start",
                       want.port == kSteadyPort || served, top_->request_active);
              directed_answers++;
              directed_served += top_->request_active;
              answers.pop_front();
            }
          });
    }
  };
  directed_pass(6, true, true);
  directed_pass(6, false, false);
  directed_pass(0, true, false);
  directed_pass(1, false, false);
  directed_pass(kNoChange, false, true);
  std::printf("map: suppression changing mid-sweep: %ld answers, %ld served, %ld read after "
              "the row changed, %ld failures\n",
              directed_answers, directed_served, directed_changed,
              failures_ - failures_before_directed);
  suppression_changed = 0;  // counted again over the random frames

  drive_yellow();
  cycle_hook_ = sample_pass_start;
  for (int frame = 0; frame < frames; frame++) {
    uint64_t map_frame = first_frame + static_cast<uint64_t>(frame);

    // Suppression changes while the pipeline is empty and counts from the next pass start,
    // which may fall inside this sweep.
    for (int port = 0; port < kPorts; port++) {
      for (int terminal = 0; terminal < kTerminals; terminal++) {
        if (chance(3)) suppressed[port][terminal] = !suppressed[port][terminal];
      }
    }
    drive_suppressed();

    // Table commands land in the middle of the sweep. Profile commands wait for idle cycles,
    // and group scaling rows change while frames start.
    if (frame % 7 == 3) {
      auto [port, alloc] = ids[random(static_cast<uint32_t>(ids.size()))];
      Profile profile = profiles[port][alloc];
      profile.fixed = random(5000);
      profile.assured = random(3000);
      profile.enable = true;
      write_profile(port, alloc, profile);
    }
    for (int i = 0; i < 2; i++) {
      auto [port, alloc] = ids[random(static_cast<uint32_t>(ids.size()))];
      read_profile(port, alloc);
    }
    if (frame % 5 == 1) {
      for (auto [group, row] : special_rows(frame)) {
        if (chance(30)) write_scale_row(group, row);
      }
    }

    std::size_t next = 0;
    while (next < ids.size() || !expected.empty() || !budget_writes.empty() || !cfg_idle()) {
      // No sweep in the first two cycles of a pass, as the engine never sweeps there.
      bool sweep_now = next < ids.size() && !chance(10) && frame_cycle(cycle_) >= pass_delay_ + 2;
      int sweep_port = sweep_now ? ids[next].first : 0;
      int sweep_alloc = sweep_now ? ids[next].second : 0;
      bool budget_now = !budget_writes.empty() && budget_writes.front().first <= cycle_;
      Request budget_request = budget_now ? budget_writes.front().second : Request{};
      if (budget_now && sweep_now && budget_request.port == sweep_port &&
          budget_request.alloc == sweep_alloc) {
        budget_now = false;
      }
      if (chance(5)) move_yellow();

      // A row written one cycle before a pass starts, or in its first cycle, is acknowledged
      // in the pass's first or second cycle, and must wait for the next pass.
      uint64_t before_start = (frame_len_ + pass_delay_ - frame_cycle(cycle_)) % frame_len_;
      if (cfg_idle() && frame % 2 == 0 && (before_start == 1 || before_start == 0)) {
        ScaleRow row;
        row.lower = random(1u << 18);
        row.upper = row.lower + 1 + random(1u << 18);
        write_scale_row(static_cast<int>(random(kGroups)), row);
      }
      step(
          [&]() {
            drive_yellow();
            if (sweep_now) {
              top_->sweep_valid = 1;
              top_->sweep_port = sweep_port;
              top_->sweep_alloc = sweep_alloc;
              top_->sweep_frame = static_cast<uint32_t>(map_frame);
            }
            if (!demands.empty() && demands.front().first == cycle_) {
              top_->tb_demand_valid = 1;
              top_->tb_demand = demands.front().second;
              demands.pop_front();
            }
            if (budget_now) {
              // The engine grants all of G or a clipped part, split as poll, fixed, assured.
              uint32_t granted = budget_request.guaranteed;
              if (budget_request.active && chance(40)) {
                granted = chance(30) ? 0 : random(budget_request.guaranteed + 1);
                clipped += granted < budget_request.guaranteed;
              }
              bool poll_missed = granted < budget_request.poll;
              polls_missed += poll_missed;
              uint32_t poll_words = std::min(granted, budget_request.poll);
              uint32_t fixed_words = std::min(granted - poll_words, budget_request.budget);
              uint32_t assured_words = granted - poll_words - fixed_words;
              uint32_t remaining = budget_request.budget - fixed_words;
              uint32_t assured_remaining = budget_request.assured_budget - assured_words;
              top_->budget_valid = 1;
              top_->budget_port = budget_request.port;
              top_->budget_alloc = budget_request.alloc;
              top_->budget_remaining = remaining;
              top_->budget_assured_remaining = assured_remaining;
              top_->budget_poll_missed = poll_missed;
              pending_polls[budget_request.port][budget_request.alloc] = poll_missed;
              budgets[budget_request.port][budget_request.alloc] = remaining;
              assured_budgets[budget_request.port][budget_request.alloc] = assured_remaining;
              budget_writes.pop_front();
            }
          },
          [&]() {
            if (sweep_now) {
              const Profile& profile = profiles[sweep_port][sweep_alloc];
              uint32_t scale = frame_scales[frame_of(cycle_)][profile.group];
              Request opened_budgets = model_request(sweep_port, sweep_alloc, map_frame, 0, scale);
              uint32_t demand = pick_demand(opened_budgets, profile);
              Request request = model_request(sweep_port, sweep_alloc, map_frame, demand, scale);
              request.due = cycle_ + 4;
              expected.push_back(request);
              demands.push_back({cycle_ + 2, demand});
              sweeps++;
              next++;
            }
            bool valid = top_->request_valid;
            bool due = !expected.empty() && expected.front().due == cycle_;
            check_eq("request valid", due, valid);
            if (due && valid) {
              const Request& want = expected.front();
              check_request(want);
              budget_writes.push_back({cycle_ + 1 + random(8), want});
            }
            if (due) expected.pop_front();
            check_eq("demand read with the sweep", sweep_now, top_->map_read_valid);
          });
    }
    for (int i = 0; i < 6; i++) step(nullptr, nullptr);
  }

  // RESET IN MID-TRAFFIC
  // A sweep and a profile write are in flight when reset is asserted. From here the mapper
  // takes its demand from the tracker, which answers zero.
  top_->demand_from_tb = 0;
  write_profile(ids[0].first, ids[0].second, random_profile(3));
  while (frame_cycle(cycle_) < pass_delay_ + 2 || frame_cycle(cycle_) > frame_len_ - 4) {
    step(nullptr, nullptr);
  }
  for (int i = 0; i < 3; i++) {
    step([&]() {
      top_->sweep_valid = 1;
      top_->sweep_port = ids[i].first;
      top_->sweep_alloc = ids[i].second;
    }, nullptr);
  }
  cycle_hook_ = nullptr;
  reset();
  cfg_queue_.clear();
  cfg_active_ = false;
  cfg_gap_ = false;
  scale_writes_.clear();
  for (auto& row : profiles) std::fill(row.begin(), row.end(), Profile{});
  for (auto& row : budgets) std::fill(row.begin(), row.end(), 0u);
  for (auto& row : assured_budgets) std::fill(row.begin(), row.end(), 0u);
  for (auto& row : pending_polls) std::fill(row.begin(), row.end(), false);
  for (auto& row : suppressed) std::fill(row.begin(), row.end(), false);
  for (auto& row : pass_suppressed) std::fill(row.begin(), row.end(), false);
  cycle_hook_ = sample_suppression;

  // Sweeps from the first cycle the engine may sweep after reset, before the clear, answer
  // with an empty request.
  step(nullptr, nullptr);
  step(nullptr, nullptr);
  for (int i = 0; i < 12; i++) {
    bool sweep_now = i < 6;
    step([&]() {
      if (sweep_now) {
        top_->sweep_valid = 1;
        top_->sweep_port = ids[i].first;
        top_->sweep_alloc = ids[i].second;
      }
    }, [&]() {
      bool due = i >= 4 && i < 10;
      check_eq("request valid after reset", due, top_->request_valid);
      if (due) {
        check_eq("empty request active", 0, top_->request_active);
        check_eq("empty request budget", 0, top_->request_budget);
        check_eq("empty request assured budget", 0, top_->request_assured_budget);
        check_eq("empty request guaranteed", 0, top_->request_guaranteed);
        check_eq("empty request frames_left", 0, top_->request_frames_left);
        check_eq("empty request terminal", 0, top_->request_terminal);
      }
    });
  }
  wait_init();
  for (int i = 0; i < 8; i++) read_profile(ids[i].first, ids[i].second);
  wait_cfg_idle();
  for (std::size_t i = 0; i < ids.size(); i++) {
    while (frame_cycle(cycle_) < pass_delay_ + 2 || frame_cycle(cycle_) > frame_len_ - 6) {
      step(nullptr, nullptr);
    }
    Request want = model_request(ids[i].first, ids[i].second, 77, 0, 65536);
    step([&]() {
      top_->sweep_valid = 1;
      top_->sweep_port = ids[i].first;
      top_->sweep_alloc = ids[i].second;
      top_->sweep_frame = 77;
    }, nullptr);
    for (int wait = 0; wait < 3; wait++) step(nullptr, nullptr);
    step(nullptr, [&]() {
      check_eq("cleared request valid", 1, top_->request_valid);
      check_eq("cleared request active", want.active, top_->request_active);
      check_eq("cleared request budget", want.budget, top_->request_budget);
      check_eq("cleared request assured budget", want.assured_budget,
               top_->request_assured_budget);
      check_eq("cleared request frames_left", static_cast<uint64_t>(want.frames_left),
               top_->request_frames_left);
    });
  }

  std::printf("map: %ld sweeps, %ld interval starts, %ld polls, %ld monitoring probes, "
              "%ld clipped grants, %ld suppressed (%ld changed since the pass start), "
              "%ld with assured words (%ld carried over), "
              "%ld scaled non-assured, %ld best effort (%ld held to the maximum)\n",
              sweeps, opened, polls, probes, clipped, suppressed_seen, suppression_changed,
              assured_granted,
              assured_carried, non_assured_scaled, best_effort_seen, best_effort_capped);
  std::printf("map: %ld polls missed, %ld pending polls asked for again, %ld dropped while "
              "not taking part; probes beyond the budgets at scale 0: %ld, between: %ld\n",
              polls_missed, pending_offered, pending_dropped, probes_scaled_zero,
              probes_scaled_between);
  std::printf("map: group scales per frame: %ld off, %ld full, %ld zero, %ld between; "
              "%ld rows acknowledged in a pass's first two cycles\n",
              scale_off, scale_full, scale_zero, scale_between, scale_acks_at_start_);
  std::printf("map: %ld group scaling rows refused; spans of 1: %ld, of 2 with the depth "
              "between: %ld, of 2^20 or more with the depth between: %ld\n",
              scale_refused_, scale_span_one, scale_span_two, scale_span_large);
  check(polls > 0 && probes > 0 && clipped > 0 && suppressed_seen > 0 &&
            suppression_changed > 0 && opened > 0 &&
            assured_carried > 0 && non_assured_scaled > 0 && best_effort_capped > 0 &&
            scale_off > 0 && scale_zero > 0 && scale_between > 0 && scale_acks_at_start_ > 0 &&
            scale_refused_ > 0 && scale_span_one > 0 && scale_span_two > 0 &&
            scale_span_large > 0 && polls_missed > 0 && pending_offered > 0 &&
            pending_dropped > 0 && probes_scaled_zero > 0 && probes_scaled_between > 0,
        "cases covered", 1, 0);
  return finish("unit-mapdem map");
}

// DEMAND TRACKER
struct Report {
  uint64_t words = 0;
  uint64_t send_frame = 0;
  uint64_t arrival_frame = 0;
  int tag = 0;
};

// Reports age in epochs of 1,024 frames and count up to the end of the epoch after arrival.
constexpr uint64_t kEpochFrames = 1024;

struct DemandModel {
  bool enable = false;
  bool monitor = false;
  bool settling = false;  // a profile write is in flight
  uint32_t monitor_step = 0;
  std::vector<Report> reports;
  std::map<uint64_t, uint64_t> charges;  // map frame to words
  std::map<uint64_t, uint64_t> charged_through;  // map frame to all words up to it
  std::map<uint64_t, uint64_t> used;  // frame to used words
  uint64_t estimate = 0;
  uint64_t last_pass_frame = ~uint64_t{0};

  void charge(uint64_t map_frame, uint64_t words) {
    charges[map_frame] += words;
    if (!charged_through.empty() && charged_through.rbegin()->first > map_frame) {
      uint64_t total = 0;
      charged_through.clear();
      for (auto [frame, charged] : charges) charged_through[frame] = total += charged;
      return;
    }
    uint64_t before = charged_through.empty() ? 0 : charged_through.rbegin()->second;
    charged_through[map_frame] = before + words;
  }

  uint64_t charged_up_to(uint64_t map_frame) const {
    auto after = charged_through.upper_bound(map_frame);
    return after == charged_through.begin() ? 0 : std::prev(after)->second;
  }

  // The pass of frame N moves the estimate on from frame N - 2.
  enum class Update { kUnchanged, kGrown, kCollapsed };
  Update update_estimate(uint64_t frame, uint64_t idle_words) {
    if (frame < 2) return Update::kUnchanged;
    auto charged = charges.find(frame - 2);
    uint64_t granted = charged == charges.end() ? 0 : charged->second;
    auto found = used.find(frame - 2);
    uint64_t used_words = found == used.end() ? 0 : found->second;
    if (granted == 0) return Update::kUnchanged;
    if (used_words > 0 && used_words + idle_words >= granted) {
      estimate = std::min<uint64_t>(estimate + monitor_step, 0xffffffffu);
      return Update::kGrown;
    }
    estimate = used_words;
    return Update::kCollapsed;
  }

  // Last report presented before frame N, the words charged for t + 1 to N + 1, and whether
  // the report has not aged out.
  void usable(uint64_t frame, uint64_t& words, uint64_t& since, int& tag, bool& fresh) const {
    const Report* last = nullptr;
    for (auto report = reports.rbegin(); report != reports.rend(); ++report) {
      if (report->arrival_frame < frame) {
        last = &*report;
        break;
      }
    }
    words = last ? last->words : 0;
    tag = last ? last->tag : 0;
    fresh = last && frame / kEpochFrames <= last->arrival_frame / kEpochFrames + 1;
    uint64_t from = last ? charged_up_to(last->send_frame) : 0;
    since = charged_up_to(frame + 1) - from;
  }

  // Demand of a status-reporting ID for the pass of frame N.
  uint64_t demand(uint64_t frame) const {
    uint64_t words;
    uint64_t since;
    int tag;
    bool fresh;
    usable(frame, words, since, tag, fresh);
    return fresh && since <= words ? words - since : 0;
  }
};

int Bench::run_dem() {
  frame_len_ = 400;
  const uint64_t deadline = 250;
  reset();
  top_->demand_from_tb = 0;
  wait_init();
  table_errors();

  std::vector<std::vector<DemandModel>> model(kPorts, std::vector<DemandModel>(kAllocs));
  std::vector<std::vector<int>> enabled(kPorts);
  std::vector<std::vector<int>> disabled(kPorts);
  for (int port = 0; port < kPorts; port++) {
    std::vector<int> allocs = {0, kAllocs - 1};
    while (allocs.size() < 30) {
      int alloc = static_cast<int>(random(kAllocs));
      bool seen = false;
      for (int other : allocs) seen |= other == alloc;
      if (!seen) allocs.push_back(alloc);
    }
    for (std::size_t i = 0; i < allocs.size(); i++) {
      (i < 24 ? enabled[port] : disabled[port]).push_back(allocs[i]);
    }
  }

  // Enable and mode take effect in the tracker when the profile write first appears on the bus.
  cfg_start_hook_ = [&model](const CfgCommand& command, uint64_t) {
    if (command.write && command.table == kTableProfile) {
      int port = static_cast<int>(command.index / 512);
      int alloc = static_cast<int>(command.index % 512);
      model[port][alloc].settling = true;
    }
  };
  auto write_profile = [this, &model](int port, int alloc, bool enable, int mode) {
    Profile profile;
    profile.enable = enable;
    profile.mode = mode;
    profile.terminal = static_cast<int>(random(kTerminals));
    profile.fixed = random(100);
    profile.monitor_step = chance(5) ? 0xffff : random(2000);
    uint32_t step = profile.monitor_step;
    CfgCommand command;
    command.write = true;
    command.table = kTableProfile;
    command.index = static_cast<uint32_t>(512 * port + alloc);
    command.data = profile.pack();
    command.done = [&model, port, alloc, enable, mode, step](bool, const Row&, uint64_t) {
      model[port][alloc].enable = enable;
      model[port][alloc].monitor = mode == 1;
      model[port][alloc].monitor_step = step;
      model[port][alloc].settling = false;
    };
    cfg_queue_.push_back(command);
  };
  for (int port = 0; port < kPorts; port++) {
    for (int alloc : enabled[port]) write_profile(port, alloc, true, chance(40) ? 1 : 0);
  }
  wait_cfg_idle();

  std::deque<std::tuple<uint64_t, uint64_t, int, int>> reads;  // due, value, port, alloc
  std::vector<std::deque<std::pair<uint64_t, bool>>> ignored(kPorts);  // due, ignored
  std::vector<std::deque<int>> charge_queue(kPorts);
  std::vector<std::vector<int>> boundary_ids(kPorts);  // reported around the last frame start
  uint64_t charge_frame = 0;
  long report_count = 0;
  long ignored_count = 0;
  long boundary_reports = 0;
  long same_cycle_reads = 0;
  long late_reports = 0;
  long nonzero_reads = 0;
  long clamped_reads = 0;
  long table_reads = 0;
  long used_events = 0;
  long used_dropped = 0;
  long used_at_frame_start = 0;  // pulsed at frame start, naming two frames back
  long estimate_unchanged = 0;
  long estimate_grown = 0;
  long estimate_collapsed = 0;
  long estimate_resumed = 0;  // grew from zero after an idle probe
  long estimate_probed_idle = 0;  // granted, used nothing, fell to zero
  long forwarded_reads = 0;
  const uint64_t end_frame = 70;
  std::vector<uint32_t> idle_words(kPorts, 0);
  std::vector<uint32_t> idle_sampled(kPorts, 0);

  while (frame_of(cycle_) < end_frame || !reads.empty()) {
    uint64_t frame = frame_of(cycle_);
    uint64_t in_frame = frame_cycle(cycle_);
    bool events = frame >= 2 && frame < end_frame;

    // CHARGES FOR MAP FRAME N + 2 AT THE DEADLINE
    if (events && in_frame == deadline) {
      charge_frame = frame + 2;
      for (int port = 0; port < kPorts; port++) {
        std::vector<int> ids = enabled[port];
        std::shuffle(ids.begin(), ids.end(), rng_);
        for (int alloc : ids) {
          if (chance(70)) charge_queue[port].push_back(alloc);
        }
      }
    }

    // A disabled ID now and then, with its reports ignored from then on
    if (events && in_frame == 100 && frame % 20 == 10) {
      int port = static_cast<int>(random(kPorts));
      std::size_t pick = random(static_cast<uint32_t>(enabled[port].size()));
      int alloc = enabled[port][pick];
      write_profile(port, alloc, false, 0);
      enabled[port].erase(enabled[port].begin() + static_cast<long>(pick));
      disabled[port].push_back(alloc);
    }

    // Table reads in the middle of a frame, where R and S are stable
    if (events && in_frame == 40 && cfg_idle()) {
      int port = static_cast<int>(random(kPorts));
      int alloc = enabled[port][random(static_cast<uint32_t>(enabled[port].size()))];
      CfgCommand command;
      command.table = kTableDemand;
      command.index = static_cast<uint32_t>(512 * port + alloc);
      command.done = [this, &model, port, alloc, &table_reads](bool error, const Row& rdata,
                                                                uint64_t cycle) {
        uint64_t words;
        uint64_t since;
        int tag;
        bool fresh;
        model[port][alloc].usable(frame_of(cycle), words, since, tag, fresh);
        check_eq("demand table error", 0, error);
        check_eq("demand table R", words, rdata.get(0, 32));
        check_eq("demand table S", since & 0xffffffffu, rdata.get(32, 32));
        check_eq("demand table tag", static_cast<uint64_t>(tag), rdata.get(64, 2));
        check_eq("demand table estimate", model[port][alloc].estimate, rdata.get(66, 32));
        check_eq("demand table fresh", fresh, rdata.get(98, 1));
        check_eq("demand table unused bits", 0, rdata.hi >> 35);
        table_reads++;
      };
      cfg_queue_.push_back(command);
    }

    // IDLE WORDS, TAKEN BY THE TRACKER AT FRAME START
    for (int port = 0; port < kPorts; port++) {
      if (chance(1)) idle_words[port] = chance(50) ? 0 : random(2000);
    }

    // USED WORDS
    // Most events name the frame of their framer word or the one before; a few name an older
    // frame and are dropped. An event pulsed at frame start belongs to the frame before, and
    // at frame start most of them name two frames back, which the pass of this frame reads.
    std::vector<int> used_alloc(kPorts, -1);
    std::vector<int> used_tag(kPorts, 0);
    std::vector<uint32_t> used_words(kPorts, 0);
    uint64_t word_frame = in_frame == 0 ? frame - 1 : frame;
    for (int port = 0; port < kPorts && events; port++) {
      if (!chance(in_frame == 0 ? 70 : 6)) continue;
      bool to_disabled = chance(5) && !disabled[port].empty();
      const std::vector<int>& pool = to_disabled ? disabled[port] : enabled[port];
      used_alloc[port] = pool[random(static_cast<uint32_t>(pool.size()))];
      uint32_t pick = in_frame == 0 && chance(60) ? 7 : random(10);
      uint64_t named =
          pick < 6 ? word_frame : (pick < 9 ? word_frame - 1 : word_frame - 2 - random(2));
      used_tag[port] = static_cast<int>(named % 4);
      used_words[port] = chance(3)    ? 0xffff - random(10)
                         : chance(10) ? 30000 + random(10000)
                                      : random(2500);
    }

    // REPORTS
    std::vector<int> report_alloc(kPorts, -1);
    std::vector<Report> report_event(kPorts);
    bool boundary = in_frame <= 1 || in_frame >= frame_len_ - 3;
    if (in_frame == 6) {
      for (auto& ids : boundary_ids) ids.clear();
    }
    for (int port = 0; port < kPorts && events; port++) {
      if (!(chance(boundary ? 60 : 4))) continue;
      bool to_disabled = chance(8) && !disabled[port].empty();
      const std::vector<int>& pool = to_disabled ? disabled[port] : enabled[port];
      int alloc = pool[random(static_cast<uint32_t>(pool.size()))];
      if (model[port][alloc].settling) continue;
      // The pulse trails the framer word by a cycle, so a pulse at frame start is late.
      uint64_t arrival = (in_frame == 0) ? frame - 1 : frame;
      uint64_t send = chance(50) ? arrival : arrival - 1;
      Report report;
      report.words = chance(5) ? (uint64_t{1} << 32) - 1 - random(1000) : random(20000);
      report.send_frame = send;
      report.arrival_frame = arrival;
      report.tag = static_cast<int>(send % 4);
      report_alloc[port] = alloc;
      report_event[port] = report;
    }

    // DEMAND READ, SOMETIMES OF THE ID BEING REPORTED
    bool read_now = false;
    int read_port = 0;
    int read_alloc = 0;
    if (events && in_frame >= 2 && chance(in_frame < 6 ? 90 : 35)) {
      read_now = true;
      read_port = static_cast<int>(random(kPorts));
      bool same_cycle = report_alloc[read_port] >= 0 && chance(50);
      bool after_boundary = false;
      if (same_cycle) {
        read_alloc = report_alloc[read_port];
      } else if (in_frame < 6 && !boundary_ids[read_port].empty()) {
        read_alloc = boundary_ids[read_port][random(
            static_cast<uint32_t>(boundary_ids[read_port].size()))];
        after_boundary = true;
      } else {
        read_alloc = enabled[read_port][random(static_cast<uint32_t>(enabled[read_port].size()))];
      }
      // The pass reads a monitoring ID once per frame, and no read meets a profile write.
      const DemandModel& id = model[read_port][read_alloc];
      if (id.settling || (id.monitor && id.last_pass_frame == frame)) {
        read_now = false;
      } else {
        same_cycle_reads += same_cycle;
        forwarded_reads += after_boundary;
      }
    }

    step(
        [&]() {
          for (int port = 0; port < kPorts; port++) {
            if (report_alloc[port] >= 0) {
              top_->report_valid |= 1u << port;
              set_bits(top_->report_alloc, port * 9, 9, static_cast<uint64_t>(report_alloc[port]));
              top_->report_tag = static_cast<CData>(
                  (top_->report_tag & ~(3u << (2 * port))) |
                  (static_cast<unsigned>(report_event[port].tag) << (2 * port)));
              set_wide(top_->report_words, port * 32, 32, report_event[port].words);
            }
            if (!charge_queue[port].empty()) {
              int alloc = charge_queue[port].front();
              // A tenth of the grants and used words are above 2^15, to reach the top bits.
              uint64_t words = chance(10) ? 30000 + random(10000) : random(3000) + 1;
              top_->charge_valid |= 1u << port;
              set_bits(top_->charge_alloc, port * 9, 9, static_cast<uint64_t>(alloc));
              top_->charge_tag = static_cast<CData>((top_->charge_tag & ~(3u << (2 * port))) |
                                                    ((charge_frame % 4) << (2 * port)));
              set_bits(top_->charge_words, port * 16, 16, words);
              bool report_word = chance(30);
              top_->charge_report_req = static_cast<CData>(
                  (top_->charge_report_req & ~(1u << port)) | ((report_word ? 1u : 0u) << port));
              // S and the estimate count data words, so the report word is left out.
              model[port][alloc].charge(charge_frame, words - (report_word ? 1 : 0));
              charge_queue[port].pop_front();
            }
          }
          if (read_now) {
            top_->read_valid = 1;
            top_->read_port = read_port;
            top_->read_alloc = read_alloc;
          }
          for (int port = 0; port < kPorts; port++) {
            set_bits(top_->idle_words, port * 16, 16, idle_words[port]);
            if (used_alloc[port] < 0) continue;
            top_->used_valid |= 1u << port;
            set_bits(top_->used_alloc, port * 9, 9, static_cast<uint64_t>(used_alloc[port]));
            top_->used_tag = static_cast<CData>((top_->used_tag & ~(3u << (2 * port))) |
                                                (static_cast<unsigned>(used_tag[port]) << (2 * port)));
            set_bits(top_->used_words, port * 16, 16, used_words[port]);
          }
        },
        [&]() {
          // The read sees only reports that arrived before this frame.
          if (in_frame == 0) idle_sampled = idle_words;
          for (int port = 0; port < kPorts; port++) {
            if (used_alloc[port] < 0) continue;
            uint64_t lag = (word_frame - static_cast<uint64_t>(used_tag[port])) % 4;
            DemandModel& id = model[port][used_alloc[port]];
            if (lag <= 1) {
              uint64_t& total = id.used[word_frame - lag];
              total = std::min<uint64_t>(total + used_words[port], 0xffff);
              used_events++;
              used_at_frame_start += in_frame == 0 && lag == 1;
            } else {
              used_dropped++;
            }
          }
          if (read_now) {
            uint64_t words;
            uint64_t since;
            int tag;
            bool fresh;
            DemandModel& id = model[read_port][read_alloc];
            id.usable(frame, words, since, tag, fresh);
            uint64_t value = id.demand(frame);
            if (id.monitor) {
              uint64_t before = id.estimate;
              DemandModel::Update update = id.update_estimate(frame, idle_sampled[read_port]);
              estimate_unchanged += update == DemandModel::Update::kUnchanged && before > 0;
              estimate_grown += update == DemandModel::Update::kGrown;
              estimate_collapsed += update == DemandModel::Update::kCollapsed && before > 0;
              estimate_resumed += update == DemandModel::Update::kGrown && before == 0;
              estimate_probed_idle += update == DemandModel::Update::kCollapsed && id.estimate == 0;
              id.last_pass_frame = frame;
              value = id.estimate;
            } else {
              clamped_reads += fresh && since > words;
            }
            nonzero_reads += value > 0;
            reads.push_back({cycle_ + 2, value, read_port, read_alloc});
          }
          for (int port = 0; port < kPorts; port++) {
            if (report_alloc[port] < 0) continue;
            DemandModel& id = model[port][report_alloc[port]];
            bool accept = id.enable;
            if (accept) {
              id.reports.push_back(report_event[port]);
              if (in_frame <= 1 || in_frame >= frame_len_ - 3) {
                boundary_ids[port].push_back(report_alloc[port]);
              }
              report_count++;
              boundary_reports += boundary;
              late_reports += report_event[port].send_frame < report_event[port].arrival_frame &&
                              in_frame > deadline;
            } else {
              ignored_count++;
            }
            ignored[port].push_back({cycle_ + 1, !accept});
          }
          bool due = !reads.empty() && std::get<0>(reads.front()) == cycle_;
          check_eq("demand valid", due, top_->demand_valid);
          if (due) {
            check_eq("demand", std::get<1>(reads.front()), top_->demand);
            reads.pop_front();
          }
          for (int port = 0; port < kPorts; port++) {
            bool pulse = (top_->report_ignored >> port) & 1;
            bool want = false;
            if (!ignored[port].empty() && ignored[port].front().first == cycle_) {
              want = ignored[port].front().second;
              ignored[port].pop_front();
            }
            check_eq("report ignored pulse", want, pulse);
          }
        });
  }
  wait_cfg_idle();

  // RESET IN MID-TRAFFIC
  // Reports, charges and a read are in flight; afterwards every ID is disabled and cleared.
  while (frame_cycle(cycle_) < 10) step(nullptr, nullptr);
  for (int i = 0; i < 3; i++) {
    step([&]() {
      top_->report_valid = 0xf;
      top_->charge_valid = 0xf;
      for (int port = 0; port < kPorts; port++) {
        set_bits(top_->charge_alloc, port * 9, 9, static_cast<uint64_t>(100 + i));
      }
      top_->read_valid = 1;
      top_->read_alloc = static_cast<uint32_t>(enabled[0][0]);
    }, nullptr);
  }
  reset();
  cfg_queue_.clear();
  cfg_active_ = false;
  cfg_gap_ = false;
  int probe = enabled[1][0];
  step([&]() {
    top_->report_valid = 0x2;
    set_bits(top_->report_alloc, 9, 9, static_cast<uint64_t>(probe));
  }, nullptr);
  step(nullptr, [&]() {
    check_eq("report ignored in the first cycle after reset", 1, (top_->report_ignored >> 1) & 1);
  });
  wait_init();
  while (frame_cycle(cycle_) < 20) step(nullptr, nullptr);
  for (int port = 0; port < kPorts; port++) {
    CfgCommand command;
    command.table = kTableDemand;
    command.index = static_cast<uint32_t>(512 * port + enabled[port][0]);
    command.done = [this](bool error, const Row& rdata, uint64_t) {
      check_eq("cleared demand row error", 0, error);
      check_eq("cleared demand row low", 0, rdata.lo);
      check_eq("cleared demand row high", 0, rdata.hi);
    };
    cfg_queue_.push_back(command);
  }
  wait_cfg_idle();
  step([&]() {
    top_->read_valid = 1;
    top_->read_port = 2;
    top_->read_alloc = static_cast<uint32_t>(enabled[2][0]);
  }, nullptr);
  step(nullptr, nullptr);
  step(nullptr, [&]() {
    check_eq("cleared demand valid", 1, top_->demand_valid);
    check_eq("cleared demand", 0, top_->demand);
  });

  std::printf("dem: %ld reports, %ld ignored, %ld at frame boundaries, %ld sent a frame early "
              "after the deadline, %ld read in their own cycle, %ld read just after a boundary "
              "report, %ld nonzero reads, %ld clamped, %ld table reads\n",
              report_count, ignored_count, boundary_reports, late_reports, same_cycle_reads,
              forwarded_reads, nonzero_reads, clamped_reads, table_reads);
  std::printf("dem: %ld used events (%ld at frame start for two frames back), %ld too late; "
              "estimates %ld grown (%ld from zero), %ld fell to the used words, %ld probed idle, "
              "%ld kept with no grant\n",
              used_events, used_at_frame_start, used_dropped, estimate_grown, estimate_resumed,
              estimate_collapsed, estimate_probed_idle, estimate_unchanged);
  check(ignored_count > 0 && boundary_reports > 0 && late_reports > 0 && same_cycle_reads > 0 &&
            forwarded_reads > 0 && nonzero_reads > 0 && clamped_reads > 0 && table_reads > 0 &&
            used_dropped > 0 && used_at_frame_start > 0 && estimate_grown > 0 &&
            estimate_resumed > 0 &&
            estimate_collapsed > 0 && estimate_probed_idle > 0 && estimate_unchanged > 0,
        "cases covered", 1, 0);
  return finish("unit-mapdem dem");
}

// REPORT AGE
// Short frames let reports reach the age limit and the charged total pass 2^32. Each ID is
// read once per frame in its own cycle, and the last two cycles are left to table reads.
int Bench::run_report_age() {
  frame_len_ = 12;
  reset();
  top_->demand_from_tb = 0;
  wait_init();

  struct AgeId {
    int port;
    int alloc;
    bool monitor;
    uint32_t charge;  // data words in every map frame
    // arrival frame, cycle of the pulse in its frame (0 is the next frame's first cycle), words
    std::vector<std::tuple<uint64_t, uint64_t, uint64_t>> reports;
  };
  const uint64_t last_frame = 111600;
  std::vector<AgeId> ids = {
      // fresh up to the pass of 3071, from an arrival at the start of epoch 1
      {0, 5, false, 1000, {{1024, 3, 0xfffffff0u}}},
      // pulsed in the first cycle of frame 2048, so it arrived in 2047 and ages at 3072
      {0, 17, false, 500, {{2047, 0, 0x80000000u}}},
      // arrived in the last cycle of epoch 1, ages at 3072
      {2, 300, false, 500, {{2047, 11, 0x80000000u}}},
      // arrived in the second cycle of epoch 2, ages at 4096
      {3, 40, false, 500, {{2048, 1, 0x80000000u}}},
      // an aged report read in the frame of the next report, then a fresh one in the same way
      {3, 511, false, 10, {{1000, 5, 1000000}, {2100, 4, 1000000}, {2500, 4, 1000000}}},
      // the charged total passes 2^32 near frame 111,478 with no report after frame 1,010
      {0, 200, false, 38880, {{1010, 6, 100000}}},
      // a report every 700 frames keeps the ID fresh, and the charged total passes 2^32 between
      // the report of frame 110,930 and its reads
      {1, 3, false, 38880, {}},
      // monitoring estimates are not aged, and a full step every frame saturates the estimate
      {2, 0, true, 50, {}},
  };
  for (uint64_t frame = 1030; frame < last_frame; frame += 700) {
    ids[6].reports.push_back({frame, 7, 500000000});
  }

  std::vector<std::vector<DemandModel>> model(kPorts, std::vector<DemandModel>(kAllocs));
  for (const AgeId& id : ids) {
    const uint32_t step = id.monitor ? 0xffff : 7;
    Profile profile;
    profile.enable = true;
    profile.mode = id.monitor ? 1 : 0;
    profile.monitor_step = step;
    CfgCommand command;
    command.write = true;
    command.table = kTableProfile;
    command.index = static_cast<uint32_t>(512 * id.port + id.alloc);
    command.data = profile.pack();
    DemandModel& entry = model[id.port][id.alloc];
    command.done = [&entry, id, step](bool, const Row&, uint64_t) {
      entry.enable = true;
      entry.monitor = id.monitor;
      entry.monitor_step = step;
    };
    cfg_queue_.push_back(command);
  }
  wait_cfg_idle();
  while (frame_cycle(cycle_) != 0) step(nullptr, nullptr);
  uint64_t start_frame = frame_of(cycle_);
  check(start_frame < 1000, "age test starts before its first report", 1000, start_frame);

  // Table rows around the age limits and past the wrap
  auto read_table = [this, &model](int port, int alloc, long& count) {
    CfgCommand command;
    command.table = kTableDemand;
    command.index = static_cast<uint32_t>(512 * port + alloc);
    command.done = [this, &model, port, alloc, &count](bool error, const Row& rdata,
                                                       uint64_t cycle) {
      uint64_t words;
      uint64_t since;
      int tag;
      bool fresh;
      model[port][alloc].usable(frame_of(cycle - 2), words, since, tag, fresh);
      check_eq("age table error", 0, error);
      check_eq("age table R", words, rdata.get(0, 32));
      check_eq("age table S", since & 0xffffffffu, rdata.get(32, 32));
      check_eq("age table fresh", fresh, rdata.get(98, 1));
      count++;
    };
    cfg_queue_.push_back(command);
  };

  long reads = 0;
  long fresh_reads = 0;
  long aged_reads = 0;
  long aged_in_arrival_frame = 0;  // read the aged report in the frame of the next one
  long wrapped_reads = 0;  // aged reports whose charged words are past 2^32
  long fresh_across_wrap = 0;  // fresh reports with demand, read after the total passed 2^32
  long estimate_reads = 0;
  long estimate_saturated = 0;
  long table_reads = 0;
  std::deque<std::tuple<uint64_t, uint64_t, int>> due;  // cycle, demand, ID
  std::vector<long> mismatches(ids.size(), 0);
  auto check_answer = [&]() {
    bool answer = !due.empty() && std::get<0>(due.front()) == cycle_;
    check_eq("age demand valid", answer, top_->demand_valid);
    if (!answer) return;
    check_eq("age demand", std::get<1>(due.front()), top_->demand);
    mismatches[std::get<2>(due.front())] += std::get<1>(due.front()) != top_->demand;
    due.pop_front();
  };

  for (uint64_t frame = start_frame; frame < last_frame;) {
    uint64_t in_frame = frame_cycle(cycle_);
    std::vector<int> report_of(kPorts, -1);
    std::vector<uint64_t> report_words(kPorts, 0);
    std::vector<int> report_tag(kPorts, 0);
    std::vector<int> charge_of(kPorts, -1);
    int read_id = in_frame >= 2 && in_frame < 2 + ids.size() ? static_cast<int>(in_frame - 2) : -1;
    // The used words of a frame come as four events on consecutive cycles, as words of one
    // grant do, so the used slot is read and written back to back.
    bool used_now = in_frame >= 3 && in_frame <= 6;
    uint32_t used_words = in_frame == 3 ? ids[7].charge - 30 : 10;

    if (in_frame == 2 && (frame == 3070 || frame == 3071 || frame == 3072 || frame == 4096 ||
                          frame == 111500)) {
      read_table(0, 5, table_reads);
      read_table(0, 17, table_reads);
      read_table(0, 200, table_reads);
    }

    // Reports, pulsed one cycle after their framer word
    for (std::size_t k = 0; k < ids.size(); k++) {
      for (auto [arrival, pulse_cycle, words] : ids[k].reports) {
        uint64_t pulse_frame = pulse_cycle == 0 ? arrival + 1 : arrival;
        uint64_t at = pulse_cycle == 0 ? 0 : pulse_cycle;
        if (pulse_frame == frame && at == in_frame) {
          report_of[ids[k].port] = static_cast<int>(k);
          report_words[ids[k].port] = words;
          report_tag[ids[k].port] = static_cast<int>(arrival % 4);
        }
      }
    }

    // Charges for map frame N + 2, one per port and cycle from cycle 1
    if (frame + 2 <= last_frame && in_frame >= 1) {
      std::vector<uint64_t> order(kPorts, 0);
      for (std::size_t k = 0; k < ids.size(); k++) {
        int port = ids[k].port;
        if (++order[port] == in_frame) charge_of[port] = static_cast<int>(k);
      }
    }

    step(
        [&]() {
          for (int port = 0; port < kPorts; port++) {
            if (report_of[port] >= 0) {
              const AgeId& id = ids[report_of[port]];
              top_->report_valid |= 1u << port;
              set_bits(top_->report_alloc, port * 9, 9, static_cast<uint64_t>(id.alloc));
              top_->report_tag = static_cast<CData>((top_->report_tag & ~(3u << (2 * port))) |
                                                    (static_cast<unsigned>(report_tag[port]) << (2 * port)));
              set_wide(top_->report_words, port * 32, 32, report_words[port]);
            }
            if (charge_of[port] >= 0) {
              const AgeId& id = ids[charge_of[port]];
              top_->charge_valid |= 1u << port;
              set_bits(top_->charge_alloc, port * 9, 9, static_cast<uint64_t>(id.alloc));
              top_->charge_tag = static_cast<CData>((top_->charge_tag & ~(3u << (2 * port))) |
                                                    (((frame + 2) % 4) << (2 * port)));
              set_bits(top_->charge_words, port * 16, 16, id.charge);
              top_->charge_report_req =
                  static_cast<CData>(top_->charge_report_req & ~(1u << port));
            }
          }
          if (used_now) {
            const AgeId& id = ids[7];
            top_->used_valid |= 1u << id.port;
            set_bits(top_->used_alloc, id.port * 9, 9, static_cast<uint64_t>(id.alloc));
            top_->used_tag = static_cast<CData>((top_->used_tag & ~(3u << (2 * id.port))) |
                                                ((frame % 4) << (2 * id.port)));
            set_bits(top_->used_words, id.port * 16, 16, used_words);
          }
          if (read_id >= 0) {
            top_->read_valid = 1;
            top_->read_port = static_cast<uint32_t>(ids[read_id].port);
            top_->read_alloc = static_cast<uint32_t>(ids[read_id].alloc);
          }
        },
        [&]() {
          if (used_now) {
            DemandModel& entry = model[ids[7].port][ids[7].alloc];
            entry.used[frame] = std::min<uint64_t>(entry.used[frame] + used_words, 0xffff);
          }
          if (read_id >= 0) {
            const AgeId& id = ids[read_id];
            DemandModel& entry = model[id.port][id.alloc];
            uint64_t value;
            if (id.monitor) {
              entry.update_estimate(frame, 0);
              value = entry.estimate;
              estimate_reads++;
              estimate_saturated += value == 0xffffffffu;
            } else {
              uint64_t words;
              uint64_t since;
              int tag;
              bool fresh;
              entry.usable(frame, words, since, tag, fresh);
              value = entry.demand(frame);
              fresh_reads += fresh && value > 0;
              aged_reads += !fresh && words > 0;
              wrapped_reads += !fresh && since >= (uint64_t{1} << 32);
              uint64_t base = 0;
              for (auto report = entry.reports.rbegin(); report != entry.reports.rend();
                   ++report) {
                if (report->arrival_frame < frame) {
                  base = entry.charged_up_to(report->send_frame);
                  break;
                }
              }
              fresh_across_wrap += fresh && value > 0 && (base >> 32) != ((base + since) >> 32);
              bool arrival_frame = false;
              for (const Report& report : entry.reports) arrival_frame |= report.arrival_frame == frame;
              aged_in_arrival_frame += !fresh && words > 0 && arrival_frame;
            }
            due.push_back({cycle_ + 2, value, read_id});
            reads++;
          }
          for (int port = 0; port < kPorts; port++) {
            if (report_of[port] < 0) continue;
            const AgeId& id = ids[report_of[port]];
            Report report;
            report.words = report_words[port];
            report.arrival_frame = in_frame == 0 ? frame - 1 : frame;
            report.send_frame = report.arrival_frame;
            report.tag = report_tag[port];
            model[port][id.alloc].reports.push_back(report);
          }
          for (int port = 0; port < kPorts; port++) {
            if (charge_of[port] < 0) continue;
            const AgeId& id = ids[charge_of[port]];
            model[port][id.alloc].charge(frame + 2, id.charge);
          }
          check_answer();
          check_eq("age report ignored", 0, top_->report_ignored);
        });
    frame = frame_of(cycle_);
  }
  while (!due.empty() || !cfg_idle()) {
    step(nullptr, check_answer);
  }

  std::printf("report age: %ld reads, %ld fresh with demand (%ld across the wrap of the charged "
              "total), %ld of aged reports (%ld in the frame of the next report, %ld past 2^32 "
              "charged words), %ld estimates (%ld saturated), %ld table reads\n",
              reads, fresh_reads, fresh_across_wrap, aged_reads, aged_in_arrival_frame,
              wrapped_reads, estimate_reads, estimate_saturated, table_reads);
  for (std::size_t k = 0; k < ids.size(); k++) {
    if (mismatches[k] > 0) std::printf("ID %zu: %ld demands differ\n", k, mismatches[k]);
  }
  check(fresh_reads > 0 && fresh_across_wrap > 0 && aged_reads > 0 && aged_in_arrival_frame > 0 &&
            wrapped_reads > 0 && estimate_reads > 0 && estimate_saturated > 0 && table_reads == 15,
        "report age cases covered", 1, 0);
  return finish("unit-mapdem report-age");
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  const char* arg = bench.context_->commandArgsPlusMatch("test=");
  std::string test = (arg && std::strlen(arg) > 6) ? std::string(arg + 6) : std::string();
  const char* delay = bench.context_->commandArgsPlusMatch("pass_delay=");
  if (delay && std::strlen(delay) > 12) bench.pass_delay_ = std::strtoull(delay + 12, nullptr, 10);
  if (test == "map") return bench.run_map();
  if (test == "dem") return bench.run_dem();
  if (test == "report_age") return bench.run_report_age();
  std::printf("FAIL unknown test '%s'\n", test.c_str());
  return 1;
}
