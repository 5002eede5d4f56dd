// Unit test of ask_tl against a reference model of the grant path in the interface specification.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_tl.h"
#include "verilated.h"

namespace {

constexpr int kFrameCycles = 38880;
constexpr int kTerminals = 128;
constexpr int kAllocs = 512;
constexpr int kQueueDepth = 16;   // drift and ranging event queues
constexpr int kReadAhead = 4;     // handover records read ahead of the framer
constexpr int kRowDelay = 5;      // an outcome due in T reaches its row and the drift queue in T + 5
int port_under_test = 0;
constexpr int kBadTerminal = 7;    // never answers while granted
constexpr int kWobblyTerminal = 9; // alternates between on time and one word late
constexpr int kRowLatency = 12;    // cycles an outcome may take to reach the terminal row

enum Outcome { kNone = 0, kOnTime = 1, kOutOfWindow = 2, kMissing = 3 };

struct Record {
  int alloc = 0;
  int start = 0;
  int size = 0;
  bool report_req = false;
  bool burst_first = false;
  int terminal = 0;
};

struct Burst {
  int terminal = 0;
  int begin = 0;      // B
  int delimiter = 0;  // D
};

struct Map {
  bool fallback = false;
  bool rate_low = false;
  int quiet = 0;
  int guard = 0;
  int preamble = 0;
  int delimiter = 0;
  int tolerance = 0;
  int strobe_offset = 0;
  int report_lag = 0;
  std::vector<Record> records;
  std::vector<Burst> bursts;
  int words() const { return rate_low ? kFrameCycles / 4 : kFrameCycles; }
  int overhead() const { return guard + preamble + delimiter; }
  // first and last cycle of word w, from the frame start
  long first_cycle(long w) const { return rate_low ? 4 * w : w; }
  long last_cycle(long w) const { return rate_low ? 4 * w + 3 : w; }
};

struct Grant {
  int alloc;
  int size;
  bool report_req;
};

struct TerminalGrants {
  int terminal;
  std::vector<Grant> grants;
};

// One pass frame of the script, which builds the map two frames ahead.
struct Plan {
  int done_mode = 0;  // 0 full in time, 1 full late, 2 fallback at the deadline cycle, 3 no done
  bool rate_low = false;
  int quiet = 0;
  int guard = 4;
  int preamble = 3;
  int delimiter = 1;
  int tolerance = 4;
  int strobe_offset = 4;
  int report_lag = 64;
  int terminals = 12;
  int size_min = 20;
  int size_max = 300;
  int deadline = 34000;
  int handover = 36000;
  int fault_limit = 3;
  double ready = 0.7;
  bool full_done_edge = false;  // full done exactly one cycle before the deadline
  int drift_limit = 0;
  double read_rate = 0.02;      // chance per cycle of reading each event queue
  double read_at_push = 0.3;    // chance of a read in the cycle of a push
  int ranging_reports = 2;      // reports in the quiet window of this frame's map
  bool stall_handover = false;  // framer holds ready low from this handover past the next one
};

struct Report {
  int tag;
  int word;
};

struct BurstState {
  long tau = 0;  // cycle at which the outcome is taken
  int span_end = 0;
  bool seen = false;
  bool on_time = false;
  int offset = 0;  // of the latest on-time report
  bool closed = false;
};

struct FrameDelim {
  std::vector<BurstState> bursts;
};

struct Row {
  int fault_count = 0;
  int last_outcome = 0;
  bool suppressed = false;
  int offset = 0;
  bool drift = false;
};

struct DriftEvent {
  int terminal, frame, offset;
  uint32_t word() const {
    return 0x80000000u | (uint32_t)terminal << 24 | (uint32_t)(frame & 0xff) << 16 | ((uint32_t)offset & 0xffff);
  }
};

struct RangingEvent {
  int frame, word;
  uint32_t value() const { return 0x80000000u | (uint32_t)(frame & 0x7fff) << 16 | (uint32_t)word; }
};

struct WriteEvent {
  int port;
  bool fallback;
  int slot;
  Record record;
};

struct DoneEvent {
  int port;
  bool fallback;
  int count;
  bool rate_low;
  int quiet;
  int overhead;
  int delimiter;
};

struct GrantOut {
  int alloc, start, size;
  bool report_req, quiet, last, fallback;
};

struct Charge {
  int alloc, tag, words;
  bool report_req;
};

class Harness {
 public:
  Harness(VerilatedContext* context, Vtb_tl* top, unsigned seed, int frames)
      : context_(context), top_(top), rng_(seed), queue_rng_(seed * 7919 + 13), frames_(frames) {}

  // Runs from a reset. A run stopped early leaves the DUT mid-traffic for the next reset.
  int run(long stop_at);

 private:
  VerilatedContext* context_;
  Vtb_tl* top_;
  std::mt19937 rng_;
  std::mt19937 queue_rng_;  // event queue reads and extra reports, apart from the main script
  int frames_;
  long cycle_ = 0;
  long end_ = 0;
  long checks_ = 0;
  long failures_ = 0;

  std::vector<Plan> plans_;
  std::map<int, Map> maps_;
  std::map<int, Map> full_maps_;
  std::map<int, Map> fallback_maps_;
  std::map<long, std::vector<WriteEvent>> writes_;
  std::map<long, std::vector<DoneEvent>> dones_;
  std::map<long, Report> reports_;
  std::map<int, FrameDelim> delim_;
  Row rows_[kTerminals];
  std::vector<long> outcome_times_[kTerminals];
  bool bad_terminal_fixed_ = false;

  std::deque<GrantOut> expected_grants_;
  std::deque<Charge> expected_charges_;
  long charge_deadline_ = -1;
  long pass_late_expected_ = -1;
  int pass_late_seen_ = 0;
  std::vector<long> fault_expected_;
  std::vector<long> fault_seen_;
  std::vector<long> ranging_expected_;
  std::vector<long> ranging_seen_;
  std::map<long, std::vector<DriftEvent>> drift_pushes_;
  std::map<long, std::vector<RangingEvent>> ranging_pushes_;
  std::deque<DriftEvent> drift_queue_;
  std::deque<RangingEvent> ranging_queue_;
  long drift_dropped_ = 0;
  long ranging_dropped_ = 0;
  std::vector<long> drift_expected_;
  std::vector<long> drift_seen_;
  std::vector<long> cut_expected_;
  std::vector<long> cut_seen_;
  std::vector<char> strobe_at_;
  std::vector<int> window_at_;
  bool frame_rate_low_ = false;

  // configuration bus
  struct CfgOp {
    long at;
    bool write;
    int table;
    int index;
    bool expect_ack;
  };
  std::deque<CfgOp> cfg_ops_;
  bool cfg_busy_ = false;
  CfgOp cfg_current_{};
  long cfg_since_ = 0;
  Row cfg_expected_{};

