#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vask_top.h"
#include "delim_events.h"
#include "delim_tests.h"
#include "grant_bench.h"
#include "grant_framer.h"
#include "harness.h"
#include "signals.h"

namespace ask {

namespace {

constexpr uint32_t kReadCycle = 20000;  // frame cycle with no outcome near
constexpr uint32_t kQuietWriteCycle = 31500;
constexpr uint64_t kRowClearance = 300;
constexpr int kDrainLimit = kDelimQueueDepth + 4;

Profile fixed_burst(int terminal, uint32_t words) {
  Profile profile;
  profile.terminal = terminal;
  profile.fixed = words;
  profile.mode = 1;
  profile.enable = true;
  return profile;
}

uint32_t window_value(uint32_t tolerance, uint32_t strobe_offset) {
  return tolerance | (strobe_offset << 8);
}

uint32_t quiet_value(uint32_t period_log, uint32_t phase, uint32_t length) {
  return period_log | (phase << 8) | (length << 16);
}

const char* queue_name(DelimQueue queue) {
  return queue == DelimQueue::Drift ? "DRIFT" : "RANGING";
}

uint32_t event_address(int port, DelimQueue queue) {
  return port_base(port) + (queue == DelimQueue::Drift ? kPortDriftEvent : kPortRangingEvent);
}

uint32_t status_address(int port, DelimQueue queue) {
  return port_base(port) + (queue == DelimQueue::Drift ? kPortDriftStatus : kPortRangingStatus);
}

uint64_t cycle_of(uint64_t frame, uint32_t frame_cycle) {
  return frame * kFrameCycles + frame_cycle;
}

void run_until(Harness& harness, uint64_t cycle) {
  if (cycle > harness.cycle()) harness.run(cycle - harness.cycle());
}

// EVENT BENCH
// Adds the event queues, the drift fields of the terminal rows and the interrupt bits above bit
// 19 to what the grant bench checks.
class EventBench {
 public:
  explicit EventBench(GrantBench& grant)
      : grant_(grant),
        harness_(grant.harness()),
        model_(harness_.sizes(), harness_.registers(), grant.model()),
        last_report_(harness_.sizes().num_ports, 0) {
    harness_.add_monitor([this](uint64_t cycle) { monitor(cycle); });
    harness_.registers().add_row_listener(
        [this](int table, uint32_t index, const Row& row, uint64_t write_cycle) {
          (void)row;
          if (table != kTableTerminal) return;
          model_.terminal_cleared(int(index / kTerminalsPerPort), int(index % kTerminalsPerPort),
                                  write_cycle);
        });
  }

  void reset() {
    grant_.reset(false);
    model_.reset();
    harness_.wait_init_done();
  }

  DelimEvents& model() { return model_; }
  GrantBench& grant() { return grant_; }
  uint64_t last_report_cycle(int port) const { return last_report_[port]; }
  uint64_t events_checked() const { return events_checked_; }
  // Remembers the cycle of every delimiter report from now on.
  void keep_presented() { keep_presented_ = true; }
  bool presented(int port, uint64_t cycle) const { return presented_.count({port, cycle}) > 0; }

  // Reads an event register, in the cycle given when it is not zero, against the model.
  uint32_t read_event(int port, DelimQueue queue, uint64_t at = 0) {
    if (at != 0) {
      harness_.check(harness_.cycle() <= at,
                     "port %d: %s_EVENT read wanted in cycle %llu, now %llu", port,
                     queue_name(queue), (unsigned long long)at,
                     (unsigned long long)harness_.cycle());
      run_until(harness_, at);
    }
    auto read = harness_.axil().post_read(event_address(port, queue));
    harness_.wait_until([&] { return read->done; }, 2000, "an event read");
    if (at != 0 && read->read_cycle != at) {
      harness_.fail(harness_.cycle(), "port %d: %s_EVENT read placed in cycle %llu, wanted %llu",
                    port, queue_name(queue), (unsigned long long)read->read_cycle,
                    (unsigned long long)at);
    }
    uint32_t expected = model_.read_event(port, queue, read->read_cycle);
    events_checked_ += (expected & kDelimEventValid) ? 1 : 0;
    harness_.check(read->data == expected && read->response == 0,
                   "port %d: %s_EVENT read in cycle %llu returned 0x%08x resp %u, expected 0x%08x",
                   port, queue_name(queue), (unsigned long long)read->read_cycle, read->data,
                   read->response, expected);
    return read->data;
  }

  uint32_t check_status(int port, DelimQueue queue) {
    auto read = harness_.axil().post_read(status_address(port, queue));
    harness_.wait_until([&] { return read->done; }, 2000, "a status read");
    uint32_t expected = model_.read_status(port, queue, read->read_cycle);
    harness_.check(read->data == expected,
                   "port %d: %s_STATUS in cycle %llu is 0x%08x (%u entries, %u dropped), expected "
                   "0x%08x (%u entries, %u dropped)",
                   port, queue_name(queue), (unsigned long long)read->read_cycle, read->data,
                   read->data & 0xFF, read->data >> 16, expected, expected & 0xFF, expected >> 16);
    return expected;
  }

  // Reads the queue until it reads empty.
  int drain(int port, DelimQueue queue) {
    int events = 0;
    for (int i = 0; i < kDrainLimit; i++) {
      uint32_t value = read_event(port, queue);
      if (!(value & kDelimEventValid)) break;
      events++;
    }
    return events;
  }

  void check_queue(int port, DelimQueue queue) {
    check_status(port, queue);
    drain(port, queue);
    check_status(port, queue);
  }

  void check_irq() {
    auto read = harness_.axil().post_read(kRegIrqStatus);
    harness_.wait_until([&] { return read->done; }, 2000, "an IRQ_STATUS read");
    uint32_t grant_value = 0;
    uint32_t grant_known = 0;
    grant_.model().irq_expected(read->read_cycle, &grant_value, &grant_known);
    uint32_t event_value = 0;
    uint32_t event_known = 0;
    model_.irq_expected(read->read_cycle, &event_value, &event_known);
    uint32_t value = grant_value | event_value;
    uint32_t known = grant_known | event_known;
    harness_.check((read->data & known) == (value & known),
                   "IRQ_STATUS in cycle %llu is 0x%07x, expected 0x%07x in the known bits 0x%07x",
                   (unsigned long long)read->read_cycle, read->data, value & known, known);
  }

  void clear_irq(uint32_t bits) {
    uint64_t cycle = grant_.write_register(kRegIrqStatus, bits);
    grant_.model().irq_cleared(bits, cycle);
    model_.irq_cleared(bits, cycle);
  }

  // The whole terminal row, read where no outcome lands.
  void check_row(int port, int terminal) {
    for (int tries = 0; tries < 100000; tries++) {
      uint64_t now = harness_.cycle();
      uint64_t first = now > kRowClearance ? now - kRowClearance : 0;
      if (!grant_.model().outcome_due(first, now + kRowClearance) &&
          !model_.outcome_due(first, now + kRowClearance)) {
        break;
      }
      harness_.step();
    }
    Row row = harness_.table_read(kTableTerminal, uint32_t(kTerminalsPerPort * port + terminal));
    const TerminalState& state = grant_.model().terminal(port, terminal);
    const TerminalDrift& drift = model_.row(port, terminal);
    uint32_t faults = uint32_t(row.get(0, 8));
    int last = int(row.get(8, 2));
    bool suppressed = row.get(10, 1);
    int offset = int(int16_t(uint16_t(row.get(11, 16))));
    bool flag = row.get(27, 1);
    bool same = faults == state.faults && last == int(state.last) &&
                suppressed == state.suppressed && offset == drift.offset && flag == drift.drift;
    harness_.check(same,
                   "terminal row %d.%d: faults %u outcome %d suppressed %d offset %d drift %d, "
                   "expected %u %d %d %d %d",
                   port, terminal, faults, last, suppressed, offset, flag, state.faults,
                   int(state.last), state.suppressed, drift.offset, drift.drift);
  }

  // Places a ranging report so that it is presented in the cycle given.
  void send_report(int port, uint64_t cycle, uint64_t frame, uint32_t word) {
    grant_.framer(port).schedule(cycle, delimiter_report_word(0, int(frame & 3), word));
  }

 private:
  void monitor(uint64_t cycle) {
    Vask_top* top = harness_.top();
    for (int p = 0; p < harness_.sizes().num_ports; p++) {
      if (!get_bits(top->framer_ing_valid, p, 1)) continue;
      if (get_bits(top->framer_ing_kind, 2 * p, 2) != 2) continue;
      int tag = int(get_bits(top->framer_ing_frame_tag, 2 * p, 2));
      uint32_t data = uint32_t(get_bits(top->framer_ing_data, 32 * p, 32));
      model_.delimiter_report(p, tag, data & 0xFFFF, cycle);
      last_report_[p] = cycle;
      if (keep_presented_) presented_.insert({p, cycle});
    }
    model_.tick(cycle);
  }

