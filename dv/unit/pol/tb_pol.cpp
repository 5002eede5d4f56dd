// Unit test of the policer engine against an exact integer model and an ideal real-valued bucket.
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vask_pol.h"
#include "verilated.h"

namespace {

using u128 = unsigned __int128;

constexpr int kPolicers = 4096;
constexpr int kAggregates = 512;
constexpr int kFracBits = 32;
constexpr int kBucketBits = 56;
constexpr double kClockHz = 311.04e6;
constexpr uint64_t kResultLatency = 8;
constexpr uint64_t kAckBound = 16;
constexpr uint64_t kInitBound = 8192;
constexpr uint32_t kElapsedMax = 1u << 31;
constexpr uint32_t kTblPolCfg = 2;
constexpr uint32_t kTblPolState = 12;
constexpr uint32_t kTblVlan = 1;
constexpr uint32_t kTblAggCfg = 13;
constexpr uint32_t kTblAggState = 14;
constexpr uint64_t kTwoMs = 622080;
constexpr int kReqBits = 1 + 1 + 4 + 16 + 128;
constexpr int kRspBits = 1 + 1 + 1 + 128;
constexpr uint64_t kRateMax = (1ull << 35) - 1;
constexpr uint32_t kBurstMax = (1u << 24) - 1;

enum Color { kGreen = 0, kYellow = 1, kRed = 2 };
const char* kColorName[] = {"green", "yellow", "red", "none"};

struct CfgRow {
  uint64_t cir = 0;
  uint64_t pir = 0;
  uint32_t cbs = 0;
  uint32_t pbs = 0;
  bool red_drop = false;
  bool color_aware = false;  // enable, in an aggregate row
  bool fill = false;
  double real_cir = -1.0;  // exact rate in bytes per cycle, for the ideal bucket
  double real_pir = -1.0;
};

u128 pack_cfg(const CfgRow& r, bool with_fill) {
  u128 row = 0;
  row |= (u128)r.cir;
  row |= (u128)r.pir << 35;
  row |= (u128)r.cbs << 70;
  row |= (u128)r.pbs << 94;
  row |= (u128)(r.red_drop ? 1 : 0) << 118;
  row |= (u128)(r.color_aware ? 1 : 0) << 119;
  if (with_fill) row |= (u128)(r.fill ? 1 : 0) << 120;
  return row;
}

u128 min128(u128 a, u128 b) { return a < b ? a : b; }

std::string hex128(u128 v) {
  char text[40];
  std::snprintf(text, sizeof text, "%016llx%016llx", (unsigned long long)(uint64_t)(v >> 64),
                (unsigned long long)(uint64_t)v);
  return text;
}

// One context of the reference: exact buckets and an ideal real-valued twin
struct Context {
  CfgRow cfg;
  u128 tc = 0;
  u128 tp = 0;
  uint32_t last = 0;
  double ideal_tc = 0.0;
  double ideal_tp = 0.0;
  double ideal_cir = 0.0;
  double ideal_pir = 0.0;
};

struct Outcome {
  Color color;  // final color f
  bool drop;
  bool agg_red;
  bool taken;
  Color vlan_color;  // c1
};

// Policing and hierarchical policing rules of the interface specification
struct Model {
  std::vector<Context> contexts = std::vector<Context>(kPolicers);
  std::vector<Context> aggs = std::vector<Context>(kAggregates);

  static void refill(Context& c, uint32_t t) {
    uint32_t d = t - c.last;
    if (d > kElapsedMax) d = kElapsedMax;
    c.tc = min128(c.tc + (u128)c.cfg.cir * d, (u128)c.cfg.cbs << kFracBits);
    c.tp = min128(c.tp + (u128)c.cfg.pir * d, (u128)c.cfg.pbs << kFracBits);
    c.ideal_tc = std::min(c.ideal_tc + c.ideal_cir * d, (double)c.cfg.cbs);
    c.ideal_tp = std::min(c.ideal_tp + c.ideal_pir * d, (double)c.cfg.pbs);
    c.last = t;
  }

  static void debit(Context& c, Color color, uint32_t length) {
    u128 bytes = (u128)length << kFracBits;
    if (color == kRed) return;
    c.tp -= bytes;
    c.ideal_tp -= length;
    if (color == kGreen) {
      c.tc -= bytes;
      c.ideal_tc -= length;
    }
  }

  Outcome frame(int policer, bool aggregate, int agg, uint32_t t, uint32_t length, bool dei) {
    Context& v = contexts[policer];
    refill(v, t);
    u128 bytes = (u128)length << kFracBits;
    Color c1 = kGreen;
    if (v.tp < bytes) {
      c1 = kRed;
    } else if ((v.cfg.color_aware && dei) || v.tc < bytes) {
      c1 = kYellow;
    }
    Color entry = (c1 == kRed && !v.cfg.red_drop) ? kYellow : c1;
    Context& a = aggs[agg];
    bool taken = aggregate && a.cfg.color_aware;
    Color c2 = entry;
    if (taken) {
      refill(a, t);
      if (entry == kRed || a.tp < bytes) {
        c2 = kRed;
      } else if (entry == kYellow || a.tc < bytes) {
        c2 = kYellow;
      } else {
        c2 = kGreen;
      }
      debit(a, c2, length);
    }
    Color f = c2 > c1 ? c2 : c1;
    debit(v, f, length);
    Outcome out;
    out.color = f;
    out.drop = (c1 == kRed && v.cfg.red_drop) || (taken && c2 == kRed && a.cfg.red_drop);
    out.agg_red = taken && c2 == kRed && entry != kRed;
    out.taken = taken;
    out.vlan_color = c1;
    return out;
  }

