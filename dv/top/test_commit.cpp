#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "Vask_top.h"
#include "commit_tests.h"
#include "harness.h"
#include "reg_map.h"
#include "signals.h"
#include "stimulus.h"

namespace ask {

namespace {

constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlvErr = 2;

struct Staged {
  int table;
  uint32_t index;
  Row row;
};

uint32_t commit_status(bool pending, uint32_t rows) {
  return (pending ? kCommitPending : 0) | (rows << kCommitRowsShift);
}

uint64_t next_frame_start(uint64_t cycle) { return (cycle / kFrameCycles + 1) * kFrameCycles; }

// The frame start at which a COMMIT written in cycle W applies.
uint64_t apply_frame_start(uint64_t commit_cycle) {
  return next_frame_start(commit_cycle + kCommitLead - 1);
}

// Replay cycles W_k of the rows in replay order, with the end of the pending window W_n + 1 as
// the last entry. It is P when no policer row is staged.
std::vector<uint64_t> replay_cycles(uint64_t frame_start, const std::vector<Staged>& rows) {
  std::vector<int> tables;
  for (const Staged& row : rows) tables.push_back(row.table);
  ReplayPlan plan = replay_plan(frame_start, tables);
  std::vector<uint64_t> cycles = plan.cycles;
  cycles.push_back(plan.pending_end);
  return cycles;
}

// A profile row that stays disabled, so no map grants it.
Row quiet_profile_row(uint32_t seed) {
  Row row;
  row.set(0, 16, 100 + seed);
  row.set(16, 16, 2000 + seed);
  row.set(32, 16, 50 + seed);
  row.set(48, 22, 300 + seed);
  row.set(70, 22, 200 + seed);
  row.set(92, 8, 1 + seed % 200);
  row.set(109, 5, seed % 32);
  row.set(114, 7, seed % 128);
  return row;
}

Row policer_config(uint32_t seed) {
  return policer_row(uint64_t(1000 + seed) << 20, uint64_t(3000 + seed) << 20, 9000 + seed,
                     20000 + seed, seed & 1, (seed >> 1) & 1, false);
}

// An aggregate row has the policer layout with enable in place of color_aware.
Row aggregate_config_row(uint32_t seed, bool enable) {
  return policer_row(uint64_t(700 + seed) << 22, uint64_t(1900 + seed) << 22, 5000 + seed,
                     12000 + seed, seed & 1, enable, (seed >> 1) & 1);
}

// What a read command returns for a row once it is in its table.
Row stored(int table, const Row& row) {
  Row kept = row.masked(table_read_mask(table));
  if (table == kTablePolicerConfig || table == kTableAggregateConfig) kept.set(120, 8, 0);
  return kept;
}

void print_row(char* text, const Row& row) {
  std::snprintf(text, 40, "0x%08x%08x%08x%08x", row.word[3], row.word[2], row.word[1], row.word[0]);
}

void check_row(Harness& harness, int table, uint32_t index, const Row& expected, const char* when) {
  Row seen = harness.table_read(table, index);
  char seen_text[40];
  char expected_text[40];
  print_row(seen_text, seen);
  print_row(expected_text, expected);
  harness.check(seen == expected, "%s row %u reads %s %s, expected %s", table_info(table).name,
                index, seen_text, when, expected_text);
}

void stage(Harness& harness, const Staged& row) {
  uint32_t response = harness.table_write(row.table, row.index, row.row);
  harness.check(response == kOkay, "staging %s row %u answered %u", table_info(row.table).name,
                row.index, response);
}

void check_status_at(Harness& harness, uint64_t cycle, uint32_t expected, const char* where) {
  uint32_t seen = harness.read_at(cycle, kRegCommitStatus);
  harness.check(seen == expected, "COMMIT_STATUS in cycle %llu (%s) reads 0x%08x, expected 0x%08x",
                (unsigned long long)cycle, where, seen, expected);
}

uint32_t commit_at(Harness& harness, uint64_t cycle) {
  return harness.write_at(cycle, kRegCommit, kCommitArm);
}

// COMMIT in a chosen cycle W, with a COMMIT_STATUS read in W + 1.
uint32_t commit_with_read(Harness& harness, uint64_t cycle, uint32_t* status_after) {
  harness.check(harness.cycle() <= cycle, "COMMIT wanted in cycle %llu, already %llu",
                (unsigned long long)cycle, (unsigned long long)harness.cycle());
  while (harness.cycle() < cycle) harness.step();
  auto write = harness.axil().post_write(kRegCommit, kCommitArm);
  harness.step();
  auto read = harness.axil().post_read(kRegCommitStatus);
  harness.wait_until([&] { return write->done && read->done; }, 200, "COMMIT and its status");
  harness.check(write->write_cycle == cycle && read->read_cycle == cycle + 1,
                "COMMIT in cycle %llu and status read in %llu, wanted %llu and %llu",
                (unsigned long long)write->write_cycle, (unsigned long long)read->read_cycle,
                (unsigned long long)cycle, (unsigned long long)(cycle + 1));
  *status_after = read->data;
  return write->response;
}

void start(Harness& harness) {
  harness.reset();
  harness.wait_init_done();
}

// First grant record of every port in every frame, by cycle.
class HandoverWatch {
 public:
  explicit HandoverWatch(Harness& harness) : harness_(harness) {
    harness.add_monitor([this](uint64_t cycle) { sample(cycle); });
  }
  void clear() { first_.clear(); }

