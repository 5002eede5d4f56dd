#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "grant_bench.h"
#include "grant_framer.h"
#include "harness.h"
#include "stats_model.h"
#include "stat_window.h"
#include "stats_tests.h"
#include "stimulus.h"
#include "traffic.h"

namespace ask {

namespace {

constexpr uint64_t kBytesPerCycle = uint64_t(1) << 32;
constexpr uint32_t kLargeDemand = 1000000;  // words
constexpr uint64_t kDeadlineCap = 38280;

class StatWindow : public StatAccess {
 public:
  explicit StatWindow(Harness& harness) : StatAccess(harness) {}

  // Writes STAT_INDEX, then STAT_CMD once the harness reaches the cycle
  // given, waits for stat_busy to fall and returns the write cycle W.
  uint64_t command(bool id_table, uint32_t row, bool clear, uint64_t post_cycle = 0) {
    write(kRegStatIndex, row);
    if (post_cycle > harness_.cycle()) harness_.run(post_cycle - harness_.cycle());
    uint32_t value = (id_table ? kStatTableId : 0) | (clear ? kStatClear : 0);
    auto command = post(kRegStatCommand, value);
    harness_.wait_until([&] { return command->done; }, 2000, "the statistics command");
    harness_.check(command->response == 0, "STAT_CMD 0x%x for row %u: SLVERR", value, row);
    if (post_cycle > 0) last_post_delay_ = command->write_cycle - post_cycle;
    wait_idle(command->write_cycle, id_table ? kStatIdDone : kStatVlanDone);
    return command->write_cycle;
  }

  StatRow vlan(int vid, bool clear = false, uint64_t* write_cycle = nullptr) {
    uint64_t cycle = command(false, uint32_t(vid), clear);
    if (write_cycle != nullptr) *write_cycle = cycle;
    return data(kVlanCounters);
  }

  StatRow id(int port, int alloc, bool clear = false, uint64_t* write_cycle = nullptr) {
    uint64_t cycle = command(true, id_row_number(port, alloc), clear);
    if (write_cycle != nullptr) *write_cycle = cycle;
    return data(kIdCounters);
  }

  static uint32_t id_row_number(int port, int alloc) { return uint32_t(512 * port + alloc); }
  uint64_t last_post_delay() const { return last_post_delay_; }

 private:
  uint64_t last_post_delay_ = 1;
};

const char* kVlanNames[kVlanCounters] = {"green bytes",  "green frames", "yellow bytes",
                                         "yellow frames", "red bytes",    "red frames"};
const char* kIdNames[kIdCounters] = {"granted words", "granted frames"};

bool compare_row(Harness& harness, const char* what, int row_number, const StatRow& expected,
                 const StatRow& seen, int counters, uint64_t cycle) {
  bool same = true;
  for (int i = 0; i < counters; i++) {
    const char* name = counters == kVlanCounters ? kVlanNames[i] : kIdNames[i];
    harness.check(seen.value[i] == expected.value[i],
                  "%s %d %s: expected %llu, seen %llu (snapshot at cycle %llu)", what, row_number,
                  name, (unsigned long long)expected.value[i], (unsigned long long)seen.value[i],
                  (unsigned long long)cycle);
    same = same && seen.value[i] == expected.value[i];
  }
  return same;
}

// Adds the decided frames sent by the test to the statistics model.
uint64_t count_frames(Harness& harness, StatsModel& stats, const std::vector<uint64_t>& ids) {
  uint64_t counted = 0;
  for (uint64_t id : ids) {
    Frame* frame = harness.model().frame_by_id(id);
    if (frame == nullptr) {
      harness.fail(harness.cycle(), "frame %llu unknown to the model", (unsigned long long)id);
      continue;
    }
    counted += stats.add_frame(*frame) ? 1 : 0;
  }
  return counted;
}

struct PolicerPlan {
  uint64_t cir;
  uint64_t pir;
  uint64_t cbs;
  uint64_t pbs;
  bool red_drop;
};

// Policers 0 to 4: green, yellow, re-marked red, dropped red, and a mix.
void stat_policers(Harness& harness) {
  PolicerPlan plans[] = {{kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, false},
                         {0, kRateUnlimited, 0, kBurstMax, false},
                         {0, 0, 0, 0, false},
                         {0, 0, 0, 0, true},
                         {6 * kBytesPerCycle, 12 * kBytesPerCycle, 4096, 8192, true}};
  for (int i = 0; i < 5; i++) {
    const PolicerPlan& plan = plans[i];
    harness.table_write(kTablePolicerConfig, uint32_t(i),
                        policer_row(plan.cir, plan.pir, plan.cbs, plan.pbs, plan.red_drop, false,
                                    true));
  }
}

}  // namespace

// PER-VLAN COUNTERS UNDER LINE-RATE TRAFFIC
int test_stats_vlan(Harness& harness) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = {200, 201, 202, 203, 204, 205, 206, 208, 210};
  setup.policers = 5;
  setup.queues = 1;
  open_setup(harness, setup);
  stat_policers(harness);