  static void configure(Context& c, uint32_t t, const CfgRow& row) {
    refill(c, t);
    c.cfg = row;
    c.cfg.fill = false;
    c.ideal_cir = row.real_cir >= 0.0 ? row.real_cir : std::ldexp((double)row.cir, -kFracBits);
    c.ideal_pir = row.real_pir >= 0.0 ? row.real_pir : std::ldexp((double)row.pir, -kFracBits);
    u128 cap_c = (u128)row.cbs << kFracBits;
    u128 cap_p = (u128)row.pbs << kFracBits;
    if (row.fill) {
      c.tc = cap_c;
      c.tp = cap_p;
      c.ideal_tc = row.cbs;
      c.ideal_tp = row.pbs;
    } else {
      c.tc = min128(c.tc, cap_c);
      c.tp = min128(c.tp, cap_p);
      c.ideal_tc = std::min(c.ideal_tc, (double)row.cbs);
      c.ideal_tp = std::min(c.ideal_tp, (double)row.pbs);
    }
  }
};

struct Request {
  uint32_t table = kTblPolCfg;
  bool write = false;
  uint32_t index = 0;
  CfgRow row;
  u128 raw = 0;  // data for a request that carries no policer row
};

struct Expect {
  uint64_t due;
  Color color;
  bool drop;
  bool agg_red;
  int agg;
};

struct Worst {
  double tc = 0.0;
  double tp = 0.0;
  int reads = 0;
};

// Distance to the previous op on the same row, in op slots
struct OpAges {
  explicit OpAges(int rows) : last(rows, 0), seen(rows, false) {}

  std::vector<uint32_t> last;
  std::vector<bool> seen;
  uint64_t hits[5] = {0, 0, 0, 0, 0};

  void note(int row, uint32_t t) {
    if (seen[row]) {
      uint32_t age = t - last[row];
      if (age <= 8 && age % 2 == 0) ++hits[age / 2];
    }
    seen[row] = true;
    last[row] = t;
  }
};

// The arguments go to the context before the model is built, because the
// model takes its random initial values when it is constructed.
VerilatedContext* with_arguments(VerilatedContext* context, int argc, char** argv) {
  context->commandArgs(argc, argv);
  return context;
}

struct Bench {
  Bench(int argc, char** argv) : top{with_arguments(&context, argc, argv)} {}

  VerilatedContext context;
  Vask_pol top;
  std::mt19937_64 rng{1};
  uint64_t cycle = 0;
  uint32_t now = 0;
  uint32_t jump = 0;
  int checks = 0;
  int failures = 0;
  Model model;
  std::deque<Expect> expected;
  int color_count[3] = {0, 0, 0};

  // Configuration bus
  std::deque<Request> queue;
  bool bus_busy = false;
  Request current;
  uint64_t raised_cycle = 0;
  uint64_t idle_until = 0;
  uint32_t apply_now = 0;
  bool request_bad = false;
  bool init_seen = false;
  bool applied = false;
  bool compare_rdata = false;
  u128 expect_rdata = 0;
  double expect_ideal_tc = 0.0;  // ideal buckets at the slot of a state read
  double expect_ideal_tp = 0.0;
  std::vector<Worst> worst = std::vector<Worst>(kPolicers);

  // Frame op for this cycle
  bool frame_valid = false;
  int frame_policer = 0;
  uint32_t frame_length = 0;
  bool frame_dei = false;
  bool frame_aggregate = false;
  int frame_agg = 0;

  OpAges vlan_ages{kPolicers};
  OpAges agg_ages{kAggregates};

  // Decisions of the aggregate lane
  int taken_count = 0;
  int agg_red_count = 0;
  int agg_drop_count = 0;  // dropped by the aggregate alone
  int worsened_count[3] = {0, 0, 0};  // final color worse than c1, by final color

  // Aggregate rows applied two cycles before and after a frame on the aggregate, by the
  // direction of the PIR change (0 down, 1 up)
  std::vector<uint32_t> agg_write_now = std::vector<uint32_t>(kAggregates, 0);
  std::vector<int> agg_write_rise = std::vector<int>(kAggregates, -1);
  std::vector<uint32_t> agg_frame_now = std::vector<uint32_t>(kAggregates, 0);
  std::vector<bool> agg_frame_seen = std::vector<bool>(kAggregates, false);
  uint64_t row_before_frame[2] = {0, 0};
  uint64_t row_after_frame[2] = {0, 0};

  void check(bool ok, const char* what, const std::string& expected_text,
             const std::string& seen_text) {
    ++checks;
    if (!ok) {
      ++failures;
      if (failures <= 50) {
        std::printf("FAIL cycle %llu (now %u): %s expected %s seen %s\n",
                    (unsigned long long)cycle, now, what, expected_text.c_str(),
                    seen_text.c_str());
      }
    }
  }

