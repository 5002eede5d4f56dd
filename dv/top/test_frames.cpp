#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "Vask_top.h"
#include "harness.h"
#include "stimulus.h"
#include "tests.h"
#include "traffic.h"

namespace ask {

namespace {

constexpr uint64_t kBytesPerCycle = uint64_t(1) << 32;
constexpr uint64_t kCommitWindow = 3000;  // cycles before a frame start for a COMMIT

std::vector<int> vid_range(int first, int count) {
  std::vector<int> vids;
  for (int i = 0; i < count; i++) vids.push_back(first + i);
  return vids;
}

uint32_t frame_length(std::mt19937& random, uint32_t max_length) {
  switch (random() % 4) {
    case 0:
      return 64;
    case 1:
      return 64 + random() % 64;
    case 2:
      return 128 + random() % 512;
    default:
      return 64 + random() % (max_length - 63);
  }
}

TagFormat any_format(std::mt19937& random) {
  switch (random() % 6) {
    case 0:
      return TagFormat::Untagged;
    case 1:
      return TagFormat::Dot1adStagCtag;
    case 2:
      return TagFormat::Dot1adStagOnly;
    default:
      return TagFormat::Dot1q;
  }
}

}  // namespace

// LINE RATE
int test_line_rate(Harness& harness, bool one_context) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = one_context ? std::vector<int>{100} : vid_range(100, 64);
  setup.policers = one_context ? 1 : 64;
  setup.queues = 4;
  open_setup(harness, setup);
  for (int q = 0; q < setup.queues; q++) {
    harness.table_write(kTableQueueAdmission, uint32_t(q),
                        queue_admission_row(15, 15, 64 * 1024, 64 * 1024));
  }
  if (one_context) {
    // Rates near the offered load, so every color appears on the one context.
    harness.table_write(kTablePolicerConfig, 0,
                        policer_row(6 * kBytesPerCycle, 12 * kBytesPerCycle, 4096, 8192, true,
                                    false, true));
  }
  harness.commit_and_wait();

  const int frames_per_port = 2000;
  std::mt19937& random = harness.random();
  for (int p = 0; p < ports; p++) {
    for (int i = 0; i < frames_per_port; i++) {
      FrameSpec spec = tagged(setup.vids[random() % setup.vids.size()], 64, int(random() % 4));
      send_frame(harness, p, spec);
    }
  }
  uint64_t start = harness.cycle();
  harness.wait_until([&] { return harness.traffic_idle(); }, 200000, "the framers");
  uint64_t cycles = harness.cycle() - start;
  drain(harness);
  if (one_context) check_policer_state(harness, 0);
  check_counters(harness);

  const FrameCounters& counters = harness.model().counters();
  uint64_t sent = uint64_t(frames_per_port) * uint64_t(ports);
  uint32_t admit_drops = harness.read(kRegAdmitDrops);
  uint32_t red_drops = harness.read(kRegRedDrops);
  uint64_t decided = harness.uplink().frames_out() + admit_drops + red_drops;
  harness.check(counters.frames_decided == sent, "model decided %llu of %llu frames",
                (unsigned long long)counters.frames_decided, (unsigned long long)sent);
  harness.check(decided == sent, "frames out %llu + admission drops %u + red drops %u != %llu in",
                (unsigned long long)harness.uplink().frames_out(), admit_drops, red_drops,
                (unsigned long long)sent);
  std::string note = rate_note(harness, decided, cycles) + ", " +
                     std::to_string(sent > decided ? sent - decided : 0) + " lost of " +
                     std::to_string(sent) + ", " + color_note(harness);
  char spacing[80];
  snprintf(spacing, sizeof(spacing), ", uplink %.2f cycles per frame", harness.uplink().start_spacing());
  note += spacing;
  return harness.finish(one_context ? "line_rate_one_context" : "line_rate", note);
}

