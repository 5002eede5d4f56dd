// Unit test of the VLAN classifier: frame slots, lookups and the visibility of table writes.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <vector>
#include "Vask_cls.h"
#include "verilated.h"

struct Row { uint32_t bits = 0; };
struct Exp { uint64_t due; bool drop; uint32_t vid, port, terminal, len, dei, first, count, tag; };
struct Write { uint64_t visible_from; uint32_t vid, bits; };

static void set_bits(uint32_t* w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; ++i) { int b = lsb + i; w[b/32] &= ~(1u << (b%32)); w[b/32] |= (uint32_t)((v >> i) & 1) << (b%32); }
}
static uint64_t get_bits(const uint32_t* w, int lsb, int width) {
  uint64_t v = 0; for (int i = 0; i < width; ++i) { int b = lsb + i; v |= (uint64_t)((w[b/32] >> (b%32)) & 1) << i; } return v;
}

int main(int argc, char** argv) {
  VerilatedContext ctx; ctx.commandArgs(argc, argv);
  // policers in the build: a VLAN row naming one at or above this is refused
  uint32_t policers = 4096;
  const char* arg = ctx.commandArgsPlusMatch("policers=");
  if (arg && *arg) policers = (uint32_t)std::atoi(arg + 10);
  int refusals = 0, refusal_edges = 0;
  int aggregate_ops[2] = {0, 0};  // ops checked with the VLAN row's aggregate bit clear and set
  Vask_cls top{&ctx};
  std::mt19937_64 rng(5);
  uint64_t cycle = 0; int checks = 0, fails = 0;
  std::vector<uint32_t> table(4096, 0);   // as seen by lookups
  std::deque<Write> pending;
  std::vector<Write> history;
  auto row_at = [&](uint32_t vid, uint64_t when) { uint32_t r = 0; for (auto& w : history) if (w.vid == vid && w.visible_from <= when) r = w.bits; return r; };
  std::multimap<uint64_t, Exp> exp;
  int next_free[4] = {0,0,0,0};
  uint64_t port_next_e[4] = {0,0,0,0};
  // desc pulses scheduled: cycle -> per port
  struct Pulse { uint64_t at; int port; uint32_t vid, len, dei, first, count, tag, terminal; };
  std::deque<Pulse> pulses[4];
  // bus
  bool busy = false; bool refused = false; uint64_t raised = 0; bool wr = false; uint32_t idx = 0, data = 0; uint64_t idle_until = 0;
  bool init_seen = false;
  auto fail = [&](const char* what, uint64_t e, uint64_t s) { ++fails; if (fails < 30) printf("FAIL cycle %llu %s exp %llx seen %llx\n", (unsigned long long)cycle, what, (unsigned long long)e, (unsigned long long)s); };
  top.ing_cls_desc_valid = 0; std::memset(top.csr_cls_cfg_req.data(), 0, 20); top.rst_n = 0; top.clk = 0; top.eval(); for (int i=0;i<3;++i){top.clk=1;top.eval();top.clk=0;top.eval();} top.rst_n = 1; top.eval(); top.clk=1; top.eval();
  uint64_t init_cycle = 0;
  const uint64_t kEnd = 200000;
  for (cycle = 0; cycle < kEnd; ++cycle) {
    uint32_t now = (uint32_t)cycle;
    top.timer_cls_now = now;
    // schedule frames: each port ends a frame every >=16 cycles (random gaps)
    uint32_t* d = top.ing_cls_desc.data();
    std::memset(d, 0, sizeof(uint32_t) * 11);
    top.ing_cls_desc_valid = 0;
    for (int p = 0; p < 4; ++p) {
      if (cycle >= port_next_e[p] + 3 && cycle > 100) {
        uint64_t E = cycle - 3;
        Pulse q{cycle, p, (uint32_t)(rng() % 16), 64 + (uint32_t)(rng() % 9000), (uint32_t)(rng() & 1), (uint32_t)(rng() % 8192), (uint32_t)(rng() % 256), (uint32_t)(rng() % 4), (uint32_t)(rng() % 128)};
        port_next_e[p] = E + 16 + (rng() % 3 == 0 ? rng() % 40 : 0);
        top.ing_cls_desc_valid |= 1u << p;
        int base = p * 84;
        // frame_desc_t MSB first: port2 term7 alloc9 vid12 pcp3 dei1 tag2 len14 first13 last13 count8
        set_bits(d, base + 0, 8, q.count);
        set_bits(d, base + 8, 13, 0x1abc & 0x1fff);
        set_bits(d, base + 21, 13, q.first);
        set_bits(d, base + 34, 14, q.len);
        set_bits(d, base + 48, 2, q.tag);
        set_bits(d, base + 50, 1, q.dei);
        set_bits(d, base + 51, 3, 5);
        set_bits(d, base + 54, 12, q.vid);
        set_bits(d, base + 66, 9, 77);
        set_bits(d, base + 75, 7, q.terminal);
        set_bits(d, base + 82, 2, p);
        uint64_t S = E + 4; while (S % 16 != (uint64_t)(4 * p)) ++S;
        // row as seen at S: apply writes visible by S
        uint32_t row = table[q.vid];
        for (auto& w : pending) if (w.visible_from <= S && w.vid == q.vid) row = w.bits;
        bool ready = init_seen && S >= init_cycle;
        bool drop = !ready || !((row >> 30) & 1);
        exp.insert({S + 2, {S + 2, drop, q.vid, (uint32_t)p, q.terminal, q.len, q.dei, q.first, q.count, q.tag | (row << 2)}});
      }
    }
    // retire pending writes
    while (!pending.empty() && pending.front().visible_from <= cycle) { table[pending.front().vid] = pending.front().bits; pending.pop_front(); }
    // bus
    uint32_t* r = top.csr_cls_cfg_req.data(); std::memset(r, 0, sizeof(uint32_t) * 5);
    if (!busy && init_seen && cycle >= idle_until && rng() % 4 == 0) {
      busy = true; raised = cycle; wr = rng() % 3 != 0; idx = (uint32_t)(rng() % 16); if (rng() % 20 == 0) idx = 4096 + rng() % 100;
      data = (uint32_t)rng();
      // policer field: in range, on either side of the build's limit, or anywhere
      switch (rng() % 4) {
        case 0: data = (data & ~0xfffu) | (uint32_t)(rng() % policers); break;
        case 1: data = (data & ~0xfffu) | (policers - 1 + (uint32_t)(rng() % 2)) % 4096; break;
        default: break;
      }
      refused = wr && (data & 0xfff) >= policers;
      if (wr && idx < 4096 && !refused) { pending.push_back({raised + 2, idx, data}); history.push_back({raised + 2, idx, data}); }
    }
    if (busy) { set_bits(r, 0, 32, data); set_bits(r, 128, 16, idx); set_bits(r, 144, 4, 1); set_bits(r, 148, 1, wr); set_bits(r, 149, 1, 1); }
    top.clk = 0; top.eval();
    const uint32_t* rsp = top.cls_csr_cfg_rsp.data();
    if (!init_seen && get_bits(rsp, 130, 1)) { init_seen = true; init_cycle = cycle; printf("init_done at %llu\n", (unsigned long long)cycle); }
    if (busy && get_bits(rsp, 129, 1)) {
      ++checks; bool err = get_bits(rsp, 128, 1); bool want_err = idx >= 4096 || refused;
      if (err != want_err) fail("error", want_err, err);
      if (refused && idx < 4096) { ++refusals; if ((data & 0xfff) == policers) ++refusal_edges; }
      if (!wr && idx < 4096) { uint32_t want = table[idx]; for (auto& w : pending) if (w.vid == idx && w.visible_from <= cycle) want = w.bits; ++checks; uint32_t got = (uint32_t)get_bits(rsp, 0, 32); if (got != want) fail("read", want, got); }
      if (cycle - raised > 8) fail("ack late", 8, cycle - raised);
      busy = false; idle_until = cycle + 2;
    }
    // outputs
    bool dv = top.cls_qm_desc_valid;
    if (!exp.empty() && exp.begin()->first == cycle) {
      Exp e = exp.begin()->second; exp.erase(exp.begin()); ++checks;
      uint32_t row = row_at(e.vid, cycle - 2); uint32_t tag = e.tag & 3;
      bool ready = init_seen && cycle - 2 >= init_cycle; e.drop = !ready || !((row >> 30) & 1);
      const uint32_t* o = top.cls_qm_desc.data();
      // cls_desc_t: drop1 vid12 port2 queue8 group5 class3 rpcp1 rdei1 tag2 len14 first13 count8 = 70
      if (!dv) fail("desc valid", 1, 0);
      else {
        uint64_t drop = get_bits(o, 69, 1), vid = get_bits(o, 57, 12), port = get_bits(o, 55, 2), q = get_bits(o, 47, 8), g = get_bits(o, 42, 5), tc = get_bits(o, 39, 3), rp = get_bits(o, 38, 1), rd = get_bits(o, 37, 1), tg = get_bits(o, 35, 2), len = get_bits(o, 21, 14), first = get_bits(o, 8, 13), cnt = get_bits(o, 0, 8);
        if (drop != e.drop) fail("drop", e.drop, drop);
        if (vid != e.vid || port != e.port || tg != tag || len != e.len || first != e.first || cnt != e.count) fail("desc fields", e.vid, vid);
        if (!e.drop) {
          if (q != ((row >> 12) & 0xff) || g != ((row >> 20) & 31) || tc != ((row >> 25) & 7) || rd != ((row >> 28) & 1) || rp != ((row >> 29) & 1)) fail("row fields", row, (q << 12));
          if (!top.cls_pol_op_valid) fail("op valid", 1, 0);
          else {
            // pol_op_t MSB first: aggregate1 agg9 policer12 length14 dei1 = 37
            uint64_t op = top.cls_pol_op;
            uint32_t pol = (op >> 15) & 0xfff, l = (op >> 1) & 0x3fff, dei = op & 1;
            uint32_t agg = (op >> 27) & 0x1ff, aggregate = (op >> 36) & 1;
            if (pol != (row & 0xfff) || l != e.len || dei != e.dei) fail("op", row & 0xfff, pol);
            // The aggregate is 128 * port + terminal whatever the row's aggregate bit.
            if (aggregate != (row >> 31)) fail("op aggregate bit", row >> 31, aggregate);
            if (agg != 128 * e.port + e.terminal) fail("op aggregate index", 128 * e.port + e.terminal, agg);
            ++aggregate_ops[row >> 31];
          }
          if (top.cls_csr_vlan_invalid) fail("invalid pulse", 0, 1);
        } else {
          if (top.cls_pol_op_valid) fail("op on drop", 0, 1);
          if (!top.cls_csr_vlan_invalid) fail("invalid pulse", 1, 0);
        }
      }
    } else if (dv) fail("unexpected desc", 0, 1);
    ctx.timeInc(1);
    top.clk = 1; top.eval(); ctx.timeInc(1);
  }
  printf("policers %u: %d writes refused, %d naming exactly the first missing policer\n", policers, refusals,
         refusal_edges);
  if (policers < 4096 && (refusals == 0 || refusal_edges == 0)) fail("refused writes seen", 1, 0);
  printf("ops checked: %d with the aggregate bit clear, %d with it set\n", aggregate_ops[0], aggregate_ops[1]);
  if (aggregate_ops[0] == 0 || aggregate_ops[1] == 0) fail("ops with both aggregate bits", 1, 0);
  printf("classifier: %d checks, %d failures\n", checks, fails);
  top.final();
  return fails || !checks;
}
