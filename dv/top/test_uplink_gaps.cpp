#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "Vask_top.h"
#include "harness.h"
#include "stats_tests.h"
#include "stimulus.h"
#include "traffic.h"

namespace ask {

namespace {

constexpr double kPaceRate25g = 658436.0 / 65536.0;  // bytes per cycle
constexpr double kClockHz = 311.04e6;

// Cycles between frame starts when the pacer alone limits the uplink.
double line_rate_gap(uint32_t length) { return double(length + 20) / kPaceRate25g; }

double gbps(uint32_t length, double gap) {
  return double(length + 20) * 8.0 * kClockHz / gap / 1e9;
}

struct Start {
  uint64_t cycle;
  uint32_t length;
  uint64_t select_cycle;
};

// Records every first beat with the frame the model named for it.
class StartLog {
 public:
  explicit StartLog(Harness& harness) : harness_(harness) {
    harness.add_monitor([this](uint64_t cycle) { sample(cycle); });
  }

  void clear() { starts_.clear(); }
  const std::vector<Start>& starts() const { return starts_; }

 private:
  void sample(uint64_t cycle) {
    const UplinkMac& uplink = harness_.uplink();
    if (!uplink.in_frame() || uplink.first_beat_cycle() != cycle) return;
    const Frame* frame = uplink.current_frame();
    if (frame == nullptr) return;
    starts_.push_back({cycle, frame->length, frame->select_cycle});
  }

  Harness& harness_;
  std::vector<Start> starts_;
};

struct RateRow {
  uint64_t gaps = 0;
  uint64_t cycles = 0;
  double allowed = 0;
};

// A gap counts only when the next frame was selected in the cycle after the
// first beat, that is when the queue was backlogged and the pacer set the gap.
// Every run of such gaps may lose one cycle to the credit it starts with.
std::map<uint32_t, RateRow> measure(const std::vector<Start>& starts) {
  std::map<uint32_t, RateRow> rows;
  uint32_t run_length = 0;
  for (size_t i = 0; i + 1 < starts.size(); i++) {
    const Start& start = starts[i];
    const Start& next = starts[i + 1];
    bool backlogged = next.select_cycle == start.cycle + 1;
    if (!backlogged) {
      run_length = 0;
      continue;
    }
    RateRow& row = rows[start.length];
    if (start.length != run_length) row.allowed += 1.0;
    run_length = start.length;
    row.gaps++;
    row.cycles += next.cycle - start.cycle;
    row.allowed += line_rate_gap(start.length);
  }
  return rows;
}

// The pacer can hold the frame after a jumbo frame for 960 cycles, longer
// than drain waits for a quiet uplink, so wait until no frame leaves for 2,000.
void settle(Harness& harness) {
  uint64_t frames = ~uint64_t(0);
  while (frames != harness.uplink().frames_out() && harness.failures() < 100) {
    frames = harness.uplink().frames_out();
    drain(harness, 800000);
    harness.run(2000);
  }
}

void open_ports(Harness& harness, int vid, uint32_t max_length) {
  OpenSetup setup;
  setup.vids = {vid};
  open_setup(harness, setup);
  for (int p = 0; p < harness.sizes().num_ports; p++) {
    harness.write(port_base(p) + kPortMaxLength, max_length);
  }
}

}  // namespace

// GAP-FREE UPLINK AT LINE RATE
int test_uplink_gapless(Harness& harness) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  open_ports(harness, 70, 9600);
  harness.write(kRegUplink, 1);
  harness.commit_and_wait();
  harness.uplink().set_mode(ReadyMode::Always);
  StartLog log(harness);
  std::mt19937& random = harness.random();