  GrantBench& grant_;
  Harness& harness_;
  DelimEvents model_;
  std::vector<uint64_t> last_report_;
  uint64_t events_checked_ = 0;
  bool keep_presented_ = false;
  std::set<std::pair<int, uint64_t>> presented_;
};

std::string events_note(EventBench& bench) {
  char note[160];
  snprintf(note, sizeof(note), "%llu events read, %llu drift and %llu ranging events modelled, "
           "%llu maps compared", (unsigned long long)bench.events_checked(),
           (unsigned long long)bench.model().events_pushed(DelimQueue::Drift),
           (unsigned long long)bench.model().events_pushed(DelimQueue::Ranging),
           (unsigned long long)bench.grant().maps_compared());
  return note;
}

// DRIFT
struct DriftPlan {
  uint32_t limit;
  uint32_t tolerance;
};

const std::vector<int> kDriftTerminals = {2, 9, 17, 30, 41, 66, 100};

// Offsets DRIFT_LIMIT - 1, DRIFT_LIMIT and DRIFT_LIMIT + 1 of both signs, then one outside
// the window.
std::vector<int> drift_offsets(const DriftPlan& plan) {
  int limit = int(plan.limit);
  return {-(limit + 1), -limit, -(limit - 1), limit - 1, limit, limit + 1, int(plan.tolerance) + 1};
}

// A high-rate map's last burst is due in frame cycle REPORT_LAG - 1 of the next frame, and its
// outcome reaches the row five cycles later.
constexpr uint64_t kOutcomeReachesRow = 4;

// Frame cycle in which replayed terminal row k clears its row, behind the given profile rows.
uint64_t clear_cycle(size_t row, size_t profiles_before) {
  std::vector<int> tables(profiles_before, kTableProfile);
  tables.resize(profiles_before + row + 1, kTableTerminal);
  return replay_plan(0, tables).cycles.back() + 1;
}

void check_drift_frame(EventBench& bench, uint64_t frame) {
  GrantBench& grant = bench.grant();
  run_until(grant.harness(), cycle_of(frame, kReadCycle));
  for (int p = 0; p < grant.ports(); p++) {
    bench.check_queue(p, DelimQueue::Drift);
    bench.check_status(p, DelimQueue::Ranging);
    for (int terminal : kDriftTerminals) bench.check_row(p, terminal);
  }
  bench.check_irq();
  bench.clear_irq(0x00F00000);
  bench.check_irq();
}

int test_drift(Harness& harness) {
  GrantBench grant(harness);
  EventBench bench(grant);
  bench.reset();
  const DriftPlan plans[4] = {{3, 4}, {1, 4}, {4, 5}, {2, 4}};

  for (int p = 0; p < grant.ports(); p++) {
    grant.write_port(p, kPortWindow, window_value(plans[p].tolerance, 1));
    grant.write_port(p, kPortFaultLimit, 0);
    grant.write_port(p, kPortDriftLimit, plans[p].limit);
    for (size_t i = 0; i < kDriftTerminals.size(); i++) {
      grant.write_profile(p, int(3 * i + p + 1), fixed_burst(kDriftTerminals[i], 60));
    }
  }
  // The outcome of the last burst on port 0 reaches its row in the cycle in which the seventh
  // replayed terminal row of the later commit clears that row.
  uint64_t clear_offset = clear_cycle(kDriftTerminals.size() - 1, 0);
  grant.write_port(0, kPortReportLag, uint32_t(clear_offset - kOutcomeReachesRow));
  uint64_t first = grant.commit() + 2;

  // Offsets as planned, then negated, then as planned again, with one terminal missing once.
  for (int p = 0; p < grant.ports(); p++) {
    std::vector<int> offsets = drift_offsets(plans[p]);
    for (size_t i = 0; i < kDriftTerminals.size(); i++) {
      int terminal = kDriftTerminals[i];
      int offset = offsets[i];
      int negated = i + 1 == kDriftTerminals.size() ? offset : -offset;
      grant.framer(p).set_behaviour(terminal, shifted(offset, first, first + 1));
      grant.framer(p).set_behaviour(terminal, shifted(negated, first + 2, first + 3));
      grant.framer(p).set_behaviour(terminal, shifted(offset, first + 4, first + 8));
    }
    grant.framer(p).set_behaviour(kDriftTerminals[4], absent(first + 1, first + 1));
  }

  check_drift_frame(bench, first + 1);
  check_drift_frame(bench, first + 2);

  // DRIFT_LIMIT 0 from the outcomes of frame first + 3 on, flags stay until the rows clear.
  run_until(harness, cycle_of(first + 2, kQuietWriteCycle));
  for (int p = 0; p < grant.ports(); p++) grant.write_port(p, kPortDriftLimit, 0);
  grant.commit();
  check_drift_frame(bench, first + 3);
  check_drift_frame(bench, first + 4);

  // Cleared rows, and a limit one higher than before. The rows are replayed 4 cycles apart
  // from the frame start, so the later ones clear after the outcome of the frame's last burst
  // reached its row.
  run_until(harness, cycle_of(first + 4, kQuietWriteCycle));
  for (int p = 0; p < grant.ports(); p++) {
    for (int terminal : kDriftTerminals) grant.clear_terminal(p, terminal);
    grant.write_port(p, kPortDriftLimit, plans[p].limit + 1);
  }
  grant.commit();
  const PortMap* map = grant.model().map(0, first + 4);
  bool meet = false;
  if (map != nullptr && !map->bursts.empty()) {
    int last_burst = int(map->bursts.size()) - 1;
    uint64_t landing = bench.model().outcome_cycle(0, first + 4, last_burst);
    uint64_t cleared = harness.last_apply_frame_start() + clear_offset;
    meet = map->bursts.back().terminal == kDriftTerminals.back() && landing == cleared;
    printf("last outcome of port 0 reaches its row in cycle %llu, the replayed row clears it in "
           "%llu\n", (unsigned long long)landing, (unsigned long long)cleared);
  }
  harness.check(meet, "the stimulus missed the clear meeting an outcome");
  for (int p = 0; p < grant.ports(); p++) {
    for (int terminal : kDriftTerminals) bench.check_row(p, terminal);
  }
  check_drift_frame(bench, first + 6);
  check_drift_frame(bench, first + 7);
  return harness.finish("grant_drift", events_note(bench));
}

// QUEUE OVERFLOW AND READS MEETING PUSHES
int test_event_overflow(Harness& harness) {
  GrantBench grant(harness);
  EventBench bench(grant);
  bench.reset();
  const int drift_port = 0;
  const int ranging_port = 1;
  const int drift_bursts = 10;

  grant.write_port(drift_port, kPortFaultLimit, 0);
  grant.write_port(drift_port, kPortDriftLimit, 3);
  for (int i = 0; i < drift_bursts; i++) {
    grant.write_profile(drift_port, 20 + i, fixed_burst(10 + 4 * i, 40));
    int offset = (i % 2 == 0 ? 1 : -1) * (3 + (i / 2) % 2);
    grant.framer(drift_port).set_behaviour(10 + 4 * i, shifted(offset, 0, ~uint64_t(0)));
  }
  grant.write_port(ranging_port, kPortFaultLimit, 0);
  grant.write_port(ranging_port, kPortQuiet, quiet_value(0, 0, 400));
  grant.write_profile(ranging_port, 5, fixed_burst(3, 100));
  grant.write_profile(ranging_port, 6, fixed_burst(4, 100));
  for (int p = 2; p < grant.ports(); p++) {
    grant.write_profile(p, 7, fixed_burst(1, 300));
    grant.write_profile(p, 8, fixed_burst(5, 200));
  }
  uint64_t first = grant.commit() + 2;

  // Drift queue overflow, then a drain.
  run_until(harness, cycle_of(first + 2, kReadCycle));
  uint32_t status = bench.check_status(drift_port, DelimQueue::Drift);
  harness.check((status & 0xFF) == kDelimQueueDepth && (status >> 16) > 0,
                "stimulus left the drift queue below overflow (model status 0x%08x)", status);
  bench.check_queue(drift_port, DelimQueue::Drift);
  bench.check_irq();

  // A read in the cycle of a push into a full queue frees the room the event takes.
  uint64_t full_at = 0;
  int meet_burst = -1;
  {
    const PortMap* map = grant.model().map(drift_port, first + 4);
    int queued = 1 + drift_bursts;  // last burst of first + 2 and all of first + 3
    if (map != nullptr && int(map->bursts.size()) == drift_bursts) {
      meet_burst = kDelimQueueDepth - queued;
      full_at = bench.model().outcome_cycle(drift_port, first + 4, meet_burst);
    }
  }
  harness.check(full_at != 0, "no burst found for the read that meets a push");
  if (full_at != 0) {
    run_until(harness, full_at - 20);
    uint32_t before = bench.check_status(drift_port, DelimQueue::Drift);
    harness.check((before & 0xFF) == kDelimQueueDepth,
                  "drift queue not full before the meeting read (model status 0x%08x)", before);
    printf("drift read meets the push of burst %d of frame %llu in cycle %llu\n", meet_burst,
           (unsigned long long)(first + 4), (unsigned long long)full_at);
    bench.read_event(drift_port, DelimQueue::Drift, full_at);
  }
  run_until(harness, cycle_of(first + 4, kReadCycle));
  bench.check_queue(drift_port, DelimQueue::Drift);

  // A read in the cycle of a push into an empty queue reads empty, the next read finds it.
  uint64_t empty_at = 0;
  {
    const PortMap* map = grant.model().map(drift_port, first + 4);
    if (map != nullptr && !map->bursts.empty()) {
      empty_at = bench.model().outcome_cycle(drift_port, first + 4, int(map->bursts.size()) - 1);
    }
  }
  harness.check(empty_at != 0, "no burst found for the read of an empty queue");
  if (empty_at != 0) {
    bench.read_event(drift_port, DelimQueue::Drift, empty_at - 2);
    bench.read_event(drift_port, DelimQueue::Drift, empty_at);
    bench.read_event(drift_port, DelimQueue::Drift, empty_at + 2);
  }

  // The same one frame later, read in T + 4 and T + 6.
  run_until(harness, cycle_of(first + 5, kReadCycle));
  bench.check_queue(drift_port, DelimQueue::Drift);
  empty_at = 0;
  {
    const PortMap* map = grant.model().map(drift_port, first + 5);
    if (map != nullptr && !map->bursts.empty()) {
      empty_at = bench.model().outcome_cycle(drift_port, first + 5, int(map->bursts.size()) - 1);
    }
  }
  harness.check(empty_at != 0, "no burst found for the second read of an empty queue");
  if (empty_at != 0) {
    bench.read_event(drift_port, DelimQueue::Drift, empty_at - 1);
    bench.read_event(drift_port, DelimQueue::Drift, empty_at + 1);
  }

  // Ranging queue overflow.
  uint64_t frame = first + 6;
  for (int i = 0; i < kDelimQueueDepth + 4; i++) {
    bench.send_report(ranging_port, cycle_of(frame, 1000 + 3 * i), frame, uint32_t(5 + 17 * i));
  }
  run_until(harness, cycle_of(frame, kReadCycle));
  status = bench.check_status(ranging_port, DelimQueue::Ranging);
  harness.check((status & 0xFF) == kDelimQueueDepth && (status >> 16) == 4,
                "stimulus left the ranging queue below overflow (model status 0x%08x)", status);
  bench.check_queue(ranging_port, DelimQueue::Ranging);

  // Ranging read meeting a push into a full queue.
  frame = first + 7;
  for (int i = 0; i < kDelimQueueDepth; i++) {
    bench.send_report(ranging_port, cycle_of(frame, 1000 + 3 * i), frame, uint32_t(300 - 11 * i));
  }
  uint64_t report_at = cycle_of(frame, 2000);
  bench.send_report(ranging_port, report_at, frame, 399);
  run_until(harness, report_at + 1);
  harness.check(bench.last_report_cycle(ranging_port) == report_at,
                "ranging report presented in cycle %llu, wanted %llu",
                (unsigned long long)bench.last_report_cycle(ranging_port),
                (unsigned long long)report_at);
  bench.read_event(ranging_port, DelimQueue::Ranging, bench.model().ranging_push_cycle(report_at));
  run_until(harness, cycle_of(frame, kReadCycle));
  bench.check_queue(ranging_port, DelimQueue::Ranging);

  // Ranging reads around a push into an empty queue: one cycle before it and after it, then in
  // its cycle and two after it.
  for (uint32_t variant = 0; variant < 2; variant++) {
    report_at = cycle_of(frame, 25000 + 100 * variant);
    bench.send_report(ranging_port, report_at, frame, variant);
    run_until(harness, report_at + 1);
    harness.check(bench.last_report_cycle(ranging_port) == report_at,
                  "ranging report presented in cycle %llu, wanted %llu",
                  (unsigned long long)bench.last_report_cycle(ranging_port),
                  (unsigned long long)report_at);
    uint64_t push_at = bench.model().ranging_push_cycle(report_at);
    uint64_t before = variant == 0 ? push_at - 1 : push_at;
    bench.read_event(ranging_port, DelimQueue::Ranging, std::max(before, report_at + 1));
    bench.read_event(ranging_port, DelimQueue::Ranging, before + 2);
    bench.check_status(ranging_port, DelimQueue::Ranging);
  }

  // The timeline kept going under the full queues.
  grant.run_to(first + 9, kReadCycle);
  for (int p = 0; p < grant.ports(); p++) {
    bench.check_status(p, DelimQueue::Drift);
    bench.check_status(p, DelimQueue::Ranging);
  }
  bench.check_irq();
  harness.check(grant.maps_compared() >= uint64_t(grant.ports()) * 9,
                "only %llu maps compared", (unsigned long long)grant.maps_compared());
  return harness.finish("grant_event_overflow", events_note(bench));
}

// RANGING REPORTS
int test_ranging_queue(Harness& harness) {
  GrantBench grant(harness);
  EventBench bench(grant);
  bench.reset();
  const uint32_t quiet[4] = {quiet_value(0, 0, 300), quiet_value(1, 1, 200),
                             quiet_value(2, 0, 500), 0};
  const std::vector<int> terminals = {6, 21, 77};

  for (int p = 0; p < grant.ports(); p++) {
    grant.write_port(p, kPortFaultLimit, 0);
    grant.write_port(p, kPortQuiet, quiet[p]);
    for (size_t i = 0; i < terminals.size(); i++) {
      grant.write_profile(p, int(10 * p + i), fixed_burst(terminals[i], 80));
    }
  }
  uint64_t first = grant.commit() + 2;
  grant.framer(0).set_behaviour(terminals[0], absent(first + 1, first + 2));

  for (uint64_t frame = first; frame < first + 5; frame++) {
    run_until(harness, cycle_of(frame, 0) + 1);
    for (int p = 0; p < grant.ports(); p++) {
      const PortMap* map = grant.model().map(p, frame);
      uint32_t window = map == nullptr ? 0 : map->quiet;
      std::vector<uint32_t> words;
      switch (frame - first) {
        case 0: words = {0, 37}; break;
        case 1: words = {5}; break;
        case 2: words = {window}; break;
        case 3: words = {100, 1}; break;
        default: words = {2, 250}; break;
      }
      if (window > 0) words.push_back(window - 1);
      uint64_t at = cycle_of(frame, 3000);
      for (uint32_t word : words) {
        bench.send_report(p, at, frame, word);
        at += 40;
      }
      // A report for the frame before, presented in this one.
      bench.send_report(p, cycle_of(frame, 3600), frame - 1, 23);
    }

    run_until(harness, cycle_of(frame, kReadCycle));
    for (int p = 0; p < grant.ports(); p++) {
      bench.check_queue(p, DelimQueue::Ranging);
      bench.check_status(p, DelimQueue::Drift);
    }
    for (int terminal : terminals) {
      bench.check_row(0, terminal);
      bench.check_row(3, terminal);
    }
    bench.check_irq();
    bench.clear_irq(0xF000);
    bench.check_irq();
  }
  return harness.finish("grant_ranging_queue", events_note(bench));
}

// DRIFT AND OUTCOME CORNERS
struct PlacedReport {
  int port;
  uint64_t cycle;
};

// Reads every queue, row and interrupt bit of the corner test where no outcome is near.
void check_corner_frame(EventBench& bench, uint64_t frame,
                        const std::vector<std::vector<int>>& terminals) {
  GrantBench& grant = bench.grant();
  run_until(grant.harness(), cycle_of(frame, kReadCycle));
  for (int p = 0; p < grant.ports(); p++) {
    bench.check_queue(p, DelimQueue::Drift);
    for (int terminal : terminals[p]) bench.check_row(p, terminal);
  }
  bench.check_irq();
  bench.clear_irq(0x00F00F00);
  bench.check_irq();
}

// Cycle T of burst k of a port's map, from the model.
uint64_t due_cycle(EventBench& bench, int port, uint64_t frame, int burst) {
  uint64_t landing = bench.model().outcome_cycle(port, frame, burst);
  return landing == 0 ? 0 : landing - 5;
}

int test_drift_corners(Harness& harness) {
  GrantBench grant(harness);
  EventBench bench(grant);
  bench.reset();
  bench.keep_presented();
  // Terminal 1 leads every map, on the window edge in most frames.
  const int edge = 1;
  const std::vector<std::vector<int>> terminals = {
      {edge, 5, 9}, {edge, 3, 12, 20}, {edge, 30, 40}, {edge, 33, 44}};
  const uint32_t first_lag = 400;

  for (int p = 0; p < grant.ports(); p++) {
    grant.write_port(p, kPortWindow, window_value(4, 1));
    grant.write_port(p, kPortFaultLimit, 0);
    grant.write_port(p, kPortDriftLimit, 2);
    for (size_t i = 0; i < terminals[p].size(); i++) {
      grant.write_profile(p, int(i + 1), fixed_burst(terminals[p][i], 60));
    }
  }
  // Port 0 drifts on both bursts in every frame. On ports 2 and 3 the outcome of the last burst
  // reaches its row in the cycle in which the second and third terminal rows of a replay, behind
  // eight profile rows, clear their rows.
  const size_t fillers = 8;
  const uint64_t meets[2] = {clear_cycle(1, fillers), clear_cycle(2, fillers)};
  const uint32_t lags[2] = {uint32_t(meets[0] - kOutcomeReachesRow),
                            uint32_t(meets[1] - kOutcomeReachesRow)};
  auto stage_clears = [&]() {
    for (size_t i = 0; i < fillers; i++) {
      grant.write_profile(0, 1, fixed_burst(terminals[0][0], 60));
    }
    grant.clear_terminal(2, 30);
    grant.clear_terminal(2, 40);
    grant.clear_terminal(3, 44);
  };
  grant.write_port(0, kPortReportLag, first_lag);
  grant.write_port(2, kPortReportLag, lags[0]);
  grant.write_port(3, kPortReportLag, lags[1]);
  grant.framer(0).set_behaviour(5, shifted(3));
  grant.framer(0).set_behaviour(9, shifted(3));
  grant.framer(2).set_behaviour(40, absent(0, ~uint64_t(0)));
  grant.framer(3).set_behaviour(44, shifted(3));
  uint64_t applied = grant.commit();

  // The edge terminal: early, out of window and missing in later frames of its own.
  uint64_t base = applied + 3;
  for (int p = 0; p < grant.ports(); p++) {
    grant.framer(p).set_behaviour(edge, shifted(4));
    grant.framer(p).set_behaviour(edge, shifted(-4, base + 2, base + 2));
    grant.framer(p).set_behaviour(edge, shifted(6, base + 5, base + 5));
    grant.framer(p).set_behaviour(edge, absent(base + 6, base + 6));
  }

  // Second apply: clears meeting outcomes on ports 2 and 3, and a report lag on port 0 that
  // makes the last burst of the old map and the first burst of the new one due in one cycle.
  grant.run_to(applied + 2, kQuietWriteCycle);
  const PortMap* shape = grant.model().map(0, applied + 2);
  uint32_t span = shape != nullptr && shape->bursts.size() == 3 ? shape->bursts[0].span_last : 0;
  harness.check(span > 0 && span < first_lag, "port 0 map of frame %llu lacks its three bursts",
                (unsigned long long)(applied + 2));
  stage_clears();
  grant.write_port(0, kPortReportLag, first_lag - 1 - span);
  grant.write_port(2, kPortReportLag, lags[0] - 1);
  grant.write_port(3, kPortReportLag, lags[1] + 1);
  uint64_t second = grant.commit();
  harness.check(second == base, "second apply at frame %llu, planned for %llu",
                (unsigned long long)second, (unsigned long long)base);
  uint64_t landing[2] = {bench.model().outcome_cycle(2, second - 1, 2),
                         bench.model().outcome_cycle(3, second - 1, 2)};
  uint64_t replay = second * kFrameCycles;
  harness.check(landing[0] == replay + meets[0] && landing[1] == replay + meets[1],
                "outcomes of the last bursts of ports 2 and 3 reach their rows in cycles %llu and "
                "%llu, not with the clears in %llu and %llu",
                (unsigned long long)landing[0], (unsigned long long)landing[1],
                (unsigned long long)(replay + meets[0]), (unsigned long long)(replay + meets[1]));
  check_corner_frame(bench, second, terminals);

  // Port 1: reports in the last cycle before their outcome count, those in its cycle do not.
  uint64_t frame = second + 1;
  std::vector<PlacedReport> placed;
  grant.run_to(second, 36000);
  for (size_t i = 1; i < terminals[1].size(); i++) {
    grant.framer(1).set_behaviour(terminals[1][i], absent(frame, frame + 1));
  }
  for (uint64_t f = frame; f <= frame + 1; f++) {
    const PortMap* map = grant.model().map(1, f);
    bool ready = map != nullptr && map->bursts.size() == 4;
    harness.check(ready, "port 1 map of frame %llu lacks its four bursts", (unsigned long long)f);
    if (!ready) continue;
    uint64_t start = f * kFrameCycles;
    int tag = int(f & 3);
    // Bursts 1 to 3 of the map are terminals 3, 12 and 20.
    auto place = [&](uint64_t cycle, int burst, int offset) {
      const Burst& target = map->bursts[burst + 1];
      grant.framer(1).schedule(cycle, delimiter_report_word(target.terminal, tag,
                                                            uint32_t(int(target.delimiter) + offset)));
      placed.push_back({1, cycle});
    };
    // Presented two words after the word it names, as the framer finds a delimiter.
    auto found = [&](int burst, int offset) {
      return start + uint64_t(int(map->bursts[burst + 1].delimiter) + offset + 2);
    };
    uint64_t due[3];
    for (int k = 0; k < 3; k++) due[k] = due_cycle(bench, 1, f, k + 1);
    if (f == frame) {
      place(found(0, 6), 0, 6);      // out of window, then on time in T - 1
      place(due[0] - 1, 0, 1);
      place(due[1], 1, 0);           // on time in T only, so missing
      place(found(2, 1), 2, 1);      // on time, then a later on-time offset in T - 1
      place(due[2] - 1, 2, -3);
      place(due[2], 2, 2);
    } else {
      place(found(0, -6), 0, -6);    // out of window, then on time in T
      place(due[0], 0, 0);
      place(due[1] - 1, 1, -2);      // on time in T - 1 alone, a drift event
      place(due[2] + 1, 2, 0);       // after its outcome, so missing
    }
  }

  check_corner_frame(bench, frame, terminals);
  check_corner_frame(bench, frame + 1, terminals);

  // Third apply: the clears one cycle after the outcome on port 2 and one cycle before it on
  // port 3, and two drift events in one cycle on port 0.
  uint64_t meet = bench.model().outcome_cycle(0, frame, 2);
  bool together = meet != 0 && meet == bench.model().outcome_cycle(0, frame + 1, 0);
  printf("port 0: last burst of frame %llu and first burst of frame %llu reach the drift queue "
         "in cycle %llu\n", (unsigned long long)frame, (unsigned long long)(frame + 1),
         (unsigned long long)meet);
  harness.check(together, "the stimulus missed two drift events in one cycle");
  check_corner_frame(bench, frame + 2, terminals);
  stage_clears();
  grant.write_port(0, kPortReportLag, first_lag);
  uint64_t third = grant.commit();
  check_corner_frame(bench, third, terminals);
  check_corner_frame(bench, third + 1, terminals);
  check_corner_frame(bench, third + 2, terminals);

  for (const PlacedReport& report : placed) {
    harness.check(bench.presented(report.port, report.cycle),
                  "port %d: delimiter report planned for cycle %llu was not presented then",
                  report.port, (unsigned long long)report.cycle);
  }
  harness.check(grant.maps_compared() >= uint64_t(grant.ports()) * 8, "only %llu maps compared",
                (unsigned long long)grant.maps_compared());
  return harness.finish("grant_drift_corners", events_note(bench));
}

// EVENT QUEUES OF EVERY PORT
// One ranging report per cycle on every port into a quiet window of 30,000 words until the
// dropped counts wrap, drift queues overflowing beside them, then ports 2 and 3 moved to the low
// rate while the last burst of their old map is still due.
const int kEdgeShifts[4] = {3, -3, 4, -4};  // drift events, two on the window edge

int test_event_wrap(Harness& harness) {
  GrantBench grant(harness);
  EventBench bench(grant);
  bench.reset();
  const uint32_t window = 30000;
  const int bursts = 10;
  const uint64_t reports = 65536 + kDelimQueueDepth + 20;

  for (int p = 0; p < grant.ports(); p++) {
    grant.write_port(p, kPortQuiet, quiet_value(0, 0, window));
    grant.write_port(p, kPortFaultLimit, 0);
    grant.write_port(p, kPortDriftLimit, 2);
    if (p >= 2 || grant.ports() == 1) grant.write_port(p, kPortReportLag, 1000);
    for (int i = 0; i < bursts; i++) {
      int terminal = 10 + 4 * i + p;
      grant.write_profile(p, 20 + i, fixed_burst(terminal, 40));
      grant.framer(p).set_behaviour(terminal, shifted(kEdgeShifts[i % 4]));
    }
  }
  uint64_t first = grant.commit() + 2;

  // The first burst of every port out of window once and missing once.
  for (int p = 0; p < grant.ports(); p++) {
    grant.framer(p).set_behaviour(10 + p, shifted(6, first + 1, first + 1));
    grant.framer(p).set_behaviour(10 + p, absent(first + 2, first + 2));
  }

  // Reports name the frame they are presented in, from cycle 100 of the first frame on.
  grant.run_to(first, 1);
  uint64_t start = cycle_of(first, 100);
  for (int p = 0; p < grant.ports(); p++) {
    for (uint64_t i = 0; i < reports; i++) {
      uint64_t at = start + i;
      bench.send_report(p, at, at / kFrameCycles, uint32_t((7 * i + 1000 * p) % window));
    }
  }

  // Status before, near and after the wrap, with a read of the head into the flood.
  const uint64_t probes[] = {start + 1000, start + 40000, start + 65536 + 10,
                             start + 65536 + kDelimQueueDepth + 2, start + reports + 40};
  for (uint64_t probe : probes) {
    run_until(harness, probe);
    for (int p = 0; p < grant.ports(); p++) {
      bench.check_status(p, DelimQueue::Ranging);
      bench.read_event(p, DelimQueue::Ranging);
      bench.check_status(p, DelimQueue::Ranging);
    }
  }
  for (int p = 0; p < grant.ports(); p++) {
    uint32_t status = bench.check_status(p, DelimQueue::Ranging);
    harness.check((status >> 16) < 100, "port %d: ranging dropped count 0x%04x has not wrapped",
                  p, status >> 16);
    printf("port %d: %llu ranging reports, RANGING_STATUS 0x%08x after the wrap\n", p,
           (unsigned long long)reports, status);
    bench.check_queue(p, DelimQueue::Ranging);
  }

  // Drift queues full since the first frame; a read of each in the cycle of a push.
  uint64_t frame = first + 2;
  for (int p = 0; p < grant.ports(); p++) {
    uint64_t at = bench.model().outcome_cycle(p, frame, 2 * p + 1);
    harness.check(at != 0, "port %d: no burst %d in the map of frame %llu", p, 2 * p + 1,
                  (unsigned long long)frame);
    if (at == 0) continue;
    run_until(harness, at - 30);
    uint32_t before = bench.check_status(p, DelimQueue::Drift);
    harness.check((before & 0xFF) == kDelimQueueDepth && (before >> 16) > 0,
                  "port %d: drift queue not full before the meeting read (model status 0x%08x)",
                  p, before);
    bench.read_event(p, DelimQueue::Drift, at);
  }
  run_until(harness, cycle_of(frame, kReadCycle));
  for (int p = 0; p < grant.ports(); p++) bench.check_queue(p, DelimQueue::Drift);
  bench.check_irq();
  bench.clear_irq(0x00F0F000);
  bench.check_irq();

  // Ports 2 and 3, or the only port of the layout build, to the low rate without a quiet
  // window. The last burst of the map built at the high rate is due 1,000 words into the first
  // low-rate frame.
  grant.run_to(frame, kQuietWriteCycle);
  int slow_from = grant.ports() > 2 ? 2 : 0;
  for (int p = slow_from; p < grant.ports(); p++) {
    grant.write_port(p, kPortQuiet, 0);
    grant.write_port(p, kPortCtrl, 3);
  }
  uint64_t low = grant.commit() + 2;
  for (int p = slow_from; p < grant.ports(); p++) {
    const PortMap* old_map = grant.model().map(p, low - 1);
    const PortMap* new_map = grant.model().map(p, low);
    bool switched = old_map != nullptr && new_map != nullptr && !old_map->config.rate_low &&
                    new_map->config.rate_low;
    harness.check(switched, "port %d: maps of frames %llu and %llu not at the high and low rate",
                  p, (unsigned long long)(low - 1), (unsigned long long)low);
  }
  for (uint64_t f = low; f <= low + 1; f++) {
    run_until(harness, cycle_of(f, kReadCycle));
    for (int p = 0; p < grant.ports(); p++) {
      bench.check_queue(p, DelimQueue::Drift);
      bench.check_status(p, DelimQueue::Ranging);
    }
    bench.check_irq();
  }
  harness.check(grant.maps_compared() >= uint64_t(grant.ports()) * 6, "only %llu maps compared",
                (unsigned long long)grant.maps_compared());
  return harness.finish("grant_event_wrap", events_note(bench));
}

// HANDOVER CUT
// A record offered while ready was low must be offered unchanged in the next cycle.
void check_held(Harness& harness, int port, uint64_t cycle, bool valid, bool ready,
                const GrantRecord& record, bool* holding, GrantRecord* held) {
  if (*holding) {
    harness.count_check();
    if (!valid || !same_record(*held, record)) {
      harness.fail(cycle, "port %d: grant record dropped or changed while ready was low", port);
    }
  }
  *holding = valid && !ready;
  *held = record;
}

// Grant records are collected as one stream per port, because a cut map has no last record and
// its records are offered in the next map's frame.
class CutBench {
 public:
  explicit CutBench(Harness& harness)
      : harness_(harness),
        model_(harness.sizes(), harness.registers()),
        events_(harness.sizes(), harness.registers(), model_),
        ports_(harness.sizes().num_ports) {
    harness_.add_monitor([this](uint64_t cycle) { monitor(cycle); });
    harness_.registers().add_apply_listener([this](uint64_t frame_start, uint64_t pass_start) {
      model_.apply(frame_start, pass_start);
    });
  }

