#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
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
constexpr uint32_t kLargeDemand = 1000000;
constexpr uint32_t kFrameWordsMax = 300;
constexpr uint32_t kFrameWordsMin = 16;

uint32_t words_of(const std::vector<GrantRecord>* records, int alloc) {
  if (records == nullptr) return 0;
  uint32_t words = 0;
  for (size_t i = 1; i < records->size(); i++) {
    if ((*records)[i].alloc == alloc) words += (*records)[i].size;
  }
  return words;
}

// Ethernet frames of one allocation index, all tagged with one upstream frame.
void send_tagged(Harness& harness, int port, int terminal, int alloc, uint64_t frame,
                 uint32_t frame_words, FrameSpec spec = FrameSpec()) {
  spec.terminal = terminal;
  spec.alloc = alloc;
  spec.length = 4 * frame_words;
  spec.id = next_frame_id();
  FramerItem item = frame_item(spec, build_frame(spec, harness.random()));
  for (FramerWord& word : item.words) word.frame_tag = int(frame & 3);
  harness.framer(port).send(item);
}

// Frames whose used words, encapsulation included, add up to the target where it allows.
std::vector<uint32_t> split_words(uint32_t target, uint32_t encap) {
  std::vector<uint32_t> frames;
  uint32_t whole = kFrameWordsMax + encap;
  while (target >= 2 * whole) {
    frames.push_back(kFrameWordsMax);
    target -= whole;
  }
  if (target >= whole) {
    uint32_t first = target / 2 - encap;
    frames.push_back(first);
    target -= first + encap;
  }
  if (target > 0) frames.push_back(std::max(kFrameWordsMin, target > encap ? target - encap : 0));
  return frames;
}

// TRAFFIC MONITORING
struct MonitoredId {
  int port;
  int alloc;
  int terminal;
  Profile profile;
};

enum class Use { Fill, Edge, Short, Half, Idle };

const char* use_name(Use use) {
  switch (use) {
    case Use::Fill: return "fill";
    case Use::Edge: return "fill to the idle count";
    case Use::Short: return "one word short";
    case Use::Half: return "half";
    default: return "idle";
  }
}

