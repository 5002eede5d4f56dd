#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_dba.h"

#ifndef TB_PORTS
#define TB_PORTS 4
#endif
#ifndef TB_ALLOCS
#define TB_ALLOCS 512
#endif

namespace {

constexpr int kPorts = TB_PORTS;
constexpr int kAllocs = TB_ALLOCS;
constexpr int kTerminals = 128;
constexpr int kFrameCycles = 38880;
constexpr int kWordsFull = 38880;
constexpr int kWordsLow = 9720;
constexpr int kPassTarget = 30000;
constexpr int kAnswerLatency = 4;
constexpr int kFull = 0;
constexpr int kFallback = 1;
constexpr int64_t kScaleOne = 65536;

struct PortRegs {
  bool rate_low = false;
  int guard = 4;
  int preamble = 3;
  int delimiter = 1;
  int period_log = 0;
  int phase = 0;
  int length = 0;
};

struct Request {
  bool active = false;
  int terminal = 0;
  bool report_req = false;
  int frames_left = 1;
  uint32_t poll = 0;
  uint32_t budget = 0;
  uint32_t assured = 0;
  uint32_t guaranteed = 0;
  uint32_t non_assured = 0;
  uint32_t best_effort = 0;
  uint32_t weight = 0;
  uint32_t maximum = 0;
};

struct Record {
  bool first = false;
  int terminal = 0;
  int alloc = 0;
  int start = 0;
  int size = 0;
  bool report_req = false;
};

// How a class step ran: 0 nothing, 1 one sweep, 2 two rounds and the last sweep
struct ClassStats {
  int mode = 0;
  bool last_sweep_gave = false;
};

struct PortMap {
  int words = 0;
  int quiet = 0;
  int overhead = 0;
  bool clipped = false;
  std::vector<int64_t> size[2];  // full and fallback words per ID
  std::vector<uint32_t> remaining;
  std::vector<uint32_t> assured_remaining;
  std::vector<bool> poll_missed;
  std::vector<Record> records[2];  // in slot order
  ClassStats non_assured;
  ClassStats best_effort;
  bool fill_gave[2] = {};
  int64_t extension = 0;
};

// Fixed sizes of the named cases
struct HandCheck {
  int port;
  int kind;
  int alloc;
  int size;
  bool seen;
};

// Fixed record count of a map
struct HandCount {
  int port;
  int kind;
  int records;
};

struct Pass {
  uint64_t frame = 0;
  uint32_t map_frame = 0;
  PortRegs regs[kPorts];
  std::vector<Request> requests[kPorts];
  PortMap expect[kPorts];
  std::vector<HandCheck> hand;
  std::vector<HandCount> hand_counts;
  // observed
  std::vector<bool> swept[kPorts];
  std::vector<bool> budget_seen[kPorts];
  std::vector<bool> slot_seen[kPorts][2];
  std::vector<bool> full_fallback[kPorts];  // rotation test: guaranteed words met
  bool done_seen[kPorts][2] = {};
  bool clipped_seen[kPorts] = {};
  int sweeps = 0;
  int budgets = 0;
  int full_dones = 0;
  int fallback_dones = 0;
  int last_fallback_cycle = -1;
  int last_done_cycle = -1;
};

// REFERENCE MODEL
int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }

int index_bits() {
  int bits = 0;
  while ((1 << bits) < kAllocs) bits++;
  return bits;
}

int reverse_index(int x) {
  const int bits = index_bits();
  int r = 0;
  for (int b = 0; b < bits; b++) {
    if ((x >> b) & 1) r |= 1 << (bits - 1 - b);
  }
  return r;
}

// The k-th ID in the serving order of map frame M
int served(uint32_t map_frame, int k) {
  const int start = reverse_index(static_cast<int>(map_frame % kAllocs));
  return reverse_index((start + k) % kAllocs);
}

// One class step over the requests want, adding to got; returns the words left.
int64_t class_step(int64_t share, const std::vector<int64_t>& want, const std::vector<Request>& req,
                   uint32_t map_frame, std::vector<int64_t>& got, ClassStats& stats) {
  if (share <= 0) return share;
  int64_t sum = 0;
  for (int i = 0; i < kAllocs; i++) sum += want[i];
  if (sum == 0) return share;
  stats.mode = 1;
  if (sum <= share) {
    for (int i = 0; i < kAllocs; i++) got[i] = want[i];
    return share - sum;
  }
  stats.mode = 2;
  int64_t round_words = share;
  for (int round = 0; round < 2; round++) {
    int64_t weights = 0;
    for (int i = 0; i < kAllocs; i++) {
      if (got[i] < want[i]) weights += req[i].weight;
    }
    if (weights == 0) continue;
    int64_t factor = (round_words * kScaleOne) / weights;
    int64_t given = 0;
    for (int i = 0; i < kAllocs; i++) {
      if (got[i] >= want[i]) continue;
      int64_t weighted = (static_cast<int64_t>(req[i].weight) * factor) / kScaleOne;
      int64_t add = min64(want[i] - got[i], weighted);
      got[i] += add;
      given += add;
    }
    round_words -= given;
  }
  int64_t left = round_words;
  for (int k = 0; k < kAllocs && left > 0; k++) {
    int i = served(map_frame, k);
    if (got[i] >= want[i]) continue;
    int64_t add = min64(want[i] - got[i], left);
    got[i] += add;
    left -= add;
    if (add > 0) stats.last_sweep_gave = true;
  }
  return left;
}

// A grant carries report_req when its ID polls for a report and has guaranteed words.
void place(const std::vector<Request>& req, const std::vector<int64_t>& size,
           const std::vector<int64_t>& guaranteed, const PortMap& map,
           std::vector<Record>& records) {
  records.clear();
  int64_t burst = map.quiet;
  for (int t = 0; t < kTerminals; t++) {
    int64_t words = 0;
    for (int i = 0; i < kAllocs; i++) {
      if (req[i].terminal == t) words += size[i];
    }
    if (words == 0) continue;
    int64_t word = burst + map.overhead;
    bool first = true;
    for (int i = 0; i < kAllocs; i++) {
      if (req[i].terminal != t || size[i] == 0) continue;
      Record rec;
      rec.first = first;
      rec.terminal = t;
      rec.alloc = i;
      rec.start = static_cast<int>(word);
      rec.size = static_cast<int>(size[i]);
      rec.report_req = req[i].report_req && guaranteed[i] > 0;
      records.push_back(rec);
      word += size[i];
      first = false;
    }
    burst += map.overhead + words;
  }
}