  // Every length from 64 to 130 bytes, all ports back to back.
  const uint32_t shortest = 64;
  const uint32_t longest = 130;
  const int frames_per_length = 24;
  for (uint32_t length = shortest; length <= longest; length++) {
    for (int p = 0; p < ports; p++) {
      for (int i = 0; i < frames_per_length; i++) {
        send_frame(harness, p, tagged(70, length, int(random() % 4)));
      }
    }
  }
  harness.wait_until([&] { return harness.traffic_idle(); }, 400000, "the framers");
  drain(harness);
  std::map<uint32_t, RateRow> rows = measure(log.starts());

  printf("length  gaps  mean gap  line-rate gap  Gb/s\n");
  double lowest = 1e9;
  uint32_t lowest_length = 0;
  for (uint32_t length = shortest; length <= longest; length++) {
    auto found = rows.find(length);
    harness.check(found != rows.end() && found->second.gaps >= 20,
                  "%u-byte frames: only %llu backlogged gaps measured", length,
                  (unsigned long long)(found == rows.end() ? 0 : found->second.gaps));
    if (found == rows.end() || found->second.gaps == 0) continue;
    const RateRow& row = found->second;
    double mean = double(row.cycles) / double(row.gaps);
    double rate = gbps(length, mean);
    printf("%6u %5llu %9.3f %14.3f %5.2f\n", length, (unsigned long long)row.gaps, mean,
           line_rate_gap(length), rate);
    if (rate < lowest) {
      lowest = rate;
      lowest_length = length;
    }
    harness.check(double(row.cycles) <= row.allowed,
                  "%u-byte frames left %.3f cycles apart over %llu gaps, line rate is %.3f "
                  "(%.2f Gb/s)", length, mean, (unsigned long long)row.gaps, line_rate_gap(length),
                  rate);
  }

  // Jumbo frames mixed with short ones.
  log.clear();
  uint64_t jumbo = 0;
  for (int p = 0; p < ports; p++) {
    for (int i = 0; i < 120; i++) {
      uint32_t length = random() % 10 == 0 ? 9000 + random() % 601 : 64 + random() % 67;
      jumbo += length >= 9000 ? 1 : 0;
      send_frame(harness, p, tagged(70, length, int(random() % 4)));
    }
  }
  harness.wait_until([&] { return harness.traffic_idle(); }, 400000, "the framers");
  settle(harness);
  rows = measure(log.starts());
  uint64_t gaps = 0;
  uint64_t cycles = 0;
  double allowed = 0;
  double ideal = 0;
  for (const auto& [length, row] : rows) {
    gaps += row.gaps;
    cycles += row.cycles;
    allowed += row.allowed;
    ideal += double(row.gaps) * line_rate_gap(length);
  }
  double mix_share = cycles == 0 ? 0 : ideal / double(cycles);
  harness.check(gaps >= 300, "jumbo mix: only %llu backlogged gaps measured",
                (unsigned long long)gaps);
  harness.check(double(cycles) <= allowed,
                "jumbo mix: %llu cycles for %llu backlogged gaps, line rate allows %.1f",
                (unsigned long long)cycles, (unsigned long long)gaps, allowed);
  printf("jumbo mix: %llu gaps, %llu jumbo frames, %.4f of line rate\n", (unsigned long long)gaps,
         (unsigned long long)jumbo, mix_share);

  check_counters(harness);
  harness.check(harness.uplink().gap_cycles() == 0, "%llu uplink frames had tvalid gaps",
                (unsigned long long)harness.uplink().frames_with_gaps());
  char note[200];
  snprintf(note, sizeof(note),
           "lowest %.2f Gb/s at %u bytes, jumbo mix at %.4f of line rate, %llu gap cycles in "
           "%llu frames", lowest, lowest_length, mix_share,
           (unsigned long long)harness.uplink().gap_cycles(),
           (unsigned long long)harness.uplink().frames_with_gaps());
  return harness.finish("uplink_gapless", note);
}