int test_monitor(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(40 * kFrameCycles);

  const uint32_t idle_words[] = {30, 0};
  const uint32_t encap_words[] = {2, 1};
  bench.write_port(1, kPortCtrl, 3);
  for (int p = 0; p < 2; p++) {
    bench.write_port(p, kPortIdleWords, idle_words[p]);
    bench.write_port(p, kPortEncapWords, encap_words[p]);
  }

  std::vector<MonitoredId> ids;
  for (int p = 0; p < 2; p++) {
    Profile probed;
    probed.terminal = 3;
    probed.mode = 1;
    probed.monitor_step = p == 0 ? 400 : 120;
    probed.assured = p == 0 ? 3000 : 800;
    probed.non_assured = p == 0 ? 2000 : 500;
    probed.maximum = p == 0 ? 8000 : 2000;
    probed.weight = 4;
    probed.interval_log = 2;
    probed.enable = true;
    ids.push_back({p, 7, 3, probed});

    Profile steady;
    steady.terminal = 4;
    steady.mode = 1;
    steady.monitor_step = p == 0 ? 300 : 90;
    steady.fixed = 200;
    steady.non_assured = p == 0 ? 5000 : 1000;
    steady.maximum = p == 0 ? 5000 : 1500;
    steady.weight = 9;
    steady.enable = true;
    ids.push_back({p, 8, 4, steady});
  }
  for (const MonitoredId& id : ids) bench.write_profile(id.port, id.alloc, id.profile);
  uint64_t applied = bench.commit();

  // What each ID does with its grant, frame by frame from the first.
  std::vector<Use> plan = {Use::Fill, Use::Fill, Use::Edge, Use::Fill, Use::Fill, Use::Short,
                           Use::Fill, Use::Idle, Use::Idle, Use::Idle, Use::Idle, Use::Idle,
                           Use::Fill, Use::Fill, Use::Fill, Use::Edge, Use::Fill, Use::Half,
                           Use::Fill, Use::Fill};
  // The first frame of the plan has an empty map, and the next has the profiles.
  uint64_t first = applied + 1;
  uint64_t last = first + plan.size() - 1;
  std::vector<uint64_t> probes;
  for (uint64_t frame = first; frame <= last; frame++) {
    bench.run_to(frame, 200);
    Use use = plan[frame - first];
    for (const MonitoredId& id : ids) {
      uint32_t granted = words_of(bench.records(id.port, frame), id.alloc);
      uint32_t idle = idle_words[id.port];
      uint32_t target = 0;
      switch (use) {
        case Use::Fill: target = granted; break;
        case Use::Edge: target = granted > idle ? granted - idle : 0; break;
        case Use::Short: target = granted > idle + 1 ? granted - idle - 1 : 0; break;
        case Use::Half: target = granted / 2; break;
        case Use::Idle: target = 0; break;
      }
      for (uint32_t words : split_words(target, encap_words[id.port])) {
        send_tagged(harness, id.port, id.terminal, id.alloc, frame, words);
      }
      printf("port %d alloc %d frame %llu: %u words granted, %s (%u words), estimate %llu\n",
             id.port, id.alloc, (unsigned long long)frame, granted, use_name(use), target,
             (unsigned long long)bench.model().estimate(id.port, id.alloc));
    }
    bench.run_to(frame, kAfterPass);
    bench.check_irq();
  }
  bench.run_to(last + 3, 100);

  // While idle, the probed ID gets its probe in the first frame of each interval and
  // nothing in the others, once the estimate has fallen.
  int probes_seen = 0;
  for (uint64_t frame = first + 11; frame <= first + 14 && frame <= last; frame++) {
    for (const MonitoredId& id : ids) {
      if (id.alloc != 7) continue;
      uint32_t words = words_of(bench.records(id.port, frame), id.alloc);
      bool opens = (frame - uint64_t(id.profile.phase)) % 4 == 0;
      uint32_t expected = opens ? id.profile.monitor_step : 0;
      probes_seen += opens ? 1 : 0;
      harness.check(words == expected, "port %d alloc %d frame %llu: %u words while idle, "
                    "expected %u", id.port, id.alloc, (unsigned long long)frame, words, expected);
    }
  }
  printf("grant_monitor: %d probes checked while idle\n", probes_seen);
  return harness.finish("grant_monitor", compared_note(bench) + ", " + worst_note(bench));
}

// JUMBO FRAMES ACROSS GRANTS
// The terminal fills every grant from one stream of jumbo frames, so most frames start in one
// grant and end in a later one, and some grants carry no frame start at all.
class GrantStream {
 public:
  GrantStream(Harness& harness, int port, int terminal, int alloc, uint32_t frame_words)
      : harness_(harness), port_(port), terminal_(terminal), alloc_(alloc),
        frame_words_(frame_words) {}

  // Sends the next words of the stream, all tagged with the grant's frame, and returns how
  // many of them start an Ethernet frame.
  int send(uint64_t frame, uint32_t words) {
    FramerItem item;
    int starts = 0;
    while (item.words.size() < words) {
      if (pending_.empty()) refill();
      FramerWord word = pending_.front();
      pending_.pop_front();
      word.frame_tag = int(frame & 3);
      starts += word.sof ? 1 : 0;
      item.words.push_back(word);
    }
    if (!item.words.empty()) harness_.framer(port_).send(item);
    return starts;
  }

 private:
  void refill() {
    FrameSpec spec;
    spec.terminal = terminal_;
    spec.alloc = alloc_;
    spec.length = 4 * frame_words_;
    spec.id = next_frame_id();
    FramerItem item = frame_item(spec, build_frame(spec, harness_.random()));
    pending_.insert(pending_.end(), item.words.begin(), item.words.end());
  }

