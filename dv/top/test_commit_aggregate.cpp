#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "commit_tests.h"
#include "harness.h"
#include "stimulus.h"
#include "traffic.h"

namespace ask {

namespace {

constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlvErr = 2;
constexpr uint64_t kBytesPerCycle = uint64_t(1) << 32;
constexpr int kVid = 600;       // aggregate bit set
constexpr int kPlainVid = 601;  // same terminals, aggregate bit clear
constexpr uint64_t kMargin = 400;
constexpr uint64_t kCommitLeadCycles = 2500;  // COMMIT this long before its frame start
constexpr uint64_t kPassReadOffset = 36000;   // every pass of an idle map has ended by then

struct Staged {
  int table;
  uint32_t index;
  Row row;
};

// REPLAY BY THE SLOT RULES
// Worked out here from the staging order alone, so that the register model's
// plan is checked as well as the design.
struct Replay {
  std::vector<size_t> order;     // staging position of the row replayed k-th
  std::vector<uint64_t> cycles;  // W_k
  uint64_t pass_start = 0;       // P
  uint64_t pending_end = 0;      // W_n + 1
  int pass_rows = 0;             // a
};

bool before_pass(int table) {
  return table == kTableProfile || table == kTableGroupScaling || table == kTableTerminal;
}

Replay expected_replay(uint64_t frame_start, const std::vector<Staged>& rows) {
  Replay replay;
  uint64_t cycle = frame_start - 1;
  for (size_t i = 0; i < rows.size(); i++) {
    if (!before_pass(rows[i].table)) continue;
    replay.order.push_back(i);
    replay.cycles.push_back(cycle);
    cycle += 4;
    replay.pass_rows++;
  }
  replay.pass_start = cycle + 1;
  for (size_t i = 0; i < rows.size(); i++) {
    if (before_pass(rows[i].table)) continue;
    replay.order.push_back(i);
    replay.cycles.push_back(cycle);
    cycle += 16;
  }
  replay.pending_end = cycle + 1;
  return replay;
}

uint64_t maintenance_cycle(uint64_t write_cycle) { return (write_cycle + 2 + 3) / 4 * 4; }

uint64_t frame_start_after(uint64_t cycle) {
  return (cycle + kFrameCycles - 1) / kFrameCycles * kFrameCycles;
}

uint32_t commit_status(bool pending, uint32_t rows) {
  return (pending ? kCommitPending : 0) | (rows << kCommitRowsShift);
}

// AGGREGATE ROWS
struct Marking {
  uint64_t cir;
  uint64_t pir;
  uint64_t cbs;
  uint64_t pbs;
  bool red_drop;
  bool enable;
  bool fill;
  Row row() const { return policer_row(cir, pir, cbs, pbs, red_drop, enable, fill); }
};

// A port offers up to 4 bytes per cycle to its aggregate, less the frames on
// the plain VID. The first three markings pass every frame green. The tight
// ones clamp CBS below 64 bytes (and PBS too, to drop), so the first frame
// after their M is never green.
const Marking kLoose = {8 * kBytesPerCycle, 16 * kBytesPerCycle, 4000, 8000, false, true, true};
const Marking kMiddle = {5 * kBytesPerCycle, 6 * kBytesPerCycle, 300, 600, false, true, true};
const Marking kDisabled = {kBytesPerCycle / 4, kBytesPerCycle / 2, 64, 64, true, false, false};
const Marking kTightDrop = {kBytesPerCycle / 4, kBytesPerCycle, 32, 60, true, true, false};
const Marking kTightRemark = {kBytesPerCycle / 2, 2 * kBytesPerCycle, 40, 400, false, true, false};

bool green_first(const Marking& marking) {
  return &marking == &kLoose || &marking == &kMiddle || &marking == &kDisabled;
}

int terminal_of(int port) { return 4 + port; }
uint32_t aggregate_of(int port) { return uint32_t(kTerminalsPerPort * port + terminal_of(port)); }

Row quiet_profile_row(uint32_t seed) {
  Row row;
  row.set(16, 16, 1000 + seed);
  row.set(48, 22, 100 + seed);
  row.set(92, 8, 1 + seed);
  row.set(114, 7, 100 + seed % 20);
  return row;
}

Row idle_policer_row() {
  return policer_row(kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, false, false, true);
}

Row stored(int table, const Row& row) {
  Row kept = row.masked(table_read_mask(table));
  if (table == kTablePolicerConfig || table == kTableAggregateConfig) kept.set(120, 8, 0);
  return kept;
}

void print_row(char* text, const Row& row) {
  std::snprintf(text, 40, "0x%08x%08x%08x%08x", row.word[3], row.word[2], row.word[1], row.word[0]);
}

void check_row(Harness& harness, const Row& seen, const Row& expected, const char* what) {
  char seen_text[40];
  char expected_text[40];
  print_row(seen_text, seen);
  print_row(expected_text, expected);
  harness.check(seen == expected, "%s reads %s, expected %s", what, seen_text, expected_text);
}

Row data_registers(Harness& harness) {
  Row row;
  for (int i = 0; i < 4; i++) row.word[i] = harness.read(kRegTableData0 + 4 * uint32_t(i));
  return row;
}

// The state row against the model's aggregate, found as the policer state
// check finds a policer, because refresh ops move last.
void check_aggregate_state(Harness& harness, uint32_t aggregate) {
  Row row = harness.table_read(kTableAggregateState, aggregate);
  uint64_t now = harness.cycle();
  const PolicerModel& aggregates = harness.model().aggregates();
  PolicerContext context = aggregates.context(int(aggregate));
  uint64_t seen_last = row.get(112, 16);
  uint64_t model_last = now - uint32_t(uint32_t(now) - context.last);
  uint64_t at = model_last + ((seen_last - model_last) & 0xFFFF);
  while (at + 0x10000 <= now) at += 0x10000;
  PolicerContext expected = aggregates.refilled(int(aggregate), at);
  uint64_t tc = row.get(0, 56);
  uint64_t tp = row.get(56, 56);
  harness.check(tc == uint64_t(expected.tc) && tp == uint64_t(expected.tp),
                "aggregate %u state Tc 0x%llx Tp 0x%llx, expected Tc 0x%llx Tp 0x%llx at cycle %llu",
                aggregate, (unsigned long long)tc, (unsigned long long)tp,
                (unsigned long long)uint64_t(expected.tc), (unsigned long long)uint64_t(expected.tp),
                (unsigned long long)at);
}

// Red bytes and frames of an aggregate row against the frames the model says it turned red.
void check_aggregate_counters(Harness& harness, uint32_t aggregate,
                              const std::vector<uint64_t>& ids) {
  uint64_t bytes = 0;
  uint64_t frames = 0;
  for (uint64_t id : ids) {
    const Frame* frame = harness.model().frame_by_id(id);
    if (frame == nullptr || !frame->aggregate_red || uint32_t(frame->aggregate) != aggregate) {
      continue;
    }
    bytes += frame->length;
    frames++;
  }
  harness.write(kRegStatIndex, aggregate);
  harness.check(harness.write(kRegStatCommand, kStatTableAggregate) == kOkay,
                "counter command on aggregate %u refused", aggregate);
  uint64_t written = harness.cycle();
  bool busy = true;
  while (busy && harness.cycle() < written + 100) busy = harness.read(kRegStatus) & kStatusStatBusy;
  harness.check(!busy, "counter command on aggregate %u still busy", aggregate);
  uint32_t words[4];
  for (int i = 0; i < 4; i++) words[i] = harness.read(kRegStatData0 + 4 * uint32_t(i));
  uint64_t seen_bytes = uint64_t(words[1]) << 32 | words[0];
  uint64_t seen_frames = uint64_t(words[3]) << 32 | words[2];
  harness.check(seen_bytes == bytes && seen_frames == frames,
                "aggregate %u counts %llu red bytes in %llu frames, expected %llu in %llu",
                aggregate, (unsigned long long)seen_bytes, (unsigned long long)seen_frames,
                (unsigned long long)bytes, (unsigned long long)frames);
}

// One commit: the rows in staging order, whether each aggregate row must
// change the colour of the next frame op, whether a table 13 read is tried
// while pending, and when COMMIT is written.
enum class Timing { Early, ThreeBefore, TwoBefore };

struct Plan {
  std::vector<Staged> rows;
  std::vector<bool> edges;
  bool read_while_pending = false;
  Timing timing = Timing::Early;  // COMMIT 2,500 cycles before F, in F - 3 or in F - 2
};

struct Replayed {
  int table;
  uint32_t index;
  uint64_t cycle;
};

}  // namespace

// INTERLEAVED ROWS THROUGH ONE APPLY
int test_commit_aggregate(Harness& harness) {
  harness.set_watchdog(800000);
  harness.reset();
  const Sizes& sizes = harness.sizes();
  int ports = sizes.num_ports;
  std::mt19937& random = harness.random();

  // SETUP
  OpenSetup setup;
  setup.vids = {kVid, kPlainVid};
  setup.terminals = 8;
  setup.remark_dei = true;
  open_setup(harness, setup);
  Row vlan = vlan_row(0, 0, 0, 3, true, false);
  vlan.set(31, 1, 1);
  harness.table_write(kTableVlan, kVid, vlan);
  std::vector<Row> active(static_cast<size_t>(ports));
  for (int p = 0; p < ports; p++) {
    active[p] = kLoose.row();
    harness.table_write(kTableAggregateConfig, aggregate_of(p), active[p]);
  }
  harness.commit_and_wait();

  std::vector<Replayed> replayed;
  harness.registers().add_row_listener(
      [&replayed](int table, uint32_t index, const Row&, uint64_t write_cycle) {
        replayed.push_back({table, index, write_cycle});
      });

  // PLANS
  // Pass rows, policer rows and aggregate rows interleaved, one port's
  // aggregate written twice in one apply, and a commit with no pass row. With
  // a pass rows every aggregate M is 4 (a + 1) mod 16, so the five commits
  // give every port a frame op at M + 2 and one at M - 2 for a row that
  // changes the colour.
  std::vector<const Marking*> marking_now(size_t(4), &kLoose);
  std::vector<Plan> plans;
  auto profile = [](uint32_t index) {
    return Staged{kTableProfile, index, quiet_profile_row(index)};
  };
  auto policer = [](uint32_t index) {
    return Staged{kTablePolicerConfig, index, idle_policer_row()};
  };
  auto terminal = [](uint32_t index) { return Staged{kTableTerminal, index, Row()}; };
  auto scaling = [](uint32_t index) {
    return Staged{kTableGroupScaling, index, scaling_row(0, 0)};
  };
  auto add_aggregate = [&](int port, const Marking& marking) {
    const Marking*& now = marking_now[size_t(port)];
    plans.back().edges.push_back(green_first(*now) != green_first(marking));
    plans.back().rows.push_back({kTableAggregateConfig, aggregate_of(port % ports), marking.row()});
    now = &marking;
  };
  auto add_other = [&](const Staged& row) {
    plans.back().edges.push_back(false);
    plans.back().rows.push_back(row);
  };

  plans.emplace_back();
  add_other(profile(3));
  add_aggregate(0, kTightDrop);
  add_other(policer(1));
  add_other(terminal(100));
  add_aggregate(1, kTightRemark);
  add_other(scaling(2));
  add_aggregate(2, kTightRemark);
  add_other(policer(2));
  add_other(profile(4));
  add_aggregate(3, kMiddle);
  add_aggregate(0, kLoose);

  plans.emplace_back();
  plans.back().read_while_pending = true;
  add_aggregate(1, kDisabled);
  add_other(policer(3));
  add_aggregate(2, kDisabled);
  add_aggregate(0, kTightDrop);
  add_aggregate(3, kTightDrop);

  plans.emplace_back();
  add_aggregate(2, kTightRemark);
  add_other(terminal(101));
  add_aggregate(3, kLoose);
  add_other(profile(5));
  add_aggregate(1, kMiddle);
  add_aggregate(0, kMiddle);

  plans.emplace_back();
  add_other(scaling(3));
  add_aggregate(2, kLoose);
  add_aggregate(1, kTightDrop);
  add_other(policer(4));

  plans.emplace_back();
  add_aggregate(0, kTightRemark);
  add_other(profile(6));
  add_aggregate(3, kTightDrop);
  add_other(terminal(102));
  add_other(profile(7));
  add_other(policer(5));
  add_aggregate(1, kDisabled);

  plans.emplace_back();
  plans.back().timing = Timing::ThreeBefore;
  add_other(profile(8));
  add_aggregate(2, kTightDrop);
  add_aggregate(3, kMiddle);
  add_other(terminal(103));

  plans.emplace_back();
  plans.back().timing = Timing::TwoBefore;
  add_aggregate(3, kTightRemark);
  add_other(scaling(4));
  add_aggregate(2, kLoose);
  add_other(policer(6));
  add_aggregate(0, kDisabled);

  int straddled = 0;
  int aggregate_rows = 0;
  int edge_rows = 0;  // rows that change the colour class
  int edges = 0;
  std::vector<uint64_t> ids;
  for (size_t n = 0; n < plans.size(); n++) {
    const Plan& plan = plans[n];

    // STAGE
    harness.run(frame_start_after(harness.cycle()) + 200 - harness.cycle());
    for (const Staged& row : plan.rows) {
      uint32_t response = harness.table_write(row.table, row.index, row.row);
      harness.check(response == kOkay, "commit %zu: staging %s row %u answered %u", n,
                    table_info(row.table).name, row.index, response);
    }
    uint32_t status = harness.read(kRegCommitStatus);
    harness.check(status == commit_status(false, uint32_t(plan.rows.size())),
                  "commit %zu: COMMIT_STATUS 0x%08x with %zu rows staged", n, status,
                  plan.rows.size());

    // A staged aggregate row does not reach its table before the apply.
    uint32_t probe = aggregate_of(0);
    Row probe_row = harness.table_read(kTableAggregateConfig, probe);
    check_row(harness, probe_row, stored(kTableAggregateConfig, active[0]),
              "aggregate config row with a row staged");

    // COMMIT TIMING
    uint64_t frame_start = frame_start_after(harness.cycle() + kCommitLeadCycles + 20);
    uint64_t commit_cycle = frame_start - kCommitLeadCycles;
    if (plan.timing == Timing::ThreeBefore) commit_cycle = frame_start - 3;
    if (plan.timing == Timing::TwoBefore) {
      commit_cycle = frame_start - 2;
      frame_start += kFrameCycles;
    }
    Replay replay = expected_replay(frame_start, plan.rows);
    size_t first_replayed = replayed.size();

    // TRAFFIC
    // Minimum frames back to back on every port, so each aggregate has a
    // frame op in the 16 cycles on either side of every row's M.
    struct AggregateOp {
      uint32_t index;
      uint64_t cycle;  // M
      bool edge;
    };
    std::vector<AggregateOp> ops;
    for (size_t k = 0; k < replay.order.size(); k++) {
      const Staged& row = plan.rows[replay.order[k]];
      if (row.table != kTableAggregateConfig) continue;
      ops.push_back({row.index, maintenance_cycle(replay.cycles[k]), plan.edges[replay.order[k]]});
    }
    uint64_t first_end = frame_start - kMargin;
    uint64_t last_end = replay.pending_end + kMargin;
    {
      FrameTimer timer(harness);
      uint64_t count = 0;
      for (uint64_t end = first_end; end <= last_end; end += 16) {
        for (int p = 0; p < ports; p++) {
          bool plain = (count + uint64_t(p)) % 4 == 3;
          for (const AggregateOp& op : ops) {
            if (op.index == aggregate_of(p) && end + 64 > op.cycle && end < op.cycle + 64) {
              plain = false;
            }
          }
          FrameSpec spec = tagged(plain ? kPlainVid : kVid, 64, terminal_of(p));
          spec.pcp = int(random() % 8);
          ids.push_back(timer.send_ending(p, spec, end + uint64_t(p)));
        }
        count++;
      }
    }

    // COMMIT
    uint32_t pass_before = harness.read_at(commit_cycle - 8, kRegPassCycles);
    while (harness.cycle() < commit_cycle) harness.step();
    auto commit = harness.axil().post_write(kRegCommit, kCommitArm);
    harness.step();
    auto after_commit = harness.axil().post_read(kRegCommitStatus);
    harness.wait_until([&] { return commit->done && after_commit->done; }, 200,
                       "COMMIT and its status");
    harness.check(commit->write_cycle == commit_cycle && commit->response == kOkay,
                  "commit %zu: COMMIT in cycle %llu answered %u, wanted OKAY in %llu", n,
                  (unsigned long long)commit->write_cycle, commit->response,
                  (unsigned long long)commit_cycle);
    harness.check(after_commit->read_cycle == commit_cycle + 1 &&
                      after_commit->data == commit_status(true, uint32_t(plan.rows.size())),
                  "commit %zu: COMMIT_STATUS 0x%08x in cycle %llu, expected pending with %zu "
                  "rows in W + 1", n, after_commit->data,
                  (unsigned long long)after_commit->read_cycle, plan.rows.size());
    harness.check(harness.registers().armed_pass_start() == replay.pass_start &&
                      harness.registers().armed_pending_end() == replay.pending_end,
                  "commit %zu: the register model plans P %llu and W_n + 1 %llu, expected %llu "
                  "and %llu", n, (unsigned long long)harness.registers().armed_pass_start(),
                  (unsigned long long)harness.registers().armed_pending_end(),
                  (unsigned long long)replay.pass_start, (unsigned long long)replay.pending_end);

    // A COMMIT in F - 2 waits a whole frame with every row in the queue.
    if (plan.timing == Timing::TwoBefore) {
      uint64_t missed = frame_start - kFrameCycles;
      status = harness.read_at(missed + 1, kRegCommitStatus);
      harness.check(status == commit_status(true, uint32_t(plan.rows.size())),
                    "commit %zu: COMMIT_STATUS 0x%08x in F + 1 of the frame a COMMIT in F - 2 "
                    "misses", n, status);
    }

    // A read command while pending is refused and leaves the data registers.
    if (plan.read_while_pending) {
      harness.check(harness.write(kRegTableCommand, kTableAggregateConfig) == kSlvErr,
                    "commit %zu: aggregate config read command accepted while pending", n);
      check_row(harness, data_registers(harness), stored(kTableAggregateConfig, active[0]),
                "data registers after a read command refused while pending");
    }

    // DEPTH AT EVERY W_k
    uint32_t rows = uint32_t(plan.rows.size());
    for (uint32_t k = 0; k < rows; k++) {
      char where[40];
      std::snprintf(where, sizeof(where), "W_%u - 1", k);
      if (replay.cycles[k] - 1 > commit_cycle + 1) {
        status = harness.read_at(replay.cycles[k] - 1, kRegCommitStatus);
        harness.check(status == commit_status(true, rows - k),
                      "commit %zu: COMMIT_STATUS 0x%08x in %s, expected 0x%08x", n, status, where,
                      commit_status(true, rows - k));
      }
      std::snprintf(where, sizeof(where), "W_%u + 1", k);
      status = harness.read_at(replay.cycles[k] + 1, kRegCommitStatus);
      harness.check(status == commit_status(true, rows - k - 1),
                    "commit %zu: COMMIT_STATUS 0x%08x in %s, expected 0x%08x", n, status, where,
                    commit_status(true, rows - k - 1));
    }

    // END OF THE PENDING WINDOW
    harness.check(harness.write_at(replay.pending_end - 6, kRegHandoverCycle, 30000) == kSlvErr,
                  "commit %zu: HANDOVER_CYCLE written in W_n - 5", n);
    harness.check_pass_edge(replay.pending_end);

    // REPLAY ORDER AND W_k
    harness.check(replayed.size() == first_replayed + rows,
                  "commit %zu: the model replayed %zu rows, %u staged", n,
                  replayed.size() - first_replayed, rows);
    for (uint32_t k = 0; k < rows && first_replayed + k < replayed.size(); k++) {
      const Staged& row = plan.rows[replay.order[k]];
      const Replayed& seen = replayed[first_replayed + k];
      harness.check(seen.table == row.table && seen.index == row.index &&
                        seen.cycle == replay.cycles[k],
                    "commit %zu: row %u replayed as table %d index %u in cycle %llu, expected "
                    "table %d index %u in W_%u = %llu", n, k, seen.table, seen.index,
                    (unsigned long long)seen.cycle, row.table, row.index, k,
                    (unsigned long long)replay.cycles[k]);
    }

    harness.wait_until([&] { return harness.traffic_idle(); }, 3 * kFrameCycles, "the framers");
    drain(harness, 60000);

    // Frame ops of the row's aggregate within 16 cycles on both sides of its
    // M. A row that changes the colour class must show it in the model on the
    // ops next to M, or a design that applies it a slot early or late could pass.
    for (const AggregateOp& op : ops) {
      aggregate_rows++;
      const Frame* before = nullptr;
      const Frame* after = nullptr;
      for (uint64_t id : ids) {
        const Frame* frame = harness.model().frame_by_id(id);
        if (frame == nullptr || frame->police_cycle == 0 || frame->vid != kVid) continue;
        if (uint32_t(aggregate_of(frame->port)) != op.index) continue;
        uint64_t at = frame->police_cycle;
        if (at + 16 > op.cycle && at < op.cycle) before = frame;
        if (at > op.cycle && at < op.cycle + 16) after = frame;
      }
      if (before == nullptr || after == nullptr) continue;
      straddled++;
      if (!op.edge) continue;
      edge_rows++;
      bool changed = before->color != after->color || (before->verdict == Verdict::RedDrop) !=
                                                          (after->verdict == Verdict::RedDrop);
      edges += changed;
      harness.check(changed, "commit %zu: aggregate %u row at M = %llu gives %s on both sides "
                    "(ops %llu and %llu)", n, op.index, (unsigned long long)op.cycle,
                    color_name(after->color), (unsigned long long)before->police_cycle,
                    (unsigned long long)after->police_cycle);
    }
    for (const Staged& row : plan.rows) {
      if (row.table != kTableAggregateConfig) continue;
      for (int p = 0; p < ports; p++) {
        if (aggregate_of(p) == row.index) active[p] = row.row;
      }
    }
    for (int p = 0; p < ports; p++) {
      char what[60];
      std::snprintf(what, sizeof(what), "commit %zu: aggregate config row %u", n, aggregate_of(p));
      check_row(harness, harness.table_read(kTableAggregateConfig, aggregate_of(p)),
                stored(kTableAggregateConfig, active[p]), what);
      check_aggregate_state(harness, aggregate_of(p));
    }

    // PASS START
    // An idle pass takes the same time in every frame, so the apply's frame
    // shows P - F on top of it, and only the pass rows move P.
    uint64_t pass_read = frame_start + kPassReadOffset;
    harness.run(pass_read - std::min(harness.cycle(), pass_read));
    uint32_t pass_apply = harness.read(kRegPassCycles);
    harness.check(harness.cycle() < frame_start + kFrameCycles,
                  "commit %zu: PASS_CYCLES read after the apply's frame", n);
    harness.check(pass_apply == pass_before + uint32_t(replay.pass_start - frame_start),
                  "commit %zu: PASS_CYCLES %u in the apply's frame, %u before, expected a rise of "
                  "P - F = %llu for %d pass rows", n, pass_apply, pass_before,
                  (unsigned long long)(replay.pass_start - frame_start), replay.pass_rows);
  }
  check_counters(harness);
  for (int p = 0; p < ports; p++) check_aggregate_counters(harness, aggregate_of(p), ids);

  // Every aggregate row must have met frames on both sides, and the rows
  // must have given every color and both red actions.
  const FrameCounters& counters = harness.model().counters();
  harness.check(straddled == aggregate_rows,
                "frame ops fell on both sides of only %d of %d aggregate rows", straddled,
                aggregate_rows);
  harness.check(counters.colors[0] > 0 && counters.colors[1] > 0 && counters.colors[2] > 0 &&
                    counters.red > 0 && counters.aggregate_red > 0,
                "the commits did not give green, yellow, re-marked red and red drops (%s)",
                color_note(harness).c_str());
  char note[200];
  std::snprintf(note, sizeof(note), "%zu commits, %d of %d aggregate rows straddled, %d of %d "
                "colour edges at M, %s", plans.size(), straddled, aggregate_rows, edges,
                edge_rows, color_note(harness).c_str());
  return harness.finish("commit_aggregate", note);
}

bool run_commit_aggregate_test(const std::string& name, Harness& harness, int* status) {
  if (name != "commit_aggregate") return false;
  *status = test_commit_aggregate(harness);
  return true;
}

}  // namespace ask