  // coverage of the required cases
  std::map<std::string, long> cover_;

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  bool queue_chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(queue_rng_) < p; }

  void check(bool ok, const char* what, long expected, long seen) {
    ++checks_;
    if (!ok) {
      ++failures_;
      if (failures_ <= 50) {
        std::printf("FAIL cycle %ld: %s expected %ld seen %ld\n", cycle_, what, expected, seen);
      }
    }
  }

  void make_plans();
  Map place(const Plan& plan, const std::vector<TerminalGrants>& terms, bool fallback);
  void build_pass(int frame);
  void select_map(int frame);
  void start_frame(int frame);
  void make_reports(int frame);
  void model_report(long c, const Report& report);
  void model_outcomes(long c);
  void apply_outcome(long c, int terminal, int outcome, int frame, int offset);
  void event_queues();
  bool stalled(int fn, int fc) const;
  void schedule_cfg(int frame);
  bool outcome_near(long c, long margin) const;
  bool terminal_outcome_near(int terminal, long c, long margin) const;
  void add_report(long at, int tag, int word);
  void tick();
};

void Harness::make_plans() {
  plans_.assign(frames_ + 2, Plan{});
  for (int n = 0; n < frames_ + 2; ++n) {
    Plan& p = plans_[n];
    if (n >= frames_) {
      p.done_mode = 3;  // the stand-in stops, so the last selections are empty maps
      continue;
    }
    p.terminals = uniform(8, 24);
    p.drift_limit = (n * 7) % 6;
    switch (n) {
      case 1:
        p.quiet = 300;
        p.terminals = 20;
        break;
      case 2:
        p.done_mode = 1;  // full late, fallback selected
        break;
      case 3:
        p.done_mode = 3;  // neither, empty map
        break;
      case 4:
        p.rate_low = true;
        p.quiet = 100;
        p.size_max = 120;
        p.full_done_edge = true;
        break;
      case 5:
        p.rate_low = true;
        p.done_mode = 2;  // fallback done in the deadline cycle is late too
        break;
      case 6:
        // short bursts with wide windows that overlap, several open at word 0
        p.guard = 1;
        p.preamble = 1;
        p.delimiter = 1;
        p.tolerance = 40;
        p.strobe_offset = 30;
        p.size_min = 1;
        p.size_max = 6;
        p.terminals = 60;
        p.ready = 1.0;
        p.handover = 38000;
        break;
      case 7:
        p.terminals = 90;
        p.size_min = 2;
        p.size_max = 12;
        p.report_lag = 1024;
        p.deadline = 20000;
        break;
      case 8:
        p.rate_low = true;
        p.quiet = 40;
        p.report_lag = 300;
        p.guard = 8;
        p.preamble = 12;
        p.delimiter = 4;
        p.tolerance = 6;
        p.strobe_offset = 0;
        break;
      case 9:
        p.report_lag = 0;
        p.quiet = 1000;
        break;
      case 10:
        p.done_mode = 1;
        p.ready = 0.3;
        break;
      case 12:
        p.stall_handover = true;
        break;
      case 14:
        // handover from the active role, cut at the rotation a frame later
        p.handover = kFrameCycles - 1;
        p.stall_handover = true;
        break;
      case 15:
        p.handover = kFrameCycles - 1;
        break;
      default:
        if (n > 10) {
          p.rate_low = chance(0.3);
          p.quiet = chance(0.5) ? uniform(1, 400) : 0;
          p.report_lag = uniform(0, 200);
          p.done_mode = chance(0.2) ? 1 : 0;
        }
        break;
    }
  }
  // Drift and ranging events pile up without reads, then meet reads on a full queue.
  for (int n = 4; n <= 6 && n < frames_; ++n) {
    plans_[n].drift_limit = 1;
    plans_[n].read_rate = 0.0;
    plans_[n].read_at_push = 0.0;
  }
  for (int n = 7; n <= 8 && n < frames_; ++n) {
    plans_[n].read_rate = 0.0;
    plans_[n].read_at_push = 1.0;
  }
  if (frames_ > 10) {
    plans_[8].ranging_reports = 24;  // map of frame 10, read in frame 10
    plans_[9].read_rate = 0.0;
    plans_[9].read_at_push = 0.0;
    plans_[9].ranging_reports = 24;  // map of frame 11
    plans_[10].read_rate = 0.0;
    plans_[10].read_at_push = 0.0;
    plans_[11].read_rate = 0.0;
    plans_[11].read_at_push = 1.0;
    plans_[11].drift_limit = 1;
  }
}

Map Harness::place(const Plan& plan, const std::vector<TerminalGrants>& terms, bool fallback) {
  Map map;
  map.fallback = fallback;
  map.rate_low = plan.rate_low;
  map.quiet = plan.quiet;
  map.guard = plan.guard;
  map.preamble = plan.preamble;
  map.delimiter = plan.delimiter;
  int word = plan.quiet;
  for (const TerminalGrants& t : terms) {
    Burst burst{t.terminal, word, word + plan.guard + plan.preamble};
    map.bursts.push_back(burst);
    int start = word + map.overhead();
    bool first = true;
    for (const Grant& g : t.grants) {
      Record r;
      r.alloc = g.alloc;
      r.start = start;
      r.size = g.size;
      r.report_req = g.report_req;
      r.burst_first = first;
      r.terminal = t.terminal;
      map.records.push_back(r);
      start += g.size;
      first = false;
    }
    word = start;
  }
  if (word > map.words()) {
    std::printf("harness error: map of %d words exceeds the frame\n", word);
    std::exit(2);
  }
  return map;
}