  // VID to policer and queue. Queue 1 refuses everything.
  struct VlanPlan {
    int vid;
    int policer;
    int queue;
  };
  VlanPlan plans[] = {{200, 0, 0}, {201, 1, 0}, {202, 2, 0}, {203, 3, 0}, {204, 4, 0},
                      {205, 0, 1}, {206, 1, 1}, {208, 0, 0}, {210, 4, 0}};
  for (const VlanPlan& plan : plans) {
    harness.table_write(kTableVlan, uint32_t(plan.vid),
                        vlan_row(plan.policer, plan.queue, plan.queue, 0, false, false));
  }
  harness.table_write(kTableQueueAdmission, 1, queue_admission_row(0, 0, 0, 0));
  harness.table_write(kTableQueueScheduling, 1, scheduling_row(9600, 0));
  harness.commit_and_wait();

  StatWindow window(harness);
  StatsModel stats;
  std::vector<uint64_t> ids;
  std::mt19937& random = harness.random();
  const int counted_vids[] = {200, 201, 202, 203, 204, 205, 206};

  // Mixed colours and drop reasons, 64-byte frames back to back.
  for (int p = 0; p < ports; p++) {
    for (int i = 0; i < 700; i++) {
      int choice = int(random() % 20);
      FrameSpec spec = tagged(counted_vids[random() % 7], 64, int(random() % 4));
      if (choice == 0) {
        spec.vid = 207;  // no valid row
      } else if (choice == 1) {
        spec.vid = 208;
        spec.fcs_error = true;
      } else if (choice == 2) {
        spec.vid = 208;
        spec.length = 16 + random() % 48;
      } else if (choice == 3) {
        spec.vid = 208;
        spec.length = 1523 + random() % 100;
      } else if (choice == 4) {
        spec.vid = 208;
        spec.terminal = 6;  // no membership row
      } else if (choice == 5) {
        spec.format = TagFormat::Untagged;  // the terminal default, VID 200
      } else if (choice == 6) {
        FrameSpec cut = tagged(208, 200, 0);
        cut.id = next_frame_id();
        FramerItem open_frame = frame_item(cut, build_frame(cut, random), 0);
        open_frame.words.resize(8);
        harness.framer(p).send(open_frame);
      }
      uint64_t id = send_frame(harness, p, spec);
      if (spec.length >= 64) ids.push_back(id);
    }
  }
  harness.wait_until([&] { return harness.traffic_idle(); }, 400000, "the framers");

  // Every frame on one VLAN.
  for (int p = 0; p < ports; p++) {
    for (int i = 0; i < 500; i++) ids.push_back(send_frame(harness, p, tagged(210, 64, p)));
  }
  harness.wait_until([&] { return harness.traffic_idle(); }, 400000, "the framers");
  drain(harness);
  check_counters(harness);
  uint64_t counted = count_frames(harness, stats, ids);

  // Every colour and both kinds of refusal must have reached the counters.
  StatRow total;
  for (int vid : {200, 201, 202, 203, 204, 205, 206, 210}) {
    StatRow row = stats.vlan_row(vid, harness.cycle());
    for (int i = 0; i < kVlanCounters; i++) total.value[i] += row.value[i];
  }
  harness.check(total.value[kGreenFrames] > 0 && total.value[kYellowFrames] > 0 &&
                    total.value[kRedFrames] > 0,
                "the traffic did not give every colour");
  harness.check(stats.vlan_row(205, harness.cycle()).value[kGreenFrames] > 0 &&
                    stats.vlan_row(206, harness.cycle()).value[kYellowFrames] > 0,
                "no refused frame was counted");