  static void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; ++i) {
      int bit = lsb + i;
      words[bit / 32] &= ~(1u << (bit % 32));
      words[bit / 32] |= (uint32_t)((value >> i) & 1u) << (bit % 32);
    }
  }
  static uint64_t get_bits(const uint32_t* words, int lsb, int width) {
    uint64_t value = 0;
    for (int i = 0; i < width; ++i) {
      int bit = lsb + i;
      value |= (uint64_t)((words[bit / 32] >> (bit % 32)) & 1u) << i;
    }
    return value;
  }

  static bool agg_table(uint32_t table) { return table == kTblAggCfg || table == kTblAggState; }
  static bool cfg_table(uint32_t table) { return table == kTblPolCfg || table == kTblAggCfg; }

  bool good_request(const Request& r) const {
    uint32_t rows = agg_table(r.table) ? kAggregates : kPolicers;
    if (r.index >= rows) return false;
    return !((r.table == kTblPolState || r.table == kTblAggState) && r.write);
  }

  void drive() {
    top.timer_pol_now = now;
    if (!bus_busy && !queue.empty() && cycle >= idle_until) {
      current = queue.front();
      queue.pop_front();
      bus_busy = true;
      raised_cycle = cycle;
      applied = false;
      request_bad = current.table != kTblVlan && !good_request(current);
      apply_now = (now + 1 + 3) & ~3u;
    }
    uint32_t* req = top.csr_pol_cfg_req.data();
    std::memset(req, 0, sizeof(uint32_t) * ((kReqBits + 31) / 32));
    if (bus_busy) {
      u128 data = cfg_table(current.table) ? pack_cfg(current.row, true) : current.raw;
      set_bits(req, 0, 64, (uint64_t)data);
      set_bits(req, 64, 64, (uint64_t)(data >> 64));
      set_bits(req, 128, 16, current.index);
      set_bits(req, 144, 4, current.table);
      set_bits(req, 148, 1, current.write ? 1 : 0);
      set_bits(req, 149, 1, 1);
    }
    top.cls_pol_op_valid = frame_valid ? 1 : 0;
    top.cls_pol_op = ((uint64_t)(frame_aggregate ? 1 : 0) << 36) | ((uint64_t)frame_agg << 27) |
                     ((uint64_t)frame_policer << 15) | ((uint64_t)frame_length << 1) |
                     (frame_dei ? 1 : 0);
  }

  // Reference events of this cycle, in cycle order
  void apply_model() {
    if (bus_busy && !applied && current.table != kTblVlan && !request_bad && now == apply_now) {
      applied = true;
      int p = (int)current.index;
      bool agg = agg_table(current.table);
      (agg ? agg_ages : vlan_ages).note(p, now);
      Context& c = agg ? model.aggs[p] : model.contexts[p];
      if (cfg_table(current.table) && current.write) {
        if (agg) {
          int rise = current.row.pir > c.cfg.pir ? 1 : 0;
          if (current.row.pir != c.cfg.pir && agg_frame_seen[p] && now - agg_frame_now[p] == 2) {
            ++row_after_frame[rise];
          }
          agg_write_now[p] = now;
          agg_write_rise[p] = current.row.pir != c.cfg.pir ? rise : -1;
        }
        Model::configure(c, now, current.row);
        compare_rdata = false;
      } else if (cfg_table(current.table)) {
        compare_rdata = true;
        expect_rdata = pack_cfg(c.cfg, false);
      } else {
        Model::refill(c, now);
        compare_rdata = true;
        expect_rdata = ((u128)(now & 0xFFFF) << 112) | (c.tp << kBucketBits) | c.tc;
        expect_ideal_tc = c.ideal_tc;
        expect_ideal_tp = c.ideal_tp;
      }
    }
    if (frame_valid) {
      vlan_ages.note(frame_policer, now);
      if (frame_aggregate) agg_ages.note(frame_agg, now);
      Outcome out = model.frame(frame_policer, frame_aggregate, frame_agg, now, frame_length,
                                frame_dei);
      expected.push_back({cycle + kResultLatency, out.color, out.drop, out.agg_red, frame_agg});
      ++color_count[out.color];
      if (out.taken) {
        ++taken_count;
        if (out.agg_red) ++agg_red_count;
        if (out.drop && !(out.vlan_color == kRed && model.contexts[frame_policer].cfg.red_drop)) {
          ++agg_drop_count;
        }
        if (out.color > out.vlan_color) ++worsened_count[out.color];
        if (agg_write_rise[frame_agg] >= 0 && now - agg_write_now[frame_agg] == 2) {
          ++row_before_frame[agg_write_rise[frame_agg]];
        }
        agg_frame_now[frame_agg] = now;
        agg_frame_seen[frame_agg] = true;
      }
    }
  }

  void sample() {
    bool valid = top.pol_qm_result_valid;
    Color color = (Color)((top.pol_qm_result >> 1) & 3);
    bool drop = top.pol_qm_result & 1;
    int agg = (int)((top.pol_qm_result >> 3) & (kAggregates - 1));
    bool agg_red = (top.pol_qm_result >> 12) & 1;
    bool due = !expected.empty() && expected.front().due == cycle;
    if (due) {
      Expect e = expected.front();
      expected.pop_front();
      check(valid, "result valid", "1", valid ? "1" : "0");
      check(valid && color == e.color, "color", kColorName[e.color],
            kColorName[valid ? color : 3]);
      check(!valid || drop == e.drop, "drop", e.drop ? "1" : "0", drop ? "1" : "0");
      check(!valid || agg_red == e.agg_red, "agg_red", e.agg_red ? "1" : "0", agg_red ? "1" : "0");
      check(!valid || agg == e.agg, "aggregate index", std::to_string(e.agg), std::to_string(agg));
    } else if (valid) {
      check(false, "result valid", "0", "1");
    }

    const uint32_t* rsp = top.pol_csr_cfg_rsp.data();
    if (!init_seen && get_bits(rsp, 130, 1)) {
      // A command raised during the clear gets the first slot after it
      init_seen = true;
      uint32_t first_slot = (now + 1 + 3) & ~3u;
      if (bus_busy && !applied && first_slot > apply_now) apply_now = first_slot;
      if (bus_busy) raised_cycle = cycle;
    }
    bool ack = get_bits(rsp, 129, 1);
    bool error = get_bits(rsp, 128, 1);
    u128 rdata = ((u128)get_bits(rsp, 64, 64) << 64) | get_bits(rsp, 0, 64);
    if (ack) {
      check(bus_busy && current.table != kTblVlan, "acknowledge", "none", "ack");
      if (bus_busy) {
        check(error == request_bad, "error", request_bad ? "1" : "0", error ? "1" : "0");
        if (!request_bad) {
          check(applied, "acknowledge after the maintenance slot", "applied", "early");
          if (compare_rdata) {
            check(rdata == expect_rdata, "table read data", hex128(expect_rdata), hex128(rdata));
            if (current.table == kTblPolState) record_accuracy((int)current.index, rdata);
          }
        }
        bus_busy = false;
        idle_until = cycle + 2 + (rng() % 3);
      }
    } else if (bus_busy) {
      bool silent_owner = current.table == kTblVlan;
      if (silent_owner && cycle - raised_cycle >= kAckBound) {
        check(true, "other table ignored", "", "");
        bus_busy = false;
        idle_until = cycle + 2;
      } else if (cycle - raised_cycle > kAckBound) {
        check(false, "acknowledge within bound", "ack", "none");
        bus_busy = false;
      }
    }
  }

  void record_accuracy(int policer, u128 rdata) {
    double tc = std::ldexp((double)(uint64_t)(rdata & (((u128)1 << kBucketBits) - 1)), -kFracBits);
    double tp = std::ldexp((double)(uint64_t)((rdata >> kBucketBits) & (((u128)1 << kBucketBits) - 1)),
                           -kFracBits);
    Worst& w = worst[policer];
    w.tc = std::max(w.tc, std::fabs(tc - expect_ideal_tc));
    w.tp = std::max(w.tp, std::fabs(tp - expect_ideal_tp));
    ++w.reads;
  }

  void tick() {
    drive();
    apply_model();
    top.clk = 0;
    top.eval();
    sample();
    context.timeInc(1);
    top.clk = 1;
    top.eval();
    context.timeInc(1);
    ++cycle;
    now += 1 + jump;
    jump = 0;
    frame_valid = false;
  }

  // Reset from any state; the first cycle after it may already carry a command
  void reset() {
    // Reset is asserted with a falling edge, so that flops whose random initial
    // state has rst_n low still see the asynchronous reset
    top.rst_n = 1;
    top.eval();
    top.rst_n = 0;
    top.clk = 0;
    top.timer_pol_now = 0;
    top.cls_pol_op_valid = 0;
    top.cls_pol_op = 0;
    std::memset(top.csr_pol_cfg_req.data(), 0, sizeof(uint32_t) * ((kReqBits + 31) / 32));
    top.eval();
    for (int i = 0; i < 4; ++i) {
      bool quiet = !top.pol_qm_result_valid && !get_bits(top.pol_csr_cfg_rsp.data(), 129, 1) &&
                   !get_bits(top.pol_csr_cfg_rsp.data(), 130, 1);
      check(quiet, "outputs low in reset", "0", "1");
      top.clk = 1;
      top.eval();
      top.clk = 0;
      top.eval();
    }
    top.rst_n = 1;
    top.eval();
    top.clk = 1;
    top.eval();
    cycle = 0;
    now = 0;
    model = Model();
    expected.clear();
    bus_busy = false;
    init_seen = false;
    vlan_ages.seen.assign(kPolicers, false);
    agg_ages.seen.assign(kAggregates, false);
    agg_frame_seen.assign(kAggregates, false);
    agg_write_rise.assign(kAggregates, -1);
    frame_valid = false;
  }

  void wait_init() {
    uint64_t start = cycle;
    while (!init_seen && cycle - start < kInitBound) tick();
    check(init_seen, "init_done within 8,192 cycles", "1", "0");
  }

  void frame(int policer, uint32_t length, bool dei, bool aggregate = false, int agg = 0) {
    frame_valid = true;
    frame_policer = policer;
    frame_length = length;
    frame_dei = dei;
    frame_aggregate = aggregate;
    frame_agg = agg;
  }

  bool frame_slot() const { return (now & 3u) == 2; }

  void drain() {
    uint64_t start = cycle;
    while ((bus_busy || !queue.empty() || !expected.empty()) && cycle - start < 100000) tick();
    for (int i = 0; i < 4; ++i) tick();
  }

  void request(uint32_t table, uint32_t index, bool write = false, const CfgRow& row = CfgRow()) {
    Request r;
    r.table = table;
    r.write = write;
    r.index = index;
    r.row = row;
    queue.push_back(r);
  }
  void write_cfg(int policer, const CfgRow& row) { request(kTblPolCfg, policer, true, row); }
  void read_cfg(int policer) { request(kTblPolCfg, policer); }
  void read_state(int policer) { request(kTblPolState, policer); }
  void write_agg(int agg, const CfgRow& row) { request(kTblAggCfg, agg, true, row); }
  void read_agg_cfg(int agg) { request(kTblAggCfg, agg); }
  void read_agg_state(int agg) { request(kTblAggState, agg); }

  void check_ages(const OpAges& ages, const char* what) {
    for (int age = 1; age <= 4; ++age) {
      char text[32];
      std::snprintf(text, sizeof text, "%llu", (unsigned long long)ages.hits[age]);
      check(ages.hits[age] > 0, what, "some", text);
    }
  }

  // New rates for a row, all low or all high, and new bucket sizes
  CfgRow swing_row(const CfgRow& row, bool high, const uint64_t* lows, const uint64_t* highs) {
    CfgRow next = row;
    next.cir = high ? highs[rng() % 3] : lows[rng() % 3];
    next.pir = high ? highs[rng() % 3] : lows[rng() % 3];
    next.cbs = 500 + (uint32_t)(rng() % 8000);
    next.pbs = 500 + (uint32_t)(rng() % 8000);
    return next;
  }

  CfgRow random_row() {
    CfgRow row;
    auto pick_rate = [&]() -> uint64_t {
      switch (rng() % 5) {
        case 0: return 0;
        case 1: return kRateMax;
        case 2: return rng() % (1ull << 28);
        default: return rng() & kRateMax;
      }
    };
    auto pick_size = [&]() -> uint32_t {
      switch (rng() % 5) {
        case 0: return 0;
        case 1: return kBurstMax;
        case 2: return 64 + rng() % 2000;
        default: return (uint32_t)(rng() % (kBurstMax + 1ull));
      }
    };
    row.cir = pick_rate();
    row.pir = pick_rate();
    row.cbs = pick_size();
    row.pbs = pick_size();
    row.red_drop = rng() & 1;
    row.color_aware = rng() & 1;
    row.fill = rng() % 4 == 0;
    return row;
  }

  static void print_ages(const char* what, const OpAges& ages) {
    std::printf("%s at distance 2, 4, 6, 8 cycles: %llu %llu %llu %llu\n", what,
                (unsigned long long)ages.hits[1], (unsigned long long)ages.hits[2],
                (unsigned long long)ages.hits[3], (unsigned long long)ages.hits[4]);
  }

  int finish(const char* name) {
    std::printf("colors: %d green, %d yellow, %d red\n", color_count[0], color_count[1],
                color_count[2]);
    print_ages("ops on one context", vlan_ages);
    if (taken_count > 0) {
      std::printf("aggregate: %d frames taken, %d turned red, %d dropped by it alone, "
                  "%d made yellow and %d made red\n",
                  taken_count, agg_red_count, agg_drop_count, worsened_count[kYellow],
                  worsened_count[kRed]);
      print_ages("aggregate ops", agg_ages);
    }
    std::printf("%s: %d checks, %d failures\n", name, checks, failures);
    if (checks == 0) return 1;
    return failures == 0 ? 0 : 1;
  }
};

