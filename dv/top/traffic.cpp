#include "traffic.h"

#include <algorithm>
#include <cstdio>

#include "harness.h"

namespace ask {

uint64_t send_frame(Harness& harness, int port, FrameSpec spec, uint32_t idle_before) {
  spec.id = next_frame_id();
  std::vector<uint8_t> bytes = build_frame(spec, harness.random());
  harness.framer(port).send(frame_item(spec, bytes, idle_before));
  return spec.id;
}

// FRAMES AT CHOSEN CYCLES
FrameTimer::FrameTimer(Harness& harness)
    : harness_(harness), next_free_(size_t(harness.sizes().num_ports), 0) {
  if (!harness.traffic_idle()) {
    harness.fail(harness.cycle(), "frames to be timed behind words already queued");
  }
}

uint64_t FrameTimer::next_free(int port) const {
  if (!harness_.framer(port).busy()) return std::max(next_free_[port], harness_.cycle());
  return next_free_[port];
}

// An idle framer takes an item in the next cycle simulated and waits its idle
// cycles from there. A busy one takes it in the cycle after its last word.
uint64_t FrameTimer::send_ending(int port, FrameSpec spec, uint64_t end_cycle) {
  uint64_t words = (spec.length + 3) / 4;
  uint64_t start = end_cycle + 1 - words;
  uint64_t free = next_free(port);
  if (harness_.framer(port).rate_low() || end_cycle + 1 < words || start < free) {
    harness_.fail(harness_.cycle(), "port %d cannot end a %u-byte frame in cycle %llu, it is "
                  "free from cycle %llu", port, spec.length, (unsigned long long)end_cycle,
                  (unsigned long long)free);
    return 0;
  }
  next_free_[port] = end_cycle + 1;
  return send_frame(harness_, port, spec, uint32_t(start - free));
}

// COMMIT
void wait_applied(Harness& harness) {
  RegisterModel& registers = harness.registers();
  while (registers.commit_armed() || registers.commit_pending(harness.cycle()) ||
         harness.cycle() <= harness.last_apply_pass_start()) {
    harness.step();
  }
}

bool drain(Harness& harness, uint64_t limit) {
  uint64_t quiet = 0;
  uint64_t start = harness.cycle();
  while (harness.cycle() - start < limit) {
    bool idle = harness.traffic_idle() && harness.model().frames_waiting() == 0 &&
                !harness.uplink().in_frame() && !harness.top_valid();
    quiet = idle ? quiet + 1 : 0;
    if (quiet >= 300) return true;
    harness.step();
  }
  harness.fail(harness.cycle(), "traffic did not drain in %llu cycles (%zu frames waiting)",
               (unsigned long long)limit, harness.model().frames_waiting());
  return false;
}

void check_counters(Harness& harness) {
  const FrameCounters& counters = harness.model().counters();
  struct Global {
    uint32_t address;
    uint32_t expected;
    const char* name;
  };
  Global globals[] = {{kRegVlanInvalidDrops, counters.vlan_invalid, "VLAN_INVALID_DROPS"},
                      {kRegAdmitDrops, counters.admit, "ADMIT_DROPS"},
                      {kRegRedDrops, counters.red, "RED_DROPS"}};
  bool loose = harness.model().truncation_possible();
  for (const Global& global : globals) {
    uint32_t seen = harness.read(global.address);
    if (loose && global.address == kRegAdmitDrops) continue;
    harness.check(seen == global.expected, "%s expected %u, seen %u", global.name, global.expected,
                  seen);
  }
  const char* names[] = {"RUNT_DROPS", "FCS_DROPS", "OVERSIZE_DROPS", "MEMBER_DROPS",
                         "MALFORMED_DROPS"};
  for (int p = 0; p < harness.sizes().num_ports; p++) {
    const PortCounters& port = counters.port[p];
    uint32_t expected[] = {port.runt, port.fcs, port.oversize, port.member, port.malformed};
    for (int i = 0; i < 5; i++) {
      uint32_t seen = harness.read(port_base(p) + kPortRuntDrops + 4 * uint32_t(i));
      harness.check(seen == expected[i], "port %d %s expected %u, seen %u", p, names[i],
                    expected[i], seen);
    }
    if (!loose) {
      uint32_t seen = harness.read(port_base(p) + kPortTruncatedDrops);
      harness.check(seen == 0, "port %d TRUNCATED_DROPS expected 0, seen %u", p, seen);
    }
  }

  uint32_t frame_bits = kIrqVlanInvalid | kIrqRedDrop | (loose ? 0 : kIrqAdmitDrop);
  uint32_t irq = harness.read(kRegIrqStatus);
  harness.check((irq & frame_bits) == (harness.model().irq_bits() & frame_bits),
                "IRQ_STATUS frame bits expected 0x%x, seen 0x%x",
                harness.model().irq_bits() & frame_bits, irq & frame_bits);

  // Depth rows of the queues and groups in use fall back to zero.
  if (!loose) {
    for (int q = 0; q < 8; q++) {
      Row row = harness.table_read(kTableQueueDepth, uint32_t(q));
      harness.check(row == Row(), "queue %d depth row not zero after the traffic drained", q);
    }
    for (int g = 0; g < 8; g++) {
      Row row = harness.table_read(kTableGroupDepth, uint32_t(g));
      harness.check(row == Row(), "group %d depth row not zero after the traffic drained", g);
    }
  }

  uint32_t free_cells = harness.read(kRegFreeCells);
  harness.check(free_cells == uint32_t(harness.sizes().num_cells),
                "FREE_CELLS expected %d after the traffic drained, seen %u",
                harness.sizes().num_cells, free_cells);
}

void check_policer_state(Harness& harness, int policer) {
  Row row = harness.table_read(kTablePolicerState, uint32_t(policer));
  uint64_t now = harness.cycle();
  PolicerContext context = harness.model().policer().context(policer);

  // Refresh ops move last, so find the latest cycle with those low bits that is
  // not before the model's last op and not after the read, and refill the model
  // to it. The state op runs a few cycles after the command, so the search must
  // end after the read, or a context idle for over 2^16 cycles is checked one
  // wrap of last too early.
  uint64_t seen_last = row.get(112, 16);
  uint64_t model_last = now - uint32_t(uint32_t(now) - context.last);
  uint64_t at = model_last + ((seen_last - model_last) & 0xFFFF);
  while (at + 0x10000 <= now) at += 0x10000;
  PolicerContext expected = harness.model().policer().refilled(policer, at);
  uint64_t tc = row.get(0, 56);
  uint64_t tp = row.get(56, 56);
  harness.check(tc == uint64_t(expected.tc) && tp == uint64_t(expected.tp),
                "policer %d state Tc 0x%llx Tp 0x%llx, expected Tc 0x%llx Tp 0x%llx at cycle %llu",
                policer, (unsigned long long)tc, (unsigned long long)tp,
                (unsigned long long)uint64_t(expected.tc), (unsigned long long)uint64_t(expected.tp),
                (unsigned long long)at);
}

std::string color_note(Harness& harness) {
  const FrameCounters& counters = harness.model().counters();
  char text[160];
  snprintf(text, sizeof(text), "%llu out (%llu green, %llu yellow, %llu red), %u refused, %u red drops",
           (unsigned long long)harness.uplink().frames_out(), (unsigned long long)counters.colors[0],
           (unsigned long long)counters.colors[1], (unsigned long long)counters.colors[2],
           counters.admit, counters.red);
  return text;
}

std::string rate_note(Harness& harness, uint64_t frames, uint64_t cycles) {
  (void)harness;
  char text[160];
  double per_second = cycles == 0 ? 0 : double(frames) * 311.04e6 / double(cycles);
  snprintf(text, sizeof(text), "%.2f Mframes/s decided", per_second / 1e6);
  return text;
}

}  // namespace ask
