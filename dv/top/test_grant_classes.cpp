#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "grant_bench.h"
#include "grant_tests.h"
#include "harness.h"
#include "stimulus.h"
#include "traffic.h"

namespace ask {

namespace {

constexpr uint32_t kAfterPass = kPassTarget + 1500;
constexpr uint32_t kReportCycle = 5000;
constexpr uint32_t kLargeDemand = 1000000;
// Status-reporting IDs that must not poll use a 64-frame interval whose first frame lies
// beyond the end of every test.
constexpr int kNoPollLog = 6;
constexpr int kNoPollPhase = 40;

struct ClassRequest {
  int terminal = 0;
  uint32_t fixed = 0;
  uint32_t assured = 0;
  uint32_t non_assured = 0;
  uint32_t maximum = 0;
  int weight = 0;
  int group = 0;
};

Profile class_profile(const ClassRequest& request, int mode = 0, int interval_log = kNoPollLog,
                      int phase = kNoPollPhase) {
  Profile profile;
  profile.terminal = request.terminal;
  profile.fixed = request.fixed;
  profile.assured = request.assured;
  profile.non_assured = request.non_assured;
  profile.maximum = request.maximum;
  profile.weight = request.weight;
  profile.group = request.group;
  profile.mode = mode;
  profile.interval_log = interval_log;
  profile.phase = phase;
  profile.enable = true;
  return profile;
}

// Fixed words in every frame, with no poll.
Profile fixed_only(int terminal, uint32_t fixed, uint32_t maximum = 0) {
  ClassRequest request;
  request.terminal = terminal;
  request.fixed = fixed;
  request.maximum = maximum;
  return class_profile(request, 1, 0, 0);
}

constexpr uint32_t quiet_value(uint32_t period_log, uint32_t phase, uint32_t length) {
  return period_log | (phase << 8) | (length << 16);
}

// A queue report in every frame from first to last, named after its own frame.
void report_each_frame(GrantBench& bench, int port, int alloc, int terminal, uint32_t words,
                       uint64_t first, uint64_t last, uint32_t offset = kReportCycle) {
  for (uint64_t frame = first; frame <= last; frame++) {
    bench.framer(port).schedule(frame * kFrameCycles + offset,
                                queue_report_word(terminal, alloc, int(frame & 3), words));
  }
}

uint32_t words_of(const std::vector<GrantRecord>& records, int alloc) {
  uint32_t words = 0;
  for (size_t i = 1; i < records.size(); i++) {
    if (records[i].alloc == alloc) words += records[i].size;
  }
  return words;
}

void check_irq_after_pass(GrantBench& bench, uint64_t frame) {
  bench.run_to(frame, kAfterPass);
  bench.check_irq();
  bench.clear_irq(0xF0);
}

// Every map over capacity must leave fewer unallocated words than one burst overhead.
void check_unallocated(GrantBench& bench, uint64_t frame) {
  for (int p = 0; p < bench.ports(); p++) {
    const PortMap* map = bench.model().map(p, frame);
    if (map == nullptr || !map->built || map->exposed || !map->oversubscribed) continue;
    if (map->selection != Selection::Full) continue;
    int64_t left = bench.unallocated(p, frame);
    bench.harness().check(left >= 0 && left < int64_t(map->config.overhead()),
                          "port %d frame %llu: %lld words unallocated with demand over capacity, "
                          "overhead %u", p, (unsigned long long)frame, (long long)left,
                          map->config.overhead());
  }
}

// CLASSES
int test_classes(Harness& harness) {
  GrantBench bench(harness);
  bench.set_ready_percent(60);
  bench.reset();
  int allocs = harness.sizes().allocs_per_port;

  // Port 0: the non-assured shares meet the weight-255 and weight-2 requests exactly in the
  // first round and leave the weight-5 request one word short for the second. What the
  // rounds leave goes to non-assured requests, so best effort gets nothing.
  bench.write_profile(0, 5, fixed_only(0, 30000));
  const int na_weights[] = {255, 5, 2, 1, 0};
  const uint32_t na_requests[] = {8563, 168, 67, 5000, 100};
  for (int k = 0; k < 5; k++) {
    ClassRequest request;
    request.terminal = 1 + k;
    request.non_assured = na_requests[k];
    request.maximum = na_requests[k];
    request.weight = na_weights[k];
    bench.write_profile(0, 10 + k, class_profile(request));
  }
  for (int k = 0; k < 3; k++) {
    ClassRequest request;
    request.terminal = 6 + k;
    request.maximum = 4000;
    request.weight = 3 * k;
    bench.write_profile(0, 20 + k, class_profile(request));
  }

  // Port 1: the non-assured requests fit, so best effort shares by weight.
  bench.write_profile(1, 5, fixed_only(0, 25000));
  for (int k = 0; k < 3; k++) {
    ClassRequest request;
    request.terminal = 1 + k;
    request.non_assured = 500;
    request.maximum = 500;
    request.weight = 9;
    bench.write_profile(1, 100 + k, class_profile(request));
  }
  const int be_weights[] = {200, 17, 1, 64};
  for (int k = 0; k < 4; k++) {
    ClassRequest request;
    request.terminal = 4 + k;
    request.non_assured = 50;
    request.maximum = 6000;
    request.weight = be_weights[k];
    bench.write_profile(1, 200 + k, class_profile(request));
  }

  // Port 2: 28 terminals with 38,500 guaranteed words beside 100 best-effort terminals.
  for (int t = 0; t < 28; t++) bench.write_profile(2, t, fixed_only(t, 1375));
  for (int t = 28; t < 128; t++) {
    ClassRequest request;
    request.terminal = t;
    request.maximum = 300;
    request.weight = 1 + t % 7;
    bench.write_profile(2, t + 100, class_profile(request));
  }

  // Port 3: a 12-word overhead, two fixed IDs that leave 12 words, and one best-effort
  // terminal waiting. The last open grant takes the 12 words: index 7 or 300, whichever
  // comes later in the frame's serving order.
  bench.write_port(3, kPortOverhead, overhead_value(6, 5, 1));
  bench.write_profile(3, 7, fixed_only(0, 20000, 30000));
  bench.write_profile(3, 300, fixed_only(1, 18844, 30000));
  ClassRequest waiting;
  waiting.terminal = 2;
  waiting.maximum = 2000;
  waiting.weight = 1;
  bench.write_profile(3, 400, class_profile(waiting));
  // Reports from the frame of the apply are used from the pass of the next.
  uint64_t first = bench.commit() + 3;
  uint64_t last = first + 8;

  for (int p = 0; p < bench.ports(); p++) {
    for (int i = 0; i < allocs; i++) {
      if ((p == 0 && i >= 10 && i < 23) || (p == 1 && i >= 100) || (p == 2 && i >= 128) ||
          (p == 3 && i == 400)) {
        Profile profile = Profile::from_row(
            harness.registers().table_row(kTableProfile, uint32_t(512 * p + i)));
        if (profile.enable) {
          report_each_frame(bench, p, i, profile.terminal, kLargeDemand, bench.frame(), last + 4);
        }
      }
    }
  }

  for (uint64_t frame = first; frame <= first + 3; frame++) check_irq_after_pass(bench, frame);

  // Port 0: no word for best effort while non-assured requests are unmet.
  for (uint64_t frame = first; frame <= first + 3; frame++) {
    const std::vector<GrantRecord>* seen = bench.records(0, frame);
    if (seen == nullptr) continue;
    uint32_t non_assured = 0;
    for (int k = 0; k < 5; k++) non_assured += words_of(*seen, 10 + k);
    uint32_t best_effort = 0;
    for (int k = 0; k < 3; k++) best_effort += words_of(*seen, 20 + k);
    harness.check(non_assured >= 8832 && best_effort == 0,
                  "port 0 frame %llu: %u non-assured and %u best-effort words, expected at "
                  "least 8,832 and none", (unsigned long long)frame, non_assured, best_effort);
  }

  // Port 2: every guaranteed word, and no clip.
  uint32_t irq = harness.read(kRegIrqStatus);
  harness.check(!(irq & irq_clipped(2)), "port 2: clipped set with 38,500 guaranteed words");
  for (uint64_t frame = first; frame <= first + 3; frame++) {
    const std::vector<GrantRecord>* seen = bench.records(2, frame);
    if (seen == nullptr) continue;
    for (int t = 0; t < 28; t++) {
      harness.check(words_of(*seen, t) >= 1375, "port 2 frame %llu alloc %d: %u words, below its "
                    "1,375 fixed words", (unsigned long long)frame, t, words_of(*seen, t));
    }
  }

  // A round with zero weight sum: the sweep alone shares.
  for (int k = 0; k < 5; k++) {
    ClassRequest request;
    request.terminal = 1 + k;
    request.non_assured = na_requests[k];
    request.maximum = na_requests[k];
    bench.write_profile(0, 10 + k, class_profile(request));
  }
  for (int k = 0; k < 4; k++) {
    ClassRequest request;
    request.terminal = 4 + k;
    request.non_assured = 50;
    request.maximum = 6000;
    bench.write_profile(1, 200 + k, class_profile(request));
  }
  bench.commit();
  for (uint64_t frame = first + 5; frame <= last; frame++) check_irq_after_pass(bench, frame);
  bench.run_to(last + 1, 100);

  // Port 3: nothing unallocated, and exactly one fixed grant 12 words long.
  for (uint64_t frame = first; frame <= last; frame++) {
    const std::vector<GrantRecord>* seen = bench.records(3, frame);
    if (seen == nullptr) continue;
    uint32_t a = words_of(*seen, 7);
    uint32_t b = words_of(*seen, 300);
    std::vector<int> order = GrantModel::serving_order(frame, allocs);
    auto place = [&](int index) { return std::find(order.begin(), order.end(), index); };
    bool first_is_last = place(7) > place(300);
    uint32_t want_a = first_is_last ? 20012 : 20000;
    uint32_t want_b = first_is_last ? 18844 : 18856;
    harness.check(a == want_a && b == want_b && words_of(*seen, 400) == 0 &&
                      bench.unallocated(3, frame) == 0,
                  "port 3 frame %llu: grants %u and %u, waiting terminal %u, %lld unallocated; "
                  "expected %u and %u with nothing unallocated", (unsigned long long)frame, a, b,
                  words_of(*seen, 400), (long long)bench.unallocated(3, frame), want_a, want_b);
  }
  return harness.finish("grant_classes", compared_note(bench) + ", " + worst_note(bench));
}

// RANDOM CLASS LOADS
// The guaranteed part stays below the room of a low-rate frame, so nothing is clipped and
// every word beyond it is shared by the non-assured, best-effort and fill steps.
struct LoadShape {
  int ids = 40;
  uint32_t fixed_max = 60;
  uint32_t assured_max = 60;
  uint32_t monitor_step_max = 100;
  uint32_t non_assured_max = 3000;
  uint32_t maximum_max = 3000;
  bool intervals = true;
  bool monitoring = true;
};

struct Reporter {
  int port;
  int alloc;
  int terminal;
  uint32_t words;
  uint32_t offset;
};

// Reports start in the frame after the apply of the profiles.
void start_reports(GrantBench& bench, const std::vector<Reporter>& reporters, uint64_t last) {
  uint64_t first = bench.frame() + 1;
  for (const Reporter& reporter : reporters) {
    report_each_frame(bench, reporter.port, reporter.alloc, reporter.terminal, reporter.words,
                      first, last, reporter.offset);
  }
}

// Random profiles on one port, every one in every class, with demand beyond capacity.
std::vector<int> random_load(GrantBench& bench, int port, const LoadShape& shape,
                             std::vector<Reporter>* reporters) {
  std::mt19937& random = bench.harness().random();
  int allocs = bench.harness().sizes().allocs_per_port;
  std::set<int> chosen;
  while (int(chosen.size()) < shape.ids) chosen.insert(int(random() % uint32_t(allocs)));
  std::vector<int> indices(chosen.begin(), chosen.end());
  for (int index : indices) {
    ClassRequest request;
    request.terminal = int(random() % kTerminalsPerPort);
    request.fixed = random() % (shape.fixed_max + 1);
    request.assured = random() % (shape.assured_max + 1);
    request.non_assured = random() % (shape.non_assured_max + 1);
    request.maximum = 1000 + random() % shape.maximum_max;
    request.weight = int(random() % 256);
    int mode = shape.monitoring ? int(random() % 2) : 0;
    int interval_log = shape.intervals ? int(random() % 7) : 0;
    Profile profile = class_profile(request, mode, interval_log, int(random() % 64));
    profile.monitor_step = 1 + random() % shape.monitor_step_max;
    bench.write_profile(port, index, profile);
    if (mode == 0) {
      reporters->push_back(
          {port, index, request.terminal, kLargeDemand, uint32_t(1000 + random() % 30000)});
    }
  }
  return indices;
}

// One fixed ID that leaves a few hundred words, four polled terminals with no demand, and 40
// best-effort terminals whose maxima lie below their weighted shares. The best-effort share
// meets some of them and leaves others with nothing, whose overheads the fill gives out again.
// When fewer than one overhead is left at the end, the last open grant, often a polled ID far
// below its maximum, takes it. Sized for port 0 at 2.48832 Gb/s with a 14-word overhead and
// port 1 at 9.95328 Gb/s with an 8-word one.
void release_load(GrantBench& bench, int port, std::vector<Reporter>* reporters) {
  std::mt19937& random = bench.harness().random();
  const uint32_t fixed = port == 0 ? 8886 : 38316;
  bench.write_profile(port, 3, fixed_only(0, fixed, fixed));
  for (int k = 0; k < 4; k++) {
    ClassRequest polled;
    polled.terminal = 1 + k;
    polled.maximum = 300 + random() % 500;
    polled.weight = int(random() % 256);
    bench.write_profile(port, 130 * k + 60, class_profile(polled, 0, 0, 0));
  }
  for (int k = 0; k < 40; k++) {
    ClassRequest request;
    request.terminal = 5 + k;
    request.maximum = k % 4 == 1 ? 2 + random() % 4 : 2 + random() % 11;
    request.weight = k % 4 == 1 ? 255 : 0;
    int index = 12 * k + 7;
    bench.write_profile(port, index, class_profile(request));
    reporters->push_back({port, index, request.terminal, kLargeDemand,
                          uint32_t(8000 + random() % 20000)});
  }
}

// Equal requests of u words on more terminals than the room can open, beside one fixed ID at
// its maximum and two polled terminals with no demand. The class step has no room, because its
// reservations exceed what the fixed ID leaves, so the fill opens exactly 20 of the terminals
// and stops with one overhead left. Only the extension of a polled ID, whose maximum is its
// poll word plus one overhead, can take it. Non-assured requests are met by the first fill
// sweep, best-effort ones by the second. The port's rate, quiet window and overhead must be
// staged before the call and the quiet window must open in every frame.
void overhead_left_load(GrantBench& bench, int port, bool non_assured,
                        std::vector<Reporter>* reporters) {
  PortConfig config = PortConfig::read(bench.harness().registers(), port, true);
  const uint32_t overhead = config.overhead();
  const uint32_t request = non_assured ? 10 : 7;
  const uint32_t opened = 20;
  const uint32_t polled = 2;
  const uint32_t waiting = 60;
  uint32_t left = opened * (overhead + request) + overhead;
  uint32_t fixed = config.words() - config.quiet_length - left - (1 + polled) * overhead - polled;
  bench.harness().check(waiting * overhead > left && config.quiet_period_log == 0,
                        "port %d: the overhead-left load does not fit its port", port);
  bench.write_profile(port, 2, fixed_only(0, fixed, fixed));
  for (uint32_t k = 0; k < polled; k++) {
    ClassRequest poll;
    poll.terminal = 1 + int(k);
    poll.maximum = 1 + overhead;
    poll.weight = 7;
    bench.write_profile(port, 200 * int(k) + 100, class_profile(poll, 0, 0, 0));
  }
  for (uint32_t k = 0; k < waiting; k++) {
    ClassRequest item;
    item.terminal = 3 + int(k);
    item.non_assured = non_assured ? request : 0;
    item.maximum = request;
    item.weight = int(k % 5) * 60;
    int index = 8 * int(k) + 5;
    bench.write_profile(port, index, class_profile(item));
    reporters->push_back({port, index, item.terminal, kLargeDemand, 9000 + 200 * k});
  }
}

// Maps of the model in which the fill and the extension gave words
struct FillCounts {
  int fill = 0;
  int first_sweep = 0;
  int extension = 0;
  int extension_overhead = 0;  // the extension took exactly one overhead
};

void count_fill(GrantBench& bench, uint64_t frame, FillCounts* counts) {
  for (int p = 0; p < bench.ports(); p++) {
    const PortMap* map = bench.model().map(p, frame);
    if (map == nullptr || !map->built || map->exposed || map->selection != Selection::Full) {
      continue;
    }
    bool fill = false;
    bool first_sweep = false;
    uint64_t extension = 0;
    for (const AllocPass& id : map->ids) {
      fill = fill || id.fill > 0;
      // An ID short of G + N after the class steps gets fill words from the first sweep only.
      uint64_t class_words = id.granted_guaranteed + id.granted_non_assured;
      first_sweep = first_sweep || (id.fill > 0 && id.guaranteed + id.non_assured > class_words);
      extension += id.extension;
    }
    counts->fill += fill ? 1 : 0;
    counts->first_sweep += first_sweep ? 1 : 0;
    counts->extension += extension > 0 ? 1 : 0;
    counts->extension_overhead += extension == map->config.overhead() ? 1 : 0;
  }
}

int test_unallocated(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(34 * kFrameCycles);

  bench.write_port(1, kPortCtrl, 3);
  bench.write_port(2, kPortQuiet, quiet_value(1, 0, 700));
  bench.write_port(3, kPortCtrl, 3);
  bench.write_port(3, kPortQuiet, quiet_value(0, 0, 250));
  bench.write_port(0, kPortOverhead, overhead_value(6, 5, 3));
  bench.write_port(2, kPortOverhead, overhead_value(2, 2, 1));

  std::vector<Reporter> reporters;
  std::vector<std::vector<int>> random_ids;
  for (int p = 0; p < bench.ports(); p++) {
    LoadShape shape;
    shape.maximum_max = p % 2 == 0 ? 3000 : 1500;
    random_ids.push_back(random_load(bench, p, shape, &reporters));
  }

  // A report two cycles after the commit's wait has passed the pass start of the apply. The
  // ID is enabled by then, so the report counts.
  int fresh = 0;
  while (std::find(random_ids[0].begin(), random_ids[0].end(), fresh) != random_ids[0].end()) {
    fresh++;
  }
  ClassRequest request;
  request.terminal = 100;
  request.maximum = 900;
  request.weight = 5;
  bench.write_profile(0, fresh, class_profile(request));
  uint64_t end = bench.commit() + 20;
  start_reports(bench, reporters, end);
  bench.framer(0).schedule(harness.cycle() + 2,
                           queue_report_word(100, fresh, int(bench.frame() & 3), 4321));
  uint64_t fresh_frame = bench.frame() + 1;
  bench.run_to(fresh_frame, 2000);
  bench.check_demand_row(0, fresh);
  uint32_t ignored = harness.read(port_base(0) + kPortReportsIgnored);
  harness.check(ignored == bench.model().reports_ignored(0),
                "port 0 REPORTS_IGNORED %u, expected %u", ignored,
                bench.model().reports_ignored(0));
  printf("report right after the apply of alloc %d: REPORTS_IGNORED %u, expected %u\n",
         fresh, ignored, bench.model().reports_ignored(0));

  FillCounts counts;
  uint64_t first = bench.frame() + 3;
  for (uint64_t frame = first; frame < first + 5; frame++) {
    check_irq_after_pass(bench, frame);
    check_unallocated(bench, frame);
    count_fill(bench, frame, &counts);
  }

  // Swap the rates and the quiet windows.
  bench.write_port(0, kPortCtrl, 3);
  bench.write_port(0, kPortQuiet, quiet_value(0, 0, 100));
  bench.write_port(1, kPortCtrl, 1);
  bench.write_port(1, kPortQuiet, quiet_value(2, 1, 1200));
  bench.write_port(2, kPortCtrl, 3);
  bench.write_port(2, kPortQuiet, 0);
  bench.write_port(3, kPortCtrl, 1);
  bench.write_port(3, kPortQuiet, 0);
  uint64_t second = bench.commit() + 2;
  for (uint64_t frame = second; frame < second + 4; frame++) {
    check_irq_after_pass(bench, frame);
    check_unallocated(bench, frame);
    count_fill(bench, frame, &counts);
  }

  // Released reservations on ports 0 and 1, and one overhead left after the fill on ports 2
  // and 3, all replacing the random loads. Their reports start after the pass start of the
  // apply, so the maps from two frames after the first one carry the demand.
  random_ids[0].push_back(fresh);
  for (int p = 0; p < bench.ports(); p++) {
    for (int index : random_ids[p]) bench.write_profile(p, index, Profile());
  }
  std::vector<Reporter> released;
  release_load(bench, 0, &released);
  release_load(bench, 1, &released);
  bench.write_port(0, kPortQuiet, quiet_value(1, 0, 60));
  bench.write_port(1, kPortQuiet, quiet_value(1, 1, 150));
  bench.write_port(3, kPortQuiet, quiet_value(0, 0, 300));
  overhead_left_load(bench, 2, false, &released);
  overhead_left_load(bench, 3, true, &released);
  uint64_t third = bench.commit();
  for (const Reporter& reporter : released) {
    report_each_frame(bench, reporter.port, reporter.alloc, reporter.terminal, reporter.words,
                      third, third + 6, reporter.offset);
  }
  for (uint64_t frame = third + 3; frame < third + 6; frame++) {
    check_irq_after_pass(bench, frame);
    check_unallocated(bench, frame);
    count_fill(bench, frame, &counts);
  }
  bench.run_to(third + 6, 100);
  harness.check(counts.fill > 0 && counts.first_sweep > 0 && counts.extension > 0 &&
                    counts.extension_overhead > 0,
                "the model gave fill words in %d maps (first sweep in %d) and an extension in %d "
                "(exactly one overhead in %d), wanted at least one of each",
                counts.fill, counts.first_sweep, counts.extension, counts.extension_overhead);
  char note[160];
  snprintf(note, sizeof(note),
           ", fill words in %d maps (first sweep in %d), an extension in %d (one overhead in %d)",
           counts.fill, counts.first_sweep, counts.extension, counts.extension_overhead);
  int status = harness.finish("grant_unallocated", compared_note(bench) + note);
  printf("grant_unallocated: %s\n", worst_note(bench).c_str());
  return status;
}

// FIXED AND ASSURED SERVICE
struct PortSetting {
  bool low_rate;
  uint32_t quiet;
};

constexpr PortSetting kServiceSettings[] = {
    {false, 0},
    {true, 0},
    {false, quiet_value(1, 0, 900)},
    {true, quiet_value(0, 0, 300)},
};

// Budgets per port stay within 90% of the smallest room, so the IDs in the last frame of an
// interval always fit, while the long intervals that open together still clip. The window is
// two frames longer than the longest interval. Port p takes setting (p + setting_shift) % 4,
// so the one port of the layout build can run at the low rate with a quiet window.
int intervals_assured(Harness& harness, const char* name, int longest_log, int setting_shift) {
  GrantBench bench(harness);
  bench.set_ready_percent(80);
  bench.reset();
  const uint64_t frames = (uint64_t(1) << longest_log) + 2;
  harness.set_watchdog((frames + 10) * kFrameCycles);
  std::mt19937& random = harness.random();
  int allocs = harness.sizes().allocs_per_port;

  for (int p = 0; p < bench.ports(); p++) {
    const PortSetting& setting = kServiceSettings[(p + setting_shift) % 4];
    if (setting.low_rate) bench.write_port(p, kPortCtrl, 3);
    if (setting.quiet != 0) bench.write_port(p, kPortQuiet, setting.quiet);
  }

  // The long intervals open one after another from the first frame checked.
  uint64_t start = bench.frame();
  uint64_t first = start + 6;
  uint64_t last = first + frames - 1;
  uint64_t end = last + 4;
  std::vector<Reporter> reporters;
  for (int p = 0; p < bench.ports(); p++) {
    PortConfig config = PortConfig::read(harness.registers(), p, true);
    double room = 0.9 * double(config.words() - config.quiet_length -
                               kTerminalsPerPort * config.overhead());
    double load = 0;
    std::set<int> used;
    for (int k = 0; k < 40; k++) {
      int index = int(random() % uint32_t(allocs));
      if (!used.insert(index).second) continue;
      int interval_log = k < 6 ? longest_log : int(random() % uint32_t(longest_log + 1));
      double interval = double(1 << interval_log);
      double budget = interval * room * (k < 6 ? 0.1 : 0.01 + 0.02 * (random() % 100) / 100.0);
      ClassRequest request;
      request.terminal = int(random() % kTerminalsPerPort);
      uint32_t total = uint32_t(std::min(budget, 4000000.0));
      request.fixed = total / (2 + random() % 3);
      request.assured = total - request.fixed;
      request.non_assured = random() % 2000;
      request.maximum = random() % 8000;
      request.weight = int(random() % 256);
      int mode = int(random() % 2);
      int phase = k < 6 ? int((first + uint64_t(k % 2)) % 64) : int(random() % 64);
      Profile profile = class_profile(request, mode, interval_log, phase);
      profile.monitor_step = 1 + random() % 300;
      double poll = mode == 1 ? double(profile.monitor_step) : 1.0;
      double need = (double(total) + poll) / interval;
      if (load + need > room) break;
      load += need;
      bench.write_profile(p, index, profile);
      if (mode == 0) {
        uint32_t demand = random() % 3 == 0 ? total / 3 : kLargeDemand;
        reporters.push_back({p, index, request.terminal, demand, uint32_t(1000 + random() % 30000)});
      }
    }
    printf("port %d: guaranteed load %.0f of %.0f words per frame\n", p, load, room / 0.9);
  }

  uint64_t applied = bench.commit();
  start_reports(bench, reporters, end);
  harness.check(applied + 2 <= first, "profiles applied too late, frame %llu",
                (unsigned long long)applied);
  for (uint64_t frame = first; frame <= last; frame++) check_irq_after_pass(bench, frame);
  bench.run_to(last + 1, 100);

  int intervals = 0;
  for (int p = 0; p < bench.ports(); p++) intervals += bench.check_service(p, first, last);
  harness.check(intervals > 0, "no whole service interval was checked");
  char note[64];
  snprintf(note, sizeof(note), "%d service intervals checked, ", intervals);
  return harness.finish(name, note + compared_note(bench) + ", " + worst_note(bench));
}

// Intervals of up to 64 frames, and up to 16 frames on the full build
int test_intervals_assured(Harness& harness) {
  return intervals_assured(harness, "grant_intervals_assured", 6, 0);
}

int test_intervals_assured_short(Harness& harness) {
  return intervals_assured(harness, "grant_intervals_assured_short", 4, 0);
}

int test_intervals_assured_low_rate(Harness& harness) {
  return intervals_assured(harness, "grant_intervals_assured_low_rate", 6, 3);
}

// PASS TIME
int test_pass_time(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(40 * kFrameCycles);
  std::mt19937& random = harness.random();
  int allocs = harness.sizes().allocs_per_port;
  int per_terminal = std::max(1, allocs / kTerminalsPerPort);

  // DEADLINE at the pass target, so every full map compared shows the pass ended in time.
  for (int p = 0; p < bench.ports(); p++) {
    bench.write_port(p, kPortQuiet, quiet_value(uint32_t(p % 3), 0, 200 + 100 * uint32_t(p)));
    bench.write_port(p, kPortDeadline, kPassTarget);
  }
  for (int p = 0; p < bench.ports(); p++) {
    for (int i = 0; i < allocs; i++) {
      ClassRequest request;
      request.terminal = i / per_terminal;
      request.fixed = 20 + random() % 100;
      request.assured = random() % 200;
      request.non_assured = random() % 400;
      request.maximum = random() % 1200;
      request.weight = int(random() % 4 == 0 ? 0 : random() % 256);
      request.group = int(random() % kNumGroups);
      int mode = int(random() % 2);
      Profile profile = class_profile(request, mode, 0, 0);
      profile.monitor_step = 1 + random() % 100;
      bench.write_profile(p, i, profile);
    }
  }
  bench.commit();

  auto random_reports = [&](uint64_t frame) {
    for (int p = 0; p < bench.ports(); p++) {
      for (int k = 0; k < 300; k++) {
        uint64_t cycle = frame * kFrameCycles + 100 + random() % (kFrameCycles - 200);
        int alloc = int(random() % uint32_t(allocs));
        bench.framer(p).schedule(cycle, queue_report_word(alloc / per_terminal, alloc,
                                                          int(frame & 3), random() % 20000));
      }
    }
  };

  uint32_t worst[2] = {0, 0};
  uint64_t clipped = 0;
  for (int rate = 0; rate < 2; rate++) {
    if (rate == 1) {
      for (int p = 0; p < bench.ports(); p++) bench.write_port(p, kPortCtrl, 3);
      bench.commit();
    }
    uint64_t first = bench.frame() + 1;
    for (uint64_t frame = first; frame < first + 4; frame++) {
      random_reports(frame);
      bench.run_to(frame, kAfterPass);
      uint32_t cycles = bench.read_pass_cycles();
      harness.check(cycles > 0 && cycles <= kPassTarget,
                    "PASS_CYCLES %u at %s Gb/s in frame %llu, target 30,000", cycles,
                    rate == 0 ? "9.95328" : "2.48832", (unsigned long long)frame);
      worst[rate] = std::max(worst[rate], cycles);
      for (int p = 0; p < bench.ports(); p++) {
        const PortMap* map = bench.model().map(p, frame + 2);
        if (map != nullptr && map->clipped) clipped++;
      }
    }
  }
  bench.run_to(bench.frame() + 2, 100);
  harness.check(clipped > 0, "no map of the pass-time load was clipped");

  int status = harness.finish("grant_pass_time", compared_note(bench) + ", " + worst_note(bench));
  printf("grant_pass_time: PASS_CYCLES %u at 9.95328 Gb/s and %u at 2.48832 Gb/s with %d IDs "
         "in every class, %llu clipped maps, target 30,000\n", worst[0], worst[1],
         allocs * bench.ports(), (unsigned long long)clipped);
  return status;
}

// REPORTS MET BY THE PASS, EVERY CLASS ON DEMAND
int test_report_collision_classes(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  const int colliding = 40;
  const int other = 41;

  for (int p = 0; p < bench.ports(); p++) {
    ClassRequest request;
    request.terminal = 10;
    request.fixed = 300;
    request.assured = 5000;
    request.non_assured = 4000;
    request.maximum = 20000;
    request.weight = 10;
    bench.write_profile(p, colliding, class_profile(request, 0, 0, 0));
    request.terminal = 11;
    request.fixed = 100;
    request.assured = 900;
    request.non_assured = 2000;
    request.maximum = 9000;
    bench.write_profile(p, other, class_profile(request, 0, 1, 0));
  }
  uint64_t collide =
      bench.schedule_report_collision(bench.commit() + 2, 10, colliding, 11, other, 3000);

  for (uint64_t check = collide + 1; check < collide + 4; check++) {
    bench.run_to(check, 2000);
    for (int p = 0; p < bench.ports(); p++) {
      bench.check_demand_row(p, colliding);
      bench.check_demand_row(p, other);
    }
    bench.check_irq();
    for (int p = 0; p < bench.ports(); p++) {
      bench.framer(p).schedule(check * kFrameCycles + 10000,
                               queue_report_word(10, colliding, int(check & 3),
                                                 12000 + 1000 * uint32_t(check)));
    }
  }
  bench.run_to(collide + 5, 100);
  return harness.finish("grant_report_collision_classes",
                        compared_note(bench) + ", " + worst_note(bench));
}

}  // namespace

// REPORTS DURING THE SWEEP
// One ID is reported in every cycle of the first 1,500 of each frame, which spans its
// request sweep even when the pass starts late, so some report meets the read of that ID.
int test_report_sweep(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(40 * kFrameCycles);
  std::mt19937& random = harness.random();
  int allocs = harness.sizes().allocs_per_port;
  int per_terminal = std::max(1, allocs / kTerminalsPerPort);
  int target = allocs / 2;

  for (int p = 0; p < bench.ports(); p++) bench.write_port(p, kPortDeadline, kPassTarget);
  for (int p = 0; p < bench.ports(); p++) {
    for (int i = 0; i < allocs; i++) {
      ClassRequest request;
      request.terminal = i / per_terminal;
      request.fixed = 20 + random() % 100;
      request.assured = random() % 200;
      request.non_assured = random() % 400;
      request.maximum = random() % 1200;
      request.weight = int(random() % 4 == 0 ? 0 : random() % 256);
      request.group = int(random() % kNumGroups);
      Profile profile = class_profile(request, int(random() % 2), 0, 0);
      profile.monitor_step = 1 + random() % 100;
      bench.write_profile(p, i, profile);
    }
  }
  bench.commit();

  long sent = 0;
  uint64_t first = bench.frame() + 1;
  for (uint64_t frame = first; frame < first + 3; frame++) {
    for (int p = 0; p < bench.ports(); p++) {
      for (uint64_t c = 0; c < 1500; c++) {
        bench.framer(p).schedule(frame * kFrameCycles + c,
                                 queue_report_word(target / per_terminal, target, int(frame & 3),
                                                   random() % 20000));
        sent++;
      }
    }
    bench.run_to(frame, kAfterPass);
  }
  bench.run_to(bench.frame() + 2, 100);
  harness.check(sent > 0, "no report was sent");

  char note[64];
  snprintf(note, sizeof(note), "%ld reports of ID %d in sweep windows, ", sent, target);
  return harness.finish("grant_report_sweep", note + compared_note(bench));
}

bool run_grant_class_test(const std::string& name, Harness& harness, int* status) {
  struct Entry {
    const char* name;
    int (*run)(Harness&);
  };
  static const Entry kTests[] = {
      {"grant_classes", test_classes},
      {"grant_unallocated", test_unallocated},
      {"grant_intervals_assured", test_intervals_assured},
      {"grant_intervals_assured_short", test_intervals_assured_short},
      {"grant_intervals_assured_low_rate", test_intervals_assured_low_rate},
      {"grant_pass_time", test_pass_time},
      {"grant_report_sweep", test_report_sweep},
      {"grant_report_collision_classes", test_report_collision_classes},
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