  Harness& harness_;
  int port_;
  int terminal_;
  int alloc_;
  uint32_t frame_words_;
  std::deque<FramerWord> pending_;
};

const uint32_t kJumboStep[2] = {900, 250};

int test_monitor_jumbo(Harness& harness) {
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(14 * kFrameCycles);

  // Port 0 at the high rate and port 1 at the low rate, 9,600-byte frames on both.
  const uint32_t encap_words = 2;
  const uint32_t idle_words = 8;
  const uint32_t maximum[2] = {6000, 1500};
  bench.write_port(1, kPortCtrl, 3);
  for (int p = 0; p < 2; p++) {
    bench.write_port(p, kPortEncapWords, encap_words);
    bench.write_port(p, kPortIdleWords, idle_words);
    bench.write_port(p, kPortMaxLength, 9600);
    Profile profile;
    profile.terminal = 5;
    profile.mode = 1;
    profile.monitor_step = kJumboStep[p];
    profile.fixed = p == 0 ? 150 : 60;
    profile.non_assured = maximum[p];
    profile.maximum = maximum[p];
    profile.weight = 5;
    profile.enable = true;
    bench.write_profile(p, 11, profile);
  }
  uint64_t applied = bench.commit();
  std::vector<GrantStream> streams = {GrantStream(harness, 0, 5, 11, 2400),
                                      GrantStream(harness, 1, 5, 11, 2400)};

  // Every grant filled exactly, from the first map with the profile on.
  const uint64_t first = applied + 2;
  const uint64_t last = first + 6;
  std::vector<uint32_t> previous(2, 0);
  std::vector<uint32_t> first_grant(2, 0);
  int without_start = 0;
  for (uint64_t frame = first; frame <= last; frame++) {
    bench.run_to(frame, 200);
    for (int p = 0; p < 2; p++) {
      const PortMap* map = bench.model().map(p, frame);
      uint32_t granted = map == nullptr ? 0 : map->data_words_of(11);
      int starts = streams[p].send(frame, granted);
      without_start += granted > 0 && starts == 0 ? 1 : 0;
      const std::vector<GrantRecord>* seen = bench.records(p, frame);
      uint32_t seen_words = words_of(seen, 11);
      harness.check(seen_words >= previous[p],
                    "port %d frame %llu: %u words granted after %u, the estimate fell while "
                    "every grant was filled", p, (unsigned long long)frame, seen_words,
                    previous[p]);
      previous[p] = seen_words;
      if (frame == first) first_grant[p] = seen_words;
      printf("port %d frame %llu: %u words granted and sent, %d frame starts, estimate %llu\n",
             p, (unsigned long long)frame, granted, starts,
             (unsigned long long)bench.model().estimate(p, 11));
    }
    bench.run_to(frame, kAfterPass);
    bench.check_irq();
  }
  bench.run_to(last + 2, 200);

  // Every filled grant raised the estimate, so the last grant holds several steps more.
  for (int p = 0; p < 2; p++) {
    harness.check(previous[p] >= first_grant[p] + 2 * kJumboStep[p],
                  "port %d: the last grant was %u words after a first grant of %u", p,
                  previous[p], first_grant[p]);
  }
  harness.check(without_start >= 4, "only %d grants carried no frame start", without_start);
  printf("grant_monitor_jumbo: %d filled grants without a frame start\n", without_start);
  return harness.finish("grant_monitor_jumbo", compared_note(bench));
}

// CONGESTION SCALING
struct GroupLoad {
  int vid;
  uint32_t lower;
  uint32_t upper;
  uint32_t yellow_frames;  // 1,500-byte frames of DEI 1 per port
};

// Monitoring IDs beside the congestion load, one per group and port. Their probe of 500 words
// in the even frames is served from 100 fixed and 150 assured words, and only the 250 beyond
// those budgets are non-assured words, which the group's scale cuts.
constexpr int kProbeIndex = 40;
constexpr uint32_t kProbeBudget = 250;
constexpr uint32_t kProbeBeyond = 250;

