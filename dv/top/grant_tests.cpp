#include "grant_tests.h"

#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "grant_bench.h"
#include "harness.h"
#include "stimulus.h"

namespace ask {

namespace {

constexpr uint32_t kRowCheckCycle = 2000;
constexpr uint32_t kAfterPass = kPassTarget + 1500;

Profile fixed_profile(int terminal, uint32_t fixed, int interval_log = 0, int phase = 0,
                      int mode = 1) {
  Profile profile;
  profile.terminal = terminal;
  profile.fixed = fixed;
  profile.interval_log = interval_log;
  profile.phase = phase;
  profile.mode = mode;
  profile.enable = true;
  return profile;
}

uint32_t window_value(uint32_t tolerance, uint32_t strobe_offset) {
  return tolerance | (strobe_offset << 8);
}

uint32_t quiet_value(uint32_t period_log, uint32_t phase, uint32_t length) {
  return period_log | (phase << 8) | (length << 16);
}

// Fixed words of one ID in the records seen for a frame.
uint32_t fixed_words(GrantBench& bench, int port, int alloc, uint64_t frame) {
  const std::vector<GrantRecord>* seen = bench.records(port, frame);
  if (seen == nullptr) {
    bench.harness().fail(bench.harness().cycle(), "port %d: no records for frame %llu", port,
                         (unsigned long long)frame);
    return 0;
  }
  uint32_t words = 0;
  for (size_t i = 1; i < seen->size(); i++) {
    const GrantRecord& record = (*seen)[i];
    if (record.alloc == alloc) words += record.size - (record.report_req ? 1 : 0);
  }
  return words;
}

// Every whole service interval between the frames given must carry the fixed words. A clipped
// ID can also receive fill words, which leave its budget alone, so more is allowed.
int check_intervals(GrantBench& bench, int port, int alloc, const Profile& profile,
                    uint64_t first, uint64_t last) {
  uint64_t interval = uint64_t(profile.interval());
  int checked = 0;
  for (uint64_t start = first; start + interval - 1 <= last; start++) {
    uint64_t phase = uint64_t(profile.phase) % interval;
    if ((start % interval + interval - phase) % interval != 0) continue;
    uint64_t words = 0;
    for (uint64_t m = start; m < start + interval; m++) words += fixed_words(bench, port, alloc, m);
    bench.harness().check(words >= profile.fixed,
                          "port %d alloc %d: %llu fixed words in the interval of frames %llu to "
                          "%llu, expected at least %u", port, alloc, (unsigned long long)words,
                          (unsigned long long)start, (unsigned long long)(start + interval - 1),
                          profile.fixed);
    checked++;
  }
  return checked;
}

std::vector<int> distinct_indices(std::mt19937& random, int count, int allocs) {
  std::set<int> chosen;
  while (int(chosen.size()) < count) chosen.insert(int(random() % uint32_t(allocs)));
  return std::vector<int>(chosen.begin(), chosen.end());
}

// Reads IRQ_STATUS after the pass and clears the clipped bits for the next frame.
void check_irq_after_pass(GrantBench& bench, uint64_t frame) {
  bench.run_to(frame, kAfterPass);
  bench.check_irq();
  bench.clear_irq(0xF0);
}

// One port with five terminals, the third with a single-word burst.
struct DelimiterSetup {
  int port = 0;
  std::vector<int> terminals = {3, 7, 12, 13, 20};
  std::vector<uint32_t> sizes = {200, 200, 1, 200, 200};
};

void delimiter_setup(GrantBench& bench, const DelimiterSetup& setup) {
  for (size_t i = 0; i < setup.terminals.size(); i++) {
    bench.write_profile(setup.port, int(i + 1), fixed_profile(setup.terminals[i], setup.sizes[i]));
  }
}

void check_rows(GrantBench& bench, int port, const std::vector<int>& terminals) {
  for (int terminal : terminals) bench.check_terminal_row(port, terminal);
}

// MAP CONTENTS AND PLACEMENT
int test_maps(Harness& harness) {
  GrantBench bench(harness);
  bench.set_handover_exact(true);
  bench.set_ready_percent(50);
  bench.reset();
  std::mt19937& random = harness.random();
  int allocs = harness.sizes().allocs_per_port;

  bench.write_port(1, kPortCtrl, 3);
  bench.write_port(1, kPortOverhead, overhead_value(8, 6, 2));
  bench.write_port(2, kPortQuiet, quiet_value(1, 1, 500));
  bench.write_port(3, kPortOverhead, overhead_value(2, 2, 1));

  std::vector<std::vector<int>> indices(bench.ports());
  for (int p = 0; p < bench.ports(); p++) {
    indices[p] = distinct_indices(random, p == 3 ? 30 : 16, allocs);
    for (int index : indices[p]) {
      int terminal = int(random() % (p == 3 ? 8 : 128));
      uint32_t fixed = 1 + random() % (p == 1 ? 1500 : 2000);
      bench.write_profile(p, index,
                          fixed_profile(terminal, fixed, int(random() % 4), int(random() % 64),
                                        int(random() % 2)));
    }
  }
  // One large interval on port 3 overbooks the frames where it opens.
  bench.write_profile(3, allocs - 1, fixed_profile(5, 60000, 1, 0, 0));
  uint64_t applied = bench.commit();
  for (uint64_t frame = applied + 1; frame < applied + 4; frame++) {
    check_irq_after_pass(bench, frame);
  }

  // Profile changes while intervals are open.
  for (int p = 0; p < bench.ports(); p++) {
    for (int k = 0; k < 5; k++) {
      int index = indices[p][random() % indices[p].size()];
      Profile profile = fixed_profile(int(random() % 128), 1 + random() % 3000,
                                      int(random() % 7), int(random() % 64), int(random() % 2));
      profile.enable = k != 0;
      bench.write_profile(p, index, profile);
    }
  }
  applied = bench.commit();
  for (uint64_t frame = applied; frame < applied + 4; frame++) check_irq_after_pass(bench, frame);
  bench.run_to(applied + 4, 100);

  return harness.finish("grant_maps", compared_note(bench));
}

// SERVICE INTERVALS
int test_intervals(Harness& harness) {
  GrantBench bench(harness);
  bench.set_ready_percent(70);
  bench.reset();

  struct Entry {
    int port;
    int alloc;
    Profile profile;
  };
  std::vector<Entry> entries;

  // Port 0: A opens 100,000 words every four frames and B needs 1,000 in every frame.
  entries.push_back({0, 10, fixed_profile(5, 100000, 2, 0, 0)});
  entries.push_back({0, 20, fixed_profile(9, 1000, 0, 0, 0)});

  // Port 1: six aligned two-frame intervals overbook their first frame, so the rotating
  // index decides who waits.
  int rotating[] = {1, 3, 100, 300, 510, 511};
  for (int k = 0; k < 6; k++) {
    entries.push_back({1, rotating[k], fixed_profile(20 + k, 12000, 1, 0, 1)});
  }
  entries.push_back({1, 50, fixed_profile(40, 5000, 2, 1, 0)});
  entries.push_back({1, 60, fixed_profile(41, 5000, 2, 3, 0)});

  // Port 2 at the low rate: four aligned four-frame intervals, each near a whole frame.
  bench.write_port(2, kPortCtrl, 3);
  for (int k = 0; k < 4; k++) {
    entries.push_back({2, 7 + 100 * k, fixed_profile(10 + k, 9000, 2, 2, 1)});
  }

  // Port 3: staggered phases, so the cut falls by frames_left.
  for (int k = 0; k < 5; k++) entries.push_back({3, 30 + k, fixed_profile(60 + k, 28000, 2, k, 1)});

  for (const Entry& entry : entries) bench.write_profile(entry.port, entry.alloc, entry.profile);
  uint64_t first = bench.commit() + 2;
  uint64_t last = first + 8;

  for (uint64_t frame = first; frame <= last; frame++) check_irq_after_pass(bench, frame);
  bench.run_to(last + 1, 100);

  int intervals = 0;
  for (const Entry& entry : entries) {
    intervals += check_intervals(bench, entry.port, entry.alloc, entry.profile, first, last);
  }
  for (uint64_t frame = first; frame <= last; frame++) {
    uint32_t words = fixed_words(bench, 0, 20, frame);
    harness.check(words == 1000, "port 0 alloc 20: %u fixed words in frame %llu, expected 1,000",
                  words, (unsigned long long)frame);
  }

  char note[64];
  snprintf(note, sizeof(note), "%d intervals checked, ", intervals);
  return harness.finish("grant_intervals", note + compared_note(bench));
}

// ALL IDS AND PASS TIME
int test_all_ids(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(40 * kFrameCycles);
  std::mt19937& random = harness.random();
  int allocs = harness.sizes().allocs_per_port;
  int per_terminal = std::max(1, allocs / kTerminalsPerPort);

  // The bench commits the profiles in chunks as the staged-write queue fills. DEADLINE sits at
  // the pass target, so every full map compared shows the pass ended in time.
  for (int p = 0; p < bench.ports(); p++) bench.write_port(p, kPortDeadline, kPassTarget);
  for (int p = 0; p < bench.ports(); p++) {
    for (int i = 0; i < allocs; i++) {
      Profile profile = fixed_profile(i / per_terminal, 8 + random() % 64, 0, 0, int(random() % 2));
      bench.write_profile(p, i, profile);
    }
  }
  bench.commit();

  auto random_reports = [&](uint64_t frame) {
    for (int p = 0; p < bench.ports(); p++) {
      for (int k = 0; k < 200; k++) {
        uint64_t cycle = frame * kFrameCycles + 100 + random() % (kFrameCycles - 200);
        int alloc = int(random() % uint32_t(allocs));
        bench.framer(p).schedule(cycle, queue_report_word(alloc / per_terminal, alloc,
                                                          int(frame & 3), random() % 5000));
      }
    }
  };

  uint32_t high = 0;
  uint32_t low = 0;
  uint64_t start = bench.frame() + 1;
  for (uint64_t frame = start; frame < start + 3; frame++) {
    random_reports(frame);
    bench.run_to(frame, kAfterPass);
    uint32_t cycles = bench.read_pass_cycles();
    harness.check(cycles > 0 && cycles <= kPassTarget,
                  "PASS_CYCLES %u at 9.95328 Gb/s in frame %llu, target 30,000", cycles,
                  (unsigned long long)frame);
    high = std::max(high, cycles);
  }

  for (int p = 0; p < bench.ports(); p++) bench.write_port(p, kPortCtrl, 3);
  uint64_t switched = bench.commit() + 1;
  for (uint64_t frame = switched; frame < switched + 3; frame++) {
    random_reports(frame);
    bench.run_to(frame, kAfterPass);
    uint32_t cycles = bench.read_pass_cycles();
    harness.check(cycles > 0 && cycles <= kPassTarget,
                  "PASS_CYCLES %u at 2.48832 Gb/s in frame %llu, target 30,000", cycles,
                  (unsigned long long)frame);
    low = std::max(low, cycles);
  }
  bench.run_to(switched + 3, 100);

  int status = harness.finish("grant_all_ids", compared_note(bench));
  printf("grant_all_ids: PASS_CYCLES %u at 9.95328 Gb/s and %u at 2.48832 Gb/s with %d IDs, "
         "target 30,000\n", high, low, allocs * bench.ports());
  return status;
}

// REPORT MET BY THE PASS
int test_report_collision(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  const int colliding = 40;
  const int other = 41;
  const int disabled = 42;

  for (int p = 0; p < bench.ports(); p++) {
    bench.write_profile(p, colliding, fixed_profile(10, 300, 0, 0, 0));
    bench.write_profile(p, other, fixed_profile(11, 500, 1, 0, 0));
  }
  uint64_t collide =
      bench.schedule_report_collision(bench.commit() + 2, 10, colliding, 11, other, 20000);
  for (int p = 0; p < bench.ports(); p++) {
    bench.framer(p).schedule(collide * kFrameCycles + 33000,
                             queue_report_word(12, disabled, int(collide & 3), 123));
  }

  for (uint64_t check = collide + 1; check < collide + 4; check++) {
    bench.run_to(check, kRowCheckCycle);
    for (int p = 0; p < bench.ports(); p++) {
      bench.check_demand_row(p, colliding);
      bench.check_demand_row(p, other);
      uint32_t ignored = harness.read(port_base(p) + kPortReportsIgnored);
      harness.check(ignored == bench.model().reports_ignored(p),
                    "port %d REPORTS_IGNORED %u, expected %u", p, ignored,
                    bench.model().reports_ignored(p));
    }
    bench.check_irq();
    // A later report, read back in the next frame.
    for (int p = 0; p < bench.ports(); p++) {
      bench.framer(p).schedule(check * kFrameCycles + 10000,
                               queue_report_word(10, colliding, int(check & 3),
                                                 50 + uint32_t(check)));
    }
  }
  bench.run_to(collide + 4, 100);
  return harness.finish("grant_report_collision", "");
}

// STROBES AND WINDOWS
int test_strobes(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  std::mt19937& random = harness.random();

  bench.write_port(0, kPortWindow, window_value(6, 2));
  bench.write_port(0, kPortQuiet, quiet_value(0, 0, 300));
  bench.write_port(1, kPortCtrl, 3);
  bench.write_port(1, kPortQuiet, quiet_value(1, 0, 100));
  bench.write_port(1, kPortOverhead, overhead_value(6, 4, 2));
  // Short bursts under a wide window, so neighbouring windows overlap.
  bench.write_port(2, kPortWindow, window_value(12, 0));
  bench.write_port(2, kPortQuiet, quiet_value(0, 0, 20));
  bench.write_port(3, kPortCtrl, 3);
  bench.write_port(3, kPortWindow, window_value(7, 5));
  bench.write_port(3, kPortQuiet, quiet_value(2, 1, 64));

  for (int p = 0; p < bench.ports(); p++) {
    bool short_bursts = p >= 2;
    for (int k = 0; k < 12; k++) {
      uint32_t fixed = short_bursts ? 1 + random() % 3 : 20 + random() % 400;
      bench.write_profile(p, 3 * k + p, fixed_profile(4 * k + p, fixed, 0, 0, int(random() % 2)));
    }
  }
  bench.run_to(bench.commit() + 7, 100);

  char note[96];
  snprintf(note, sizeof(note), "%llu port cycles of burst signals checked",
           (unsigned long long)bench.cycles_checked());
  return harness.finish("grant_strobes", note);
}

// RATE CHANGE WITH OLD MAPS DUE
int test_rate_switch(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();

  for (int p = 0; p < 2; p++) {
    for (int k = 0; k < 6; k++) {
      bench.write_profile(p, 5 + k, fixed_profile(2 * k + 1, 900 + 100 * k));
    }
  }
  bench.write_profile(0, 100, fixed_profile(30, 20000, 2, 0, 0));
  uint64_t applied = bench.commit();

  bench.run_to(applied + 2, kAfterPass);
  bench.write_port(0, kPortCtrl, 3);
  bench.commit();
  bench.run_to(applied + 4, kAfterPass);
  bench.write_port(1, kPortCtrl, 3);
  bench.commit();
  bench.run_to(applied + 5, kAfterPass);
  bench.write_port(0, kPortCtrl, 1);
  bench.commit();
  bench.run_to(applied + 9, kRowCheckCycle);

  check_rows(bench, 0, {1, 3, 5, 7, 9, 11, 30});
  check_rows(bench, 1, {1, 3, 5, 7, 9, 11});
  for (uint64_t frame = applied + 3; frame < applied + 9; frame++) {
    for (int p = 0; p < 2; p++) {
      const PortMap* map = bench.model().map(p, frame);
      printf("port %d frame %llu: map at %s rate\n", p, (unsigned long long)frame,
             map != nullptr && map->config.rate_low ? "the low" : "the high");
    }
  }
  return harness.finish("grant_rate_switch", "");
}

// DEADLINE BELOW THE PASS
int test_deadline(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();

  for (int p = 0; p < bench.ports(); p++) {
    bench.write_port(p, kPortDeadline, kPassTarget);
    for (int k = 0; k < 8; k++) {
      bench.write_profile(p, 10 * k, fixed_profile(k, 500 + 50 * k, 0, 0, 0));
    }
  }
  uint64_t measured = bench.commit() + 2;
  for (int p = 0; p < bench.ports(); p++) {
    bench.framer(p).schedule(measured * kFrameCycles + 20000,
                             queue_report_word(1, 10, int(measured & 3), 40000));
  }
  bench.run_to(measured, kAfterPass);
  uint32_t pass = bench.read_pass_cycles();
  printf("PASS_CYCLES %u\n", pass);
  harness.check(pass > 2 && pass <= kPassTarget, "PASS_CYCLES %u out of range", pass);

  // Committed after the deadline of this frame, so the next frame selects with the new values.
  uint32_t late = pass > 2 ? pass - 2 : 0;
  uint64_t missed = measured + 3;
  bench.run_to(measured, 34500);
  bench.write_register(port_base(3) + kPortDeadline, late);
  bench.write_register(port_base(1) + kPortDeadline, 64);
  bench.commit();
  bench.model().expect_selection(3, missed, Selection::Either);
  bench.model().expect_selection(1, missed, Selection::Either);

  bench.run_to(measured + 1, 34500);
  bench.write_register(port_base(3) + kPortDeadline, kPassTarget);
  bench.write_register(port_base(1) + kPortDeadline, kPassTarget);
  bench.commit();
  bench.run_to(missed, 100);

  for (int p : {1, 3}) {
    const std::vector<GrantRecord>* seen = bench.records(p, missed);
    bool marked = seen != nullptr && !seen->empty() && seen->front().fallback;
    harness.check(marked, "port %d: the map for frame %llu was selected after a missed deadline "
                  "but is not marked fallback", p, (unsigned long long)missed);
  }
  for (int p : {0, 2}) {
    const std::vector<GrantRecord>* seen = bench.records(p, missed);
    harness.check(seen != nullptr && !seen->empty() && !seen->front().fallback,
                  "port %d: the map for frame %llu is marked fallback", p,
                  (unsigned long long)missed);
  }
  bench.check_irq();
  bench.clear_irq(0xF);

  // The demand tracker charges the map that went out, so nothing for an empty one.
  bench.run_to(missed, kRowCheckCycle);
  for (int p = 0; p < bench.ports(); p++) bench.check_demand_row(p, 10);
  bench.run_to(missed + 2, kAfterPass);
  bench.check_irq();
  return harness.finish("grant_deadline", "");
}

// RESET IN MID-OPERATION
// Returns the frame of the apply.
uint64_t reset_setup(GrantBench& bench, uint32_t seed) {
  bench.write_port(1, kPortCtrl, 3);
  bench.write_port(2, kPortQuiet, quiet_value(0, 0, 250));
  for (int p = 0; p < bench.ports(); p++) {
    for (int k = 0; k < 6; k++) {
      bench.write_profile(p, int(7 * k + seed), fixed_profile(3 * k + p, 300 + 97 * k + seed, k % 3,
                                                             int(seed), int(k & 1)));
    }
  }
  return bench.commit();
}

int test_reset(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  uint64_t applied = reset_setup(bench, 1);
  for (int p = 0; p < bench.ports(); p++) {
    bench.framer(p).schedule((applied + 1) * kFrameCycles + 900,
                             queue_report_word(3 + p, 8, int((applied + 1) & 3), 5555));
  }

  // During a handover.
  bench.run_to(applied + 2, 36010);
  bench.reset(false);
  bench.check_irq();
  harness.wait_init_done();
  applied = reset_setup(bench, 2);

  // During the pass, with bursts and windows running.
  bench.run_to(applied + 2, 3000);
  bench.reset(false);
  bench.check_irq();
  harness.wait_init_done();
  applied = reset_setup(bench, 3);
  bench.run_to(applied + 4, kRowCheckCycle);
  for (int p = 0; p < bench.ports(); p++) check_rows(bench, p, {p, 3 + p, 6 + p});
  bench.check_irq();
  return harness.finish("grant_reset", compared_note(bench));
}

// DELIMITER OUTCOMES
int test_delimiter_on_time(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  DelimiterSetup setup;
  delimiter_setup(bench, setup);
  uint64_t first = bench.commit() + 2;
  bench.framer(0).set_behaviour(3, shifted(4));
  bench.framer(0).set_behaviour(7, shifted(-4));
  bench.framer(0).set_behaviour(20, absent(first, first));

  bench.run_to(first, kRowCheckCycle);
  check_rows(bench, 0, setup.terminals);
  bench.run_to(first + 1, kRowCheckCycle);
  check_rows(bench, 0, setup.terminals);
  bench.run_to(first + 2, kRowCheckCycle);
  check_rows(bench, 0, setup.terminals);
  bench.check_irq();
  return harness.finish("grant_delimiter_on_time", "");
}

int test_delimiter_outside(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  DelimiterSetup setup;
  delimiter_setup(bench, setup);
  uint64_t first = bench.commit() + 2;
  bench.framer(0).set_behaviour(3, shifted(-5, first, first));
  bench.framer(0).set_behaviour(7, shifted(5, first, first));
  bench.framer(0).set_behaviour(13, shifted(6, first + 1, first + 1));

  bench.run_to(first, kRowCheckCycle);
  check_rows(bench, 0, setup.terminals);
  bench.run_to(first + 1, kRowCheckCycle);
  check_rows(bench, 0, setup.terminals);
  bench.run_to(first + 2, kRowCheckCycle);
  check_rows(bench, 0, setup.terminals);
  return harness.finish("grant_delimiter_outside", "");
}

// The delimiter of the one-word burst comes after its grant, inside its own
// span but also inside the next terminal's window.
int test_delimiter_late_short(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  DelimiterSetup setup;
  bench.write_port(0, kPortWindow, window_value(5, 1));
  delimiter_setup(bench, setup);
  uint64_t first = bench.commit() + 2;
  bench.framer(0).set_behaviour(12, shifted(4));
  bench.framer(0).set_behaviour(13, absent(first + 1, first + 1));

  bench.run_to(first, kRowCheckCycle);
  const PortMap* map = bench.model().map(0, first);
  if (map != nullptr && map->bursts.size() > 3) {
    const Burst& short_burst = map->bursts[2];
    printf("short burst: words %u to %u, delimiter %u, span %u to %u, next window from %u\n",
           short_burst.begin, short_burst.end - 1, short_burst.delimiter, short_burst.span_first,
           short_burst.span_last, map->bursts[3].delimiter - 5);
  }
  check_rows(bench, 0, setup.terminals);
  bench.run_to(first + 1, kRowCheckCycle);
  check_rows(bench, 0, setup.terminals);
  bench.run_to(first + 2, kRowCheckCycle);
  check_rows(bench, 0, setup.terminals);
  return harness.finish("grant_delimiter_late_short", "");
}

int test_delimiter_missing(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  DelimiterSetup setup;
  delimiter_setup(bench, setup);
  uint64_t first = bench.commit() + 2;
  bench.framer(0).set_behaviour(13, absent(first, first + 1));

  // A delimiter on its word but presented after the outcome was recorded.
  uint64_t late_frame = first + 2;
  bench.framer(0).set_behaviour(7, absent(late_frame, late_frame));

  for (uint64_t frame = first; frame < first + 4; frame++) {
    bench.run_to(frame, 0);
    const PortMap* map = bench.model().map(0, frame);
    if (frame == late_frame && map != nullptr && map->bursts.size() > 1) {
      const Burst& burst = map->bursts[1];
      uint64_t words = uint64_t(burst.span_last) + 1 + map->config.report_lag + 20;
      bench.framer(0).schedule(frame * kFrameCycles + words * map->config.step(),
                               delimiter_report_word(burst.terminal, int(frame & 3),
                                                     burst.delimiter));
    }
    bench.run_to(frame, kRowCheckCycle);
    check_rows(bench, 0, setup.terminals);
  }
  bench.check_irq();
  return harness.finish("grant_delimiter_missing", "");
}

int test_delimiter_ranging(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  bench.write_port(1, kPortQuiet, quiet_value(0, 0, 400));
  bench.write_profile(1, 9, fixed_profile(5, 100));
  bench.write_profile(1, 10, fixed_profile(6, 100));
  uint64_t first = bench.commit() + 2;

  uint64_t base = first * kFrameCycles;
  bench.framer(1).schedule(base + 152, delimiter_report_word(0, int(first & 3), 150));
  bench.run_to(first, 5000);
  bench.check_irq();
  check_rows(bench, 1, {5, 6});
  bench.clear_irq(irq_ranging(1));
  bench.check_irq();

  // The last word of the quiet window.
  base = (first + 1) * kFrameCycles;
  bench.framer(1).schedule(base + 401, delimiter_report_word(0, int((first + 1) & 3), 399));
  bench.run_to(first + 1, 5000);
  bench.check_irq();
  check_rows(bench, 1, {5, 6});
  return harness.finish("grant_delimiter_ranging", "");
}

int test_delimiter_suppress(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  DelimiterSetup setup;
  bench.write_port(0, kPortFaultLimit, 2);
  delimiter_setup(bench, setup);
  uint64_t first = bench.commit() + 2;
  bench.framer(0).set_behaviour(7, absent(first, first + 6));

  for (uint64_t frame = first; frame < first + 4; frame++) {
    bench.run_to(frame, kRowCheckCycle);
    check_rows(bench, 0, {3, 7, 12});
    bench.check_irq();
  }

  bench.run_to(first + 4, kAfterPass);
  bench.check_terminal_row(0, 7);
  bench.clear_terminal(0, 7);
  bench.commit();
  bench.clear_irq(irq_delim_fault(0));
  bench.check_irq();
  bench.check_terminal_row(0, 7);

  for (uint64_t frame = first + 5; frame < first + 9; frame++) {
    bench.run_to(frame, kRowCheckCycle);
    check_rows(bench, 0, {3, 7, 12});
    bench.check_irq();
  }
  return harness.finish("grant_delimiter_suppress", "");
}

}  // namespace

bool run_grant_test(const std::string& name, Harness& harness, int* status) {
  struct Entry {
    const char* name;
    int (*run)(Harness&);
  };
  static const Entry kTests[] = {
      {"grant_maps", test_maps},
      {"grant_intervals", test_intervals},
      {"grant_all_ids", test_all_ids},
      {"grant_report_collision", test_report_collision},
      {"grant_strobes", test_strobes},
      {"grant_rate_switch", test_rate_switch},
      {"grant_deadline", test_deadline},
      {"grant_reset", test_reset},
      {"grant_delimiter_on_time", test_delimiter_on_time},
      {"grant_delimiter_outside", test_delimiter_outside},
      {"grant_delimiter_late_short", test_delimiter_late_short},
      {"grant_delimiter_missing", test_delimiter_missing},
      {"grant_delimiter_ranging", test_delimiter_ranging},
      {"grant_delimiter_suppress", test_delimiter_suppress},
  };
  for (const Entry& entry : kTests) {
    if (name == entry.name) {
      *status = entry.run(harness);
      return true;
    }
  }
  return run_grant_class_test(name, harness, status) ||
         run_grant_traffic_test(name, harness, status) ||
         run_commit_grant_test(name, harness, status) ||
         run_grant_review_test(name, harness, status);
}

}  // namespace ask
