#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "Vask_top.h"
#include "grant_bench.h"
#include "grant_tests.h"
#include "harness.h"
#include "stimulus.h"
#include "signals.h"

namespace ask {

namespace {

constexpr uint32_t kAfterPass = kPassTarget + 1500;
constexpr uint32_t kRowCheckCycle = 2000;
constexpr uint32_t kReportCycle = 5000;
constexpr uint32_t kLargeDemand = 1000000;
constexpr uint32_t kStagingCycle = 15000;  // leaves room to stage a full queue before the frame end

Profile fixed_profile(int terminal, uint32_t fixed) {
  Profile profile;
  profile.terminal = terminal;
  profile.fixed = fixed;
  profile.mode = 1;
  profile.enable = true;
  return profile;
}

Profile class_profile(int terminal, int mode, uint32_t fixed, uint32_t assured,
                      uint32_t non_assured, uint32_t maximum, int weight) {
  Profile profile;
  profile.terminal = terminal;
  profile.mode = mode;
  profile.monitor_step = 200;
  profile.fixed = fixed;
  profile.assured = assured;
  profile.non_assured = non_assured;
  profile.maximum = maximum;
  profile.weight = weight;
  profile.enable = true;
  return profile;
}

uint32_t quiet_value(uint32_t period_log, uint32_t phase, uint32_t length) {
  return period_log | (phase << 8) | (length << 16);
}

// Quiet window of map frame M under a QUIET value, from the placement rule.
uint32_t quiet_words(uint32_t quiet, uint64_t frame) {
  uint32_t length = quiet >> 16;
  uint64_t period = uint64_t(1) << (quiet & 7);
  uint64_t phase = (quiet >> 8) & 0x7F;
  return length > 0 && (frame + period * 128 - phase) % period == 0 ? length : 0;
}

uint32_t overhead_words(uint32_t overhead) {
  return (overhead & 0xFF) + ((overhead >> 8) & 0xFF) + ((overhead >> 16) & 0xFF);
}

// First frame start that a COMMIT written in cycle W can use.
uint64_t apply_frame(uint64_t commit_cycle) {
  return (commit_cycle + 3 + kFrameCycles - 1) / kFrameCycles;
}

// A register value that changes at applies: the value before the first and after each.
struct Timeline {
  uint32_t initial = 0;
  std::map<uint64_t, uint32_t> changes;  // frame of the apply to the value