// The allocation engine stand-in: a full and a fallback map for frame + 2, written during frame.
void Harness::build_pass(int frame) {
  const Plan& plan = plans_[frame];
  std::vector<int> pool;
  for (int t = 0; t < kTerminals; ++t) {
    if (!rows_[t].suppressed && t != kBadTerminal && t != kWobblyTerminal) pool.push_back(t);
  }
  std::shuffle(pool.begin(), pool.end(), rng_);
  std::vector<int> chosen(pool.begin(), pool.begin() + std::min<size_t>(plan.terminals, pool.size()));
  if (!rows_[kBadTerminal].suppressed) chosen.push_back(kBadTerminal);
  if (!rows_[kWobblyTerminal].suppressed) chosen.push_back(kWobblyTerminal);
  std::sort(chosen.begin(), chosen.end());

  int budget = (plan.rate_low ? kFrameCycles / 4 : kFrameCycles) - plan.quiet - 64;
  int overhead = plan.guard + plan.preamble + plan.delimiter;
  std::vector<TerminalGrants> full;
  std::vector<TerminalGrants> fallback;
  int used = 0;
  int used_fallback = 0;
  for (int t : chosen) {
    int count = uniform(1, 3);
    std::vector<int> allocs;
    while ((int)allocs.size() < count) {
      int a = t * 4 + uniform(0, 3);
      if (std::find(allocs.begin(), allocs.end(), a) == allocs.end()) allocs.push_back(a);
    }
    std::sort(allocs.begin(), allocs.end());
    TerminalGrants tg{t, {}};
    TerminalGrants fg{t, {}};
    int words = 0;
    for (int a : allocs) {
      Grant g{a, uniform(plan.size_min, plan.size_max), chance(0.3)};
      tg.grants.push_back(g);
      words += g.size;
    }
    if (used + overhead + words > budget) break;
    used += overhead + words;
    full.push_back(tg);
    fg.grants.push_back(Grant{allocs[0], std::max(1, tg.grants[0].size / 2), tg.grants[0].report_req});
    used_fallback += overhead + fg.grants[0].size;
    fallback.push_back(fg);
  }
  full_maps_[frame + 2] = place(plan, full, false);
  fallback_maps_[frame + 2] = place(plan, fallback, true);

  // write schedule, slots shuffled and both maps interleaved with other ports' records
  long base = (long)frame * kFrameCycles;
  std::vector<WriteEvent> events;
  for (int kind = 0; kind < 2; ++kind) {
    const Map& m = kind ? fallback_maps_[frame + 2] : full_maps_[frame + 2];
    for (size_t s = 0; s < m.records.size(); ++s) {
      events.push_back(WriteEvent{port_under_test, kind == 1, (int)s, m.records[s]});
    }
  }
  for (int i = 0; i < 40; ++i) {
    Record junk;
    junk.alloc = uniform(0, 511);
    junk.start = uniform(0, 30000);
    junk.size = uniform(1, 100);
    junk.burst_first = true;
    junk.terminal = uniform(0, 127);
    events.push_back(WriteEvent{(port_under_test + uniform(1, 3)) % 4, chance(0.5), uniform(0, kAllocs - 1), junk});
  }
  std::shuffle(events.begin(), events.end(), rng_);
  long at = base + 1000;
  for (const WriteEvent& e : events) {
    writes_[at].push_back(e);
    at += uniform(1, 3);
  }

  long deadline = base + plan.deadline;
  auto done_of = [&](const Map& m, bool fb) {
    return DoneEvent{port_under_test, fb, (int)m.records.size(), m.rate_low, m.quiet, m.overhead(), m.delimiter};
  };
  const Map& fm = full_maps_[frame + 2];
  const Map& bm = fallback_maps_[frame + 2];
  dones_[at + 10].push_back(DoneEvent{(port_under_test + 2) % 4, false, 3, true, 7, 9, 2});
  switch (plan.done_mode) {
    case 0:
      dones_[at + 20].push_back(done_of(bm, true));
      dones_[plan.full_done_edge ? deadline - 1 : at + 50].push_back(done_of(fm, false));
      // records after the deadline must not reach the selected map
      for (int i = 0; i < 5; ++i) {
        Record junk = fm.records.empty() ? Record{} : fm.records[0];
        junk.size = 9999;
        writes_[deadline + 5 + i].push_back(WriteEvent{port_under_test, false, i, junk});
      }
      break;
    case 1:
      dones_[at + 20].push_back(done_of(bm, true));
      dones_[deadline + 10].push_back(done_of(fm, false));
      break;
    case 2:
      dones_[deadline].push_back(done_of(bm, true));
      dones_[deadline + 40].push_back(done_of(fm, false));
      break;
    default:
      break;
  }
}

// Deadline selection of the map for frame + 2.
void Harness::select_map(int frame) {
  const Plan& plan = plans_[frame];
  Map m;
  bool late = false;
  switch (plan.done_mode) {
    case 0:
      m = full_maps_[frame + 2];
      cover_["full map"]++;
      break;
    case 1:
      m = fallback_maps_[frame + 2];
      late = true;
      cover_["fallback map"]++;
      break;
    default:
      m = Map{};
      m.fallback = true;
      m.rate_low = plan.rate_low;
      late = true;
      cover_["empty map"]++;
      break;
  }
  m.tolerance = plan.tolerance;
  m.strobe_offset = plan.strobe_offset;
  m.report_lag = std::min(plan.report_lag, 1024);
  maps_[frame + 2] = m;
  pass_late_expected_ = late ? cycle_ : -1;
  int tag = (frame + 2) % 4;
  check(expected_charges_.empty(), "charges left from the previous map", 0, (long)expected_charges_.size());
  expected_charges_.clear();
  for (const Record& r : m.records) {
    expected_charges_.push_back(Charge{r.alloc, tag, r.size, r.report_req});
  }
  charge_deadline_ = cycle_ + kAllocs + 8;
}

void Harness::add_report(long at, int tag, int word) {
  if (at >= end_ - 20 || word < 0) return;
  while (reports_.count(at)) ++at;
  reports_[at] = Report{tag, word};
}

