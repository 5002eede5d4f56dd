#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "harness.h"
#include "stimulus.h"
#include "tests.h"
#include "traffic.h"

namespace ask {

namespace {

constexpr uint64_t kBytesPerCycle = uint64_t(1) << 32;
constexpr uint64_t kTwoMs = 622080;  // cycles
constexpr double kClockHz = 311.04e6;
constexpr uint32_t kStatVlanTable = 0;
constexpr uint64_t kCommitLead = 3000;  // cycles before a frame start for a COMMIT
constexpr uint64_t kSnapshotLag = 4;    // a snapshot holds the frames with A <= W + 4

int aggregate_of(int port, int terminal) { return kTerminalsPerPort * port + terminal; }

int aggregate_count(Harness& harness) { return kTerminalsPerPort * harness.sizes().num_ports; }

uint64_t rate_field(double bits_per_second) {
  uint64_t field = uint64_t(std::floor(std::ldexp(bits_per_second / 8.0 / kClockHz, 32)));
  if (field >> 35) throw std::runtime_error("rate beyond the 35-bit rate field");
  return field;
}

uint64_t bytes_per_cycle(double bytes) {
  return uint64_t(std::llround(bytes * double(kBytesPerCycle)));
}

Row aggregate_row(uint64_t cir, uint64_t pir, uint64_t cbs, uint64_t pbs, bool red_drop,
                  bool enable, bool fill) {
  return policer_row(cir, pir, cbs, pbs, red_drop, enable, fill);
}

// Every VLAN here re-marks DEI, so a frame leaves with DEI clear exactly when it is green.
Row vlan_with_aggregate(int policer, int queue, bool aggregate) {
  Row row = vlan_row(policer, queue, queue % kNumGroups, 0, true, false);
  row.set(31, 1, aggregate);
  return row;
}

std::vector<int> vid_range(int first, int count) {
  std::vector<int> vids;
  for (int i = 0; i < count; i++) vids.push_back(first + i);
  return vids;
}

uint64_t police_cycle_of(int port, uint64_t end_cycle) {
  uint64_t slot = end_cycle + 4;
  while (slot % 16 != uint64_t(4 * port)) slot++;
  return slot + 2;
}

// Maintenance op of replay position k when the apply at F holds only policer and aggregate rows.
uint64_t replay_op_cycle(uint64_t frame_start, int position) {
  uint64_t write = frame_start - 1 + 16 * uint64_t(position);
  return (write + 2 + 3) & ~uint64_t(3);
}

uint64_t next_frame_start(uint64_t cycle) { return (cycle / kFrameCycles + 1) * kFrameCycles; }

// TABLE READS
uint32_t table_word(Harness& harness, int table, uint32_t index) {
  harness.write(kRegTableIndex, index);
  harness.write(kRegTableCommand, uint32_t(table));
  harness.wait_table_idle();
  return harness.read(kRegTableData0);
}

// The op cycle of a state read, from the 16 bits of last it returns: the latest cycle with those
// bits that is neither before the context's last op in the model nor after the read.
uint64_t state_op_cycle(uint64_t now, uint64_t context_last, uint64_t seen_last) {
  uint64_t at = context_last + ((seen_last - context_last) & 0xFFFF);
  while (at + 0x10000 <= now) at += 0x10000;
  return at;
}

struct StateRead {
  uint64_t tc = 0;
  uint64_t tp = 0;
  uint64_t at = 0;
};

StateRead read_state(Harness& harness, int table, int index, uint32_t model_last) {
  uint32_t response = 0;
  Row row = harness.table_read(table, uint32_t(index), &response);
  harness.check(response == 0, "state read of row %d of table %d refused", index, table);
  uint64_t now = harness.cycle();
  uint64_t model_cycle = now - uint32_t(uint32_t(now) - model_last);
  StateRead state;
  state.tc = row.get(0, 56);
  state.tp = row.get(56, 56);
  state.at = state_op_cycle(now, model_cycle, row.get(112, 16));
  return state;
}

void check_aggregate_state(Harness& harness, int aggregate) {
  const PolicerContext& context = harness.model().aggregates().context(aggregate);
  StateRead state = read_state(harness, kTableAggregateState, aggregate, context.last);
  PolicerContext expected = harness.model().aggregates().refilled(aggregate, state.at);
  harness.check(state.tc == uint64_t(expected.tc) && state.tp == uint64_t(expected.tp),
                "aggregate %d state Tc 0x%llx Tp 0x%llx, expected Tc 0x%llx Tp 0x%llx at "
                "cycle %llu",
                aggregate, (unsigned long long)state.tc, (unsigned long long)state.tp,
                (unsigned long long)uint64_t(expected.tc),
                (unsigned long long)uint64_t(expected.tp), (unsigned long long)state.at);
}

// COUNTER WINDOW
// The counters are read around the register model, which does not follow them.
class CounterWindow {
 public:
  explicit CounterWindow(Harness& harness) : harness_(harness) {}

  // Returns the row and the cycle W of its command.
  std::array<uint64_t, 6> row(uint32_t table, uint32_t index, uint64_t* command_cycle) {
    std::array<uint64_t, 6> values = {0, 0, 0, 0, 0, 0};
    write(kRegStatIndex, index);
    *command_cycle = write(kRegStatCommand, table);
    for (int i = 0; i < 400 && (read(kRegStatus) & kStatusStatBusy); i++) {
    }
    harness_.check(!(read(kRegStatus) & kStatusStatBusy),
                   "stat_busy still set for row %u of table %u", index, table);
    for (int i = 0; i < 6; i++) {
      values[size_t(i)] = uint64_t(read(kRegStatData0 + 8 * uint32_t(i))) |
                          (uint64_t(read(kRegStatData0 + 8 * uint32_t(i) + 4)) << 32);
    }
    return values;
  }