void model_port(const Pass& pass, int port, PortMap& map) {
  const PortRegs& regs = pass.regs[port];
  const std::vector<Request>& req = pass.requests[port];
  map.words = regs.rate_low ? kWordsLow : kWordsFull;
  map.overhead = regs.guard + regs.preamble + regs.delimiter;
  uint64_t period = 1ull << regs.period_log;
  bool quiet_due = regs.length > 0 &&
                   ((static_cast<uint64_t>(pass.map_frame) - regs.phase) & (period - 1)) == 0;
  map.quiet = quiet_due ? regs.length : 0;
  const uint32_t frame = pass.map_frame;
  const int64_t oh = map.overhead;

  // Requests of active IDs, the guaranteed one in its first (poll and fixed) and assured parts
  std::vector<int64_t> want_g(kAllocs, 0), want_n(kAllocs, 0), want_b(kAllocs, 0);
  std::vector<int64_t> first(kAllocs, 0), assured(kAllocs, 0);
  for (int i = 0; i < kAllocs; i++) {
    if (!req[i].active) continue;
    want_g[i] = req[i].guaranteed;
    want_n[i] = req[i].non_assured;
    want_b[i] = req[i].best_effort;
    first[i] = min64(static_cast<int64_t>(req[i].poll) + req[i].budget, want_g[i]);
    assured[i] = want_g[i] - first[i];
  }

  // Guaranteed step. Part 2(f - 1) holds the first parts of level f and part
  // 2(f - 1) + 1 its assured parts; each terminal's overhead is loaded on its
  // earliest part with words.
  constexpr int kParts = 128;
  auto part_words = [&](int i, int part) {
    if (req[i].frames_left != part / 2 + 1) return int64_t{0};
    return part % 2 == 0 ? first[i] : assured[i];
  };
  std::vector<int> first_part(kTerminals, kParts);
  for (int i = 0; i < kAllocs; i++) {
    if (want_g[i] == 0) continue;
    int part = 2 * (req[i].frames_left - 1) + (first[i] > 0 ? 0 : 1);
    int t = req[i].terminal;
    first_part[t] = std::min(first_part[t], part);
  }
  std::vector<int64_t> load(kParts, 0);
  for (int i = 0; i < kAllocs; i++) {
    for (int part = 0; part < kParts; part++) load[part] += part_words(i, part);
  }
  for (int t = 0; t < kTerminals; t++) {
    if (first_part[t] < kParts) load[first_part[t]] += oh;
  }
  const int64_t room = static_cast<int64_t>(map.words) - map.quiet;

  std::vector<int64_t> g(kAllocs, 0);
  int64_t running = 0;
  int cut = -1;
  for (int part = 0; part < kParts && cut < 0; part++) {
    if (running + load[part] > room) {
      cut = part;
    } else {
      running += load[part];
    }
  }
  map.clipped = cut >= 0;
  if (!map.clipped) {
    g = want_g;
  } else {
    const int cut_level = cut / 2 + 1;
    const bool cut_assured = cut % 2 == 1;
    int64_t left = std::max<int64_t>(0, room - running);
    std::vector<bool> open(kTerminals, false);
    for (int t = 0; t < kTerminals; t++) open[t] = first_part[t] < cut;
    for (int i = 0; i < kAllocs; i++) {
      if (req[i].frames_left < cut_level) g[i] = want_g[i];
    }
    for (int k = 0; k < kAllocs; k++) {
      int i = served(frame, k);
      if (req[i].frames_left != cut_level) continue;
      int64_t x = cut_assured ? assured[i] : first[i];
      int64_t share = 0;
      int t = req[i].terminal;
      if (x > 0 && open[t]) {
        share = min64(x, left);
      } else if (x > 0 && left > oh) {
        open[t] = true;
        left -= oh;
        share = min64(x, left);
      }
      left -= share;
      g[i] = (cut_assured ? first[i] : 0) + share;
    }
  }

  // Budgets after the split in the order poll, fixed, assured
  map.remaining.assign(kAllocs, 0);
  map.assured_remaining.assign(kAllocs, 0);
  map.poll_missed.assign(kAllocs, false);
  for (int i = 0; i < kAllocs; i++) {
    map.poll_missed[i] = g[i] < static_cast<int64_t>(req[i].poll);
    int64_t gq = min64(g[i], req[i].poll);
    int64_t gf = min64(g[i] - gq, req[i].budget);
    int64_t ga = g[i] - gq - gf;
    map.remaining[i] = static_cast<uint32_t>(req[i].budget - gf);
    map.assured_remaining[i] = static_cast<uint32_t>(req[i].assured - ga);
  }

  // Class reservations from the terminals of the guaranteed grants
  std::vector<bool> has_g(kTerminals, false), has_n(kTerminals, false), has_b(kTerminals, false);
  int64_t sum_g = 0;
  for (int i = 0; i < kAllocs; i++) {
    sum_g += g[i];
    if (g[i] > 0) has_g[req[i].terminal] = true;
    if (want_n[i] > 0) has_n[req[i].terminal] = true;
    if (want_b[i] > 0) has_b[req[i].terminal] = true;
  }
  int64_t n_g = 0, n_n = 0, n_b = 0;
  for (int t = 0; t < kTerminals; t++) {
    if (has_g[t]) n_g++;
    if (!has_g[t] && has_n[t]) n_n++;
    if (!has_g[t] && !has_n[t] && has_b[t]) n_b++;
  }

  // Non-assured and best-effort steps
  std::vector<int64_t> n(kAllocs, 0), b(kAllocs, 0);
  int64_t left_g = room - sum_g - n_g * oh;
  int64_t left_n = class_step(left_g - n_n * oh, want_n, req, frame, n, map.non_assured);
  class_step(left_n - n_b * oh, want_b, req, frame, b, map.best_effort);

  // Fill in class order with the release of unused reservations
  std::vector<bool> open(kTerminals, false);
  int64_t granted = 0;
  for (int i = 0; i < kAllocs; i++) {
    int64_t words = g[i] + n[i] + b[i];
    granted += words;
    if (words > 0) open[req[i].terminal] = true;
  }
  int64_t n_open = 0;
  for (bool o : open) n_open += o ? 1 : 0;
  int64_t fill = room - granted - n_open * oh;
  std::vector<int64_t> words(kAllocs, 0);
  for (int i = 0; i < kAllocs; i++) words[i] = g[i] + n[i] + b[i];
  for (int sweep = 0; sweep < 2; sweep++) {
    for (int k = 0; k < kAllocs; k++) {
      int i = served(frame, k);
      int64_t unmet = want_g[i] + want_n[i] - g[i] - n[i];
      if (sweep == 1) unmet = want_g[i] + want_n[i] + want_b[i] - words[i];
      if (unmet <= 0) continue;
      int64_t f = 0;
      int t = req[i].terminal;
      if (open[t]) {
        f = min64(unmet, std::max<int64_t>(fill, 0));
      } else if (fill > oh) {
        open[t] = true;
        fill -= oh;
        f = min64(unmet, fill);
      }
      fill -= f;
      words[i] += f;
      if (f > 0) map.fill_gave[sweep] = true;
    }
  }
  bool short_left = false;
  int last = -1;
  for (int k = 0; k < kAllocs; k++) {
    int i = served(frame, k);
    if (words[i] > 0 && words[i] < req[i].maximum) last = i;
    if (want_g[i] + want_n[i] + want_b[i] - words[i] > 0) short_left = true;
  }
  map.extension = 0;
  if (short_left && fill > 0 && last >= 0) {
    map.extension = min64(fill, req[last].maximum - words[last]);
    words[last] += map.extension;
  }

  map.size[kFallback] = g;
  map.size[kFull] = words;
  place(req, map.size[kFallback], g, map, map.records[kFallback]);
  place(req, map.size[kFull], g, map, map.records[kFull]);
}