  // Checks the first record of each port in frame n against its handover cycle.
  void check(uint64_t frame, uint32_t handover_cycle) {
    for (int p = 0; p < harness_.sizes().num_ports; p++) {
      auto found = first_.find({p, frame});
      uint64_t expected = frame * kFrameCycles + handover_cycle + 3;
      harness_.check(found != first_.end() && found->second == expected,
                     "port %d frame %llu: first grant record in cycle %lld, expected %llu "
                     "(HANDOVER_CYCLE %u)",
                     p, (unsigned long long)frame,
                     found == first_.end() ? -1ll : (long long)found->second,
                     (unsigned long long)expected, handover_cycle);
    }
  }

 private:
  void sample(uint64_t cycle) {
    int ports = harness_.sizes().num_ports;
    uint64_t valid = get_bits(harness_.top()->tl_framer_grant_valid, 0, ports);
    for (int p = 0; p < ports; p++) {
      if ((valid >> p) & 1) first_.insert({{p, cycle / kFrameCycles}, cycle});
    }
  }

  Harness& harness_;
  std::map<std::pair<int, uint64_t>, uint64_t> first_;
};

// STAGING WRITE THEN COMMIT
int test_stage_then_commit(Harness& harness) {
  start(harness);
  Row first = policer_config(1);
  harness.table_write(kTablePolicerConfig, 40, first);
  harness.commit_and_wait();
  check_row(harness, kTablePolicerConfig, 40, stored(kTablePolicerConfig, first),
            "after its apply");

  // COMMIT in the cycle after the staging write's response.
  Row second = policer_config(2);
  for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * i, second.word[i]);
  harness.write(kRegTableIndex, 40);
  auto staging = harness.axil().post_write(kRegTableCommand, kTablePolicerConfig | kTableWrite);
  auto commit = harness.axil().post_write(kRegCommit, kCommitArm);
  harness.wait_until([&] { return commit->done; }, 200, "staging write and COMMIT");
  harness.check(staging->response == kOkay && commit->response == kOkay,
                "staging write answered %u, COMMIT answered %u", staging->response,
                commit->response);
  harness.check(commit->write_cycle == staging->write_cycle + 2,
                "COMMIT in cycle %llu, not two cycles after the staging write in %llu",
                (unsigned long long)commit->write_cycle,
                (unsigned long long)staging->write_cycle);
  uint64_t frame_start = apply_frame_start(commit->write_cycle);
  check_status_at(harness, frame_start - 1, commit_status(true, 1), "F - 1");
  check_status_at(harness, frame_start + 1, commit_status(true, 0), "F + 1");
  harness.check_pass_edge(frame_start + 16);
  check_row(harness, kTablePolicerConfig, 40, stored(kTablePolicerConfig, second),
            "after a COMMIT right behind its staging write");

  // The same pair as late as it can be for the next frame start.
  Row third = policer_config(3);
  frame_start = next_frame_start(harness.cycle());
  for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * i, third.word[i]);
  harness.write(kRegTableIndex, 41);
  harness.check(harness.write_at(frame_start - 5, kRegTableCommand,
                                 kTablePolicerConfig | kTableWrite) == kOkay,
                "staging write in cycle F - 5 refused");
  harness.check(commit_at(harness, frame_start - 3) == kOkay, "COMMIT in cycle F - 3 refused");
  check_status_at(harness, frame_start - 1, commit_status(true, 1), "F - 1");
  check_status_at(harness, frame_start + 16, 0, "P");
  check_row(harness, kTablePolicerConfig, 41, stored(kTablePolicerConfig, third),
            "after staging in F - 5 and COMMIT in F - 3");
  harness.run(20);
  return harness.finish("commit_stage", "");
}