// RATES AGAINST THE IDEAL BUCKET
int test_accuracy(Bench& b) {
  const double rates_bps[] = {64e3, 1e6, 10e6, 100e6, 1e9, 10e9};
  const char* rate_names[] = {"64 kb/s", "1 Mb/s", "10 Mb/s", "100 Mb/s", "1 Gb/s", "10 Gb/s"};
  const int count = 6;
  const int base = 16;
  for (int k = 0; k < count; ++k) {
    double pir = rates_bps[k] / 8.0 / kClockHz;
    double cir = pir / 2.0;
    CfgRow row;
    row.pir = (uint64_t)std::floor(std::ldexp(pir, kFracBits));
    row.cir = (uint64_t)std::floor(std::ldexp(cir, kFracBits));
    row.real_pir = pir;
    row.real_cir = cir;
    row.cbs = 16000000;
    row.pbs = 16000000;
    row.red_drop = true;
    row.fill = true;
    b.write_cfg(base + k, row);
  }
  b.drain();

  uint64_t start = b.cycle;
  uint64_t next_read = start + 1000;
  int turn = 0;
  int reader = 0;
  while (b.cycle - start < kTwoMs) {
    if (b.frame_slot()) {
      b.frame(base + turn % count, 64 + (uint32_t)(b.rng() % 1455), b.rng() & 1);
      ++turn;
    }
    if (b.cycle >= next_read && b.queue.empty()) {
      b.read_state(base + reader % count);
      ++reader;
      next_read = b.cycle + 997;
    }
    b.tick();
  }
  for (int k = 0; k < count; ++k) b.read_state(base + k);
  b.drain();

  std::printf("rate        worst |Tc - ideal|  worst |Tp - ideal|  reads\n");
  for (int k = 0; k < count; ++k) {
    const Worst& w = b.worst[base + k];
    std::printf("%-10s  %.3e bytes     %.3e bytes     %d\n", rate_names[k], w.tc, w.tp, w.reads);
    char text[64];
    std::snprintf(text, sizeof text, "%.3e", std::max(w.tc, w.tp));
    b.check(w.tc < 1.0 && w.tp < 1.0 && w.reads > 0, rate_names[k], "below 1 byte", text);
  }
  return b.finish("accuracy");
}