  struct Hold {
    uint64_t from = 0;
    uint64_t until = 0;
    int allowance = 0;  // records accepted inside the hold before ready falls
  };

  void reset() {
    harness_.reset();
    model_.reset();
    events_.reset();
    for (PortState& port : ports_) port = PortState();
    harness_.set_grant_ready(~uint64_t(0));
    harness_.wait_init_done();
  }

  GrantModel& model() { return model_; }
  DelimEvents& events() { return events_; }
  void add_hold(int port, const Hold& hold) { ports_[port].holds.push_back(hold); }
  void collect_from(uint64_t cycle) { collect_from_ = cycle; }
  void collect_until(uint64_t cycle) { collect_until_ = cycle; }
  const std::vector<GrantRecord>& stream(int port) const { return ports_[port].stream; }

 private:
  struct PortState {
    std::vector<GrantRecord> stream;
    std::vector<Hold> holds;
    std::vector<int> accepted;  // per hold
    bool holding = false;
    GrantRecord held;
  };

  void monitor(uint64_t cycle) {
    model_.tick(cycle);
    Vask_top* top = harness_.top();
    uint64_t ready_next = 0;
    for (int p = 0; p < int(ports_.size()); p++) {
      PortState& port = ports_[p];
      port.accepted.resize(port.holds.size(), 0);
      bool valid = get_bits(top->tl_framer_grant_valid, p, 1);
      bool ready = get_bits(top->tl_framer_grant_ready, p, 1);
      GrantRecord record = sample_grant(top, p, cycle);

      check_held(harness_, p, cycle, valid, ready, record, &port.holding, &port.held);

      if (valid && ready) {
        if (cycle >= collect_from_ && cycle < collect_until_) port.stream.push_back(record);
        for (size_t h = 0; h < port.holds.size(); h++) {
          if (cycle >= port.holds[h].from && cycle < port.holds[h].until) port.accepted[h]++;
        }
      }

      bool low = false;
      for (size_t h = 0; h < port.holds.size(); h++) {
        const Hold& hold = port.holds[h];
        if (cycle + 1 >= hold.from && cycle + 1 < hold.until &&
            port.accepted[h] >= hold.allowance) {
          low = true;
        }
      }
      if (!low) ready_next |= uint64_t(1) << p;
    }
    harness_.set_grant_ready(ready_next);
  }