// COMMIT AT THE FRAME EDGE
// COMMIT in F - 3 applies at F, in F - 2 at the frame after, seen in the
// handover cycle of the first grant record and in COMMIT_STATUS.
int test_frame_edge(Harness& harness) {
  start(harness);
  HandoverWatch watch(harness);
  uint32_t reset_handover = harness.read(kRegHandoverCycle);
  harness.check(reset_handover == 36000, "HANDOVER_CYCLE reads %u after reset", reset_handover);

  harness.write(kRegHandoverCycle, 20000);
  Staged first = {kTableProfile, 3, quiet_profile_row(3)};
  stage(harness, first);
  uint64_t frame_start = kFrameCycles;
  uint32_t status = 0;
  harness.check(commit_with_read(harness, frame_start - 3, &status) == kOkay,
                "COMMIT in F - 3 refused");
  harness.check(status == commit_status(true, 1), "COMMIT_STATUS 0x%x in cycle F - 2", status);
  check_status_at(harness, frame_start, commit_status(true, 0), "F");
  harness.check_pass_edge(frame_start + kPassRowCycles);
  check_row(harness, kTableProfile, 3, stored(kTableProfile, first.row), "after COMMIT in F - 3");

  harness.write(kRegHandoverCycle, 25000);
  Staged second = {kTableProfile, 3, quiet_profile_row(4)};
  stage(harness, second);
  frame_start = 2 * kFrameCycles;
  harness.check(commit_with_read(harness, frame_start - 2, &status) == kOkay,
                "COMMIT in F - 2 refused");
  harness.check(status == commit_status(true, 1), "COMMIT_STATUS 0x%x in cycle F - 1 of the "
                "missed frame", status);
  check_status_at(harness, frame_start + 1, commit_status(true, 1), "F + 1 of the missed frame");
  check_status_at(harness, frame_start + 16, commit_status(true, 1), "F + 16 of the missed frame");

  frame_start += kFrameCycles;
  check_status_at(harness, frame_start - 1, commit_status(true, 1), "F - 1");
  check_status_at(harness, frame_start + 1, commit_status(true, 0), "F + 1");
  harness.check_pass_edge(frame_start + kPassRowCycles);
  check_row(harness, kTableProfile, 3, stored(kTableProfile, second.row), "after COMMIT in F - 2");

  harness.run(frame_start + kFrameCycles - harness.cycle());
  watch.check(1, 20000);
  watch.check(2, 20000);
  watch.check(3, 25000);
  return harness.finish("commit_frame_edge", "");
}

// WRITES WHILE PENDING
int test_pending(Harness& harness) {
  start(harness);
  const Sizes& sizes = harness.sizes();

  // A VLAN-invalid drop sets an interrupt bit for the pending window to clear.
  FrameSpec spec;
  spec.format = TagFormat::Untagged;
  spec.length = 64;
  harness.framer(0).send(frame_item(spec, build_frame(spec, harness.random())));
  harness.wait_until([&] { return harness.model().counters().vlan_invalid == 1; }, 2000,
                     "the VLAN-invalid drop");
  harness.run(50);
  harness.check(harness.read(kRegIrqStatus) & kIrqVlanInvalid, "vlan_invalid not set");

  std::vector<uint32_t> shadowed = {kRegUplink, kRegHandoverCycle, kRegReserveCells};
  int count = 0;
  const RegisterInfo* port = port_registers(&count);
  for (int p = 0; p < sizes.num_ports; p++) {
    for (int i = 0; i < count; i++) {
      if (port[i].access == Access::ReadWrite) shadowed.push_back(port_base(p) + port[i].offset);
    }
  }

  std::vector<Staged> rows = {{kTableGroupScaling, 2, scaling_row(10, 2000)},
                              {kTableProfile, 6, quiet_profile_row(6)}};
  for (const Staged& row : rows) stage(harness, row);
  harness.write(kRegTableData0, 0x11111111);
  harness.write(kRegTableData0 + 4, 0x22222222);
  harness.write(kRegTableData0 + 8, 0x33333333);
  harness.write(kRegTableData0 + 12, 0x44444444);
  harness.write(kRegTableIndex, 9);
  uint32_t last_command = harness.read(kRegTableCommand);
  harness.check(last_command == (kTableProfile | kTableWrite), "TBL_CMD reads 0x%x", last_command);
  std::map<uint32_t, uint32_t> before;
  for (uint32_t address : shadowed) before[address] = harness.read(address);

  uint64_t commit_cycle = next_frame_start(harness.cycle()) + 100;
  uint64_t frame_start = apply_frame_start(commit_cycle);
  std::vector<uint64_t> cycles = replay_cycles(frame_start, rows);
  uint64_t pass_start = cycles.back();
  harness.check(commit_at(harness, commit_cycle) == kOkay, "COMMIT refused");

  // Refused
  harness.check(harness.write_at(commit_cycle + 2, kRegHandoverCycle, 30000) == kSlvErr,
                "HANDOVER_CYCLE written in cycle W + 2 of a pending commit");
  for (uint32_t address : shadowed) {
    harness.check(harness.write(address, before[address] ^ 2) == kSlvErr,
                  "shadowed 0x%04x written while pending", address);
    uint32_t seen = harness.read(address);
    harness.check(seen == before[address], "shadowed 0x%04x reads 0x%x after a refused write",
                  address, seen);
  }
  std::vector<std::pair<uint32_t, uint32_t>> window = {
      {kRegTableData0, 0x11111111},      {kRegTableData0 + 4, 0x22222222},
      {kRegTableData0 + 8, 0x33333333},  {kRegTableData0 + 12, 0x44444444},
      {kRegTableIndex, 9}};
  for (const auto& [address, value] : window) {
    harness.check(harness.write(address, 0x5A5A) == kSlvErr, "0x%04x written while pending",
                  address);
    harness.check(harness.read(address) == value, "0x%04x changed by a refused write", address);
  }
  for (uint32_t command : {uint32_t(kTableVlan), kTableVlan | kTableWrite,
                           kTablePolicerConfig | kTableWrite, uint32_t(kTableProfile),
                           kTableTerminal | kTableWrite}) {
    harness.check(harness.write(kRegTableCommand, command) == kSlvErr,
                  "TBL_CMD 0x%x accepted while pending", command);
  }
  harness.check(harness.read(kRegTableCommand) == last_command, "refused TBL_CMD changed TBL_CMD");
  harness.check(harness.write(kRegCommit, kCommitArm) == kSlvErr, "COMMIT accepted while pending");
  harness.check(harness.write(kRegCommit, 0) == kSlvErr,
                "COMMIT with bit 0 clear accepted while pending");
  uint32_t status = harness.read(kRegCommitStatus);
  harness.check(status == commit_status(true, 2), "COMMIT_STATUS 0x%x after refused writes",
                status);
  status = harness.read(kRegStatus);
  harness.check(!(status & (kStatusTableBusy | kStatusTableError)),
                "STATUS 0x%x after refused table commands", status);

  // Accepted
  harness.check(harness.write(kRegIrqEnable, kIrqVlanInvalid) == kOkay,
                "IRQ_ENABLE refused while pending");
  harness.check(harness.read(kRegIrqEnable) == kIrqVlanInvalid, "IRQ_ENABLE lost while pending");
  harness.step();
  harness.check(harness.top()->irq, "irq low with vlan_invalid enabled while pending");
  harness.check(harness.write(kRegIrqStatus, kIrqVlanInvalid) == kOkay,
                "IRQ_STATUS refused while pending");
  harness.check(!(harness.read(kRegIrqStatus) & kIrqVlanInvalid),
                "IRQ_STATUS write did not clear vlan_invalid while pending");
  harness.step();
  harness.check(!harness.top()->irq, "irq high after W1C while pending");
  harness.write(kRegIrqEnable, 0);
  harness.check(harness.write(kRegStatIndex, 7) == kOkay, "STAT_INDEX refused while pending");
  harness.check(harness.read(kRegStatIndex) == 7, "STAT_INDEX lost while pending");
  harness.check(harness.write(kRegStatCommand, kStatClear) == kOkay,
                "STAT_CMD refused while pending");
  harness.check(harness.read(kRegStatCommand) == kStatClear, "STAT_CMD lost while pending");
  bool stat_busy = true;
  uint64_t snapshot_cycle = harness.cycle();
  while (stat_busy && harness.cycle() < snapshot_cycle + 100) {
    stat_busy = harness.read(kRegStatus) & kStatusStatBusy;
  }
  harness.check(!stat_busy, "counter snapshot written while pending never finished");

  // The window closes at P.
  harness.check(harness.write_at(pass_start - 1, kRegHandoverCycle, 30000) == kSlvErr,
                "HANDOVER_CYCLE written in cycle P - 1");
  check_status_at(harness, pass_start + 1, 0, "P + 1");
  harness.check(harness.read(kRegHandoverCycle) == before[kRegHandoverCycle],
                "HANDOVER_CYCLE changed by writes refused while pending");
  harness.check(harness.write(kRegHandoverCycle, 30000) == kOkay, "HANDOVER_CYCLE refused after P");
  harness.check(harness.read(kRegHandoverCycle) == 30000, "HANDOVER_CYCLE lost after P");
  for (const Staged& row : rows) {
    check_row(harness, row.table, row.index, stored(row.table, row.row), "after the apply");
  }

  // With nothing staged P is F, the first cycle that takes writes.
  commit_cycle = harness.cycle() + 10;
  frame_start = apply_frame_start(commit_cycle);
  harness.check(commit_at(harness, commit_cycle) == kOkay, "COMMIT with nothing staged refused");
  harness.check(harness.write_at(frame_start, kRegTableIndex, 77) == kOkay,
                "TBL_INDEX refused in cycle F = P");
  harness.check(harness.read(kRegTableIndex) == 77, "TBL_INDEX write in cycle P lost");
  harness.run(20);
  return harness.finish("commit_pending", "");
}

