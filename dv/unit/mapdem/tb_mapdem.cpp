// Unit testbench for ask_map and ask_dem with a reference model of the grant path.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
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
  uint32_t guaranteed = 0;
  int weight = 0;
  uint32_t maximum = 0;
};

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
    top_->sweep_valid = 0;
    top_->budget_valid = 0;
    top_->report_valid = 0;
    top_->charge_valid = 0;
    top_->read_valid = 0;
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
    if (monitor) monitor();
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }

  // TIMEBASE
  void drive_timebase() {
    top_->frame_start = (cycle_ % frame_len_) == 0;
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

  // TESTS
  int run_map();
  int run_dem();
  void table_errors();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_mapdem> top_;
  std::mt19937_64 rng_{12345};
  uint64_t cycle_ = 0;
  uint64_t frame_len_ = 400;
  long checks_ = 0;
  long failures_ = 0;
  std::deque<CfgCommand> cfg_queue_;
  bool cfg_active_ = false;
  bool cfg_gap_ = false;
  uint64_t cfg_start_ = 0;
  std::function<void(const CfgCommand&, uint64_t)> cfg_start_hook_;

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
    rows[group].set(0, 21, random(1u << 21));
    rows[group].set(21, 21, random(1u << 21));
    CfgCommand command;
    command.write = true;
    command.table = kTableGroupScale;
    command.index = group;
    command.data = rows[group];
    command.done = [this](bool error, const Row&, uint64_t) {
      check_eq("group scaling write", 0, error);
    };
    cfg_queue_.push_back(command);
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
  wait_init();
  table_errors();

  std::vector<std::vector<Profile>> profiles(kPorts, std::vector<Profile>(kAllocs));
  std::vector<std::vector<uint32_t>> budgets(kPorts, std::vector<uint32_t>(kAllocs, 0));
  std::vector<std::vector<bool>> suppressed(kPorts, std::vector<bool>(kTerminals, false));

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
    profile.mode = chance(25) ? 1 : 0;
    profile.terminal = static_cast<int>(random(kTerminals));
    profile.group = static_cast<int>(random(kGroups));
    profile.interval_log = index % 8;
    profile.phase = static_cast<int>(random(64));
    profile.weight = static_cast<int>(random(256));
    profile.fixed = chance(5) ? (1u << 22) - 2 : random(5000);
    profile.assured = random(1u << 22);
    profile.non_assured = random(1u << 16);
    profile.maximum = random(1u << 16);
    profile.monitor_step = random(1u << 16);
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

  // FRAMES
  std::deque<Request> expected;
  std::deque<std::pair<uint64_t, Request>> budget_writes;  // cycle, request it answers
  long sweeps = 0;
  long polls = 0;
  long clipped = 0;
  long opened = 0;
  long suppressed_seen = 0;
  uint64_t first_frame = 1000;
  int frames = 140;

  auto model_request = [&](int port, int alloc, uint64_t map_frame) {
    const Profile& profile = profiles[port][alloc];
    int interval_log = profile.interval_log > 6 ? 6 : profile.interval_log;
    int64_t interval = int64_t{1} << interval_log;
    int64_t pos = ((static_cast<int64_t>(map_frame) - profile.phase) % interval + interval) %
                  interval;
    Request request;
    request.port = port;
    request.alloc = alloc;
    request.budget = pos == 0 ? profile.fixed : budgets[port][alloc];
    bool is_suppressed = suppressed[port][profile.terminal];
    request.active = profile.enable && !is_suppressed;
    request.report_req = request.active && profile.mode == 0 && pos == 0;
    request.guaranteed = request.active ? request.budget + (request.report_req ? 1 : 0) : 0;
    request.frames_left = static_cast<int>(interval - pos);
    request.terminal = profile.terminal;
    request.weight = profile.weight;
    request.maximum = profile.maximum;
    opened += pos == 0;
    polls += request.report_req;
    suppressed_seen += profile.enable && is_suppressed;
    return request;
  };

  for (int frame = 0; frame < frames; frame++) {
    uint64_t map_frame = first_frame + static_cast<uint64_t>(frame);

    // Suppression changes only while the pipeline is empty.
    for (int port = 0; port < kPorts; port++) {
      for (int terminal = 0; terminal < kTerminals; terminal++) {
        if (chance(3)) suppressed[port][terminal] = !suppressed[port][terminal];
      }
    }
    for (int port = 0; port < kPorts; port++) {
      for (int terminal = 0; terminal < kTerminals; terminal++) {
        set_wide(top_->suppressed, port * kTerminals + terminal, 1, suppressed[port][terminal]);
      }
    }

    // A few table commands land in the middle of the sweep and must wait for idle cycles.
    if (frame % 7 == 3) {
      auto [port, alloc] = ids[random(static_cast<uint32_t>(ids.size()))];
      Profile profile = profiles[port][alloc];
      profile.fixed = random(5000);
      profile.enable = true;
      write_profile(port, alloc, profile);
    }
    for (int i = 0; i < 2; i++) {
      auto [port, alloc] = ids[random(static_cast<uint32_t>(ids.size()))];
      read_profile(port, alloc);
    }

    std::size_t next = 0;
    Request sweep_request;
    bool sweep_now = false;
    while (next < ids.size() || !expected.empty() || !budget_writes.empty() || !cfg_idle()) {
      sweep_now = next < ids.size() && !chance(10);
      int sweep_port = sweep_now ? ids[next].first : 0;
      int sweep_alloc = sweep_now ? ids[next].second : 0;
      bool budget_now = !budget_writes.empty() && budget_writes.front().first <= cycle_;
      Request budget_request = budget_now ? budget_writes.front().second : Request{};
      if (budget_now && sweep_now && budget_request.port == sweep_port &&
          budget_request.alloc == sweep_alloc) {
        budget_now = false;
      }
      step(
          [&]() {
            if (sweep_now) {
              top_->sweep_valid = 1;
              top_->sweep_port = sweep_port;
              top_->sweep_alloc = sweep_alloc;
              top_->sweep_frame = static_cast<uint32_t>(map_frame);
            }
            if (budget_now) {
              // The engine grants all of G or a clipped part; the report word is taken first.
              uint32_t granted = budget_request.guaranteed;
              if (budget_request.active && chance(40)) {
                granted = random(budget_request.guaranteed + 1);
                clipped += granted < budget_request.guaranteed;
              }
              uint32_t fixed_words = granted;
              if (budget_request.report_req && granted > 0) fixed_words = granted - 1;
              uint32_t remaining = budget_request.budget - fixed_words;
              top_->budget_valid = 1;
              top_->budget_port = budget_request.port;
              top_->budget_alloc = budget_request.alloc;
              top_->budget_remaining = remaining;
              budgets[budget_request.port][budget_request.alloc] = remaining;
              budget_writes.pop_front();
            }
          },
          [&]() {
            if (sweep_now) {
              Request request = model_request(sweep_port, sweep_alloc, map_frame);
              request.due = cycle_ + 4;
              expected.push_back(request);
              sweeps++;
              next++;
            }
            bool valid = top_->request_valid;
            bool due = !expected.empty() && expected.front().due == cycle_;
            check_eq("request valid", due, valid);
            if (due && valid) {
              const Request& want = expected.front();
              check_eq("request active", want.active, top_->request_active);
              check_eq("request report_req", want.report_req, top_->request_report_req);
              check_eq("request budget", want.budget, top_->request_budget);
              check_eq("request guaranteed", want.guaranteed, top_->request_guaranteed);
              check_eq("request frames_left", static_cast<uint64_t>(want.frames_left),
                       top_->request_frames_left);
              check_eq("request terminal", static_cast<uint64_t>(want.terminal),
                       top_->request_terminal);
              check_eq("request weight", static_cast<uint64_t>(want.weight), top_->request_weight);
              check_eq("request maximum", want.maximum, top_->request_maximum);
              check_eq("request non_assured", 0, top_->request_non_assured);
              check_eq("request best_effort", 0, top_->request_best_effort);
              budget_writes.push_back({cycle_ + 1 + random(8), want});
            }
            if (due) expected.pop_front();
            check_eq("no demand read", 0, top_->map_read_valid);
          });
    }
    for (int i = 0; i < 6; i++) step(nullptr, nullptr);
  }

  // RESET IN MID-TRAFFIC
  // A sweep and a profile write are in flight when reset is asserted.
  write_profile(ids[0].first, ids[0].second, random_profile(3));
  for (int i = 0; i < 3; i++) {
    step([&]() {
      top_->sweep_valid = 1;
      top_->sweep_port = ids[i].first;
      top_->sweep_alloc = ids[i].second;
    }, nullptr);
  }
  reset();
  cfg_queue_.clear();
  cfg_active_ = false;
  cfg_gap_ = false;
  for (auto& row : profiles) std::fill(row.begin(), row.end(), Profile{});
  for (auto& row : budgets) std::fill(row.begin(), row.end(), 0u);

  // Sweeps in the first cycles after reset, before the clear, answer with an empty request.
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
        check_eq("empty request frames_left", 0, top_->request_frames_left);
        check_eq("empty request terminal", 0, top_->request_terminal);
      }
    });
  }
  wait_init();
  for (int i = 0; i < 8; i++) read_profile(ids[i].first, ids[i].second);
  wait_cfg_idle();
  for (std::size_t i = 0; i < ids.size(); i++) {
    Request want = model_request(ids[i].first, ids[i].second, 77);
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
      check_eq("cleared request frames_left", static_cast<uint64_t>(want.frames_left),
               top_->request_frames_left);
    });
  }

  std::printf("map: %ld sweeps, %ld interval starts, %ld polls, %ld clipped grants, "
              "%ld suppressed\n",
              sweeps, opened, polls, clipped, suppressed_seen);
  check(polls > 0 && clipped > 0 && suppressed_seen > 0 && opened > 0, "cases covered", 1, 0);
  return finish("unit-mapdem map");
}