// POLICER REWRITE
int test_policer_rewrite(Harness& harness) {
  constexpr int kContext = 5;
  constexpr int kRewrites = 28;
  constexpr int kRewritesPerCommit = 4;
  constexpr int kRowsBetween = 48;  // rows for idle contexts between two rewrites of one apply
  constexpr int kBursts = 12;
  constexpr int kAnchorBurst = 6;

  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = {10};
  setup.policers = kContext + 1;
  setup.remark_dei = true;
  open_setup(harness, setup);
  harness.table_write(kTableVlan, 10, vlan_row(kContext, 0, 0, 0, true, false));

  std::mt19937& random = harness.random();
  struct Rates {
    uint64_t cir;
    uint64_t pir;
    uint64_t cbs;
    uint64_t pbs;
  };
  // Raising and lowering in turn, in bytes per cycle with 32 fractional bits.
  std::vector<Rates> steps = {
      {kBytesPerCycle / 2, 2 * kBytesPerCycle, 1500, 3000},
      {6 * kBytesPerCycle, 10 * kBytesPerCycle, 2000, 4000},
      {kBytesPerCycle / 10, kBytesPerCycle / 2, 200, 600},
      {16 * kBytesPerCycle, 16 * kBytesPerCycle, 9000, 9000},
      {kBytesPerCycle, kBytesPerCycle + 12345, 64, 128},
      {3 * kBytesPerCycle + 77, 7 * kBytesPerCycle, 5000, 20000},
      {0, kBytesPerCycle / 3, 0, 1000},
  };
  harness.table_write(kTablePolicerConfig, kContext,
                      policer_row(steps[0].cir, steps[0].pir, steps[0].cbs, steps[0].pbs, false,
                                  false, true));
  harness.commit_and_wait();

  std::vector<uint64_t> replays;
  harness.registers().add_row_listener(
      [&replays](int table, uint32_t index, const Row&, uint64_t write_cycle) {
        if (table == kTablePolicerConfig && index == kContext) replays.push_back(write_cycle);
      });
  Row idle_row =
      policer_row(kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, false, false, true);

  int timed_planned = 0;
  int timed_rewrites = 0;
  for (int round = 0; round < kRewrites; round += kRewritesPerCommit) {
    // STAGE
    // Rows for idle contexts space the rewrites of one apply by 784 cycles.
    int position = 0;
    std::vector<int> positions;
    int lead = int(random() % 4);
    for (int i = 0; i < lead; i++) {
      harness.table_write(kTablePolicerConfig, uint32_t(i), idle_row);
      position++;
    }
    for (int j = 0; j < kRewritesPerCommit; j++) {
      for (int i = 0; j > 0 && i < kRowsBetween; i++) {
        harness.table_write(kTablePolicerConfig, uint32_t(i % kContext), idle_row);
        position++;
      }
      int rewrite = round + j;
      const Rates& rates = steps[size_t(rewrite + 1) % steps.size()];
      bool red_drop = (rewrite / 3) % 2;
      bool color_aware = rewrite % 5 >= 3;
      bool fill = rewrite % 4 == 0;
      harness.table_write(kTablePolicerConfig, kContext,
                          policer_row(rates.cir, rates.pir, rates.cbs, rates.pbs, red_drop,
                                      color_aware, fill));
      positions.push_back(position++);
    }

    // COMMIT
    uint64_t to_frame_start = kFrameCycles - harness.cycle() % kFrameCycles;
    if (to_frame_start < 1000) harness.run(to_frame_start + 1);
    harness.check(harness.commit() == 0, "COMMIT of rewrites %d to %d refused", round,
                  round + kRewritesPerCommit - 1);
    uint64_t frame_start = harness.registers().armed_frame_start();
    size_t first_replay = replays.size();

    // TRAFFIC
    // Four frames end together, one per port, so the context sees consecutive
    // slots. In a timed rewrite the middle burst puts port 1's slot on the
    // maintenance op, so that the next frame op comes two cycles after it.
    FrameTimer timer(harness);
    std::vector<uint64_t> config_cycles;
    std::vector<std::vector<uint64_t>> ids(kRewritesPerCommit);
    for (int j = 0; j < kRewritesPerCommit; j++) {
      uint64_t write_cycle = frame_start - 1 + kPolicerRowCycles * uint64_t(positions[j]);
      uint64_t config = PolicerModel::config_cycle(write_cycle);
      config_cycles.push_back(config);
      bool timed = (round + j) % 2 == 1;
      timed_planned += timed;

      uint32_t lengths[kBursts];
      for (uint32_t& length : lengths) length = 64 + uint32_t(random() % 3) * 4;
      uint64_t ends[kBursts];
      ends[kAnchorBurst] = timed ? config - 4 - random() % 16 : config - 100 + random() % 200;
      for (int b = kAnchorBurst - 1; b >= 0; b--) {
        ends[b] = ends[b + 1] - (lengths[b + 1] + 3) / 4 - 20;
      }
      for (int b = kAnchorBurst + 1; b < kBursts; b++) {
        ends[b] = ends[b - 1] + 20 + (lengths[b] + 3) / 4;
      }
      for (int b = 0; b < kBursts; b++) {
        for (int p = 0; p < ports; p++) {
          FrameSpec spec = tagged(10, lengths[b], p);
          spec.dei = random() % 3 == 0;
          ids[j].push_back(timer.send_ending(p, spec, ends[b]));
        }
      }
    }
    harness.wait_until([&] { return harness.traffic_idle(); }, 60000, "the framers");
    wait_applied(harness);

    // TIMING
    harness.check(replays.size() == first_replay + kRewritesPerCommit,
                  "%zu rewrites of the context replayed, %d staged",
                  replays.size() - first_replay, kRewritesPerCommit);
    for (int j = 0; j < kRewritesPerCommit && first_replay + size_t(j) < replays.size(); j++) {
      uint64_t expected = frame_start - 1 + kPolicerRowCycles * uint64_t(positions[j]);
      harness.check(replays[first_replay + size_t(j)] == expected,
                    "rewrite %d replayed in cycle %llu, expected W_k = %llu", round + j,
                    (unsigned long long)replays[first_replay + size_t(j)],
                    (unsigned long long)expected);
      if ((round + j) % 2 == 0) continue;
      bool hit = false;
      for (uint64_t id : ids[j]) {
        Frame* frame = harness.model().frame_by_id(id);
        hit = hit || (frame != nullptr && frame->police_cycle == config_cycles[j] + 2);
      }
      timed_rewrites += hit;
    }
    harness.run(40);
    check_policer_state(harness, kContext);
  }
  drain(harness);
  check_policer_state(harness, kContext);
  check_counters(harness);

  const FrameCounters& counters = harness.model().counters();
  harness.check(counters.red > 0 && counters.colors[0] > 0 && counters.colors[1] > 0 &&
                    counters.colors[2] > 0,
                "the rewrite test did not see every color and a red drop");
  harness.check(timed_rewrites == timed_planned,
                "only %d of %d timed rewrites landed right before a frame op", timed_rewrites,
                timed_planned);
  return harness.finish("policer_rewrite",
                        color_note(harness) + ", " + std::to_string(timed_rewrites) + " timed rewrites");
}

