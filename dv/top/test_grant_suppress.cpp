#include <cstdio>
#include <string>
#include <vector>

#include "delim_tests.h"
#include "grant_bench.h"
#include "grant_framer.h"
#include "harness.h"
#include "stimulus.h"

namespace ask {

namespace {

constexpr uint32_t kGuard = 4;
constexpr uint32_t kPreamble = 3;
constexpr uint32_t kDelimiterWords = 1;
constexpr uint32_t kOverheadWords = kGuard + kPreamble + kDelimiterWords;
constexpr uint32_t kTolerance = 4;
constexpr uint32_t kStrobeOffset = 1;
constexpr uint32_t kDeadline = 34000;
constexpr uint32_t kReportLag = 16;
constexpr uint32_t kFixedWords = 20;
constexpr uint32_t kGrantWords = kFixedWords + 1;  // poll and fixed words
constexpr uint32_t kMaximum = 100;
constexpr uint64_t kRowDelay = 5;  // an outcome due in T reaches the terminal row in T + 5
constexpr uint32_t kRowCheckCycle = 2000;

const std::vector<int> kAll = {0, 3, 4, 5};

// Three IDs from the top index down on terminal 0, then one each on terminals 3, 4 and 5.
std::vector<int> ids_of(int terminal, int allocs) {
  if (terminal == 0) return {allocs - 3, allocs - 2, allocs - 1};
  return {allocs - 1 - terminal};
}

Profile polled_profile(int terminal) {
  Profile profile;
  profile.terminal = terminal;
  profile.fixed = kFixedWords;
  profile.maximum = kMaximum;
  profile.mode = 0;
  profile.enable = true;
  return profile;
}

std::string terminal_list(const std::vector<int>& terminals) {
  std::string text;
  for (int terminal : terminals) text += (text.empty() ? "" : " ") + std::to_string(terminal);
  return text.empty() ? "none" : text;
}

// MAPS FROM THE PLACEMENT RULES
// Bursts follow from word 0 in terminal order, each its overhead and then its grants.
std::vector<GrantRecord> expected_records(const std::vector<int>& served, int allocs) {
  std::vector<GrantRecord> records(1);
  records[0].quiet = true;
  uint32_t word = 0;
  for (int terminal : served) {
    word += kOverheadWords;
    for (int alloc : ids_of(terminal, allocs)) {
      GrantRecord record;
      record.alloc = alloc;
      record.start = word;
      record.size = kGrantWords;
      record.report_req = true;
      records.push_back(record);
      word += kGrantWords;
    }
  }
  records.back().last = true;
  return records;
}

// Cycle after the map's frame start in which a burst's outcome reaches its row. At one word a
// cycle, T is the frame start plus the span's last word plus the report lag.
uint64_t outcome_offset(const std::vector<int>& served, int terminal, int allocs) {
  std::vector<uint32_t> delimiters;
  uint32_t word = 0;
  size_t position = served.size();
  for (size_t k = 0; k < served.size(); k++) {
    if (served[k] == terminal) position = k;
    delimiters.push_back(word + kGuard + kPreamble);
    word += kOverheadWords + kGrantWords * uint32_t(ids_of(served[k], allocs).size());
  }
  if (position == served.size()) return 0;
  uint32_t last = position + 1 < served.size()
                      ? (delimiters[position] + delimiters[position + 1]) / 2
                      : kWordsHigh - 1;
  return uint64_t(last) + kReportLag + kRowDelay;
}

// The records seen and the model's map must both hold exactly the grants of the served
// terminals, so a model that follows a wrong design cannot pass.
void check_served(GrantBench& bench, uint64_t frame, const std::vector<int>& served) {
  Harness& harness = bench.harness();
  int allocs = harness.sizes().allocs_per_port;
  std::vector<GrantRecord> wanted = expected_records(served, allocs);

  const std::vector<GrantRecord>* seen = bench.records(0, frame);
  bool same = seen != nullptr && seen->size() == wanted.size();
  for (size_t i = 0; same && i < wanted.size(); i++) same = same_record(wanted[i], (*seen)[i]);
  std::vector<int> seen_terminals;
  if (seen != nullptr) {
    for (int terminal : kAll) {
      for (const GrantRecord& record : *seen) {
        if (!record.quiet && record.alloc == ids_of(terminal, allocs).back()) {
          seen_terminals.push_back(terminal);
          break;
        }
      }
    }
  }
  harness.check(same, "map %llu: %zu records with the grants of terminals %s, expected %zu "
                "records with the grants of terminals %s", (unsigned long long)frame,
                seen == nullptr ? size_t(0) : seen->size(), terminal_list(seen_terminals).c_str(),
                wanted.size(), terminal_list(served).c_str());

  // The bench gives a map that differed the records seen, so the model's own full map is placed
  // again from its pass.
  const PortMap* map = bench.model().map(0, frame);
  PortMap own = map != nullptr ? *map : PortMap();
  own.choose(Selection::Full);
  bool model_same = map != nullptr && own.grants.size() + 1 == wanted.size();
  for (size_t i = 0; model_same && i < own.grants.size(); i++) {
    const Grant& grant = own.grants[i];
    const GrantRecord& record = wanted[i + 1];
    model_same = grant.alloc == record.alloc && grant.start == record.start &&
                 grant.size == record.size && grant.report_req == record.report_req;
  }
  harness.check(model_same, "model map %llu does not hold exactly the grants of terminals %s",
                (unsigned long long)frame, terminal_list(served).c_str());
  printf("map %llu: grants of terminals %s\n", (unsigned long long)frame,
         terminal_list(seen_terminals).c_str());
}

// A terminal's burst goes missing in one map, and the pass of the frame in which the outcome
// reaches the row starts behind replayed rows, from_pass cycles before or after the outcome.
// Returns the map that pass builds.
uint64_t hold_pass(GrantBench& bench, uint64_t missing, int terminal, int rows,
                   int64_t from_pass) {
  Harness& harness = bench.harness();
  int allocs = harness.sizes().allocs_per_port;
  uint64_t lands = missing * kFrameCycles + outcome_offset(kAll, terminal, allocs);
  uint64_t pass_frame = lands / kFrameCycles;
  harness.check(bench.frame() + 1 == pass_frame,
                "terminal %d: outcome lands in frame %llu, rows staged in frame %llu", terminal,
                (unsigned long long)pass_frame, (unsigned long long)bench.frame());

  const PortMap* map = bench.model().map(0, missing);
  uint64_t modelled = 0;
  for (size_t k = 0; map != nullptr && k < map->bursts.size(); k++) {
    if (map->bursts[k].terminal != terminal) continue;
    uint64_t words = uint64_t(map->bursts[k].span_last) + map->config.report_lag;
    modelled = missing * kFrameCycles + words * map->config.step() + kRowDelay;
  }
  harness.check(modelled == lands, "terminal %d in map %llu: the model's outcome reaches the "
                "row in cycle %llu, the placement rules give %llu", terminal,
                (unsigned long long)missing, (unsigned long long)modelled,
                (unsigned long long)lands);

  // Disabled rows of unused IDs change nothing but the pass start.
  for (int i = 0; i < rows; i++) bench.write_profile(0, i, Profile());
  uint64_t applied = bench.commit();
  uint64_t pass = harness.last_apply_pass_start();
  harness.check(applied == pass_frame && pass == pass_frame * kFrameCycles + 4 * uint64_t(rows) &&
                bench.model().pass_start(pass_frame) == pass,
                "pass of frame %llu starts in cycle %llu, planned for frame %llu with %d rows",
                (unsigned long long)applied, (unsigned long long)pass,
                (unsigned long long)pass_frame, rows);
  int64_t offset = int64_t(lands) - int64_t(pass);
  harness.check(offset == from_pass, "terminal %d: outcome reaches the row %lld cycles from the "
                "pass start, planned %lld", terminal, (long long)offset, (long long)from_pass);
  printf("terminal %d missing in map %llu: outcome reaches the row in cycle %llu, pass of frame "
         "%llu starts in cycle %llu (T + 5 = P %+lld)\n", terminal, (unsigned long long)missing,
         (unsigned long long)lands, (unsigned long long)pass_frame, (unsigned long long)pass,
         (long long)offset);
  return pass_frame + 2;
}

}  // namespace

// SUPPRESSION AT THE PASS START
int test_grant_suppress_pass_start(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  int allocs = harness.sizes().allocs_per_port;

  bench.write_port(0, kPortOverhead, overhead_value(kGuard, kPreamble, kDelimiterWords));
  bench.write_port(0, kPortWindow, kTolerance | (kStrobeOffset << 8));
  bench.write_port(0, kPortQuiet, 0);
  bench.write_port(0, kPortDeadline, kDeadline);
  bench.write_port(0, kPortFaultLimit, 1);
  bench.write_port(0, kPortReportLag, kReportLag);
  for (int terminal : kAll) {
    for (int alloc : ids_of(terminal, allocs)) {
      bench.write_profile(0, alloc, polled_profile(terminal));
    }
  }
  uint64_t first = bench.commit() + 2;

  // Terminal 0 falls silent from the first map, missing in the three maps that still carry it,
  // and comes back once its row is cleared. Later, terminals 5, 3 and 0 miss one burst each.
  bench.framer(0).set_behaviour(0, absent(first, first + 4));
  bench.framer(0).set_behaviour(5, absent(first + 5, first + 5));
  bench.framer(0).set_behaviour(3, absent(first + 7, first + 7));
  bench.framer(0).set_behaviour(0, absent(first + 8, first + 8));

  // OUTCOME DURING A PASS
  uint64_t frame_start = first * kFrameCycles;
  uint64_t lands = frame_start + outcome_offset(kAll, 0, allocs);
  bench.run_to(first, 1);
  harness.check(bench.model().pass_start(first) == frame_start,
                "pass of frame %llu starts in cycle %llu, not in its first cycle",
                (unsigned long long)first,
                (unsigned long long)bench.model().pass_start(first));
  harness.check(bench.model().outcome_due(lands, lands) &&
                !bench.model().outcome_due(frame_start, lands - 1),
                "the model has no outcome reaching terminal 0's row in cycle %llu",
                (unsigned long long)lands);
  printf("terminal 0 missing in map %llu (F = %llu): outcome reaches the row in cycle %llu, "
         "F + %llu, while the pass of frame %llu runs\n", (unsigned long long)first,
         (unsigned long long)frame_start, (unsigned long long)lands,
         (unsigned long long)(lands - frame_start), (unsigned long long)first);
  bench.run_to(first, kRowCheckCycle);
  bench.check_terminal_row(0, 0);
  bench.check_irq();

  // CLEAR AFTER THE LAST OUTCOME
  bench.run_to(first + 2, kRowCheckCycle);
  bench.check_terminal_row(0, 0);
  bench.clear_terminal(0, 0);
  uint64_t cleared = bench.commit();
  harness.check(cleared == first + 3, "terminal row cleared at frame %llu, planned for %llu",
                (unsigned long long)cleared, (unsigned long long)(first + 3));
  bench.check_terminal_row(0, 0);

  // PASS STARTS BESIDE AN OUTCOME
  bench.run_to(first + 5, kRowCheckCycle);
  uint64_t at_start = hold_pass(bench, first + 5, 5, 5, 0);
  uint64_t after_start = hold_pass(bench, first + 7, 3, 28, 1);
  uint64_t before_start = hold_pass(bench, first + 8, 0, 16, -1);
  bench.run_to(first + 10, 100);

  // SERVED TERMINALS
  struct Served {
    uint64_t frame;
    std::vector<int> terminals;
  };
  const std::vector<Served> plan = {
      {first, kAll},
      {first + 1, kAll},
      {first + 2, kAll},  // pass started 63 cycles before the outcome
      {first + 3, {3, 4, 5}},
      {first + 4, {3, 4, 5}},
      {first + 5, kAll},  // first pass after the clear
      {first + 6, kAll},
      {first + 7, kAll},
      {at_start, kAll},          // terminal 5's outcome in the pass's first cycle
      {after_start, {0, 3, 4}},  // terminal 3's one cycle after it
      {before_start, {4}},       // terminal 0's one cycle before it
  };
  harness.check(after_start == at_start + 1 && before_start == at_start + 2,
                "boundary maps %llu, %llu and %llu are not consecutive",
                (unsigned long long)at_start, (unsigned long long)after_start,
                (unsigned long long)before_start);
  for (const Served& served : plan) check_served(bench, served.frame, served.terminals);
  for (int terminal : kAll) bench.check_terminal_row(0, terminal);
  bench.check_irq();
  harness.check(bench.maps_compared() >= uint64_t(bench.ports()) * (first + 9),
                "only %llu maps compared", (unsigned long long)bench.maps_compared());
  return harness.finish("grant_suppress_pass_start", compared_note(bench));
}

}  // namespace ask
