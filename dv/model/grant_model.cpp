#include "grant_model.h"

#include <algorithm>

#include "register_model.h"

namespace ask {

namespace {

constexpr uint64_t kIrqMargin = 16;
constexpr uint64_t kExposedWindow = kPassTarget + 1000;
constexpr uint32_t kFaultCountMax = 255;

}  // namespace

// PROFILE ROWS
Row Profile::row() const {
  Row row;
  row.set(70, 22, fixed);
  row.set(100, 6, uint64_t(phase));
  row.set(106, 3, uint64_t(interval_log));
  row.set(114, 7, uint64_t(terminal));
  row.set(121, 1, uint64_t(mode));
  row.set(122, 1, enable);
  return row;
}

Profile Profile::from_row(const Row& row) {
  Profile profile;
  profile.fixed = uint32_t(row.get(70, 22));
  profile.phase = int(row.get(100, 6));
  profile.interval_log = int(row.get(106, 3));
  profile.terminal = int(row.get(114, 7));
  profile.mode = int(row.get(121, 1));
  profile.enable = row.get(122, 1) != 0;
  return profile;
}

PortConfig PortConfig::read(const RegisterModel& registers, int port) {
  PortConfig config;
  uint32_t base = port_base(port);
  uint32_t control = registers.value(base + kPortCtrl);
  uint32_t overhead = registers.value(base + kPortOverhead);
  uint32_t window = registers.value(base + kPortWindow);
  uint32_t quiet = registers.value(base + kPortQuiet);
  config.enable = control & 1;
  config.rate_low = (control >> 1) & 1;
  config.guard = overhead & 0xFF;
  config.preamble = (overhead >> 8) & 0xFF;
  config.delimiter = (overhead >> 16) & 0xFF;
  config.tolerance = window & 0xFF;
  config.strobe_offset = (window >> 8) & 0xFF;
  config.quiet_period_log = int(quiet & 0x7);
  config.quiet_phase = (quiet >> 8) & 0x7F;
  config.quiet_length = quiet >> 16;
  config.deadline = registers.value(base + kPortDeadline);
  config.fault_limit = registers.value(base + kPortFaultLimit);
  config.report_lag = registers.value(base + kPortReportLag);
  return config;
}

// MAPS
uint32_t PortMap::words_of(int alloc) const {
  if (selection == Selection::Empty) return 0;
  uint32_t words = 0;
  for (const Grant& grant : grants) {
    if (grant.alloc == alloc) words += grant.size;
  }
  return words;
}

std::vector<GrantRecord> PortMap::records(bool fallback) const {
  std::vector<GrantRecord> out;
  GrantRecord quiet_record;
  quiet_record.quiet = true;
  quiet_record.size = quiet;
  quiet_record.fallback = fallback;
  out.push_back(quiet_record);
  for (const Grant& grant : grants) {
    GrantRecord record;
    record.alloc = grant.alloc;
    record.start = grant.start;
    record.size = grant.size;
    record.report_req = grant.report_req;
    record.fallback = fallback;
    out.push_back(record);
  }
  out.back().last = true;
  return out;
}

// Grants must be sorted by terminal, then index. Lays out bursts and delimiter spans.
void PortMap::place() {
  bursts.clear();
  uint32_t cursor = quiet;
  for (size_t i = 0; i < grants.size(); i++) {
    if (i == 0 || grants[i].terminal != grants[i - 1].terminal) {
      Burst burst;
      burst.terminal = grants[i].terminal;
      burst.begin = cursor;
      burst.delimiter = cursor + config.guard + config.preamble;
      cursor += config.overhead();
      bursts.push_back(burst);
    }
    grants[i].start = cursor;
    cursor += grants[i].size;
    bursts.back().end = cursor;
  }

  for (size_t k = 0; k < bursts.size(); k++) {
    bursts[k].span_first =
        k == 0 ? quiet : (bursts[k - 1].delimiter + bursts[k].delimiter) / 2 + 1;
    bursts[k].span_last = k + 1 == bursts.size()
                              ? words() - 1
                              : (bursts[k].delimiter + bursts[k + 1].delimiter) / 2;
  }
}

GrantModel::GrantModel(const Sizes& sizes, const RegisterModel& registers)
    : sizes_(sizes), registers_(registers) {
  reset();
}

void GrantModel::reset() {
  int ports = sizes_.num_ports;
  budget_.assign(ports, std::vector<uint32_t>(sizes_.allocs_per_port, 0));
  terminals_.assign(ports, std::vector<TerminalState>(kTerminalsPerPort));
  demand_.assign(ports, std::vector<DemandState>(sizes_.allocs_per_port));
  maps_.assign(ports, {});
  forced_.assign(ports, {});
  delimiters_.assign(ports, {});
  outcomes_.clear();
  ignored_.assign(ports, 0);
  irq_events_.clear();
  irq_clears_.clear();

  // Frames 0 and 1 have empty maps.
  for (int p = 0; p < ports; p++) {
    for (uint64_t frame = 0; frame < 2; frame++) {
      PortMap& map = maps_[p][frame];
      map.frame = frame;
      map.alloc_terminal.assign(sizes_.allocs_per_port, 0);
    }
  }
}

const PortMap* GrantModel::map(int port, uint64_t frame) const {
  auto found = maps_[port].find(frame);
  return found == maps_[port].end() ? nullptr : &found->second;
}

PortMap* GrantModel::map(int port, uint64_t frame) {
  auto found = maps_[port].find(frame);
  return found == maps_[port].end() ? nullptr : &found->second;
}

uint64_t GrantModel::resolve_tag(int tag, uint64_t cycle) const {
  uint64_t now = frame_of(cycle);
  uint64_t back = (now - uint64_t(tag)) & 3;
  return now >= back ? now - back : now;
}

bool GrantModel::profile_enabled(int port, int alloc) const {
  Row row = registers_.table_row(kTableProfile, uint32_t(512 * port + alloc));
  return Profile::from_row(row).enable;
}

// CYCLE EVENTS
void GrantModel::tick(uint64_t cycle) {
  uint64_t frame = frame_of(cycle);
  uint64_t frame_cycle = cycle % kFrameCycles;

  if (frame_cycle == 0) {
    run_pass(frame, cycle);
    for (int p = 0; p < sizes_.num_ports; p++) {
      const PortMap* current = map(p, frame);
      if (current == nullptr || !current->built) continue;
      for (size_t k = 0; k < current->bursts.size(); k++) {
        if (current->selection == Selection::Empty) break;
        const Burst& burst = current->bursts[k];
        uint64_t lag = current->config.report_lag;
        uint64_t record = cycle + (uint64_t(burst.span_last) + 1 + lag) * current->config.step();
        outcomes_.push_back({p, frame, int(k), record});
      }
    }
  }

  for (int p = 0; p < sizes_.num_ports; p++) {
    uint32_t deadline = registers_.value(port_base(p) + kPortDeadline);
    if (frame_cycle == deadline) select(p, frame + 2, cycle);
  }

  while (!outcomes_.empty()) {
    auto due = std::find_if(outcomes_.begin(), outcomes_.end(),
                            [&](const PendingOutcome& pending) { return pending.cycle <= cycle; });
    if (due == outcomes_.end()) break;
    PendingOutcome pending = *due;
    outcomes_.erase(due);
    record_outcome(pending);
  }
}

void GrantModel::run_pass(uint64_t frame, uint64_t cycle) {
  for (int p = 0; p < sizes_.num_ports; p++) maps_[p][frame + 2] = build_map(p, frame + 2, cycle);
}

PortMap GrantModel::build_map(int port, uint64_t map_frame, uint64_t pass_cycle) {
  PortMap map;
  map.frame = map_frame;
  map.built = true;
  map.config = PortConfig::read(registers_, port);
  const PortConfig& config = map.config;

  // QUIET WINDOW
  uint64_t period_mask = (uint64_t(1) << config.quiet_period_log) - 1;
  bool quiet_frame = ((map_frame - config.quiet_phase) & period_mask) == 0;
  map.quiet = config.quiet_length > 0 && quiet_frame ? config.quiet_length : 0;

  // REQUESTS
  int allocs = sizes_.allocs_per_port;
  std::vector<uint64_t> request(allocs, 0);
  std::vector<int> frames_left(allocs, 0);
  std::vector<bool> report(allocs, false);
  std::vector<bool> terminal_requests(kTerminalsPerPort, false);
  map.alloc_terminal.assign(allocs, 0);
  for (int i = 0; i < allocs; i++) {
    Profile profile =
        Profile::from_row(registers_.table_row(kTableProfile, uint32_t(512 * port + i)));
    map.alloc_terminal[i] = profile.terminal;
    uint64_t interval = uint64_t(profile.interval());
    uint64_t phase = uint64_t(profile.phase) % interval;
    uint64_t position = (map_frame % interval + interval - phase) % interval;
    if (position == 0) budget_[port][i] = profile.fixed;
    frames_left[i] = int(interval - position);

    bool active = profile.enable && !terminals_[port][profile.terminal].suppressed;
    if (!active) continue;
    report[i] = position == 0 && profile.mode == 0;
    request[i] = uint64_t(budget_[port][i]) + (report[i] ? 1 : 0);
    if (request[i] > 0) terminal_requests[profile.terminal] = true;
  }

  // ROOM AND CUT
  int64_t terminals = std::count(terminal_requests.begin(), terminal_requests.end(), true);
  int64_t room = int64_t(config.words()) - int64_t(map.quiet) -
                 terminals * int64_t(config.overhead());
  uint64_t total = 0;
  for (uint64_t words : request) total += words;
  std::vector<uint64_t> granted(request);
  if (int64_t(total) > room) {
    map.clipped = true;
    std::vector<uint64_t> by_left(65, 0);
    for (int i = 0; i < allocs; i++) by_left[frames_left[i]] += request[i];
    int cut = 64;
    int64_t below = 0;
    for (int f = 1; f <= 64; f++) {
      if (below + int64_t(by_left[f]) > room) {
        cut = f;
        break;
      }
      below += int64_t(by_left[f]);
    }
    int64_t left = std::max<int64_t>(0, room - below);
    int rotate = int(map_frame % uint64_t(allocs));
    for (int i = 0; i < allocs; i++) {
      if (frames_left[i] > cut) granted[i] = 0;
    }
    for (int k = 0; k < allocs; k++) {
      int i = (rotate + k) % allocs;
      if (frames_left[i] != cut) continue;
      granted[i] = std::min<uint64_t>(request[i], uint64_t(left));
      left -= int64_t(granted[i]);
    }
    add_irq(irq_clipped(port), pass_cycle, pass_cycle + kPassTarget);
  }

  // BUDGET WRITE-BACK AND GRANTS
  for (int i = 0; i < allocs; i++) {
    if (granted[i] == 0) continue;
    uint64_t fixed_words = granted[i] - (report[i] ? 1 : 0);
    budget_[port][i] -= uint32_t(std::min<uint64_t>(fixed_words, budget_[port][i]));
    Grant grant;
    grant.alloc = i;
    grant.terminal = map.alloc_terminal[i];
    grant.size = uint32_t(granted[i]);
    grant.report_req = report[i];
    map.grants.push_back(grant);
  }
  std::stable_sort(map.grants.begin(), map.grants.end(), [](const Grant& a, const Grant& b) {
    return a.terminal != b.terminal ? a.terminal < b.terminal : a.alloc < b.alloc;
  });
  map.place();
  return map;
}

// DEADLINE
void GrantModel::expect_selection(int port, uint64_t frame, Selection selection) {
  forced_[port][frame] = selection;
}

void GrantModel::select(int port, uint64_t frame, uint64_t cycle) {
  PortMap* selected = map(port, frame);
  if (selected == nullptr) return;
  auto forced = forced_[port].find(frame);
  Selection selection = Selection::Full;
  if (forced != forced_[port].end()) {
    selection = forced->second;
  } else if (selected->config.deadline < kPassTarget) {
    selection = Selection::Either;
  }
  selected->selection = selection;
  selected->selection_known = selection != Selection::Either;
  if (selection == Selection::Fallback || selection == Selection::Empty) {
    add_irq(irq_pass_late(port), cycle, cycle + kIrqMargin);
  }
}

void GrantModel::resolve_selection(int port, uint64_t frame, Selection selection) {
  PortMap* selected = map(port, frame);
  if (selected == nullptr || selected->selection_known) return;
  selected->selection = selection;
  selected->selection_known = true;
  uint64_t deadline_cycle = (frame - 2) * kFrameCycles + selected->config.deadline;
  if (selection != Selection::Full) {
    add_irq(irq_pass_late(port), deadline_cycle, deadline_cycle + kIrqMargin);
  }
}

// REPORTS
void GrantModel::queue_report(int port, int alloc, int tag, uint32_t words, uint64_t cycle) {
  if (!(registers_.value(port_base(port) + kPortCtrl) & 1)) return;
  if (alloc >= sizes_.allocs_per_port) return;
  if (!profile_enabled(port, alloc)) {
    ignored_[port]++;
    add_irq(kIrqReportIgnored, cycle, cycle + kIrqMargin);
    return;
  }
  DemandState& state = demand_[port][alloc];
  state.reported = true;
  state.report = words;
  state.frame = resolve_tag(tag, cycle);
  state.presented = cycle;
}

void GrantModel::delimiter_report(int port, int tag, uint32_t word, uint64_t cycle) {
  if (!(registers_.value(port_base(port) + kPortCtrl) & 1)) return;
  uint64_t frame = resolve_tag(tag, cycle);
  const PortMap* owner = map(port, frame);
  if (owner == nullptr || !owner->built) return;
  if (word < owner->quiet) {
    add_irq(irq_ranging(port), cycle, cycle + kIrqMargin);
    return;
  }
  delimiters_[port][frame].push_back({word, cycle});
}

bool GrantModel::demand_row(int port, int alloc, uint64_t frame, uint32_t* report,
                            uint32_t* charged, int* tag) const {
  const DemandState& state = demand_[port][alloc];
  if (!state.reported) return false;
  uint64_t words = 0;
  for (uint64_t m = state.frame + 1; m <= frame + 1; m++) {
    const PortMap* selected = map(port, m);
    if (selected == nullptr || !selected->selection_known) return false;
    words += selected->words_of(alloc);
  }
  *report = state.report;
  *charged = uint32_t(words);
  *tag = int(state.frame & 3);
  return true;
}

// DELIMITER OUTCOMES
void GrantModel::record_outcome(const PendingOutcome& pending) {
  const PortMap* owner = map(pending.port, pending.frame);
  const Burst& burst = owner->bursts[pending.burst];
  bool seen = false;
  bool on_time = false;
  for (const DelimiterSeen& report : delimiters_[pending.port][pending.frame]) {
    if (report.cycle >= pending.cycle) continue;
    if (report.word < burst.span_first || report.word > burst.span_last) continue;
    seen = true;
    uint32_t tolerance = owner->config.tolerance;
    uint32_t low = burst.delimiter >= tolerance ? burst.delimiter - tolerance : 0;
    if (report.word >= low && report.word <= burst.delimiter + tolerance) on_time = true;
  }

  TerminalState& state = terminals_[pending.port][burst.terminal];
  if (on_time) {
    state.faults = 0;
    state.last = Outcome::OnTime;
    return;
  }
  state.last = seen ? Outcome::OutOfWindow : Outcome::Missing;
  state.faults = std::min(state.faults + 1, kFaultCountMax);
  uint32_t limit = registers_.value(port_base(pending.port) + kPortFaultLimit);
  if (limit != 0 && state.faults >= limit) {
    state.suppressed = true;
    add_irq(irq_delim_fault(pending.port), pending.cycle, pending.cycle + 4 * kIrqMargin);
  }
}

bool GrantModel::outcome_due(uint64_t first, uint64_t last) const {
  for (const PendingOutcome& pending : outcomes_) {
    if (pending.cycle >= first && pending.cycle <= last) return true;
  }
  return false;
}

void GrantModel::profile_written(int port, int index, uint64_t cycle) {
  (void)index;
  if (cycle % kFrameCycles >= kExposedWindow) return;
  PortMap* built = map(port, frame_of(cycle) + 2);
  if (built != nullptr) built->exposed = true;
}

void GrantModel::terminal_cleared(int port, int terminal, uint64_t cycle) {
  TerminalState& state = terminals_[port][terminal];
  (void)cycle;
  state = TerminalState();
}

// INTERRUPTS
void GrantModel::add_irq(uint32_t bits, uint64_t earliest, uint64_t latest) {
  irq_events_.push_back({bits, earliest, latest});
}

void GrantModel::irq_cleared(uint32_t bits, uint64_t cycle) {
  for (int bit = 0; bit < 32; bit++) {
    if ((bits >> bit) & 1) irq_clears_[uint32_t(bit)] = cycle;
  }
}

void GrantModel::irq_expected(uint64_t cycle, uint32_t* value, uint32_t* known) const {
  *value = 0;
  *known = kIrqGrantMask;
  for (int bit = 0; bit < 32; bit++) {
    uint32_t mask = 1u << bit;
    if (!(kIrqGrantMask & mask)) continue;
    auto clear = irq_clears_.find(uint32_t(bit));
    uint64_t cleared = clear == irq_clears_.end() ? 0 : clear->second;
    bool set = false;
    bool unsure = false;
    for (const IrqEvent& event : irq_events_) {
      if (!(event.bits & mask)) continue;
      if (event.earliest > cycle + kIrqMargin) continue;
      if (clear != irq_clears_.end() && event.latest + kIrqMargin < cleared) continue;
      bool happened = event.latest + kIrqMargin < cycle;
      bool after_clear = clear == irq_clears_.end() || event.earliest > cleared + kIrqMargin;
      if (happened && after_clear) {
        set = true;
      } else {
        unsure = true;
      }
    }
    if (set) {
      *value |= mask;
    } else if (unsure) {
      *known &= ~mask;
    }
  }
}

}  // namespace ask