  // Whole rows with a clear, then the rows again.
  const int read_vids[] = {0, 1, 200, 201, 202, 203, 204, 205, 206, 207, 208, 209, 210, 4095};
  int mismatched = 0;
  for (int vid : read_vids) {
    uint64_t write_cycle = 0;
    StatRow seen = window.vlan(vid, true, &write_cycle);
    StatRow expected = stats.vlan_row(vid, write_cycle + kStatVlanLag);
    if (!compare_row(harness, "VID", vid, expected, seen, kVlanCounters, write_cycle)) mismatched++;
    stats.clear_vlan(vid, write_cycle + kStatVlanLag);
  }
  harness.run(100);
  for (int vid : read_vids) {
    StatRow seen = window.vlan(vid);
    compare_row(harness, "VID after clear", vid, StatRow(), seen, kVlanCounters, harness.cycle());
  }

  // Rows out of range.
  window.write(kRegStatIndex, 4096);
  window.write(kRegStatCommand, 0, false);
  window.write(kRegStatIndex, uint32_t(512 * harness.sizes().num_ports));
  window.write(kRegStatCommand, kStatTableId, false);
  if (harness.sizes().allocs_per_port < 512) {
    window.write(kRegStatIndex, uint32_t(harness.sizes().allocs_per_port));
    window.write(kRegStatCommand, kStatTableId, false);
  }

  char note[200];
  snprintf(note, sizeof(note), "%llu frames counted per VLAN (%llu green, %llu yellow, %llu red), "
           "%d rows differ", (unsigned long long)counted,
           (unsigned long long)total.value[kGreenFrames],
           (unsigned long long)total.value[kYellowFrames],
           (unsigned long long)total.value[kRedFrames], mismatched);
  return harness.finish("stats_vlan", note);
}

// READ AND CLEAR MEETING UPDATES OF THE SAME ROW
int test_stats_race(Harness& harness) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = {220, 221};
  setup.policers = 5;
  open_setup(harness, setup);
  stat_policers(harness);
  harness.table_write(kTableVlan, 220, vlan_row(0, 0, 0, 0, false, false));
  harness.table_write(kTableVlan, 221, vlan_row(4, 0, 0, 0, false, false));
  harness.commit_and_wait();

  StatWindow window(harness);
  StatsModel stats;
  std::vector<uint64_t> ids;
  std::mt19937& random = harness.random();

  struct Command {
    uint64_t write_cycle;
    int vid;
    bool clear;
    StatRow seen;
  };
  std::vector<Command> commands;
  const uint64_t period = 16;
  const int repeats = 3;

  // One port updates the row once every 16 cycles, four ports once every four.
  for (int phase = 0; phase < 2; phase++) {
    int vid = phase == 0 ? 220 : 221;
    int active = phase == 0 ? 1 : ports;
    std::map<uint64_t, int> hits;
    for (int p = 0; p < active; p++) {
      for (int i = 0; i < 1200; i++) {
        ids.push_back(send_frame(harness, p, tagged(vid, 64, int(random() % 4))));
      }
    }
    harness.run(200);
    uint64_t delay = 1;
    int issued = 0;
    for (int round = 0; round < 400 && harness.framer(0).busy(); round++) {
      uint64_t target = 2 * period;
      for (uint64_t offset = 0; offset < 2 * period && target == 2 * period; offset++) {
        if (hits[offset] < repeats) target = offset;
      }
      if (target == 2 * period) break;
      bool clear = target >= period;
      uint64_t base = harness.cycle() + 40;
      uint64_t wanted = base + (target + period - (base + delay) % period) % period;
      uint64_t write_cycle = window.command(false, uint32_t(vid), clear, wanted);
      delay = window.last_post_delay();
      StatRow seen = window.data(kVlanCounters);
      commands.push_back({write_cycle, vid, clear, seen});
      hits[write_cycle % period + (clear ? period : 0)]++;
      issued++;
    }
    harness.wait_until([&] { return harness.traffic_idle(); }, 400000, "the framers");
    int covered = 0;
    for (uint64_t offset = 0; offset < 2 * period; offset++) {
      covered += hits[offset] >= repeats ? 1 : 0;
    }
    harness.check(covered == int(2 * period),
                  "VID %d: only %d of %llu read and clear offsets were hit %d times", vid, covered,
                  (unsigned long long)(2 * period), repeats);
    printf("VID %d: %d commands over %d ports, %d of %llu offsets hit %d times\n", vid, issued,
           active, covered, (unsigned long long)(2 * period), repeats);
  }
  drain(harness);
  check_counters(harness);
  count_frames(harness, stats, ids);

  // Replay the commands in order, so each clear applies from its own snapshot.
  int wrong = 0;
  std::map<uint64_t, int> wrong_by_offset;
  std::set<uint64_t> update_offsets;
  for (const Command& command : commands) {
    uint64_t snapshot = command.write_cycle + kStatVlanLag;
    for (uint64_t update : stats.vlan_update_cycles(command.vid)) {
      if (update + 8 >= snapshot && update <= snapshot + 8) {
        update_offsets.insert(update + 8 - snapshot);
      }
    }
    StatRow expected = stats.vlan_row(command.vid, snapshot);
    if (expected != command.seen) {
      wrong++;
      wrong_by_offset[command.write_cycle % period + (command.clear ? period : 0)]++;
      compare_row(harness, command.clear ? "VID (read and clear)" : "VID", command.vid, expected,
                  command.seen, kVlanCounters, snapshot);
    } else {
      harness.count_check();
    }

    // Bytes and frames of one colour come from one snapshot.
    for (int c = 0; c < kVlanCounters; c += 2) {
      harness.check(command.seen.value[c] == 64 * command.seen.value[c + 1],
                    "VID %d: %s %llu and %s %llu in one snapshot do not belong together",
                    command.vid, kVlanNames[c], (unsigned long long)command.seen.value[c],
                    kVlanNames[c + 1], (unsigned long long)command.seen.value[c + 1]);
    }
    if (command.clear) stats.clear_vlan(command.vid, snapshot);
  }
  harness.check(update_offsets.size() == 17,
                "updates met the snapshot cycle at only %zu of the offsets -8 to +8",
                update_offsets.size());

  // Whatever the clears left must be in the rows now.
  for (int vid : {220, 221}) {
    uint64_t write_cycle = 0;
    StatRow seen = window.vlan(vid, false, &write_cycle);
    compare_row(harness, "VID at the end", vid, stats.vlan_row(vid, write_cycle + kStatVlanLag),
                seen, kVlanCounters, write_cycle);
  }
  for (const auto& [offset, count] : wrong_by_offset) {
    printf("%s with W mod %llu = %llu: %d snapshots differ from the model\n",
           offset >= period ? "read and clear" : "read", (unsigned long long)period,
           (unsigned long long)(offset % period), count);
  }
  char note[160];
  snprintf(note, sizeof(note), "%zu commands, %d snapshots differ from the model", commands.size(),
           wrong);
  return harness.finish("stats_race", note);
}