// FULL QUEUE
int test_queue_full(Harness& harness) {
  start(harness);
  std::vector<Staged> rows;
  for (uint32_t i = 0; i < uint32_t(kStagedQueueRows); i++) {
    if (i % 3 == 1) {
      rows.push_back({kTableAggregateConfig, i / 3, aggregate_config_row(i, i % 2 == 0)});
    } else {
      rows.push_back({kTablePolicerConfig, i, policer_config(100 + i)});
    }
  }
  for (size_t i = 0; i < rows.size(); i++) {
    stage(harness, rows[i]);
    if (i == 127) {
      uint32_t status = harness.read(kRegCommitStatus);
      harness.check(status == commit_status(false, 128), "COMMIT_STATUS 0x%x with 128 rows",
                    status);
    }
  }
  uint32_t status = harness.read(kRegCommitStatus);
  harness.check(status == commit_status(false, 256), "COMMIT_STATUS 0x%x with 256 rows", status);

  // The 257th row is refused and changes nothing.
  Row refused = quiet_profile_row(9);
  for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * i, refused.word[i]);
  harness.write(kRegTableIndex, 1);
  harness.check(harness.write(kRegTableCommand, kTableProfile | kTableWrite) == kSlvErr,
                "staging write into a full queue accepted");
  harness.check(harness.read(kRegTableCommand) == (kTablePolicerConfig | kTableWrite),
                "refused staging write changed TBL_CMD");
  Row refused_aggregate = aggregate_config_row(3, true);
  for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * i, refused_aggregate.word[i]);
  harness.write(kRegTableIndex, 100);
  harness.check(harness.write(kRegTableCommand, kTableAggregateConfig | kTableWrite) == kSlvErr,
                "aggregate row staged into a full queue");
  harness.check(harness.read(kRegTableCommand) == (kTablePolicerConfig | kTableWrite),
                "refused aggregate staging write changed TBL_CMD");
  status = harness.read(kRegCommitStatus);
  harness.check(status == commit_status(false, 256), "COMMIT_STATUS 0x%x after a refused row",
                status);
  status = harness.read(kRegStatus);
  harness.check(!(status & (kStatusTableBusy | kStatusTableError)),
                "STATUS 0x%x after a refused staging write", status);

  // Immediate tables do not queue.
  Row vlan = vlan_row(5, 6, 7, 1, false, false);
  harness.check(harness.table_write(kTableVlan, 12, vlan) == kOkay,
                "VLAN row refused while the queue is full");
  check_row(harness, kTableVlan, 12, stored(kTableVlan, vlan), "with the queue full");
  check_row(harness, kTablePolicerConfig, 0, Row(), "before the apply");

  uint64_t commit_cycle = harness.cycle() + 4;
  uint64_t frame_start = apply_frame_start(commit_cycle);
  // Policer and aggregate rows only, so the pass starts in F and the replay runs beside it.
  uint64_t pending_end = frame_start + 256 * kPolicerRowCycles;
  harness.check(commit_at(harness, commit_cycle) == kOkay, "COMMIT of 256 rows refused");
  check_status_at(harness, frame_start + 128 * kPolicerRowCycles, commit_status(true, 127),
                  "W_128 + 1");
  harness.check_pass_edge(pending_end);
  for (const Staged& row : rows) {
    check_row(harness, row.table, row.index, stored(row.table, row.row), "after the apply");
  }
  check_row(harness, kTableProfile, 1, Row(), "after its staging was refused");
  check_row(harness, kTableAggregateConfig, 100, Row(), "after its staging was refused");

  // The emptied queue takes rows again.
  stage(harness, {kTableProfile, 1, refused});
  status = harness.read(kRegCommitStatus);
  harness.check(status == commit_status(false, 1), "COMMIT_STATUS 0x%x after the apply", status);
  harness.commit_and_wait();
  check_row(harness, kTableProfile, 1, stored(kTableProfile, refused), "after the second apply");
  return harness.finish("commit_queue_full", "");
}

