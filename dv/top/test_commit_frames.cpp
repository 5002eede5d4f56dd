#include <cstdio>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "commit_tests.h"
#include "harness.h"
#include "stimulus.h"
#include "traffic.h"

namespace ask {

namespace {

constexpr uint64_t kBytesPerCycle = uint64_t(1) << 32;
constexpr uint64_t kPlanLead = 2000;  // cycles from the last staging write to the frame start
constexpr uint64_t kDrainLimit = 60000;

uint64_t frame_start_after(uint64_t cycle) {
  return (cycle + kFrameCycles - 1) / kFrameCycles * kFrameCycles;
}

// First frame start that a COMMIT written in the cycle can use.
uint64_t apply_frame_start(uint64_t commit_cycle) { return frame_start_after(commit_cycle + 3); }

// Maintenance op of a policer row written, or replayed, in the cycle.
uint64_t maintenance_cycle(uint64_t write_cycle) { return (write_cycle + 2 + 3) / 4 * 4; }

enum class CommitTiming {
  Free,          // as soon as everything is staged
  AfterStaging,  // the last staging write and COMMIT back to back
  ThreeBefore,   // W = F - 3, applied at F
  TwoBefore,     // W = F - 2, applied at the next frame start
  HeldOverFrame  // staged writes wait across a frame start before COMMIT
};

const char* timing_name(CommitTiming timing) {
  switch (timing) {
    case CommitTiming::Free: return "free";
    case CommitTiming::AfterStaging: return "after staging";
    case CommitTiming::ThreeBefore: return "F - 3";
    case CommitTiming::TwoBefore: return "F - 2";
    case CommitTiming::HeldOverFrame: return "held over a frame";
  }
  return "?";
}

struct StagedWrite {
  int table;
  uint32_t index;
  Row row;
};

struct Staging {
  std::vector<std::pair<uint32_t, uint32_t>> registers;  // shadowed register and value
  std::vector<StagedWrite> rows;

  // Replay cycle of every row, by staging position, for an apply at the frame start.
  std::vector<uint64_t> replay_cycles(uint64_t frame_start) const {
    std::vector<int> tables;
    for (const StagedWrite& write : rows) tables.push_back(write.table);
    ReplayPlan plan = replay_plan(frame_start, tables);
    std::vector<uint64_t> cycles(rows.size());
    for (size_t k = 0; k < plan.order.size(); k++) cycles[plan.order[k]] = plan.cycles[k];
    return cycles;
  }
};

// Cycles from posting a write to its handshake on an idle write channel.
uint64_t write_latency(Harness& harness) {
  uint64_t posted = harness.cycle();
  auto write = harness.axil().post_write(kRegTableIndex, 0);
  harness.wait_until([&] { return write->done; }, 200, "the TBL_INDEX write");
  return write->write_cycle - posted;
}

// Stages every write, then writes COMMIT, in the cycle the timing asks for
// when it names one relative to the frame start. Returns the COMMIT write cycle.
uint64_t stage_and_commit(Harness& harness, const Staging& staging, CommitTiming timing,
                          uint64_t frame_start) {
  bool back_to_back = timing == CommitTiming::AfterStaging;
  size_t registers = staging.registers.size();
  if (back_to_back && staging.rows.empty()) registers--;
  for (size_t i = 0; i < registers; i++) {
    const auto& [address, value] = staging.registers[i];
    harness.check(harness.write(address, value) == 0, "shadow write 0x%04x refused", address);
  }
  std::shared_ptr<AxiWrite> last;
  for (size_t k = 0; k < staging.rows.size(); k++) {
    const StagedWrite& write = staging.rows[k];
    if (!back_to_back || k + 1 < staging.rows.size()) {
      harness.check(harness.table_write(write.table, write.index, write.row) == 0,
                    "staged write of table %d row %u refused", write.table, write.index);
      continue;
    }
    for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * uint32_t(i), write.row.word[i]);
    harness.write(kRegTableIndex, write.index);
    last = harness.axil().post_write(kRegTableCommand, uint32_t(write.table) | kTableWrite);
  }
  if (back_to_back && staging.rows.empty()) {
    last = harness.axil().post_write(staging.registers.back().first,
                                     staging.registers.back().second);
  }