  uint32_t at(uint64_t frame) const {
    uint32_t value = initial;
    for (const auto& [applied, changed] : changes) {
      if (applied <= frame) value = changed;
    }
    return value;
  }
};

// RATE, QUIET WINDOW, OVERHEAD AND MODE THROUGH COMMITS
// Port 0 drops to the low rate at one apply and is raised again two frames later, while the
// two maps built at the low rate are still due. Port 1 changes its quiet-window schedule, port
// 2 its burst overhead and then its quiet window, and port 3 flips the demand mode of three
// IDs and back for one of them, then drops to the low rate.
int test_commit_rate(Harness& harness) {
  GrantBench bench(harness);
  bench.set_ready_percent(70);
  bench.reset();
  harness.set_watchdog(30 * kFrameCycles);
  int ports = bench.ports();

  std::vector<Timeline> control(ports);
  std::vector<Timeline> quiet(ports);
  std::vector<Timeline> overhead(ports);
  for (int p = 0; p < ports; p++) {
    control[p].initial = 1;
    overhead[p].initial = overhead_value(4, 3, 1);
  }
  std::vector<std::vector<int>> terminals(ports);

  // SETUP
  for (int k = 0; k < 6; k++) {
    bench.write_profile(0, 5 + k, fixed_profile(2 * k + 1, 700 + 100 * uint32_t(k)));
    terminals[0].push_back(2 * k + 1);
  }
  bench.write_profile(0, 40, class_profile(20, 0, 0, 500, 3000, 6000, 10));
  terminals[0].push_back(20);

  quiet[1].initial = quiet_value(1, 0, 300);
  bench.write_port(1, kPortQuiet, quiet[1].initial);
  for (int k = 0; k < 4; k++) bench.write_profile(1, 1 + k, fixed_profile(2 + 2 * k, 2000));

  for (int k = 0; k < 3; k++) {
    bench.write_profile(2, 20 + k, fixed_profile(40 + k, 1500));
    terminals[2].push_back(40 + k);
  }

  const int mode_ids = 6;
  std::vector<Timeline> mode(mode_ids);
  auto port3_profile = [](int k, int mode_value) {
    return class_profile(30 + k, mode_value, 300, 400, 1500, 4000, 5 + k);
  };
  for (int k = 0; k < mode_ids; k++) {
    mode[k].initial = uint32_t(k % 2);
    bench.write_profile(3, 10 + k, port3_profile(k, int(mode[k].initial)));
    terminals[3].push_back(30 + k);
  }
  uint64_t applied = bench.commit();

  // Every ID on a demand gets a report in every frame, whatever its mode.
  uint64_t end = applied + 16;
  for (uint64_t frame = applied + 1; frame <= end; frame++) {
    bench.framer(0).schedule(frame * kFrameCycles + kReportCycle,
                             queue_report_word(20, 40, int(frame & 3), kLargeDemand));
    for (int k = 0; k < mode_ids; k++) {
      bench.framer(3).schedule(frame * kFrameCycles + kReportCycle + 100 * uint32_t(k),
                               queue_report_word(30 + k, 10 + k, int(frame & 3), kLargeDemand));
    }
  }

  // tl_framer_rate_low of every port, sampled in the second cycle of every frame.
  std::map<uint64_t, uint64_t> rate_seen;
  harness.add_monitor([&harness, &rate_seen, ports](uint64_t cycle) {
    if (cycle % kFrameCycles != 1) return;
    rate_seen[cycle / kFrameCycles] = get_bits(harness.top()->tl_framer_rate_low, 0, ports);
  });

  // Delimiters across both switches: one terminal early but on time throughout, one missing in
  // the first frame at each new rate, one out of window in the last frame at the old rate.
  uint64_t drop = applied + 4;
  uint64_t raise = drop + 2;
  bench.framer(0).set_behaviour(5, shifted(-3, 0, ~uint64_t(0)));
  bench.framer(0).set_behaviour(3, absent(drop + 2, drop + 2));
  bench.framer(0).set_behaviour(3, absent(raise + 2, raise + 2));
  bench.framer(0).set_behaviour(7, shifted(6, drop + 1, drop + 1));
  bench.framer(3).set_behaviour(31, absent(raise + 2, raise + 2));

  bench.run_to(applied + 2, kRowCheckCycle);
  for (int p = 0; p < ports; p++) {
    for (int terminal : terminals[p]) bench.check_terminal_row(p, terminal);
  }
  bench.run_to(drop - 1, kAfterPass);
  bench.check_irq();
  bench.clear_irq(0xF0);

  // FIRST COMMIT, THREE CYCLES BEFORE THE FRAME START
  bench.write_port(0, kPortCtrl, 3);
  control[0].changes[drop] = 3;
  quiet[1].changes[drop] = quiet_value(2, 1, 500);
  bench.write_port(1, kPortQuiet, quiet[1].changes[drop]);
  overhead[2].changes[drop] = overhead_value(8, 6, 2);
  bench.write_port(2, kPortOverhead, overhead[2].changes[drop]);
  for (int k = 0; k < 3; k++) {
    mode[k].changes[drop] = 1 - mode[k].initial;
    bench.write_profile(3, 10 + k, port3_profile(k, int(mode[k].changes[drop])));
  }
  uint64_t commit_cycle = drop * kFrameCycles - 3;
  harness.check(apply_frame(commit_cycle) == drop,
                "COMMIT in cycle %llu should apply at frame %llu", (unsigned long long)commit_cycle,
                (unsigned long long)drop);
  uint64_t seen_apply = bench.commit(commit_cycle);
  harness.check(seen_apply == drop, "first apply in frame %llu, expected %llu",
                (unsigned long long)seen_apply, (unsigned long long)drop);
  bench.run_to(drop, kRowCheckCycle);
  for (int p = 0; p < ports; p++) {
    for (int terminal : terminals[p]) bench.check_terminal_row(p, terminal);
  }

  // SECOND COMMIT, TWO CYCLES BEFORE THE FRAME START, SO ONE FRAME LATER
  bench.write_port(0, kPortCtrl, 1);
  control[0].changes[raise] = 1;
  overhead[0].changes[raise] = overhead_value(6, 4, 2);
  bench.write_port(0, kPortOverhead, overhead[0].changes[raise]);
  quiet[1].changes[raise] = quiet_value(0, 0, 120);
  bench.write_port(1, kPortQuiet, quiet[1].changes[raise]);
  quiet[2].changes[raise] = quiet_value(1, 1, 200);
  bench.write_port(2, kPortQuiet, quiet[2].changes[raise]);
  control[3].changes[raise] = 3;
  bench.write_port(3, kPortCtrl, 3);
  mode[0].changes[raise] = mode[0].initial;
  bench.write_profile(3, 10, port3_profile(0, int(mode[0].initial)));
  commit_cycle = (raise - 1) * kFrameCycles - 2;
  harness.check(apply_frame(commit_cycle) == raise,
                "COMMIT in cycle %llu should apply at frame %llu", (unsigned long long)commit_cycle,
                (unsigned long long)raise);
  bench.run_to(drop, kAfterPass);
  bench.check_irq();
  bench.clear_irq(0xF0);
  seen_apply = bench.commit(commit_cycle);
  harness.check(seen_apply == raise, "second apply in frame %llu, expected %llu",
                (unsigned long long)seen_apply, (unsigned long long)raise);

  for (uint64_t frame = raise; frame <= raise + 4; frame++) {
    bench.run_to(frame, kRowCheckCycle);
    for (int p = 0; p < ports; p++) {
      for (int terminal : terminals[p]) bench.check_terminal_row(p, terminal);
    }
    bench.run_to(frame, kAfterPass);
    bench.check_irq();
    bench.clear_irq(0xF0);
  }
  uint64_t last = raise + 5;
  bench.run_to(last, 100);

  // RATE PER FRAME
  // A port switches at the first frame whose map was built after the apply, two frames on.
  int rate_frames = 0;
  for (uint64_t frame = applied + 2; frame < last; frame++) {
    auto seen = rate_seen.find(frame);
    if (seen == rate_seen.end()) {
      harness.fail(harness.cycle(), "no tl_framer_rate_low sample in frame %llu",
                   (unsigned long long)frame);
      continue;
    }
    for (int p = 0; p < ports; p++) {
      bool low = (control[p].at(frame - 2) >> 1) & 1;
      bool seen_low = (seen->second >> p) & 1;
      rate_frames++;
      harness.check(seen_low == low, "port %d frame %llu: tl_framer_rate_low %d, expected %d", p,
                    (unsigned long long)frame, seen_low, low);
    }
    printf("frame %llu: rate_low 0x%llx\n", (unsigned long long)frame,
           (unsigned long long)seen->second);
  }

  // QUIET WINDOWS, OVERHEADS AND POLLS FROM THE REGISTERS OF EACH PASS
  int records_checked = 0;
  for (uint64_t frame = applied + 2; frame < last; frame++) {
    for (int p = 0; p < ports; p++) {
      const std::vector<GrantRecord>* seen = bench.records(p, frame);
      if (seen == nullptr || seen->size() < 2 || seen->front().fallback) {
        harness.fail(harness.cycle(), "port %d frame %llu: no full map with grants", p,
                     (unsigned long long)frame);
        continue;
      }
      uint64_t pass = frame - 2;
      uint32_t window = quiet_words(quiet[p].at(pass), frame);
      uint32_t first_start = window + overhead_words(overhead[p].at(pass));
      records_checked++;
      harness.check(seen->front().size == window && (*seen)[1].start == first_start,
                    "port %d frame %llu: quiet record %u words and first grant at word %u, "
                    "expected %u and %u", p, (unsigned long long)frame, seen->front().size,
                    (*seen)[1].start, window, first_start);
      if (p != 3) continue;
      for (int k = 0; k < mode_ids; k++) {
        bool status_mode = mode[k].at(pass) == 0;
        for (size_t i = 1; i < seen->size(); i++) {
          if ((*seen)[i].alloc != 10 + k) continue;
          harness.check((*seen)[i].report_req == status_mode,
                        "port 3 frame %llu alloc %d: report_req %d, the pass had mode %u",
                        (unsigned long long)frame, 10 + k, (*seen)[i].report_req,
                        mode[k].at(pass));
        }
      }
    }
  }

  char note[160];
  snprintf(note, sizeof(note), "%d port frames of rate_low and %d maps of quiet windows and "
           "overheads checked, ", rate_frames, records_checked);
  return harness.finish("commit_rate", note + compared_note(bench));
}

// PASS START AFTER A REPLAY
// Ports 0 to 2 carry fixed IDs only and port 3 also two IDs on demand, so the pass takes the
// same time in every frame. Every port's DEADLINE sits just above that time, so an apply that
// holds the pass back leaves at least the last map of the pass late.
int test_commit_pass_start(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(30 * kFrameCycles);
  int ports = bench.ports();
  const int per_port = 62;

  std::vector<std::vector<Profile>> profiles(ports);
  for (int p = 0; p < ports; p++) {
    for (int i = 0; i < per_port; i++) {
      profiles[p].push_back(fixed_profile(i / 2, 40 + 7 * uint32_t((i * 13 + p) % 11)));
    }
  }
  profiles[3][0] = class_profile(0, 0, 100, 300, 2000, 5000, 7);
  profiles[3][1] = class_profile(0, 0, 0, 200, 3000, 8000, 20);
  // DEADLINE at the pass target until the tight value below.
  for (int p = 0; p < ports; p++) {
    bench.write_port(p, kPortDeadline, kPassTarget);
    for (int i = 0; i < per_port; i++) bench.write_profile(p, i, profiles[p][i]);
  }
  uint64_t applied = bench.commit();
  for (uint64_t frame = applied + 1; frame < applied + 14; frame++) {
    for (int i = 0; i < 2; i++) {
      bench.framer(3).schedule(frame * kFrameCycles + kReportCycle + 50 * uint32_t(i),
                               queue_report_word(0, i, int(frame & 3), kLargeDemand));
    }
  }

  // PASS TIME WITHOUT ROWS
  uint32_t base_min = ~0u;
  uint32_t base_max = 0;
  for (uint64_t frame = applied + 1; frame <= applied + 3; frame++) {
    bench.run_to(frame, kAfterPass);
    uint32_t cycles = bench.read_pass_cycles();
    base_min = std::min(base_min, cycles);
    base_max = std::max(base_max, cycles);
  }
  printf("PASS_CYCLES without rows staged: %u to %u\n", base_min, base_max);
  harness.check(base_min > 0 && base_max <= kPassTarget, "PASS_CYCLES %u to %u out of range",
                base_min, base_max);

  const uint32_t margin = 256;
  uint32_t deadline = base_max + margin;
  for (int p = 0; p < ports; p++) bench.write_port(p, kPortDeadline, deadline);
  uint64_t tight = bench.commit();
  uint64_t apply = tight + 2;
  for (int p = 0; p < ports; p++) {
    for (uint64_t frame : {apply, apply + 1, apply + 3, apply + 4}) {
      bench.model().expect_selection(p, frame, Selection::Full);
    }
  }

  // STAGED ROWS
  // 250 profile rows, eight of them changed, with six group scaling rows among them.
  struct Staged {
    int table;
    uint32_t index;
    Row row;
  };
  std::vector<Staged> staged;
  for (int p = 0; p < ports; p++) {
    for (int i = 0; i < per_port; i++) {
      Profile profile = profiles[p][i];
      if (p < 2 && i % 8 == 3) profile.fixed += 25;
      staged.push_back({kTableProfile, uint32_t(512 * p + i), profile.row()});
    }
  }
  staged.push_back({kTableProfile, uint32_t(512 * 3 + per_port), fixed_profile(40, 0).row()});
  staged.push_back({kTableProfile, uint32_t(512 * 3 + per_port + 1), fixed_profile(41, 0).row()});
  for (int g = 0; g < 6; g++) {
    staged.insert(staged.begin() + 100 + 2 * g, Staged{kTableGroupScaling, uint32_t(g), Row()});
  }
  int rows = int(staged.size());
  harness.check(rows == kStagedQueueRows, "%d rows staged, wanted a full queue", rows);

  uint64_t frame_start = apply * kFrameCycles;
  std::vector<int> tables;
  for (const Staged& row : staged) tables.push_back(row.table);
  ReplayPlan plan = replay_plan(frame_start, tables);
  const std::vector<uint64_t>& replay = plan.cycles;  // W_k
  uint64_t pass_start = plan.pass_start;
  uint32_t delay = uint32_t(pass_start - frame_start);
  printf("%d rows staged, pass start expected at frame cycle %u\n", rows, delay);
  harness.check(base_max + delay + margin < 34000,
                "the apply would leave the maps of ports without a tight deadline late");

  bench.run_to(apply - 1, kStagingCycle);
  for (const Staged& row : staged) {
    uint32_t response = harness.table_write(row.table, row.index, row.row);
    harness.check(response == 0, "staging of table %d row %u refused", row.table, row.index);
  }
  uint32_t status = harness.read(kRegCommitStatus);
  harness.check(status == uint32_t(rows) << kCommitRowsShift,
                "COMMIT_STATUS 0x%08x with %d rows staged", status, rows);

  // One more staged row does not fit.
  Row spare = fixed_profile(42, 0).row();
  for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * i, spare.word[i]);
  harness.write(kRegTableIndex, uint32_t(512 * 3 + per_port + 2));
  uint32_t response = harness.write(kRegTableCommand, kTableProfile | kTableWrite);
  harness.check(response == 2, "a staging write into a full queue got response %u", response);