// STIMULUS
struct Profile {
  uint32_t poll = 0;
  uint32_t fixed = 0;      // fixed budget left
  uint32_t assured = 0;    // assured budget left
  uint32_t demand = 0;
  uint32_t non_assured = 0;
  uint32_t maximum = 0;
  uint32_t scale = kScaleOne;
  uint32_t weight = 1;
};

// Forms the three requests from a profile as the mapper does
Request make_request(bool active, int terminal, int frames_left, const Profile& prof,
                     bool report_req) {
  Request r;
  r.active = active;
  r.terminal = terminal;
  r.frames_left = frames_left;
  r.report_req = active && report_req;
  r.poll = r.report_req ? 1 : prof.poll;
  r.budget = prof.fixed;
  r.assured = prof.assured;
  r.weight = prof.weight;
  r.maximum = prof.maximum;
  int64_t d1 = std::max<int64_t>(0, static_cast<int64_t>(prof.demand) - prof.fixed);
  int64_t ga = min64(prof.assured, d1);
  int64_t na = min64(prof.non_assured, d1 - ga);
  int64_t g = r.poll + static_cast<int64_t>(prof.fixed) + ga;
  int64_t n = (na * prof.scale) / kScaleOne;
  int64_t room = std::max<int64_t>(0, static_cast<int64_t>(prof.maximum) - g - n);
  int64_t b = (min64(room, d1 - ga - na) * prof.scale) / kScaleOne;
  r.guaranteed = static_cast<uint32_t>(g);
  r.non_assured = static_cast<uint32_t>(n);
  r.best_effort = static_cast<uint32_t>(b);
  // An inactive ID keeps its request fields here, and the engine must ignore them.
  return r;
}

// A request with its class words given directly, fixed words only
Request direct(int terminal, uint32_t guaranteed, uint32_t non_assured, uint32_t best_effort,
               uint32_t weight, uint32_t maximum) {
  Request r;
  r.active = true;
  r.terminal = terminal;
  r.frames_left = 1;
  r.budget = guaranteed;
  r.guaranteed = guaranteed;
  r.non_assured = non_assured;
  r.best_effort = best_effort;
  r.weight = weight;
  r.maximum = maximum;
  return r;
}

// A guaranteed request of fixed and assured words
Request fixed_assured(int terminal, int frames_left, uint32_t fixed, uint32_t assured) {
  Request r = direct(terminal, fixed + assured, 0, 0, 1, 65535);
  r.frames_left = frames_left;
  r.budget = fixed;
  r.assured = assured;
  return r;
}

Request fixed_only(bool active, int terminal, int frames_left, uint32_t budget, bool report_req) {
  Profile prof;
  prof.fixed = budget;
  prof.maximum = 65535;
  return make_request(active, terminal, frames_left, prof, report_req);
}

// Loads: 0 light, 1 best effort over-subscribed, 2 non-assured over-subscribed,
// 3 guaranteed clipped. Low-rate ports take a quarter of the words.
Profile random_profile(std::mt19937_64& rng, int load, bool rate_low) {
  static const uint32_t kFixed[] = {20, 30, 30, 400};
  static const uint32_t kAssured[] = {10, 20, 20, 100};
  static const uint32_t kDemand[] = {200, 700, 900, 900};
  static const uint32_t kNonAssured[] = {60, 40, 400, 100};
  static const uint32_t kMaximum[] = {300, 1200, 1200, 1200};
  const uint32_t quarter = rate_low ? 4 : 1;
  Profile prof;
  prof.fixed = rng() % (kFixed[load] / quarter + 1);
  if (load == 3 && rng() % 20 == 0) prof.fixed = rng() % 200000;
  prof.assured = (rng() % 2) ? rng() % (kAssured[load] / quarter + 1) : 0;
  prof.demand = rng() % (kDemand[load] / quarter + 1);
  prof.non_assured = (rng() % 3) ? rng() % (kNonAssured[load] / quarter + 1) : 0;
  prof.maximum = (rng() % 4 == 0) ? 65535 : rng() % (kMaximum[load] / quarter + 1);
  prof.scale = (rng() % 3 == 0) ? rng() % (kScaleOne + 1) : kScaleOne;
  prof.weight = (rng() % 8 == 0) ? 0 : rng() % 256;
  return prof;
}

void random_port(std::mt19937_64& rng, Pass& pass, int port, int load) {
  PortRegs& regs = pass.regs[port];
  regs.rate_low = rng() % 3 == 0;
  regs.guard = rng() % 16;
  regs.preamble = rng() % 16;
  regs.delimiter = rng() % 8;
  regs.period_log = rng() % 4;
  regs.phase = rng() % 8;
  regs.length = (rng() % 3 == 0) ? 0 : 1 + rng() % 4000;
  static const int kTerminalSpread[] = {8, 32, 128};
  int spread = kTerminalSpread[rng() % 3];
  for (int i = 0; i < kAllocs; i++) {
    bool active = rng() % 10 < 7;
    int interval_log = rng() % 7;
    int interval = 1 << interval_log;
    int pos = rng() % interval;
    Profile prof = random_profile(rng, load, regs.rate_low);
    bool report_req = pos == 0 && rng() % 2 == 0;
    if (pos == 0 && !report_req && rng() % 4 == 0) prof.poll = rng() % 64;
    pass.requests[port][i] =
        make_request(active, rng() % spread, interval - pos, prof, report_req);
  }
}

void hand(Pass& pass, int port, int kind, int alloc, int size) {
  pass.hand.push_back({port, kind, alloc, size, false});
}

// C1: a one-frame ID of 38,000 fixed words beside 127 terminals polled at
// eight frames left. The polls are cut, and their overheads with them.
void case_overhead_polls(Pass& pass, int p) {
  std::vector<Request>& req = pass.requests[p];
  req[0] = fixed_only(true, 0, 1, 38000, false);
  req[0].maximum = 38000;
  for (int t = 1; t < kTerminals; t++) {
    req[t] = fixed_only(true, t, 8, 0, true);
    req[t].maximum = 1;
  }
  // 872 words are left at the cut, which opens 96 terminals of 9 words each
  hand(pass, p, kFallback, 0, 38000);
  hand(pass, p, kFull, 0, 38000);
  pass.hand_counts.push_back({p, kFallback, 97});
  pass.hand_counts.push_back({p, kFull, 97});
}