// TAGS, MEMBERSHIP AND LENGTHS
int test_tags(Harness& harness) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = vid_range(10, 11);
  setup.policers = 3;
  setup.queues = 3;
  open_setup(harness, setup);
  std::mt19937& random = harness.random();

  // Terminal 0 owns 10 to 20 and 100, terminal 1 only its default 300, terminal 2 nothing.
  for (int p = 0; p < ports; p++) {
    Row row = membership_row(10, 20, 15, 5);
    row.set(12, 12, 100).set(60, 12, 100);
    row.set(24, 12, 40).set(72, 12, 30);
    harness.table_write(kTableMembership, uint32_t(kTerminalsPerPort * p + 0), row);
    harness.table_write(kTableMembership, uint32_t(kTerminalsPerPort * p + 1),
                        membership_row(300, 300, 300, 2));
    harness.table_write(kTableMembership, uint32_t(kTerminalsPerPort * p + 2),
                        membership_row(50, 40, 45, 1));
  }
  harness.table_write(kTableVlan, 100, vlan_row(1, 1, 1, 6, true, true));
  harness.table_write(kTableVlan, 300, vlan_row(2, 2, 2, 3, false, true));
  harness.table_write(kTableVlan, 13, Row());
  harness.table_write(kTableVlan, 14, vlan_row(0, 0, 0, 7, false, true));
  for (int q = 0; q < 3; q++) harness.table_write(kTableQueueScheduling, uint32_t(q), scheduling_row(9600, q));
  if (ports > 1) harness.write(port_base(1) + kPortMaxLength, 9600);
  harness.commit_and_wait();

  std::vector<int> vids = {10, 13, 14, 15, 20, 21, 35, 100, 300, 4095, 0};
  for (int i = 0; i < 500; i++) {
    int port = int(random() % uint32_t(ports));
    FrameSpec spec;
    spec.format = any_format(random);
    spec.vid = vids[random() % vids.size()];
    spec.pcp = int(random() % 8);
    spec.dei = random() % 2;
    spec.terminal = int(random() % 3);
    uint32_t max_length = port == 1 ? 9600 : 1522;
    switch (random() % 8) {
      case 0:
        spec.length = max_length + 1 + random() % 8;
        break;
      case 1:
        spec.length = max_length - random() % 4;
        break;
      case 2:
        spec.length = port == 1 ? 9000 + random() % 600 : 1500 + random() % 22;
        break;
      default:
        spec.length = 64 + random() % 200;
    }
    send_frame(harness, port, spec, random() % 40);
  }
  // A first TPID the parser does not know leaves the frame untagged.
  FrameSpec other = tagged(10, 80, 0);
  other.id = next_frame_id();
  std::vector<uint8_t> bytes = build_frame(other, random);
  bytes[12] = 0x91;
  bytes[13] = 0x00;
  harness.framer(0).send(frame_item(other, bytes, 10));

  harness.wait_until([&] { return harness.traffic_idle(); }, 400000, "the framers");
  drain(harness);
  check_counters(harness);
  const FrameCounters& counters = harness.model().counters();
  uint32_t member = 0;
  uint32_t oversize = 0;
  for (const PortCounters& port : counters.port) {
    member += port.member;
    oversize += port.oversize;
  }
  char note[160];
  snprintf(note, sizeof(note), "%llu frames out, %u not members, %u invalid VLAN, %u oversize",
           (unsigned long long)harness.uplink().frames_out(), member, counters.vlan_invalid,
           oversize);
  return harness.finish("tags", note);
}