 private:
  uint32_t read(uint32_t address) {
    auto read = harness_.axil().post_read(address);
    read->check = false;
    harness_.wait_until([&] { return read->done; }, 2000, "a counter read");
    harness_.check(read->response == 0, "read of 0x%04x: SLVERR", address);
    return read->data;
  }

  uint64_t write(uint32_t address, uint32_t data) {
    auto write = std::make_shared<AxiWrite>();
    write->address = address;
    write->data = data;
    write->check = false;
    harness_.axil().post(write);
    harness_.wait_until([&] { return write->done; }, 2000, "a counter write");
    harness_.check(write->response == 0, "write of 0x%x to 0x%04x: SLVERR", data, address);
    return write->write_cycle;
  }

  Harness& harness_;
};

// EXPECTED COUNTERS
struct Tally {
  std::map<int, std::array<uint64_t, 6>> vlans;
  std::map<int, std::array<uint64_t, 6>> aggregates;  // red bytes and red frames, the rest zero
  uint64_t undecided = 0;
  uint64_t frames = 0;
};

bool decided_by_policer(Verdict verdict) {
  return verdict == Verdict::RedDrop || verdict == Verdict::AdmitDrop ||
         verdict == Verdict::Admitted;
}

// Frames admitted after the cycle given are left out, and so are frames the model has not seen end.
Tally tally_frames(Harness& harness, const std::vector<uint64_t>& ids,
                   uint64_t admitted_by = ~uint64_t(0)) {
  Tally tally;
  bool limited = admitted_by != ~uint64_t(0);
  for (uint64_t id : ids) {
    const Frame* frame = harness.model().frame_by_id(id);
    if (limited && (frame == nullptr || frame->admit_cycle > admitted_by)) continue;
    tally.frames++;
    if (frame == nullptr || frame->verdict == Verdict::Pending) {
      tally.undecided++;
      continue;
    }
    if (!decided_by_policer(frame->verdict)) continue;
    int counter = frame->verdict == Verdict::RedDrop ? 4 : frame->color == Color::Green ? 0 : 2;
    auto& vlan = tally.vlans[frame->vid];
    vlan[size_t(counter)] += frame->length;
    vlan[size_t(counter) + 1]++;
    if (frame->aggregate_red) {
      auto& aggregate = tally.aggregates[frame->aggregate];
      aggregate[0] += frame->length;
      aggregate[1]++;
    }
  }
  return tally;
}

// Each snapshot written in cycle W holds the frames with A <= W + 4, so rows read under traffic
// are compared too.
void check_counter_rows(Harness& harness, const std::vector<uint64_t>& ids,
                        const std::vector<int>& vids, const std::vector<int>& aggregates) {
  static const char* names[] = {"green bytes", "green frames", "yellow bytes",
                                "yellow frames", "red bytes", "red frames"};
  CounterWindow window(harness);
  std::array<uint64_t, 6> zero = {0, 0, 0, 0, 0, 0};
  uint64_t command_cycle = 0;
  for (int vid : vids) {
    auto seen = window.row(kStatVlanTable, uint32_t(vid), &command_cycle);
    Tally tally = tally_frames(harness, ids, command_cycle + kSnapshotLag);
    auto found = tally.vlans.find(vid);
    const auto& expected = found == tally.vlans.end() ? zero : found->second;
    for (int i = 0; i < 6; i++) {
      harness.check(seen[size_t(i)] == expected[size_t(i)], "VID %d %s expected %llu, seen %llu",
                    vid, names[i], (unsigned long long)expected[size_t(i)],
                    (unsigned long long)seen[size_t(i)]);
    }
  }
  for (int aggregate : aggregates) {
    auto seen = window.row(kStatTableAggregate, uint32_t(aggregate), &command_cycle);
    Tally tally = tally_frames(harness, ids, command_cycle + kSnapshotLag);
    auto found = tally.aggregates.find(aggregate);
    const auto& expected = found == tally.aggregates.end() ? zero : found->second;
    for (int i = 0; i < 6; i++) {
      harness.check(seen[size_t(i)] == expected[size_t(i)],
                    "aggregate %d counter %d expected %llu, seen %llu", aggregate, i,
                    (unsigned long long)expected[size_t(i)], (unsigned long long)seen[size_t(i)]);
    }
  }
}

void check_undecided(Harness& harness, const Tally& tally) {
  harness.check(tally.undecided == 0, "%llu of %llu frames sent were never decided by the model",
                (unsigned long long)tally.undecided, (unsigned long long)tally.frames);
}

// IDEAL BUCKETS
// A real-valued twin of one context, refilled from the exact rate rather than its field.
struct IdealContext {
  double cir = 0.0;  // bytes per cycle
  double pir = 0.0;
  double cbs = 0.0;
  double pbs = 0.0;
  bool red_drop = false;
  double tc = 0.0;
  double tp = 0.0;
  uint64_t last = 0;

  void refill(uint64_t cycle) {
    double elapsed = double(cycle - last);
    tc = std::min(tc + cir * elapsed, cbs);
    tp = std::min(tp + pir * elapsed, pbs);
    last = cycle;
  }