// COMMIT WHILE A TABLE COMMAND IS BUSY
// A command before init_done stays busy until the tables are clear.
int test_busy(Harness& harness) {
  harness.reset();
  harness.write(kRegTableIndex, 30);
  harness.check(harness.write(kRegTableCommand, kTableVlan) == kOkay,
                "VLAN read command before init_done refused");
  auto commit = harness.axil().post_write(kRegCommit, kCommitArm);
  auto status = harness.axil().post_read(kRegStatus);
  harness.wait_until([&] { return commit->done && status->done; }, 200, "COMMIT and STATUS");
  harness.check(commit->write_cycle == status->read_cycle,
                "COMMIT in cycle %llu, STATUS read in %llu",
                (unsigned long long)commit->write_cycle, (unsigned long long)status->read_cycle);
  harness.check(status->data & kStatusTableBusy, "table_busy low in cycle %llu before init_done",
                (unsigned long long)status->read_cycle);
  harness.check(commit->response == kSlvErr, "COMMIT accepted while table_busy was set");
  uint32_t commit_status_seen = harness.read(kRegCommitStatus);
  harness.check(commit_status_seen == 0, "COMMIT_STATUS 0x%x after a refused COMMIT",
                commit_status_seen);
  harness.wait_init_done();
  harness.wait_table_idle();

  // A staged row stays queued after the refused COMMIT.
  Staged row = {kTablePolicerConfig, 77, policer_config(77)};
  stage(harness, row);
  Row vlan = vlan_row(1, 2, 3, 4, true, true);
  for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * i, vlan.word[i]);
  harness.write(kRegTableIndex, 31);
  harness.check(harness.write(kRegTableCommand, kTableVlan | kTableWrite) == kOkay,
                "VLAN write refused");
  commit = harness.axil().post_write(kRegCommit, kCommitArm);
  status = harness.axil().post_read(kRegStatus);
  harness.wait_until([&] { return commit->done && status->done; }, 200, "COMMIT and STATUS");
  harness.check(commit->write_cycle == status->read_cycle,
                "COMMIT in cycle %llu, STATUS read in %llu",
                (unsigned long long)commit->write_cycle, (unsigned long long)status->read_cycle);
  bool busy = status->data & kStatusTableBusy;
  harness.check(commit->response == (busy ? kSlvErr : kOkay),
                "COMMIT answered %u with table_busy %d in its cycle", commit->response, int(busy));
  if (commit->response != kOkay) {
    commit_status_seen = harness.read(kRegCommitStatus);
    harness.check(commit_status_seen == commit_status(false, 1),
                  "COMMIT_STATUS 0x%x after a COMMIT refused for table_busy", commit_status_seen);
    harness.wait_table_idle();
    harness.commit_and_wait();
  } else {
    harness.run(harness.registers().armed_apply_end() + 1 - harness.cycle());
  }
  printf("COMMIT behind a VLAN write: table_busy %d in its cycle\n", int(busy));
  check_row(harness, row.table, row.index, stored(row.table, row.row), "after the apply");
  check_row(harness, kTableVlan, 31, stored(kTableVlan, vlan), "after the apply");
  return harness.finish("commit_busy", "");
}