// Delimiter reports for the map of this frame, and the outcome cycle of each burst.
void Harness::make_reports(int frame) {
  const Map& m = maps_[frame];
  long base = (long)frame * kFrameCycles;
  FrameDelim& fd = delim_[frame];
  int n = (int)m.bursts.size();
  fd.bursts.assign(n, BurstState{});
  for (int k = 0; k < n; ++k) {
    int end = (k + 1 < n) ? (m.bursts[k].delimiter + m.bursts[k + 1].delimiter) / 2 : m.words() - 1;
    fd.bursts[k].span_end = end;
    fd.bursts[k].tau = base + m.last_cycle(end + m.report_lag);
    outcome_times_[m.bursts[k].terminal].push_back(fd.bursts[k].tau);
  }
  int tag = frame % 4;
  for (int k = 0; k < n; ++k) {
    const Burst& b = m.bursts[k];
    int d = b.delimiter;
    int t = m.tolerance;
    long span_end_cycle = base + m.last_cycle(fd.bursts[k].span_end);
    long lag_cycles = fd.bursts[k].tau - span_end_cycle;
    auto normal = [&](int word) { return base + m.last_cycle(word) + uniform(1, 20); };
    if (b.terminal == kBadTerminal && !bad_terminal_fixed_) continue;
    if (b.terminal == kWobblyTerminal) {
      int word = (frame % 2) ? d + t + 1 : d;
      add_report(normal(word), tag, word);
      continue;
    }
    if (k == n - 1 && chance(0.3)) {
      add_report(base + kFrameCycles - 1, tag, d + uniform(-t, t));
      cover_["report in the last cycle of its frame"]++;
      continue;
    }
    if (k == n - 1 && lag_cycles > 0) {
      // the last burst is reported in the next frame, inside its lag
      add_report(base + kFrameCycles + uniform(0, (int)lag_cycles - 1), tag, d + uniform(-t, t));
      cover_["late report from the last burst"]++;
      continue;
    }
    int pick = uniform(0, 99);
    if (pick < 45) {
      int word = d + uniform(-t, t);
      add_report(normal(word), tag, word);
    } else if (pick < 57) {
      int word = chance(0.5) ? d + t + 1 : d - t - 1;
      add_report(normal(word), tag, word);
      cover_["one word outside the window"]++;
    } else if (pick < 67) {
      cover_["missing burst"]++;
    } else if (pick < 79 && lag_cycles > 1) {
      int word = d + uniform(-t, t);
      add_report(span_end_cycle + uniform(1, (int)lag_cycles), tag, word);
      cover_["late report within the lag"]++;
    } else if (pick < 86) {
      int word = d + uniform(-t, t);
      add_report(fd.bursts[k].tau + uniform(1, 30), tag, word);
      cover_["report after the lag"]++;
    } else if (pick < 90) {
      add_report(normal(d + t + 2), tag, d + t + 2);
      add_report(normal(d + t + 2) + 1, tag, d);
    } else if (pick < 93) {
      // on the last word of the span, and on the first word of the next one
      int end = fd.bursts[k].span_end;
      add_report(normal(end), tag, end);
      if (k + 1 < n) add_report(normal(end + 1), tag, end + 1);
      cover_["report on a span boundary"]++;
    } else if (pick < 96) {
      int word = d + uniform(-t, t);
      long at = fd.bursts[k].tau + (chance(0.5) ? 0 : 1);
      add_report(at, tag, word);
      cover_["report in the outcome cycle"]++;
    } else {
      add_report(normal(d), (tag + 2) % 4, d);
    }
  }
  if (m.quiet > 0) {
    for (int i = 0; i < 2; ++i) {
      int word = uniform(0, m.quiet - 1);
      add_report(base + m.last_cycle(word) + uniform(1, 40), tag, word);
    }
    int extra = frame >= 2 ? plans_[frame - 2].ranging_reports - 2 : 0;
    for (int i = 0; i < extra; ++i) {
      int word = std::uniform_int_distribution<int>(0, m.quiet - 1)(queue_rng_);
      add_report(base + m.last_cycle(word) + 1 + i, tag, word);
    }
    // the latest a report may come, in the last cycle of the next frame
    add_report(base + 2 * kFrameCycles - 1, tag, uniform(0, m.quiet - 1));
    cover_["ranging report at the end of the next frame"]++;
  }
  // a report past the end of the frame, and one for a frame that has not run
  add_report(base + 20000, tag, m.words() + 5);
  add_report(base + 21000, (frame + 1) % 4, 100);
}

void Harness::model_report(long c, const Report& report) {
  int fn = (int)(c / kFrameCycles);
  int frame;
  if (report.tag == fn % 4) {
    frame = fn;
  } else if (report.tag == (fn + 3) % 4) {
    frame = fn - 1;
  } else {
    return;
  }
  if (frame < 0 || !maps_.count(frame)) return;
  const Map& m = maps_[frame];
  if (report.word < m.quiet) {
    ranging_expected_.push_back(c + 1);
    ranging_pushes_[c + 1].push_back(RangingEvent{frame, report.word});
    cover_["report in the quiet window"]++;
    return;
  }
  if (report.word >= m.words() || m.bursts.empty()) return;
  FrameDelim& fd = delim_[frame];
  int owner = 0;
  for (size_t k = 0; k + 1 < m.bursts.size(); ++k) {
    if (report.word > fd.bursts[k].span_end) owner = (int)k + 1;
  }
  BurstState& bs = fd.bursts[owner];
  if (c > bs.tau) return;
  bs.seen = true;
  int d = m.bursts[owner].delimiter;
  if (report.word >= d - m.tolerance && report.word <= d + m.tolerance) {
    bs.on_time = true;
    bs.offset = report.word - d;
  }
}

void Harness::apply_outcome(long c, int terminal, int outcome, int frame, int offset) {
  Row& r = rows_[terminal];
  r.last_outcome = outcome;
  cover_[outcome == kOnTime ? "outcome on time" : outcome == kMissing ? "outcome missing" : "outcome out of window"]++;
  if (outcome == kOnTime) {
    r.fault_count = 0;
    r.offset = offset;
    // DRIFT_LIMIT as it stands when the outcome reaches the row
    long at = c + kRowDelay;
    int limit = plans_[std::min<int>((int)(at / kFrameCycles), frames_ + 1)].drift_limit;
    int size = std::abs(offset);
    if (limit == 0) {
      if (size > 0) cover_["drift check off"]++;
      return;
    }
    if (size == limit - 1) cover_["one word below the drift limit"]++;
    if (size == limit) cover_["drift at the limit"]++;
    if (size == limit + 1) cover_["one word above the drift limit"]++;
    if (size >= limit) {
      r.drift = true;
      cover_[offset < 0 ? "negative drift" : "positive drift"]++;
      drift_pushes_[at].push_back(DriftEvent{terminal, frame, offset});
      if (drift_expected_.empty() || drift_expected_.back() != at + 1) drift_expected_.push_back(at + 1);
    }
    return;
  }
  r.fault_count = std::min(r.fault_count + 1, 255);
  int limit = plans_[std::min<int>((int)(c / kFrameCycles), frames_ + 1)].fault_limit;
  if (limit != 0 && r.fault_count >= limit && !r.suppressed) {
    r.suppressed = true;
    fault_expected_.push_back(c);
    cover_["suppression"]++;
  }
}

void Harness::model_outcomes(long c) {
  int fn = (int)(c / kFrameCycles);
  for (int frame = fn - 1; frame <= fn; ++frame) {
    if (!delim_.count(frame)) continue;
    FrameDelim& fd = delim_[frame];
    const Map& m = maps_[frame];
    for (size_t k = 0; k < fd.bursts.size(); ++k) {
      BurstState& bs = fd.bursts[k];
      if (bs.closed || bs.tau != c) continue;
      bs.closed = true;
      int outcome = bs.on_time ? kOnTime : bs.seen ? kOutOfWindow : kMissing;
      apply_outcome(c, m.bursts[k].terminal, outcome, frame, bs.offset);
    }
  }
}

bool Harness::outcome_near(long c, long margin) const {
  for (const auto& [frame, fd] : delim_) {
    for (const BurstState& bs : fd.bursts) {
      if (bs.tau >= c - margin && bs.tau <= c + margin) return true;
    }
  }
  return false;
}

bool Harness::terminal_outcome_near(int terminal, long c, long margin) const {
  for (long tau : outcome_times_[terminal]) {
    if (tau >= c - margin && tau <= c + margin) return true;
  }
  return false;
}