  void configure(uint64_t cycle, double committed, double peak, uint64_t committed_size,
                 uint64_t peak_size, bool drop, bool fill) {
    refill(cycle);
    cir = committed;
    pir = peak;
    cbs = double(committed_size);
    pbs = double(peak_size);
    red_drop = drop;
    tc = fill ? cbs : std::min(tc, cbs);
    tp = fill ? pbs : std::min(tp, pbs);
  }

  void debit(Color color, double bytes) {
    if (color == Color::Red) return;
    tp -= bytes;
    if (color == Color::Green) tc -= bytes;
  }
};

Color worse_color(Color a, Color b) { return int(a) > int(b) ? a : b; }

struct IdealDecision {
  Color color = Color::Green;
  bool drop = false;
};

IdealDecision ideal_police(IdealContext& vlan, IdealContext* aggregate, uint32_t length,
                           uint64_t cycle) {
  double bytes = double(length);
  vlan.refill(cycle);
  Color first = vlan.tp < bytes ? Color::Red : vlan.tc < bytes ? Color::Yellow : Color::Green;
  Color entry = first == Color::Red && !vlan.red_drop ? Color::Yellow : first;
  Color second = entry;
  if (aggregate != nullptr) {
    aggregate->refill(cycle);
    if (entry == Color::Red || aggregate->tp < bytes) {
      second = Color::Red;
    } else if (entry == Color::Yellow || aggregate->tc < bytes) {
      second = Color::Yellow;
    }
    aggregate->debit(second, bytes);
  }
  IdealDecision decision;
  decision.color = worse_color(first, second);
  vlan.debit(decision.color, bytes);
  decision.drop = (first == Color::Red && vlan.red_drop) ||
                  (aggregate != nullptr && second == Color::Red && aggregate->red_drop);
  return decision;
}

// TIMED TRAFFIC
struct Planned {
  uint64_t end = 0;
  FrameSpec spec;
};

// Random frames on one port from a start cycle, with the targets' frames placed so that their
// ends fall exactly in the cycles asked for.
std::vector<Planned> plan_port(std::mt19937& random, uint64_t start, uint64_t stop,
                               std::vector<Planned> targets, int load_percent,
                               const std::function<FrameSpec()>& next_spec) {
  std::sort(targets.begin(), targets.end(),
            [](const Planned& a, const Planned& b) { return a.end < b.end; });
  std::vector<Planned> plan;
  uint64_t free = start;
  size_t target = 0;
  while (true) {
    FrameSpec spec = next_spec();
    uint64_t words = (spec.length + 3) / 4;
    uint64_t gap = words * uint64_t(100 - load_percent) / uint64_t(load_percent);
    gap = gap == 0 ? 0 : random() % (2 * gap + 1);
    uint64_t end = free + gap + words - 1;
    if (target < targets.size()) {
      uint64_t target_start = targets[target].end + 1 - (targets[target].spec.length + 3) / 4;
      if (end >= target_start) {
        plan.push_back(targets[target]);
        free = targets[target].end + 1;
        target++;
        continue;
      }
    } else if (end > stop) {
      break;
    }
    plan.push_back({end, spec});
    free = end + 1;
  }
  return plan;
}

std::vector<uint64_t> send_plans(Harness& harness, const std::vector<std::vector<Planned>>& plans) {
  FrameTimer timer(harness);
  std::vector<uint64_t> ids;
  for (size_t port = 0; port < plans.size(); port++) {
    for (const Planned& planned : plans[port]) {
      ids.push_back(timer.send_ending(int(port), planned.spec, planned.end));
    }
  }
  return ids;
}

void finish_traffic(Harness& harness) {
  harness.wait_until([&] { return harness.traffic_idle(); }, 2000000, "the framers");
  drain(harness);
}

// LINE RATE WITH AGGREGATES
int test_agg_line_rate(Harness& harness, bool many) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  std::mt19937& random = harness.random();
  OpenSetup setup;
  setup.vids = many ? vid_range(100, 64) : std::vector<int>{100};
  setup.queues = 4;
  setup.remark_dei = true;
  setup.terminals = many ? 16 : 4;
  const int policers = many ? 64 : 1;
  open_setup(harness, setup);
  for (int q = 0; q < setup.queues; q++) {
    harness.table_write(kTableQueueAdmission, uint32_t(q),
                        queue_admission_row(15, 15, 64 * 1024, 64 * 1024));
  }

  // VLAN CONTEXTS
  // The VLAN policers re-mark red, so their red frames still spend the aggregates' peak buckets.
  for (size_t i = 0; i < setup.vids.size(); i++) {
    int policer = int(i) % policers;
    bool aggregate = !many || i % 8 != 7;
    harness.table_write(kTableVlan, uint32_t(setup.vids[i]),
                        vlan_with_aggregate(policer, policer % setup.queues, aggregate));
  }
  if (many) {
    for (int i = 0; i < policers; i++) {
      double committed = 0.05 + 0.025 * double(random() % 9);
      harness.table_write(kTablePolicerConfig, uint32_t(i),
                          policer_row(bytes_per_cycle(committed), bytes_per_cycle(2 * committed),
                                      1024, 2048, i % 3 == 0, false, true));
    }
  } else {
    harness.table_write(kTablePolicerConfig, 0,
                        policer_row(bytes_per_cycle(1.5 * ports), bytes_per_cycle(3.0 * ports),
                                    4096, 8192, false, false, true));
  }