  uint64_t target = 0;
  if (timing == CommitTiming::ThreeBefore || timing == CommitTiming::TwoBefore) {
    target = frame_start - (timing == CommitTiming::ThreeBefore ? 3 : 2);
    uint64_t latency = write_latency(harness);
    if (target < harness.cycle() + latency) {
      harness.fail(harness.cycle(), "too late to write COMMIT in cycle %llu",
                   (unsigned long long)target);
    } else {
      harness.run(target - latency - harness.cycle());
    }
  }
  auto commit = harness.axil().post_write(kRegCommit, kCommitArm);
  harness.wait_until([&] { return commit->done && (last == nullptr || last->done); }, 400,
                     "the COMMIT write");
  harness.check(commit->response == 0, "COMMIT in cycle %llu refused",
                (unsigned long long)commit->write_cycle);
  if (last != nullptr) {
    harness.check(last->response == 0 && last->write_cycle < commit->write_cycle,
                  "staging write in cycle %llu with bresp %u before COMMIT in cycle %llu",
                  (unsigned long long)last->write_cycle, last->response,
                  (unsigned long long)commit->write_cycle);
  }
  if (target != 0) {
    harness.check(commit->write_cycle == target, "COMMIT written in cycle %llu, aimed at %llu",
                  (unsigned long long)commit->write_cycle, (unsigned long long)target);
  }
  uint64_t expected = apply_frame_start(commit->write_cycle);
  harness.check(harness.registers().commit_armed() &&
                    harness.registers().armed_frame_start() == expected,
                "COMMIT in cycle %llu not armed for the frame start %llu",
                (unsigned long long)commit->write_cycle, (unsigned long long)expected);
  return commit->write_cycle;
}

// Runs into the next frame when the frame start is too close to place traffic before it.
void leave_room(Harness& harness) {
  uint64_t to_frame_start = kFrameCycles - harness.cycle() % kFrameCycles;
  if (to_frame_start < kPlanLead) harness.run(to_frame_start + 1);
}

Row idle_policer_row() {
  return policer_row(kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, false, false, true);
}

}  // namespace

