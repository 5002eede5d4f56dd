#include "grant_bench.h"

#include <algorithm>
#include <cstdio>
#include <set>

#include "Vask_top.h"
#include "harness.h"
#include "stimulus.h"
#include "signals.h"

namespace ask {

namespace {

constexpr uint64_t kOutcomeClearance = 300;
// The default DEADLINE less the pass target. An apply that delays the pass by more leaves the
// full map of its frame late, so the bench commits before a row would exceed it.
constexpr uint64_t kApplyBudget = 4000;

const char* selection_name(Selection selection) {
  switch (selection) {
    case Selection::Full: return "full";
    case Selection::Fallback: return "fallback";
    case Selection::Empty: return "empty";
    default: return "either";
  }
}

void print_record(const char* label, const GrantRecord& record) {
  printf("  %s alloc %d start %u size %u report_req %d quiet %d last %d fallback %d\n", label,
         record.alloc, record.start, record.size, record.report_req, record.quiet, record.last,
         record.fallback);
}

// The model's view of one ID in the pass that built the map.
void print_pass(const PortMap& map, int alloc) {
  if (alloc < 0 || alloc >= int(map.ids.size())) return;
  const AllocPass& id = map.ids[alloc];
  printf("  model alloc %d: terminal %d frames_left %d weight %d maximum %llu demand %llu poll %llu "
         "bf %llu ba %llu, G %llu N %llu B %llu, g %llu n %llu b %llu f %llu e %llu%s\n",
         alloc, id.terminal, id.frames_left, id.weight, (unsigned long long)id.maximum,
         (unsigned long long)id.demand, (unsigned long long)id.poll,
         (unsigned long long)id.fixed_budget, (unsigned long long)id.assured_budget,
         (unsigned long long)id.guaranteed, (unsigned long long)id.non_assured,
         (unsigned long long)id.best_effort, (unsigned long long)id.granted_guaranteed,
         (unsigned long long)id.granted_non_assured, (unsigned long long)id.granted_best_effort,
         (unsigned long long)id.fill, (unsigned long long)id.extension,
         map.clipped ? ", map clipped" : "");
}

}  // namespace

bool same_record(const GrantRecord& a, const GrantRecord& b) {
  return a.alloc == b.alloc && a.start == b.start && a.size == b.size &&
         a.report_req == b.report_req && a.quiet == b.quiet && a.last == b.last &&
         a.fallback == b.fallback;
}

GrantBench::GrantBench(Harness& harness)
    : harness_(harness), model_(harness.sizes(), harness.registers()) {
  for (int p = 0; p < harness.sizes().num_ports; p++) {
    framers_.push_back(std::make_unique<GrantFramer>(harness, p));
  }
  seen_.resize(harness.sizes().num_ports);
  holding_.assign(harness.sizes().num_ports, false);
  held_.resize(harness.sizes().num_ports);
  expected_.resize(harness.sizes().num_ports);
  harness_.add_monitor([this](uint64_t cycle) { monitor(cycle); });
  harness_.registers().add_apply_listener(
      [this](uint64_t frame_start, uint64_t pass_start) { model_.apply(frame_start, pass_start); });
  harness_.registers().add_row_listener(
      [this](int table, uint32_t index, const Row& row, uint64_t write_cycle) {
        (void)row;
        if (table != kTableTerminal) return;
        model_.terminal_cleared(int(index / kTerminalsPerPort), int(index % kTerminalsPerPort),
                                write_cycle);
      });
}

int GrantBench::ports() const { return harness_.sizes().num_ports; }
uint64_t GrantBench::frame() const { return harness_.cycle() / kFrameCycles; }
uint32_t GrantBench::frame_cycle() const { return uint32_t(harness_.cycle() % kFrameCycles); }

void GrantBench::reset(bool wait_init) {
  harness_.reset();
  model_.reset();
  for (auto& framer : framers_) framer->reset();
  for (auto& port : seen_) port.clear();
  for (Expected& expected : expected_) expected = Expected();
  holding_.assign(ports(), false);
  releases_.clear();
  next_out_ = nullptr;
  staged_cycles_ = 0;
  harness_.set_grant_ready(~uint64_t(0));
  if (wait_init) harness_.wait_init_done();
}

// PER CYCLE
void GrantBench::monitor(uint64_t cycle) {
  uint64_t frame = cycle / kFrameCycles;
  bool frame_start = cycle % kFrameCycles == 0;

  sample_reports(cycle);
  sample_yellow(cycle);
  for (int p = 0; p < ports(); p++) sample_records(p, cycle);

  if (frame_start) {
    for (int p = 0; p < ports(); p++) {
      if (frame > 0) close_frame(p, frame - 1);
      if (frame >= 1 && !seen_[p][frame].done) finish_map(p, frame);
    }
  }

  model_.tick(cycle);

  for (int p = 0; p < ports(); p++) {
    if (frame_start) {
      expect_frame(p, frame);
      const PortMap* current = model_.map(p, frame);
      if (current != nullptr) framers_[p]->frame_started(*current, frame, cycle);
    }
    check_burst_signals(p, cycle);
    framers_[p]->tick(cycle);
  }

  uint64_t ready = 0;
  for (int p = 0; p < ports(); p++) {
    if (int(harness_.random()() % 100) < ready_percent_) ready |= uint64_t(1) << p;
  }
  harness_.set_grant_ready(ready);
}

void GrantBench::sample_reports(uint64_t cycle) {
  Vask_top* top = harness_.top();
  for (int p = 0; p < ports(); p++) {
    if (!get_bits(top->framer_ing_valid, p, 1)) continue;
    int kind = int(get_bits(top->framer_ing_kind, 2 * p, 2));
    int alloc = int(get_bits(top->framer_ing_alloc, 9 * p, 9));
    int tag = int(get_bits(top->framer_ing_frame_tag, 2 * p, 2));
    uint32_t data = uint32_t(get_bits(top->framer_ing_data, 32 * p, 32));
    if (kind == 0) {
      FramerWord word;
      word.sof = get_bits(top->framer_ing_sof, p, 1);
      word.eof = get_bits(top->framer_ing_eof, p, 1);
      word.alloc = alloc;
      word.frame_tag = tag;
      model_.frame_word(p, word, cycle);
    }
    if (kind == 1) model_.queue_report(p, alloc, tag, data, cycle);
    if (kind == 2) model_.delimiter_report(p, tag, data & 0xFFFF, cycle);
  }
}

// HANDOVER
GrantRecord sample_grant(Vask_top* top, int port, uint64_t cycle) {
  GrantRecord record;
  record.alloc = int(get_bits(top->tl_framer_grant_alloc, 9 * port, 9));
  record.start = uint32_t(get_bits(top->tl_framer_grant_start, 16 * port, 16));
  record.size = uint32_t(get_bits(top->tl_framer_grant_size, 16 * port, 16));
  record.report_req = get_bits(top->tl_framer_grant_report_req, port, 1);
  record.quiet = get_bits(top->tl_framer_grant_quiet, port, 1);
  record.last = get_bits(top->tl_framer_grant_last, port, 1);
  record.fallback = get_bits(top->tl_framer_grant_fallback, port, 1);
  record.cycle = cycle;
  return record;
}

void GrantBench::sample_records(int port, uint64_t cycle) {
  Vask_top* top = harness_.top();
  bool valid = get_bits(top->tl_framer_grant_valid, port, 1);
  bool ready = get_bits(top->tl_framer_grant_ready, port, 1);
  if (!valid) {
    if (holding_[port]) harness_.fail(cycle, "port %d: grant valid fell before ready", port);
    holding_[port] = false;
    return;
  }

  GrantRecord record = sample_grant(top, port, cycle);

  if (holding_[port]) {
    GrantRecord held = held_[port];
    held.cycle = cycle;
    harness_.count_check();
    if (!same_record(held, record)) {
      harness_.fail(cycle, "port %d: grant record changed while valid was high and ready low",
                    port);
    }
  }
  holding_[port] = !ready;
  held_[port] = record;

  uint64_t map_frame = cycle / kFrameCycles + 1;
  // The first record of a map is valid three cycles after HANDOVER_CYCLE.
  uint32_t handover = harness_.registers().value(kRegHandoverCycle) + 3;
  uint32_t frame_cycle = uint32_t(cycle % kFrameCycles);
  Collect& collect = seen_[port][map_frame];
  if (collect.done) {
    harness_.fail(cycle, "port %d: record after the last record of the map for frame %llu", port,
                  (unsigned long long)map_frame);
    return;
  }
  harness_.count_check();
  bool early = frame_cycle < handover;
  bool late = handover_exact_ && !collect.started && frame_cycle != handover;
  if (early || late) {
    harness_.fail(cycle, "port %d: record of the map for frame %llu at frame cycle %u, handover "
                  "starts at %u (HANDOVER_CYCLE + 3)", port, (unsigned long long)map_frame,
                  frame_cycle, handover);
  }
  collect.started = true;
  if (!ready) return;
  collect.records.push_back(record);
  if (record.last) finish_map(port, map_frame);
}

void GrantBench::finish_map(int port, uint64_t frame) {
  Collect& collect = seen_[port][frame];
  collect.done = true;
  const std::vector<GrantRecord>& seen = collect.records;
  uint64_t cycle = harness_.cycle();
  if (seen.empty() || !seen.back().last) {
    harness_.fail(cycle, "port %d: map for frame %llu incomplete at its frame start (%zu records, "
                  "no last record)", port, (unsigned long long)frame, seen.size());
    if (seen.empty()) return;
  }

  PortMap* expected = model_.map(port, frame);
  if (expected == nullptr) {
    harness_.fail(cycle, "port %d: no model map for frame %llu", port, (unsigned long long)frame);
    return;
  }
  if (!expected->built) {
    PortMap empty = *expected;
    compare(port, empty, seen);
    return;
  }

  if (!expected->selection_known) {
    Selection seen_selection = Selection::Full;
    if (seen.front().fallback) {
      seen_selection = seen.size() == 1 && !expected->guaranteed_grants.empty()
                           ? Selection::Empty
                           : Selection::Fallback;
    }
    model_.resolve_selection(port, frame, seen_selection);
    printf("port %d frame %llu: deadline outcome %s\n", port, (unsigned long long)frame,
           selection_name(seen_selection));
  }

  check_invariants(port, *expected, seen);
  if (!expected->exposed && expected->selection != Selection::Empty) measure(port, *expected);
  if (expected->exposed) {
    adopt(expected, seen);
    return;
  }
  // After a difference the model follows the records that went out, so the demand charges,
  // estimates, strobes and delimiters of later frames do not repeat it.
  if (compare(port, *expected, seen) > 0) adopt(expected, seen);
}

int GrantBench::compare(int port, const PortMap& map, const std::vector<GrantRecord>& seen) {
  std::vector<GrantRecord> wanted;
  if (!map.built) {
    wanted = map.records(false);
  } else if (map.selection == Selection::Empty) {
    PortMap empty = map;
    empty.grants.clear();
    wanted = empty.records(true);
    // The empty map may carry the quiet window or not.
    if (seen.size() == 1 && seen[0].size == 0) wanted[0].size = 0;
  } else {
    wanted = map.records(map.selection == Selection::Fallback);
  }

  maps_compared_++;
  clipped_compared_ += map.clipped ? 1 : 0;
  grants_compared_ += wanted.size() - 1;
  harness_.count_check();
  size_t count = std::max(wanted.size(), seen.size());
  int shown = 0;
  int differences = 0;
  for (size_t i = 0; i < count; i++) {
    bool have_wanted = i < wanted.size();
    bool have_seen = i < seen.size();
    if (have_wanted && have_seen && same_record(wanted[i], seen[i])) continue;
    differences++;
    if (shown++ >= 3) continue;
    harness_.fail(harness_.cycle(), "port %d: map for frame %llu record %zu differs from the model "
                  "(%zu expected, %zu seen)", port, (unsigned long long)map.frame, i,
                  wanted.size(), seen.size());
    if (have_wanted) print_record("expected", wanted[i]);
    if (have_seen) print_record("seen    ", seen[i]);
    if (have_wanted && !wanted[i].quiet) print_pass(map, wanted[i].alloc);
    if (have_seen && !seen[i].quiet && (!have_wanted || seen[i].alloc != wanted[i].alloc)) {
      print_pass(map, seen[i].alloc);
    }
  }
  if (differences > 3) {
    printf("  port %d frame %llu: %d records differ in all\n", port,
           (unsigned long long)map.frame, differences);
  }
  return differences;
}

// Map invariants on the records alone, with the terminal of every index from its profile.
void GrantBench::check_invariants(int port, const PortMap& map,
                                  const std::vector<GrantRecord>& seen) {
  uint64_t cycle = harness_.cycle();
  uint32_t words = map.words();
  uint32_t overhead = map.config.overhead();
  const GrantRecord& quiet = seen.front();
  harness_.count_check();
  if (!quiet.quiet || quiet.start != 0) {
    harness_.fail(cycle, "port %d frame %llu: first record is not the quiet record at word 0",
                  port, (unsigned long long)map.frame);
  }
  for (size_t i = 0; i < seen.size(); i++) {
    if (seen[i].fallback != quiet.fallback || (i > 0 && seen[i].quiet) ||
        seen[i].last != (i + 1 == seen.size())) {
      harness_.fail(cycle, "port %d frame %llu: record %zu has inconsistent quiet, last or "
                    "fallback flags", port, (unsigned long long)map.frame, i);
      break;
    }
  }

  uint64_t end = quiet.size;
  uint64_t used = quiet.size;
  int previous_terminal = -1;
  for (size_t i = 1; i < seen.size(); i++) {
    const GrantRecord& grant = seen[i];
    harness_.count_check();
    if (grant.alloc >= harness_.sizes().allocs_per_port || grant.size == 0) {
      harness_.fail(cycle, "port %d frame %llu: record %zu has alloc %d size %u", port,
                    (unsigned long long)map.frame, i, grant.alloc, grant.size);
      continue;
    }
    int terminal = map.alloc_terminal[grant.alloc];
    uint64_t gap_needed = terminal != previous_terminal ? overhead : 0;
    if (grant.start < end + gap_needed) {
      harness_.fail(cycle, "port %d frame %llu: grant of alloc %d at word %u overlaps the "
                    "previous grant or its burst overhead (free from word %llu)", port,
                    (unsigned long long)map.frame, grant.alloc, grant.start,
                    (unsigned long long)(end + gap_needed));
    }
    if (terminal != previous_terminal) used += overhead;
    previous_terminal = terminal;
    end = uint64_t(grant.start) + grant.size;
    used += grant.size;
  }
  harness_.count_check();
  if (end > words || used > words) {
    harness_.fail(cycle, "port %d frame %llu: map ends at word %llu and uses %llu words with its "
                  "overheads, frame has %u", port, (unsigned long long)map.frame,
                  (unsigned long long)end, (unsigned long long)used, words);
  }
}

// A map that differs or is not settled takes the records seen, so the burst checks follow them.
void GrantBench::adopt(PortMap* map, const std::vector<GrantRecord>& seen) {
  if (map->selection == Selection::Empty) return;
  map->grants.clear();
  for (size_t i = 1; i < seen.size(); i++) {
    Grant grant;
    grant.alloc = seen[i].alloc;
    grant.terminal = seen[i].alloc < int(map->alloc_terminal.size())
                         ? map->alloc_terminal[seen[i].alloc]
                         : 0;
    grant.size = seen[i].size;
    grant.report_req = seen[i].report_req;
    map->grants.push_back(grant);
  }
  map->quiet = seen.front().size;
  std::stable_sort(map->grants.begin(), map->grants.end(), [](const Grant& a, const Grant& b) {
    return a.terminal != b.terminal ? a.terminal < b.terminal : a.alloc < b.alloc;
  });
  map->place();
}

// STROBES AND WINDOWS
void GrantBench::expect_frame(int port, uint64_t frame) {
  Expected& expected = expected_[port];
  expected = Expected();
  const PortMap* map = model_.map(port, frame);
  if (map == nullptr || !map->built) return;
  expected.valid = true;
  expected.rate_low = map->config.rate_low;
  harness_.framer(port).set_rate_low(map->config.rate_low);
  expected.step = map->config.step();
  uint32_t words = map->words();
  expected.window.assign(words, -1);
  expected.strobe.assign(words, 0);
  if (map->selection == Selection::Empty) return;

  uint32_t tolerance = map->config.tolerance;
  for (const Burst& burst : map->bursts) {
    uint32_t strobe = burst.begin + map->config.strobe_offset;
    if (strobe < words) expected.strobe[strobe] = 1;
    uint32_t first = burst.delimiter >= tolerance ? burst.delimiter - tolerance : 0;
    uint32_t last = std::min(burst.delimiter + tolerance, words - 1);
    for (uint32_t w = first; w <= last; w++) expected.window[w] = int16_t(burst.terminal);
  }
}

void GrantBench::check_burst_signals(int port, uint64_t cycle) {
  Expected& expected = expected_[port];
  Vask_top* top = harness_.top();
  bool strobe = get_bits(top->tl_framer_burst_reset, port, 1);
  bool window = get_bits(top->tl_framer_burst_window, port, 1);
  int terminal = int(get_bits(top->tl_framer_burst_terminal, 7 * port, 7));
  bool rate_low = get_bits(top->tl_framer_rate_low, port, 1);

  uint64_t offset = cycle % kFrameCycles;
  bool want_strobe = false;
  int want_window = -1;
  if (expected.valid) {
    uint64_t word = offset / expected.step;
    if (word < expected.window.size()) {
      want_strobe = expected.strobe[word] && offset % expected.step == 0;
      want_window = expected.window[word];
    }
  }
  strobe_cycles_++;

  const char* wrong = nullptr;
  if (strobe != want_strobe) wrong = "burst_reset";
  if (window != (want_window >= 0) || (window && want_window >= 0 && terminal != want_window)) {
    wrong = "burst_window or burst_terminal";
  }
  if (expected.valid && rate_low != expected.rate_low) wrong = "rate_low";
  if (wrong == nullptr) return;
  if (expected.mismatches++ < 3) {
    harness_.fail(cycle, "port %d frame cycle %llu word %llu: %s wrong (reset %d window %d "
                  "terminal %d rate_low %d, expected reset %d window %d terminal %d rate_low %d)",
                  port, (unsigned long long)offset,
                  (unsigned long long)(offset / std::max<uint32_t>(expected.step, 1)), wrong,
                  strobe, window, terminal, rate_low, want_strobe, want_window >= 0, want_window,
                  expected.rate_low);
  }
}

void GrantBench::close_frame(int port, uint64_t frame) {
  harness_.count_check();
  if (expected_[port].mismatches > 3) {
    harness_.fail(harness_.cycle(), "port %d frame %llu: %llu cycles of wrong burst signals", port,
                  (unsigned long long)frame, (unsigned long long)expected_[port].mismatches);
  }
}

// CONFIGURATION
void GrantBench::stage_row(int table, uint32_t index, const Row& row) {
  uint64_t slot = staged_row_cycles(table);
  if (harness_.registers().staged_rows() >= kStagedQueueRows ||
      staged_cycles_ + slot > kApplyBudget) {
    commit();
  }
  uint32_t response = harness_.table_write(table, index, row);
  harness_.check(response == 0, "table %d row %u refused", table, index);
  staged_cycles_ += slot;
}

void GrantBench::write_profile(int port, int index, const Profile& profile) {
  stage_row(kTableProfile, uint32_t(512 * port + index), profile.row());
}

void GrantBench::write_group_scaling(int group, uint32_t lower, uint32_t upper) {
  stage_row(kTableGroupScaling, uint32_t(group), scaling_row(lower, upper));
}

void GrantBench::write_port(int port, uint32_t offset, uint32_t value) {
  write_register(port_base(port) + offset, value);
}

void GrantBench::clear_terminal(int port, int terminal) {
  stage_row(kTableTerminal, uint32_t(kTerminalsPerPort * port + terminal), Row());
}

uint64_t GrantBench::commit(uint64_t cycle, bool wait) {
  staged_cycles_ = 0;
  if (cycle == 0 && wait) {
    harness_.commit_and_wait();
    return harness_.last_apply_frame_start() / kFrameCycles;
  }

  uint32_t response = cycle == 0 ? harness_.commit()
                                 : harness_.write_at(cycle, kRegCommit, kCommitArm);
  harness_.check(response == 0, "COMMIT refused with response %u", response);
  const RegisterModel& registers = harness_.registers();
  if (!registers.commit_armed()) return frame();
  uint64_t frame_start = registers.armed_frame_start();
  uint64_t until = registers.armed_apply_end();
  if (wait) {
    harness_.run(until + 1 - std::min(harness_.cycle(), until + 1));
    uint32_t status = harness_.read(kRegCommitStatus);
    harness_.check(status == 0, "COMMIT_STATUS reads 0x%08x after the replay ended in %llu",
                   status, (unsigned long long)until);
  }
  return frame_start / kFrameCycles;
}

uint64_t GrantBench::write_register(uint32_t address, uint32_t data) {
  auto write = harness_.axil().post_write(address, data);
  harness_.wait_until([&] { return write->done; }, 2000, "a write response");
  harness_.check(write->response == 0, "write 0x%04x data 0x%08x refused", address, data);
  return write->write_cycle;
}

void GrantBench::run_to(uint64_t frame, uint32_t frame_cycle) {
  uint64_t target = frame * kFrameCycles + frame_cycle;
  if (target > harness_.cycle()) harness_.run(target - harness_.cycle());
}

// REGISTER AND TABLE CHECKS
void GrantBench::check_irq() {
  auto read = harness_.axil().post_read(kRegIrqStatus);
  harness_.wait_until([&] { return read->done; }, 2000, "a read response");
  uint32_t value = 0;
  uint32_t known = 0;
  model_.irq_expected(read->read_cycle, &value, &known);
  harness_.check((read->data & known) == (value & known),
                 "IRQ_STATUS grant bits 0x%05x, expected 0x%05x (bits known 0x%05x)",
                 read->data & kIrqGrantMask, value, known);
}

void GrantBench::clear_irq(uint32_t bits) {
  uint64_t cycle = write_register(kRegIrqStatus, bits);
  model_.irq_cleared(bits, cycle);
}

void GrantBench::check_terminal_row(int port, int terminal) {
  for (int tries = 0; tries < 100000 && model_.outcome_due(harness_.cycle() - kOutcomeClearance,
                                                          harness_.cycle() + kOutcomeClearance);
       tries++) {
    harness_.step();
  }
  Row row = harness_.table_read(kTableTerminal, uint32_t(kTerminalsPerPort * port + terminal));
  const TerminalState& state = model_.terminal(port, terminal);
  uint32_t faults = uint32_t(row.get(0, 8));
  int last = int(row.get(8, 2));
  bool suppressed = row.get(10, 1);
  bool same = faults == state.faults && last == int(state.last) && suppressed == state.suppressed;
  harness_.check(same,
                 "terminal row %d.%d: faults %u outcome %d suppressed %d, expected %u %d %d", port,
                 terminal, faults, last, suppressed, state.faults, int(state.last),
                 state.suppressed);
}

void GrantBench::check_demand_row(int port, int alloc) {
  uint64_t now = frame();
  uint32_t report = 0;
  uint32_t charged = 0;
  int tag = 0;
  if (!model_.demand_row(port, alloc, now, &report, &charged, &tag)) {
    harness_.fail(harness_.cycle(), "demand row %d.%d: the model has no settled value", port,
                  alloc);
    return;
  }
  Row row = harness_.table_read(kTableDemand, uint32_t(512 * port + alloc));
  uint32_t deadline = harness_.registers().value(port_base(port) + kPortDeadline);
  harness_.check(frame() == now && frame_cycle() < deadline,
                 "demand row %d.%d read too late in the frame", port, alloc);
  uint32_t seen_report = uint32_t(row.get(0, 32));
  uint32_t seen_charged = uint32_t(row.get(32, 32));
  int seen_tag = int(row.get(64, 2));
  harness_.check(seen_report == report && seen_charged == charged && seen_tag == tag,
                 "demand row %d.%d in frame %llu: R %u S %u tag %d, expected R %u S %u tag %d",
                 port, alloc, (unsigned long long)now, seen_report, seen_charged, seen_tag, report,
                 charged, tag);
}

uint32_t GrantBench::read_pass_cycles() { return harness_.read(kRegPassCycles); }

const std::vector<GrantRecord>* GrantBench::records(int port, uint64_t frame) const {
  auto found = seen_[port].find(frame);
  if (found == seen_[port].end() || !found->second.done) return nullptr;
  return &found->second.records;
}

// YELLOW DEPTHS
// The pass of frame N samples Y in cycle F = 38,880 N: admitted at A <= F - 1 and not
// released at U <= F - 2. The frame model releases in cycle U + 4, so its depth after cycle
// F - 1 still holds the frames released at U = F - 4 to F - 2, which are taken off here.
void GrantBench::sample_yellow(uint64_t cycle) {
  const FrameModel& frames = harness_.model();
  if (next_out_ != nullptr && next_out_->first_beat_cycle == cycle &&
      next_out_->color != Color::Green) {
    releases_.push_back({cycle, next_out_->group, next_out_->length});
  }
  next_out_ = frames.selected().empty() ? nullptr : frames.selected().front();
  releases_.erase(std::remove_if(releases_.begin(), releases_.end(),
                                 [&](const Release& release) { return release.cycle + 8 < cycle; }),
                  releases_.end());
  if ((cycle + 1) % kFrameCycles != 0) return;

  const AdmissionModel& admission = harness_.model().admission();
  for (int group = 0; group < kNumGroups; group++) {
    uint64_t yellow = admission.group_depth(group).yellow;
    for (const Release& release : releases_) {
      if (release.group == group && release.cycle + 4 > cycle) yellow -= release.bytes;
    }
    model_.set_group_yellow(group, yellow);
  }
}

// UNALLOCATED WORDS
int64_t GrantBench::unallocated(int port, uint64_t frame) const {
  const std::vector<GrantRecord>* seen = records(port, frame);
  const PortMap* map = model_.map(port, frame);
  if (seen == nullptr || seen->empty() || map == nullptr) return -1;
  int64_t left = int64_t(map->words()) - int64_t(seen->front().size);
  std::set<int> terminals;
  for (size_t i = 1; i < seen->size(); i++) {
    const GrantRecord& record = (*seen)[i];
    left -= int64_t(record.size);
    if (record.alloc < int(map->alloc_terminal.size())) {
      terminals.insert(map->alloc_terminal[record.alloc]);
    }
  }
  return left - int64_t(terminals.size()) * int64_t(map->config.overhead());
}

void GrantBench::measure(int port, const PortMap& map) {
  if (!map.oversubscribed || map.selection != Selection::Full) return;
  int64_t left = unallocated(port, map.frame);
  oversubscribed_maps_++;
  if (left > worst_unallocated_) {
    worst_unallocated_ = left;
    worst_port_ = port;
    worst_frame_ = map.frame;
  }
}

// FIXED AND ASSURED SERVICE
// T is every word of the ID in the selected maps of one service interval, read from the records,
// polls included. D is the demand the pass of the interval's last map used (R - S or the
// estimate), plus the ID's words in the interval's earlier maps. The interval must give
// T >= min(fixed + assured, max(fixed, D)): the fixed words always, and assured words up to
// that demand. It holds under any load as long as the guaranteed requests of the IDs in their
// last frame fit, which the tests keep.
int GrantBench::check_service(int port, uint64_t first, uint64_t last) {
  int checked = 0;
  int short_intervals = 0;
  for (int i = 0; i < harness_.sizes().allocs_per_port; i++) {
    Profile profile =
        Profile::from_row(harness_.registers().table_row(kTableProfile, uint32_t(512 * port + i)));
    if (!profile.enable) continue;
    uint64_t interval = uint64_t(profile.interval());
    uint64_t phase = uint64_t(profile.phase) % interval;
    for (uint64_t start = first; start + interval - 1 <= last; start++) {
      if ((start % interval + interval - phase) % interval != 0) continue;
      uint64_t end = start + interval - 1;
      uint64_t words = 0;
      uint64_t before_last = 0;
      bool usable = true;
      for (uint64_t m = start; m <= end; m++) {
        const std::vector<GrantRecord>* seen = records(port, m);
        const PortMap* map = model_.map(port, m);
        if (seen == nullptr || map == nullptr || !map->built || map->exposed) {
          usable = false;
          break;
        }
        if (m == end) before_last = words;
        for (size_t k = 1; k < seen->size(); k++) {
          if ((*seen)[k].alloc == i) words += (*seen)[k].size;
        }
      }
      if (!usable) continue;
      uint64_t demand = model_.map(port, end)->ids[i].demand + before_last;
      uint64_t fixed = profile.fixed;
      uint64_t required = std::min(fixed + profile.assured, std::max(fixed, demand));
      checked++;
      short_intervals += words < required ? 1 : 0;
      harness_.check(words >= required,
                     "port %d alloc %d: %llu words in the service interval of frames %llu to "
                     "%llu, fixed %u assured %u demand %llu need %llu",
                     port, i, (unsigned long long)words, (unsigned long long)start,
                     (unsigned long long)end, profile.fixed, profile.assured,
                     (unsigned long long)demand, (unsigned long long)required);
    }
  }
  printf("port %d: %d whole service intervals checked, %d short of their fixed and assured "
         "words\n", port, checked, short_intervals);
  return checked;
}

// REPORTS MET BY THE PASS
uint64_t GrantBench::schedule_report_collision(uint64_t frame, int colliding_terminal,
                                               int colliding, int other_terminal, int other,
                                               uint32_t words_base) {
  // Reports of the frame before, one of them named after the frame before that.
  for (int p = 0; p < ports(); p++) {
    uint64_t base = frame * kFrameCycles;
    framer(p).schedule(base + 5000, queue_report_word(other_terminal, other, int(frame & 3), 7000));
    framer(p).schedule(base + 6000,
                       queue_report_word(other_terminal, other, int((frame - 1) & 3), 6500));
    framer(p).schedule(base + 7000,
                       queue_report_word(colliding_terminal, colliding, int(frame & 3), 900));
  }

  // A report in every cycle of the pass, so one meets the read of its ID. Each report is
  // different, so a pass that took one of them builds a different map.
  uint64_t collide = frame + 1;
  for (int p = 0; p < ports(); p++) {
    for (uint32_t offset = 0; offset < kPassTarget + 1000; offset++) {
      framer(p).schedule(collide * kFrameCycles + offset,
                         queue_report_word(colliding_terminal, colliding, int(collide & 3),
                                           words_base + offset));
    }
  }
  return collide;
}

// NOTES
std::string compared_note(const GrantBench& bench) {
  char note[128];
  snprintf(note, sizeof(note), "%llu maps (%llu clipped) with %llu grants compared",
           (unsigned long long)bench.maps_compared(), (unsigned long long)bench.clipped_compared(),
           (unsigned long long)bench.grants_compared());
  return note;
}

std::string worst_note(const GrantBench& bench) {
  char note[160];
  if (bench.worst_unallocated_port() < 0) return "no map over capacity";
  snprintf(note, sizeof(note), "worst unallocated %lld words (port %d frame %llu) over %llu maps "
           "over capacity", (long long)bench.worst_unallocated(), bench.worst_unallocated_port(),
           (unsigned long long)bench.worst_unallocated_frame(),
           (unsigned long long)bench.oversubscribed_maps());
  return note;
}

}  // namespace ask