  Harness& harness_;
  GrantModel model_;
  DelimEvents events_;
  std::vector<PortState> ports_;
  uint64_t collect_from_ = ~uint64_t(0);
  uint64_t collect_until_ = ~uint64_t(0);
};

void print_record(const char* label, const GrantRecord& record) {
  printf("  %s alloc %d start %u size %u report_req %d quiet %d last %d fallback %d cycle %llu\n",
         label, record.alloc, record.start, record.size, record.report_req, record.quiet,
         record.last, record.fallback, (unsigned long long)record.cycle);
}

// Compares one port's stream with maps first to last, cutting a map whose handover still ran
// at the next handover start while ready was held low.
void check_stream(CutBench& bench, Harness& harness, int port, uint64_t first, uint64_t last,
                  const std::vector<uint64_t>& held_cuts, uint32_t handover,
                  std::vector<uint64_t>* cut_maps) {
  const std::vector<GrantRecord>& seen = bench.stream(port);
  size_t position = 0;
  int shown = 0;
  for (uint64_t frame = first; frame <= last; frame++) {
    const PortMap* map = bench.model().map(port, frame);
    if (map == nullptr) {
      harness.fail(harness.cycle(), "port %d: no model map for frame %llu", port,
                   (unsigned long long)frame);
      return;
    }
    std::vector<GrantRecord> wanted = map->records(map->selection == Selection::Fallback);
    size_t length = wanted.size();
    uint64_t cut_cycle = cycle_of(frame, handover);
    if (std::find(held_cuts.begin(), held_cuts.end(), frame) != held_cuts.end()) {
      size_t accepted = 0;
      while (position + accepted < seen.size() && accepted < wanted.size() &&
             seen[position + accepted].cycle < cut_cycle) {
        accepted++;
      }
      if (wanted.size() > accepted + 4) {
        length = accepted + 4;
        cut_maps->push_back(frame);
        printf("port %d: map for frame %llu cut after %zu of %zu records accepted, %zu expected\n",
               port, (unsigned long long)frame, accepted, wanted.size(), length);
      } else {
        printf("port %d: map for frame %llu read whole before the next handover (%zu records)\n",
               port, (unsigned long long)frame, wanted.size());
      }
    }
    for (size_t i = 0; i < length; i++, position++) {
      harness.count_check();
      if (position < seen.size() && same_record(wanted[i], seen[position])) continue;
      if (shown++ >= 4) continue;
      harness.fail(harness.cycle(), "port %d: map for frame %llu record %zu of %zu differs "
                   "(stream position %zu)", port, (unsigned long long)frame, i, length, position);
      print_record("expected", wanted[i]);
      if (position < seen.size()) print_record("seen    ", seen[position]);
    }
  }
  harness.count_check();
  if (position != seen.size()) {
    harness.fail(harness.cycle(), "port %d: %zu records seen, %zu expected for maps %llu to %llu",
                 port, seen.size(), position, (unsigned long long)first, (unsigned long long)last);
  }
}

void check_cut_irq(DelimEvents& events, Harness& harness) {
  auto read = harness.axil().post_read(kRegIrqStatus);
  harness.wait_until([&] { return read->done; }, 2000, "an IRQ_STATUS read");
  uint32_t value = 0;
  uint32_t known = 0;
  events.irq_expected(read->read_cycle, &value, &known);
  known &= 0x0F000000;
  harness.check((read->data & known) == (value & known),
                "IRQ_STATUS handover_cut bits 0x%x in cycle %llu, expected 0x%x",
                (read->data >> 24) & 0xF, (unsigned long long)read->read_cycle,
                (value & known) >> 24);
}

void stage_profile(Harness& harness, int port, int index, const Profile& profile) {
  uint32_t response =
      harness.table_write(kTableProfile, uint32_t(512 * port + index), profile.row());
  harness.check(response == 0, "profile write %d.%d refused", port, index);
}

int test_handover_cut(Harness& harness) {
  CutBench bench(harness);
  bench.reset();
  int ports = harness.sizes().num_ports;
  const int grants[4] = {10, 10, 3, 4};  // port 2 fits the read-ahead, so it is never cut

  for (int p = 0; p < ports; p++) {
    harness.check(harness.write(port_base(p) + kPortFaultLimit, 0) == 0,
                  "FAULT_LIMIT write refused");
    for (int i = 0; i < grants[p % 4]; i++) {
      stage_profile(harness, p, 30 + i, fixed_burst(1 + i / 2, 50 + 5 * uint32_t(i)));
    }
  }
  harness.commit_and_wait();
  uint32_t handover = harness.registers().value(kRegHandoverCycle);
  uint64_t start = harness.last_apply_frame_start() / kFrameCycles + 2;
  bench.collect_from(cycle_of(start - 1, 0));

  // First cut: ready low from before the handover of map start + 1 until after the next start.
  uint64_t cut = start + 1;
  for (int p = 0; p < ports; p++) {
    CutBench::Hold hold;
    hold.from = cycle_of(cut - 1, handover - 100);
    hold.until = cycle_of(cut, handover + 300);
    hold.allowance = p == 1 ? 2 : 0;
    bench.add_hold(p, hold);
  }

  // Second cut on port 0 after five records. Port 1 is released before the next start.
  uint64_t second = start + 3;
  CutBench::Hold late;
  late.from = cycle_of(second - 1, handover - 100);
  late.until = cycle_of(second, handover + 300);
  late.allowance = 5;
  bench.add_hold(0, late);
  if (ports > 1) {
    CutBench::Hold released;
    released.from = cycle_of(second - 1, handover - 100);
    released.until = cycle_of(second - 1, kFrameCycles - 200);
    bench.add_hold(1, released);
  }

  uint64_t last = start + 5;
  bench.collect_until(cycle_of(last, 0));
  run_until(harness, cycle_of(cut - 1, 0));
  for (int p = 0; p < ports; p++) {
    const PortMap* map = bench.model().map(p, cut);
    size_t records = map == nullptr ? 0 : map->records(false).size();
    size_t allowance = p == 1 ? 2 : 0;
    if (records > allowance + 4) {
      bench.events().add_irq(irq_handover_cut(p), cycle_of(cut, handover));
    }
  }
  run_until(harness, cycle_of(cut, handover + 1000));
  check_cut_irq(bench.events(), harness);
  const PortMap* second_map = bench.model().map(0, second);
  if (second_map != nullptr && second_map->records(false).size() > size_t(late.allowance) + 4) {
    bench.events().add_irq(irq_handover_cut(0), cycle_of(second, handover));
  }

  run_until(harness, cycle_of(cut, kFrameCycles - 300));
  uint64_t clear_cycle = 0;
  {
    auto write = harness.axil().post_write(kRegIrqStatus, 0x0F000000);
    harness.wait_until([&] { return write->done; }, 2000, "a write response");
    clear_cycle = write->write_cycle;
  }
  bench.events().irq_cleared(0x0F000000, clear_cycle);
  run_until(harness, cycle_of(last, 0));

  int cuts = 0;
  for (int p = 0; p < ports; p++) {
    std::vector<uint64_t> held = {cut};
    if (p == 0) held.push_back(second);
    std::vector<uint64_t> cut_maps;
    check_stream(bench, harness, p, start, last, held, handover, &cut_maps);
    cuts += int(cut_maps.size());
  }
  harness.check(cuts >= 3, "only %d maps were cut, the holds should cut at least three", cuts);
  check_cut_irq(bench.events(), harness);
  return harness.finish("grant_handover_cut", std::to_string(cuts) + " maps cut");
}

// HANDOVER STALL
constexpr uint32_t kStallFrom = 35000;   // frame cycle in which ready falls
constexpr uint32_t kStallUntil = 38000;  // frame cycle in which it rises again

// Every record the framer takes is compared with the model's handover stream, while ready is
// held low across one or more handover starts.
class StallBench {
 public:
  struct Stall {
    int port = 0;
    uint64_t first = 0;  // ready falls in this frame
    uint64_t last = 0;   // and rises in this one
    int allowance = 0;   // records taken inside the stall before ready falls
  };
  struct Taken {
    GrantRecord record;
    uint64_t map_frame = 0;
  };