// C1 at a cut in the assured parts: two terminals with assured words only
// open at the cut, and only the first served fits its overhead.
void case_overhead_assured(Pass& pass, int p) {
  std::vector<Request>& req = pass.requests[p];
  req[10] = fixed_assured(0, 1, 30000, 5000);
  req[20] = fixed_assured(1, 1, 0, 5000);
  req[30] = fixed_assured(2, 1, 0, 5000);
  // Map frame 2 serves 10, 30, 20; 8,872 words are left at the cut
  hand(pass, p, kFallback, 10, 35000);
  hand(pass, p, kFallback, 30, 3864);
  hand(pass, p, kFallback, 20, 0);
}

// C8: the non-assured step has no room after its two reservations, and the
// fill gives its 12 words to a non-assured request ahead of best effort
// served earlier.
void case_fill_classes(Pass& pass, int p) {
  std::vector<Request>& req = pass.requests[p];
  req[100] = direct(0, 38860, 0, 0, 1, 65535);
  req[2] = direct(3, 0, 0, 30, 1, 65535);
  req[5] = direct(1, 0, 30, 0, 1, 65535);
  req[6] = direct(2, 0, 30, 0, 1, 65535);
  // Map frame 2 serves 2, 6, 5: 6 opens its terminal and takes the 4 words left
  hand(pass, p, kFull, 100, 38860);
  hand(pass, p, kFull, 6, 4);
  hand(pass, p, kFull, 5, 0);
  hand(pass, p, kFull, 2, 0);
}

// C8 on a clipped port: the 3 words left by the non-assured step go to a
// guaranteed request above the cut on an open terminal.
void case_fill_guaranteed(Pass& pass, int p) {
  std::vector<Request>& req = pass.requests[p];
  req[100] = fixed_only(true, 0, 1, 38864, false);
  req[101] = fixed_only(true, 1, 2, 100, false);
  req[102] = fixed_only(true, 0, 3, 50, false);
  req[103] = direct(0, 0, 5, 0, 1, 65535);
  hand(pass, p, kFallback, 100, 38864);
  hand(pass, p, kFallback, 101, 0);
  hand(pass, p, kFallback, 102, 0);
  hand(pass, p, kFull, 100, 38864);
  hand(pass, p, kFull, 101, 0);
  hand(pass, p, kFull, 102, 3);
  hand(pass, p, kFull, 103, 5);
}

// C15: IDs 0 to a - 1 of one level over capacity, one of them cut short in
// every frame
constexpr int kRotationIds[] = {4, 3, 8, 2};
constexpr uint32_t kRotationWords[] = {12000, 15000, 5000, 20000};

void case_rotation(Pass& pass, int p) {
  for (int i = 0; i < kRotationIds[p]; i++) {
    pass.requests[p][i] = fixed_only(true, i, 1, kRotationWords[p], false);
  }
}

// Shares at a round boundary: k is exact and every share a whole number
void case_boundary(Pass& pass, int p) {
  std::vector<Request>& req = pass.requests[p];
  req[100] = direct(0, 38792, 0, 0, 1, 65535);
  req[101] = direct(0, 0, 10, 0, 1, 65535);
  req[102] = direct(0, 0, 25, 0, 2, 65535);
  req[103] = direct(0, 0, 50, 0, 5, 65535);
  req[104] = direct(0, 0, 0, 10, 1, 65535);
  hand(pass, p, kFallback, 100, 38792);
  hand(pass, p, kFull, 100, 38792);
  hand(pass, p, kFull, 101, 10);
  hand(pass, p, kFull, 102, 20);
  hand(pass, p, kFull, 103, 50);
  hand(pass, p, kFull, 104, 0);
}

// Both rounds with no weight at all, so the last sweep gives everything
void case_zero_weight(Pass& pass, int p) {
  std::vector<Request>& req = pass.requests[p];
  req[100] = direct(0, 38842, 0, 0, 1, 65535);
  req[101] = direct(0, 0, 20, 0, 0, 65535);
  req[102] = direct(0, 0, 20, 0, 0, 65535);
  // Served 102 then 101 in the order of map frame 2
  hand(pass, p, kFull, 102, 20);
  hand(pass, p, kFull, 101, 10);
}

// Requests equal to the share in both classes
void case_exact(Pass& pass, int p) {
  std::vector<Request>& req = pass.requests[p];
  req[100] = direct(0, 38822, 0, 0, 1, 65535);
  req[101] = direct(0, 0, 8, 0, 1, 65535);
  req[102] = direct(0, 0, 12, 0, 1, 65535);
  req[103] = direct(1, 0, 0, 10, 1, 65535);
  req[104] = direct(1, 0, 0, 12, 1, 65535);
  hand(pass, p, kFull, 101, 8);
  hand(pass, p, kFull, 102, 12);
  hand(pass, p, kFull, 103, 10);
  hand(pass, p, kFull, 104, 12);
}

// Words left after two rounds go to unmet non-assured requests before best effort
void case_s5(Pass& pass, int p) {
  std::vector<Request>& req = pass.requests[p];
  req[100] = direct(0, 38772, 0, 0, 1, 65535);
  req[101] = direct(0, 0, 60, 0, 3, 65535);
  req[102] = direct(0, 0, 60, 0, 3, 65535);
  req[103] = direct(0, 0, 60, 0, 1, 65535);
  req[104] = direct(0, 0, 0, 50, 1, 65535);
  // 102 is the first of the three in the order of map frame 2
  hand(pass, p, kFull, 100, 38772);
  hand(pass, p, kFull, 101, 42);
  hand(pass, p, kFull, 102, 44);
  hand(pass, p, kFull, 103, 14);
  hand(pass, p, kFull, 104, 0);
}

// 28 guaranteed terminals beside 100 best-effort-only terminals: no clip
void case_r7(Pass& pass, int p) {
  std::vector<Request>& req = pass.requests[p];
  for (int t = 0; t < 28; t++) {
    req[100 + t] = direct(t, 1375, 0, 0, 1, 65535);
    hand(pass, p, kFallback, 100 + t, 1375);
    hand(pass, p, kFull, 100 + t, 1375);
  }
  for (int t = 28; t < kTerminals; t++) {
    req[100 + t] = direct(t, 0, 0, 50, 1, 65535);
  }
  // Map frames 2 and 3 serve 128 + M, 192 + M, 160 + M and 224 + M first among them
  const int m = static_cast<int>(pass.map_frame);
  hand(pass, p, kFull, 128 + m, 50);
  hand(pass, p, kFull, 192 + m, 50);
  hand(pass, p, kFull, 160 + m, 32);
  hand(pass, p, kFull, 224 + m, 0);
}