  // AGGREGATES
  // One terminal carries a whole port near its committed rate, so every color appears.
  const int one_terminal = 2;
  const int terminals = many ? setup.terminals : 1;
  std::vector<int> aggregates;
  for (int p = 0; p < ports; p++) {
    for (int t = 0; t < terminals; t++) {
      int terminal = many ? t : one_terminal;
      double committed = many ? 0.04 + 0.02 * double(random() % 8) : 2.5;
      uint64_t burst = many ? 1000 : 3000;
      bool drop = many ? random() % 2 == 0 : p % 2 == 0;
      harness.table_write(kTableAggregateConfig, uint32_t(aggregate_of(p, terminal)),
                          aggregate_row(bytes_per_cycle(committed),
                                        bytes_per_cycle(1.4 * committed), burst, 2 * burst, drop,
                                        true, true));
      aggregates.push_back(aggregate_of(p, terminal));
    }
  }
  harness.commit_and_wait();

  const int frames_per_port = 2000;
  std::vector<uint64_t> ids;
  for (int p = 0; p < ports; p++) {
    for (int i = 0; i < frames_per_port; i++) {
      int vid = setup.vids[random() % setup.vids.size()];
      int terminal = many ? int(random() % uint32_t(terminals)) : one_terminal;
      ids.push_back(send_frame(harness, p, tagged(vid, 64, terminal)));
    }
  }
  // SNAPSHOTS UNDER TRAFFIC
  // A row read while frames arrive holds exactly the frames with A <= W + 4, so a decision taken
  // late shows up as a count missing from it.
  uint64_t start = harness.cycle();
  auto idle_cycle = std::make_shared<uint64_t>(0);
  harness.add_monitor([&harness, idle_cycle](uint64_t cycle) {
    if (*idle_cycle == 0 && harness.traffic_idle()) *idle_cycle = cycle;
  });
  int snapshots = 0;
  while (!harness.traffic_idle() && harness.cycle() - start < 200000) {
    harness.run(2000 + random() % 64);
    int vid = setup.vids[random() % setup.vids.size()];
    int aggregate = aggregates[random() % aggregates.size()];
    check_counter_rows(harness, ids, {vid}, {aggregate});
    snapshots++;
  }
  harness.check(harness.traffic_idle(), "framers still busy after 200,000 cycles");
  uint64_t cycles = *idle_cycle - start;
  drain(harness);

  // STATE AND COUNTERS
  for (int i = 0; i < policers; i++) check_policer_state(harness, i);
  for (int aggregate : aggregates) check_aggregate_state(harness, aggregate);
  check_counters(harness);
  Tally tally = tally_frames(harness, ids);
  check_undecided(harness, tally);
  check_counter_rows(harness, ids, setup.vids, aggregates);

  uint64_t sent = ids.size();
  uint32_t admit_drops = harness.read(kRegAdmitDrops);
  uint32_t red_drops = harness.read(kRegRedDrops);
  uint64_t decided = harness.uplink().frames_out() + admit_drops + red_drops;
  harness.check(decided == sent, "frames out %llu + admission drops %u + red drops %u != %llu in",
                (unsigned long long)harness.uplink().frames_out(), admit_drops, red_drops,
                (unsigned long long)sent);
  uint64_t aggregate_red = 0;
  for (const auto& [index, values] : tally.aggregates) aggregate_red += values[1];
  std::string note = rate_note(harness, decided, cycles) + ", " +
                     std::to_string(sent > decided ? sent - decided : 0) + " lost of " +
                     std::to_string(sent) + ", " + color_note(harness) + ", " +
                     std::to_string(aggregate_red) + " turned red by an aggregate, " +
                     std::to_string(snapshots) + " snapshot pairs under traffic";
  return harness.finish(many ? "agg_line_rate_many" : "agg_line_rate", note);
}

// ACCURACY AGAINST THE IDEAL BUCKET
int test_agg_accuracy(Harness& harness) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  std::mt19937& random = harness.random();

  // Each rate is a CIR and a PIR in both lanes, with the other rate 1.5 times apart, because a
  // PIR of 20 Gb/s would not fit its field. Up to 100 Mb/s the buckets start full and are
  // debited faster than they refill, while faster ones start empty. Neither can reach its size
  // of 16,000,000 bytes in 2 ms, so no clamp hides an error.
  const std::vector<double> rates = {64e3,  256e3, 1e6, 3e6, 10e6, 30e6,
                                     100e6, 300e6, 1e9, 3e9, 10e9};
  const char* rate_names[] = {"64 kb/s",  "256 kb/s", "1 Mb/s", "3 Mb/s", "10 Mb/s", "30 Mb/s",
                              "100 Mb/s", "300 Mb/s", "1 Gb/s", "3 Gb/s", "10 Gb/s"};
  const int rate_count = int(rates.size());
  const uint64_t size = 16000000;
  const int first_policer = 16;
  const int first_vid = 200;
  struct Pair {
    int rate = 0;
    bool rate_is_committed = false;  // the VLAN context has the rate as CIR, its aggregate as PIR
    int port = 0;
    int terminal = 0;
    int vid = 0;
    int policer = 0;
    int aggregate = 0;
    double vlan_cir = 0, vlan_pir = 0, agg_cir = 0, agg_pir = 0;
    bool fill = false;
    bool vlan_drop = false;
    bool agg_drop = false;
  };
  std::vector<Pair> pairs;
  for (int r = 0; r < rate_count; r++) {
    for (int kind = 0; kind < 2; kind++) {
      Pair pair;
      int index = int(pairs.size());
      pair.rate = r;
      pair.rate_is_committed = kind == 0;
      pair.port = index % ports;
      pair.terminal = 1 + index / ports;
      pair.vid = first_vid + index;
      pair.policer = first_policer + index;
      pair.aggregate = aggregate_of(pair.port, pair.terminal);
      double rate = rates[size_t(r)];
      pair.vlan_cir = kind == 0 ? rate : rate / 1.5;
      pair.vlan_pir = kind == 0 ? 1.5 * rate : rate;
      pair.agg_cir = kind == 0 ? rate / 1.5 : rate;
      pair.agg_pir = kind == 0 ? rate : 1.5 * rate;
      pair.fill = rate <= 100e6;
      pair.vlan_drop = kind == 1;
      pair.agg_drop = kind == 0;
      pairs.push_back(pair);
    }
  }