  explicit StallBench(Harness& harness)
      : harness_(harness),
        model_(harness.sizes(), harness.registers()),
        events_(harness.sizes(), harness.registers(), model_),
        ports_(harness.sizes().num_ports) {
    for (int p = 0; p < harness.sizes().num_ports; p++) {
      streams_.emplace_back(model_, harness.registers(), p);
    }
    harness_.add_monitor([this](uint64_t cycle) { monitor(cycle); });
    harness_.registers().add_apply_listener([this](uint64_t frame_start, uint64_t pass_start) {
      model_.apply(frame_start, pass_start);
    });
  }

  void reset() {
    harness_.reset();
    model_.reset();
    events_.reset();
    for (HandoverStream& stream : streams_) stream.reset();
    for (PortState& port : ports_) port = PortState();
    harness_.set_grant_ready(~uint64_t(0));
    harness_.wait_init_done();
  }

  void add_stall(const Stall& stall) {
    ports_[stall.port].stalls.push_back(stall);
    ports_[stall.port].inside.push_back(0);
  }

  GrantModel& model() { return model_; }
  DelimEvents& events() { return events_; }
  const HandoverStream& stream(int port) const { return streams_[port]; }
  const std::vector<Taken>& taken(int port) const { return ports_[port].taken; }
  uint64_t records_compared() const { return compared_; }

