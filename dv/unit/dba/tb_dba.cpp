#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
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
  uint32_t budget = 0;
  uint32_t guaranteed = 0;
};

struct Record {
  bool first = false;
  int terminal = 0;
  int alloc = 0;
  int start = 0;
  int size = 0;
  bool report_req = false;
};

struct PortMap {
  int words = 0;
  int quiet = 0;
  int overhead = 0;
  bool clipped = false;
  std::vector<int64_t> grant;
  std::vector<uint32_t> remaining;
  std::vector<Record> records;  // in slot order
};

struct Pass {
  uint64_t frame = 0;
  uint32_t map_frame = 0;
  PortRegs regs[kPorts];
  std::vector<Request> requests[kPorts];
  PortMap expect[kPorts];
  // observed
  std::vector<bool> swept[kPorts];
  std::vector<bool> budget_seen[kPorts];
  std::vector<bool> slot_seen[kPorts][2];
  bool done_seen[kPorts][2] = {};
  bool clipped_seen[kPorts] = {};
  int sweeps = 0;
  int budgets = 0;
  int full_dones = 0;
  int fallback_dones = 0;
  int last_done_cycle = -1;
};

// REFERENCE MODEL
void model_port(const Pass& pass, int port, PortMap& map) {
  const PortRegs& regs = pass.regs[port];
  const std::vector<Request>& req = pass.requests[port];
  map.words = regs.rate_low ? kWordsLow : kWordsFull;
  map.overhead = regs.guard + regs.preamble + regs.delimiter;
  uint64_t period = 1ull << regs.period_log;
  bool quiet_due = regs.length > 0 &&
                   ((static_cast<uint64_t>(pass.map_frame) - regs.phase) & (period - 1)) == 0;
  map.quiet = quiet_due ? regs.length : 0;

  std::vector<int64_t> want(kAllocs, 0);
  std::vector<bool> terminal_used(kTerminals, false);
  int64_t total = 0;
  for (int i = 0; i < kAllocs; i++) {
    want[i] = req[i].active ? req[i].guaranteed : 0;
    total += want[i];
    if (want[i] > 0) terminal_used[req[i].terminal] = true;
  }
  int64_t used_terminals = 0;
  for (bool used : terminal_used) used_terminals += used ? 1 : 0;
  int64_t room = static_cast<int64_t>(map.words) - map.quiet - used_terminals * map.overhead;

  map.grant.assign(kAllocs, 0);
  if (total <= room) {
    map.clipped = false;
    map.grant = want;
  } else {
    map.clipped = true;
    int64_t running = 0;
    int cut = -1;
    for (int f = 1; f <= 127 && cut < 0; f++) {
      int64_t level_sum = 0;
      for (int i = 0; i < kAllocs; i++) {
        if (req[i].frames_left == f) level_sum += want[i];
      }
      if (running + level_sum > room) {
        cut = f;
      } else {
        running += level_sum;
      }
    }
    int64_t left = room - running;
    if (left < 0) left = 0;
    for (int i = 0; i < kAllocs; i++) {
      if (req[i].frames_left < cut) map.grant[i] = want[i];
    }
    int rotate = static_cast<int>(pass.map_frame % kAllocs);
    for (int k = 0; k < kAllocs; k++) {
      int i = (rotate + k) % kAllocs;
      if (req[i].frames_left != cut) continue;
      int64_t share = want[i] < left ? want[i] : left;
      map.grant[i] = share;
      left -= share;
    }
  }

  map.remaining.assign(kAllocs, 0);
  for (int i = 0; i < kAllocs; i++) {
    int64_t fixed = map.grant[i] - (req[i].report_req ? 1 : 0);
    if (fixed < 0) fixed = 0;
    map.remaining[i] = static_cast<uint32_t>(req[i].budget - fixed);
  }

  map.records.clear();
  int64_t burst = map.quiet;
  for (int t = 0; t < kTerminals; t++) {
    int64_t words = 0;
    for (int i = 0; i < kAllocs; i++) {
      if (req[i].terminal == t) words += map.grant[i];
    }
    if (words == 0) continue;
    int64_t word = burst + map.overhead;
    bool first = true;
    for (int i = 0; i < kAllocs; i++) {
      if (req[i].terminal != t || map.grant[i] == 0) continue;
      Record rec;
      rec.first = first;
      rec.terminal = t;
      rec.alloc = i;
      rec.start = static_cast<int>(word);
      rec.size = static_cast<int>(map.grant[i]);
      rec.report_req = req[i].report_req;
      map.records.push_back(rec);
      word += map.grant[i];
      first = false;
    }
    burst += map.overhead + words;
  }
}