  bench.commit(frame_start - 3, false);
  harness.check(harness.registers().armed_pass_start() == pass_start,
                "the register model arms the pass start at %llu, expected %llu",
                (unsigned long long)harness.registers().armed_pass_start(),
                (unsigned long long)pass_start);

  // COMMIT_STATUS DURING THE REPLAY
  // Read in the middle of slots, so each read follows a known number of replayed rows.
  for (int k : {0, 1, 99, 100, 101, 111, 112, 200, rows - 2}) {
    uint64_t cycle = replay[size_t(k)] + kPassRowCycles / 2;
    uint32_t seen = harness.read_at(cycle, kRegCommitStatus);
    uint32_t expected = kCommitPending | (uint32_t(rows - k - 1) << kCommitRowsShift);
    harness.check(seen == expected,
                  "COMMIT_STATUS in cycle %llu after row %d: 0x%08x, expected 0x%08x",
                  (unsigned long long)cycle, k, seen, expected);
  }
  status = harness.read_at(pass_start - 2, kRegCommitStatus);
  harness.check(status == kCommitPending, "COMMIT_STATUS in P - 2 is 0x%08x, expected pending",
                status);
  status = harness.read_at(pass_start, kRegCommitStatus);
  harness.check(status == 0, "COMMIT_STATUS in P is 0x%08x, expected zero", status);