// ERRORS
int test_errors(Harness& harness) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = vid_range(20, 4);
  setup.queues = 2;
  open_setup(harness, setup);
  harness.commit_and_wait();
  std::mt19937& random = harness.random();

  for (int round = 0; round < 30; round++) {
    for (int p = 0; p < ports; p++) {
      // Runt flood beside good frames.
      for (int i = 0; i < 6; i++) {
        FrameSpec runt = tagged(20, 1 + random() % 63, 0);
        runt.fcs_error = random() % 2;
        send_frame(harness, p, runt);
      }
      send_frame(harness, p, tagged(20 + int(random() % 4), 64 + random() % 64, 1));

      // A frame found bad after its first cells were written.
      FrameSpec bad = tagged(21, 400 + random() % 1000, 0);
      bad.fcs_error = true;
      send_frame(harness, p, bad, random() % 8);
      send_frame(harness, p, tagged(22, 64, 0));

      // Oversize, then a start word inside an open frame, then stray words.
      FrameSpec oversize = tagged(23, 1523 + random() % 400, 0);
      oversize.fcs_error = random() % 2;
      send_frame(harness, p, oversize, random() % 8);
      FrameSpec cut = tagged(20, 200, 0);
      cut.id = next_frame_id();
      FramerItem open_frame = frame_item(cut, build_frame(cut, random), 2);
      open_frame.words.resize(10 + random() % 30);
      harness.framer(p).send(open_frame);
      send_frame(harness, p, tagged(20, 96, 2));
      harness.framer(p).send(stray_words(1 + int(random() % 3), random));
      send_frame(harness, p, tagged(21, 64 + random() % 500, 3), random() % 20);
    }
    harness.wait_until([&] { return harness.traffic_idle(); }, 100000, "the framers");

    // A disabled port ignores every word.
    if (round == 10 && ports > 1) {
      harness.write(port_base(ports - 1) + kPortCtrl, 0);
      harness.commit_and_wait();
    }
    if (round == 14 && ports > 1) {
      harness.run(40);
      harness.write(port_base(ports - 1) + kPortCtrl, 1);
      harness.commit_and_wait();
    }
  }

  // Runt flood on every port with a good frame every twenty
  for (int p = 0; p < ports; p++) {
    for (int i = 0; i < 1200; i++) {
      if (i % 20 == 19) {
        send_frame(harness, p, tagged(20 + int(random() % 4), 64 + random() % 200, 1));
      } else {
        send_frame(harness, p, tagged(20, 1 + random() % 63, 0));
      }
    }
  }
  harness.wait_until([&] { return harness.traffic_idle(); }, 100000, "the runt flood");
  drain(harness);
  check_counters(harness);
  char note[120];
  snprintf(note, sizeof(note), "%llu frames out", (unsigned long long)harness.uplink().frames_out());
  return harness.finish("errors", note);
}