// 12 words left under a 12-word overhead: the last open grant below its maximum grows
void case_r10(Pass& pass, int p) {
  pass.regs[p].guard = 6;
  pass.regs[p].preamble = 4;
  pass.regs[p].delimiter = 2;
  std::vector<Request>& req = pass.requests[p];
  req[100] = direct(0, 38000, 0, 0, 1, 65535);
  req[101] = direct(3, 844, 0, 0, 1, 844);
  req[102] = direct(1, 0, 0, 5, 1, 65535);
  hand(pass, p, kFull, 100, 38012);
  hand(pass, p, kFull, 101, 844);
  hand(pass, p, kFull, 102, 0);
}

// Cut in the assured parts: every first part fits, assured words run out
void case_cut_assured(Pass& pass, int p) {
  std::vector<Request>& req = pass.requests[p];
  // Map frame 3 serves 101 and 109 last of the ten
  for (int k = 0; k < 10; k++) req[100 + k] = fixed_assured(k, 1, 3000, 1000);
  for (int k = 0; k < 10; k++) {
    if (k != 1 && k != 9) hand(pass, p, kFallback, 100 + k, 4000);
  }
  hand(pass, p, kFallback, 101, 3800);
  hand(pass, p, kFallback, 109, 3000);
}

// Cut in the first parts of frames_left 2, after the assured words of frames_left 1
void case_cut_first(Pass& pass, int p) {
  std::vector<Request>& req = pass.requests[p];
  for (int k = 0; k < 5; k++) {
    req[100 + k] = fixed_assured(k, 1, 2000, 2000);
    hand(pass, p, kFallback, 100 + k, 4000);
  }
  // Each level-2 terminal opens at the cut, and map frame 3 serves 109 last
  for (int k = 5; k < 15; k++) req[100 + k] = fixed_assured(k, 2, 2000, 500);
  for (int k = 5; k < 15; k++) hand(pass, p, kFallback, 100 + k, k == 9 ? 760 : 2000);
}

// Every ID active on four IDs a terminal; variant picks the load, and each
// load runs at both rates over eight passes
void worst_port(std::mt19937_64& rng, Pass& pass, int p, int index) {
  const int variant = index % 4;
  PortRegs& regs = pass.regs[p];
  regs.rate_low = (index + index / 4) % 2 == 1;
  regs.period_log = 0;
  regs.length = regs.rate_low ? 300 : 1000;
  const int scale = regs.rate_low ? 4 : 1;
  for (int i = 0; i < kAllocs; i++) {
    uint32_t g = 0, n = 0, b = 0;
    switch (variant) {
      case 0:
      case 1:  // guaranteed and non-assured fit, best effort over-subscribed
        g = rng() % (31 / scale + 1);
        n = rng() % 5;
        b = (20 + rng() % 181) / scale;
        break;
      case 2:  // non-assured over-subscribed
        g = rng() % 31;
        n = 50 + rng() % 251;
        b = rng() % 100;
        break;
      default:  // guaranteed clipped
        g = (rng() % 201) / scale;
        n = rng() % 100;
        b = rng() % 100;
        break;
    }
    Request r = direct((i / 4) % kTerminals, g, n, b, 1 + rng() % 255, 65535);
    r.frames_left = 1 + rng() % 64;
    pass.requests[p][i] = r;
  }
}

void scenario(const std::string& test, std::mt19937_64& rng, Pass& pass, int index) {
  for (int p = 0; p < kPorts; p++) {
    pass.regs[p] = PortRegs();
    pass.requests[p].assign(kAllocs, Request());
  }
  if (test == "load") {
    for (int p = 0; p < kPorts; p++) {
      pass.regs[p].rate_low = false;
      for (int i = 0; i < kAllocs; i++) {
        int interval_log = rng() % 7;
        int interval = 1 << interval_log;
        int pos = rng() % interval;
        Profile prof = random_profile(rng, 1, false);
        pass.requests[p][i] =
            make_request(true, (i / 4) % kTerminals, interval - pos, prof, pos == 0);
      }
    }
    return;
  }
  if (test == "worst") {
    for (int p = 0; p < kPorts; p++) worst_port(rng, pass, p, index % 8);
    return;
  }
  if (test == "overhead") {
    if (index == 0) {
      case_overhead_polls(pass, 0);
      if (kPorts > 1) case_overhead_assured(pass, 1);
      for (int p = 2; p < kPorts; p++) random_port(rng, pass, p, 3);
    } else {
      for (int p = 0; p < kPorts; p++) random_port(rng, pass, p, 3);
    }
    return;
  }
  if (test == "fill-order") {
    if (index == 0) {
      case_fill_classes(pass, 0);
      if (kPorts > 1) case_fill_guaranteed(pass, 1);
      for (int p = 2; p < kPorts; p++) random_port(rng, pass, p, 2);
    } else {
      for (int p = 0; p < kPorts; p++) random_port(rng, pass, p, 1 + index % 3);
    }
    return;
  }
  if (test == "rotation") {
    for (int p = 0; p < kPorts; p++) case_rotation(pass, p);
    return;
  }
  if (test == "clip" && index == 0) {
    // Port 0: A holds 100,000 fixed words per four frames, B 1,000 per frame
    pass.requests[0][5] = fixed_only(true, 10, 4, 100000, true);
    pass.requests[0][9] = fixed_only(true, 20, 1, 1000, false);
    // Port 1: low rate with a quiet window, every ID at one level, served from r
    if (kPorts > 1) {
      pass.regs[1].rate_low = true;
      pass.regs[1].length = 500;
      for (int i = 0; i < kAllocs; i++) {
        pass.requests[1][i] = fixed_only(true, i % 64, 2, 50, false);
      }
    }
    // Port 2: requests fill the room exactly
    if (kPorts > 2) {
      for (int i = 0; i < 10; i++) {
        pass.requests[2][3 * i] = fixed_only(true, i, 1 + i % 3, 3880, false);
      }
    }
    // Port 3: one word over the room, cut at one frame left
    if (kPorts > 3) {
      for (int i = 0; i < 10; i++) {
        pass.requests[3][3 * i] = fixed_only(true, i, 1, i == 0 ? 3881 : 3880, false);
      }
    }
    return;
  }
  if (test == "clip" && index == 1) {
    case_cut_assured(pass, 0);
    if (kPorts > 1) case_cut_first(pass, 1);
    for (int p = 2; p < kPorts; p++) random_port(rng, pass, p, 3);
    return;
  }
  if (test == "share" && index < 2) {
    if (index == 0) {
      case_boundary(pass, 0);
      if (kPorts > 1) case_zero_weight(pass, 1);
      if (kPorts > 2) case_exact(pass, 2);
      if (kPorts > 3) case_s5(pass, 3);
    } else {
      case_r7(pass, 0);
      if (kPorts > 1) case_r10(pass, 1);
      for (int p = 2; p < kPorts; p++) random_port(rng, pass, p, 3);
    }
    return;
  }
  if (test == "share") {
    for (int p = 0; p < kPorts; p++) random_port(rng, pass, p, 1 + (rng() % 2));
    return;
  }
  if (test == "quiet") {
    // Quiet windows with periods and phases at both rates
    for (int p = 0; p < kPorts; p++) {
      pass.regs[p].rate_low = (p + index) % 2 == 1;
      pass.regs[p].period_log = p % 4;
      pass.regs[p].phase = (3 * p + 1) % 8;
      pass.regs[p].length = 100 + 700 * p;
      // A window longer than the frame leaves no room at all
      if (index == 2 && p == 0) pass.regs[p].length = 39000;
      pass.regs[p].guard = 8;
      pass.regs[p].preamble = 12;
      pass.regs[p].delimiter = 4;
      for (int i = 0; i < kAllocs; i++) {
        bool active = rng() % 4 != 0;
        Profile prof = random_profile(rng, (p + index) % 3, pass.regs[p].rate_low);
        pass.requests[p][i] =
            make_request(active, rng() % 40, 1 + rng() % 64, prof, rng() % 2 == 0);
      }
    }
    return;
  }
  for (int p = 0; p < kPorts; p++) {
    random_port(rng, pass, p, static_cast<int>((rng() + p) % 4));
  }
}

