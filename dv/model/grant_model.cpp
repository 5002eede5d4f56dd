#include "grant_model.h"

#include <algorithm>

#include "register_model.h"

namespace ask {

namespace {

constexpr uint64_t kIrqMargin = 16;
constexpr uint32_t kFaultCountMax = 255;
constexpr uint64_t kRowDelay = 5;  // an outcome due in T reaches the terminal row in T + 5

}  // namespace

// PROFILE ROWS
Row Profile::row() const {
  Row row;
  row.set(0, 16, monitor_step);
  row.set(16, 16, maximum);
  row.set(32, 16, non_assured);
  row.set(48, 22, assured);
  row.set(70, 22, fixed);
  row.set(92, 8, uint64_t(weight));
  row.set(100, 6, uint64_t(phase));
  row.set(106, 3, uint64_t(interval_log));
  row.set(109, 5, uint64_t(group));
  row.set(114, 7, uint64_t(terminal));
  row.set(121, 1, uint64_t(mode));
  row.set(122, 1, enable);
  return row;
}

Profile Profile::from_row(const Row& row) {
  Profile profile;
  profile.monitor_step = uint32_t(row.get(0, 16));
  profile.maximum = uint32_t(row.get(16, 16));
  profile.non_assured = uint32_t(row.get(32, 16));
  profile.assured = uint32_t(row.get(48, 22));
  profile.fixed = uint32_t(row.get(70, 22));
  profile.weight = int(row.get(92, 8));
  profile.phase = int(row.get(100, 6));
  profile.interval_log = int(row.get(106, 3));
  profile.group = int(row.get(109, 5));
  profile.terminal = int(row.get(114, 7));
  profile.mode = int(row.get(121, 1));
  profile.enable = row.get(122, 1) != 0;
  return profile;
}

PortConfig PortConfig::read(const RegisterModel& registers, int port, bool shadows) {
  PortConfig config;
  uint32_t base = port_base(port);
  auto value = [&](uint32_t offset) {
    return shadows ? registers.shadow(base + offset) : registers.value(base + offset);
  };
  uint32_t control = value(kPortCtrl);
  uint32_t overhead = value(kPortOverhead);
  uint32_t window = value(kPortWindow);
  uint32_t quiet = value(kPortQuiet);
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
  config.deadline = value(kPortDeadline);
  config.fault_limit = value(kPortFaultLimit);
  config.report_lag = value(kPortReportLag);
  config.idle_words = value(kPortIdleWords) & 0xFFFF;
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

uint32_t PortMap::data_words_of(int alloc) const {
  if (selection == Selection::Empty) return 0;
  uint32_t words = 0;
  for (const Grant& grant : grants) {
    if (grant.alloc == alloc) words += grant.size - (grant.report_req ? 1 : 0);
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

void PortMap::choose(Selection chosen) {
  selection = chosen;
  grants = chosen == Selection::Fallback ? guaranteed_grants : full_grants;
  place();
}

GrantModel::GrantModel(const Sizes& sizes, const RegisterModel& registers)
    : sizes_(sizes), registers_(registers) {
  reset();
}

void GrantModel::reset() {
  int ports = sizes_.num_ports;
  budget_.assign(ports, std::vector<uint32_t>(sizes_.allocs_per_port, 0));
  assured_budget_.assign(ports, std::vector<uint32_t>(sizes_.allocs_per_port, 0));
  estimate_.assign(ports, std::vector<uint64_t>(sizes_.allocs_per_port, 0));
  pending_poll_.assign(ports, std::vector<bool>(sizes_.allocs_per_port, false));
  used_.assign(ports, {});
  group_yellow_.assign(kNumGroups, 0);
  terminals_.assign(ports, std::vector<TerminalState>(kTerminalsPerPort));
  demand_.assign(ports, std::vector<DemandState>(sizes_.allocs_per_port));
  maps_.assign(ports, {});
  forced_.assign(ports, {});
  delimiters_.assign(ports, {});
  outcomes_.clear();
  clears_.clear();
  pass_starts_.clear();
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

uint64_t GrantModel::pass_start(uint64_t frame) const {
  uint64_t frame_start = frame * kFrameCycles;
  auto found = pass_starts_.find(frame_start);
  return found == pass_starts_.end() ? frame_start : found->second;
}

void GrantModel::apply(uint64_t frame_start, uint64_t pass_start) {
  pass_starts_[frame_start] = pass_start;
  while (pass_starts_.size() > 4) pass_starts_.erase(pass_starts_.begin());
}

// CYCLE EVENTS
void GrantModel::tick(uint64_t cycle) {
  uint64_t frame = frame_of(cycle);
  uint64_t frame_cycle = cycle % kFrameCycles;

  if (frame_cycle == 0) {
    for (int p = 0; p < sizes_.num_ports; p++) {
      const PortMap* current = map(p, frame);
      if (current == nullptr || !current->built) continue;
      for (size_t k = 0; k < current->bursts.size(); k++) {
        if (current->selection == Selection::Empty) break;
        const Burst& burst = current->bursts[k];
        uint64_t lag = current->config.report_lag;
        uint64_t words = uint64_t(burst.span_last) + 1 + lag;
        uint64_t due = cycle + words * current->config.step() - 1;
        outcomes_.push_back({p, frame, int(k), due + kRowDelay});
      }
    }
  }
  // The pass takes every terminal's suppression as the row stands when it starts, before the
  // outcomes and clears of its start cycle below. These count from the next pass, which starts
  // after the row changed, even when they land while this one still runs.
  if (cycle == pass_start(frame)) run_pass(frame, cycle);

  for (int p = 0; p < sizes_.num_ports; p++) {
    uint32_t deadline = registers_.value(port_base(p) + kPortDeadline);
    if (frame_cycle == deadline) select(p, frame + 2, cycle);
  }

  // A clear in the cycle an outcome reaches the row goes first.
  while (!clears_.empty() && clears_.front().cycle <= cycle) {
    const PendingClear& clear = clears_.front();
    terminals_[clear.port][clear.terminal] = TerminalState();
    clears_.pop_front();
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

uint32_t GrantModel::congestion_scale(uint64_t yellow, uint32_t lower, uint32_t upper) {
  if (upper == 0 || yellow <= lower) return uint32_t(kScaleOne);
  if (yellow >= upper) return 0;
  uint64_t factor = (uint64_t(1) << 32) / uint64_t(upper - lower);
  return uint32_t((uint64_t(upper) - yellow) * factor / kScaleOne);
}

namespace {

uint64_t scaled(uint64_t words, uint32_t scale) { return words * scale / kScaleOne; }

// Shares words among the requests of one class and returns the words it leaves.
int64_t share_class(std::vector<AllocPass>& ids, uint64_t AllocPass::*request,
                    uint64_t AllocPass::*granted, int64_t words, const std::vector<int>& order) {
  if (words <= 0) return words;
  uint64_t wanted = 0;
  for (const AllocPass& id : ids) wanted += id.*request;
  if (wanted <= uint64_t(words)) {
    for (AllocPass& id : ids) id.*granted = id.*request;
    return words - int64_t(wanted);
  }

  // WEIGHTED ROUNDS
  int64_t left = words;
  for (int round = 0; round < 2; round++) {
    uint64_t weights = 0;
    for (const AllocPass& id : ids) {
      if (id.*granted < id.*request) weights += uint64_t(id.weight);
    }
    if (weights == 0) continue;
    uint64_t share = uint64_t(left) * kScaleOne / weights;
    int64_t given = 0;
    for (AllocPass& id : ids) {
      if (id.*granted >= id.*request) continue;
      uint64_t add = std::min(id.*request - id.*granted, uint64_t(id.weight) * share / kScaleOne);
      id.*granted += add;
      given += int64_t(add);
    }
    left -= given;
  }

  // SWEEP
  for (size_t k = 0; k < order.size() && left > 0; k++) {
    AllocPass& id = ids[order[k]];
    uint64_t add = std::min(id.*request - id.*granted, uint64_t(left));
    id.*granted += add;
    left -= int64_t(add);
  }
  return left;
}

// Terminals that first appear in a class: no ID in an earlier class, one in this.
int64_t new_terminals(const std::vector<AllocPass>& ids, uint64_t AllocPass::*request,
                      std::vector<bool>& seen) {
  std::vector<bool> appear(kTerminalsPerPort, false);
  for (const AllocPass& id : ids) {
    if (id.*request > 0 && !seen[id.terminal]) appear[id.terminal] = true;
  }
  int64_t count = 0;
  for (int t = 0; t < kTerminalsPerPort; t++) {
    if (!appear[t]) continue;
    seen[t] = true;
    count++;
  }
  return count;
}

// One fill sweep in serving order over the words each ID still misses. Returns F after it.
int64_t fill_sweep(std::vector<AllocPass>& ids, const std::vector<int>& order,
                   std::vector<bool>& open, int64_t fill, int64_t overhead, bool with_best_effort) {
  for (int i : order) {
    AllocPass& id = ids[i];
    uint64_t wanted = id.guaranteed + id.non_assured + (with_best_effort ? id.best_effort : 0);
    uint64_t have = id.granted_guaranteed + id.granted_non_assured + id.fill +
                    (with_best_effort ? id.granted_best_effort : 0);
    if (wanted <= have) continue;
    uint64_t missing = wanted - have;
    uint64_t given = 0;
    if (open[id.terminal]) {
      given = std::min<uint64_t>(missing, uint64_t(std::max<int64_t>(0, fill)));
    } else if (fill > overhead) {
      open[id.terminal] = true;
      fill -= overhead;
      given = std::min<uint64_t>(missing, uint64_t(fill));
    }
    id.fill += given;
    fill -= int64_t(given);
  }
  return fill;
}

}  // namespace

// The k-th ID served is rev((rev(M mod A) + k) mod A), with rev reversing log2(A) bits.
std::vector<int> GrantModel::serving_order(uint64_t map_frame, int allocs) {
  int bits = 0;
  while ((1 << bits) < allocs) bits++;
  auto reverse = [bits](uint32_t value) {
    uint32_t out = 0;
    for (int b = 0; b < bits; b++) out |= ((value >> b) & 1u) << (bits - 1 - b);
    return out;
  };
  uint32_t mask = uint32_t(allocs) - 1;
  uint32_t start = reverse(uint32_t(map_frame) & mask);
  std::vector<int> order(allocs);
  for (int k = 0; k < allocs; k++) order[k] = int(reverse((start + uint32_t(k)) & mask));
  return order;
}

uint64_t GrantModel::status_demand(int port, int alloc, uint64_t pass_frame, bool* known) const {
  const DemandState& state = demand_[port][alloc];
  uint64_t pass_cycle = pass_frame * kFrameCycles;
  const DemandReport* usable = &state;
  if (!state.reported || state.presented >= pass_cycle) usable = &state.earlier;
  if (!usable->reported || usable->presented >= pass_cycle) return 0;
  if (!report_fresh(*usable, pass_frame)) return 0;
  uint64_t charged = 0;
  for (uint64_t m = usable->frame + 1; m <= pass_frame + 1; m++) {
    const PortMap* selected = map(port, m);
    if (selected == nullptr) continue;
    if (!selected->selection_known) *known = false;
    charged += selected->data_words_of(alloc);
  }
  return usable->report > charged ? usable->report - charged : 0;
}

// A report arrived in frame a counts for the passes of frames N with
// floor(N / 1,024) <= floor(a / 1,024) + 1.
bool GrantModel::report_fresh(const DemandReport& report, uint64_t pass_frame) {
  uint64_t arrived = report.presented / kFrameCycles;
  return pass_frame / kReportEpochFrames <= arrived / kReportEpochFrames + 1;
}

// Estimates of the pass of frame N from the selected map and the used words of frame N - 2.
void GrantModel::update_estimates(int port, uint64_t pass_frame, uint32_t idle_words) {
  if (pass_frame < 2) return;
  uint64_t frame = pass_frame - 2;
  const PortMap* selected = map(port, frame);
  for (int i = 0; i < sizes_.allocs_per_port; i++) {
    Profile profile =
        Profile::from_row(registers_.table_row(kTableProfile, uint32_t(512 * port + i)));
    if (!profile.enable || profile.mode != 1) continue;
    uint64_t granted = selected == nullptr ? 0 : selected->data_words_of(i);
    uint64_t used = used_words(port, i, frame);
    uint64_t& estimate = estimate_[port][i];
    if (granted == 0) continue;
    if (used > 0 && used + idle_words >= granted) {
      estimate = std::min(estimate + profile.monitor_step, kEstimateMax);
    } else {
      estimate = used;
    }
  }
}

uint32_t GrantModel::used_words(int port, int index, uint64_t frame) const {
  auto found = used_[port].find(frame);
  return found == used_[port].end() ? 0 : found->second[index];
}

PortMap GrantModel::build_map(int port, uint64_t map_frame, uint64_t pass_cycle) {
  PortMap map;
  map.frame = map_frame;
  map.built = true;
  map.config = PortConfig::read(registers_, port);
  const PortConfig& config = map.config;
  uint64_t pass_frame = map_frame - 2;
  map.pass_delay = uint32_t(pass_cycle - pass_frame * kFrameCycles);
  int64_t overhead = int64_t(config.overhead());

  // QUIET WINDOW
  uint64_t period_mask = (uint64_t(1) << config.quiet_period_log) - 1;
  bool quiet_frame = ((map_frame - config.quiet_phase) & period_mask) == 0;
  map.quiet = config.quiet_length > 0 && quiet_frame ? config.quiet_length : 0;

  // CONGESTION SCALES
  map.scale.assign(kNumGroups, uint32_t(kScaleOne));
  for (int group = 0; group < kNumGroups; group++) {
    Row row = registers_.table_row(kTableGroupScaling, uint32_t(group));
    map.scale[group] = congestion_scale(group_yellow_[group], uint32_t(row.get(0, 21)),
                                        uint32_t(row.get(21, 21)));
  }

  // REQUESTS
  update_estimates(port, pass_frame, config.idle_words);
  int allocs = sizes_.allocs_per_port;
  std::vector<int> order = serving_order(map_frame, allocs);
  map.alloc_terminal.assign(allocs, 0);
  map.ids.assign(allocs, AllocPass());
  bool demand_known = true;
  for (int i = 0; i < allocs; i++) {
    Profile profile =
        Profile::from_row(registers_.table_row(kTableProfile, uint32_t(512 * port + i)));
    AllocPass& id = map.ids[i];
    map.alloc_terminal[i] = profile.terminal;
    id.terminal = profile.terminal;
    id.weight = profile.weight;
    id.maximum = profile.maximum;

    uint64_t interval = uint64_t(profile.interval());
    uint64_t phase = uint64_t(profile.phase) % interval;
    uint64_t position = (map_frame % interval + interval - phase) % interval;
    if (position == 0) {
      budget_[port][i] = profile.fixed;
      assured_budget_[port][i] = profile.assured;
    }
    id.frames_left = int(interval - position);
    id.fixed_budget = budget_[port][i];
    id.assured_budget = assured_budget_[port][i];

    id.active = profile.enable && !terminals_[port][profile.terminal].suppressed;
    if (!id.active) continue;
    // A status poll clipped away stays pending, and a monitoring probe adds to the demand.
    if (profile.mode == 0) {
      id.report = position == 0 || pending_poll_[port][i];
      id.poll = id.report ? 1 : 0;
      id.demand = status_demand(port, i, pass_frame, &demand_known);
    } else {
      id.demand = estimate_[port][i] + (position == 0 ? profile.monitor_step : 0);
    }

    uint32_t scale = map.scale[profile.group];
    uint64_t after_fixed = id.demand > id.fixed_budget ? id.demand - id.fixed_budget : 0;
    uint64_t assured = std::min(id.assured_budget, after_fixed);
    uint64_t non_assured = std::min<uint64_t>(profile.non_assured, after_fixed - assured);
    id.guaranteed = id.poll + id.fixed_budget + assured;
    id.non_assured = scaled(non_assured, scale);
    uint64_t below = id.guaranteed + id.non_assured;
    uint64_t room = id.maximum > below ? id.maximum - below : 0;
    id.best_effort = scaled(std::min(room, after_fixed - assured - non_assured), scale);
  }
  // A demand charged against a map whose deadline outcome is not known yet leaves only the
  // invariants, unless no ID needs its demand.
  if (!demand_known) {
    for (const AllocPass& id : map.ids) {
      if (id.active && id.maximum + id.assured_budget > 0) map.exposed = true;
    }
  }

  // GUARANTEED STEP
  // Parts in serving order of the cut: 2 (frames_left - 1) for poll and fixed words, one more
  // for assured words. A terminal's overhead loads the first part in which it has words.
  constexpr int kParts = 128;
  auto first_words = [](const AllocPass& id) { return id.active ? id.poll + id.fixed_budget : 0; };
  std::vector<uint64_t> part_words(kParts, 0);
  std::vector<int> terminal_part(kTerminalsPerPort, kParts);
  for (const AllocPass& id : map.ids) {
    uint64_t first = first_words(id);
    uint64_t assured = id.guaranteed - first;
    int level = 2 * (id.frames_left - 1);
    part_words[level] += first;
    part_words[level + 1] += assured;
    int part = first > 0 ? level : assured > 0 ? level + 1 : kParts;
    terminal_part[id.terminal] = std::min(terminal_part[id.terminal], part);
  }
  std::vector<uint64_t> load = part_words;
  for (int t = 0; t < kTerminalsPerPort; t++) {
    if (terminal_part[t] < kParts) load[terminal_part[t]] += uint64_t(overhead);
  }
  int64_t room = int64_t(config.words()) - int64_t(map.quiet);
  int64_t loaded = 0;
  for (uint64_t words : load) loaded += int64_t(words);
  if (loaded <= room) {
    for (AllocPass& id : map.ids) id.granted_guaranteed = id.guaranteed;
  } else {
    map.clipped = true;
    int cut = 0;
    int64_t below = 0;
    while (cut < kParts - 1 && below + int64_t(load[cut]) <= room) below += int64_t(load[cut++]);
    int cut_level = cut / 2 + 1;
    bool cut_in_assured = cut % 2 == 1;
    int64_t left = std::max<int64_t>(0, room - below);
    std::vector<bool> open(kTerminalsPerPort, false);
    for (int t = 0; t < kTerminalsPerPort; t++) open[t] = terminal_part[t] < cut;
    for (int i : order) {
      AllocPass& id = map.ids[i];
      if (id.frames_left < cut_level) id.granted_guaranteed = id.guaranteed;
      if (id.frames_left != cut_level) continue;
      uint64_t first = first_words(id);
      uint64_t part = cut_in_assured ? id.guaranteed - first : first;
      uint64_t share = 0;
      if (part > 0 && open[id.terminal]) {
        share = std::min<uint64_t>(part, uint64_t(left));
      } else if (part > 0 && left > overhead) {
        open[id.terminal] = true;
        left -= overhead;
        share = std::min<uint64_t>(part, uint64_t(left));
      }
      left -= int64_t(share);
      id.granted_guaranteed = (cut_in_assured ? first : 0) + share;
    }
    add_irq(irq_clipped(port), pass_cycle, pass_cycle + kPassTarget);
  }

  // NON-ASSURED AND BEST-EFFORT STEPS
  std::vector<bool> seen(kTerminalsPerPort, false);
  int64_t left = room - new_terminals(map.ids, &AllocPass::granted_guaranteed, seen) * overhead;
  for (const AllocPass& id : map.ids) left -= int64_t(id.granted_guaranteed);
  int64_t shared = left - new_terminals(map.ids, &AllocPass::non_assured, seen) * overhead;
  left = share_class(map.ids, &AllocPass::non_assured, &AllocPass::granted_non_assured, shared,
                     order);
  shared = left - new_terminals(map.ids, &AllocPass::best_effort, seen) * overhead;
  share_class(map.ids, &AllocPass::best_effort, &AllocPass::granted_best_effort, shared, order);

  // FILL STEP
  // Guaranteed and non-assured words first, then best effort, then the extension.
  std::vector<bool> open(kTerminalsPerPort, false);
  int64_t fill = room;
  for (const AllocPass& id : map.ids) {
    uint64_t words = id.total();
    fill -= int64_t(words);
    if (words > 0) open[id.terminal] = true;
  }
  fill -= std::count(open.begin(), open.end(), true) * overhead;
  fill = fill_sweep(map.ids, order, open, fill, overhead, false);
  fill = fill_sweep(map.ids, order, open, fill, overhead, true);
  int last_open = -1;
  bool unmet = false;
  for (int i : order) {
    const AllocPass& id = map.ids[i];
    if (id.requested() > id.total()) unmet = true;
    if (id.total() > 0 && id.total() < id.maximum) last_open = i;
  }
  map.oversubscribed = unmet;
  if (unmet && fill > 0 && last_open >= 0) {
    AllocPass& id = map.ids[last_open];
    id.extension = std::min<uint64_t>(uint64_t(fill), id.maximum - id.total());
    fill -= int64_t(id.extension);
  }
  map.unallocated = uint32_t(std::max<int64_t>(0, fill));

  // BUDGET WRITE-BACK
  for (int i = 0; i < allocs; i++) {
    AllocPass& id = map.ids[i];
    uint64_t words = id.granted_guaranteed;
    uint64_t poll_words = std::min(words, id.poll);
    uint64_t fixed_words = std::min(words - poll_words, id.fixed_budget);
    uint64_t assured_words = words - poll_words - fixed_words;
    budget_[port][i] = uint32_t(id.fixed_budget - fixed_words);
    assured_budget_[port][i] = uint32_t(id.assured_budget - assured_words);
    pending_poll_[port][i] = id.report && id.granted_guaranteed == 0;
  }

  // GRANTS
  auto by_terminal = [](const Grant& a, const Grant& b) {
    return a.terminal != b.terminal ? a.terminal < b.terminal : a.alloc < b.alloc;
  };
  for (int i = 0; i < allocs; i++) {
    const AllocPass& id = map.ids[i];
    Grant grant;
    grant.alloc = i;
    grant.terminal = id.terminal;
    grant.report_req = id.report && id.granted_guaranteed > 0;
    if (id.total() > 0) {
      grant.size = uint32_t(id.total());
      map.full_grants.push_back(grant);
    }
    if (id.granted_guaranteed > 0) {
      grant.size = uint32_t(id.granted_guaranteed);
      map.guaranteed_grants.push_back(grant);
    }
  }
  std::stable_sort(map.full_grants.begin(), map.full_grants.end(), by_terminal);
  std::stable_sort(map.guaranteed_grants.begin(), map.guaranteed_grants.end(), by_terminal);
  map.choose(Selection::Full);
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
  } else if (selected->config.deadline < kPassTarget + selected->pass_delay) {
    selection = Selection::Either;
  }
  selected->choose(selection);
  selected->selection_known = selection != Selection::Either;
  if (selection == Selection::Fallback || selection == Selection::Empty) {
    add_irq(irq_pass_late(port), cycle, cycle + kIrqMargin);
  }
}

void GrantModel::resolve_selection(int port, uint64_t frame, Selection selection) {
  PortMap* selected = map(port, frame);
  if (selected == nullptr || selected->selection_known) return;
  selected->choose(selection);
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
  if (state.reported && frame_of(state.presented) < frame_of(cycle)) {
    state.earlier = static_cast<const DemandReport&>(state);
  }
  state.reported = true;
  state.report = words;
  state.frame = resolve_tag(tag, cycle);
  state.presented = cycle;
}

// Every frame word counts one used word for its own index and tag, and a start word counts
// ENCAP_WORDS more, whatever becomes of its Ethernet frame.
void GrantModel::frame_word(int port, const FramerWord& word, uint64_t cycle) {
  if (!(registers_.value(port_base(port) + kPortCtrl) & 1) || word.kind != 0) return;
  if (word.alloc >= sizes_.allocs_per_port) return;
  uint64_t presented = frame_of(cycle);
  uint64_t back = (presented - uint64_t(word.frame_tag)) & 3;
  if (back > 1 || back > presented) return;
  uint32_t words = 1;
  if (word.sof) words += registers_.value(port_base(port) + kPortEncapWords) & 0xFF;
  std::vector<uint32_t>& used = used_[port][presented - back];
  if (used.empty()) used.assign(sizes_.allocs_per_port, 0);
  used[word.alloc] = std::min(used[word.alloc] + words, kUsedWordsMax);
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
    words += selected->data_words_of(alloc);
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
  uint64_t due = pending.cycle - kRowDelay;  // T
  bool seen = false;
  bool on_time = false;
  for (const DelimiterSeen& report : delimiters_[pending.port][pending.frame]) {
    if (report.cycle >= due) continue;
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
    add_irq(irq_delim_fault(pending.port), due, pending.cycle + 4 * kIrqMargin);
  }
}

bool GrantModel::outcome_due(uint64_t first, uint64_t last) const {
  for (const PendingOutcome& pending : outcomes_) {
    if (pending.cycle >= first && pending.cycle <= last) return true;
  }
  return false;
}

void GrantModel::terminal_cleared(int port, int terminal, uint64_t write_cycle) {
  clears_.push_back({port, terminal, write_cycle + 1});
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

// HANDOVER STREAM
HandoverStream::HandoverStream(const GrantModel& grants, const RegisterModel& registers,
                               int port)
    : grants_(grants), registers_(registers), port_(port) {
  reset();
}

void HandoverStream::reset() {
  read_.clear();
  unread_.clear();
  running_ = 0;
  running_length_ = 0;
  last_ready_ = 0;
  cuts_.clear();
  unsettled_ = 0;
}

void HandoverStream::tick(uint64_t cycle, bool ready) {
  if (cycle % kFrameCycles == registers_.value(kRegHandoverCycle)) start(cycle);
  if (ready) last_ready_ = cycle;
}

// Records move to the read-ahead only as the framer takes them, and a start fills it. That is
// what the port has read only after kHandoverSettle cycles of ready low, so a start that needs
// it sooner is counted as unsettled.
void HandoverStream::start(uint64_t cycle) {
  if (!unread_.empty()) {
    if (last_ready_ + kHandoverSettle >= cycle) unsettled_++;
    while (read_.size() < kHandoverReadAhead && !unread_.empty()) {
      read_.push_back(unread_.front());
      unread_.pop_front();
    }
    if (!unread_.empty()) {
      cuts_.push_back({running_, cycle, running_length_ - unread_.size(), running_length_});
      unread_.clear();
    }
  }

  uint64_t frame = cycle / kFrameCycles + 1;
  const PortMap* map = grants_.map(port_, frame);
  std::vector<GrantRecord> records;
  if (map == nullptr) {
    unsettled_++;
  } else if (!map->built) {
    records = map->records(false);
  } else if (map->selection == Selection::Empty) {
    // An empty map may carry the quiet window or not.
    unsettled_++;
    PortMap empty = *map;
    empty.grants.clear();
    records = empty.records(true);
  } else {
    if (!map->selection_known) unsettled_++;
    records = map->records(map->selection == Selection::Fallback);
  }
  for (const GrantRecord& record : records) {
    Due due;
    due.record = record;
    due.map_frame = frame;
    due.earliest = cycle + kHandoverFirstValid;
    unread_.push_back(due);
  }
  running_ = frame;
  running_length_ = records.size();
}

const HandoverStream::Due* HandoverStream::next() const {
  if (!read_.empty()) return &read_.front();
  return unread_.empty() ? nullptr : &unread_.front();
}

void HandoverStream::accept() {
  if (!read_.empty()) {
    read_.pop_front();
  } else if (!unread_.empty()) {
    unread_.pop_front();
  }
}

}  // namespace ask