// BUFFER EXHAUSTION
int test_truncation(Harness& harness) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = vid_range(30, 4);
  setup.queues = 4;
  open_setup(harness, setup);
  harness.write(kRegReserveCells, 0);
  harness.commit_and_wait();
  harness.model().set_truncation_possible(true);
  harness.uplink().set_mode(ReadyMode::Stalled);
  std::mt19937& random = harness.random();

  uint64_t cells = 0;
  uint64_t sent = 0;
  while (cells < uint64_t(harness.sizes().num_cells) * 5 / 4) {
    for (int p = 0; p < ports; p++) {
      uint32_t length = random() % 4 == 0 ? 64 : 1000 + random() % 522;
      send_frame(harness, p, tagged(30 + int(random() % 4), length, 0), random() % 4);
      cells += (length + 127) / 128;
      sent++;
    }
  }
  harness.wait_until([&] { return harness.traffic_idle(); }, 400000, "the framers");
  harness.run(200);
  harness.uplink().set_mode(ReadyMode::Random);
  harness.uplink().set_ready_percent(80);
  drain(harness);

  // Traffic after the buffer emptied must pass whole.
  for (int p = 0; p < ports; p++) {
    for (int i = 0; i < 20; i++) {
      send_frame(harness, p, tagged(30 + i % 4, 64 + random() % 400, 0), random() % 30);
      sent++;
    }
  }
  harness.wait_until([&] { return harness.traffic_idle(); }, 100000, "the framers");
  drain(harness);
  check_counters(harness);

  uint32_t truncated = 0;
  for (int p = 0; p < ports; p++) truncated += harness.read(port_base(p) + kPortTruncatedDrops);
  uint32_t admit_drops = harness.read(kRegAdmitDrops);
  uint64_t out = harness.uplink().frames_out();
  harness.check(out + truncated + admit_drops == sent,
                "frames out %llu + truncated %u + admission drops %u != %llu sent",
                (unsigned long long)out, truncated, admit_drops, (unsigned long long)sent);
  harness.check(truncated > 0, "the buffer never ran dry, so nothing was truncated");
  char note[120];
  snprintf(note, sizeof(note), "%llu sent, %llu out, %u truncated, %u refused",
           (unsigned long long)sent, (unsigned long long)out, truncated, admit_drops);
  return harness.finish("truncation", note);
}