// POLICER REWRITES THROUGH THE COMMIT
int test_commit_policer(Harness& harness) {
  constexpr int kVid = 700;
  constexpr int kContext = 9;
  constexpr int kRowsBetween = 6;       // idle rows between two rows for the context
  constexpr uint32_t kYellowThreshold = 1500;
  constexpr uint64_t kMargin = 400;     // frame ops before the first and after the last row

  harness.set_watchdog(600000);
  harness.reset();
  int ports = harness.sizes().num_ports;
  std::mt19937& random = harness.random();

  struct Marking {
    uint64_t cir;
    uint64_t pir;
    uint64_t cbs;
    uint64_t pbs;
    bool red_drop;
    bool color_aware;
    bool fill;
    Row row() const { return policer_row(cir, pir, cbs, pbs, red_drop, color_aware, fill); }
  };
  // Four ports of minimum frames offer 16 bytes per cycle.
  const Marking low = {kBytesPerCycle, 4 * kBytesPerCycle, 400, 1200, false, false, true};
  const Marking high = {10 * kBytesPerCycle, 16 * kBytesPerCycle, 2000, 4000, true, true, false};
  const Marking lowest = {kBytesPerCycle / 4, 2 * kBytesPerCycle, 128, 512, true, false, false};
  const Marking middle = {3 * kBytesPerCycle + 77, 8 * kBytesPerCycle, 1000, 2000, false, true,
                          true};

  OpenSetup setup;
  setup.vids = {kVid};
  setup.policers = kContext + 1;
  setup.remark_dei = true;
  open_setup(harness, setup);
  harness.table_write(kTableVlan, kVid, vlan_row(kContext, 0, 0, 3, true, false));
  harness.table_write(kTableQueueAdmission, 0,
                      queue_admission_row(15, 15, kThresholdMax, kYellowThreshold));
  harness.table_write(kTablePolicerConfig, kContext, low.row());
  harness.commit_and_wait();

  std::vector<uint64_t> replays;
  harness.registers().add_row_listener(
      [&replays](int table, uint32_t index, const Row&, uint64_t write_cycle) {
        if (table == kTablePolicerConfig && index == kContext) replays.push_back(write_cycle);
      });

  // Minimum frames back to back on every port, port p ending one cycle after
  // port p - 1, give the context a frame op in every slot of the span.
  std::vector<uint64_t> ids;
  auto stream = [&](uint64_t first_op, uint64_t last_op) {
    FrameTimer timer(harness);
    uint64_t first_end = first_op - 6 - random() % 16;
    for (uint64_t end = first_end; end <= last_op; end += 16) {
      for (int p = 0; p < ports; p++) {
        FrameSpec spec = tagged(kVid, 64, p);
        spec.pcp = int(random() % 8);
        spec.dei = random() % 3 == 0;
        ids.push_back(timer.send_ending(p, spec, end + uint64_t(p)));
      }
    }
  };
  auto finish_window = [&](bool wait_for_apply) {
    harness.wait_until([&] { return harness.traffic_idle(); }, 3 * kFrameCycles, "the framers");
    if (wait_for_apply) wait_applied(harness);
    drain(harness, kDrainLimit);
  };

  struct Plan {
    int padding;           // staged rows ahead of the context's rows
    bool scaling_padding;  // group scaling rows in 48-cycle slots, else idle policer rows
    std::vector<Marking> markings;
    CommitTiming timing;
  };
  const std::vector<Plan> plans = {
      {0, false, {high}, CommitTiming::Free},
      {2, false, {lowest}, CommitTiming::AfterStaging},
      {1, true, {middle}, CommitTiming::Free},
      {3, false, {low, high}, CommitTiming::Free},
      {0, false, {lowest}, CommitTiming::ThreeBefore},
      {1, false, {high}, CommitTiming::TwoBefore},
      {2, false, {middle, lowest}, CommitTiming::HeldOverFrame},
      {2, true, {low, middle}, CommitTiming::AfterStaging},
  };

  int straddled = 0;
  int context_rows = 0;
  for (size_t n = 0; n < plans.size(); n++) {
    const Plan& plan = plans[n];

    // STAGE
    Staging staging;
    std::vector<size_t> context_positions;
    for (int i = 0; i < plan.padding; i++) {
      if (plan.scaling_padding) {
        staging.rows.push_back({kTableGroupScaling, uint32_t(i), Row()});
      } else {
        staging.rows.push_back({kTablePolicerConfig, uint32_t(1 + i), idle_policer_row()});
      }
    }
    for (size_t m = 0; m < plan.markings.size(); m++) {
      for (int i = 0; m > 0 && i < kRowsBetween; i++) {
        staging.rows.push_back({kTablePolicerConfig, uint32_t(1 + i), idle_policer_row()});
      }
      context_positions.push_back(staging.rows.size());
      staging.rows.push_back({kTablePolicerConfig, kContext, plan.markings[m].row()});
    }

    // COMMIT AND TRAFFIC
    size_t first_replay = replays.size();
    uint64_t frame_start = 0;
    auto context_ops = [&](uint64_t start) {
      std::vector<uint64_t> cycles = staging.replay_cycles(start);
      std::vector<uint64_t> ops;
      for (size_t position : context_positions) ops.push_back(maintenance_cycle(cycles[position]));
      return ops;
    };
    switch (plan.timing) {
      case CommitTiming::Free:
      case CommitTiming::AfterStaging: {
        leave_room(harness);
        uint64_t commit_cycle = stage_and_commit(harness, staging, plan.timing, 0);
        frame_start = apply_frame_start(commit_cycle);
        std::vector<uint64_t> ops = context_ops(frame_start);
        stream(ops.front() - kMargin, ops.back() + kMargin);
        break;
      }
      case CommitTiming::ThreeBefore:
      case CommitTiming::TwoBefore: {
        // Traffic runs while COMMIT is written two or three cycles before the frame start.
        leave_room(harness);
        uint64_t target = frame_start_after(harness.cycle() + kPlanLead);
        frame_start = plan.timing == CommitTiming::ThreeBefore ? target : target + kFrameCycles;
        std::vector<uint64_t> ops = context_ops(target);
        stream(target - kMargin, ops.back() + kMargin);
        stage_and_commit(harness, staging, plan.timing, target);
        if (plan.timing == CommitTiming::TwoBefore) {
          finish_window(false);
          ops = context_ops(frame_start);
          stream(ops.front() - kMargin, ops.back() + kMargin);
        }
        break;
      }
      case CommitTiming::HeldOverFrame: {
        // Staged rows must not reach the context at a frame start without a COMMIT.
        leave_room(harness);
        for (const StagedWrite& write : staging.rows) {
          harness.check(harness.table_write(write.table, write.index, write.row) == 0,
                        "staged write of table %d row %u refused", write.table, write.index);
        }
        uint64_t held = frame_start_after(harness.cycle() + kPlanLead);
        std::vector<uint64_t> ops = context_ops(held);
        stream(held - kMargin, ops.back() + kMargin);
        finish_window(true);
        uint32_t status = harness.read(kRegCommitStatus);
        harness.check(status == uint32_t(staging.rows.size()) << kCommitRowsShift,
                      "COMMIT_STATUS 0x%08x with %zu rows staged and no COMMIT", status,
                      staging.rows.size());
        leave_room(harness);
        Staging nothing_more;
        uint64_t commit_cycle = stage_and_commit(harness, nothing_more, CommitTiming::Free, 0);
        frame_start = apply_frame_start(commit_cycle);
        ops = context_ops(frame_start);
        stream(ops.front() - kMargin, ops.back() + kMargin);
        break;
      }
    }
    finish_window(true);

    // CHECKS
    std::vector<uint64_t> writes = staging.replay_cycles(frame_start);
    std::vector<uint64_t> ops = context_ops(frame_start);
    harness.check(replays.size() == first_replay + context_positions.size(),
                  "commit %zu (%s): %zu rows for the context replayed, %zu staged", n,
                  timing_name(plan.timing), replays.size() - first_replay,
                  context_positions.size());
    for (size_t m = 0; m < context_positions.size(); m++) {
      context_rows++;
      uint64_t expected = writes[context_positions[m]];
      if (first_replay + m < replays.size()) {
        harness.check(replays[first_replay + m] == expected,
                      "commit %zu: context row %zu replayed in cycle %llu, expected W_k = %llu", n,
                      m, (unsigned long long)replays[first_replay + m],
                      (unsigned long long)expected);
      }

      // A frame op in the slot before and in the slot after the row's op.
      bool before = false;
      bool after = false;
      for (uint64_t id : ids) {
        const Frame* frame = harness.model().frame_by_id(id);
        if (frame == nullptr || frame->police_cycle == 0) continue;
        before = before || (frame->police_cycle + 16 > ops[m] && frame->police_cycle < ops[m]);
        after = after || (frame->police_cycle > ops[m] && frame->police_cycle < ops[m] + 16);
      }
      straddled += before && after;
    }
    harness.run(40);
    check_policer_state(harness, kContext);
  }
  drain(harness, kDrainLimit);
  check_counters(harness);

  const FrameCounters& counters = harness.model().counters();
  harness.check(counters.colors[0] > 0 && counters.colors[1] > 0 && counters.colors[2] > 0 &&
                    counters.red > 0 && counters.admit > 0,
                "the commits did not give every color, a red drop and a yellow refusal");
  harness.check(straddled == context_rows,
                "frame ops fell on both sides of only %d of %d context rows", straddled,
                context_rows);
  char note[200];
  snprintf(note, sizeof(note), "%zu commits, %d context rows straddled by frame ops, %s",
           plans.size(), straddled, color_note(harness).c_str());
  return harness.finish("commit_policer", note);
}

