#include <algorithm>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "grant_bench.h"
#include "harness.h"
#include "modes_tests.h"
#include "stats_model.h"
#include "stimulus.h"
#include "traffic.h"

namespace ask {

namespace {

// FRAME PATH
constexpr int kVidBase = 200;
constexpr int kVids = 8;
constexpr int kPolicers = 8;
constexpr int kQueues = 8;
constexpr int kScaledGroups = 4;
constexpr int kMemberTerminals = 8;

// GRANT PATH
constexpr int kIdsPerPort = 6;
constexpr int kAllocs[kIdsPerPort] = {3, 17, 40, 41, 100, 200};
constexpr int kIdTerminals[kIdsPerPort] = {1, 2, 3, 3, 5, 6};
constexpr int kFaultsPerPort = 3;
constexpr int kFaultsPerTerminal = 2;  // below the FAULT_LIMIT of 3, so nothing is suppressed

// SCHEDULE
constexpr uint64_t kTrafficFrames = 14;
constexpr uint32_t kTrafficStart = 64;      // frame cycle of each frame's enqueue
constexpr uint32_t kTrafficCycles = 30000;  // framer time filled with Ethernet frames
constexpr uint32_t kReportFirst = 200;
constexpr uint32_t kReportLast = 37000;
constexpr uint32_t kCommitMargin = 400;  // staging ends at least this long before an aimed COMMIT
constexpr uint64_t kProbeMargin = 100;   // a probe that must land before P starts this early
constexpr int kChangesMax = 5;

enum ChangeKind {
  kRate,
  kDemandMode,
  kMarking,
  kRedAction,
  kUplinkRate,
  kQuiet,
  kOverhead,
  kThresholds,
  kProfileWords,
  kChangeKinds
};

const char* const kChangeNames[kChangeKinds] = {"port rate",
                                                "demand mode",
                                                "marking",
                                                "red action",
                                                "uplink rate",
                                                "quiet window",
                                                "burst overhead",
                                                "congestion thresholds",
                                                "profile words"};

uint64_t bytes_per_cycle(double bytes) { return uint64_t(bytes * 4294967296.0); }

// First frame start that a COMMIT written in cycle W can use.
uint64_t apply_frame_start(uint64_t commit_cycle) {
  uint64_t earliest = commit_cycle + 3;
  return (earliest + kFrameCycles - 1) / kFrameCycles * kFrameCycles;
}

struct PolicerPlan {
  uint64_t cir = 0;
  uint64_t pir = 0;
  uint64_t cbs = 0;
  uint64_t pbs = 0;
  bool red_drop = false;
  bool color_aware = false;

  Row row(bool fill) const { return policer_row(cir, pir, cbs, pbs, red_drop, color_aware, fill); }
};

// Firmware that stages and commits random mode changes while frames and grants flow.
class ModeTest {
 public:
  ModeTest(Harness& harness, GrantBench& bench, uint32_t seed);
  int run(const char* name);

 private:
  // CONFIGURATION
  void configure();
  Profile random_profile(int terminal, int mode);
  PolicerPlan random_policer();
  Row scaling_row();
  void plan_delimiter_faults();

  // STAGING
  ChangeKind next_kind();
  void stage(ChangeKind kind);
  void stage_register(uint32_t address, uint32_t value);
  void stage_row(int table, uint32_t index, const Row& row);
  uint32_t written(uint32_t address) const;

  // COMMIT
  uint64_t write_at(uint64_t cycle, uint32_t address, uint32_t data, uint32_t* response);
  uint32_t read_commit_status(uint64_t* read_cycle);
  void check_commit_status(const char* when);
  void commit_at(uint64_t cycle);
  void commit_clear();
  void probe_writes();
  void probe_pending();
  void wait_applied();
  void round();

  // TRAFFIC
  void traffic(uint64_t cycle);
  void send_frames(int port, uint64_t frame);
  void schedule_reports(int port, uint64_t frame);
  void pick_uplink_mode();
  void check_pacing();
  void count_scales(uint64_t map_frame);

  // CHECKS
  void check_rows();
  void check_vlan_counters();
  std::string summary() const;

  Harness& harness_;
  GrantBench& bench_;
  std::mt19937 random_;
  int ports_;

