#include "register_model.h"

#include <algorithm>

namespace ask {

namespace {

uint64_t row_key(int table, uint32_t index) { return (uint64_t(table) << 32) | index; }

uint32_t strobe_mask(uint32_t strobes) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++) {
    if ((strobes >> i) & 1) mask |= 0xFFu << (8 * i);
  }
  return mask;
}

}  // namespace

RegisterModel::RegisterModel(const Sizes& sizes, FrameModel* frames)
    : sizes_(sizes), frames_(frames) {
  reset();
}

void RegisterModel::reset() {
  values_.clear();
  active_.clear();
  int count = 0;
  const RegisterInfo* global = global_registers(&count);
  for (int i = 0; i < count; i++) values_[global[i].offset] = global[i].reset;
  values_[kRegFreeCells] = uint32_t(sizes_.num_cells);
  const RegisterInfo* port = port_registers(&count);
  for (int p = 0; p < sizes_.num_ports; p++) {
    for (int i = 0; i < count; i++) values_[port_base(p) + port[i].offset] = port[i].reset;
  }
  for (const auto& [address, reset_value] : values_) {
    if (register_shadowed(address, sizes_)) active_[address] = reset_value;
  }
  irq_cleared_ = 0;
  table_busy_ = false;
  table_error_ = false;
  stat_busy_from_ = 0;
  stat_busy_until_ = 0;
  rows_.clear();
  data_ = Row();

  staged_.clear();
  replayed_cycles_.clear();
  armed_ = false;
  frame_start_ = 0;
  pass_start_ = 0;
  pending_from_ = 1;
  pending_until_ = 0;
  replay_from_ = 0;
  write_hold_from_ = 1;
  write_hold_until_ = 0;
  shadows_applied_ = false;
}

bool RegisterModel::data_register(uint32_t address) const {
  return (address >= kRegTableData0 && address <= kRegTableIndex) || address == kRegTableCommand;
}

bool RegisterModel::stat_busy_possible(uint64_t cycle) const {
  return cycle >= stat_busy_from_ && cycle < stat_busy_until_;
}

uint32_t RegisterModel::value(uint32_t address) const {
  auto found = active_.find(address);
  if (found != active_.end()) return found->second;
  return shadow(address);
}

uint32_t RegisterModel::shadow(uint32_t address) const {
  auto found = values_.find(address);
  return found == values_.end() ? 0 : found->second;
}

Row RegisterModel::table_row(int table, uint32_t index) const {
  auto found = rows_.find(row_key(table, index));
  return found == rows_.end() ? Row() : found->second;
}

bool RegisterModel::commit_pending(uint64_t cycle) const {
  return cycle >= pending_from_ && cycle < pending_until_;
}

// Rows staged before the cycle, less those replayed before it.
uint32_t RegisterModel::commit_status(uint64_t cycle) const {
  uint32_t rows = 0;
  for (const StagedRow& staged : staged_) rows += staged.staged_cycle < cycle;
  for (uint64_t replayed : replayed_cycles_) rows += replayed >= cycle;
  uint32_t status = (rows << kCommitRowsShift) & kCommitRowsMask;
  if (commit_pending(cycle)) status |= kCommitPending;
  return status;
}

// WRITES
Response RegisterModel::write(uint32_t address, uint32_t data, uint32_t strobes,
                              uint64_t write_cycle, bool observed_okay) {
  int port = -1;
  const RegisterInfo* info = find_register(address, sizes_, &port);
  if (info == nullptr || info->access == Access::ReadOnly) return Response::SlvErr;
  if (commit_pending(write_cycle) && !commit_exempt(address)) return Response::SlvErr;

  if ((data_register(address) || address == kRegCommit) && table_busy_) {
    if (!observed_okay) return Response::Either;
    table_busy_ = false;
  }

  // Only the write's response tells whether a snapshot that may still run has ended.
  if (address == kRegStatIndex || address == kRegStatCommand) {
    if (stat_busy_possible(write_cycle)) {
      if (!observed_okay) return Response::Either;
      stat_busy_until_ = 0;
    }
  }

  if (address == kRegTableCommand) return table_command(data & info->mask, write_cycle, observed_okay);
  if (address == kRegStatCommand) return stat_command(data & info->mask, write_cycle);
  if (address == kRegCommit) return commit_command(data & info->mask, write_cycle, observed_okay);

  uint32_t enabled = strobe_mask(strobes);
  if (info->access == Access::WriteOneClear) {
    irq_cleared_ |= data & enabled & info->mask;
    return Response::Okay;
  }

  uint32_t merged = ((shadow(address) & ~enabled) | (data & enabled)) & info->mask;
  if (merged < info->minimum || merged > info->maximum) return Response::SlvErr;
  if (address == kRegReserveCells && merged >= uint32_t(sizes_.num_cells)) return Response::SlvErr;
  values_[address] = merged;

  if (address >= kRegTableData0 && address < kRegTableIndex) {
    data_.word[(address - kRegTableData0) / 4] = merged;
  }
  return Response::Okay;
}