// UPLINK ORDER AND RE-MARKING
int test_uplink(Harness& harness) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = vid_range(40, 8);
  setup.policers = 8;
  setup.queues = 8;
  open_setup(harness, setup);
  std::mt19937& random = harness.random();

  // Levels 7, 5, two DRR pairs at 2 and a queue at 0.
  struct Queue {
    uint32_t quantum;
    int level;
  };
  Queue queues[8] = {{1600, 7}, {2000, 5}, {1600, 2}, {4800, 2}, {9600, 2},
                     {1600, 0}, {3200, 0}, {1522, 2}};
  for (int q = 0; q < 8; q++) {
    harness.table_write(kTableQueueScheduling, uint32_t(q), scheduling_row(queues[q].quantum, queues[q].level));
    harness.table_write(kTableVlan, uint32_t(40 + q),
                        vlan_row(q, q, q, q, q % 2 == 0, q % 3 == 0));
  }
  // Color-aware policers with small buckets give yellow and re-marked red frames.
  for (int i = 0; i < 8; i += 2) {
    harness.table_write(kTablePolicerConfig, uint32_t(i),
                        policer_row(kBytesPerCycle, 3 * kBytesPerCycle, 3000, 6000, false, true, true));
  }
  harness.write(kRegUplink, 1);
  harness.commit_and_wait();
  harness.uplink().set_mode(ReadyMode::Random);
  harness.uplink().set_ready_percent(60);
  harness.axil().set_random_ready(true);

  for (int phase = 0; phase < 2; phase++) {
    if (phase == 1) {
      harness.write(kRegUplink, 0);
      harness.commit_and_wait();
    }
    harness.uplink().set_rate_25g(phase == 0);
    harness.uplink().set_mode(phase == 0 ? ReadyMode::Random : ReadyMode::LineRate);
    for (int i = 0; i < 700; i++) {
      int port = int(random() % uint32_t(ports));
      FrameSpec spec = tagged(40 + int(random() % 8), frame_length(random, 1522), port);
      spec.format = random() % 5 == 0 ? TagFormat::Dot1adStagCtag : TagFormat::Dot1q;
      spec.pcp = int(random() % 8);
      spec.dei = random() % 4 == 0;
      send_frame(harness, port, spec, random() % 6);
    }
    harness.wait_until([&] { return harness.traffic_idle(); }, 400000, "the framers");
    drain(harness);
  }

  // New levels, quanta and thresholds written while every queue in use is
  // backlogged behind a stalled uplink, so they apply from each queue's next join.
  harness.write(kRegUplink, 1);
  harness.commit_and_wait();
  harness.uplink().set_rate_25g(true);
  harness.uplink().set_mode(ReadyMode::Stalled);
  auto burst = [&](int count) {
    for (int i = 0; i < count; i++) {
      int port = int(random() % uint32_t(ports));
      send_frame(harness, port, tagged(40 + int(random() % 8), 64 + random() % 600, port),
                 random() % 4);
    }
    harness.wait_until([&] { return harness.traffic_idle(); }, 100000, "the framers");
    harness.run(60);
  };
  burst(200);
  for (int q = 0; q < 8; q++) {
    harness.table_write(kTableQueueScheduling, uint32_t(q),
                        scheduling_row(1522 + 700 * uint32_t(q), 7 - queues[q].level));
    harness.table_write(kTableQueueAdmission, uint32_t(q),
                        queue_admission_row(15, 15, 20000 + 4000 * uint32_t(q), 6000));
  }
  harness.run(20);
  burst(500);
  harness.uplink().set_mode(ReadyMode::Random);
  drain(harness);
  burst(300);
  drain(harness);

  check_counters(harness);
  return harness.finish("uplink", color_note(harness));
}

// UPLINK RATE
int test_uplink_rate(Harness& harness) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = {90};
  open_setup(harness, setup);
  harness.commit_and_wait();

  // Minimum frames from every port keep one queue backlogged, so the pacer alone sets the spacing.
  struct Phase {
    bool fast;
    double spacing;
    int frames;
  };
  Phase phases[] = {{true, 84.0 / (658436.0 / 65536.0), 1600}, {false, 84.0 / (263374.0 / 65536.0), 600}};
  std::string note;
  for (const Phase& phase : phases) {
    if (harness.registers().value(kRegUplink) != uint32_t(phase.fast)) {
      harness.write(kRegUplink, phase.fast ? 1 : 0);
      harness.commit_and_wait();
    }
    harness.uplink().clear_spacing();
    for (int i = 0; i < phase.frames; i++) send_frame(harness, i % ports, tagged(90, 64, 0));
    harness.wait_until([&] { return harness.traffic_idle(); }, 200000, "the framers");
    drain(harness);
    double seen = harness.uplink().start_spacing();
    harness.check(seen <= phase.spacing + 0.05,
                  "64-byte frames left %.2f cycles apart at %s, expected %.2f", seen,
                  phase.fast ? "25 Gb/s" : "10 Gb/s", phase.spacing);
    char text[80];
    snprintf(text, sizeof(text), "%s%.2f cycles per frame at %s", note.empty() ? "" : ", ", seen,
             phase.fast ? "25 Gb/s" : "10 Gb/s");
    note += text;
  }
  check_counters(harness);
  return harness.finish("uplink_rate", note);
}