// FORWARDING HAZARDS
int test_hazard(Bench& b) {
  const int x = 7;
  const int y = 8;
  const uint64_t lows[] = {1ull << 28, 1ull << 30, 3ull << 31};
  const uint64_t highs[] = {1ull << 33, 7ull << 32, kRateMax};

  // Frames in every slot while the rates rise and fall
  CfgRow row;
  row.cir = lows[0];
  row.pir = highs[0];
  row.cbs = 3000;
  row.pbs = 6000;
  row.fill = true;
  b.write_cfg(x, row);
  b.drain();
  bool high = false;
  for (int burst = 0; burst < 40; ++burst) {
    uint64_t start = b.cycle;
    while (b.cycle - start < 2000) {
      if (b.frame_slot()) b.frame(x, 64 + (uint32_t)(b.rng() % 200), b.rng() & 1);
      if (b.queue.empty() && !b.bus_busy) {
        high = !high;
        CfgRow next = b.swing_row(row, high, lows, highs);
        next.color_aware = burst & 1;
        next.red_drop = (burst >> 1) & 1;
        next.fill = b.rng() % 8 == 0;
        b.write_cfg(x, next);
        if (b.rng() % 4 == 0) b.read_state(x);
        if (b.rng() % 8 == 0) b.read_cfg(x);
      }
      b.tick();
    }
    for (int i = 0; i < 1000; ++i) b.tick();
  }
  b.drain();

  // Two contexts in random order, so every forwarding distance occurs
  b.write_cfg(y, row);
  b.drain();
  uint64_t start = b.cycle;
  while (b.cycle - start < 60000) {
    if (b.frame_slot() && b.rng() % 4 != 0) {
      b.frame((b.rng() & 1) ? x : y, 64 + (uint32_t)(b.rng() % 300), b.rng() & 1);
    }
    if (b.queue.empty() && !b.bus_busy) {
      int target = (b.rng() & 1) ? x : y;
      switch (b.rng() % 4) {
        case 0: b.read_state(target); break;
        case 1: b.read_cfg(target); break;
        default: {
          CfgRow next = row;
          next.cir = (b.rng() & 1) ? highs[b.rng() % 3] : lows[b.rng() % 3];
          next.pir = (b.rng() & 1) ? highs[b.rng() % 3] : lows[b.rng() % 3];
          next.cbs = 500 + (uint32_t)(b.rng() % 8000);
          next.pbs = 500 + (uint32_t)(b.rng() % 8000);
          next.fill = b.rng() % 8 == 0;
          b.write_cfg(target, next);
        }
      }
    }
    b.tick();
  }
  b.drain();

  // Refused commands
  b.request(kTblPolState, x, true);
  b.request(kTblPolCfg, kPolicers, true);
  b.request(kTblPolCfg, 0xFFFF);
  b.drain();

  b.check_ages(b.vlan_ages, "ops on one context at this distance");
  return b.finish("hazard");
}