Response RegisterModel::table_command(uint32_t command, uint64_t write_cycle, bool observed_okay) {
  int table = int(command & 0xF);
  bool is_write = command & kTableWrite;
  uint32_t index = shadow(kRegTableIndex);
  if (table >= kTableCount || !table_index_valid(table, index, sizes_)) return Response::SlvErr;
  if (is_write && !table_info(table).writable) return Response::SlvErr;
  RowVerdict verdict = is_write ? table_row_verdict(table, data_, sizes_) : RowVerdict::Written;
  if (verdict == RowVerdict::Refused) return Response::SlvErr;
  (void)observed_okay;

  // STAGED WRITE
  if (is_write && table_staged(table)) {
    if (int(staged_.size()) >= kStagedQueueRows) return Response::SlvErr;
    values_[kRegTableCommand] = command;
    table_error_ = false;
    staged_.push_back({table, index, data_, write_cycle, 0});
    // The reciprocal of a scaling row with Up > Lo is computed while the write channels wait.
    if (table == kTableGroupScaling && data_.get(21, 21) > data_.get(0, 21)) {
      write_hold_from_ = write_cycle + 1;
      write_hold_until_ = write_cycle + kScalingStageHold;
    }
    return Response::Okay;
  }

  values_[kRegTableCommand] = command;
  table_busy_ = true;
  table_error_ = verdict == RowVerdict::TableError;
  if (is_write) {
    if (verdict == RowVerdict::Written) write_row(table, index, data_, write_cycle);
  } else {
    data_ = table_row(table, index);
    for (int i = 0; i < 4; i++) values_[kRegTableData0 + 4 * i] = data_.word[i];
  }
  return Response::Okay;
}

void RegisterModel::write_row(int table, uint32_t index, const Row& data, uint64_t write_cycle) {
  Row row = data.masked(low_bits(table_info(table).row_bits));
  if (table == kTableTerminal) row = Row();
  rows_[row_key(table, index)] = row;
  frames_->write_table(table, index, data, write_cycle);
  for (auto& listener : row_listeners_) listener(table, index, data, write_cycle);
}

Response RegisterModel::stat_command(uint32_t command, uint64_t write_cycle) {
  if (!stat_command_valid(command, shadow(kRegStatIndex), sizes_)) return Response::SlvErr;
  bool per_id = (command & kStatTableMask) == kStatTableId;
  values_[kRegStatCommand] = command;

  // A command written before init_done waits for the counters to clear.
  uint64_t start = std::max<uint64_t>(write_cycle, kInitCycles + 1);
  stat_busy_from_ = write_cycle + 1;
  stat_busy_until_ = start + 1 + (per_id ? kStatIdBusyCycles : kStatVlanBusyCycles);
  return Response::Okay;
}

// COMMIT
Response RegisterModel::commit_command(uint32_t command, uint64_t write_cycle,
                                       bool observed_okay) {
  (void)observed_okay;
  if (!(command & kCommitArm)) return Response::Okay;

  uint64_t frame_start = commit_frame_start(write_cycle);
  std::vector<int> tables;
  for (const StagedRow& staged : staged_) tables.push_back(staged.table);
  ReplayPlan plan = replay_plan(frame_start, tables);
  std::deque<StagedRow> replay;
  for (size_t k = 0; k < plan.order.size(); k++) {
    replay.push_back(staged_[plan.order[k]]);
    replay.back().replay_cycle = plan.cycles[k];
  }
  staged_.swap(replay);
  armed_ = true;
  frame_start_ = frame_start;
  pass_start_ = plan.pass_start;
  pending_from_ = write_cycle + 1;
  pending_until_ = plan.pending_end;
  replay_from_ = staged_.empty() ? 0 : frame_start - 1;
  shadows_applied_ = false;
  replayed_cycles_.clear();
  return Response::Okay;
}