  // Firmware copy of what it wrote
  std::vector<std::vector<Profile>> profiles_;
  std::vector<PolicerPlan> policers_;
  std::map<uint32_t, uint32_t> written_;
  std::vector<ChangeKind> unused_kinds_;

  // Rows and registers staged since the last COMMIT
  int staged_rows_ = 0;
  std::vector<int> staged_tables_;
  std::vector<uint32_t> staged_registers_;

  // The latest COMMIT
  bool pending_ = false;
  uint64_t commit_cycle_ = 0;  // W
  uint64_t apply_start_ = 0;   // F
  uint64_t pass_start_ = 0;    // P
  uint64_t pending_end_ = 0;   // W_n + 1
  int apply_rows_ = 0;
  std::vector<uint32_t> applied_registers_;
  bool aim_missed_ = false;  // aimed COMMITs alternate between F - 3 and F - 2

  uint64_t traffic_first_ = 0;
  uint64_t traffic_last_ = 0;
  ReadyMode uplink_mode_ = ReadyMode::Always;
  std::vector<uint64_t> frame_ids_;

  // Tallies
  int changes_[kChangeKinds] = {};
  int commits_ = 0;
  int commits_at_lead_ = 0;  // W = F - 3
  int commits_missed_ = 0;   // W = F - 2
  int commits_empty_ = 0;
  int commits_deferred_ = 0;
  int rows_replayed_ = 0;
  int pending_probes_ = 0;
  int paced_starts_ = 0;
  int scales_between_ = 0;
  int scales_zero_ = 0;
  uint64_t frames_sent_ = 0;
};

ModeTest::ModeTest(Harness& harness, GrantBench& bench, uint32_t seed)
    : harness_(harness), bench_(bench), random_(seed * 31 + 7), ports_(bench.ports()) {
  profiles_.assign(ports_, std::vector<Profile>(kIdsPerPort));
  policers_.resize(kPolicers);
  for (int kind = 0; kind < kChangeKinds; kind++) unused_kinds_.push_back(ChangeKind(kind));
  std::shuffle(unused_kinds_.begin(), unused_kinds_.end(), random_);
  harness_.add_monitor([this](uint64_t cycle) { traffic(cycle); });
}

// CONFIGURATION
Profile ModeTest::random_profile(int terminal, int mode) {
  Profile profile;
  profile.terminal = terminal;
  profile.mode = mode;
  profile.enable = true;
  profile.monitor_step = 50 + random_() % 350;
  profile.fixed = random_() % 4 == 0 ? 0 : random_() % 600;
  profile.assured = random_() % 1500;
  profile.non_assured = random_() % 2500;
  profile.maximum = 500 + random_() % 4500;
  profile.weight = 1 + int(random_() % 32);
  profile.interval_log = int(random_() % 4);
  profile.phase = int(random_() % 8);
  profile.group = int(random_() % kScaledGroups);
  return profile;
}

// Each VID offers some 0.4 bytes per cycle, so these rates give every color.
PolicerPlan ModeTest::random_policer() {
  PolicerPlan plan;
  plan.cir = bytes_per_cycle(0.1 + 0.3 * double(random_() % 1000) / 1000.0);
  plan.pir = plan.cir + bytes_per_cycle(0.1 + 0.3 * double(random_() % 1000) / 1000.0);
  plan.cbs = 1600 + random_() % 6400;
  plan.pbs = 3000 + random_() % 13000;
  plan.red_drop = random_() % 3 == 0;
  plan.color_aware = random_() % 2;
  return plan;
}

// Group yellow depths reach some 10 kB after a stalled frame, so the thresholds lie below.
// Now and then scaling is off, or the row is one the mapper refuses (Up > 0 and Up <= Lo).
Row ModeTest::scaling_row() {
  uint32_t lower = 1 + random_() % 6000;
  uint32_t upper = lower + 500 + random_() % 16000;
  switch (random_() % 8) {
    case 0: upper = 0; break;
    case 1: upper = 1 + random_() % lower; break;
    default: break;
  }
  return ask::scaling_row(lower, upper);
}

void ModeTest::configure() {
  // IMMEDIATE TABLES
  for (int p = 0; p < ports_; p++) {
    for (int t = 0; t < kMemberTerminals; t++) {
      harness_.table_write(kTableMembership, uint32_t(kTerminalsPerPort * p + t),
                           membership_row(0, 4095, kVidBase + t % kVids, t % 8));
    }
  }
  for (int q = 0; q < kQueues; q++) {
    harness_.table_write(kTableQueueAdmission, uint32_t(q),
                         queue_admission_row(int(6 + random_() % 6), int(4 + random_() % 6),
                                             40000 + random_() % 100000,
                                             8000 + random_() % 32000));
    harness_.table_write(kTableQueueScheduling, uint32_t(q),
                         scheduling_row(1522 + random_() % 6000, int(random_() % 3)));
  }
  for (int g = 0; g < kScaledGroups; g++) {
    harness_.table_write(kTableGroupAdmission, uint32_t(g),
                         group_admission_row(200000 + random_() % 200000,
                                             60000 + random_() % 100000));
  }
  for (int v = 0; v < kVids; v++) {
    harness_.table_write(kTableVlan, uint32_t(kVidBase + v),
                         vlan_row(v % kPolicers, v % kQueues, v % kScaledGroups,
                                  int(random_() % 8), true, random_() % 2));
  }

  // STAGED TABLES AND SHADOWS
  for (int i = 0; i < kPolicers; i++) {
    policers_[i] = random_policer();
    stage_row(kTablePolicerConfig, uint32_t(i), policers_[i].row(true));
  }
  for (int p = 0; p < ports_; p++) {
    for (int k = 0; k < kIdsPerPort; k++) {
      profiles_[p][k] = random_profile(kIdTerminals[k], int(random_() % 2));
      stage_row(kTableProfile, uint32_t(512 * p + kAllocs[k]), profiles_[p][k].row());
    }
  }
  for (int g = 0; g < kScaledGroups; g++) {
    stage_row(kTableGroupScaling, uint32_t(g), scaling_row());
  }
  stage_register(kRegUplink, random_() % 2);
  for (int p = 0; p < ports_; p++) {
    stage_register(port_base(p) + kPortCtrl, 1 | (random_() % 2) << 1);
    stage_register(port_base(p) + kPortQuiet, 0);
    stage_register(port_base(p) + kPortOverhead, 0x010304);
  }

  commit_at(harness_.cycle());
  wait_applied();
}

// Single faulty bursts, at most two per terminal, so no terminal reaches its fault limit.
void ModeTest::plan_delimiter_faults() {
  for (int p = 0; p < ports_; p++) {
    std::map<int, int> faults;
    for (int n = 0; n < kFaultsPerPort; n++) {
      int terminal = kIdTerminals[random_() % kIdsPerPort];
      if (faults[terminal] >= kFaultsPerTerminal) continue;
      faults[terminal]++;
      DelimiterBehaviour behaviour;
      behaviour.first = traffic_first_ + 2 + random_() % (kTrafficFrames - 3);
      behaviour.last = behaviour.first;
      if (random_() % 2) {
        behaviour.kind = DelimiterKind::Absent;
      } else {
        behaviour.kind = DelimiterKind::Shifted;
        behaviour.offset = (random_() % 2 ? 1 : -1) * int(12 + random_() % 9);
      }
      bench_.framer(p).set_behaviour(terminal, behaviour);
    }
  }
}

// STAGING
// Every kind comes once in a shuffled order before the draws turn random.
ChangeKind ModeTest::next_kind() {
  if (!unused_kinds_.empty()) {
    ChangeKind kind = unused_kinds_.back();
    unused_kinds_.pop_back();
    return kind;
  }
  return ChangeKind(random_() % kChangeKinds);
}

uint32_t ModeTest::written(uint32_t address) const {
  auto found = written_.find(address);
  return found == written_.end() ? harness_.registers().shadow(address) : found->second;
}

void ModeTest::stage_register(uint32_t address, uint32_t value) {
  uint32_t response = harness_.write(address, value);
  harness_.check(response == 0, "staging write 0x%04x data 0x%08x refused (bresp %u)", address,
                 value, response);
  written_[address] = value;
  staged_registers_.push_back(address);

  // A read returns the shadow at once.
  if (random_() % 2) {
    uint32_t seen = harness_.read(address);
    harness_.check(seen == value, "register 0x%04x reads 0x%08x after a write of 0x%08x", address,
                   seen, value);
  }
}

void ModeTest::stage_row(int table, uint32_t index, const Row& row) {
  uint32_t response = harness_.table_write(table, index, row);
  harness_.check(response == 0, "staging write of table %d row %u refused (bresp %u)", table,
                 index, response);
  staged_rows_++;
  staged_tables_.push_back(table);
}

void ModeTest::stage(ChangeKind kind) {
  int port = int(random_() % uint32_t(ports_));
  int id = int(random_() % kIdsPerPort);
  int policer = int(random_() % kPolicers);
  uint32_t base = port_base(port);
  uint32_t profile_index = uint32_t(512 * port + kAllocs[id]);
  changes_[kind]++;
  switch (kind) {
    case kRate:
      stage_register(base + kPortCtrl, written(base + kPortCtrl) ^ 2);
      break;
    case kDemandMode:
      profiles_[port][id].mode ^= 1;
      stage_row(kTableProfile, profile_index, profiles_[port][id].row());
      break;
    case kMarking:
      policers_[policer].color_aware = !policers_[policer].color_aware;
      stage_row(kTablePolicerConfig, uint32_t(policer), policers_[policer].row(false));
      break;
    case kRedAction:
      policers_[policer].red_drop = !policers_[policer].red_drop;
      stage_row(kTablePolicerConfig, uint32_t(policer), policers_[policer].row(false));
      break;
    case kUplinkRate:
      stage_register(kRegUplink, written(kRegUplink) ^ 1);
      break;
    case kQuiet: {
      uint32_t period_log = random_() % 4;
      uint32_t phase = random_() % 8;
      uint32_t length = random_() % 4 == 0 ? 0 : 100 + random_() % 1400;
      stage_register(base + kPortQuiet, period_log | phase << 8 | length << 16);
      break;
    }
    case kOverhead: {
      uint32_t guard = 1 + random_() % 8;
      uint32_t preamble = 1 + random_() % 6;
      uint32_t delimiter = 1 + random_() % 4;
      stage_register(base + kPortOverhead, guard | preamble << 8 | delimiter << 16);
      break;
    }
    case kThresholds:
      stage_row(kTableGroupScaling, uint32_t(random_() % kScaledGroups), scaling_row());
      break;
    case kProfileWords:
      profiles_[port][id] = random_profile(kIdTerminals[id], profiles_[port][id].mode);
      stage_row(kTableProfile, profile_index, profiles_[port][id].row());
      break;
    default:
      break;
  }
}

// COMMIT
uint64_t ModeTest::write_at(uint64_t cycle, uint32_t address, uint32_t data, uint32_t* response) {
  if (harness_.cycle() < cycle) harness_.run(cycle - harness_.cycle());
  auto write = harness_.axil().post_write(address, data);
  harness_.wait_until([&] { return write->done; }, 2000, "a write response");
  *response = write->response;
  return write->write_cycle;
}

uint32_t ModeTest::read_commit_status(uint64_t* read_cycle) {
  auto read = harness_.axil().post_read(kRegCommitStatus);
  harness_.wait_until([&] { return read->done; }, 2000, "a read response");
  *read_cycle = read->read_cycle;
  return read->data;
}

// The row count is exact before the replay starts in F - 1 and only bounded during it.
void ModeTest::check_commit_status(const char* when) {
  uint64_t cycle = 0;
  uint32_t status = read_commit_status(&cycle);
  bool pending = status & kCommitPending;
  int rows = int((status & kCommitRowsMask) >> kCommitRowsShift);
  bool armed = pending_ && cycle > commit_cycle_ && cycle < pending_end_;
  bool replaying = armed && cycle + 1 >= apply_start_;
  int wanted_rows = armed ? apply_rows_ : staged_rows_;
  bool rows_right = replaying ? rows <= apply_rows_ : rows == wanted_rows;
  harness_.check(pending == armed && rows_right,
                 "COMMIT_STATUS %s, read in cycle %llu: pending %d rows %d, expected pending %d "
                 "rows %s%d (COMMIT in %llu, F %llu, P %llu)",
                 when, (unsigned long long)cycle, pending, rows, armed,
                 replaying ? "at most " : "", wanted_rows, (unsigned long long)commit_cycle_,
                 (unsigned long long)apply_start_, (unsigned long long)pass_start_);
  pending_probes_ += armed ? 1 : 0;
}

void ModeTest::commit_at(uint64_t cycle) {
  uint32_t response = 0;
  uint64_t write_cycle = write_at(cycle, kRegCommit, kCommitArm, &response);
  harness_.check(response == 0, "COMMIT in cycle %llu refused (bresp %u)",
                 (unsigned long long)write_cycle, response);
  if (write_cycle != cycle) {
    printf("COMMIT posted for cycle %llu took effect in cycle %llu\n", (unsigned long long)cycle,
           (unsigned long long)write_cycle);
  }

  commit_cycle_ = write_cycle;
  apply_start_ = apply_frame_start(write_cycle);
  ReplayPlan plan = replay_plan(apply_start_, staged_tables_);
  pass_start_ = plan.pass_start;
  pending_end_ = plan.pending_end;
  apply_rows_ = staged_rows_;
  pending_ = true;
  applied_registers_ = staged_registers_;
  staged_registers_.clear();
  staged_rows_ = 0;
  staged_tables_.clear();

  commits_++;
  rows_replayed_ += apply_rows_;
  commits_empty_ += apply_rows_ == 0 && applied_registers_.empty() ? 1 : 0;
  uint64_t frame_cycle = write_cycle % kFrameCycles;
  commits_at_lead_ += frame_cycle == kFrameCycles - 3 ? 1 : 0;
  commits_missed_ += frame_cycle == kFrameCycles - 2 ? 1 : 0;
  printf("COMMIT in cycle %llu (frame cycle %llu): %d rows and %zu registers, applied at frame "
         "%llu, pass from cycle %llu\n",
         (unsigned long long)write_cycle, (unsigned long long)frame_cycle, apply_rows_,
         applied_registers_.size(), (unsigned long long)(apply_start_ / kFrameCycles),
         (unsigned long long)pass_start_);

  // Both readings of the interface note must agree on the apply.
  const RegisterModel& registers = harness_.registers();
  if (harness_.cycle() + 1 < apply_start_) {
    harness_.check(registers.commit_armed() && registers.armed_frame_start() == apply_start_ &&
                       registers.armed_pass_start() == pass_start_,
                   "register model armed %d with F %llu and P %llu, the test expects F %llu and "
                   "P %llu",
                   registers.commit_armed(), (unsigned long long)registers.armed_frame_start(),
                   (unsigned long long)registers.armed_pass_start(),
                   (unsigned long long)apply_start_, (unsigned long long)pass_start_);
  }
}

// A COMMIT write with bit 0 clear arms nothing and keeps the staged rows.
void ModeTest::commit_clear() {
  uint32_t response = 0;
  write_at(harness_.cycle(), kRegCommit, 0x100, &response);
  harness_.check(response == 0, "COMMIT with bit 0 clear refused (bresp %u)", response);
  check_commit_status("after a COMMIT with bit 0 clear");
}

// Writes while pending are refused except the interrupt and counter window registers.
void ModeTest::probe_writes() {
  if (!pending_ || harness_.cycle() + kProbeMargin >= pending_end_) return;
  struct Probe {
    uint32_t address;
    uint32_t data;
    bool exempt;
  };
  int port = int(random_() % uint32_t(ports_));
  const Probe probes[] = {
      {port_base(port) + kPortDeadline, 34000, false},
      {kRegHandoverCycle, 36000, false},
      {kRegTableIndex, 0, false},
      {kRegTableCommand, uint32_t(kTableVlan), false},
      {kRegCommit, kCommitArm, false},
      {written_.begin()->first, written_.begin()->second, false},
      {kRegIrqEnable, 0, true},
      {kRegStatIndex, 0, true},
  };
  const Probe& probe = probes[random_() % (sizeof(probes) / sizeof(probes[0]))];
  uint32_t response = 0;
  uint64_t cycle = write_at(harness_.cycle(), probe.address, probe.data, &response);
  bool refused = !probe.exempt && cycle > commit_cycle_ && cycle < pending_end_;
  harness_.check(response == (refused ? 2u : 0u),
                 "write 0x%04x data 0x%08x in cycle %llu while a commit is pending (until %llu): "
                 "bresp %u, expected %u",
                 probe.address, probe.data, (unsigned long long)cycle,
                 (unsigned long long)pending_end_, response, refused ? 2u : 0u);
}

void ModeTest::probe_pending() {
  check_commit_status("after COMMIT");
  probe_writes();

  // Before the replay, then across a frame start the commit missed, then during the replay.
  uint64_t now = harness_.cycle();
  if (apply_start_ > now + 300) {
    harness_.run(random_() % (apply_start_ - now - 200));
    check_commit_status("while armed");
    probe_writes();
  }
  uint64_t missed = (commit_cycle_ / kFrameCycles + 1) * kFrameCycles;
  if (missed < apply_start_ && harness_.cycle() < missed + 20) {
    harness_.run(missed + 20 - harness_.cycle());
    check_commit_status("after the frame start the commit missed");
  }
  if (pending_end_ > apply_start_ + 40 && harness_.cycle() < apply_start_) {
    harness_.run(apply_start_ + random_() % (pending_end_ - apply_start_ - 20) - harness_.cycle());
    check_commit_status("during the replay");
  }
}

// Waits for the end of the replay, then every shadow that the apply took still reads as written.
void ModeTest::wait_applied() {
  if (!pending_) return;
  if (harness_.cycle() < pending_end_) harness_.run(pending_end_ - harness_.cycle());
  check_commit_status("after the apply");
  pending_ = false;
  for (uint32_t address : applied_registers_) {
    uint32_t seen = harness_.read(address);
    harness_.check(seen == written_[address], "register 0x%04x reads 0x%08x after its apply, "
                   "0x%08x was written", address, seen, written_[address]);
  }
  applied_registers_.clear();
}

void ModeTest::round() {
  wait_applied();
  if (random_() % 3 == 0) check_rows();
  harness_.run(random_() % 12000);

  int count = random_() % 10 == 0 ? 0 : 1 + int(random_() % kChangesMax);
  for (int i = 0; i < count; i++) stage(next_kind());
  if (random_() % 4 == 0) commit_clear();

  // Now, at F - 3 (applied at F), at F - 2 (applied a frame later), or a frame later.
  uint64_t now = harness_.cycle();
  uint64_t next_start = (now / kFrameCycles + 1) * kFrameCycles;
  switch (random_() % 8) {
    case 0:
    case 1:
    case 2:
      commit_at(now);
      break;
    case 3:
    case 4:
    case 5: {
      uint64_t aim = next_start - (aim_missed_ ? 2 : 3);
      aim_missed_ = !aim_missed_;
      if (aim < now + kCommitMargin) aim += kFrameCycles;
      commit_at(aim);
      break;
    }
    default:
      commits_deferred_++;
      harness_.run(next_start + 1000 + random_() % 20000 - now);
      stage(next_kind());
      check_commit_status("with rows waiting for a COMMIT");
      commit_at(harness_.cycle());
      break;
  }
  probe_pending();
}

// TRAFFIC
void ModeTest::pick_uplink_mode() {
  UplinkMac& uplink = harness_.uplink();
  uplink.set_rate_25g(random_() % 2);
  switch (random_() % 5) {
    case 0: uplink_mode_ = ReadyMode::Stalled; break;
    case 1: uplink_mode_ = ReadyMode::LineRate; break;
    case 2: uplink_mode_ = ReadyMode::Always; break;
    default:
      uplink_mode_ = ReadyMode::Random;
      uplink.set_ready_percent(30 + int(random_() % 60));
      break;
  }
  uplink.set_mode(uplink_mode_);
}

// With tready high, a frame that waited since the previous first beat starts as soon as the
// pacer credit allows, and the first of such a run may lose one cycle.
void ModeTest::check_pacing() {
  const std::vector<PacedStart>& starts = harness_.uplink().paced_starts();
  bool waited_before = false;
  for (size_t i = 1; i < starts.size(); i++) {
    const PacedStart& start = starts[i];
    bool waited = start.select_cycle == starts[i - 1].cycle + 1;
    if (waited) {
      uint64_t late = start.cycle - start.allowed_cycle;
      harness_.check(late <= (waited_before ? 0u : 1u),
                     "frame of %u bytes started in cycle %llu, %llu cycles after the pacer "
                     "allowed it (uplink_25g %d)",
                     start.length, (unsigned long long)start.cycle, (unsigned long long)late,
                     harness_.uplink_25g());
      paced_starts_++;
    }
    waited_before = waited;
  }
}

// Frames end well before the frame does, so none is in progress at an apply of PORT_CTRL,
// where the interface note leaves the outcome free.
void ModeTest::send_frames(int port, uint64_t frame) {
  uint32_t step = harness_.framer(port).rate_low() ? 4 : 1;
  uint32_t used = 0;
  while (true) {
    int id = int(random_() % kIdsPerPort);
    FrameSpec spec;
    spec.terminal = kIdTerminals[id];
    spec.alloc = kAllocs[id];
    spec.vid = kVidBase + int(random_() % kVids);
    switch (random_() % 10) {
      case 0: spec.format = TagFormat::Untagged; break;
      case 1: spec.format = TagFormat::Dot1adStagOnly; break;
      case 2: spec.format = TagFormat::Dot1adStagCtag; break;
      default: spec.format = TagFormat::Dot1q; break;
    }
    spec.pcp = int(random_() % 8);
    spec.dei = random_() % 3 == 0;
    switch (random_() % 10) {
      case 0:
      case 1:
      case 2:
      case 3: spec.length = 64 + random_() % 64; break;
      case 4:
      case 5:
      case 6: spec.length = 128 + random_() % 512; break;
      default: spec.length = 640 + random_() % 883; break;
    }
    uint32_t idle = random_() % 600;
    uint32_t cost = idle + (spec.length + 3) / 4 * step;
    if (used + cost > kTrafficCycles) break;
    used += cost;

    spec.id = next_frame_id();
    FramerItem item = frame_item(spec, build_frame(spec, random_), idle);
    for (FramerWord& word : item.words) word.frame_tag = int(frame & 3);
    harness_.framer(port).send(item);
    frame_ids_.push_back(spec.id);
    frames_sent_++;
  }
}

void ModeTest::schedule_reports(int port, uint64_t frame) {
  for (int id = 0; id < kIdsPerPort; id++) {
    if (random_() % 3 == 0) continue;
    uint64_t cycle = frame * kFrameCycles + kReportFirst + random_() % (kReportLast - kReportFirst);
    bench_.framer(port).schedule(
        cycle, queue_report_word(kIdTerminals[id], kAllocs[id], int(frame & 3), random_() % 6000));
  }
}

void ModeTest::traffic(uint64_t cycle) {
  uint64_t frame = cycle / kFrameCycles;
  uint64_t frame_cycle = cycle % kFrameCycles;
  if (frame < traffic_first_ || frame > traffic_last_ || traffic_last_ == 0) return;
  if (frame_cycle == 0) {
    if (uplink_mode_ == ReadyMode::Always) check_pacing();
    harness_.uplink().clear_starts();
    pick_uplink_mode();
    count_scales(frame + 1);
  }
  if (frame_cycle == kTrafficStart) {
    for (int p = 0; p < ports_; p++) {
      send_frames(p, frame);
      schedule_reports(p, frame);
    }
  }
}

// Congestion scales of the groups in use, as the pass of each map computed them.
void ModeTest::count_scales(uint64_t map_frame) {
  const PortMap* map = bench_.model().map(0, map_frame);
  if (map == nullptr || !map->built) return;
  for (int g = 0; g < kScaledGroups; g++) {
    scales_zero_ += map->scale[g] == 0 ? 1 : 0;
    scales_between_ += map->scale[g] > 0 && map->scale[g] < kScaleOne ? 1 : 0;
  }
}

// CHECKS
void ModeTest::check_rows() {
  for (int p = 0; p < ports_; p++) {
    for (int id = 0; id < kIdsPerPort; id++) {
      if (id > 0 && kIdTerminals[id] == kIdTerminals[id - 1]) continue;
      bench_.check_terminal_row(p, kIdTerminals[id]);
    }
  }
  bench_.check_irq();
}

// Per-VLAN color counters of every frame sent, read once the traffic has drained.
void ModeTest::check_vlan_counters() {
  StatsModel stats;
  for (uint64_t id : frame_ids_) {
    const Frame* frame = harness_.model().frame_by_id(id);
    if (frame == nullptr) {
      harness_.fail(harness_.cycle(), "frame %llu unknown to the model", (unsigned long long)id);
      continue;
    }
    stats.add_frame(*frame);
  }
  const char* names[kVlanCounters] = {"green bytes",  "green frames", "yellow bytes",
                                      "yellow frames", "red bytes",    "red frames"};
  for (int v = 0; v < kVids; v++) {
    int vid = kVidBase + v;
    harness_.write(kRegStatIndex, uint32_t(vid));
    harness_.write(kRegStatCommand, 0);
    harness_.run(kStatVlanDone);
    StatRow expected = stats.vlan_row(vid, harness_.cycle());
    for (int i = 0; i < kVlanCounters; i++) {
      uint64_t low = harness_.read(kRegStatData0 + 8 * uint32_t(i));
      uint64_t high = harness_.read(kRegStatData0 + 8 * uint32_t(i) + 4);
      uint64_t seen = high << 32 | low;
      harness_.check(seen == expected.value[i], "VID %d %s: expected %llu, seen %llu", vid,
                     names[i], (unsigned long long)expected.value[i], (unsigned long long)seen);
    }
  }
}

std::string ModeTest::summary() const {
  char text[640];
  int length = snprintf(text, sizeof(text),
                        "%d commits (%d at F - 3, %d at F - 2, %d deferred, %d empty), %d rows "
                        "replayed, %d pending reads, %llu frames sent, %d paced starts, %d "
                        "scales between and %d at zero, changes:",
                        commits_, commits_at_lead_, commits_missed_, commits_deferred_,
                        commits_empty_, rows_replayed_, pending_probes_,
                        (unsigned long long)frames_sent_, paced_starts_, scales_between_,
                        scales_zero_);
  for (int kind = 0; kind < kChangeKinds && length < int(sizeof(text)); kind++) {
    length += snprintf(text + length, sizeof(text) - size_t(length), "%s %s %d",
                       kind == 0 ? "" : ",", kChangeNames[kind], changes_[kind]);
  }
  return text;
}

int ModeTest::run(const char* name) {
  harness_.set_watchdog(40 * kFrameCycles);
  bench_.set_ready_percent(85);
  harness_.uplink().record_starts(true);
  configure();

  traffic_first_ = bench_.frame() + 1;
  traffic_last_ = traffic_first_ + kTrafficFrames - 1;
  plan_delimiter_faults();
  while (bench_.frame() + 1 < traffic_last_) round();
  wait_applied();

  // Let the last maps go out, then drain the frame path.
  bench_.run_to(traffic_last_ + 2, 100);
  harness_.uplink().set_mode(ReadyMode::Always);
  drain(harness_);
  check_counters(harness_);
  for (int i = 0; i < kPolicers; i++) check_policer_state(harness_, i);
  for (int p = 0; p < ports_; p++) {
    uint32_t seen = harness_.read(port_base(p) + kPortReportsIgnored);
    harness_.check(seen == bench_.model().reports_ignored(p),
                   "port %d REPORTS_IGNORED %u, expected %u", p, seen,
                   bench_.model().reports_ignored(p));
  }
  check_rows();
  check_vlan_counters();

  std::string note = summary() + "; " + color_note(harness_);
  char maps[160];
  snprintf(maps, sizeof(maps), "; %llu maps with %llu grants compared",
           (unsigned long long)bench_.maps_compared(),
           (unsigned long long)bench_.grants_compared());
  return harness_.finish(name, note + maps);
}

int test_modes_random(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  ModeTest test(harness, bench, uint32_t(harness.random()()));
  return test.run("modes_random");
}

}  // namespace

bool run_modes_test(const std::string& name, Harness& harness, int* status) {
  if (name != "modes_random") return false;
  *status = test_modes_random(harness);
  return true;
}

}  // namespace ask