// STIMULUS
Request make_request(bool active, int terminal, int frames_left, uint32_t budget,
                     bool report_req) {
  Request r;
  r.active = active;
  r.terminal = terminal;
  r.frames_left = frames_left;
  r.budget = budget;
  r.report_req = active && report_req;
  r.guaranteed = active ? budget + (r.report_req ? 1 : 0) : 0;
  return r;
}

void random_port(std::mt19937_64& rng, Pass& pass, int port, int mode) {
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
    uint32_t budget = 0;
    switch (mode) {
      case 0: budget = rng() % 40; break;
      case 1: budget = rng() % 150; break;
      case 2: budget = rng() % 400; break;
      default: budget = (rng() % 20 == 0) ? rng() % 200000 : rng() % 100; break;
    }
    bool report_req = pos == 0 && rng() % 2 == 0;
    pass.requests[port][i] =
        make_request(active, rng() % spread, interval - pos, budget, report_req);
  }
}

void scenario(const std::string& test, std::mt19937_64& rng, Pass& pass, int index) {
  for (int p = 0; p < kPorts; p++) {
    pass.regs[p] = PortRegs();
    pass.requests[p].assign(kAllocs, Request());
  }
  if (test == "load") {
    // Every ID active, four IDs on each of the 128 terminals of every port
    for (int p = 0; p < kPorts; p++) {
      pass.regs[p].rate_low = false;
      for (int i = 0; i < kAllocs; i++) {
        int interval_log = rng() % 7;
        int interval = 1 << interval_log;
        int pos = rng() % interval;
        pass.requests[p][i] = make_request(true, (i / 4) % kTerminals, interval - pos,
                                           rng() % 70, pos == 0);
      }
    }
    return;
  }
  if (test == "clip" && index == 0) {
    // Port 0: A holds 100,000 fixed words per four frames, B 1,000 per frame
    pass.requests[0][5] = make_request(true, 10, 4, 100000, true);
    pass.requests[0][9] = make_request(true, 20, 1, 1000, false);
    // Port 1: low rate with a quiet window, every ID at one level, served from r
    if (kPorts > 1) {
      pass.regs[1].rate_low = true;
      pass.regs[1].length = 500;
      for (int i = 0; i < kAllocs; i++) {
        pass.requests[1][i] = make_request(true, i % 64, 2, 50, false);
      }
    }
    // Port 2: requests fill the room exactly
    if (kPorts > 2) {
      for (int i = 0; i < 10; i++) {
        pass.requests[2][3 * i] = make_request(true, i, 1 + i % 3, 3880, false);
      }
    }
    // Port 3: one word over the room, cut at one frame left
    if (kPorts > 3) {
      for (int i = 0; i < 10; i++) {
        pass.requests[3][3 * i] = make_request(true, i, 1, i == 0 ? 3881 : 3880, false);
      }
    }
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
        pass.requests[p][i] = make_request(active, rng() % 40, 1 + rng() % 64,
                                           rng() % (pass.regs[p].rate_low ? 30 : 120),
                                           rng() % 2 == 0);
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
  int minor_grants_ = 0;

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
  void drive_regs();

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
    for (int k = 0; k < 2; k++) {
      pass_.slot_seen[p][k].assign(pass_.expect[p].records.size(), false);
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
  check(static_cast<int>(top_->pass_cycles) == pass_.last_done_cycle, "pass cycles",
        pass_.last_done_cycle, top_->pass_cycles);
  check(pass_.last_done_cycle >= 0 && pass_.last_done_cycle < kPassTarget,
        "pass inside target", kPassTarget, pass_.last_done_cycle);
  if (pass_.last_done_cycle > max_pass_cycles_) max_pass_cycles_ = pass_.last_done_cycle;
  std::printf("pass for frame %llu: %d cycles, clipped ports", 
              static_cast<unsigned long long>(pass_.frame), pass_.last_done_cycle);
  for (int p = 0; p < kPorts; p++) {
    if (pass_.expect[p].clipped) std::printf(" %d", p);
  }
  std::printf(", records");
  for (int p = 0; p < kPorts; p++) {
    std::printf(" %zu", pass_.expect[p].records.size());
  }
  std::printf("\n");
  have_pass_ = false;
  pass_index_++;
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
      check(top_->budget_remaining == pass_.expect[p].remaining[i], "budget remaining",
            pass_.expect[p].remaining[i], top_->budget_remaining);
    }
    if (pass_.budgets == 0 && pass_index_ == 0) {
      std::printf("first budget write at frame cycle %d\n", frame_cycle);
    }
    pass_.budgets++;
  }

  if (top_->write_valid) {
    int p = top_->write_port;
    int kind = top_->write_fallback ? 1 : 0;
    int slot = top_->write_slot;
    check(p < kPorts, "write port in range", 1, 0);
    if (p < kPorts) {
      const PortMap& map = pass_.expect[p];
      check(!pass_.done_seen[p][kind], "write before done", 0, 1);
      check(kind == 1 || pass_.fallback_dones == kPorts, "full after every fallback", 1, 0);
      bool in_range = slot < static_cast<int>(map.records.size());
      check(in_range, "slot in range", static_cast<int64_t>(map.records.size()), slot);
      if (in_range) {
        const Record& rec = map.records[slot];
        check(!pass_.slot_seen[p][kind][slot], "slot once", 0, 1);
        pass_.slot_seen[p][kind][slot] = true;
        check(top_->write_alloc == rec.alloc, "record alloc", rec.alloc, top_->write_alloc);
        check(top_->write_terminal == rec.terminal, "record terminal", rec.terminal,
              top_->write_terminal);
        check(top_->write_start == rec.start, "record start", rec.start, top_->write_start);
        check(top_->write_size == rec.size, "record size", rec.size, top_->write_size);
        check(top_->write_burst_first == rec.first, "record burst first", rec.first,
              top_->write_burst_first);
        check(top_->write_report_req == rec.report_req, "record report request",
              rec.report_req, top_->write_report_req);
      }
      if (test_ == "clip" && pass_index_ == 0 && p == 0 && top_->write_alloc == 9) {
        check(top_->write_size == 1000, "one-frame ID keeps its words", 1000, top_->write_size);
        minor_grants_++;
      }
    }
  }

  if (top_->done_valid) {
    int p = top_->done_port;
    int kind = top_->done_fallback ? 1 : 0;
    check(p < kPorts, "done port in range", 1, 0);
    if (p < kPorts) {
      const PortMap& map = pass_.expect[p];
      const PortRegs& regs = pass_.regs[p];
      check(!pass_.done_seen[p][kind], "done once", 0, 1);
      pass_.done_seen[p][kind] = true;
      int written = 0;
      for (bool seen : pass_.slot_seen[p][kind]) written += seen ? 1 : 0;
      check(written == static_cast<int>(map.records.size()), "records before done",
            static_cast<int64_t>(map.records.size()), written);
      check(top_->done_count == map.records.size(), "done count",
            static_cast<int64_t>(map.records.size()), top_->done_count);
      check(top_->done_rate_low == regs.rate_low, "done rate", regs.rate_low,
            top_->done_rate_low);
      check(top_->done_quiet_length == map.quiet, "done quiet length", map.quiet,
            top_->done_quiet_length);
      check(top_->done_overhead == map.overhead, "done overhead", map.overhead,
            top_->done_overhead);
      check(top_->done_delimiter_words == regs.delimiter, "done delimiter words",
            regs.delimiter, top_->done_delimiter_words);
      if (pass_index_ == 0) {
        std::printf("%s map of port %d done at frame cycle %d\n", kind ? "fallback" : "full", p,
                    frame_cycle);
      }
      if (kind == 1) {
        check(pass_.full_dones == 0, "fallback maps first", 0, pass_.full_dones);
        pass_.fallback_dones++;
      } else {
        pass_.full_dones++;
        if (pass_.full_dones == kPorts) pass_.last_done_cycle = frame_cycle;
      }
    }
  }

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
    top_->answer_budget = r.budget;
    top_->answer_guaranteed = r.guaranteed;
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