// READ COMMANDS OF STAGED TABLES
int test_table_read(Harness& harness) {
  start(harness);
  std::vector<Staged> first = {{kTablePolicerConfig, 7, policer_config(7)},
                               {kTableProfile, 5, quiet_profile_row(5)},
                               {kTableGroupScaling, 9, scaling_row(1000, 90000)},
                               {kTableTerminal, 3, quiet_profile_row(1)},
                               {kTableAggregateConfig, 11, aggregate_config_row(1, true)}};
  std::vector<Staged> second = {{kTablePolicerConfig, 7, policer_config(8)},
                                {kTableProfile, 5, quiet_profile_row(15)},
                                {kTableGroupScaling, 9, scaling_row(5, 7)},
                                {kTableTerminal, 3, quiet_profile_row(2)},
                                {kTableAggregateConfig, 11, aggregate_config_row(2, false)}};
  for (const Staged& row : first) stage(harness, row);
  harness.commit_and_wait();
  for (const Staged& row : first) {
    check_row(harness, row.table, row.index, stored(row.table, row.row), "after the first apply");
  }

  // Staged rows wait across a frame start, and reads return the active rows.
  for (const Staged& row : second) stage(harness, row);
  harness.run(next_frame_start(harness.cycle()) + 200 - harness.cycle());
  uint32_t status = harness.read(kRegCommitStatus);
  harness.check(status == commit_status(false, uint32_t(second.size())),
                "COMMIT_STATUS 0x%x across a frame start", status);
  for (const Staged& row : first) {
    check_row(harness, row.table, row.index, stored(row.table, row.row),
              "with a new row staged");
  }

  // No read command while pending, so the data registers keep the last row read.
  Row last_read;
  for (int i = 0; i < 4; i++) last_read.word[i] = harness.read(kRegTableData0 + 4 * i);
  harness.check(harness.commit() == kOkay, "COMMIT refused");
  harness.check(harness.write(kRegTableCommand, kTablePolicerConfig) == kSlvErr,
                "read command accepted while pending");
  harness.check(harness.write(kRegTableCommand, kTableAggregateConfig) == kSlvErr,
                "aggregate config read command accepted while pending");
  Row data;
  for (int i = 0; i < 4; i++) data.word[i] = harness.read(kRegTableData0 + 4 * i);
  harness.check(data == last_read, "data registers changed by a refused read command");
  harness.run(harness.registers().armed_apply_end() + 1 - harness.cycle());

  for (const Staged& row : second) {
    check_row(harness, row.table, row.index, stored(row.table, row.row), "after the second apply");
  }
  return harness.finish("commit_table_read", "");
}

// COMMIT_STATUS DEPTH
int test_status_depth(Harness& harness) {
  start(harness);
  std::vector<Staged> rows = {{kTableProfile, 1, quiet_profile_row(11)},
                              {kTableAggregateConfig, 2, aggregate_config_row(4, true)},
                              {kTableGroupScaling, 3, scaling_row(20, 400)},
                              {kTablePolicerConfig, 5, policer_config(5)},
                              {kTableGroupScaling, 4, scaling_row(0, 0)},
                              {kTableAggregateConfig, 6, aggregate_config_row(5, false)},
                              {kTableTerminal, 6, Row()},
                              {kTableProfile, 2, quiet_profile_row(12)}};
  for (size_t i = 0; i < rows.size(); i++) {
    stage(harness, rows[i]);
    uint32_t status = harness.read(kRegCommitStatus);
    harness.check(status == commit_status(false, uint32_t(i + 1)),
                  "COMMIT_STATUS 0x%x with %zu rows staged", status, i + 1);
  }
  uint64_t commit_cycle = next_frame_start(harness.cycle()) + 500;
  uint64_t frame_start = apply_frame_start(commit_cycle);
  std::vector<uint64_t> cycles = replay_cycles(frame_start, rows);
  uint64_t pass_start = cycles.back();
  uint32_t commit_status_seen = 0;
  harness.check(commit_with_read(harness, commit_cycle, &commit_status_seen) == kOkay,
                "COMMIT refused");
  harness.check(commit_status_seen == commit_status(true, uint32_t(rows.size())),
                "COMMIT_STATUS 0x%x in cycle W + 1", commit_status_seen);

  uint32_t n = uint32_t(rows.size());
  for (uint32_t k = 0; k < n; k++) {
    char where[40];
    std::snprintf(where, sizeof(where), "W_%u - 1", k);
    check_status_at(harness, cycles[k] - 1, commit_status(true, n - k), where);
    std::snprintf(where, sizeof(where), "W_%u + 1", k);
    check_status_at(harness, cycles[k] + 1, commit_status(true, n - k - 1), where);

    // The replay never sets table_busy. A 4-cycle slot leaves no room for this read.
    if (k + 1 < n && cycles[k + 1] - cycles[k] <= kPassRowCycles) continue;
    uint32_t status = harness.read_at(cycles[k] + 3, kRegStatus);
    harness.check(!(status & kStatusTableBusy), "table_busy set in cycle W_%u + 3", k);
  }
  harness.check_pass_edge(pass_start);
  for (const Staged& row : rows) {
    check_row(harness, row.table, row.index, stored(row.table, row.row), "after the apply");
  }
  return harness.finish("commit_status_depth", "");
}