// RECLAIM UNDER BAD FRAMES
int test_reclaim_stress(Harness& harness) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  open_ports(harness, 80, 9600);
  harness.table_write(kTableVlan, 81, vlan_row(0, 1, 1, 0, false, false));
  harness.table_write(kTableQueueAdmission, 1, queue_admission_row(0, 0, 0, 0));
  harness.table_write(kTableQueueScheduling, 1, scheduling_row(9600, 0));
  harness.commit_and_wait();
  std::mt19937& random = harness.random();
  uint64_t sent = 0;
  uint64_t bad = 0;
  uint64_t refused = 0;

  // One port sends 75-cell chains with FCS errors while the others send
  // minimum frames that admission refuses, then every port sends bad chains.
  for (int round = 0; round <= ports; round++) {
    for (int p = 0; p < ports; p++) {
      bool chains = round == ports || p == round;
      int count = chains ? (round == ports ? 16 : 4) : 600;
      for (int i = 0; i < count; i++) {
        uint32_t length = round == ports ? 256 + random() % 9345 : 9600;
        FrameSpec spec = tagged(chains ? 80 : 81, chains ? length : 64, int(random() % 4));
        spec.fcs_error = chains;
        send_frame(harness, p, spec);
        sent++;
        bad += chains ? 1 : 0;
        refused += chains ? 0 : 1;
      }
    }
    harness.wait_until([&] { return harness.traffic_idle(); }, 400000, "the framers");
  }
  settle(harness);
  check_counters(harness);
  uint32_t admit_drops = harness.read(kRegAdmitDrops);
  harness.check(admit_drops == refused, "ADMIT_DROPS %u after %llu refusals", admit_drops,
                (unsigned long long)refused);

  // Truncations: no reserve and a stalled uplink until the free lists run dry.
  harness.write(kRegReserveCells, 0);
  harness.commit_and_wait();
  harness.model().set_truncation_possible(true);
  harness.uplink().set_mode(ReadyMode::Stalled);
  uint64_t before_out = harness.uplink().frames_out();
  uint64_t sent_good = 0;
  uint64_t cells = 0;
  while (cells < uint64_t(harness.sizes().num_cells) * 3) {
    for (int p = 0; p < ports; p++) {
      bool fcs = random() % 3 == 0;
      uint32_t length = fcs ? 2000 + random() % 7600 : (random() % 2 ? 64 : 1000 + random() % 8600);
      FrameSpec spec = tagged(80, length, int(random() % 4));
      spec.fcs_error = fcs;
      send_frame(harness, p, spec);
      cells += (length + 127) / 128;
      sent_good += fcs ? 0 : 1;
      bad += fcs ? 1 : 0;
      sent++;
    }
  }
  harness.wait_until([&] { return harness.traffic_idle(); }, 600000, "the framers");
  harness.run(200);
  harness.uplink().set_mode(ReadyMode::Always);
  settle(harness);
  check_counters(harness);

  uint32_t truncated = 0;
  uint32_t fcs_drops = 0;
  for (int p = 0; p < ports; p++) {
    truncated += harness.read(port_base(p) + kPortTruncatedDrops);
    fcs_drops += harness.read(port_base(p) + kPortFcsDrops);
  }
  uint32_t admit_total = harness.read(kRegAdmitDrops);
  uint64_t out = harness.uplink().frames_out() - before_out;
  harness.check(out + truncated + (admit_total - admit_drops) == sent_good,
                "truncation phase: %llu out + %u truncated + %u refused != %llu good frames sent",
                (unsigned long long)out, truncated, admit_total - admit_drops,
                (unsigned long long)sent_good);
  harness.check(fcs_drops == bad, "FCS_DROPS total %u, %llu frames sent with FCS errors", fcs_drops,
                (unsigned long long)bad);
  harness.check(truncated > 0, "the free lists never ran dry, so nothing was truncated");
  char note[160];
  snprintf(note, sizeof(note), "%llu sent, %llu with FCS errors, %llu refused, %u truncated",
           (unsigned long long)sent, (unsigned long long)bad, (unsigned long long)refused,
           truncated);
  return harness.finish("reclaim_stress", note);
}

}  // namespace ask