// DEMAND TRACKER
struct Report {
  uint64_t words = 0;
  uint64_t send_frame = 0;
  uint64_t arrival_frame = 0;
  int tag = 0;
};

struct DemandModel {
  bool enable = false;
  bool monitor = false;
  bool settling = false;  // a profile write is in flight
  std::vector<Report> reports;
  std::map<uint64_t, uint64_t> charges;  // map frame to words

  // Last report presented before frame N, and the words charged for t + 1 to N + 1.
  void usable(uint64_t frame, uint64_t& words, uint64_t& since, int& tag) const {
    const Report* last = nullptr;
    for (const Report& report : reports) {
      if (report.arrival_frame < frame) last = &report;
    }
    words = last ? last->words : 0;
    tag = last ? last->tag : 0;
    since = 0;
    for (auto [map_frame, charged] : charges) {
      bool after = last == nullptr || map_frame > last->send_frame;
      if (after && map_frame <= frame + 1) since += charged;
    }
    since &= 0xffffffffu;
  }
};

int Bench::run_dem() {
  frame_len_ = 400;
  const uint64_t deadline = 250;
  reset();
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
    CfgCommand command;
    command.write = true;
    command.table = kTableProfile;
    command.index = static_cast<uint32_t>(512 * port + alloc);
    command.data = profile.pack();
    command.done = [&model, port, alloc, enable, mode](bool, const Row&, uint64_t) {
      model[port][alloc].enable = enable;
      model[port][alloc].monitor = mode == 1;
      model[port][alloc].settling = false;
    };
    cfg_queue_.push_back(command);
  };
  for (int port = 0; port < kPorts; port++) {
    for (int alloc : enabled[port]) write_profile(port, alloc, true, chance(15) ? 1 : 0);
  }
  wait_cfg_idle();

  std::deque<std::tuple<uint64_t, uint64_t, int, int>> reads;  // due, value, port, alloc
  std::vector<std::deque<std::pair<uint64_t, bool>>> ignored(kPorts);  // due, ignored
  std::vector<std::deque<int>> charge_queue(kPorts);
  uint64_t charge_frame = 0;
  long report_count = 0;
  long ignored_count = 0;
  long boundary_reports = 0;
  long same_cycle_reads = 0;
  long late_reports = 0;
  long nonzero_reads = 0;
  long clamped_reads = 0;
  long table_reads = 0;
  const uint64_t end_frame = 70;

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
        model[port][alloc].usable(frame_of(cycle), words, since, tag);
        check_eq("demand table error", 0, error);
        check_eq("demand table R", words, rdata.get(0, 32));
        check_eq("demand table S", since, rdata.get(32, 32));
        check_eq("demand table tag", static_cast<uint64_t>(tag), rdata.get(64, 2));
        check_eq("demand table unused bits", 0, rdata.hi >> 2);
        table_reads++;
      };
      cfg_queue_.push_back(command);
    }

    // REPORTS
    std::vector<int> report_alloc(kPorts, -1);
    std::vector<Report> report_event(kPorts);
    bool boundary = in_frame <= 1 || in_frame == frame_len_ - 1;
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
    if (events && in_frame >= 5 && chance(35)) {
      read_now = true;
      read_port = static_cast<int>(random(kPorts));
      if (report_alloc[read_port] >= 0 && chance(50)) {
        read_alloc = report_alloc[read_port];
        same_cycle_reads++;
      } else {
        read_alloc = enabled[read_port][random(static_cast<uint32_t>(enabled[read_port].size()))];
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
              uint64_t words = random(3000) + 1;
              top_->charge_valid |= 1u << port;
              set_bits(top_->charge_alloc, port * 9, 9, static_cast<uint64_t>(alloc));
              top_->charge_tag = static_cast<CData>((top_->charge_tag & ~(3u << (2 * port))) |
                                                    ((charge_frame % 4) << (2 * port)));
              top_->charge_report_req = static_cast<CData>(
                  (top_->charge_report_req & ~(1u << port)) | ((chance(30) ? 1u : 0u) << port));
              set_bits(top_->charge_words, port * 16, 16, words);
              model[port][alloc].charges[charge_frame] += words;
              charge_queue[port].pop_front();
            }
          }
          if (read_now) {
            top_->read_valid = 1;
            top_->read_port = read_port;
            top_->read_alloc = read_alloc;
          }
        },
        [&]() {
          // The read sees only reports that arrived before this frame.
          if (read_now) {
            uint64_t words;
            uint64_t since;
            int tag;
            const DemandModel& id = model[read_port][read_alloc];
            id.usable(frame, words, since, tag);
            uint64_t value = (id.monitor || since > words) ? 0 : words - since;
            clamped_reads += since > words;
            nonzero_reads += value > 0;
            reads.push_back({cycle_ + 2, value, read_port, read_alloc});
          }
          for (int port = 0; port < kPorts; port++) {
            if (report_alloc[port] < 0) continue;
            DemandModel& id = model[port][report_alloc[port]];
            bool accept = id.enable;
            if (accept) {
              id.reports.push_back(report_event[port]);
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
              "after the deadline, %ld read in their own cycle, %ld nonzero reads, %ld clamped, "
              "%ld table reads\n",
              report_count, ignored_count, boundary_reports, late_reports, same_cycle_reads,
              nonzero_reads, clamped_reads, table_reads);
  check(ignored_count > 0 && boundary_reports > 0 && late_reports > 0 && same_cycle_reads > 0 &&
            nonzero_reads > 0 && clamped_reads > 0 && table_reads > 0,
        "cases covered", 1, 0);
  return finish("unit-mapdem dem");
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  const char* arg = bench.context_->commandArgsPlusMatch("test=");
  std::string test = (arg && std::strlen(arg) > 6) ? std::string(arg + 6) : std::string();
  if (test == "map") return bench.run_map();
  if (test == "dem") return bench.run_dem();
  std::printf("FAIL unknown test '%s'\n", test.c_str());
  return 1;
}