  OpenSetup setup;
  setup.vids = {first_vid};
  setup.queues = 4;
  setup.remark_dei = true;
  setup.terminals = 2 + int(pairs.size()) / ports;
  open_setup(harness, setup);
  for (const Pair& pair : pairs) {
    harness.table_write(kTableVlan, uint32_t(pair.vid),
                        vlan_with_aggregate(pair.policer, pair.policer % setup.queues, true));
  }

  // CONFIGURATION
  // open_setup staged policer 0 first, so the pairs' rows take replay positions 1 onwards.
  std::vector<uint64_t> vlan_position(pairs.size()), agg_position(pairs.size());
  int position = setup.policers;
  for (size_t i = 0; i < pairs.size(); i++) {
    const Pair& pair = pairs[i];
    harness.table_write(kTablePolicerConfig, uint32_t(pair.policer),
                        policer_row(rate_field(pair.vlan_cir), rate_field(pair.vlan_pir), size,
                                    size, pair.vlan_drop, false, pair.fill));
    vlan_position[i] = uint64_t(position++);
    harness.table_write(kTableAggregateConfig, uint32_t(pair.aggregate),
                        aggregate_row(rate_field(pair.agg_cir), rate_field(pair.agg_pir), size,
                                      size, pair.agg_drop, true, pair.fill));
    agg_position[i] = uint64_t(position++);
  }
  harness.commit_and_wait();
  uint64_t frame_start = harness.last_apply_frame_start();

  std::vector<IdealContext> ideal_vlan(pairs.size()), ideal_agg(pairs.size());
  uint64_t last_config = 0;
  auto per_cycle = [](double bits_per_second) { return bits_per_second / 8.0 / kClockHz; };
  for (size_t i = 0; i < pairs.size(); i++) {
    const Pair& pair = pairs[i];
    uint64_t vlan_op = replay_op_cycle(frame_start, int(vlan_position[i]));
    uint64_t agg_op = replay_op_cycle(frame_start, int(agg_position[i]));
    ideal_vlan[i].configure(vlan_op, per_cycle(pair.vlan_cir), per_cycle(pair.vlan_pir), size,
                            size, pair.vlan_drop, pair.fill);
    ideal_agg[i].configure(agg_op, per_cycle(pair.agg_cir), per_cycle(pair.agg_pir), size, size,
                           pair.agg_drop, pair.fill);
    last_config = std::max({last_config, vlan_op, agg_op});
  }

  // TRAFFIC
  // The first frame of every pair is the longest, to open a margin below a full bucket at once.
  uint64_t start = harness.cycle() + 8;
  uint64_t stop = last_config + kTwoMs - 200;
  std::vector<std::vector<Planned>> plans(static_cast<size_t>(ports));
  for (int p = 0; p < ports; p++) {
    std::vector<int> own;
    for (size_t i = 0; i < pairs.size(); i++) {
      if (pairs[i].port == p) own.push_back(int(i));
    }
    size_t turn = 0;
    auto next_spec = [&]() {
      const Pair& pair = pairs[size_t(own[turn % own.size()])];
      uint32_t length = turn < own.size() ? 1518 : 64 + random() % 1455;
      turn++;
      return tagged(pair.vid, length, pair.terminal);
    };
    plans[size_t(p)] = plan_port(random, start, stop, {}, 50, next_spec);
  }
  std::vector<uint64_t> ids = send_plans(harness, plans);
  harness.run(last_config + kTwoMs - std::min(harness.cycle(), last_config + kTwoMs));
  harness.check(harness.traffic_idle(), "frames still queued at the end of the 2 ms");

  // IDEAL RUN
  std::map<int, size_t> pair_of_vid;
  for (size_t i = 0; i < pairs.size(); i++) pair_of_vid[pairs[i].vid] = i;
  std::vector<const Frame*> frames;
  for (uint64_t id : ids) {
    const Frame* frame = harness.model().frame_by_id(id);
    if (frame != nullptr && frame->verdict != Verdict::Pending) frames.push_back(frame);
  }
  std::sort(frames.begin(), frames.end(),
            [](const Frame* a, const Frame* b) { return a->end_cycle < b->end_cycle; });
  uint64_t disagreements = 0;
  for (const Frame* frame : frames) {
    size_t i = pair_of_vid.at(frame->vid);
    uint64_t cycle = police_cycle_of(frame->port, frame->end_cycle);
    IdealDecision ideal = ideal_police(ideal_vlan[i], &ideal_agg[i], frame->length, cycle);
    bool dropped = frame->verdict == Verdict::RedDrop;
    if (ideal.color != frame->color || ideal.drop != dropped) {
      disagreements++;
      harness.fail(cycle, "frame %llu at VID %d: ideal bucket gives %s%s, model %s%s",
                   (unsigned long long)frame->id, frame->vid, color_name(ideal.color),
                   ideal.drop ? " dropped" : "", color_name(frame->color),
                   dropped ? " dropped" : "");
    }
  }
  harness.check(frames.size() == ids.size(), "model decided %zu of %zu frames", frames.size(),
                ids.size());