void Harness::schedule_cfg(int frame) {
  long at = (long)frame * kFrameCycles + 25000;
  while (outcome_near(at, 80)) at += 37;
  int own = kTerminals * port_under_test;
  cfg_ops_.push_back(CfgOp{at, false, 11, own + kBadTerminal, true});
  cfg_ops_.push_back(CfgOp{at + 3, false, 11, own + kWobblyTerminal, true});
  for (int t = 0; t < kTerminals; ++t) {
    cfg_ops_.push_back(CfgOp{at + 6 + t, false, 11, own + t, true});
  }
  // another port's row and another table are left to their owners
  cfg_ops_.push_back(CfgOp{at + 9, false, 11, kTerminals * ((port_under_test + 1) % 4) + 5, false});
  cfg_ops_.push_back(CfgOp{at + 12, true, 8, own + 5, false});
  if (frame == 11) {
    cfg_ops_.push_back(CfgOp{at + 15, true, 11, own + kBadTerminal, true});
    cfg_ops_.push_back(CfgOp{at + 18, false, 11, own + kBadTerminal, true});
  }
}

void Harness::start_frame(int frame) {
  const Plan& plan = plans_[frame];
  top_->regs_rate_low = plan.rate_low;
  top_->regs_tolerance = plan.tolerance;
  top_->regs_strobe_offset = plan.strobe_offset;
  top_->regs_deadline = plan.deadline;
  top_->regs_fault_limit = plan.fault_limit;
  top_->regs_report_lag = plan.report_lag;
  top_->regs_handover_cycle = plan.handover;
  top_->regs_drift_limit = plan.drift_limit;

  // The handover of this frame's map must be complete, unless the framer
  // stalls it or it started in the last cycle of the frame before.
  if (frame > 0 && plans_[frame - 1].handover == kFrameCycles - 1 && !plans_[frame - 1].stall_handover) {
    cover_["handover from the active role"]++;
  } else if (frame > 0 && plans_[frame - 1].stall_handover) {
    cover_["handover stalled past its frame"] += !expected_grants_.empty();
  } else {
    check(expected_grants_.empty(), "handover records outstanding at frame start", 0,
          (long)expected_grants_.size());
    expected_grants_.clear();
  }

  if (frame == 12) bad_terminal_fixed_ = true;

  // expected strobes and windows of this frame
  const Map& m = maps_[frame];
  frame_rate_low_ = m.rate_low;
  strobe_at_.assign(kFrameCycles, 0);
  window_at_.assign(kFrameCycles, -1);
  for (const Burst& b : m.bursts) {
    long w = b.begin + m.strobe_offset;
    if (w < m.words()) strobe_at_[m.first_cycle(w)] = 1;
  }
  size_t k = 0;
  int current = -1;
  for (int w = 0; w < m.words(); ++w) {
    while (k < m.bursts.size() && m.bursts[k].delimiter - m.tolerance <= w) current = (int)k++;
    int term = -1;
    if (current >= 0 && w <= m.bursts[current].delimiter + m.tolerance) term = m.bursts[current].terminal;
    for (long c = m.first_cycle(w); c <= m.last_cycle(w); ++c) window_at_[c] = term;
  }
  for (size_t i = 0; i + 1 < m.bursts.size(); ++i) {
    if (m.bursts[i + 1].delimiter - m.tolerance <= m.bursts[i].delimiter + m.tolerance) {
      cover_["overlapping windows"]++;
      break;
    }
  }
  if (!m.bursts.empty() && m.bursts[0].delimiter - m.tolerance <= 0 && m.bursts.size() > 1 &&
      m.bursts[1].delimiter - m.tolerance <= 0) {
    cover_["several windows open at word 0"]++;
  }
  if (m.rate_low) cover_["low-rate frame"]++;
  if (m.quiet > 0) cover_["quiet window"]++;
  if (frame > 0 && maps_[frame - 1].rate_low != m.rate_low) cover_["rate change"]++;

  make_reports(frame);
  if (frame < frames_) build_pass(frame);
  if (frame >= 2) schedule_cfg(frame);
}