// RESET UNDER TRAFFIC
int test_reset(Harness& harness) {
  int ports = harness.sizes().num_ports;
  std::mt19937& random = harness.random();
  OpenSetup setup;
  setup.vids = vid_range(50, 4);
  setup.queues = 2;

  for (int round = 0; round < 3; round++) {
    harness.reset(5 + round);
    if (round > 0) {
      // A frame and an access in the very first cycle after reset.
      FrameSpec early;
      early.format = TagFormat::Untagged;
      early.length = 64;
      send_frame(harness, 0, early);
      auto read = harness.axil().post_read(kRegId);
      auto write = harness.axil().post_write(kRegIrqEnable, 0x10000);
      harness.step();
      harness.check(read->accepted && read->read_cycle == 0, "AR in cycle 0 after reset not accepted");
      harness.wait_until([&] { return read->done && write->done; }, 100, "first access");
      harness.check(read->data == kIdValue && read->response == 0, "ID read after reset 0x%x",
                    read->data);
      harness.check(write->write_cycle == 0 && write->response == 0,
                    "write in cycle 0 after reset completed in %llu with bresp %u",
                    (unsigned long long)write->write_cycle, write->response);
      harness.wait_until([&] { return harness.traffic_idle(); }, 200, "the early frame");
      harness.run(40);
      harness.check(harness.read(kRegVlanInvalidDrops) == 1,
                    "frame in cycle 0 after reset was not dropped as invalid VLAN");
      harness.write(kRegIrqEnable, 0);

      // Cells, counters and queue depths start over after the reset.
      harness.wait_init_done();
      harness.check(harness.read(kRegFreeCells) == uint32_t(harness.sizes().num_cells),
                    "FREE_CELLS not full after a reset in mid-traffic");
      for (int p = 0; p < ports; p++) {
        for (uint32_t offset = kPortRuntDrops; offset <= kPortTruncatedDrops; offset += 4) {
          harness.check(harness.read(port_base(p) + offset) == 0,
                        "port %d counter 0x%02x not zero after reset", p, offset);
        }
      }
      for (int q = 0; q < 2; q++) {
        harness.check(harness.table_read(kTableQueueDepth, uint32_t(q)) == Row(),
                      "queue %d depth not zero after reset", q);
      }
      uint32_t reserve = harness.read(kRegReserveCells);
      harness.check(reserve == 768, "RESERVE_CELLS %u after reset, expected its reset value 768",
                    reserve);
      uint32_t status = harness.read(kRegCommitStatus);
      harness.check(status == 0, "COMMIT_STATUS 0x%08x after reset", status);
    }
    open_setup(harness, setup);
    uint32_t staged = harness.read(kRegCommitStatus);
    harness.check(staged == uint32_t(setup.policers) << kCommitRowsShift,
                  "COMMIT_STATUS 0x%08x after staging %d rows in round %d", staged, setup.policers,
                  round);
    harness.commit_and_wait();
    harness.uplink().set_mode(ReadyMode::Random);
    for (int i = 0; i < 300; i++) {
      int port = int(random() % uint32_t(ports));
      send_frame(harness, port, tagged(50 + int(random() % 4), frame_length(random, 1522), 0),
                 random() % 10);
    }
    if (round < 2) {
      // Reset lands mid-frame, with writes and reads in flight.
      harness.run(3000 + random() % 2000);
      if (round == 1) {
        // A shadow, a staged row and an armed commit that the reset must drop.
        harness.write(kRegReserveCells, uint32_t(harness.sizes().num_cells) - 1);
        harness.table_write(kTablePolicerConfig, 0, policer_row(0, 0, 0, 0, true, false, true));
        harness.check(harness.commit() == 0, "COMMIT before the reset refused");
      }
      harness.axil().post_write(kRegTableData0, random());
      harness.axil().post_read(kRegTableData0);
      harness.run(1);
    } else {
      harness.wait_until([&] { return harness.traffic_idle(); }, 200000, "the framers");
      drain(harness);
      check_counters(harness);
    }
  }
  char note[120];
  snprintf(note, sizeof(note), "%llu frames out after the last reset",
           (unsigned long long)harness.uplink().frames_out());
  return harness.finish("reset", note);
}