// REFUSED GROUP SCALING ROW
int test_scaling_error(Harness& harness) {
  start(harness);
  Row kept = scaling_row(300, 600);
  stage(harness, {kTableGroupScaling, 4, kept});
  harness.commit_and_wait();

  std::vector<Staged> rows = {{kTableGroupScaling, 3, scaling_row(100, 5000)},
                              {kTableGroupScaling, 4, scaling_row(900, 900)},
                              {kTableProfile, 8, quiet_profile_row(8)},
                              {kTableGroupScaling, 5, scaling_row(10, 20)}};
  for (const Staged& row : rows) stage(harness, row);
  uint64_t commit_cycle = next_frame_start(harness.cycle()) + 300;
  uint64_t frame_start = apply_frame_start(commit_cycle);
  std::vector<uint64_t> cycles = replay_cycles(frame_start, rows);
  uint64_t pass_start = cycles.back();
  harness.check(commit_at(harness, commit_cycle) == kOkay, "COMMIT refused");

  uint32_t status = harness.read_at(cycles[1] - 1, kRegStatus);
  harness.check(!(status & (kStatusTableError | kStatusTableBusy)),
                "STATUS 0x%x at the end of an accepted group scaling row's slot", status);
  status = harness.read_at(cycles[2] - 1, kRegStatus);
  harness.check(status & kStatusTableError,
                "table_error low at the end of the slot of a replayed row with Up <= Lo "
                "(STATUS 0x%x in cycle %llu)",
                status, (unsigned long long)(cycles[2] - 1));
  harness.check(!(status & kStatusTableBusy), "table_busy set by a replayed row");
  status = harness.read_at(cycles[3] - 1, kRegStatus);
  harness.check(status & kStatusTableError,
                "table_error cleared by the next replayed row (STATUS 0x%x in cycle %llu)", status,
                (unsigned long long)(cycles[3] - 1));
  check_status_at(harness, pass_start, 0, "P");
  status = harness.read(kRegStatus);
  harness.check((status & kStatusTableError) && !(status & kStatusTableBusy),
                "STATUS 0x%x after an apply with a refused row in the middle", status);

  check_row(harness, kTableGroupScaling, 3, stored(kTableGroupScaling, rows[0].row),
            "replayed before a refused row");
  check_row(harness, kTableGroupScaling, 4, stored(kTableGroupScaling, kept),
            "after a refused replay");
  check_row(harness, kTableProfile, 8, stored(kTableProfile, rows[2].row),
            "replayed after a refused row");
  check_row(harness, kTableGroupScaling, 5, stored(kTableGroupScaling, rows[3].row),
            "replayed after a refused row");

  // A refused row at the end leaves table_error too, until the next command.
  std::vector<Staged> last = {{kTableProfile, 9, quiet_profile_row(9)},
                              {kTableGroupScaling, 6, scaling_row(0x1FFFFF, 7)}};
  for (const Staged& row : last) stage(harness, row);
  harness.commit_and_wait();
  status = harness.read(kRegStatus);
  harness.check((status & kStatusTableError) && !(status & kStatusTableBusy),
                "STATUS 0x%x after an apply whose last row was refused", status);
  check_row(harness, kTableGroupScaling, 6, Row(), "after a refused replay");
  status = harness.read(kRegStatus);
  harness.check(!(status & kStatusTableError), "table_error not cleared by the next command");
  check_row(harness, kTableProfile, 9, stored(kTableProfile, last[0].row), "after the apply");
  return harness.finish("commit_scaling_error", "");
}