// HARNESS
class Bench {
 public:
  Bench(VerilatedContext* context, const std::string& test, uint64_t seed)
      : context_(context), test_(test), rng_(seed), top_(new Vtb_dba(context)) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  int run(int passes, int reset_cycle);

 private:
  void check(bool ok, const char* what, int64_t expected, int64_t seen) {
    checks_++;
    if (!ok) {
      failures_++;
      if (failures_ <= 50) {
        std::printf("FAIL cycle %llu: %s expected %lld seen %lld\n",
                    static_cast<unsigned long long>(cycle_), what,
                    static_cast<long long>(expected), static_cast<long long>(seen));
      }
    }
  }
  void reset(int cycles);
  void tick();
  void start_pass(uint64_t frame);
  void finish_pass();
  void observe();
  void observe_write();
  void observe_done();
  void drive_regs();
  void check_rotation();

  VerilatedContext* context_;
  std::string test_;
  std::mt19937_64 rng_;
  Vtb_dba* top_;
  uint64_t cycle_ = 0;
  int checks_ = 0;
  int failures_ = 0;
  bool have_pass_ = false;
  int pass_index_ = 0;
  int max_pass_cycles_ = 0;
  int max_pass_by_rate_[2] = {-1, -1};
  int minor_grants_ = 0;
  int rounds_seen_ = 0;
  int last_sweeps_giving_ = 0;
  int extensions_ = 0;
  std::map<uint32_t, int> rotation_short_[kPorts][8];  // frames cut short, by map frame
  std::vector<uint32_t> rotation_frames_;
  Pass pass_;
  struct Answer {
    uint64_t cycle;
    Request request;
  };
  std::deque<Answer> answers_;
};

void Bench::reset(int cycles) {
  top_->rst_n = 0;
  top_->answer_valid = 0;
  for (int i = 0; i < cycles; i++) {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    if (i > 0) {
      check(!top_->sweep_valid && !top_->write_valid && !top_->done_valid &&
                !top_->budget_valid && top_->clipped == 0,
            "no output in reset", 0, 1);
    }
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
  }
  answers_.clear();
  top_->clk = 0;
  top_->eval();
  top_->rst_n = 1;
  top_->eval();
}

// With 2^(j-1) < a <= 2^j competing IDs, every run of 2^j map frames from a
// multiple of 2^j cuts each of them short in exactly one frame when a = 2^j
// and in one or two otherwise.
void Bench::check_rotation() {
  int runs_checked = 0;
  for (int p = 0; p < kPorts; p++) {
    const int a = kRotationIds[p];
    int run = 1;
    while (run < a) run *= 2;
    for (uint32_t start : rotation_frames_) {
      if (start % run != 0) continue;
      bool complete = true;
      for (int f = 0; f < run; f++) {
        complete = complete && std::find(rotation_frames_.begin(), rotation_frames_.end(),
                                         start + f) != rotation_frames_.end();
      }
      if (!complete) continue;
      runs_checked++;
      for (int i = 0; i < a; i++) {
        int cut = 0;
        for (int f = 0; f < run; f++) {
          auto found = rotation_short_[p][i].find(start + f);
          if (found != rotation_short_[p][i].end()) cut += found->second;
        }
        std::printf("port %d ID %d: cut short in %d of map frames %u to %u\n", p, i, cut, start,
                    start + run - 1);
        if (a == run) {
          check(cut == 1, "cut short once per run", 1, cut);
        } else {
          check(cut >= 1 && cut <= 2, "cut short once or twice per run", 1, cut);
        }
      }
    }
  }
  check(runs_checked >= kPorts, "rotation runs checked", kPorts, runs_checked);
}

void Bench::drive_regs() {
  for (int p = 0; p < kPorts; p++) {
    const PortRegs& r = pass_.regs[p];
    auto set_bit = [](auto& field, int index, uint64_t value, int width) {
      uint64_t mask = ((1ull << width) - 1) << (index * width);
      field = (field & ~mask) | ((value << (index * width)) & mask);
    };
    uint64_t rate = top_->regs_rate_low;
    set_bit(rate, p, r.rate_low, 1);
    top_->regs_rate_low = rate;
    uint64_t guard = top_->regs_guard;
    set_bit(guard, p, r.guard, 8);
    top_->regs_guard = guard;
    uint64_t preamble = top_->regs_preamble;
    set_bit(preamble, p, r.preamble, 8);
    top_->regs_preamble = preamble;
    uint64_t delimiter = top_->regs_delimiter;
    set_bit(delimiter, p, r.delimiter, 8);
    top_->regs_delimiter = delimiter;
    uint64_t period = top_->regs_quiet_period_log;
    set_bit(period, p, r.period_log, 3);
    top_->regs_quiet_period_log = period;
    uint64_t phase = top_->regs_quiet_phase;
    set_bit(phase, p, r.phase, 7);
    top_->regs_quiet_phase = phase;
    uint64_t length = top_->regs_quiet_length;
    set_bit(length, p, r.length, 16);
    top_->regs_quiet_length = length;
  }
}