// RANDOM
int test_random(Harness& harness, int variant) {
  harness.reset();
  int ports = harness.sizes().num_ports;
  std::mt19937& random = harness.random();
  bool config_traffic = variant >= 1;
  int frames = variant == 2 ? 300 : 2500;

  OpenSetup setup;
  setup.vids = vid_range(60, 16);
  setup.policers = 8;
  setup.queues = 8;
  open_setup(harness, setup);
  for (int q = 0; q < 8; q++) {
    harness.table_write(kTableQueueScheduling, uint32_t(q),
                        scheduling_row(1522 + random() % 6000, int(random() % 4)));
    harness.table_write(kTableQueueAdmission, uint32_t(q),
                        queue_admission_row(int(3 + random() % 4), int(1 + random() % 4),
                                            12000 + random() % 40000, 4000 + random() % 12000));
  }
  for (int g = 0; g < 8; g++) {
    harness.table_write(kTableGroupAdmission, uint32_t(g),
                        group_admission_row(30000 + random() % 60000, 8000 + random() % 20000));
  }
  auto random_policer = [&](int index) {
    uint64_t cir = (uint64_t(random()) << 2) % (kBytesPerCycle / 2);
    uint64_t pir = cir + (uint64_t(random()) << 2) % kBytesPerCycle;
    harness.table_write(kTablePolicerConfig, uint32_t(index),
                        policer_row(cir, pir, 64 + random() % 8000, 2000 + random() % 20000,
                                    random() % 3 == 0, random() % 2, random() % 2));
  };
  auto random_vlan = [&](int vid) {
    harness.table_write(kTableVlan, uint32_t(vid),
                        vlan_row(int(random() % 8), int(random() % 8), int(random() % 8),
                                 int(random() % 8), random() % 2, random() % 2));
  };
  for (int i = 0; i < 8; i++) random_policer(i);
  for (int vid = 60; vid < 76; vid++) random_vlan(vid);
  harness.write(kRegUplink, random() % 2);
  harness.commit_and_wait();

  // Uneven arrivals: one port back to back, one slow, one at the low rate.
  harness.uplink().set_mode(ReadyMode::Random);
  harness.uplink().set_ready_percent(20 + int(random() % 40));
  if (ports > 2) harness.framer(2).set_rate_low(true);
  for (int i = 0; i < frames; i++) {
    int port = int(random() % uint32_t(ports));
    FrameSpec spec;
    spec.format = any_format(random);
    spec.vid = 60 + int(random() % 18);
    spec.pcp = int(random() % 8);
    spec.dei = random() % 3 == 0;
    spec.terminal = int(random() % 4);
    spec.length = frame_length(random, 1522);
    uint32_t idle = port == 0 ? 0 : port == 1 ? random() % 400 : random() % 30;
    send_frame(harness, port, spec, idle);
  }

  std::vector<uint32_t> reports(size_t(ports), 0);
  int policer_rows = 0;
  int vlan_rows = 0;
  int commits = 0;
  while (!harness.traffic_idle()) {
    // Queue reports for disabled IDs land between frame words and are only counted.
    for (int i = 0; i < 3; i++) {
      int port = int(random() % uint32_t(ports));
      FramerWord report;
      report.kind = 1;
      report.alloc = int(random() % uint32_t(harness.sizes().allocs_per_port));
      report.terminal = int(random() % 128);
      report.frame_tag = int((harness.cycle() / kFrameCycles) % 4);
      report.data = random() % 5000;
      harness.framer(port).send_side_word(report);
      reports[size_t(port)]++;
    }
    FramerWord delimiter;
    delimiter.kind = 2;
    delimiter.frame_tag = int((harness.cycle() / kFrameCycles) % 4);
    delimiter.data = random() % 9720;
    harness.framer(int(random() % uint32_t(ports))).send_side_word(delimiter);
    harness.run(500 + random() % 1500);
    if (config_traffic) {
      // Policer rows gather in the queue and are committed late in a frame, which
      // keeps short the pending window that refuses the VLAN writes.
      wait_applied(harness);
      if (random() % 2) {
        random_policer(int(random() % 8));
        policer_rows++;
      } else {
        random_vlan(60 + int(random() % 16));
        vlan_rows++;
      }
      if (harness.registers().staged_rows() > 0 &&
          harness.cycle() % kFrameCycles > kFrameCycles - kCommitWindow) {
        harness.check(harness.commit() == 0, "COMMIT of policer rows refused");
        commits++;
      }
    }
  }
  drain(harness);
  check_counters(harness);
  for (int p = 0; p < ports; p++) {
    uint32_t seen = harness.read(port_base(p) + kPortReportsIgnored);
    harness.check(seen == reports[size_t(p)], "port %d REPORTS_IGNORED expected %u, seen %u", p,
                  reports[size_t(p)], seen);
  }
  const char* names[] = {"random", "random_config", "random_short"};
  std::string note = color_note(harness);
  if (config_traffic) {
    note += ", " + std::to_string(policer_rows) + " policer rows in " + std::to_string(commits) +
            " commits, " + std::to_string(vlan_rows) + " VLAN rows";
  }
  return harness.finish(names[variant], note);
}

}  // namespace ask