  // STATE READS
  std::vector<double> worst_vlan(size_t(rate_count), 0.0), worst_agg(size_t(rate_count), 0.0);
  double worst_lane[2] = {0.0, 0.0};
  for (size_t i = 0; i < pairs.size(); i++) {
    const Pair& pair = pairs[i];
    for (int lane = 0; lane < 2; lane++) {
      int index = lane == 0 ? pair.policer : pair.aggregate;
      const PolicerContext& context = lane == 0 ? harness.model().policer().context(index)
                                                : harness.model().aggregates().context(index);
      int table = lane == 0 ? kTablePolicerState : kTableAggregateState;
      StateRead state = read_state(harness, table, index, context.last);
      PolicerContext exact = lane == 0 ? harness.model().policer().refilled(index, state.at)
                                       : harness.model().aggregates().refilled(index, state.at);
      harness.check(state.tc == uint64_t(exact.tc) && state.tp == uint64_t(exact.tp),
                    "%s %d state Tc 0x%llx Tp 0x%llx, model Tc 0x%llx Tp 0x%llx at cycle %llu",
                    lane == 0 ? "policer" : "aggregate", index, (unsigned long long)state.tc,
                    (unsigned long long)state.tp, (unsigned long long)uint64_t(exact.tc),
                    (unsigned long long)uint64_t(exact.tp), (unsigned long long)state.at);
      IdealContext& ideal = lane == 0 ? ideal_vlan[i] : ideal_agg[i];
      uint64_t replay_position = lane == 0 ? vlan_position[i] : agg_position[i];
      uint64_t config = replay_op_cycle(frame_start, int(replay_position));
      harness.check(state.at >= config + kTwoMs, "%s %d read at cycle %llu, before 2 ms had passed",
                    lane == 0 ? "policer" : "aggregate", index, (unsigned long long)state.at);
      ideal.refill(state.at);
      double tc_error = std::fabs(std::ldexp(double(state.tc), -32) - ideal.tc);
      double tp_error = std::fabs(std::ldexp(double(state.tp), -32) - ideal.tp);
      double error = std::max(tc_error, tp_error);
      harness.check(error < 1.0,
                    "%s %d (%s %s) is %.6f bytes from the ideal bucket (Tc %.3f, ideal %.3f, "
                    "Tp %.3f, ideal %.3f)",
                    lane == 0 ? "policer" : "aggregate", index, rate_names[pair.rate],
                    pair.rate_is_committed == (lane == 0) ? "CIR" : "PIR", error,
                    std::ldexp(double(state.tc), -32), ideal.tc, std::ldexp(double(state.tp), -32),
                    ideal.tp);
      std::vector<double>& worst = lane == 0 ? worst_vlan : worst_agg;
      worst[size_t(pair.rate)] = std::max(worst[size_t(pair.rate)], error);
      worst_lane[lane] = std::max(worst_lane[lane], error);
    }
  }
  printf("rate        worst VLAN lane  worst aggregate lane (bytes from the ideal bucket)\n");
  for (int r = 0; r < rate_count; r++) {
    printf("%-10s  %.3e        %.3e\n", rate_names[r], worst_vlan[size_t(r)], worst_agg[size_t(r)]);
  }

  // COUNTERS
  drain(harness);
  check_counters(harness);
  Tally tally = tally_frames(harness, ids);
  check_undecided(harness, tally);
  std::vector<int> vids, aggregates;
  for (const Pair& pair : pairs) {
    vids.push_back(pair.vid);
    aggregates.push_back(pair.aggregate);
  }
  check_counter_rows(harness, ids, vids, aggregates);

  char note[200];
  snprintf(note, sizeof(note),
           "worst error %.3e bytes in the VLAN lane and %.3e bytes in the aggregate lane, "
           "%zu frames, %llu colors off the ideal",
           worst_lane[0], worst_lane[1], ids.size(), (unsigned long long)disagreements);
  return harness.finish("agg_accuracy", note);
}