namespace {

// Charges of the selected maps, one record per cycle from S + 3, taken from
// the grant model once the bench has settled which map each port selected.
class GrantCharges {
 public:
  GrantCharges(Harness& harness, GrantModel& model) : harness_(harness), model_(model) {
    selected_.resize(harness.sizes().num_ports);
    harness.add_monitor([this](uint64_t cycle) { sample(cycle); });
  }

  // Adds every map selected up to the cycle given. Returns false when a map is still unsettled.
  bool charge(StatsModel& stats, uint64_t until) {
    bool settled = true;
    for (int p = 0; p < int(selected_.size()); p++) {
      for (auto& [frame, selection] : selected_[p]) {
        if (selection.charged || selection.cycle > until) continue;
        const PortMap* map = model_.map(p, frame);
        if (map == nullptr) {
          selection.charged = true;
          continue;
        }
        if (!map->selection_known) {
          settled = false;
          continue;
        }
        selection.charged = true;
        counts_[int(map->selection)]++;
        if (map->selection == Selection::Empty) continue;
        for (size_t k = 0; k < map->grants.size(); k++) {
          const Grant& grant = map->grants[k];
          stats.add_grant(p, grant.alloc, grant.size, selection.cycle + kStatChargeDelay + k);
        }
      }
    }
    return settled;
  }

  // Selection cycle S of the map for a frame, or zero before it is known.
  uint64_t selection_cycle(int port, uint64_t frame) const {
    auto found = selected_[port].find(frame);
    return found == selected_[port].end() ? 0 : found->second.cycle;
  }
  uint64_t maps(Selection selection) const {
    auto found = counts_.find(int(selection));
    return found == counts_.end() ? 0 : found->second;
  }

 private:
  struct Selected {
    uint64_t cycle = 0;
    bool charged = false;
  };

