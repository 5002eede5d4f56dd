#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "stat_window.h"
#include "stats_model.h"
#include "stimulus.h"
#include "tests.h"
#include "traffic.h"

namespace ask {

namespace {

constexpr uint32_t kStatVlan = 0;
constexpr uint32_t kStatUnknown = 3;
constexpr uint64_t kBytesPerCycle = uint64_t(1) << 32;
constexpr double kClockHz = 311.04e6;

uint64_t rate_of(double bits_per_second) {
  return uint64_t(bits_per_second / 8.0 / kClockHz * double(kBytesPerCycle) + 0.5);
}

Row aggregate_row(uint64_t cir, uint64_t pir, uint64_t cbs, uint64_t pbs, bool red_drop,
                  bool enable, bool fill) {
  return policer_row(cir, pir, cbs, pbs, red_drop, enable, fill);
}

Row aggregate_vlan_row(int policer, int queue, bool aggregate, bool remark_dei = true) {
  Row row = vlan_row(policer, queue, queue % kNumGroups, 0, remark_dei, false);
  row.set(31, 1, aggregate);
  return row;
}

int aggregate_of(int port, int terminal) { return kTerminalsPerPort * port + terminal; }

// STATE TABLES
// The lane's own state op runs a few cycles after the command and refresh ops move last, so
// the model is refilled to the latest cycle with the low bits of last that were read.
bool check_state(Harness& harness, bool aggregate_lane, int index) {
  const PolicerModel& lane =
      aggregate_lane ? harness.model().aggregates() : harness.model().policer();
  Row row = harness.table_read(aggregate_lane ? kTableAggregateState : kTablePolicerState,
                               uint32_t(index));
  uint64_t now = harness.cycle();
  uint64_t seen_last = row.get(112, 16);
  uint64_t model_last = now - uint32_t(uint32_t(now) - lane.context(index).last);
  uint64_t at = model_last + ((seen_last - model_last) & 0xFFFF);
  while (at + 0x10000 <= now) at += 0x10000;
  PolicerContext expected = lane.refilled(index, at);
  uint64_t tc = row.get(0, 56);
  uint64_t tp = row.get(56, 56);
  bool same = tc == uint64_t(expected.tc) && tp == uint64_t(expected.tp);
  harness.check(same, "%s %d state Tc 0x%llx Tp 0x%llx, expected Tc 0x%llx Tp 0x%llx at %llu",
                aggregate_lane ? "aggregate" : "policer", index, (unsigned long long)tc,
                (unsigned long long)tp, (unsigned long long)uint64_t(expected.tc),
                (unsigned long long)uint64_t(expected.tp), (unsigned long long)at);
  return same;
}

// COUNTER WINDOW
class CounterWindow : public StatAccess {
 public:
  explicit CounterWindow(Harness& harness) : StatAccess(harness) {}

  uint32_t command(uint32_t table, uint32_t row, bool clear, uint64_t* write_cycle) {
    write(kRegStatIndex, row);
    auto command = post(kRegStatCommand, table | (clear ? kStatClear : 0));
    harness_.wait_until([&] { return command->done; }, 2000, "STAT_CMD");
    *write_cycle = command->write_cycle;
    if (command->response == 0) wait_idle(command->write_cycle, kIdleBy);
    return command->response;
  }

 private:
  static constexpr uint64_t kIdleBy = 6;  // cycles after W, for VLAN and aggregate rows alike
};

const char* kVlanNames[kVlanCounters] = {"green bytes",  "green frames", "yellow bytes",
                                         "yellow frames", "red bytes",    "red frames"};
const char* kAggregateNames[kAggregateCounters] = {"red bytes", "red frames"};

class FrameLog {
 public:
  explicit FrameLog(Harness& harness) : harness_(harness) {}

  uint64_t send(int port, const FrameSpec& spec, uint32_t idle_before = 0) {
    uint64_t id = send_frame(harness_, port, spec, idle_before);
    ids_.push_back(id);
    vids_.insert(spec.vid);
    aggregates_.insert(aggregate_of(port, spec.terminal));
    return id;
  }
  void add(uint64_t id, int vid, int aggregate) {
    ids_.push_back(id);
    vids_.insert(vid);
    aggregates_.insert(aggregate);
  }

  const std::vector<uint64_t>& ids() const { return ids_; }
  const std::set<int>& vids() const { return vids_; }
  const std::set<int>& aggregates() const { return aggregates_; }

  void count(StatsModel& stats) {
    for (; counted_ < ids_.size(); counted_++) {
      Frame* frame = harness_.model().frame_by_id(ids_[counted_]);
      if (frame == nullptr || frame->verdict == Verdict::Pending) break;
      stats.add_frame(*frame);
    }
  }