// ENABLE AND DISABLE BY COMMIT
int test_agg_commit_enable(Harness& harness) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  std::mt19937& random = harness.random();
  const int terminal = 3;
  const int bypass_terminal = 4;  // its aggregate is never enabled
  OpenSetup setup;
  setup.vids = {300, 301, 302};
  setup.policers = 3;
  setup.queues = 2;
  setup.remark_dei = true;
  setup.terminals = 8;
  open_setup(harness, setup);
  harness.table_write(kTableVlan, 300, vlan_with_aggregate(0, 0, true));
  harness.table_write(kTableVlan, 301, vlan_with_aggregate(1, 1, true));
  harness.table_write(kTableVlan, 302, vlan_with_aggregate(2, 0, false));
  harness.table_write(kTablePolicerConfig, 0,
                      policer_row(bytes_per_cycle(0.75), bytes_per_cycle(1.5), 3000, 6000, false,
                                  false, true));
  harness.table_write(kTablePolicerConfig, 2,
                      policer_row(bytes_per_cycle(0.5), bytes_per_cycle(1.0), 3000, 6000, true,
                                  false, true));

  // APPLY PLAN
  // Every apply stages one row per port in port order, so port p's row is at replay position p.
  struct Step {
    uint64_t enabled;  // one bit per port
    double committed;
    bool fill;
  };
  const std::vector<Step> steps = {
      {0xF, 0.6, true},  {0xC, 0.6, false}, {0xF, 0.6, false}, {0x3, 0.6, false},
      {0xF, 1.2, false}, {0xF, 0.3, false}, {0xF, 0.3, true},  {0x0, 0.3, false},
      {0xF, 0.6, false}};
  auto stage = [&](const Step& step) {
    for (int p = 0; p < ports; p++) {
      harness.table_write(kTableAggregateConfig, uint32_t(aggregate_of(p, terminal)),
                          aggregate_row(bytes_per_cycle(step.committed),
                                        bytes_per_cycle(2 * step.committed), 4000, 8000, p % 2 == 0,
                                        (step.enabled >> p) & 1, step.fill));
    }
  };
  stage(steps[0]);
  harness.commit_and_wait();

  // TRAFFIC
  // Around each apply, port p sends frames whose ops fall just before and just after the
  // maintenance op that installs its aggregate row.
  uint64_t first_apply = next_frame_start(harness.cycle() + kCommitLead + 2000);
  std::vector<uint64_t> applies;
  for (size_t j = 1; j < steps.size(); j++) applies.push_back(first_apply + (j - 1) * kFrameCycles);
  uint64_t start = harness.cycle() + 8;
  uint64_t stop = applies.back() + kFrameCycles / 2;
  std::vector<std::vector<Planned>> plans(static_cast<size_t>(ports));
  for (int p = 0; p < ports; p++) {
    std::vector<Planned> targets;
    for (uint64_t apply : applies) {
      uint64_t op = replay_op_cycle(apply, p);
      uint64_t before = op - 2;
      while (before % 16 != uint64_t(4 * p + 2)) before--;
      uint64_t after = op + 2;
      while (after % 16 != uint64_t(4 * p + 2)) after++;
      for (uint64_t police : {before, after, after + 16}) {
        Planned planned;
        planned.end = police - 2 - 4;
        planned.spec = tagged(300 + int(random() % 2), 64, terminal);
        targets.push_back(planned);
      }
    }
    auto next_spec = [&]() {
      int vid = 300 + int(random() % 3);
      int source = random() % 5 == 0 ? bypass_terminal : terminal;
      return tagged(vid, 64 + random() % 1455, source);
    };
    plans[size_t(p)] = plan_port(random, start, stop, targets, 45, next_spec);
  }
  std::vector<uint64_t> ids = send_plans(harness, plans);

  for (size_t j = 1; j < steps.size(); j++) {
    uint64_t apply = applies[j - 1];
    stage(steps[j]);
    harness.run(apply - kCommitLead - std::min(harness.cycle(), apply - kCommitLead));
    harness.check(harness.commit() == 0, "COMMIT for the apply at %llu refused",
                  (unsigned long long)apply);
    wait_applied(harness);
    harness.check(harness.last_apply_frame_start() == apply, "apply at %llu, planned at %llu",
                  (unsigned long long)harness.last_apply_frame_start(), (unsigned long long)apply);
  }
  finish_traffic(harness);

  // STATE AND COUNTERS
  std::vector<int> aggregates;
  for (int p = 0; p < ports; p++) {
    aggregates.push_back(aggregate_of(p, terminal));
    aggregates.push_back(aggregate_of(p, bypass_terminal));
  }
  for (int i = 0; i < setup.policers; i++) check_policer_state(harness, i);
  for (int aggregate : aggregates) check_aggregate_state(harness, aggregate);
  check_counters(harness);
  Tally tally = tally_frames(harness, ids);
  check_undecided(harness, tally);
  check_counter_rows(harness, ids, setup.vids, aggregates);

  uint64_t took = 0;
  for (uint64_t id : ids) {
    const Frame* frame = harness.model().frame_by_id(id);
    if (frame != nullptr && frame->took_aggregate) took++;
  }
  char note[200];
  snprintf(note, sizeof(note), "%zu applies, %zu frames, %llu through an aggregate, ",
           steps.size() - 1, ids.size(), (unsigned long long)took);
  return harness.finish("agg_commit_enable", note + color_note(harness));
}