Profile probe_profile(int group) {
  Profile profile;
  profile.terminal = 20 + group;
  profile.group = group;
  profile.mode = 1;
  profile.monitor_step = 500;
  profile.fixed = 100;
  profile.assured = 150;
  profile.non_assured = 1000;
  profile.maximum = kProbeBudget;
  profile.weight = 5;
  profile.interval_log = 1;
  profile.enable = true;
  return profile;
}

int congestion(Harness& harness, bool probes) {
  const char* name = probes ? "grant_congestion_probe" : "grant_congestion";
  GrantBench bench(harness);
  bench.reset();
  harness.set_watchdog(30 * kFrameCycles);
  std::mt19937& random = harness.random();

  // VID 100 + g goes to queue g and group g, on a color-aware policer that never runs dry,
  // so DEI 1 makes a frame yellow.
  OpenSetup setup;
  setup.vids = {100, 101, 102, 103};
  setup.policers = 4;
  setup.queues = 4;
  open_setup(harness, setup);
  for (int i = 0; i < 4; i++) {
    bench.stage_row(kTablePolicerConfig, uint32_t(i),
                    policer_row(kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, false, true,
                                true));
  }

  // Group 0 is not scaled, 1 stays below its lower threshold, 2 lies between, 3 goes above.
  const GroupLoad loads[] = {{100, 0, 0, 4},
                             {101, 400000, 800000, 4},
                             {102, 20000, 300000, 8},
                             {103, 10000, 60000, 8}};
  for (int g = 0; g < 4; g++) bench.write_group_scaling(g, loads[g].lower, loads[g].upper);

  // Per port, one ID per group with every class, each on its own terminal.
  for (int p = 0; p < bench.ports(); p++) {
    for (int g = 0; g < 4; g++) {
      Profile profile;
      profile.terminal = 10 + g;
      profile.group = g;
      profile.fixed = 500;
      profile.assured = 700;
      profile.non_assured = 4000;
      profile.maximum = 9000;
      profile.weight = 10 + 20 * g;
      profile.mode = 0;
      profile.enable = true;
      bench.write_profile(p, 20 + g, profile);
      if (probes) bench.write_profile(p, kProbeIndex + g, probe_profile(g));
    }
  }

  uint64_t first = bench.commit() + 1;
  uint64_t last = first + 8;
  for (int p = 0; p < bench.ports(); p++) {
    for (uint64_t frame = first - 1; frame <= last + 2; frame++) {
      for (int g = 0; g < 4; g++) {
        bench.framer(p).schedule(frame * kFrameCycles + 3000 + 500 * uint32_t(g),
                                 queue_report_word(10 + g, 20 + g, int(frame & 3), kLargeDemand));
      }
    }
  }

  // Yellow builds while the uplink is held, then drains at line rate while more arrives,
  // so the depths move across frame starts.
  harness.uplink().set_mode(ReadyMode::Stalled);
  for (uint64_t frame = first; frame <= last; frame++) {
    bench.run_to(frame, 10);
    if (frame == first + 3) harness.uplink().set_mode(ReadyMode::LineRate);
    if (frame == first + 6) harness.uplink().set_mode(ReadyMode::Stalled);
    for (int p = 0; p < bench.ports(); p++) {
      for (int g = 0; g < 4; g++) {
        uint32_t count = frame < first + 3 ? loads[g].yellow_frames : loads[g].yellow_frames / 3;
        for (uint32_t k = 0; k < count; k++) {
          FrameSpec spec;
          spec.vid = loads[g].vid;
          spec.dei = k % 5 != 0;
          spec.length = 1500;
          spec.terminal = int(random() % 4);
          spec.alloc = 300;
          send_frame(harness, p, spec, 100 + random() % 400);
        }
      }
    }
    bench.run_to(frame, kAfterPass);
    bench.check_irq();
    const PortMap* map = bench.model().map(0, frame + 2);
    if (map != nullptr) {
      printf("frame %llu: yellow depths %llu %llu %llu %llu, scales %u %u %u %u\n",
             (unsigned long long)frame, (unsigned long long)bench.model().group_yellow(0),
             (unsigned long long)bench.model().group_yellow(1),
             (unsigned long long)bench.model().group_yellow(2),
             (unsigned long long)bench.model().group_yellow(3), map->scale[0], map->scale[1],
             map->scale[2], map->scale[3]);
    }
  }
  bench.run_to(last + 3, 100);

  // Fixed and assured words are never scaled, whatever the group's depth.
  int below = 0;
  int between = 0;
  int above = 0;
  for (uint64_t frame = first + 2; frame <= last + 2; frame++) {
    for (int p = 0; p < bench.ports(); p++) {
      const PortMap* map = bench.model().map(p, frame);
      if (map == nullptr || !map->built) continue;
      for (int g = 0; g < 4; g++) {
        uint32_t words = words_of(bench.records(p, frame), 20 + g);
        harness.check(words >= 1201, "port %d group %d frame %llu: %u words, below the poll, "
                      "fixed and assured 1,201", p, g, (unsigned long long)frame, words);
        uint32_t scale = map->scale[g];
        below += scale == kScaleOne && g > 0 ? 1 : 0;
        between += scale > 0 && scale < kScaleOne ? 1 : 0;
        above += scale == 0 ? 1 : 0;
      }
    }
  }
  harness.check(below > 0 && between > 0 && above > 0,
                "the groups did not cover every scale region (%d below, %d between, %d above)",
                below, between, above);
  char note[160];
  snprintf(note, sizeof(note), ", %d maps below, %d between and %d above the thresholds", below,
           between, above);

  // A probe gets its budgets, and beyond them its words scaled by the group's scale.
  if (probes) {
    int scaled_probes = 0;
    int zero_probes = 0;
    for (uint64_t frame = first + 2; frame <= last + 2; frame++) {
      for (int p = 0; p < bench.ports(); p++) {
        const PortMap* map = bench.model().map(p, frame);
        if (map == nullptr || !map->built) continue;
        for (int g = 0; g < 4; g++) {
          uint32_t words = words_of(bench.records(p, frame), kProbeIndex + g);
          uint32_t scale = map->scale[g];
          bool opens = frame % 2 == 0;
          uint32_t expected =
              opens ? kProbeBudget + uint32_t(uint64_t(kProbeBeyond) * scale / kScaleOne) : 0;
          zero_probes += opens && scale == 0 ? 1 : 0;
          scaled_probes += opens && scale > 0 ? 1 : 0;
          harness.check(words == expected, "port %d group %d frame %llu: monitoring ID got %u "
                        "words, expected %u (probe frame %d, scale %u)", p, g,
                        (unsigned long long)frame, words, expected, opens, scale);
        }
      }
    }
    harness.check(zero_probes > 0 && scaled_probes > 0,
                  "probes into groups at zero scale %d, at a scale above zero %d, wanted both",
                  zero_probes, scaled_probes);
    snprintf(note + strlen(note), sizeof(note) - strlen(note),
             ", %d probes at zero scale and %d above", zero_probes, scaled_probes);
  }
  return harness.finish(name, compared_note(bench) + ", " + worst_note(bench) + note);
}

}  // namespace

bool run_grant_traffic_test(const std::string& name, Harness& harness, int* status) {
  if (name == "grant_monitor") {
    *status = test_monitor(harness);
  } else if (name == "grant_monitor_jumbo") {
    *status = test_monitor_jumbo(harness);
  } else if (name == "grant_congestion") {
    *status = congestion(harness, false);
  } else if (name == "grant_congestion_probe") {
    *status = congestion(harness, true);
  } else {
    return false;
  }
  return true;
}

}  // namespace ask