 private:
  struct PortState {
    std::vector<Stall> stalls;
    std::vector<int> inside;  // records taken inside each stall
    std::vector<Taken> taken;
    size_t cuts_seen = 0;
    bool holding = false;
    GrantRecord held;
  };

  void monitor(uint64_t cycle) {
    model_.tick(cycle);
    Vask_top* top = harness_.top();
    uint64_t ready_next = 0;
    for (int p = 0; p < int(ports_.size()); p++) {
      PortState& port = ports_[p];
      HandoverStream& stream = streams_[p];
      bool valid = get_bits(top->tl_framer_grant_valid, p, 1);
      bool ready = get_bits(top->tl_framer_grant_ready, p, 1);
      GrantRecord record = sample_grant(top, p, cycle);
      stream.tick(cycle, ready);
      for (; port.cuts_seen < stream.cuts().size(); port.cuts_seen++) {
        events_.add_irq(irq_handover_cut(p), stream.cuts()[port.cuts_seen].cycle);
      }

      check_held(harness_, p, cycle, valid, ready, record, &port.holding, &port.held);

      const HandoverStream::Due* due = stream.next();
      if (valid) {
        harness_.count_check();
        if (due == nullptr) {
          harness_.fail(cycle, "port %d: grant record valid while the model owes none", p);
          print_record("seen    ", record);
        } else if (cycle < due->earliest) {
          harness_.fail(cycle, "port %d: record of the map for frame %llu valid before cycle "
                        "%llu (HANDOVER_CYCLE + 3)", p, (unsigned long long)due->map_frame,
                        (unsigned long long)due->earliest);
        } else if (ready) {
          take(p, *due, record);
          stream.accept();
        }
      } else if (due != nullptr && due->record.quiet && cycle == due->earliest) {
        harness_.count_check();
        harness_.fail(cycle, "port %d: quiet record of the map for frame %llu not valid in "
                      "HANDOVER_CYCLE + 3", p, (unsigned long long)due->map_frame);
      }

      bool low = false;
      for (size_t i = 0; i < port.stalls.size(); i++) {
        uint64_t from = cycle_of(port.stalls[i].first, kStallFrom);
        uint64_t until = cycle_of(port.stalls[i].last, kStallUntil);
        if (valid && ready && cycle >= from && cycle < until) port.inside[i]++;
        bool inside = cycle + 1 >= from && cycle + 1 < until;
        if (inside && port.inside[i] >= port.stalls[i].allowance) low = true;
      }
      if (!low) ready_next |= uint64_t(1) << p;
    }
    harness_.set_grant_ready(ready_next);
  }