  void sample(uint64_t cycle) {
    uint64_t frame_cycle = cycle % kFrameCycles;
    for (int p = 0; p < int(selected_.size()); p++) {
      uint64_t deadline = harness_.registers().value(port_base(p) + kPortDeadline);
      deadline = std::min<uint64_t>(deadline, kDeadlineCap);
      if (frame_cycle == deadline) selected_[p][cycle / kFrameCycles + 2].cycle = cycle;
    }
  }

  Harness& harness_;
  GrantModel& model_;
  std::vector<std::map<uint64_t, Selected>> selected_;
  std::map<int, uint64_t> counts_;
};

Profile stat_profile(int terminal, uint32_t fixed, uint32_t maximum, int weight) {
  Profile profile;
  profile.terminal = terminal;
  profile.fixed = fixed;
  profile.maximum = maximum;
  profile.weight = weight;
  profile.mode = 0;
  profile.enable = true;
  return profile;
}

}  // namespace

// PER-ID GRANT COUNTERS
int test_stats_grant(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  GrantCharges charges(harness, bench.model());
  StatWindow window(harness);
  StatsModel stats;
  int ports = bench.ports();
  const int per_port = 8;
  const uint64_t last_frame = 13;

  // Fixed words and a demand far above the maximum, so a full map grants
  // every ID its maximum and a fallback map only its fixed words and poll.
  std::vector<std::vector<int>> allocs(ports);
  std::vector<std::vector<int>> terminals(ports);
  for (int p = 0; p < ports; p++) {
    for (int k = 0; k < per_port; k++) {
      int alloc = 20 * k + p + 1;
      int terminal = 3 * k + p;
      allocs[p].push_back(alloc);
      terminals[p].push_back(terminal);
      uint32_t fixed = 200 + 50 * uint32_t(k);
      bench.write_profile(p, alloc, stat_profile(terminal, fixed, 3000 + 100 * uint32_t(k), 1 + k));
    }
  }
  for (uint64_t frame = 1; frame <= last_frame; frame++) {
    for (int p = 0; p < ports; p++) {
      for (int k = 0; k < per_port; k++) {
        uint64_t cycle = frame * kFrameCycles + 15000 + 40 * uint64_t(k) + uint64_t(p);
        bench.framer(p).schedule(cycle, queue_report_word(terminals[p][k], allocs[p][k],
                                                          int(frame & 3), kLargeDemand));
      }
    }
  }

  // Distinct deadlines, so each port's charges can be met on their own.
  for (int p = 0; p < ports; p++) bench.write_port(p, kPortDeadline, 33000 + 400 * uint32_t(p));
  bench.commit();
  bench.run_to(3, 37000);
  uint32_t pass = bench.read_pass_cycles();
  printf("PASS_CYCLES %u\n", pass);

  struct Command {
    uint64_t write_cycle;
    int port;
    int alloc;
    bool clear;
    StatRow seen;
  };
  std::vector<Command> commands;
  auto read_all = [&](bool clear) {
    for (int p = 0; p < ports; p++) {
      for (int alloc : allocs[p]) {
        uint64_t write_cycle = 0;
        StatRow seen = window.id(p, alloc, clear, &write_cycle);
        commands.push_back({write_cycle, p, alloc, clear, seen});
      }
    }
  };
  read_all(false);

  // Deadlines below the pass, so that full maps miss them: port 3 for frames 4
  // to 7, port 2 for frames 4 and 5, and port 1 for frame 4 at half the pass.
  struct Late {
    int port;
    uint32_t deadline;
    uint64_t last_frame;
  };
  std::vector<Late> late = {{3, pass - 2, 7}, {2, pass > 1000 ? pass - 1000 : pass / 2, 5},
                            {1, pass / 2, 4}};
  bench.run_to(3, 37500);
  for (const Late& entry : late) {
    bench.write_port(entry.port, kPortDeadline, entry.deadline);
    for (uint64_t frame = 6; frame <= entry.last_frame + 2; frame++) {
      bench.model().expect_selection(entry.port, frame, Selection::Either);
    }
  }
  bench.commit();
  auto restore_deadlines = [&](uint64_t frame) {
    bool restored = false;
    for (const Late& entry : late) {
      if (entry.last_frame == frame) {
        bench.write_port(entry.port, kPortDeadline, 33000 + 400 * uint32_t(entry.port));
        restored = true;
      }
    }
    if (restored) bench.commit();
  };

  // Commands aimed at one charge of each port, from four cycles before it to three after.
  std::map<int, int> offsets_hit;
  for (uint64_t frame = 4; frame < last_frame - 1; frame++) {
    std::vector<std::pair<uint64_t, int>> order;
    for (int p = 0; p < ports; p++) {
      uint64_t deadline = harness.registers().value(port_base(p) + kPortDeadline);
      order.push_back({frame * kFrameCycles + std::min<uint64_t>(deadline, kDeadlineCap), p});
    }
    std::sort(order.begin(), order.end());
    for (const auto& [selection, p] : order) {
      const PortMap* map = bench.model().map(p, frame + 2);
      if (map == nullptr) continue;
      const std::vector<Grant>& grants = map->grants.empty() ? map->full_grants : map->grants;
      if (grants.size() < 3) continue;
      size_t position = size_t(frame + uint64_t(p)) % grants.size();
      int alloc = grants[position].alloc;
      int offset = int((frame * 3 + uint64_t(p)) % 8) - 4;
      uint64_t charge = selection + kStatChargeDelay + position;
      uint64_t wanted = charge + uint64_t(int64_t(offset)) - window.last_post_delay();
      if (wanted < harness.cycle() + 30) continue;
      bool clear = (frame + uint64_t(p)) % 2 == 0;
      uint64_t write_cycle = window.command(true, StatWindow::id_row_number(p, alloc), clear,
                                            wanted);
      StatRow seen = window.data(kIdCounters);
      commands.push_back({write_cycle, p, alloc, clear, seen});
      offsets_hit[int(int64_t(write_cycle) - int64_t(charge))]++;
    }
    bench.run_to(frame, 37500);
    restore_deadlines(frame);
    bench.run_to(frame + 1, 2000);
    if (frame % 3 == 0) read_all(frame % 2 == 0);
  }
  bench.run_to(last_frame, 37500);
  read_all(false);
  bench.run_to(last_frame + 1, 37500);

  // Replay in order against the charges of the maps that went out.
  bool settled = charges.charge(stats, commands.back().write_cycle);
  harness.check(settled, "a map selected before the last command is still unsettled");
  int wrong = 0;
  for (const Command& command : commands) {
    StatRow expected = stats.id_row(command.port, command.alloc, command.write_cycle);
    if (expected != command.seen) {
      if (wrong++ < 20) {
        printf("port %d ID %d %s in cycle %llu: expected %llu words in %llu frames, seen %llu in "
               "%llu\n", command.port, command.alloc, command.clear ? "read and clear" : "read",
               (unsigned long long)command.write_cycle,
               (unsigned long long)expected.value[kGrantedWords],
               (unsigned long long)expected.value[kGrantedFrames],
               (unsigned long long)command.seen.value[kGrantedWords],
               (unsigned long long)command.seen.value[kGrantedFrames]);
      }
      char what[64];
      snprintf(what, sizeof(what), "port %d ID%s", command.port, command.clear ? " (clear)" : "");
      compare_row(harness, what, command.alloc, expected, command.seen, kIdCounters,
                  command.write_cycle);
    } else {
      harness.count_check();
    }
    if (command.clear) stats.clear_id(command.port, command.alloc, command.write_cycle);
  }
  int near = 0;
  for (const auto& [offset, count] : offsets_hit) near += (offset >= -4 && offset <= 3) ? 1 : 0;
  printf("commands met a charge at %d of the offsets -4 to +3\n", near);
  harness.check(near >= 6, "commands met a charge at only %d of the offsets -4 to +3", near);
  harness.check(charges.maps(Selection::Fallback) > 0, "no fallback map was selected");
  char note[200];
  snprintf(note, sizeof(note), "%zu commands, %d differ, maps charged: %llu full, %llu fallback, "
           "%llu empty", commands.size(), wrong, (unsigned long long)charges.maps(Selection::Full),
           (unsigned long long)charges.maps(Selection::Fallback),
           (unsigned long long)charges.maps(Selection::Empty));
  return harness.finish("stats_grant", note);
}

bool run_stats_test(const std::string& name, Harness& harness, int* status) {
  if (name == "stats_vlan") {
    *status = test_stats_vlan(harness);
  } else if (name == "stats_race") {
    *status = test_stats_race(harness);
  } else if (name == "stats_grant") {
    *status = test_stats_grant(harness);
  } else if (name == "uplink_gapless") {
    *status = test_uplink_gapless(harness);
  } else if (name == "reclaim_stress") {
    *status = test_reclaim_stress(harness);
  } else {
    return false;
  }
  return true;
}

}  // namespace ask