int Harness::run(long stop_at) {
  make_plans();
  maps_[0] = Map{};
  maps_[1] = Map{};
  end_ = (long)(frames_ + 2) * kFrameCycles;

  // reset is asserted with a falling edge so that it acts before the first clock
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->grant_ready = 0;
  top_->drift_pop = 0;
  top_->ranging_pop = 0;
  top_->regs_drift_limit = 0;
  top_->regs_deadline = 34000;
  top_->regs_handover_cycle = 36000;
  top_->eval();
  for (int i = 0; i < 4; ++i) {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }
  top_->rst_n = 1;
  top_->eval();

  // a table access in the first cycle after reset
  cfg_ops_.push_back(CfgOp{0, false, 11, kTerminals * port_under_test + 3, true});

  for (cycle_ = 0; cycle_ < end_; ++cycle_) {
    if (cycle_ == stop_at) {
      std::printf("reset asserted at cycle %ld after %ld checks, %ld failures\n", cycle_, checks_, failures_);
      return failures_ == 0 ? 0 : 1;
    }
    int fn = (int)(cycle_ / kFrameCycles);
    int fc = (int)(cycle_ % kFrameCycles);
    check(top_->frame_cycle == (unsigned)fc, "frame cycle", fc, top_->frame_cycle);
    if (fc == 0) start_frame(fn);
    const Plan& plan = plans_[fn];

    // strobes, windows and rate
    check(top_->rate_low == frame_rate_low_, "rate_low", frame_rate_low_, top_->rate_low);
    check(top_->burst_reset == strobe_at_[fc], "burst_reset", strobe_at_[fc], top_->burst_reset);
    bool open = window_at_[fc] >= 0;
    check(top_->burst_window == open, "burst_window", open, top_->burst_window);
    if (open) check(top_->burst_terminal == (unsigned)window_at_[fc], "burst_terminal", window_at_[fc], top_->burst_terminal);
    if (strobe_at_[fc]) cover_["strobe"]++;

    // suppression as the next pass sees it
    if (fc == 0 && !outcome_near(cycle_ - kRowLatency, kRowLatency)) {
      for (int t = 0; t < kTerminals; ++t) {
        bool s = (top_->suppressed[t / 32] >> (t % 32)) & 1;
        check(s == rows_[t].suppressed, "suppressed bit", rows_[t].suppressed, s);
      }
    }

    // deadline
    if (fc == plan.deadline) select_map(fn);
    if (top_->pass_late) {
      ++pass_late_seen_;
      bool ok = pass_late_expected_ >= 0 && cycle_ > pass_late_expected_ && cycle_ <= pass_late_expected_ + 3;
      check(ok, "pass_late pulse at the deadline", pass_late_expected_, cycle_);
      pass_late_expected_ = -1;
    }
    if (fc == plan.deadline + 10) {
      check(pass_late_expected_ < 0, "pass_late pulse missing", 1, 0);
      pass_late_expected_ = -1;
    }

    // charges
    if (top_->charge_valid) {
      if (expected_charges_.empty()) {
        check(false, "unexpected charge for alloc", -1, top_->charge_alloc);
      } else {
        Charge e = expected_charges_.front();
        expected_charges_.pop_front();
        check(top_->charge_alloc == (unsigned)e.alloc, "charge alloc", e.alloc, top_->charge_alloc);
        check(top_->charge_frame_tag == (unsigned)e.tag, "charge frame_tag", e.tag, top_->charge_frame_tag);
        check(top_->charge_words == (unsigned)e.words, "charge words", e.words, top_->charge_words);
        check(top_->charge_report_req == e.report_req, "charge report_req", e.report_req, top_->charge_report_req);
      }
    }
    if (cycle_ == charge_deadline_) {
      check(expected_charges_.empty(), "charges not finished in ALLOCS_PER_PORT + 8 cycles", 0,
            (long)expected_charges_.size());
    }

    // handover: the map for fn + 1 starts at the handover cycle of fn
    if (fc == plan.handover && maps_.count(fn + 1)) {
      // A handover still running is cut. The framer gets the records read ahead
      // of it and no last, then the next map.
      if (expected_grants_.size() > (size_t)kReadAhead) {
        expected_grants_.resize(kReadAhead);
        // From the active role the cut comes one cycle earlier, at the rotation.
        bool at_rotation = plan.handover == kFrameCycles - 1;
        cut_expected_.push_back(at_rotation ? cycle_ : cycle_ + 1);
        cover_[at_rotation ? "handover cut at the rotation" : "handover cut"]++;
      }
      const Map& m = maps_[fn + 1];
      expected_grants_.push_back(GrantOut{0, 0, m.quiet, false, true, m.records.empty(), m.fallback});
      for (size_t i = 0; i < m.records.size(); ++i) {
        const Record& r = m.records[i];
        expected_grants_.push_back(
            GrantOut{r.alloc, r.start, r.size, r.report_req, false, i + 1 == m.records.size(), m.fallback});
      }
    }
    bool ready = chance(plan.ready);
    if (stalled(fn, fc)) ready = false;
    if (plan.stall_handover && fc >= plan.handover && fc < plan.handover + 5) ready = true;
    top_->grant_ready = ready;
    if (top_->grant_valid && ready) {
      if (expected_grants_.empty()) {
        check(false, "unexpected grant record alloc", -1, top_->grant_alloc);
      } else {
        GrantOut e = expected_grants_.front();
        expected_grants_.pop_front();
        check(top_->grant_alloc == (unsigned)e.alloc, "grant alloc", e.alloc, top_->grant_alloc);
        check(top_->grant_start == (unsigned)e.start, "grant start", e.start, top_->grant_start);
        check(top_->grant_size == (unsigned)e.size, "grant size", e.size, top_->grant_size);
        check(top_->grant_report_req == e.report_req, "grant report_req", e.report_req, top_->grant_report_req);
        check(top_->grant_quiet == e.quiet, "grant quiet", e.quiet, top_->grant_quiet);
        check(top_->grant_last == e.last, "grant last", e.last, top_->grant_last);
        check(top_->grant_fallback == e.fallback, "grant fallback", e.fallback, top_->grant_fallback);
        if (e.last && e.fallback) cover_["fallback handover"]++;
      }
    }

    // allocation engine stand-in
    top_->write_valid = 0;
    top_->done_valid = 0;
    if (writes_.count(cycle_)) {
      std::vector<WriteEvent>& v = writes_[cycle_];
      const WriteEvent& e = v.back();
      top_->write_valid = 1;
      top_->write_port = e.port;
      top_->write_fallback = e.fallback;
      top_->write_slot = e.slot;
      top_->write_burst_first = e.record.burst_first;
      top_->write_terminal = e.record.terminal;
      top_->write_alloc = e.record.alloc;
      top_->write_start = e.record.start;
      top_->write_size = e.record.size;
      top_->write_report_req = e.record.report_req;
      v.pop_back();
      if (!v.empty()) writes_[cycle_ + 1].insert(writes_[cycle_ + 1].end(), v.begin(), v.end());
      writes_.erase(cycle_);
    }
    if (dones_.count(cycle_)) {
      std::vector<DoneEvent>& v = dones_[cycle_];
      const DoneEvent& e = v.back();
      top_->done_valid = 1;
      top_->done_port = e.port;
      top_->done_fallback = e.fallback;
      top_->done_count = e.count;
      top_->done_rate_low = e.rate_low;
      top_->done_quiet_length = e.quiet;
      top_->done_overhead = e.overhead;
      top_->done_delimiter_words = e.delimiter;
      v.pop_back();
      if (!v.empty()) dones_[cycle_ + 1].insert(dones_[cycle_ + 1].end(), v.begin(), v.end());
      dones_.erase(cycle_);
    }

    // delimiter reports and outcomes
    top_->delim_valid = 0;
    if (reports_.count(cycle_)) {
      const Report& r = reports_[cycle_];
      top_->delim_valid = 1;
      top_->delim_frame_tag = r.tag;
      top_->delim_word = r.word;
      model_report(cycle_, r);
      reports_.erase(cycle_);
    }
    model_outcomes(cycle_);
    if (top_->ranging) ranging_seen_.push_back(cycle_);
    if (top_->delim_fault) fault_seen_.push_back(cycle_);
    if (top_->drift) drift_seen_.push_back(cycle_);
    if (top_->handover_cut) cut_seen_.push_back(cycle_);
    event_queues();

    // configuration bus
    if (cfg_busy_) {
      if (top_->cfg_ack) {
        check(cfg_current_.expect_ack, "ack for a row of another owner, index", -1, cfg_current_.index);
        check(!top_->cfg_error, "terminal table error", 0, top_->cfg_error);
        if (!cfg_current_.write && !terminal_outcome_near(cfg_current_.index % kTerminals, cfg_since_, kRowLatency)) {
          long want = cfg_expected_.fault_count | (cfg_expected_.last_outcome << 8) |
                      ((long)cfg_expected_.suppressed << 10) | ((long)(cfg_expected_.offset & 0xffff) << 11) |
                      ((long)cfg_expected_.drift << 27);
          check(top_->cfg_rdata == (unsigned)want, "terminal row", want, top_->cfg_rdata);
          if (cfg_expected_.suppressed) cover_["suppressed row read"]++;
        }
        cfg_busy_ = false;
      } else if (!cfg_current_.expect_ack && cycle_ - cfg_since_ > 6) {
        check(true, "no ack for a row of another owner", 0, 0);
        cfg_busy_ = false;
      }
    }
    top_->cfg_valid = 0;
    if (!cfg_busy_ && !cfg_ops_.empty() && cfg_ops_.front().at <= cycle_ && !top_->cfg_ack) {
      cfg_current_ = cfg_ops_.front();
      cfg_ops_.pop_front();
      cfg_busy_ = true;
      cfg_since_ = cycle_;
    }
    if (cfg_busy_) {
      top_->cfg_valid = 1;
      top_->cfg_write = cfg_current_.write;
      top_->cfg_table = cfg_current_.table;
      top_->cfg_index = cfg_current_.index;
      // the row is sampled in the cycle of the request, away from any outcome of its terminal
      if (cycle_ == cfg_since_) {
        cfg_expected_ = rows_[cfg_current_.index % kTerminals];
        if (cfg_current_.write && cfg_current_.expect_ack) {
          rows_[cfg_current_.index % kTerminals] = Row{};
          cover_["row cleared"]++;
        }
      }
    }
    check(top_->cfg_init_done, "init_done", 1, top_->cfg_init_done);

    tick();
  }

  // pulses that need a match in time
  auto match = [&](std::vector<long> expected, const std::vector<long>& seen, long lo, long hi, const char* what) {
    for (long s : seen) {
      auto it = std::find_if(expected.begin(), expected.end(), [&](long e) { return s >= e + lo && s <= e + hi; });
      check(it != expected.end(), what, -1, s);
      if (it != expected.end()) expected.erase(it);
    }
    for (long e : expected) check(false, what, e, -1);
  };
  match(ranging_expected_, ranging_seen_, 0, 0, "ranging pulse");
  match(fault_expected_, fault_seen_, 1, kRowLatency, "delim_fault pulse");
  match(drift_expected_, drift_seen_, 0, 0, "drift pulse");
  match(cut_expected_, cut_seen_, 0, 0, "handover_cut pulse");
  check(pass_late_seen_ > 0, "pass_late pulses", 1, pass_late_seen_);

  const char* required[] = {"full map", "fallback map", "empty map", "fallback handover", "strobe",
                            "low-rate frame", "quiet window", "rate change", "overlapping windows",
                            "several windows open at word 0", "one word outside the window",
                            "missing burst", "late report within the lag", "report after the lag",
                            "report in the quiet window", "late report from the last burst",
                            "report on a span boundary", "report in the outcome cycle",
                            "report in the last cycle of its frame", "ranging report at the end of the next frame",
                            "outcome on time", "outcome out of window", "outcome missing", "suppression",
                            "suppressed row read", "row cleared", "drift at the limit",
                            "one word below the drift limit", "one word above the drift limit", "negative drift",
                            "positive drift", "drift check off", "drift queue overflow", "ranging queue overflow",
                            "drift read meets push", "ranging read meets push",
                            "drift read meets push on a full queue", "ranging read meets push on a full queue",
                            "drift read of an empty queue", "ranging read of an empty queue",
                            "handover cut", "handover stalled past its frame", "handover cut at the rotation",
                            "handover from the active role"};
  for (const char* name : required) {
    std::printf("cover %-34s %ld\n", name, cover_[name]);
    check(cover_[name] > 0, name, 1, 0);
  }
  std::printf("%s: %ld checks, %ld failures\n", failures_ ? "FAILED" : "PASSED", checks_, failures_);
  return (failures_ == 0 && checks_ > 0) ? 0 : 1;
}