  // PASS TIME WITH THE APPLY
  bench.run_to(apply, kFrameCycles - 1000);
  uint32_t with_apply = bench.read_pass_cycles();
  bench.run_to(apply + 1, kFrameCycles - 1000);
  uint32_t after_apply = bench.read_pass_cycles();
  printf("PASS_CYCLES %u with the apply of %d rows, %u in the frame after\n", with_apply, rows,
         after_apply);
  harness.check(with_apply >= base_min + delay && with_apply <= base_max + delay,
                "PASS_CYCLES %u with the apply, expected %u to %u", with_apply, base_min + delay,
                base_max + delay);
  harness.check(after_apply >= base_min && after_apply <= base_max,
                "PASS_CYCLES %u in the frame after the apply, expected %u to %u", after_apply,
                base_min, base_max);

  // FALLBACK OF THE LATE MAPS
  bench.run_to(apply + 2, 100);
  int fallbacks = 0;
  for (int p = 0; p < ports; p++) {
    const std::vector<GrantRecord>* seen = bench.records(p, apply + 2);
    bool marked = seen != nullptr && !seen->empty() && seen->front().fallback;
    fallbacks += marked ? 1 : 0;
    printf("port %d: map for frame %llu %s\n", p, (unsigned long long)(apply + 2),
           marked ? "marked fallback" : "full");
  }
  harness.check(fallbacks > 0, "no map of the pass held back past its deadline fell back");
  bench.run_to(apply + 2, kRowCheckCycle);
  bench.check_irq();
  bench.clear_irq(0xF);
  bench.run_to(apply + 5, 100);
  bench.check_irq();

