#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "review_tests.h"
#include "stimulus.h"
#include "traffic.h"

namespace ask {

namespace {

constexpr uint32_t kWordsPerMinimumFrame = 16;
constexpr uint32_t kReserveAtReset = 768;

std::vector<int> vid_range(int first, int count) {
  std::vector<int> vids;
  for (int i = 0; i < count; i++) vids.push_back(first + i);
  return vids;
}

bool uplink_quiet(Harness& harness) {
  return harness.traffic_idle() && harness.model().frames_waiting() == 0 &&
         !harness.uplink().in_frame() && !harness.top_valid();
}

// A shorter drain than the shared one, for tests that settle between many small rounds.
bool settle(Harness& harness, uint64_t quiet_cycles = 24, uint64_t limit = 20000) {
  uint64_t quiet = 0;
  for (uint64_t i = 0; i < limit; i++) {
    quiet = uplink_quiet(harness) ? quiet + 1 : 0;
    if (quiet >= quiet_cycles) return true;
    harness.step();
  }
  harness.fail(harness.cycle(), "traffic did not settle in %llu cycles", (unsigned long long)limit);
  return false;
}

void check_admit_drops(Harness& harness, const char* when) {
  uint32_t seen = harness.read(kRegAdmitDrops);
  uint32_t expected = harness.model().counters().admit;
  harness.check(seen == expected, "ADMIT_DROPS %s expected %u, seen %u", when, expected, seen);
}

}  // namespace

// YELLOW FLOOD
// With aggregates set, every frame also passes an open aggregate of its terminal, which
// leaves every colour as it was.
int yellow_flood(Harness& harness, bool aggregates) {
  constexpr int kYellowVid = 200;
  constexpr int kYellowQueues = 8;
  constexpr int kGreenQueue = 8;
  constexpr uint32_t kStaticThreshold = 128 * 1024;
  constexpr int kFloodFrames = 2100;  // per port, yellow only
  constexpr int kGreenFrames = 800;   // per port, every fourth green

  harness.set_watchdog(370000);
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = vid_range(kYellowVid, kYellowQueues + 1);
  setup.policers = kYellowQueues + 1;
  setup.queues = kYellowQueues + 1;
  setup.remark_dei = true;
  open_setup(harness, setup);

  // Yellow alpha 3 gives a limit of half the free bytes
  for (int q = 0; q <= kGreenQueue; q++) {
    harness.table_write(kTableQueueAdmission, uint32_t(q),
                        queue_admission_row(4, 3, kStaticThreshold, kStaticThreshold));
  }
  harness.table_write(kTableQueueScheduling, kGreenQueue, scheduling_row(9600, 7));

  // Yellow from an empty committed bucket, or from DEI on a color-aware policer
  for (int i = 0; i < kYellowQueues; i++) {
    bool aware = i >= kYellowQueues / 2;
    Row row = aware ? policer_row(kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, false,
                                  true, true)
                    : policer_row(0, kRateUnlimited, 0, kBurstMax, false, false, true);
    harness.table_write(kTablePolicerConfig, uint32_t(i), row);
  }
  if (aggregates) {
    for (int i = 0; i <= kGreenQueue; i++) {
      Row row = vlan_row(i, i, i, i % 8, true, false);
      harness.table_write(kTableVlan, uint32_t(kYellowVid + i), row.set(31, 1, 1));
    }
    for (int p = 0; p < ports; p++) {
      harness.table_write(kTableAggregateConfig, uint32_t(kTerminalsPerPort * p + p),
                          policer_row(kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, true,
                                      true, true));
    }
  }
  harness.commit_and_wait();
  uint32_t reserve = harness.read(kRegReserveCells);
  harness.check(reserve == kReserveAtReset, "RESERVE_CELLS expected its reset value %u, seen %u",
                kReserveAtReset, reserve);

  std::mt19937& random = harness.random();
  std::vector<uint64_t> green_ids;
  for (int p = 0; p < ports; p++) {
    for (int i = 0; i < kFloodFrames + kGreenFrames; i++) {
      bool green = i >= kFloodFrames && i % 4 == 3;
      int queue = green ? kGreenQueue : int(random() % kYellowQueues);
      FrameSpec spec = tagged(kYellowVid + queue, 64, p);
      spec.pcp = int(random() % 8);
      spec.dei = !green && queue >= kYellowQueues / 2;
      uint64_t id = send_frame(harness, p, spec);
      if (green) green_ids.push_back(id);
    }
  }

  auto peak_cells = std::make_shared<uint64_t>(0);
  harness.add_monitor([&harness, peak_cells](uint64_t) {
    *peak_cells = std::max(*peak_cells, harness.model().admission().cells());
  });

  // Slow uplink while the yellow queues fill, full rate beside the green frames
  harness.uplink().set_mode(ReadyMode::Random);
  harness.uplink().set_ready_percent(15);
  uint64_t green_start = harness.cycle() + uint64_t(kFloodFrames) * kWordsPerMinimumFrame;
  uint32_t lowest = uint32_t(harness.sizes().num_cells);
  uint64_t polls = 0;
  while (!harness.traffic_idle()) {
    if (harness.cycle() >= green_start) harness.uplink().set_mode(ReadyMode::Always);
    uint32_t free_cells = harness.read(kRegFreeCells);
    harness.check(free_cells >= reserve, "FREE_CELLS %u below RESERVE_CELLS %u during the flood",
                  free_cells, reserve);
    lowest = std::min(lowest, free_cells);
    polls++;
  }
  harness.uplink().set_mode(ReadyMode::Always);
  drain(harness);
  check_counters(harness);

  // Every green frame for the empty queue was admitted and left
  uint64_t green_out = 0;
  for (uint64_t id : green_ids) {
    Frame* frame = harness.model().frame_by_id(id);
    bool out = frame != nullptr && frame->verdict == Verdict::Admitted &&
               frame->first_beat_cycle != 0;
    harness.check(out, "green frame %llu for the empty queue was %s", (unsigned long long)id,
                  frame == nullptr ? "never seen" : verdict_name(frame->verdict));
    green_out += out;
  }

  // The flood must reach the yellow limit and stop short of the admission cell limit
  const FrameCounters& counters = harness.model().counters();
  uint64_t cell_limit = uint64_t(harness.sizes().num_cells) - reserve;
  harness.check(counters.admit > 0,
                "no yellow frame was refused, so the flood never reached its limit");
  harness.check(*peak_cells < cell_limit,
                "admitted cells reached %llu of the %llu admission allows",
                (unsigned long long)*peak_cells, (unsigned long long)cell_limit);

  char note[240];
  snprintf(note, sizeof(note),
           "%s, peak %llu admitted cells, lowest FREE_CELLS %u in %llu polls, "
           "%llu of %zu green out",
           color_note(harness).c_str(), (unsigned long long)*peak_cells, lowest,
           (unsigned long long)polls, (unsigned long long)green_out, green_ids.size());
  return harness.finish(aggregates ? "agg_yellow_flood" : "yellow_flood", note);
}

int test_yellow_flood(Harness& harness) { return yellow_flood(harness, false); }
int test_agg_yellow_flood(Harness& harness) { return yellow_flood(harness, true); }

// HEAD MEETS ADMIT
int test_head_meets_admit(Harness& harness) {
  constexpr int kVid = 300;
  constexpr int kOffsets = 6;  // A - U from 4 down to -1
  constexpr int kTrialsPerOffset = 6;
  constexpr uint32_t kQueueThreshold = 1600;
  constexpr uint32_t kCellRoom = 14;

  harness.set_watchdog(240000);
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = {kVid};
  open_setup(harness, setup);
  harness.commit_and_wait();
  std::mt19937& random = harness.random();

  int seen[kOffsets] = {};
  int admitted[kOffsets] = {};
  int contested[kOffsets] = {};  // the pair does not fit beside the head's depth or cells

  // Phase 0 is bound by the queue threshold, phase 1 by the cells left above the reserve.
  for (int phase = 0; phase < 2; phase++) {
    if (phase == 0) {
      harness.table_write(kTableQueueAdmission, 0,
                          queue_admission_row(15, 15, kQueueThreshold, kThresholdMax));
    } else {
      harness.table_write(kTableQueueAdmission, 0,
                          queue_admission_row(15, 15, kThresholdMax, kThresholdMax));
      harness.write(kRegReserveCells, uint32_t(harness.sizes().num_cells) - kCellRoom);
      harness.commit_and_wait();
    }
    harness.run(16);

    for (int trial = 0; trial < kOffsets * kTrialsPerOffset; trial++) {
      int wanted = 4 - trial % kOffsets;
      harness.uplink().set_mode(ReadyMode::Stalled);

      // The head waits on the uplink with tready low
      uint32_t head_length = 900 + random() % 619;
      uint64_t head_id =
          send_frame(harness, int(random() % uint32_t(ports)), tagged(kVid, head_length, 0));
      auto head_out = [&] { return harness.top_valid(); };
      if (!harness.wait_until(head_out, 4000, "the head on the uplink")) break;

      uint32_t length = random() % 3 == 0 ? 64 + random() % 200 : 300 + random() % 1219;
      uint64_t id = send_frame(harness, int(random() % uint32_t(ports)), tagged(kVid, length, 1),
                               random() % 16);
      if (!harness.wait_until([&] { return harness.model().frame_by_id(id) != nullptr; }, 4000,
                              "the second frame's end")) {
        break;
      }
      Frame* frame = harness.model().frame_by_id(id);
      uint64_t target = frame->admit_cycle - uint64_t(int64_t(wanted));
      if (target > harness.cycle()) harness.run(target - harness.cycle());

      // Release tready for exactly the cycle chosen as U
      harness.uplink().set_mode(ReadyMode::Always);
      harness.step();
      Frame* head = harness.model().frame_by_id(head_id);
      if (head == nullptr || head->first_beat_cycle != target) {
        harness.fail(harness.cycle(), "head frame %llu: first beat in cycle %llu, wanted %llu",
                     (unsigned long long)head_id,
                     (unsigned long long)(head == nullptr ? 0 : head->first_beat_cycle),
                     (unsigned long long)target);
      }
      settle(harness);

      if (head != nullptr && head->first_beat_cycle != 0) {
        int64_t offset = int64_t(frame->admit_cycle) - int64_t(head->first_beat_cycle);
        if (offset >= -1 && offset <= 4) {
          uint32_t cells =
              AdmissionModel::cells_for(head_length) + AdmissionModel::cells_for(length);
          bool tight = phase == 0 ? head_length + length > kQueueThreshold : cells > kCellRoom;
          seen[4 - offset]++;
          admitted[4 - offset] += frame->verdict == Verdict::Admitted;
          contested[4 - offset] += tight;
        }
      }
      check_admit_drops(harness, "after a meeting");
    }
  }
  check_counters(harness);

  std::string note = "A - U:";
  for (int i = 0; i < kOffsets; i++) {
    int offset = 4 - i;
    harness.check(seen[i] > 0, "admission at A = U + %d never occurred", offset);
    harness.check(contested[i] > 0, "admission at A = U + %d never depended on the head's release",
                  offset);
    char text[64];
    snprintf(text, sizeof(text), " %+d seen %d tight %d admitted %d", offset, seen[i],
             contested[i], admitted[i]);
    note += text;
  }
  return harness.finish("head_meets_admit", note);
}

// RUNT FLOOD
int test_runt_flood(Harness& harness) {
  constexpr int kVid = 400;
  constexpr uint64_t kFloodWords = 21000;  // per port, back to back
  constexpr uint64_t kSpareReturn = 64;

  harness.set_watchdog(140000);
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = vid_range(kVid, 4);
  setup.policers = 4;
  setup.queues = 4;
  open_setup(harness, setup);
  harness.commit_and_wait();
  std::mt19937& random = harness.random();

  std::vector<uint32_t> runts(size_t(ports), 0);
  std::vector<uint64_t> good_ids;
  auto send_runt = [&](int port, uint64_t* words) {
    uint32_t length = random() % 6 == 0 ? 1 + random() % 4 : 16 + random() % 45;
    FrameSpec spec = tagged(kVid, length, port);
    spec.fcs_error = random() % 4 == 0;
    send_frame(harness, port, spec);
    *words += (length + 3) / 4;
    runts[size_t(port)]++;
  };
  for (int p = 0; p < ports; p++) {
    uint64_t words = 0;
    while (words < kFloodWords) {
      int run = random() % 10 < 7 ? 1 + int(random() % 8) : 20 + int(random() % 40);
      for (int i = 0; i < run; i++) send_runt(p, &words);
      uint32_t length = random() % 3 == 0 ? 64 + random() % 64 : 64 + random() % 1455;
      good_ids.push_back(send_frame(harness, p, tagged(kVid + int(random() % 4), length, p)));
      words += (length + 3) / 4;
    }
    // End on runts, so that the last events on the port hold no cells
    for (int i = 0; i < 8; i++) send_runt(p, &words);
  }

  uint64_t start = harness.cycle();
  uint32_t lowest = uint32_t(harness.sizes().num_cells);
  while (!harness.traffic_idle()) lowest = std::min(lowest, harness.read(kRegFreeCells));
  uint64_t flood_cycles = harness.cycle() - start;
  harness.check(flood_cycles >= 20000, "the runt flood lasted only %llu cycles",
                (unsigned long long)flood_cycles);

  // FREE_CELLS full within 64 cycles of the last framer word or uplink beat
  harness.wait_until([&] { return uplink_quiet(harness); }, 200000, "the uplink to drain");
  uint64_t last = std::max(harness.last_end_cycle(), harness.uplink().last_beat_cycle());
  if (last + kSpareReturn > harness.cycle()) harness.run(last + kSpareReturn - harness.cycle());
  auto read = harness.axil().post_read(kRegFreeCells);
  harness.wait_until([&] { return read->done; }, 100, "the FREE_CELLS read");
  harness.check(read->data == uint32_t(harness.sizes().num_cells),
                "FREE_CELLS %u in cycle %llu, %llu cycles after the last event, expected %d",
                read->data, (unsigned long long)read->read_cycle,
                (unsigned long long)(read->read_cycle - last), harness.sizes().num_cells);

  drain(harness);
  check_counters(harness);
  for (int p = 0; p < ports; p++) {
    uint32_t seen = harness.read(port_base(p) + kPortRuntDrops);
    harness.check(seen == runts[size_t(p)], "port %d RUNT_DROPS %u, sent %u runts", p, seen,
                  runts[size_t(p)]);
  }
  uint64_t good_out = 0;
  uint64_t refused = 0;
  for (uint64_t id : good_ids) {
    Frame* frame = harness.model().frame_by_id(id);
    if (frame == nullptr) {
      harness.fail(harness.cycle(), "good frame %llu never ended", (unsigned long long)id);
      continue;
    }
    good_out += frame->verdict == Verdict::Admitted && frame->first_beat_cycle != 0;
    refused += frame->verdict == Verdict::AdmitDrop;
  }
  harness.check(good_out + refused == good_ids.size(),
                "%llu of %zu good frames left and %llu were refused",
                (unsigned long long)good_out, good_ids.size(), (unsigned long long)refused);
  harness.check(harness.uplink().frames_out() == good_out,
                "uplink carried %llu frames, expected %llu",
                (unsigned long long)harness.uplink().frames_out(), (unsigned long long)good_out);

  uint64_t runt_total = 0;
  for (uint32_t count : runts) runt_total += count;
  char note[200];
  snprintf(note, sizeof(note),
           "%llu runts, %llu of %zu good frames out, %llu refused, %llu flood cycles, lowest "
           "FREE_CELLS %u",
           (unsigned long long)runt_total, (unsigned long long)good_out, good_ids.size(),
           (unsigned long long)refused, (unsigned long long)flood_cycles, lowest);
  return harness.finish("runt_flood", note);
}

// VLAN WRITE RACE
int test_vlan_write_race(Harness& harness) {
  constexpr int kVid = 500;
  constexpr int kMinimumHits = 2;
  constexpr int kMaximumRounds = 64;
  constexpr uint32_t kLeadIdle = 24;

  harness.set_watchdog(100000);
  harness.reset();
  int ports = harness.sizes().num_ports;
  OpenSetup setup;
  setup.vids = {kVid, kVid + 1};
  setup.policers = 2;
  setup.queues = 2;
  open_setup(harness, setup);
  std::mt19937& random = harness.random();

  // Two valid rows that differ in queue and re-marking, and an invalid row with other fields set
  Row valid_rows[2] = {vlan_row(0, 0, 0, 2, false, true), vlan_row(1, 1, 1, 5, true, true)};
  Row invalid_row = vlan_row(1, 1, 1, 6, false, true);
  invalid_row.set(30, 1, 0);
  harness.table_write(kTableVlan, kVid, valid_rows[0]);
  harness.commit_and_wait();
  bool valid = true;

  int hits[2][4] = {};  // [becomes valid][S - W - 1]
  auto covered = [&] {
    for (auto& direction : hits) {
      for (int count : direction) {
        if (count < kMinimumHits) return false;
      }
    }
    return true;
  };

  int rounds = 0;
  for (; rounds < kMaximumRounds && !covered(); rounds++) {
    int wanted = 1 + (rounds / 2) % 4;
    Row next = valid ? invalid_row : valid_rows[(rounds / 2) % 2];
    for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * uint32_t(i), next.word[i]);
    uint64_t posted = harness.cycle();
    auto index = harness.axil().post_write(kRegTableIndex, kVid);
    harness.wait_until([&] { return index->done; }, 100, "the index write");
    uint64_t latency = index->write_cycle - posted;

    // One frame per port, all ending together, so the slots fall four cycles apart
    uint32_t length = 64 + 4 * (random() % 8);
    uint64_t end = harness.cycle() + kLeadIdle + (length + 3) / 4 - 1;
    std::vector<uint64_t> ids;
    for (int p = 0; p < ports; p++) {
      FrameSpec spec = tagged(kVid, length, p);
      spec.pcp = int(random() % 8);
      ids.push_back(send_frame(harness, p, spec, kLeadIdle));
    }
    int target_port = int(random() % uint32_t(ports));
    uint64_t write_at = harness.model().slot_cycle(target_port, end) - uint64_t(wanted);
    if (write_at > harness.cycle() + latency) harness.run(write_at - latency - harness.cycle());
    auto command = harness.axil().post_write(kRegTableCommand, kTableVlan | kTableWrite);
    harness.wait_until([&] { return command->done; }, 100, "the table command");
    harness.check(command->response == 0, "VLAN row write got SLVERR");
    harness.wait_table_idle();
    harness.wait_until([&] { return harness.traffic_idle(); }, 2000, "the framers");

    uint64_t written = command->write_cycle;
    for (uint64_t id : ids) {
      Frame* frame = harness.model().frame_by_id(id);
      if (frame == nullptr || frame->slot_cycle == 0) continue;
      int64_t offset = int64_t(frame->slot_cycle) - int64_t(written);
      if (offset >= 1 && offset <= 4) hits[valid ? 0 : 1][offset - 1]++;
    }
    valid = !valid;

    settle(harness);
    uint32_t seen = harness.read(kRegVlanInvalidDrops);
    uint32_t expected = harness.model().counters().vlan_invalid;
    harness.check(seen == expected, "VLAN_INVALID_DROPS after round %d expected %u, seen %u",
                  rounds, expected, seen);
    harness.check(harness.uplink().frames_out() == harness.model().counters().frames_admitted,
                  "after round %d the uplink carried %llu frames, the model admitted %llu", rounds,
                  (unsigned long long)harness.uplink().frames_out(),
                  (unsigned long long)harness.model().counters().frames_admitted);
  }
  drain(harness);
  check_counters(harness);

  std::string note = std::to_string(rounds) + " writes, S - W hits (to invalid/to valid):";
  for (int k = 0; k < 4; k++) {
    harness.check(hits[0][k] >= kMinimumHits && hits[1][k] >= kMinimumHits,
                  "S = W + %d: %d lookups across a write to invalid and %d to valid, "
                  "%d each wanted",
                  k + 1, hits[0][k], hits[1][k], kMinimumHits);
    char text[40];
    snprintf(text, sizeof(text), " +%d %d/%d", k + 1, hits[0][k], hits[1][k]);
    note += text;
  }
  char text[80];
  snprintf(text, sizeof(text), ", %u invalid VLAN drops", harness.model().counters().vlan_invalid);
  note += text;
  return harness.finish("vlan_write_race", note);
}

bool run_review_test(const std::string& name, Harness& harness, int* status) {
  struct Entry {
    const char* name;
    int (*run)(Harness&);
  };
  static const Entry kTests[] = {
      {"yellow_flood", test_yellow_flood},
      {"agg_yellow_flood", test_agg_yellow_flood},
      {"head_meets_admit", test_head_meets_admit},
      {"runt_flood", test_runt_flood},
      {"vlan_write_race", test_vlan_write_race},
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