// RESET UNDER TRAFFIC
int test_agg_reset(Harness& harness) {
  int ports = harness.sizes().num_ports;
  std::mt19937& random = harness.random();
  const std::vector<int> vids = vid_range(50, 4);
  std::vector<int> aggregates;
  for (int p = 0; p < ports; p++) {
    for (int t = 0; t < 4; t++) aggregates.push_back(aggregate_of(p, t));
  }
  std::vector<uint64_t> ids;

  for (int round = 0; round < 3; round++) {
    harness.reset(5 + round);
    if (round > 0) {
      // An access in the first cycle after reset.
      auto read = harness.axil().post_read(kRegId);
      auto write = harness.axil().post_write(kRegTableIndex, uint32_t(aggregates.back()));
      harness.step();
      harness.check(read->accepted && read->read_cycle == 0,
                    "AR in cycle 0 after reset not accepted");
      harness.wait_until([&] { return read->done && write->done; }, 100, "the first access");
      harness.check(read->data == kIdValue && read->response == 0, "ID read after reset 0x%x",
                    read->data);
      harness.check(write->write_cycle == 0 && write->response == 0,
                    "write in cycle 0 after reset completed in %llu with bresp %u",
                    (unsigned long long)write->write_cycle, write->response);

      // A state read issued before init_done waits for the clear.
      uint64_t issued = harness.cycle();
      harness.check(harness.write(kRegTableCommand, uint32_t(kTableAggregateState)) == 0,
                    "aggregate state read before init_done refused");
      harness.wait_table_idle(12000);
      Row early;
      for (int i = 0; i < 4; i++) early.word[i] = harness.read(kRegTableData0 + 4 * uint32_t(i));
      harness.check(early.get(0, 112) == 0,
                    "aggregate %d state read from cycle %llu shows buckets 0x%08x%08x%08x%08x",
                    aggregates.back(), (unsigned long long)issued, early.word[3], early.word[2],
                    early.word[1], early.word[0]);
    }
    harness.wait_init_done();

    // RESET STATE
    uint64_t enabled = 0, rated = 0, filled = 0, flagged = 0;
    for (int a = 0; a < aggregate_count(harness); a++) {
      Row config = harness.table_read(kTableAggregateConfig, uint32_t(a));
      enabled += config.get(119, 1);
      rated += config.get(0, 118) != 0;
      Row state = harness.table_read(kTableAggregateState, uint32_t(a));
      filled += state.get(0, 112) != 0;
    }
    for (int vid = 0; vid < kNumVlans; vid++) {
      flagged += table_word(harness, kTableVlan, uint32_t(vid)) >> 31;
    }
    harness.check(enabled == 0 && rated == 0,
                  "round %d: %llu aggregates enabled and %llu with rates or sizes after reset",
                  round, (unsigned long long)enabled, (unsigned long long)rated);
    harness.check(filled == 0, "round %d: %llu aggregates with a bucket not empty after reset",
                  round, (unsigned long long)filled);
    harness.check(flagged == 0, "round %d: %llu VLAN rows with the aggregate bit set after reset",
                  round, (unsigned long long)flagged);
    check_counter_rows(harness, {}, {}, aggregates);

    // CONFIGURATION
    // Written here rather than by open_setup, whose wait for init_done ends at cycle 12,000.
    for (int p = 0; p < ports; p++) {
      for (int t = 0; t < 4; t++) {
        harness.table_write(kTableMembership, uint32_t(kTerminalsPerPort * p + t),
                            membership_row(0, 4095, vids.front(), 0));
      }
    }
    for (int q = 0; q < 2; q++) {
      harness.table_write(kTableQueueAdmission, uint32_t(q),
                          queue_admission_row(15, 15, kThresholdMax, kThresholdMax));
      harness.table_write(kTableQueueScheduling, uint32_t(q), scheduling_row(9600, 0));
      harness.table_write(kTableGroupAdmission, uint32_t(q),
                          group_admission_row(kThresholdMax, kThresholdMax));
    }
    harness.table_write(kTablePolicerConfig, 0,
                        policer_row(kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, false,
                                    false, true));
    for (size_t i = 0; i < vids.size(); i++) {
      harness.table_write(kTableVlan, uint32_t(vids[i]),
                          vlan_with_aggregate(0, int(i) % 2, i != 3));
    }
    for (int a : aggregates) {
      harness.table_write(kTableAggregateConfig, uint32_t(a),
                          aggregate_row(bytes_per_cycle(0.3), bytes_per_cycle(0.6), 2000, 4000,
                                        a % 2 == 0, true, true));
    }
    harness.commit_and_wait();
    harness.uplink().set_mode(ReadyMode::Random);

    ids.clear();
    for (int i = 0; i < 300; i++) {
      int port = int(random() % uint32_t(ports));
      int vid = vids[random() % vids.size()];
      FrameSpec spec = tagged(vid, 64 + random() % 1000, int(random() % 4));
      ids.push_back(send_frame(harness, port, spec, random() % 10));
    }
    if (round < 2) {
      harness.run(3000 + random() % 2000);
      if (round == 1) {
        // A staged aggregate row and an armed commit that the reset must drop.
        harness.table_write(kTableAggregateConfig, uint32_t(aggregates.front()),
                            aggregate_row(bytes_per_cycle(1.0), bytes_per_cycle(1.0), 100, 100,
                                          true, true, true));
        harness.check(harness.commit() == 0, "COMMIT before the reset refused");
      }
      harness.axil().post_write(kRegTableData0, random());
      harness.axil().post_read(kRegTableData0);
      harness.run(1);
    } else {
      finish_traffic(harness);
      check_policer_state(harness, 0);
      for (int a : aggregates) check_aggregate_state(harness, a);
      check_counters(harness);
      Tally tally = tally_frames(harness, ids);
      check_undecided(harness, tally);
      check_counter_rows(harness, ids, vids, aggregates);
    }
  }
  char note[120];
  snprintf(note, sizeof(note), "%zu frames after the last reset, ", ids.size());
  return harness.finish("agg_reset", note + color_note(harness));
}

}  // namespace

bool run_aggregate_target_test(const std::string& name, Harness& harness, int* status) {
  if (name == "agg_line_rate") {
    *status = test_agg_line_rate(harness, false);
  } else if (name == "agg_line_rate_many") {
    *status = test_agg_line_rate(harness, true);
  } else if (name == "agg_accuracy") {
    *status = test_agg_accuracy(harness);
  } else if (name == "agg_commit_enable") {
    *status = test_agg_commit_enable(harness);
  } else if (name == "agg_reset") {
    *status = test_agg_reset(harness);
  } else {
    return false;
  }
  return true;
}

}  // namespace ask