// The framer stalls from just after the marked frame's handover until past the next one.
bool Harness::stalled(int fn, int fc) const {
  if (plans_[fn].stall_handover && fc >= plans_[fn].handover + 5) return true;
  return fn > 0 && plans_[fn - 1].stall_handover && fc < plans_[fn].handover + 20;
}

// Firmware reads of the two event queues, as the register block makes them: a
// read returns the head of its cycle and pops it, and the pushes of the cycle
// land behind.
void Harness::event_queues() {
  int fn = (int)(cycle_ / kFrameCycles);
  const Plan& plan = plans_[std::min(fn, frames_ + 1)];

  uint32_t drift_status = (uint32_t)(drift_dropped_ & 0xffff) << 16 | (uint32_t)drift_queue_.size();
  check(top_->drift_status == drift_status, "DRIFT_STATUS", drift_status, top_->drift_status);
  uint32_t ranging_status = (uint32_t)(ranging_dropped_ & 0xffff) << 16 | (uint32_t)ranging_queue_.size();
  check(top_->ranging_status == ranging_status, "RANGING_STATUS", ranging_status, top_->ranging_status);

  auto drift_push = drift_pushes_.find(cycle_);
  auto ranging_push = ranging_pushes_.find(cycle_);
  bool drift_read = queue_chance(plan.read_rate) || (drift_push != drift_pushes_.end() && queue_chance(plan.read_at_push));
  bool ranging_read =
      queue_chance(plan.read_rate) || (ranging_push != ranging_pushes_.end() && queue_chance(plan.read_at_push));

  top_->drift_pop = 0;
  if (drift_read) {
    uint32_t want = drift_queue_.empty() ? 0 : drift_queue_.front().word();
    check(top_->drift_event == want, "DRIFT_EVENT", want, top_->drift_event);
    top_->drift_pop = top_->drift_event >> 31;
    if (drift_queue_.empty()) {
      cover_["drift read of an empty queue"]++;
    } else {
      if (drift_push != drift_pushes_.end()) cover_["drift read meets push"]++;
      if (drift_push != drift_pushes_.end() && drift_queue_.size() == (size_t)kQueueDepth) {
        cover_["drift read meets push on a full queue"]++;
      }
      drift_queue_.pop_front();
    }
  }
  top_->ranging_pop = 0;
  if (ranging_read) {
    uint32_t want = ranging_queue_.empty() ? 0 : ranging_queue_.front().value();
    check(top_->ranging_event == want, "RANGING_EVENT", want, top_->ranging_event);
    top_->ranging_pop = top_->ranging_event >> 31;
    if (ranging_queue_.empty()) {
      cover_["ranging read of an empty queue"]++;
    } else {
      if (ranging_push != ranging_pushes_.end()) cover_["ranging read meets push"]++;
      if (ranging_push != ranging_pushes_.end() && ranging_queue_.size() == (size_t)kQueueDepth) {
        cover_["ranging read meets push on a full queue"]++;
      }
      ranging_queue_.pop_front();
    }
  }

  if (drift_push != drift_pushes_.end()) {
    for (const DriftEvent& e : drift_push->second) {
      if (drift_queue_.size() < (size_t)kQueueDepth) {
        drift_queue_.push_back(e);
      } else {
        ++drift_dropped_;
        cover_["drift queue overflow"]++;
      }
    }
    drift_pushes_.erase(drift_push);
  }
  if (ranging_push != ranging_pushes_.end()) {
    for (const RangingEvent& e : ranging_push->second) {
      if (ranging_queue_.size() < (size_t)kQueueDepth) {
        ranging_queue_.push_back(e);
      } else {
        ++ranging_dropped_;
        cover_["ranging queue overflow"]++;
      }
    }
    ranging_pushes_.erase(ranging_push);
  }
}

void Harness::tick() {
  top_->eval();
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);
}