 private:
  Harness& harness_;
  std::vector<uint64_t> ids_;
  std::set<int> vids_;
  std::set<int> aggregates_;
  size_t counted_ = 0;
};

void check_outcomes(Harness& harness, const FrameLog& log) {
  uint64_t wrong = 0;
  for (uint64_t id : log.ids()) {
    Frame* frame = harness.model().frame_by_id(id);
    if (frame == nullptr) {
      harness.fail(harness.cycle(), "frame %llu never ended in the model", (unsigned long long)id);
      continue;
    }
    bool left = frame->first_beat_cycle != 0;
    bool admitted = frame->verdict == Verdict::Admitted;
    harness.count_check();
    if (left != admitted && wrong++ < 8) {
      harness.fail(harness.cycle(), "frame %llu (%s, final %s) %s the uplink",
                   (unsigned long long)id, verdict_name(frame->verdict), color_name(frame->color),
                   left ? "left on" : "never reached");
    }
  }
  harness.check(wrong == 0, "%llu frames left or stayed against the model",
                (unsigned long long)wrong);
}

void check_stat_rows(Harness& harness, FrameLog& log, StatsModel& stats, bool clear) {
  CounterWindow window(harness);
  log.count(stats);
  for (int vid : log.vids()) {
    uint64_t write_cycle = 0;
    uint32_t response = window.command(kStatVlan, uint32_t(vid), clear, &write_cycle);
    harness.check(response == 0, "per-VLAN STAT_CMD for VID %d refused", vid);
    StatRow expected = stats.vlan_row(vid, write_cycle + kStatVlanLag);
    if (clear) stats.clear_vlan(vid, write_cycle + kStatVlanLag);
    StatRow seen = window.data(kVlanCounters);
    for (int i = 0; i < kVlanCounters; i++) {
      harness.check(seen.value[i] == expected.value[i], "VID %d %s: expected %llu, seen %llu",
                    vid, kVlanNames[i], (unsigned long long)expected.value[i],
                    (unsigned long long)seen.value[i]);
    }
  }
  for (int aggregate : log.aggregates()) {
    uint64_t write_cycle = 0;
    uint32_t response =
        window.command(kStatTableAggregate, uint32_t(aggregate), clear, &write_cycle);
    harness.check(response == 0, "per-aggregate STAT_CMD for row %d refused", aggregate);
    StatRow expected = stats.aggregate_row(aggregate, write_cycle + kStatVlanLag);
    if (clear) stats.clear_aggregate(aggregate, write_cycle + kStatVlanLag);
    StatRow seen = window.data(kAggregateCounters);
    for (int i = 0; i < kAggregateCounters; i++) {
      harness.check(seen.value[i] == expected.value[i],
                    "aggregate %d %s: expected %llu, seen %llu", aggregate, kAggregateNames[i],
                    (unsigned long long)expected.value[i], (unsigned long long)seen.value[i]);
    }
  }
}

void check_everything(Harness& harness, FrameLog& log, StatsModel& stats) {
  drain(harness);
  check_counters(harness);
  check_outcomes(harness, log);
  check_stat_rows(harness, log, stats, false);
}

// OFFERED LOAD
struct Source {
  int port;
  int terminal;
  int vid;
  double bits_per_second;
  uint32_t min_length;
  uint32_t max_length;
  bool dei = false;
};

struct Offer {
  uint64_t cycle;
  size_t source;
  uint32_t length;
};

// A frame that finds its port busy waits for it, so no port runs above its line rate.
std::vector<uint64_t> offer_load(Harness& harness, FrameLog& log,
                                 const std::vector<Source>& sources, uint64_t cycles) {
  std::mt19937& random = harness.random();
  std::vector<Offer> offers;
  uint64_t start = harness.cycle() + 16;
  for (size_t s = 0; s < sources.size(); s++) {
    const Source& source = sources[s];
    double at = double(random() % 64);
    while (at < double(cycles)) {
      uint32_t length =
          source.min_length + uint32_t(random() % (source.max_length - source.min_length + 1));
      offers.push_back({start + uint64_t(at), s, length});
      at += double(length) * 8.0 / source.bits_per_second * kClockHz;
    }
  }
  std::stable_sort(offers.begin(), offers.end(),
                   [](const Offer& a, const Offer& b) { return a.cycle < b.cycle; });

  std::vector<uint64_t> port_free(size_t(harness.sizes().num_ports), harness.cycle());
  std::vector<uint64_t> ids;
  for (const Offer& offer : offers) {
    const Source& source = sources[offer.source];
    uint64_t& free = port_free[size_t(source.port)];
    uint64_t begin = std::max(offer.cycle, free);
    FrameSpec spec = tagged(source.vid, offer.length, source.terminal);
    spec.dei = source.dei;
    spec.pcp = int(random() % 8);
    ids.push_back(log.send(source.port, spec, uint32_t(begin - free)));
    free = begin + (offer.length + 3) / 4;
  }
  return ids;
}

struct Departure {
  uint64_t police_cycle;
  uint32_t length;
};

std::vector<Departure> departures(Harness& harness, const std::vector<uint64_t>& ids) {
  std::vector<Departure> out;
  for (uint64_t id : ids) {
    Frame* frame = harness.model().frame_by_id(id);
    if (frame == nullptr || frame->first_beat_cycle == 0) continue;
    out.push_back({frame->police_cycle, frame->length});
  }
  std::sort(out.begin(), out.end(),
            [](const Departure& a, const Departure& b) { return a.police_cycle < b.police_cycle; });
  return out;
}

// Worst run above rate * span + burst, in bytes
double worst_excess(const std::vector<Departure>& out, uint64_t rate, uint64_t burst) {
  using i128 = __int128;
  i128 best = -(i128(1) << 100);
  i128 lowest_base = 0;
  i128 prefix = 0;
  for (size_t k = 0; k < out.size(); k++) {
    i128 base = (prefix << 32) - i128(rate) * i128(out[k].police_cycle);
    lowest_base = k == 0 ? base : std::min(lowest_base, base);
    prefix += out[k].length;
    i128 here = (prefix << 32) - i128(rate) * i128(out[k].police_cycle);
    best = std::max(best, here - lowest_base - (i128(burst) << 32));
  }
  return double(best) / double(kBytesPerCycle);
}

uint64_t bytes_of(const std::vector<Departure>& out) {
  uint64_t total = 0;
  for (const Departure& departure : out) total += departure.length;
  return total;
}

void open_terminals(Harness& harness, int terminals) {
  harness.wait_init_done();
  for (int p = 0; p < harness.sizes().num_ports; p++) {
    for (int t = 0; t < terminals; t++) {
      harness.table_write(kTableMembership, uint32_t(aggregate_of(p, t)),
                          membership_row(0, 4095, 1, 0));
    }
  }
}

void open_queues(Harness& harness, int queues) {
  for (int q = 0; q < queues; q++) {
    harness.table_write(kTableQueueAdmission, uint32_t(q),
                        queue_admission_row(15, 15, kThresholdMax, kThresholdMax));
    harness.table_write(kTableQueueScheduling, uint32_t(q), scheduling_row(9600, 0));
  }
  for (int g = 0; g < queues && g < kNumGroups; g++) {
    harness.table_write(kTableGroupAdmission, uint32_t(g),
                        group_admission_row(kThresholdMax, kThresholdMax));
  }
}

std::string rate_text(double bytes, uint64_t cycles) {
  char text[40];
  double rate = cycles == 0 ? 0.0 : bytes * 8.0 * kClockHz / double(cycles);
  snprintf(text, sizeof(text), "%.1f Mb/s", rate / 1e6);
  return text;
}

}  // namespace

// H1: RE-MARKED VLAN RED INSIDE THE AGGREGATE
int test_agg_h1(Harness& harness) {
  constexpr int kPort = 0;
  constexpr int kTerminal = 5;
  constexpr int kVidA = 20;
  constexpr int kVidB = 21;
  constexpr int kPolicerA = 1;
  constexpr int kPolicerB = 2;
  constexpr uint64_t kBurst = 3000;
  constexpr uint64_t kSpan = 1000000;

  harness.set_watchdog(2200000);
  harness.reset();
  open_terminals(harness, 8);
  open_queues(harness, 2);
  int aggregate = aggregate_of(kPort, kTerminal);
  uint64_t aggregate_rate = rate_of(200e6);
  harness.table_write(kTablePolicerConfig, kPolicerA,
                      policer_row(rate_of(100e6), rate_of(100e6), kBurst, kBurst, false, false,
                                  true));
  harness.table_write(kTablePolicerConfig, kPolicerB,
                      policer_row(rate_of(1e9), rate_of(1e9), kBurst, kBurst, false, false,
                                  true));
  harness.table_write(kTableAggregateConfig, uint32_t(aggregate),
                      aggregate_row(aggregate_rate, aggregate_rate, kBurst, kBurst, true, true,
                                    true));
  harness.table_write(kTableVlan, kVidA, aggregate_vlan_row(kPolicerA, 0, true));
  harness.table_write(kTableVlan, kVidB, aggregate_vlan_row(kPolicerB, 1, true));
  harness.commit_and_wait();

  FrameLog log(harness);
  StatsModel stats;
  std::vector<Source> sources = {{kPort, kTerminal, kVidA, 500e6, 64, 600},
                                 {kPort, kTerminal, kVidB, 500e6, 64, 600}};
  std::vector<uint64_t> ids = offer_load(harness, log, sources, kSpan);
  harness.wait_until([&] { return harness.traffic_idle(); }, kSpan + 20000, "the framers");

  // VID A alone then turns most of its frames red, and the aggregate has room for them
  std::vector<uint64_t> more = offer_load(harness, log, {sources[0]}, kSpan / 2);
  ids.insert(ids.end(), more.begin(), more.end());
  harness.wait_until([&] { return harness.traffic_idle(); }, kSpan / 2 + 20000, "the framers");
  harness.run(16);
  check_state(harness, true, aggregate);
  check_state(harness, false, kPolicerA);
  check_state(harness, false, kPolicerB);
  check_everything(harness, log, stats);

  // PIR OF THE AGGREGATE
  std::vector<Departure> out = departures(harness, ids);
  double excess = worst_excess(out, aggregate_rate, kBurst);
  harness.check(excess <= 0.0, "terminal %d left the policer %.1f bytes above PIR * time + PBS",
                kTerminal, excess);
  uint64_t window = out.empty() ? 0 : out.back().police_cycle - out.front().police_cycle;
  double allowed = double(aggregate_rate) / double(kBytesPerCycle) * double(window);
  double sent = double(bytes_of(out));
  harness.check(out.size() > 100 && sent >= 0.9 * allowed,
                "terminal %d sent %.0f bytes in %llu cycles, expected near the PIR's %.0f",
                kTerminal, sent, (unsigned long long)window, allowed);

  // VLAN red inside the aggregate
  uint64_t remarked_in = 0;
  for (uint64_t id : ids) {
    Frame* frame = harness.model().frame_by_id(id);
    remarked_in += frame != nullptr && frame->vid == kVidA && frame->vlan_color == Color::Red &&
                   frame->took_aggregate;
  }
  const FrameCounters& counters = harness.model().counters();
  harness.check(counters.red > 0 && counters.aggregate_red > 0 && remarked_in > 0 &&
                    counters.colors[2] > 0,
                "no aggregate drop, or no red frame of VID %d went through the aggregate", kVidA);
  std::string note = std::to_string(out.size()) + " of " + std::to_string(ids.size()) +
                     " frames out at " + rate_text(sent, window) + ", worst run " +
                     std::to_string(int64_t(excess)) + " bytes within PIR * time + PBS, " +
                     std::to_string(remarked_in) + " VLAN red frames in the aggregate, " +
                     color_note(harness);
  return harness.finish("agg_h1", note);
}

// H2: A SHARED VLAN AND AN AGGREGATE THAT DROPS
int test_agg_h2(Harness& harness) {
  constexpr int kVid = 30;
  constexpr int kPolicer = 3;
  constexpr int kTerminalOne = 9;
  constexpr int kTerminalTwo = 17;
  constexpr uint64_t kVlanBurst = 40000;
  constexpr uint64_t kAggregateBurst = 6000;
  constexpr uint64_t kPhase = 250000;
  constexpr int kPhases = 4;

  harness.set_watchdog(1800000);
  harness.reset();
  open_terminals(harness, 20);
  open_queues(harness, 1);
  int first = aggregate_of(0, kTerminalOne);
  int second = aggregate_of(1, kTerminalTwo);
  harness.table_write(kTablePolicerConfig, kPolicer,
                      policer_row(rate_of(1e9), rate_of(1e9), kVlanBurst, kVlanBurst, true, false,
                                  true));
  harness.table_write(kTableAggregateConfig, uint32_t(first),
                      aggregate_row(rate_of(100e6), rate_of(100e6), kAggregateBurst,
                                    kAggregateBurst, true, true, true));
  harness.table_write(kTableAggregateConfig, uint32_t(second),
                      aggregate_row(rate_of(1e9), rate_of(1e9), kAggregateBurst, kAggregateBurst,
                                    true, true, true));
  harness.table_write(kTableVlan, kVid, aggregate_vlan_row(kPolicer, 0, true));
  harness.commit_and_wait();

  FrameLog log(harness);
  StatsModel stats;
  std::vector<uint64_t> second_ids;
  uint64_t traffic_cycles = 0;
  for (int phase = 0; phase < kPhases; phase++) {
    std::vector<Source> one = {{0, kTerminalOne, kVid, 2e9, 64, 1000}};
    std::vector<Source> two = {{1, kTerminalTwo, kVid, 500e6, 64, 1000}};
    offer_load(harness, log, one, kPhase);
    std::vector<uint64_t> ids = offer_load(harness, log, two, kPhase);
    second_ids.insert(second_ids.end(), ids.begin(), ids.end());
    uint64_t begin = harness.cycle();
    harness.wait_until([&] { return harness.traffic_idle(); }, kPhase + 20000, "the framers");
    traffic_cycles += harness.cycle() - begin;

    // Buckets are read back while both lanes are still below full.
    harness.run(24);
    check_state(harness, false, kPolicer);
    check_state(harness, true, first);
    check_state(harness, true, second);
  }
  check_everything(harness, log, stats);

  // T2 RECEIVES ITS FULL RATE
  uint64_t out = 0;
  uint64_t bytes = 0;
  for (uint64_t id : second_ids) {
    Frame* frame = harness.model().frame_by_id(id);
    if (frame != nullptr && frame->first_beat_cycle != 0) {
      out++;
      bytes += frame->length;
    }
  }
  harness.check(out == second_ids.size(), "terminal %d on port 1 had %llu of %zu frames out",
                kTerminalTwo, (unsigned long long)out, second_ids.size());
  const FrameCounters& counters = harness.model().counters();
  harness.check(counters.aggregate_red > 0 && counters.red > 0,
                "the first terminal's aggregate dropped nothing");
  std::string note = "second terminal " + std::to_string(out) + " of " +
                     std::to_string(second_ids.size()) + " frames out, " +
                     rate_text(double(bytes), traffic_cycles) + ", " + color_note(harness);
  return harness.finish("agg_h2", note);
}

// H3: ADMISSION RESERVE WITH A STALLED UPLINK
int test_agg_h3(Harness& harness) {
  constexpr int kVids = 8;
  constexpr int kFirstVid = 40;
  constexpr int kTerminals = 4;
  constexpr uint32_t kRefusalsWanted = 200;

  harness.set_watchdog(1500000);
  harness.reset();
  open_terminals(harness, kTerminals);
  open_queues(harness, kVids);
  for (int p = 0; p < harness.sizes().num_ports; p++) {
    harness.write(port_base(p) + kPortMaxLength, 9600);
  }
  std::mt19937& random = harness.random();
  for (int v = 0; v < kVids; v++) {
    harness.table_write(kTablePolicerConfig, uint32_t(v),
                        policer_row(kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, false,
                                    v % 2 == 1, true));
    harness.table_write(kTableVlan, uint32_t(kFirstVid + v), aggregate_vlan_row(v, v, v != 7));
  }

  // Aggregates below the offered load
  for (int p = 0; p < harness.sizes().num_ports; p++) {
    for (int t = 0; t < kTerminals; t++) {
      uint64_t cir = kBytesPerCycle / 10 + random() % (kBytesPerCycle / 2);
      uint64_t pir = cir + kBytesPerCycle / 5 + random() % (kBytesPerCycle / 2);
      harness.table_write(kTableAggregateConfig, uint32_t(aggregate_of(p, t)),
                          aggregate_row(cir, pir, 10000, 20000, (p + t) % 3 == 0, t != 3, true));
    }
  }
  harness.commit_and_wait();
  uint32_t reserve = harness.read(kRegReserveCells);

  // Line-rate frames of every length into a stalled uplink
  FrameLog log(harness);
  StatsModel stats;
  harness.uplink().set_mode(ReadyMode::Stalled);
  uint64_t stall_start = harness.cycle();
  uint64_t peak_cells = 0;
  while (harness.model().counters().admit < kRefusalsWanted &&
         harness.cycle() - stall_start < 400000) {
    for (int p = 0; p < harness.sizes().num_ports; p++) {
      if (harness.framer(p).busy()) continue;
      for (int i = 0; i < 4; i++) {
        uint32_t length = random() % 4 == 0 ? 4000 + random() % 5601 : 64 + random() % 1500;
        int terminal = int(random() % kTerminals);
        FrameSpec spec = tagged(kFirstVid + int(random() % kVids), length, terminal);
        spec.dei = random() % 4 == 0;
        log.send(p, spec);
      }
    }
    harness.step();
    peak_cells = std::max(peak_cells, harness.model().admission().cells());
  }
  harness.wait_until([&] { return harness.traffic_idle(); }, 50000, "the framers");
  harness.run(64);
  uint32_t truncated = 0;
  for (int p = 0; p < harness.sizes().num_ports; p++) {
    truncated += harness.read(port_base(p) + kPortTruncatedDrops);
  }
  harness.check(truncated == 0, "%u frames truncated with the uplink stalled", truncated);
  uint64_t limit = uint64_t(harness.sizes().num_cells) - reserve;
  harness.check(harness.model().counters().admit >= kRefusalsWanted,
                "admission refused only %u frames", harness.model().counters().admit);
  harness.check(peak_cells + AdmissionModel::cells_for(9600) > limit,
                "admitted cells peaked at %llu, well below the limit of %llu",
                (unsigned long long)peak_cells, (unsigned long long)limit);

  harness.uplink().set_mode(ReadyMode::Always);
  check_everything(harness, log, stats);
  const FrameCounters& counters = harness.model().counters();
  harness.check(counters.aggregate_red > 0 && counters.colors[0] > 0 && counters.colors[1] > 0 &&
                    counters.colors[2] > 0 && counters.red > 0,
                "the aggregates did not give every colour and a red drop");
  char note[200];
  snprintf(note, sizeof(note), ", peak %llu admitted cells of %llu, %u truncated",
           (unsigned long long)peak_cells, (unsigned long long)limit, truncated);
  return harness.finish("agg_h3", color_note(harness) + note);
}

// H4: AGGREGATE ROW APPLIED NEXT TO A FRAME OP
int test_agg_h4(Harness& harness) {
  constexpr int kVid = 50;
  constexpr int kPolicer = 4;
  constexpr int kPort = 1;
  constexpr int kTerminal = 3;
  constexpr int kRounds = 16;
  constexpr int kBursts = 12;
  constexpr int kAnchorBurst = 6;
  constexpr int kIdleFirst = 100;  // terminals whose aggregates only fill replay slots

  harness.set_watchdog(1500000);
  harness.reset();
  int ports = harness.sizes().num_ports;
  open_terminals(harness, 8);
  open_queues(harness, 1);
  int target = aggregate_of(kPort, kTerminal);
  struct Rates {
    uint64_t cir;
    uint64_t pir;
    uint64_t cbs;
    uint64_t pbs;
  };
  const Rates low = {kBytesPerCycle / 5, kBytesPerCycle / 2, 96, 200};
  const Rates high = {8 * kBytesPerCycle, 16 * kBytesPerCycle, 4000, 8000};
  harness.table_write(kTablePolicerConfig, kPolicer,
                      policer_row(3 * kBytesPerCycle, 6 * kBytesPerCycle, 1500, 3000, false,
                                  true, true));
  harness.table_write(kTableVlan, kVid, aggregate_vlan_row(kPolicer, 0, true));
  for (int p = 0; p < ports; p++) {
    for (int t = 0; t < 8; t++) {
      const Rates& rates = p == kPort && t == kTerminal ? low : high;
      harness.table_write(kTableAggregateConfig, uint32_t(aggregate_of(p, t)),
                          aggregate_row(rates.cir, rates.pir, rates.cbs, rates.pbs, false, true,
                                        true));
    }
  }
  harness.commit_and_wait();

  std::vector<uint64_t> replays;
  harness.registers().add_row_listener(
      [&replays, target](int table, uint32_t index, const Row&, uint64_t write_cycle) {
        if (table == kTableAggregateConfig && int(index) == target) replays.push_back(write_cycle);
      });

  std::mt19937& random = harness.random();
  FrameLog log(harness);
  StatsModel stats;
  int landed[2][2] = {{0, 0}, {0, 0}};  // [after][raise]
  for (int round = 0; round < kRounds; round++) {
    bool raise = round % 2 == 0;
    bool after = (round / 2) % 2 == 0;
    const Rates& rates = raise ? high : low;

    // STAGE
    // A terminal row ahead of the aggregate rows moves M by four cycles, which turns the
    // anchor slot of port 1 from M into M - 4.
    int pass_rows = after ? 0 : 1;
    if (!after) harness.table_write(kTableTerminal, uint32_t(aggregate_of(ports - 1, 127)), Row());
    int lead = int(random() % 4);
    for (int i = 0; i < lead; i++) {
      harness.table_write(kTableAggregateConfig, uint32_t(aggregate_of(ports - 1, kIdleFirst + i)),
                          aggregate_row(high.cir, high.pir, high.cbs, high.pbs, false, true,
                                        false));
    }
    bool red_drop = round % 3 == 1;
    bool fill = raise && round % 4 == 0;
    harness.table_write(kTableAggregateConfig, uint32_t(target),
                        aggregate_row(rates.cir, rates.pir, rates.cbs, rates.pbs, red_drop, true,
                                      fill));

    // COMMIT
    uint64_t to_frame_start = kFrameCycles - harness.cycle() % kFrameCycles;
    if (to_frame_start < 1500) harness.run(to_frame_start + 1);
    harness.check(harness.commit() == 0, "COMMIT of round %d refused", round);
    uint64_t frame_start = harness.registers().armed_frame_start();
    uint64_t write_cycle = frame_start - 1 + kPassRowCycles * uint64_t(pass_rows) +
                           kPolicerRowCycles * uint64_t(lead);
    uint64_t config = PolicerModel::config_cycle(write_cycle);
    uint64_t anchor_slot = after ? config : config - 4;
    size_t first_replay = replays.size();

    // TRAFFIC
    // Each burst puts one frame of every port in consecutive slots of the VID, the target
    // terminal on port 1 and other terminals on the other ports.
    FrameTimer timer(harness);
    uint64_t anchor_id = 0;
    uint64_t base = anchor_slot - uint64_t(4 * kPort);
    for (int b = 0; b < kBursts; b++) {
      uint64_t slot = base + 48 * uint64_t(b) - 48 * uint64_t(kAnchorBurst);
      for (int p = 0; p < ports; p++) {
        int terminal = p == kPort ? kTerminal : int(random() % 8);
        if (p != kPort && terminal == kTerminal) terminal = 0;
        uint32_t length = 64 + uint32_t(random() % 60);
        FrameSpec spec = tagged(kVid, length, terminal);
        spec.dei = random() % 4 == 0;
        uint64_t id = timer.send_ending(p, spec, slot + uint64_t(4 * p) - 4);
        log.add(id, kVid, aggregate_of(p, terminal));
        if (b == kAnchorBurst && p == kPort) anchor_id = id;
      }
    }
    harness.wait_until([&] { return harness.traffic_idle(); }, 60000, "the framers");
    wait_applied(harness);
    harness.run(32);

    // TIMING
    harness.check(replays.size() == first_replay + 1, "round %d: %zu replays of aggregate %d",
                  round, replays.size() - first_replay, target);
    if (replays.size() == first_replay + 1) {
      harness.check(replays[first_replay] == write_cycle,
                    "round %d: aggregate row replayed in %llu, expected W_k = %llu", round,
                    (unsigned long long)replays[first_replay], (unsigned long long)write_cycle);
    }
    Frame* anchor = harness.model().frame_by_id(anchor_id);
    uint64_t wanted = after ? config + 2 : config - 2;
    bool hit = anchor != nullptr && anchor->police_cycle == wanted && anchor->took_aggregate;
    harness.check(hit, "round %d: anchor frame op in %llu, wanted %llu (M = %llu)", round,
                  (unsigned long long)(anchor == nullptr ? 0 : anchor->police_cycle),
                  (unsigned long long)wanted, (unsigned long long)config);
    landed[after][raise] += hit;
    check_state(harness, true, target);
    check_state(harness, false, kPolicer);
  }
  check_everything(harness, log, stats);
  check_state(harness, true, target);

  for (int a = 0; a < 2; a++) {
    for (int r = 0; r < 2; r++) {
      harness.check(landed[a][r] > 0, "no frame op at M %s 2 on a %s", a ? "+" : "-",
                    r ? "raise" : "lowering");
    }
  }
  const FrameCounters& counters = harness.model().counters();
  harness.check(counters.aggregate_red > 0 && counters.colors[0] > 0 && counters.colors[1] > 0,
                "the target aggregate gave too few colours");
  char note[120];
  snprintf(note, sizeof(note), ", M - 2 raise %d lower %d, M + 2 raise %d lower %d",
           landed[0][1], landed[0][0], landed[1][1], landed[1][0]);
  return harness.finish("agg_h4", color_note(harness) + note);
}

// COLOURS AND PER-AGGREGATE COUNTERS
int test_agg_colors(Harness& harness) {
  enum Case {
    kTurnedYellow,    // green VLAN, aggregate without committed tokens
    kTurnedRemarked,  // green VLAN, empty aggregate that re-marks
    kTurnedDropped,   // green VLAN, empty aggregate that drops
    kDisabled,        // empty aggregate, not enabled
    kBitClear,        // empty aggregate, VLAN row without the aggregate bit
    kVlanRemarked,    // VLAN red re-marked, aggregate with peak tokens
    kVlanDropped,     // VLAN red dropped, empty aggregate: e red, so not the aggregate's
    kRemarkedDropped, // VLAN red re-marked, empty aggregate that drops
    kCases
  };
  constexpr int kFirstVid = 60;
  constexpr int kFramesPerCase = 24;

  harness.set_watchdog(1000000);
  harness.reset();
  open_terminals(harness, kCases);
  open_queues(harness, kCases);
  Row open_policer =
      policer_row(kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, false, false, true);
  Row red_remark = policer_row(0, 0, 0, 0, false, false, true);
  Row red_drop = policer_row(0, 0, 0, 0, true, false, true);
  Row peak_only = aggregate_row(0, kRateUnlimited, 0, kBurstMax, true, true, true);
  Row empty_remark = aggregate_row(0, 0, 0, 0, false, true, true);
  Row empty_drop = aggregate_row(0, 0, 0, 0, true, true, true);
  Row empty_disabled = aggregate_row(0, 0, 0, 0, true, false, true);
  Row open_aggregate =
      aggregate_row(kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, true, true, true);
  struct Plan {
    Row policer;
    Row aggregate;
    bool bit;
  };
  Plan plans[kCases] = {{open_policer, peak_only, true},  {open_policer, empty_remark, true},
                        {open_policer, empty_drop, true}, {open_policer, empty_disabled, true},
                        {open_policer, empty_drop, false}, {red_remark, peak_only, true},
                        {red_drop, empty_drop, true},     {red_remark, empty_drop, true}};
  for (int c = 0; c < kCases; c++) {
    harness.table_write(kTablePolicerConfig, uint32_t(c), plans[c].policer);
    harness.table_write(kTableAggregateConfig, uint32_t(aggregate_of(0, c)), plans[c].aggregate);
    harness.table_write(kTableVlan, uint32_t(kFirstVid + c),
                        aggregate_vlan_row(c, c, plans[c].bit));
  }
  // Terminals of the other ports have open aggregates on the same VIDs.
  for (int p = 1; p < harness.sizes().num_ports; p++) {
    for (int c = 0; c < kCases; c++) {
      harness.table_write(kTableAggregateConfig, uint32_t(aggregate_of(p, c)), open_aggregate);
    }
  }
  harness.commit_and_wait();

  FrameLog log(harness);
  StatsModel stats;
  std::mt19937& random = harness.random();
  auto send_cases = [&](int frames) {
    for (int i = 0; i < frames; i++) {
      for (int c = 0; c < kCases; c++) {
        int port = i % 3 == 0 ? int(random() % uint32_t(harness.sizes().num_ports)) : 0;
        FrameSpec spec = tagged(kFirstVid + c, 64 + random() % 400, c);
        log.send(port, spec, random() % 8);
      }
    }
    harness.wait_until([&] { return harness.traffic_idle(); }, 200000, "the framers");
    drain(harness);
  };
  send_cases(kFramesPerCase);

  // Expected decision per case
  Color final[kCases] = {Color::Yellow, Color::Red,   Color::Red,   Color::Green,
                         Color::Green,  Color::Red,   Color::Red,   Color::Red};
  bool drop[kCases] = {false, false, true, false, false, false, true, true};
  bool counted[kCases] = {false, true, true, false, false, false, false, true};
  for (uint64_t id : log.ids()) {
    Frame* frame = harness.model().frame_by_id(id);
    if (frame == nullptr || frame->port != 0) continue;
    int c = frame->vid - kFirstVid;
    harness.check(frame->color == final[c] && (frame->verdict == Verdict::RedDrop) == drop[c] &&
                      frame->aggregate_red == counted[c],
                  "model gave case %d %s, %s, aggregate red %d", c, color_name(frame->color),
                  verdict_name(frame->verdict), frame->aggregate_red);
  }
  check_everything(harness, log, stats);

  // READ, CLEAR AND READ AGAIN
  check_stat_rows(harness, log, stats, true);
  check_stat_rows(harness, log, stats, false);
  send_cases(kFramesPerCase / 2);
  check_stat_rows(harness, log, stats, false);

  // COMMAND RANGE
  CounterWindow window(harness);
  uint64_t write_cycle = 0;
  uint32_t rows = uint32_t(kTerminalsPerPort * harness.sizes().num_ports);
  uint32_t response = window.command(kStatTableAggregate, rows - 1, false, &write_cycle);
  harness.check(response == 0, "per-aggregate row %u refused", rows - 1);
  response = window.command(kStatTableAggregate, rows, false, &write_cycle);
  harness.check(response != 0, "per-aggregate row %u accepted, beyond the build", rows);
  response = window.command(kStatUnknown, 0, false, &write_cycle);
  harness.check(response != 0, "STAT_CMD table 3 accepted");
  uint32_t last = window.read(kRegStatCommand);
  harness.check((last & 0x3) == kStatTableAggregate,
                "STAT_CMD reads 0x%x, expected the last accepted command", last);

  const FrameCounters& counters = harness.model().counters();
  return harness.finish("agg_colors", color_note(harness) + ", " +
                                          std::to_string(counters.aggregate_red) +
                                          " turned red by their aggregate");
}

// RANDOM TRAFFIC OVER SHARED VIDS
int test_agg_random(Harness& harness) {
  constexpr int kVids = 16;
  constexpr int kFirstVid = 100;
  constexpr int kPolicers = 8;
  constexpr int kTerminals = 6;
  constexpr int kRounds = 6;
  constexpr uint64_t kRoundCycles = 60000;

  harness.set_watchdog(2500000);
  harness.reset();
  int ports = harness.sizes().num_ports;
  open_terminals(harness, kTerminals);
  open_queues(harness, 4);
  harness.table_write(kTableQueueAdmission, 3, queue_admission_row(6, 4, 3000, 1500));
  std::mt19937& random = harness.random();

  auto random_rates = [&](bool aggregate) {
    uint64_t cir = random() % 4 == 0 ? 0 : random() % (2 * kBytesPerCycle);
    uint64_t pir = cir + random() % (2 * kBytesPerCycle);
    uint64_t cbs = 64 + random() % 6000;
    uint64_t pbs = cbs + random() % 8000;
    bool red_drop = random() % 2;
    bool flag = aggregate ? random() % 5 != 0 : random() % 2;
    return policer_row(cir, pir, cbs, pbs, red_drop, flag, random() % 3 == 0);
  };
  for (int i = 0; i < kPolicers; i++) {
    harness.table_write(kTablePolicerConfig, uint32_t(i), random_rates(false));
  }
  for (int v = 0; v < kVids; v++) {
    harness.table_write(kTableVlan, uint32_t(kFirstVid + v),
                        aggregate_vlan_row(int(random() % kPolicers), v % 4, random() % 6 != 0,
                                           random() % 4 != 0));
  }
  for (int p = 0; p < ports; p++) {
    for (int t = 0; t < kTerminals; t++) {
      harness.table_write(kTableAggregateConfig, uint32_t(aggregate_of(p, t)), random_rates(true));
    }
  }
  harness.commit_and_wait();

  FrameLog log(harness);
  StatsModel stats;
  for (int round = 0; round < kRounds; round++) {
    harness.uplink().set_mode(round % 3 == 2 ? ReadyMode::Random : ReadyMode::Always);
    harness.uplink().set_ready_percent(40);
    std::vector<Source> sources;
    for (int p = 0; p < ports; p++) {
      for (int t = 0; t < kTerminals; t++) {
        int vid = kFirstVid + int(random() % kVids);
        double rate = 100e6 + double(random() % 900) * 1e6;
        uint32_t shortest = random() % 2 ? 64 : 64 + random() % 400;
        uint32_t longest = std::min<uint32_t>(1518, shortest + 1 + random() % 1400);
        sources.push_back({p, t, vid, rate, shortest, longest, random() % 5 == 0});
      }
    }
    offer_load(harness, log, sources, kRoundCycles);

    // Rows committed under traffic
    int rewrites = 1 + int(random() % 6);
    for (int i = 0; i < rewrites; i++) {
      if (random() % 3 == 0) {
        harness.table_write(kTablePolicerConfig, random() % kPolicers, random_rates(false));
      } else {
        int aggregate = aggregate_of(int(random() % uint32_t(ports)), int(random() % kTerminals));
        harness.table_write(kTableAggregateConfig, uint32_t(aggregate), random_rates(true));
      }
    }
    harness.commit_and_wait();
    harness.wait_until([&] { return harness.traffic_idle(); }, kRoundCycles + 60000,
                       "the framers");
    harness.run(24);
    int probe = aggregate_of(int(random() % uint32_t(ports)), int(random() % kTerminals));
    check_state(harness, true, probe);
  }
  harness.uplink().set_mode(ReadyMode::Always);
  check_everything(harness, log, stats);
  for (int p = 0; p < ports; p++) {
    for (int t = 0; t < kTerminals; t++) check_state(harness, true, aggregate_of(p, t));
  }
  for (int i = 0; i < kPolicers; i++) check_state(harness, false, i);

  const FrameCounters& counters = harness.model().counters();
  harness.check(counters.aggregate_red > 0 && counters.red > 0 && counters.colors[2] > 0,
                "random traffic saw no aggregate red, red drop or re-marked red");
  return harness.finish("agg_random", color_note(harness) + ", " +
                                          std::to_string(counters.aggregate_red) +
                                          " turned red by their aggregate");
}

bool run_aggregate_test(const std::string& name, Harness& harness, int* status) {
  if (name == "agg_h1") {
    *status = test_agg_h1(harness);
  } else if (name == "agg_h2") {
    *status = test_agg_h2(harness);
  } else if (name == "agg_h3") {
    *status = test_agg_h3(harness);
  } else if (name == "agg_h4") {
    *status = test_agg_h4(harness);
  } else if (name == "agg_colors") {
    *status = test_agg_colors(harness);
  } else if (name == "agg_random") {
    *status = test_agg_random(harness);
  } else {
    return false;
  }
  return true;
}

}  // namespace ask