// RANDOM OPS ON A FEW CONTEXTS
int test_random(Bench& b) {
  const int pool[] = {0, 1, 2, kPolicers - 1};
  for (int p : pool) b.write_cfg(p, b.random_row());
  b.drain();
  uint64_t start = b.cycle;
  while (b.cycle - start < 300000) {
    if (b.frame_slot() && b.rng() % 10 < 7) {
      b.frame(pool[b.rng() % 4], 64 + (uint32_t)(b.rng() % 9537), b.rng() & 1);
    }
    if (b.queue.empty() && !b.bus_busy && b.rng() % 8 == 0) {
      int target = pool[b.rng() % 4];
      switch (b.rng() % 8) {
        case 0: b.read_cfg(target); break;
        case 1:
        case 2: b.read_state(target); break;
        case 3: b.request(kTblVlan, target, true); break;
        default: b.write_cfg(target, b.random_row());
      }
    }
    b.tick();
  }
  b.drain();
  return b.finish("random");
}

// IDLE PAST THE TIME-STAMP RANGE
// The row under test is a VLAN context, or an aggregate behind an open VLAN.
struct ClampLane {
  bool aggregate;
  int vlan;
  int agg;
};

void write_lane(Bench& b, const ClampLane& lane, const CfgRow& row) {
  if (lane.aggregate) {
    b.write_agg(lane.agg, row);
  } else {
    b.write_cfg(lane.vlan, row);
  }
}