// DRIFT WRAP
// Every frame maps all 128 terminals and each reports one word off its
// delimiter, so each outcome is a drift event. Nothing is read, so after the
// first 16 events every event is dropped, and the run goes on until the drop
// count has wrapped.
int drift_wrap(VerilatedContext* context, Vtb_tl* top, int frames) {
  constexpr int kGuard = 4;
  constexpr int kPreamble = 3;
  constexpr int kDelimiter = 1;
  constexpr int kSize = 20;
  constexpr int kTolerance = 4;
  constexpr int kReportLag = 64;
  constexpr int kSpacing = kGuard + kPreamble + kDelimiter + kSize;
  long checks = 0;
  long failures = 0;
  long cycle = 0;
  auto check = [&](bool ok, const char* what, long expected, long seen) {
    ++checks;
    if (!ok && ++failures <= 50) std::printf("FAIL cycle %ld: %s expected %ld seen %ld\n", cycle, what, expected, seen);
  };
  auto tick = [&]() {
    top->eval();
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
    context->timeInc(1);
  };

  // delimiter word and outcome cycle of each burst, from the frame start
  std::vector<int> delimiter(kTerminals);
  std::vector<long> outcome(kTerminals);
  for (int k = 0; k < kTerminals; ++k) delimiter[k] = k * kSpacing + kGuard + kPreamble;
  for (int k = 0; k < kTerminals; ++k) {
    int span_end = k + 1 < kTerminals ? (delimiter[k] + delimiter[k + 1]) / 2 : kFrameCycles - 1;
    outcome[k] = span_end + kReportLag;
  }

  // reset
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->grant_ready = 1;
  top->drift_pop = 0;
  top->ranging_pop = 0;
  top->regs_rate_low = 0;
  top->regs_tolerance = kTolerance;
  top->regs_strobe_offset = 4;
  top->regs_deadline = 34000;
  top->regs_fault_limit = 3;
  top->regs_report_lag = kReportLag;
  top->regs_handover_cycle = 36000;
  top->regs_drift_limit = 1;
  top->eval();
  for (int i = 0; i < 4; ++i) {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }
  top->rst_n = 1;
  top->eval();

  std::map<long, std::vector<uint32_t>> pushes;  // drift events by the cycle they reach the queue
  std::deque<uint32_t> queue;
  long events = 0;
  long dropped = 0;
  long drift_pulses = 0;
  long expected_pulses = 0;
  long wrapped_at = -1;
  long end = (long)(frames + 2) * kFrameCycles;

  for (cycle = 0; cycle < end; ++cycle) {
    int fn = (int)(cycle / kFrameCycles);
    int fc = (int)(cycle % kFrameCycles);
    long base = cycle - fc;
    if (fc == 0) check(top->frame_cycle == 0, "frame cycle", 0, top->frame_cycle);

    // queue status before this cycle's pushes
    uint32_t status = (uint32_t)(dropped & 0xffff) << 16 | (uint32_t)queue.size();
    check(top->drift_status == status, "DRIFT_STATUS", status, top->drift_status);
    if (fc == 0) {
      uint32_t head = queue.empty() ? 0 : queue.front();
      check(top->drift_event == head, "DRIFT_EVENT", head, top->drift_event);
    }
    if (top->drift) ++drift_pulses;

    // map of frame fn + 2, one burst per terminal, written early in frame fn
    top->write_valid = 0;
    top->done_valid = 0;
    if (fn < frames && fc >= 1000 && fc < 1000 + kTerminals) {
      int k = fc - 1000;
      top->write_valid = 1;
      top->write_port = port_under_test;
      top->write_fallback = 0;
      top->write_slot = k;
      top->write_burst_first = 1;
      top->write_terminal = k;
      top->write_alloc = 4 * k;
      top->write_start = k * kSpacing + kGuard + kPreamble + kDelimiter;
      top->write_size = kSize;
      top->write_report_req = 0;
    }
    if (fn < frames && fc == 1200) {
      top->done_valid = 1;
      top->done_port = port_under_test;
      top->done_fallback = 0;
      top->done_count = kTerminals;
      top->done_rate_low = 0;
      top->done_quiet_length = 0;
      top->done_overhead = kGuard + kPreamble + kDelimiter;
      top->done_delimiter_words = kDelimiter;
    }

    // one report per burst of frames 2 on, one word early or late in turn
    top->delim_valid = 0;
    if (fn >= 2 && fn < frames + 2) {
      int k = fc / kSpacing;
      if (k < kTerminals && fc == delimiter[k] + 3) {
        int offset = (k + fn) % 2 ? -1 : 1;
        top->delim_valid = 1;
        top->delim_frame_tag = fn % 4;
        top->delim_word = delimiter[k] + offset;
        long at = base + outcome[k] + kRowDelay;
        uint32_t word = 0x80000000u | (uint32_t)k << 24 | (uint32_t)(fn & 0xff) << 16 | ((uint32_t)offset & 0xffff);
        if (at < end) pushes[at].push_back(word);
      }
    }

    // pushes of this cycle, and a pulse in the next
    auto push = pushes.find(cycle);
    if (push != pushes.end()) {
      for (uint32_t word : push->second) {
        ++events;
        if (queue.size() < (size_t)kQueueDepth) {
          queue.push_back(word);
        } else if (++dropped == 65536) {
          wrapped_at = cycle;
        }
      }
      ++expected_pulses;
      pushes.erase(push);
    }

    tick();
  }

  check(drift_pulses == expected_pulses, "drift pulses", expected_pulses, drift_pulses);
  check(wrapped_at >= 0 && wrapped_at < end - 2 * kFrameCycles, "drop count wrapped a frame before the end", 1,
        wrapped_at);
  std::printf("drift events %ld, dropped %ld (field %ld), wrap at cycle %ld\n", events, dropped, dropped & 0xffff,
              wrapped_at);
  std::printf("%s: %ld checks, %ld failures\n", failures ? "FAILED" : "PASSED", checks, failures);
  return (failures == 0 && checks > 0) ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  unsigned seed = 1;
  int frames = 16;
  std::string test = "grant-path";
  const char* arg = context->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = (unsigned)std::atoi(arg + 6);
  arg = context->commandArgsPlusMatch("frames=");
  if (arg && *arg) frames = std::atoi(arg + 8);
  arg = context->commandArgsPlusMatch("port=");
  if (arg && *arg) port_under_test = std::atoi(arg + 6);
  arg = context->commandArgsPlusMatch("test=");
  if (arg && *arg) test = arg + 6;
  auto top = std::make_unique<Vtb_tl>(context.get());
  int rc = 0;
  if (test == "reset") {
    // reset during a handover with records queued, reports in flight and outcomes pending
    Harness first(context.get(), top.get(), seed, frames);
    rc |= first.run(4L * kFrameCycles + 36010);
  } else if (test == "drift-wrap") {
    int rc = drift_wrap(context.get(), top.get(), frames);
    top->final();
    return rc;
  } else if (test != "grant-path") {
    std::printf("unknown test %s\n", test.c_str());
    return 1;
  }
  Harness harness(context.get(), top.get(), seed + 1, frames);
  rc |= harness.run(-1);
  top->final();
  return rc;
}