  void take(int port, const HandoverStream::Due& due, const GrantRecord& record) {
    compared_++;
    ports_[port].taken.push_back({record, due.map_frame});
    GrantRecord wanted = due.record;
    wanted.cycle = record.cycle;
    if (same_record(wanted, record)) return;
    harness_.fail(record.cycle, "port %d: record taken differs from the map for frame %llu", port,
                  (unsigned long long)due.map_frame);
    print_record("expected", wanted);
    print_record("seen    ", record);
  }

  Harness& harness_;
  GrantModel model_;
  DelimEvents events_;
  std::vector<HandoverStream> streams_;
  std::vector<PortState> ports_;
  uint64_t compared_ = 0;
};

std::vector<GrantRecord> handed_records(const GrantModel& model, int port, uint64_t frame) {
  const PortMap* map = model.map(port, frame);
  if (map == nullptr) return {};
  return map->records(map->built && map->selection == Selection::Fallback);
}

bool holds_record(const std::vector<GrantRecord>& records, const GrantRecord& record) {
  for (const GrantRecord& item : records) {
    if (same_record(item, record)) return true;
  }
  return false;
}

void check_stall_irq(StallBench& bench, Harness& harness) {
  check_cut_irq(bench.events(), harness);
  auto write = harness.axil().post_write(kRegIrqStatus, 0x0F000000);
  harness.wait_until([&] { return write->done; }, 2000, "a write response");
  bench.events().irq_cleared(0x0F000000, write->write_cycle);
}

// Checks the stream of one stall against the rule of a cut: the records of a cut map that were
// read still come, none with last, a map cut before any read never comes, and the map after
// the stall follows whole from its quiet record.
int check_stall(StallBench& bench, Harness& harness, const StallBench::Stall& stall,
                uint32_t handover) {
  int port = stall.port;
  const GrantModel& model = bench.model();
  uint64_t from = cycle_of(stall.first, kStallFrom);
  uint64_t until = cycle_of(stall.last, kStallUntil);
  uint64_t next_start = cycle_of(stall.last + 1, handover);
  uint64_t head = stall.first + 1;
  uint64_t after = stall.last + 1;
  int starts = int(stall.last - stall.first + 1);
  printf("port %d: ready low from cycle %llu to %llu across %d handover starts\n", port,
         (unsigned long long)from, (unsigned long long)until, starts);

  // CUTS OF THE MODEL
  std::vector<HandoverStream::Cut> cuts;
  for (const HandoverStream::Cut& cut : bench.stream(port).cuts()) {
    if (cut.cycle > from && cut.cycle < until) cuts.push_back(cut);
  }
  std::vector<GrantRecord> head_records = handed_records(model, port, head);
  std::vector<GrantRecord> after_records = handed_records(model, port, after);
  size_t read_ahead = size_t(stall.allowance) + kHandoverReadAhead;
  bool head_cut = head_records.size() > read_ahead;
  size_t head_read = head_cut ? read_ahead : head_records.size();
  size_t wanted_cuts = size_t(head_cut ? 1 : 0) + size_t(after - head - 1);
  bool shape = cuts.size() == wanted_cuts && !after_records.empty();
  for (size_t i = 0; shape && i < cuts.size(); i++) {
    uint64_t frame = head_cut ? head + i : head + 1 + i;
    size_t read = frame == head ? head_read : 0;
    shape = cuts[i].map_frame == frame && cuts[i].read == read;
  }
  harness.check(shape, "port %d: the model cut %zu maps in the stall, the stimulus wants %zu", port,
                cuts.size(), wanted_cuts);
  for (const HandoverStream::Cut& cut : cuts) {
    printf("  map for frame %llu cut in cycle %llu after %zu of %zu records read\n",
           (unsigned long long)cut.map_frame, (unsigned long long)cut.cycle, cut.read,
           cut.length);
  }

  // RECORDS TAKEN
  std::vector<GrantRecord> during;
  std::vector<GrantRecord> released;
  for (const StallBench::Taken& taken : bench.taken(port)) {
    uint64_t cycle = taken.record.cycle;
    if (cycle >= from && cycle < until) during.push_back(taken.record);
    if (cycle >= until && cycle < next_start) released.push_back(taken.record);
  }
  harness.check(during.size() == size_t(stall.allowance),
                "port %d: %zu records taken while ready was low, %d allowed", port, during.size(),
                stall.allowance);

  // Read records of the first map, then the whole map after the stall.
  std::vector<GrantRecord> wanted(head_records.begin() + std::min(head_records.size(),
                                                                   size_t(stall.allowance)),
                                  head_records.begin() + head_read);
  size_t leftover = wanted.size();
  wanted.insert(wanted.end(), after_records.begin(), after_records.end());
  harness.check(released.size() == wanted.size(),
                "port %d: %zu records taken after ready rose and before the next start, %zu "
                "expected (%zu left of the map for frame %llu, %zu of frame %llu)",
                port, released.size(), wanted.size(), leftover, (unsigned long long)head,
                after_records.size(), (unsigned long long)after);
  for (size_t i = 0; i < std::min(released.size(), wanted.size()); i++) {
    GrantRecord expected = wanted[i];
    expected.cycle = released[i].cycle;
    harness.check(same_record(expected, released[i]),
                  "port %d: record %zu after ready rose differs from the model", port, i);
  }
  if (head_cut) {
    bool no_last = true;
    for (size_t i = 0; i < std::min(leftover, released.size()); i++) {
      no_last = no_last && !released[i].last;
    }
    harness.check(no_last, "port %d: a read record of the cut map for frame %llu came with last",
                  port, (unsigned long long)head);
  }
  harness.check(released.size() > leftover && released[leftover].quiet,
                "port %d: the map for frame %llu does not start with its quiet record after the "
                "%zu read records", port, (unsigned long long)after, leftover);

  // Maps cut before any read never come. Each holds a record that neither neighbour has.
  for (uint64_t frame = head + 1; frame < after; frame++) {
    std::vector<GrantRecord> records = handed_records(model, port, frame);
    std::vector<GrantRecord> own;
    for (const GrantRecord& record : records) {
      if (!holds_record(head_records, record) && !holds_record(after_records, record)) {
        own.push_back(record);
      }
    }
    harness.check(!own.empty(), "port %d: the map for frame %llu has no record of its own, so "
                  "its absence cannot be seen", port, (unsigned long long)frame);
    int found = 0;
    for (const GrantRecord& record : own) found += holds_record(released, record) ? 1 : 0;
    harness.check(found == 0, "port %d: %d records of the map for frame %llu, cut before any "
                  "read, were taken", port, found, (unsigned long long)frame);
  }
  return int(cuts.size());
}

// Every map that was not cut is taken whole, with last, and before its frame starts unless a
// stall held it past that.
int check_whole_maps(StallBench& bench, Harness& harness,
                     const std::vector<StallBench::Stall>& stalls, int port, uint64_t first,
                     uint64_t last) {
  std::set<uint64_t> cut;
  for (const HandoverStream::Cut& item : bench.stream(port).cuts()) cut.insert(item.map_frame);
  int whole = 0;
  for (uint64_t frame = first; frame <= last; frame++) {
    if (cut.count(frame)) continue;
    uint64_t ended = 0;
    for (const StallBench::Taken& taken : bench.taken(port)) {
      if (taken.map_frame == frame && taken.record.last) ended = taken.record.cycle;
    }
    uint64_t due = cycle_of(frame, 0);
    for (const StallBench::Stall& stall : stalls) {
      bool held = stall.port == port && due >= cycle_of(stall.first, kStallFrom) &&
                  due < cycle_of(stall.last, kStallUntil);
      if (held) due = cycle_of(stall.last + 1, 0);
    }
    harness.check(ended != 0 && ended < due,
                  "port %d: the map for frame %llu was not taken whole by cycle %llu (last "
                  "record in cycle %llu)", port, (unsigned long long)frame,
                  (unsigned long long)due, (unsigned long long)ended);
    whole++;
  }
  return whole;
}

int test_handover_stall(Harness& harness) {
  StallBench bench(harness);
  bench.reset();
  int ports = harness.sizes().num_ports;
  harness.check(ports == 4, "the stall test needs four ports, the build has %d", ports);
  if (ports != 4) return harness.finish("grant_handover_stall", "");

  // Each map holds its port's fixed grants and one of four IDs on a four-frame interval, so
  // that neighbouring maps differ. Port 2's maps fit the read-ahead.
  const int fixed_ids[4] = {5, 8, 2, 3};
  for (int p = 0; p < ports; p++) {
    harness.check(harness.write(port_base(p) + kPortFaultLimit, 0) == 0,
                  "FAULT_LIMIT write refused");
    for (int i = 0; i < fixed_ids[p]; i++) {
      Profile profile = fixed_burst(5 + i, 60 + 10 * uint32_t(i));
      if (i == 1) profile.mode = 0;  // polled, so the records carry report_req
      stage_profile(harness, p, 30 + i, profile);
    }
    for (int phase = 0; phase < 4; phase++) {
      Profile profile = fixed_burst(1 + phase, 40 + 30 * uint32_t(phase));
      profile.interval_log = 2;
      profile.phase = phase;
      stage_profile(harness, p, 20 + phase, profile);
    }
  }
  harness.check(harness.write(port_base(0) + kPortQuiet, quiet_value(1, 0, 200)) == 0,
                "QUIET write refused");
  harness.commit_and_wait();
  uint32_t handover = harness.registers().value(kRegHandoverCycle);
  uint64_t k = harness.last_apply_frame_start() / kFrameCycles + 2;

  // Three starts on ports 0 and 2, two on ports 0 and 3, then four on ports 0 and 1.
  std::vector<StallBench::Stall> stalls = {
      {0, k, k + 2, 0},      {2, k, k + 2, 0},      {0, k + 4, k + 5, 0},
      {3, k + 4, k + 5, 3},  {0, k + 7, k + 10, 0}, {1, k + 7, k + 10, 2},
  };
  for (const StallBench::Stall& stall : stalls) bench.add_stall(stall);
  uint64_t end = k + 12;

  const uint64_t checkpoints[3] = {k + 3, k + 6, k + 11};
  for (uint64_t frame : checkpoints) {
    run_until(harness, cycle_of(frame, 1000));
    check_stall_irq(bench, harness);
  }
  run_until(harness, cycle_of(end, handover + 1500));
  check_stall_irq(bench, harness);

  int cuts = 0;
  for (const StallBench::Stall& stall : stalls) {
    cuts += check_stall(bench, harness, stall, handover);
  }
  int whole = 0;
  for (int p = 0; p < ports; p++) {
    const HandoverStream& stream = bench.stream(p);
    harness.check(stream.unsettled() == 0,
                  "port %d: %llu handover starts the model could not settle", p,
                  (unsigned long long)stream.unsettled());
    harness.check(stream.next() == nullptr, "port %d: the model still owes records at the end", p);
    whole += check_whole_maps(bench, harness, stalls, p, 1, end + 1);
  }
  char note[160];
  snprintf(note, sizeof(note), "%d maps cut, %d maps taken whole, %llu records compared", cuts,
           whole, (unsigned long long)bench.records_compared());
  return harness.finish("grant_handover_stall", note);
}

// POLICER INDEX OF A VLAN ROW
// The accesses bypass the harness checks, and every response, STATUS value and row is compared
// here.
class RawAccess {
 public:
  explicit RawAccess(Harness& harness) : harness_(harness) {}