void RegisterModel::apply_shadows() {
  for (auto& [address, active] : active_) active = shadow(address);
  frames_->set_reserve(value(kRegReserveCells));
  for (int p = 0; p < sizes_.num_ports; p++) {
    frames_->set_port_enable(p, value(port_base(p) + kPortCtrl) & 1);
    frames_->set_max_length(p, value(port_base(p) + kPortMaxLength));
  }
}

void RegisterModel::advance(uint64_t cycle) {
  if (!armed_) return;

  // SHADOW COPY
  if (!shadows_applied_ && cycle + 1 >= frame_start_) {
    shadows_applied_ = true;
    apply_shadows();
    for (auto& listener : apply_listeners_) listener(frame_start_, pass_start_);
  }

  // REPLAY
  while (shadows_applied_ && !staged_.empty() && staged_.front().replay_cycle <= cycle) {
    StagedRow staged = staged_.front();
    staged_.pop_front();
    replayed_cycles_.push_back(staged.replay_cycle);
    // Replayed rows set table_error and never clear it.
    RowVerdict verdict = table_row_verdict(staged.table, staged.row, sizes_);
    if (verdict == RowVerdict::TableError) table_error_ = true;
    if (verdict == RowVerdict::Written) {
      write_row(staged.table, staged.index, staged.row, staged.replay_cycle);
    }
  }

  if (shadows_applied_ && staged_.empty() && cycle + 1 >= pending_until_) armed_ = false;
}

// READS
ExpectedRead RegisterModel::read(uint32_t address, uint64_t read_cycle) const {
  ExpectedRead expected;
  int port = -1;
  const RegisterInfo* info = find_register(address, sizes_, &port);
  if (info == nullptr) {
    expected.response = Response::SlvErr;
    expected.check_mask = 0xFFFFFFFF;
    return expected;
  }

  expected.value = shadow(address);
  expected.check_mask = info->volatile_value ? 0 : 0xFFFFFFFF;

  // Table reads of block-owned state fill the data registers with values the model does not hold.
  uint32_t last_table = shadow(kRegTableCommand) & 0xF;
  bool data = address >= kRegTableData0 && address < kRegTableIndex;
  if (data && !(shadow(kRegTableCommand) & kTableWrite) && last_table < kTableCount &&
      (!table_info(last_table).writable || last_table == kTableTerminal)) {
    expected.check_mask = 0;
  }
  if (address == kRegStatus) {
    expected.value = table_error_ ? kStatusTableError : 0;
    if (!table_busy_) expected.check_mask |= kStatusTableBusy | kStatusTableError;
    if (!stat_busy_possible(read_cycle)) expected.check_mask |= kStatusStatBusy;

    // A refused replayed row sets table_error somewhere in its slot.
    bool replaying = replay_from_ != 0 && read_cycle >= replay_from_ && read_cycle < pending_until_;
    if (replaying) expected.check_mask &= ~kStatusTableError;
  }
  if (address == kRegFrameNumber) {
    expected.value = uint32_t(read_cycle / kFrameCycles);
    expected.check_mask = 0xFFFFFFFF;
  }
  if (address == kRegCommitStatus) {
    expected.value = commit_status(read_cycle);
    expected.check_mask = 0xFFFFFFFF;
  }
  if (address == kRegIrqStatus) {
    expected.value = frames_->irq_bits() & ~irq_cleared_;
    expected.check_mask = 0;
  }
  if (address == kRegVlanInvalidDrops) expected.value = frames_->counters().vlan_invalid;
  if (address == kRegAdmitDrops) expected.value = frames_->counters().admit;
  if (address == kRegRedDrops) expected.value = frames_->counters().red;
  if (port >= 0) {
    const PortCounters& counters = frames_->counters().port[port];
    switch (info->offset) {
      case kPortRuntDrops: expected.value = counters.runt; break;
      case kPortFcsDrops: expected.value = counters.fcs; break;
      case kPortOversizeDrops: expected.value = counters.oversize; break;
      case kPortMemberDrops: expected.value = counters.member; break;
      case kPortMalformedDrops: expected.value = counters.malformed; break;
      case kPortTruncatedDrops: expected.value = counters.truncated; break;
      default: break;
    }
  }
  return expected;
}

}  // namespace ask