// SHADOWS TAKE EFFECT AT THE APPLY
// Port enable and MAX_LENGTH seen through the drop counters.
int test_shadow_effect(Harness& harness) {
  start(harness);
  const Sizes& sizes = harness.sizes();
  int other = sizes.num_ports - 1;
  auto send = [&](int port, uint32_t length) {
    FrameSpec spec;
    spec.format = TagFormat::Untagged;
    spec.length = length;
    harness.framer(port).send(frame_item(spec, build_frame(spec, harness.random())));
    harness.wait_until([&] { return harness.traffic_idle(); }, 5000, "a frame");
    harness.run(200);
  };
  auto check_counters = [&](const char* when) {
    for (int p = 0; p < sizes.num_ports; p++) {
      const PortCounters& expected = harness.model().counters().port[p];
      uint32_t runt = harness.read(port_base(p) + kPortRuntDrops);
      uint32_t oversize = harness.read(port_base(p) + kPortOversizeDrops);
      harness.check(runt == expected.runt && oversize == expected.oversize,
                    "port %d %s: RUNT_DROPS %u OVERSIZE_DROPS %u, expected %u and %u", p, when,
                    runt, oversize, expected.runt, expected.oversize);
    }
  };

  harness.check(harness.write(port_base(0) + kPortCtrl, 0) == kOkay, "PORT_CTRL refused");
  harness.check(harness.write(port_base(other) + kPortMaxLength, 100) == kOkay,
                "MAX_LENGTH refused");
  harness.check(harness.read(port_base(0) + kPortCtrl) == 0, "PORT_CTRL shadow reads back wrong");
  harness.check(harness.read(port_base(other) + kPortMaxLength) == 100,
                "MAX_LENGTH shadow reads back wrong");
  send(0, 40);
  if (other != 0) send(other, 200);
  check_counters("before the apply");
  harness.check(harness.model().counters().port[0].runt == 1,
                "the model dropped no runt on port 0 before the apply");

  harness.commit_and_wait();
  send(0, 40);
  if (other != 0) send(other, 200);
  check_counters("after the apply");
  harness.check(harness.model().counters().port[0].runt == 1,
                "the model counted a runt on a disabled port");
  if (other != 0) {
    harness.check(harness.model().counters().port[other].oversize == 1,
                  "the model took a 200-byte frame above MAX_LENGTH 100");
  }
  return harness.finish("commit_shadow_effect", "");
}

// RESET DURING A REPLAY
int test_reset(Harness& harness) {
  start(harness);
  HandoverWatch watch(harness);
  std::vector<Staged> rows;
  for (uint32_t i = 0; i < 8; i++) rows.push_back({kTablePolicerConfig, 10 + i, policer_config(i)});
  rows.push_back({kTableGroupScaling, 2, scaling_row(50, 60)});
  rows.push_back({kTableProfile, 4, quiet_profile_row(4)});
  for (const Staged& row : rows) stage(harness, row);
  harness.write(kRegHandoverCycle, 20000);
  harness.write(kRegReserveCells, 500);
  harness.write(port_base(0) + kPortDeadline, 30000);

  uint64_t commit_cycle = next_frame_start(harness.cycle()) + 100;
  uint64_t frame_start = apply_frame_start(commit_cycle);
  std::vector<uint64_t> cycles = replay_cycles(frame_start, rows);
  harness.check(commit_at(harness, commit_cycle) == kOkay, "COMMIT refused");
  check_status_at(harness, cycles[3] + 1, commit_status(true, uint32_t(rows.size()) - 4),
                  "W_3 + 1");
  harness.run(cycles[3] + 5 - harness.cycle());

  // Reset, then a read and a write in cycle 0.
  harness.reset();
  watch.clear();
  auto read = harness.axil().post_read(kRegCommitStatus);
  auto write = harness.axil().post_write(kRegHandoverCycle, 30000);
  harness.step();
  harness.wait_until([&] { return read->done && write->done; }, 100, "accesses after reset");
  harness.check(read->read_cycle == 0 && read->data == 0 && read->response == kOkay,
                "COMMIT_STATUS read in cycle %llu after reset: 0x%x resp %u",
                (unsigned long long)read->read_cycle, read->data, read->response);
  harness.check(write->write_cycle == 0 && write->response == kOkay,
                "HANDOVER_CYCLE write in cycle %llu after reset answered %u",
                (unsigned long long)write->write_cycle, write->response);
  harness.check(harness.read(kRegHandoverCycle) == 30000, "HANDOVER_CYCLE shadow lost");
  harness.check(harness.read(kRegReserveCells) == 768, "RESERVE_CELLS not reset");
  harness.check(harness.read(port_base(0) + kPortDeadline) == 34000, "DEADLINE not reset");
  harness.wait_init_done();
  harness.check(harness.read(kRegCommitStatus) == 0, "COMMIT_STATUS set after reset");
  for (const Staged& row : rows) {
    check_row(harness, row.table, row.index, Row(), "after a reset during the replay");
  }

  // The active HANDOVER_CYCLE is back at 36,000, and the new shadow waits for COMMIT.
  harness.run(2 * kFrameCycles + 10 - harness.cycle());
  watch.check(0, 36000);
  watch.check(1, 36000);
  harness.check(harness.read(kRegCommitStatus) == 0, "COMMIT_STATUS set two frames after reset");
  return harness.finish("commit_reset", "");
}

}  // namespace

bool run_commit_test(const std::string& name, Harness& harness, int* status) {
  struct Entry {
    const char* name;
    int (*run)(Harness&);
  };
  static const Entry kTests[] = {
      {"commit_stage", test_stage_then_commit},
      {"commit_frame_edge", test_frame_edge},
      {"commit_pending", test_pending},
      {"commit_queue_full", test_queue_full},
      {"commit_busy", test_busy},
      {"commit_table_read", test_table_read},
      {"commit_status_depth", test_status_depth},
      {"commit_scaling_error", test_scaling_error},
      {"commit_shadow_effect", test_shadow_effect},
      {"commit_reset", test_reset},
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