  uint32_t write(uint32_t address, uint32_t data) {
    auto write = std::make_shared<AxiWrite>();
    write->address = address;
    write->data = data;
    write->check = false;
    harness_.axil().post(write);
    harness_.wait_until([&] { return write->done; }, 2000, "a write response");
    return write->response;
  }

  uint32_t read(uint32_t address, uint32_t* response = nullptr) {
    auto read = harness_.axil().post_read(address);
    read->check = false;
    harness_.wait_until([&] { return read->done; }, 2000, "a read response");
    if (response != nullptr) *response = read->response;
    return read->data;
  }

  uint32_t wait_idle() {
    for (int i = 0; i < 2000; i++) {
      uint32_t status = read(kRegStatus);
      if (!(status & kStatusTableBusy)) return status;
    }
    harness_.fail(harness_.cycle(), "table command still busy");
    return read(kRegStatus);
  }

  // Returns the TBL_CMD response, and STATUS once the command is done.
  uint32_t write_row(int table, uint32_t index, const Row& row, uint32_t* status) {
    for (int i = 0; i < 4; i++) {
      harness_.check(write(kRegTableData0 + 4 * i, row.word[i]) == 0, "TBL_DATA%d refused", i);
    }
    harness_.check(write(kRegTableIndex, index) == 0, "TBL_INDEX refused");
    uint32_t response = write(kRegTableCommand, uint32_t(table) | kTableWrite);
    *status = wait_idle();
    return response;
  }

  Row read_row(int table, uint32_t index) {
    harness_.check(write(kRegTableIndex, index) == 0, "TBL_INDEX refused");
    harness_.check(write(kRegTableCommand, uint32_t(table)) == 0, "table %d read refused", table);
    wait_idle();
    Row row;
    for (int i = 0; i < 4; i++) row.word[i] = read(kRegTableData0 + 4 * i);
    return row;
  }

 private:
  Harness& harness_;
};

Row vlan_row(uint32_t policer, uint32_t queue, uint32_t group, bool valid) {
  Row row;
  row.set(0, 12, policer);
  row.set(12, 8, queue);
  row.set(20, 5, group);
  row.set(25, 3, 5);
  row.set(29, 1, 1);
  row.set(30, 1, valid);
  return row;
}

void print_row(const char* label, const Row& row) {
  printf("  %s 0x%08x 0x%08x 0x%08x 0x%08x\n", label, row.word[0], row.word[1], row.word[2],
         row.word[3]);
}

int test_policer_index(Harness& harness) {
  harness.reset();
  harness.wait_init_done();
  RawAccess access(harness);
  uint32_t policers = uint32_t(harness.sizes().num_policers);
  harness.check(policers < 4096, "NUM_POLICERS is %u, so no VLAN row can name a missing policer",
                policers);
  Row mask = low_bits(table_info(kTableVlan).row_bits);
  std::vector<Row> rows(kNumVlans);

  struct Case {
    uint32_t vid;
    uint32_t policer;
    bool valid;
  };
  const Case cases[] = {
      {100, 7, true},               {100, policers, true},      {100, 4095, false},
      {200, policers + 1, true},    {200, policers - 1, true},  {100, policers - 1, false},
      {4095, policers + 100, false}, {4095, 0, true},           {4095, policers / 2, true},
  };
  for (const Case& item : cases) {
    Row row = vlan_row(item.policer, item.vid & 0xFF, item.vid & 0x1F, item.valid);
    uint32_t status = 0;
    uint32_t response = access.write_row(kTableVlan, item.vid, row, &status);
    bool accept = item.policer < policers;
    bool error = status & kStatusTableError;
    // The read command after every case clears table_error, and a refused row leaves it as it was.
    harness.check(response == (accept ? 0u : 2u) && !error,
                  "VLAN %u policer %u valid %d: TBL_CMD resp %u table_error %d, expected resp %u "
                  "table_error 0",
                  item.vid, item.policer, item.valid, response, error, accept ? 0 : 2);
    if (accept) rows[item.vid] = row.masked(mask);

    Row seen = access.read_row(kTableVlan, item.vid).masked(mask);
    bool same = seen == rows[item.vid];
    harness.check(same, "VLAN row %u after a write naming policer %u differs", item.vid,
                  item.policer);
    if (!same) {
      print_row("expected", rows[item.vid]);
      print_row("seen    ", seen);
    }
    uint32_t after = access.read(kRegStatus);
    harness.check(!(after & kStatusTableError),
                  "STATUS.table_error still set after the read command that followed (0x%x)",
                  after);
  }
  return harness.finish("layout_policer_index", "");
}

}  // namespace

bool run_delim_test(const std::string& name, Harness& harness, int* status) {
  struct Entry {
    const char* name;
    int (*run)(Harness&);
  };
  static const Entry kTests[] = {
      {"grant_drift", test_drift},
      {"grant_event_overflow", test_event_overflow},
      {"grant_ranging_queue", test_ranging_queue},
      {"grant_drift_corners", test_drift_corners},
      {"grant_event_wrap", test_event_wrap},
      {"grant_handover_cut", test_handover_cut},
      {"grant_handover_stall", test_handover_stall},
      {"layout_policer_index", test_policer_index},
      {"grant_suppress_pass_start", test_grant_suppress_pass_start},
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
