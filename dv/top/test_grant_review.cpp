#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "grant_bench.h"
#include "grant_tests.h"
#include "harness.h"
#include "stimulus.h"

namespace ask {

namespace {

constexpr uint32_t kAfterPass = kPassTarget + 1500;
constexpr uint32_t kLargeDemand = 1000000;
// Status-reporting IDs that must not poll use a 64-frame interval whose first frame lies
// beyond the end of every test here.
constexpr int kNoPollLog = 6;
constexpr int kNoPollPhase = 40;

Profile fixed_words(int terminal, uint32_t fixed, uint32_t maximum = 0) {
  Profile profile;
  profile.terminal = terminal;
  profile.fixed = fixed;
  profile.maximum = maximum;
  profile.mode = 1;
  profile.enable = true;
  return profile;
}

Profile polled(int terminal, int interval_log, int phase, uint32_t fixed = 0) {
  Profile profile;
  profile.terminal = terminal;
  profile.fixed = fixed;
  profile.interval_log = interval_log;
  profile.phase = phase;
  profile.enable = true;
  return profile;
}

// Words on demand only, with no poll while the test runs.
Profile on_demand(int terminal, uint32_t non_assured, uint32_t maximum, int weight) {
  Profile profile;
  profile.terminal = terminal;
  profile.non_assured = non_assured;
  profile.maximum = maximum;
  profile.weight = weight;
  profile.interval_log = kNoPollLog;
  profile.phase = kNoPollPhase;
  profile.enable = true;
  return profile;
}

uint32_t quiet_value(uint32_t period_log, uint32_t phase, uint32_t length) {
  return period_log | (phase << 8) | (length << 16);
}

uint32_t words_of(const std::vector<GrantRecord>* records, int alloc) {
  if (records == nullptr) return 0;
  uint32_t words = 0;
  for (size_t i = 1; i < records->size(); i++) {
    if ((*records)[i].alloc == alloc) words += (*records)[i].size;
  }
  return words;
}

void report_frames(GrantBench& bench, int port, int alloc, int terminal, uint64_t first,
                   uint64_t last, uint32_t offset) {
  for (uint64_t frame = first; frame <= last; frame++) {
    bench.framer(port).schedule(frame * kFrameCycles + offset,
                                queue_report_word(terminal, alloc, int(frame & 3), kLargeDemand));
  }
}

void check_irq_after_pass(GrantBench& bench, uint64_t frame) {
  bench.run_to(frame, kAfterPass);
  bench.check_irq();
  bench.clear_irq(0xF0);
}

bool have_records(GrantBench& bench, int port, uint64_t frame) {
  bool seen = bench.records(port, frame) != nullptr;
  bench.harness().check(seen, "port %d: no records for frame %llu", port,
                        (unsigned long long)frame);
  return seen;
}

// OVERHEAD IN SERVING ORDER
// Port 0 holds the case of the design review: an ID with 38,000 fixed words and a poll in
// every frame beside 127 terminals polled every other frame. In their frames the polls come
// after the one-frame ID, so it must keep every word. Ports 1 to 3 carry random clipped
// loads of many small terminals beside a few large fixed IDs, checked against the model.
int test_overhead_order(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(16 * kFrameCycles);
  std::mt19937& random = harness.random();
  int allocs = harness.sizes().allocs_per_port;

  const int big = 2;
  const uint32_t big_fixed = 38000;
  bench.write_profile(0, big, polled(0, 0, 0, big_fixed));
  for (int t = 1; t < kTerminalsPerPort; t++) bench.write_profile(0, 4 * t + 1, polled(t, 1, 0));

  bench.write_port(2, kPortCtrl, 3);
  bench.write_port(3, kPortQuiet, quiet_value(1, 1, 600));
  for (int p = 1; p < bench.ports(); p++) {
    PortConfig config = PortConfig::read(harness.registers(), p, true);
    std::set<int> used;
    uint32_t large = config.words() - 1000 - random() % 1500;
    for (int k = 0; k < 3; k++) {
      int index = int(random() % uint32_t(allocs));
      used.insert(index);
      bench.write_profile(p, index, polled(k, 0, 0, large / 3));
    }
    for (int k = 0; k < 90; k++) {
      int index = int(random() % uint32_t(allocs));
      if (!used.insert(index).second) continue;
      Profile profile = polled(3 + int(random() % (kTerminalsPerPort - 3)), int(random() % 4),
                               int(random() % 64), random() % 200);
      profile.mode = int(random() % 4 == 0);
      profile.monitor_step = 1 + random() % 20;
      profile.assured = random() % 3 == 0 ? random() % 100 : 0;
      profile.maximum = random() % 400;
      profile.non_assured = random() % 50;
      profile.weight = int(random() % 256);
      bench.write_profile(p, index, profile);
    }
  }
  uint64_t applied = bench.commit();
  uint64_t first = applied + 2;
  uint64_t last = first + 7;

  int short_maps = 0;
  int clipped_ports = 0;
  for (uint64_t frame = first; frame <= last; frame++) {
    check_irq_after_pass(bench, frame);
    if (!have_records(bench, 0, frame)) continue;
    uint32_t words = words_of(bench.records(0, frame), big);
    short_maps += words < big_fixed + 1 ? 1 : 0;
    harness.check(words >= big_fixed + 1, "port 0 frame %llu: the one-frame ID got %u words, "
                  "expected its poll and %u fixed words", (unsigned long long)frame, words,
                  big_fixed);
    for (int p = 1; p < bench.ports(); p++) {
      const PortMap* map = bench.model().map(p, frame);
      clipped_ports += map != nullptr && map->clipped ? 1 : 0;
    }
  }
  bench.run_to(last + 1, 100);
  harness.check(clipped_ports > 0, "no random map was clipped");

  char note[128];
  snprintf(note, sizeof(note), ", %d of 8 maps short of the fixed words, %d random maps clipped",
           short_maps, clipped_ports);
  return harness.finish("grant_overhead_order", compared_note(bench) + note);
}

// FILL IN CLASS ORDER
// One fixed ID leaves a few hundred words beside more non-assured terminals than their
// overheads allow, so the non-assured step has no room and every class reservation is
// released to the fill. The best-effort IDs come before the non-assured ones in index order.
struct FillCase {
  uint32_t fixed;
  uint32_t fixed_maximum;
  int non_assured_ids;
  uint32_t non_assured;
  int zero_weight;  // non-assured IDs of weight 0, the rest weight 10
  int best_effort_ids;
  uint32_t best_effort_maximum;
  bool best_effort_on_fixed;  // one best-effort ID shares the fixed ID's terminal
};

struct FillExpected {
  uint32_t fixed;         // words of the fixed ID
  uint32_t non_assured;   // sum over the non-assured IDs, or the least when not exact
  bool at_least;
  uint32_t best_effort;   // sum over the best-effort IDs
};

int best_effort_terminal(const FillCase& shape, int k) {
  return shape.best_effort_on_fixed ? 0 : 121 + k;
}

void fill_case(GrantBench& bench, int port, const FillCase& shape) {
  bench.write_profile(port, 300, fixed_words(0, shape.fixed, shape.fixed_maximum));
  for (int k = 0; k < shape.best_effort_ids; k++) {
    bench.write_profile(port, 100 + k,
                        on_demand(best_effort_terminal(shape, k), 0, shape.best_effort_maximum, 1));
  }
  for (int k = 0; k < shape.non_assured_ids; k++) {
    int weight = k < shape.zero_weight ? 0 : 10;
    bench.write_profile(port, 100 + shape.best_effort_ids + k,
                        on_demand(1 + k, shape.non_assured, shape.non_assured, weight));
  }
}

int test_fill_order(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(14 * kFrameCycles);

  // Port 0: the fill opens 18 non-assured terminals of 40 words and 8 words are left, too few
  // for a best-effort terminal, so the fixed ID below its maximum takes them.
  // Port 1: the same, with the one best-effort ID on the fixed ID's terminal. It takes the 8
  // words in the second sweep, ahead of the extension.
  // Port 2: at 2.48832 Gb/s with a quiet window, the first sweep runs out inside a
  // non-assured request.
  // Port 3: the non-assured step has room, weight-0 requests are left unmet after the last
  // sweep, and their released overheads go to non-assured words, not best effort.
  const FillCase cases[] = {{38000, 39000, 120, 40, 0, 7, 500, false},
                            {38000, 39000, 120, 40, 0, 1, 500, true},
                            {8800, 9000, 100, 30, 0, 5, 300, false},
                            {30000, 30000, 40, 300, 20, 5, 500, false}};
  const FillExpected expected[] = {{38008, 720, false, 0},
                                   {38000, 720, false, 8},
                                   {8800, 560, false, 0},
                                   {30000, 8632, true, 0}};
  bench.write_port(2, kPortCtrl, 3);
  bench.write_port(2, kPortQuiet, quiet_value(0, 0, 200));
  for (int p = 0; p < bench.ports(); p++) fill_case(bench, p, cases[p]);

  // Reports from the frame of the apply on, after its pass start, are used from the next pass.
  uint64_t applied = bench.commit();
  uint64_t first = applied + 3;
  uint64_t last = first + 5;
  for (int p = 0; p < bench.ports(); p++) {
    const FillCase& shape = cases[p];
    for (int k = 0; k < shape.best_effort_ids + shape.non_assured_ids; k++) {
      int terminal = k < shape.best_effort_ids ? best_effort_terminal(shape, k)
                                               : 1 + k - shape.best_effort_ids;
      report_frames(bench, p, 100 + k, terminal, applied, last, 5000 + 20 * uint32_t(k));
    }
  }

  int maps = 0;
  for (uint64_t frame = first; frame <= last; frame++) {
    check_irq_after_pass(bench, frame);
    for (int p = 0; p < bench.ports(); p++) {
      if (!have_records(bench, p, frame)) continue;
      const std::vector<GrantRecord>* seen = bench.records(p, frame);
      const FillCase& shape = cases[p];
      uint32_t best_effort = 0;
      for (int k = 0; k < shape.best_effort_ids; k++) best_effort += words_of(seen, 100 + k);
      uint32_t non_assured = 0;
      for (int k = 0; k < shape.non_assured_ids; k++) {
        non_assured += words_of(seen, 100 + shape.best_effort_ids + k);
      }
      uint32_t fixed = words_of(seen, 300);
      const FillExpected& want = expected[p];
      bool right = fixed == want.fixed && best_effort == want.best_effort &&
                   (want.at_least ? non_assured >= want.non_assured
                                  : non_assured == want.non_assured);
      harness.check(right, "port %d frame %llu: fixed %u, non-assured %u, best effort %u words; "
                    "expected %u, %s%u, %u", p, (unsigned long long)frame, fixed, non_assured,
                    best_effort, want.fixed, want.at_least ? "at least " : "", want.non_assured,
                    want.best_effort);
      maps++;
    }
  }
  bench.run_to(last + 1, 100);
  char note[64];
  snprintf(note, sizeof(note), ", %d maps checked by hand", maps);
  return harness.finish("grant_fill_order", compared_note(bench) + note);
}

// CLIP ROTATION
// The IDs below a, each on its own terminal with the same one-frame fixed words, overbook the
// frame by less than one ID's words, so exactly the one served last at the cut is cut short.
// With 2^(j-1) < a <= 2^j, every aligned run of 2^j map frames cuts each of them once when
// a = 2^j, and once or twice otherwise.
struct RotationCase {
  int ids;
  uint32_t fixed;
};

int test_clip_rotation(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(16 * kFrameCycles);

  const RotationCase cases[] = {{4, 9800}, {3, 13000}, {2, 4900}, {3, 3300}};
  bench.write_port(2, kPortCtrl, 3);
  bench.write_port(3, kPortCtrl, 3);
  bench.write_port(3, kPortQuiet, quiet_value(1, 0, 240));
  for (int p = 0; p < bench.ports(); p++) {
    for (int i = 0; i < cases[p].ids; i++) {
      bench.write_profile(p, i, fixed_words(i, cases[p].fixed));
    }
  }
  // The apply in frame 2 mod 4 puts its first map on a multiple of four.
  bench.run_to(1, 100);
  uint64_t applied = bench.commit();
  uint64_t first = applied + 2 + (4 - (applied + 2) % 4) % 4;
  uint64_t last = first + 7;

  std::vector<std::vector<int>> cut_short(bench.ports());
  for (int p = 0; p < bench.ports(); p++) cut_short[p].assign(cases[p].ids, 0);
  int runs = 0;
  for (uint64_t frame = first; frame <= last; frame++) {
    check_irq_after_pass(bench, frame);
    for (int p = 0; p < bench.ports(); p++) {
      if (!have_records(bench, p, frame)) continue;
      const RotationCase& shape = cases[p];
      int run = shape.ids <= 2 ? 2 : 4;
      int short_ids = 0;
      for (int i = 0; i < shape.ids; i++) {
        bool cut = words_of(bench.records(p, frame), i) < shape.fixed;
        cut_short[p][i] += cut ? 1 : 0;
        short_ids += cut ? 1 : 0;
      }
      harness.check(short_ids == 1, "port %d frame %llu: %d IDs cut short, expected one", p,
                    (unsigned long long)frame, short_ids);
      if ((frame + 1) % uint64_t(run) != 0) continue;
      runs++;
      bool exact = shape.ids == run;
      std::string counts;
      bool within = true;
      for (int i = 0; i < shape.ids; i++) {
        int count = cut_short[p][i];
        within = within && (exact ? count == 1 : count >= 1 && count <= 2);
        counts += " " + std::to_string(count);
        cut_short[p][i] = 0;
      }
      harness.check(within, "port %d: frames %llu to %llu cut the %d IDs short%s times, "
                    "expected %s", p, (unsigned long long)(frame + 1 - uint64_t(run)),
                    (unsigned long long)frame, shape.ids, counts.c_str(),
                    exact ? "once each" : "once or twice each");
    }
  }
  bench.run_to(last + 1, 100);
  char note[64];
  snprintf(note, sizeof(note), ", %d runs of frames checked", runs);
  return harness.finish("grant_clip_rotation", compared_note(bench) + note);
}

// POLL CARRIED OVER
// Unreported status-reporting IDs share the interval and phase of a large fixed ID whose
// budget overbooks the first frame of the interval. When the fixed ID is served first their
// polls are cut away and stay pending, so each must still be polled within every interval.
struct CarryCase {
  int fixed_index;
  uint32_t fixed;
  int interval_log;
  int phase;
  int polled;  // IDs after the fixed one, each on its own terminal
};

int test_poll_carry(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(16 * kFrameCycles);

  const CarryCase cases[] = {{100, 40000, 2, 0, 3}, {100, 10000, 1, 1, 3}, {50, 39000, 2, 2, 4},
                             {200, 41000, 2, 1, 6}};
  bench.write_port(1, kPortCtrl, 3);
  bench.write_port(2, kPortQuiet, quiet_value(0, 0, 500));
  for (int p = 0; p < bench.ports(); p++) {
    const CarryCase& shape = cases[p];
    Profile fixed = fixed_words(0, shape.fixed);
    fixed.interval_log = shape.interval_log;
    fixed.phase = shape.phase;
    bench.write_profile(p, shape.fixed_index, fixed);
    for (int k = 1; k <= shape.polled; k++) {
      bench.write_profile(p, shape.fixed_index + k, polled(k, shape.interval_log, shape.phase));
    }
  }
  uint64_t applied = bench.commit();
  uint64_t first = applied + 2;
  uint64_t last = first + 7;
  for (uint64_t frame = first; frame <= last; frame++) check_irq_after_pass(bench, frame);
  bench.run_to(last + 1, 100);

  int intervals = 0;
  int carried = 0;
  for (int p = 0; p < bench.ports(); p++) {
    const CarryCase& shape = cases[p];
    uint64_t interval = uint64_t(1) << shape.interval_log;
    for (int k = 1; k <= shape.polled; k++) {
      int alloc = shape.fixed_index + k;
      for (uint64_t start = first; start + interval - 1 <= last; start++) {
        if ((start + interval - uint64_t(shape.phase) % interval) % interval != 0) continue;
        uint64_t polled_in = 0;
        for (uint64_t frame = start; frame < start + interval && polled_in == 0; frame++) {
          if (!have_records(bench, p, frame)) continue;
          const std::vector<GrantRecord>* seen = bench.records(p, frame);
          for (size_t i = 1; i < seen->size(); i++) {
            if ((*seen)[i].alloc == alloc && (*seen)[i].report_req) polled_in = frame;
          }
        }
        intervals++;
        carried += polled_in > start ? 1 : 0;
        harness.check(polled_in != 0, "port %d alloc %d: no poll in the interval of frames %llu "
                      "to %llu", p, alloc, (unsigned long long)start,
                      (unsigned long long)(start + interval - 1));
      }
    }
  }
  harness.check(carried > 0, "no poll was carried past the first frame of its interval");
  char note[96];
  snprintf(note, sizeof(note), ", %d intervals checked, %d polls carried over", intervals,
           carried);
  return harness.finish("grant_poll_carry", compared_note(bench) + note);
}

}  // namespace

bool run_grant_review_test(const std::string& name, Harness& harness, int* status) {
  struct Entry {
    const char* name;
    int (*run)(Harness&);
  };
  static const Entry kTests[] = {
      {"grant_overhead_order", test_overhead_order},
      {"grant_fill_order", test_fill_order},
      {"grant_clip_rotation", test_clip_rotation},
      {"grant_poll_carry", test_poll_carry},
  };
  for (const Entry& entry : kTests) {
    if (name == entry.name) {
      *status = entry.run(harness);
      return true;
    }
  }
  return false;
}

}  // namespace ask