void read_lane_state(Bench& b, const ClampLane& lane) {
  if (lane.aggregate) {
    b.read_agg_state(lane.agg);
  } else {
    b.read_state(lane.vlan);
  }
}

int run_clamp(Bench& b, const ClampLane& lane, const CfgRow& row, const char* name) {
  const uint32_t jumps[] = {3u << 30, 0xFFF00000u, 0u, 1u << 31, (1u << 31) + 4};
  for (uint32_t jump : jumps) {
    // Empty both buckets, then leave the row idle across the jump
    CfgRow empty = row;
    empty.cbs = 0;
    empty.pbs = 0;
    write_lane(b, lane, empty);
    write_lane(b, lane, row);
    b.drain();
    while (!b.frame_slot()) b.tick();
    b.frame(lane.vlan, 64, false, lane.aggregate, lane.agg);
    b.tick();
    b.jump = jump;
    b.tick();
    for (int n = 0; n < 8;) {
      if (b.frame_slot()) {
        b.frame(lane.vlan, 300, false, lane.aggregate, lane.agg);
        ++n;
      }
      b.tick();
    }
    read_lane_state(b, lane);
    b.drain();
  }

  // Idle times from 2^16 to 2^20 cycles with random rates. The refresh walk never leaves a
  // context idle that long, and only such times give the high half of the elapsed time a value
  // and carry across the blocks of the multiplier's final sum. The product stays below the
  // bucket sizes.
  CfgRow wide = row;
  wide.cbs = kBurstMax;
  wide.pbs = kBurstMax;
  for (int trial = 0; trial < 200; ++trial) {
    wide.cir = b.rng() & kRateMax;
    wide.pir = b.rng() & kRateMax;
    CfgRow empty = wide;
    empty.cbs = 0;
    empty.pbs = 0;
    write_lane(b, lane, empty);
    write_lane(b, lane, wide);
    b.drain();
    // A multiple of 4 keeps the phase
    b.jump = ((1u << 16) + (uint32_t)(b.rng() % ((1u << 20) - (1u << 16)))) & ~3u;
    b.tick();
    read_lane_state(b, lane);
    b.drain();
  }
  return b.finish(name);
}

CfgRow clamp_row() {
  CfgRow row;
  row.cir = 1000;
  row.pir = 3000;
  row.cbs = 100000;
  row.pbs = 100000;
  return row;
}

int test_clamp(Bench& b) {
  const ClampLane lane{false, 3, 0};
  CfgRow row = clamp_row();
  b.write_cfg(lane.vlan, row);
  b.drain();
  return run_clamp(b, lane, row, "clamp");
}

// RESET IN MID-TRAFFIC
int test_reset(Bench& b) {
  const int pool[] = {5, 6};
  for (int round = 0; round < 3; ++round) {
    for (int p : pool) b.write_cfg(p, b.random_row());
    b.drain();
    uint64_t start = b.cycle;
    while (b.cycle - start < 5000 + 37 * (uint64_t)round) {
      if (b.frame_slot()) b.frame(pool[b.rng() & 1], 64 + (uint32_t)(b.rng() % 1000), b.rng() & 1);
      if (b.queue.empty() && !b.bus_busy) {
        if (b.rng() & 1) {
          b.read_state(pool[b.rng() & 1]);
        } else {
          b.write_cfg(pool[b.rng() & 1], b.random_row());
        }
      }
      b.tick();
    }
    // Ops and a command are in flight here
    b.queue.clear();
    b.reset();
    b.read_state(pool[round & 1]);
    b.tick();
    b.wait_init();
    b.read_cfg(pool[round & 1]);
    b.drain();
  }
  return b.finish("reset");
}

// AGGREGATE LANE: RANDOM FRAMES AND COMMANDS ON A FEW VLANS AND AGGREGATES
int test_agg_random(Bench& b) {
  const int vlans[] = {0, 1, 2, kPolicers - 1};
  const int aggs[] = {0, 130, kAggregates - 1};
  auto agg_row = [&]() {
    CfgRow row = b.random_row();
    row.color_aware = b.rng() % 5 != 0;
    return row;
  };
  for (int v : vlans) b.write_cfg(v, b.random_row());
  for (int a : aggs) b.write_agg(a, agg_row());
  b.drain();
  uint64_t start = b.cycle;
  while (b.cycle - start < 300000) {
    if (b.frame_slot() && b.rng() % 10 < 8) {
      b.frame(vlans[b.rng() % 4], 64 + (uint32_t)(b.rng() % 9537), b.rng() & 1, b.rng() % 4 != 0,
              aggs[b.rng() % 3]);
    }
    if (b.queue.empty() && !b.bus_busy && b.rng() % 6 == 0) {
      int vlan = vlans[b.rng() % 4];
      int agg = aggs[b.rng() % 3];
      switch (b.rng() % 12) {
        case 0: b.read_cfg(vlan); break;
        case 1: b.read_state(vlan); break;
        case 2: b.write_cfg(vlan, b.random_row()); break;
        case 3: b.read_agg_cfg(agg); break;
        case 4:
        case 5: b.read_agg_state(agg); break;
        case 6: b.request(kTblVlan, vlan, true); break;
        default: b.write_agg(agg, agg_row());
      }
    }
    b.tick();
  }
  b.drain();

  // Refused commands of the aggregate tables
  b.request(kTblAggState, aggs[1], true);
  b.request(kTblAggCfg, kAggregates, true);
  b.request(kTblAggState, 0xFFFF);
  b.drain();

  b.check(b.agg_red_count > 0, "frames turned red by the aggregate", "some", "none");
  b.check(b.agg_drop_count > 0, "frames dropped by the aggregate alone", "some", "none");
  b.check(b.worsened_count[kYellow] > 0, "frames turned yellow by the aggregate", "some", "none");
  return b.finish("agg-random");
}