void Bench::start_pass(uint64_t frame) {
  pass_ = Pass();
  pass_.frame = frame;
  pass_.map_frame = static_cast<uint32_t>(frame + 2);
  scenario(test_, rng_, pass_, pass_index_);
  for (int p = 0; p < kPorts; p++) {
    model_port(pass_, p, pass_.expect[p]);
    pass_.swept[p].assign(kAllocs, false);
    pass_.budget_seen[p].assign(kAllocs, false);
    pass_.full_fallback[p].assign(kAllocs, false);
    for (int k = 0; k < 2; k++) {
      pass_.slot_seen[p][k].assign(pass_.expect[p].records[k].size(), false);
    }
  }
  drive_regs();
  have_pass_ = true;
}

void Bench::finish_pass() {
  if (!have_pass_) return;
  check(pass_.sweeps == kPorts * kAllocs, "sweeps in pass", kPorts * kAllocs, pass_.sweeps);
  check(pass_.budgets == kPorts * kAllocs, "budget writes in pass", kPorts * kAllocs,
        pass_.budgets);
  check(pass_.fallback_dones == kPorts, "fallback dones", kPorts, pass_.fallback_dones);
  check(pass_.full_dones == kPorts, "full dones", kPorts, pass_.full_dones);
  for (int p = 0; p < kPorts; p++) {
    check(pass_.clipped_seen[p] == pass_.expect[p].clipped, "clipped", pass_.expect[p].clipped,
          pass_.clipped_seen[p]);
  }
  for (const HandCheck& h : pass_.hand) {
    check(h.seen == (h.size > 0), h.kind == kFull ? "worked full grant present"
                                                   : "worked fallback grant present",
          h.size > 0, h.seen);
  }
  for (const HandCount& h : pass_.hand_counts) {
    int written = 0;
    for (bool seen : pass_.slot_seen[h.port][h.kind]) written += seen ? 1 : 0;
    check(written == h.records, "worked record count", h.records, written);
  }
  if (test_ == "rotation") {
    // Exactly one ID of each port is cut short, and its count is kept per run of 2^j frames
    for (int p = 0; p < kPorts; p++) {
      int short_ids = 0;
      for (int i = 0; i < kRotationIds[p]; i++) {
        if (pass_.full_fallback[p][i]) continue;
        short_ids++;
        rotation_short_[p][i][pass_.map_frame]++;
      }
      check(short_ids == 1, "one ID cut short", 1, short_ids);
    }
    rotation_frames_.push_back(pass_.map_frame);
  }
  check(static_cast<int>(top_->pass_cycles) == pass_.last_done_cycle, "pass cycles",
        pass_.last_done_cycle, top_->pass_cycles);
  check(pass_.last_done_cycle >= 0 && pass_.last_done_cycle < kPassTarget,
        "pass inside target", kPassTarget, pass_.last_done_cycle);
  if (pass_.last_done_cycle > max_pass_cycles_) max_pass_cycles_ = pass_.last_done_cycle;
  int rate = pass_.regs[0].rate_low ? 1 : 0;
  if (pass_.last_done_cycle > max_pass_by_rate_[rate]) {
    max_pass_by_rate_[rate] = pass_.last_done_cycle;
  }
  std::printf("pass for frame %llu: fallback maps at %d, full maps at %d cycles;",
              static_cast<unsigned long long>(pass_.frame), pass_.last_fallback_cycle,
              pass_.last_done_cycle);
  static const char* kModes[] = {"-", "one", "rounds"};
  for (int p = 0; p < kPorts; p++) {
    const PortMap& map = pass_.expect[p];
    std::printf(" port %d %s%s/%s%s/ext %lld/%zu,%zu rec%s", p, kModes[map.non_assured.mode],
                map.non_assured.last_sweep_gave ? "+last" : "", kModes[map.best_effort.mode],
                map.best_effort.last_sweep_gave ? "+last" : "",
                static_cast<long long>(map.extension), map.records[kFallback].size(),
                map.records[kFull].size(), map.clipped ? " clipped" : "");
    if (map.non_assured.mode == 2) rounds_seen_++;
    if (map.best_effort.mode == 2) rounds_seen_++;
    if (map.non_assured.last_sweep_gave || map.best_effort.last_sweep_gave) {
      last_sweeps_giving_++;
    }
    if (map.extension > 0) extensions_++;
  }
  std::printf("\n");
  have_pass_ = false;
  pass_index_++;
}

void Bench::observe_write() {
  int p = top_->write_port;
  int kind = top_->write_fallback ? kFallback : kFull;
  int slot = top_->write_slot;
  check(p < kPorts, "write port in range", 1, 0);
  if (p >= kPorts) return;
  const PortMap& map = pass_.expect[p];
  const std::vector<Record>& records = map.records[kind];
  check(!pass_.done_seen[p][kind], "write before done", 0, 1);
  check(kind == kFallback || pass_.fallback_dones == kPorts, "full after every fallback", 1, 0);
  bool in_range = slot < static_cast<int>(records.size());
  check(in_range, "slot in range", static_cast<int64_t>(records.size()), slot);
  if (in_range) {
    const Record& rec = records[slot];
    check(!pass_.slot_seen[p][kind][slot], "slot once", 0, 1);
    pass_.slot_seen[p][kind][slot] = true;
    check(top_->write_alloc == rec.alloc, "record alloc", rec.alloc, top_->write_alloc);
    check(top_->write_terminal == rec.terminal, "record terminal", rec.terminal,
          top_->write_terminal);
    check(top_->write_start == rec.start, "record start", rec.start, top_->write_start);
    check(top_->write_size == rec.size, "record size", rec.size, top_->write_size);
    check(top_->write_burst_first == rec.first, "record burst first", rec.first,
          top_->write_burst_first);
    check(top_->write_report_req == rec.report_req, "record report request", rec.report_req,
          top_->write_report_req);
  }
  for (HandCheck& h : pass_.hand) {
    if (h.port == p && h.kind == kind && h.alloc == static_cast<int>(top_->write_alloc)) {
      check(top_->write_size == h.size, "worked grant size", h.size, top_->write_size);
      h.seen = true;
    }
  }
  if (test_ == "rotation" && kind == kFallback && top_->write_alloc < kAllocs &&
      top_->write_size == kRotationWords[p]) {
    pass_.full_fallback[p][top_->write_alloc] = true;
  }
  if (test_ == "clip" && pass_index_ == 0 && p == 0 && top_->write_alloc == 9) {
    check(top_->write_size == 1000, "one-frame ID keeps its words", 1000, top_->write_size);
    minor_grants_++;
  }
}