// UPLINK RATE THROUGH THE COMMIT
int test_commit_uplink_rate(Harness& harness) {
  constexpr int kVid = 90;
  constexpr int kFramesPerPort = 100;
  constexpr uint64_t kLead = 1000;  // frames start this long before the frame start
  constexpr double kRate25g = 658436.0 / 65536.0;
  constexpr double kRate10g = 263374.0 / 65536.0;

  harness.set_watchdog(500000);
  harness.reset();
  int ports = harness.sizes().num_ports;
  std::mt19937& random = harness.random();
  OpenSetup setup;
  setup.vids = {kVid};
  open_setup(harness, setup);
  harness.commit_and_wait();
  harness.uplink().set_mode(ReadyMode::Always);
  harness.uplink().record_starts(true);

  // Enough frames from every port that some wait at the frame start, whatever the rate.
  auto stream = [&](uint64_t first_start) {
    FrameTimer timer(harness);
    for (int p = 0; p < ports; p++) {
      uint64_t start = first_start + uint64_t(p);
      for (int i = 0; i < kFramesPerPort; i++) {
        uint32_t length = 64 + random() % 137;
        uint64_t end = start + (length + 3) / 4 - 1;
        timer.send_ending(p, tagged(kVid, length, int(random() % 4)), end);
        start = end + 1;
      }
    }
  };

  // A first beat is late when it comes after the first cycle with credit not
  // negative. A frame that waited from the previous first beat on is never late,
  // except the first of a run, which may lose one cycle.
  struct Spacing {
    uint64_t gaps = 0;
    uint64_t cycles = 0;
    uint64_t bytes = 0;  // with preamble and gap
    double rate() const { return cycles == 0 ? 0 : double(bytes) / double(cycles); }
  };
  auto check_starts = [&](uint64_t frame_start, const char* what, Spacing spacing[2]) {
    const std::vector<PacedStart>& starts = harness.uplink().paced_starts();
    bool waited_before = false;
    bool waiting_at_start = false;
    for (size_t i = 1; i < starts.size(); i++) {
      const PacedStart& start = starts[i];
      bool waited = start.select_cycle == starts[i - 1].cycle + 1;
      uint64_t late = start.cycle - start.allowed_cycle;
      if (waited) {
        uint64_t limit = waited_before ? 0 : 1;
        harness.check(late <= limit,
                      "%s: frame of %u bytes started in cycle %llu, %llu cycles after the pacer "
                      "allowed it, with the frame start at %llu",
                      what, start.length, (unsigned long long)start.cycle,
                      (unsigned long long)late, (unsigned long long)frame_start);
        Spacing& side = spacing[starts[i - 1].cycle >= frame_start ? 1 : 0];
        side.gaps++;
        side.cycles += start.cycle - starts[i - 1].cycle;
        side.bytes += starts[i - 1].length + 20;
      }
      if (starts[i - 1].cycle < frame_start && start.cycle >= frame_start) {
        waiting_at_start = waited;
      }
      waited_before = waited;
    }
    harness.check(waiting_at_start, "%s: no frame waited across the frame start %llu", what,
                  (unsigned long long)frame_start);
  };

  struct Switch {
    bool fast;
    int padding;  // idle policer rows staged with the shadow
    CommitTiming timing;
  };
  const std::vector<Switch> switches = {
      {false, 0, CommitTiming::Free},       {true, 8, CommitTiming::Free},
      {false, 0, CommitTiming::TwoBefore},  {true, 0, CommitTiming::ThreeBefore},
      {false, 2, CommitTiming::AfterStaging},
  };

  std::string note;
  for (size_t n = 0; n < switches.size(); n++) {
    const Switch& change = switches[n];
    Staging staging;
    staging.registers.push_back({kRegUplink, change.fast ? 1u : 0u});
    for (int i = 0; i < change.padding; i++) {
      staging.rows.push_back({kTablePolicerConfig, uint32_t(1 + i % 8), idle_policer_row()});
    }
    bool was_fast = harness.uplink_25g();
    char what[80];
    snprintf(what, sizeof(what), "switch %zu to %s (%s)", n, change.fast ? "25 Gb/s" : "10 Gb/s",
             timing_name(change.timing));

    leave_room(harness);
    uint64_t frame_start = 0;
    harness.uplink().clear_starts();
    if (change.timing == CommitTiming::Free || change.timing == CommitTiming::AfterStaging) {
      uint64_t commit_cycle = stage_and_commit(harness, staging, change.timing, 0);
      frame_start = apply_frame_start(commit_cycle);
      stream(frame_start - kLead);
    } else {
      uint64_t target = frame_start_after(harness.cycle() + kPlanLead);
      stream(target - kLead);
      stage_and_commit(harness, staging, change.timing, target);
      frame_start = target;
      if (change.timing == CommitTiming::TwoBefore) {
        // Nothing may change at this frame start, the apply comes a frame later.
        harness.wait_until([&] { return harness.traffic_idle(); }, 3 * kFrameCycles, "the framers");
        drain(harness, kDrainLimit);
        Spacing unchanged[2];
        check_starts(target, "frame start after COMMIT at F - 2", unchanged);
        harness.check(harness.uplink_25g() == was_fast, "uplink rate changed a frame early");
        frame_start = target + kFrameCycles;
        harness.uplink().clear_starts();
        stream(frame_start - kLead);
      }
    }
    harness.wait_until([&] { return harness.traffic_idle(); }, 3 * kFrameCycles, "the framers");
    wait_applied(harness);
    drain(harness, kDrainLimit);

    Spacing spacing[2];
    check_starts(frame_start, what, spacing);
    harness.check(harness.uplink_25g() == change.fast, "%s: the model did not switch", what);
    char text[160];
    snprintf(text, sizeof(text), "%s%.3f to %.3f (line %.3f) bytes per cycle",
             note.empty() ? "" : ", ", spacing[0].rate(), spacing[1].rate(),
             change.fast ? kRate25g : kRate10g);
    note += text;
  }
  check_counters(harness);
  return harness.finish("commit_uplink_rate", note);
}

bool run_commit_frame_test(const std::string& name, Harness& harness, int* status) {
  if (name == "commit_policer") {
    *status = test_commit_policer(harness);
  } else if (name == "commit_uplink_rate") {
    *status = test_commit_uplink_rate(harness);
  } else {
    return run_commit_aggregate_test(name, harness, status);
  }
  return true;
}

}  // namespace ask