// AGGREGATE ROWS NEXT TO FRAMES ON THE AGGREGATE
// Frames fill every frame slot, so each aggregate row lands between two of them. The frames
// alternate between two terminals' aggregates on the same VLANs.
int test_agg_hazard(Bench& b) {
  const int vlan_x = 7;
  const int vlan_y = 8;
  const int agg_near = 3;
  const int agg_far = 131;
  const uint64_t lows[] = {1ull << 28, 1ull << 30, 3ull << 31};
  const uint64_t highs[] = {1ull << 33, 7ull << 32, kRateMax};

  CfgRow wide;
  wide.cir = 1ull << 34;
  wide.pir = kRateMax;
  wide.cbs = 20000;
  wide.pbs = 40000;
  wide.red_drop = false;
  wide.fill = true;
  b.write_cfg(vlan_x, wide);
  CfgRow tight = wide;
  tight.cir = 1ull << 31;
  tight.pir = 1ull << 32;
  tight.cbs = 4000;
  tight.pbs = 8000;
  tight.red_drop = true;
  b.write_cfg(vlan_y, tight);
  CfgRow row;
  row.cir = lows[0];
  row.pir = highs[0];
  row.cbs = 3000;
  row.pbs = 6000;
  row.color_aware = true;
  row.fill = true;
  b.write_agg(agg_near, row);
  b.write_agg(agg_far, row);
  b.drain();

  bool high = false;
  for (int burst = 0; burst < 40; ++burst) {
    uint64_t start = b.cycle;
    while (b.cycle - start < 2000) {
      if (b.frame_slot()) {
        int agg = (b.rng() % 3 != 0) ? agg_near : agg_far;
        b.frame((b.rng() & 1) ? vlan_x : vlan_y, 64 + (uint32_t)(b.rng() % 300), b.rng() & 1,
                b.rng() % 8 != 0, agg);
      }
      if (b.queue.empty() && !b.bus_busy) {
        high = !high;
        CfgRow next = b.swing_row(row, high, lows, highs);
        next.color_aware = b.rng() % 6 != 0;
        next.red_drop = (burst >> 1) & 1;
        next.fill = b.rng() % 8 == 0;
        b.write_agg((b.rng() % 4 != 0) ? agg_near : agg_far, next);
        switch (b.rng() % 8) {
          case 0: b.read_agg_state(agg_near); break;
          case 1: b.read_agg_cfg(agg_near); break;
          case 2: b.write_cfg(vlan_y, (b.rng() & 1) ? tight : wide); break;
          default: break;
        }
      }
      b.tick();
    }
    for (int i = 0; i < 1000; ++i) b.tick();
  }
  b.drain();

  b.check_ages(b.agg_ages, "aggregate ops at this distance");
  const char* direction[] = {"falling", "rising"};
  for (int rise = 0; rise < 2; ++rise) {
    std::printf("%s PIR: %llu rows two cycles after a frame, %llu two cycles before one\n",
                direction[rise], (unsigned long long)b.row_after_frame[rise],
                (unsigned long long)b.row_before_frame[rise]);
    b.check(b.row_after_frame[rise] > 0, "row applied just after a frame", "some", "none");
    b.check(b.row_before_frame[rise] > 0, "row applied just before a frame", "some", "none");
  }
  return b.finish("agg-hazard");
}

// AGGREGATE IDLE PAST THE TIME-STAMP RANGE
int test_agg_clamp(Bench& b) {
  const ClampLane lane{true, 4, 77};
  CfgRow open;
  open.cir = kRateMax;
  open.pir = kRateMax;
  open.cbs = kBurstMax;
  open.pbs = kBurstMax;
  open.fill = true;
  b.write_cfg(lane.vlan, open);
  CfgRow row = clamp_row();
  row.color_aware = true;
  b.write_agg(lane.agg, row);
  b.drain();
  return run_clamp(b, lane, row, "agg-clamp");
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  std::string test = "random";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
  }
  bench.reset();
  bench.wait_init();
  int status;
  if (test == "accuracy") {
    status = test_accuracy(bench);
  } else if (test == "hazard") {
    status = test_hazard(bench);
  } else if (test == "clamp") {
    status = test_clamp(bench);
  } else if (test == "reset") {
    status = test_reset(bench);
  } else if (test == "random") {
    status = test_random(bench);
  } else if (test == "agg-random") {
    status = test_agg_random(bench);
  } else if (test == "agg-hazard") {
    status = test_agg_hazard(bench);
  } else if (test == "agg-clamp") {
    status = test_agg_clamp(bench);
  } else {
    std::printf("unknown test %s\n", test.c_str());
    status = 1;
  }
  bench.top.final();
  return status;
}