void Bench::observe_done() {
  int p = top_->done_port;
  int kind = top_->done_fallback ? kFallback : kFull;
  int frame_cycle = top_->frame_cycle;
  check(p < kPorts, "done port in range", 1, 0);
  if (p >= kPorts) return;
  const PortMap& map = pass_.expect[p];
  const PortRegs& regs = pass_.regs[p];
  const std::vector<Record>& records = map.records[kind];
  check(!pass_.done_seen[p][kind], "done once", 0, 1);
  pass_.done_seen[p][kind] = true;
  int written = 0;
  for (bool seen : pass_.slot_seen[p][kind]) written += seen ? 1 : 0;
  check(written == static_cast<int>(records.size()), "records before done",
        static_cast<int64_t>(records.size()), written);
  check(top_->done_count == records.size(), "done count", static_cast<int64_t>(records.size()),
        top_->done_count);
  check(top_->done_rate_low == regs.rate_low, "done rate", regs.rate_low, top_->done_rate_low);
  check(top_->done_quiet_length == map.quiet, "done quiet length", map.quiet,
        top_->done_quiet_length);
  check(top_->done_overhead == map.overhead, "done overhead", map.overhead, top_->done_overhead);
  check(top_->done_delimiter_words == regs.delimiter, "done delimiter words", regs.delimiter,
        top_->done_delimiter_words);
  if (pass_index_ == 0) {
    std::printf("%s map of port %d done at frame cycle %d\n", kind ? "fallback" : "full", p,
                frame_cycle);
  }
  if (kind == kFallback) {
    check(pass_.full_dones == 0, "fallback maps first", 0, pass_.full_dones);
    pass_.fallback_dones++;
    if (pass_.fallback_dones == kPorts) pass_.last_fallback_cycle = frame_cycle;
  } else {
    pass_.full_dones++;
    if (pass_.full_dones == kPorts) pass_.last_done_cycle = frame_cycle;
  }
}

void Bench::observe() {
  int frame_cycle = top_->frame_cycle;
  if (!have_pass_) return;

  // Sweeps, answered four cycles later from the request table
  if (top_->sweep_valid) {
    int p = top_->sweep_port;
    int i = top_->sweep_alloc;
    check(p < kPorts && i < kAllocs, "sweep in range", 1, 0);
    check(top_->map_frame == pass_.map_frame, "sweep map frame", pass_.map_frame,
          top_->map_frame);
    if (pass_.sweeps == 0 && pass_index_ == 0) {
      std::printf("first sweep at frame cycle %d\n", frame_cycle);
    }
    if (p < kPorts && i < kAllocs) {
      check(!pass_.swept[p][i], "sweep once", 0, 1);
      pass_.swept[p][i] = true;
      answers_.push_back({cycle_ + kAnswerLatency, pass_.requests[p][i]});
    }
    pass_.sweeps++;
  }

  if (top_->budget_valid) {
    int p = top_->budget_port;
    int i = top_->budget_alloc;
    check(p < kPorts && i < kAllocs, "budget in range", 1, 0);
    if (p < kPorts && i < kAllocs) {
      check(pass_.swept[p][i], "budget after sweep", 1, 0);
      check(!pass_.budget_seen[p][i], "budget once", 0, 1);
      pass_.budget_seen[p][i] = true;
      check(top_->budget_remaining == pass_.expect[p].remaining[i], "fixed budget left",
            pass_.expect[p].remaining[i], top_->budget_remaining);
      check(top_->budget_assured_remaining == pass_.expect[p].assured_remaining[i],
            "assured budget left", pass_.expect[p].assured_remaining[i],
            top_->budget_assured_remaining);
      check(top_->budget_poll_missed == pass_.expect[p].poll_missed[i], "poll missed",
            pass_.expect[p].poll_missed[i], top_->budget_poll_missed);
    }
    pass_.budgets++;
  }

  if (top_->write_valid) observe_write();
  if (top_->done_valid) observe_done();

  for (int p = 0; p < kPorts; p++) {
    if ((top_->clipped >> p) & 1) {
      check(!pass_.clipped_seen[p], "clipped once", 0, 1);
      pass_.clipped_seen[p] = true;
    }
  }
}

void Bench::tick() {
  top_->clk = 0;
  top_->eval();
  cycle_ = static_cast<uint64_t>(top_->frame_number) * kFrameCycles + top_->frame_cycle;
  if (top_->frame_cycle == 0) {
    finish_pass();
    start_pass(top_->frame_number);
  }
  observe();

  top_->answer_valid = 0;
  if (!answers_.empty() && answers_.front().cycle == cycle_) {
    const Request& r = answers_.front().request;
    top_->answer_valid = 1;
    top_->answer_active = r.active;
    top_->answer_terminal = r.terminal;
    top_->answer_report_req = r.report_req;
    top_->answer_frames_left = r.frames_left;
    top_->answer_poll = r.poll;
    top_->answer_budget = r.budget;
    top_->answer_assured_budget = r.assured;
    top_->answer_guaranteed = r.guaranteed;
    top_->answer_non_assured = r.non_assured;
    top_->answer_best_effort = r.best_effort;
    top_->answer_weight = r.weight;
    top_->answer_maximum = r.maximum;
    answers_.pop_front();
  }
  top_->eval();
  context_->timeInc(1);
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
}

int Bench::run(int passes, int reset_cycle) {
  reset(4);
  if (reset_cycle > 0) {
    // Reset in the middle of the first pass, then run the passes after it
    for (int i = 0; i < reset_cycle; i++) tick();
    have_pass_ = false;
    reset(3);
  }
  uint64_t end = static_cast<uint64_t>(passes) * kFrameCycles;
  for (uint64_t i = 0; i < end; i++) tick();
  finish_pass();

  if (test_ == "clip") {
    check(minor_grants_ == 2, "one-frame ID in both maps", 2, minor_grants_);
  }
  if (test_ == "share") {
    check(rounds_seen_ > 0, "weighted rounds ran", 1, rounds_seen_);
    check(last_sweeps_giving_ > 0, "last sweep gave words", 1, last_sweeps_giving_);
    check(extensions_ > 0, "last open grant extended", 1, extensions_);
  }
  if (test_ == "rotation") check_rotation();
  if (test_ == "worst") {
    check(max_pass_by_rate_[0] >= 0 && max_pass_by_rate_[1] >= 0, "both rates measured", 1, 0);
    std::printf("worst pass end: %d cycles at 9.95328 Gb/s, %d at 2.48832 Gb/s (target %d)\n",
                max_pass_by_rate_[0], max_pass_by_rate_[1], kPassTarget);
  }
  std::printf("longest pass: %d cycles (target %d)\n", max_pass_cycles_, kPassTarget);
  std::printf("dba %s: %d checks, %d failures\n", test_.c_str(), checks_, failures_);
  return (failures_ == 0 && checks_ > 0) ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  std::string test = "random";
  int passes = 6;
  uint64_t seed = 1;
  int reset_cycle = 0;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (std::strncmp(argv[i], "+passes=", 8) == 0) passes = std::atoi(argv[i] + 8);
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (std::strncmp(argv[i], "+reset_cycle=", 13) == 0) reset_cycle = std::atoi(argv[i] + 13);
  }
  int status;
  {
    Bench bench(context, test, seed);
    status = bench.run(passes, reset_cycle);
  }
  delete context;
  return status;
}