  char note[96];
  snprintf(note, sizeof(note), "%d of %d maps fell back, ", fallbacks, ports);
  return harness.finish("commit_pass_start", note + compared_note(bench));
}

// WORST APPLY BEFORE THE LONGEST PASS
// Every port runs the longest mix of steps: non-assured requests that fit, best-effort requests
// far over the frame shared in two weighted rounds and a sweep, then the fill. A full queue of
// group scaling rows is applied before that pass, and every port's DEADLINE is the pass target,
// so a full map at the deadline shows that the apply and the pass ended within 30,000 cycles.
int test_commit_apply_worst(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(14 * kFrameCycles);
  int ports = bench.ports();

  for (int p = 0; p < ports; p++) {
    if (p >= 2) bench.write_port(p, kPortCtrl, 3);
    bench.write_port(p, kPortDeadline, kPassTarget);
    bench.write_profile(p, 0, class_profile(1, 0, 100, 0, 300, 400, 1));
    for (int k = 1; k <= 3; k++) {
      bench.write_profile(p, k, class_profile(1 + k, 0, 0, 0, 0, 30000, k));
    }
  }
  uint64_t applied = bench.commit();
  for (uint64_t frame = applied; frame < applied + 12; frame++) {
    for (int p = 0; p < ports; p++) {
      for (int k = 0; k <= 3; k++) {
        bench.framer(p).schedule(frame * kFrameCycles + kReportCycle + 50 * uint32_t(k),
                                 queue_report_word(1 + k, k, int(frame & 3), kLargeDemand));
      }
    }
  }

  // PASS TIME WITHOUT ROWS
  uint32_t base = 0;
  for (uint64_t frame = applied + 2; frame <= applied + 3; frame++) {
    bench.run_to(frame, kAfterPass);
    base = std::max(base, bench.read_pass_cycles());
  }
  printf("PASS_CYCLES without rows staged: %u\n", base);
  harness.check(base >= 20000 && base <= kPassTarget,
                "PASS_CYCLES %u: the loads did not give the longest mix of steps", base);

  // FULL QUEUE OF GROUP SCALING ROWS
  bench.run_to(applied + 4, 100);
  for (int i = 0; i < kStagedQueueRows; i++) {
    Row row;
    row.set(0, 21, 1000 + uint32_t(i));
    row.set(21, 21, 200000 + 7 * uint32_t(i));
    uint32_t response = harness.table_write(kTableGroupScaling, uint32_t(i % 32), row);
    harness.check(response == 0, "staging of group scaling row %d refused", i);
  }
  uint32_t status = harness.read(kRegCommitStatus);
  harness.check(status == uint32_t(kStagedQueueRows) << kCommitRowsShift,
                "COMMIT_STATUS 0x%08x with the queue full", status);
  uint64_t apply = bench.commit(0, false);
  uint64_t pass_start = harness.registers().armed_pass_start();
  printf("apply at frame %llu, pass start expected at frame cycle %llu\n",
         (unsigned long long)apply,
         (unsigned long long)(pass_start - apply * kFrameCycles));
  for (int p = 0; p < ports; p++) {
    for (uint64_t frame = apply + 1; frame <= apply + 4; frame++) {
      bench.model().expect_selection(p, frame, Selection::Full);
    }
  }

  // PASS TIME WITH THE APPLY
  bench.run_to(apply, kFrameCycles - 1000);
  uint32_t with_apply = bench.read_pass_cycles();
  printf("PASS_CYCLES %u with the apply of %d group scaling rows\n", with_apply,
         kStagedQueueRows);
  harness.check(with_apply <= kPassTarget,
                "PASS_CYCLES %u with the apply, above the target of %u counted from the frame "
                "start", with_apply, kPassTarget);
  bench.run_to(apply + 4, 100);
  for (int p = 0; p < ports; p++) {
    const std::vector<GrantRecord>* seen = bench.records(p, apply + 2);
    bool full = seen != nullptr && !seen->empty() && !seen->front().fallback;
    harness.check(full, "port %d: the map built after the apply is not the full map", p);
  }
  bench.check_irq();
  harness.check(bench.maps_compared() >= uint64_t(ports) * 6, "only %llu maps compared",
                (unsigned long long)bench.maps_compared());
  return harness.finish("commit_apply_worst", compared_note(bench));
}

}  // namespace

bool run_commit_grant_test(const std::string& name, Harness& harness, int* status) {
  if (name == "commit_rate") {
    *status = test_commit_rate(harness);
  } else if (name == "commit_pass_start") {
    *status = test_commit_pass_start(harness);
  } else if (name == "commit_apply_worst") {
    *status = test_commit_apply_worst(harness);
  } else {
    return false;
  }
  return true;
}

}  // namespace ask
