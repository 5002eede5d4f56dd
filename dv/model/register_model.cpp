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
  int count = 0;
  const RegisterInfo* global = global_registers(&count);
  for (int i = 0; i < count; i++) values_[global[i].offset] = global[i].reset;
  values_[kRegFreeCells] = uint32_t(sizes_.num_cells);
  const RegisterInfo* port = port_registers(&count);
  for (int p = 0; p < sizes_.num_ports; p++) {
    for (int i = 0; i < count; i++) values_[port_base(p) + port[i].offset] = port[i].reset;
  }
  irq_cleared_ = 0;
  table_busy_ = false;
  table_error_ = false;
  stat_busy_from_ = 0;
  stat_busy_until_ = 0;
  rows_.clear();
  data_ = Row();
}

bool RegisterModel::data_register(uint32_t address) const {
  return (address >= kRegTableData0 && address <= kRegTableIndex) || address == kRegTableCommand;
}

bool RegisterModel::stat_busy_possible(uint64_t cycle) const {
  return cycle >= stat_busy_from_ && cycle < stat_busy_until_;
}

uint32_t RegisterModel::value(uint32_t address) const {
  auto found = values_.find(address);
  return found == values_.end() ? 0 : found->second;
}

Row RegisterModel::table_row(int table, uint32_t index) const {
  auto found = rows_.find(row_key(table, index));
  return found == rows_.end() ? Row() : found->second;
}

Response RegisterModel::write(uint32_t address, uint32_t data, uint32_t strobes,
                              uint64_t write_cycle, bool observed_okay) {
  int port = -1;
  const RegisterInfo* info = find_register(address, sizes_, &port);
  if (info == nullptr || info->access == Access::ReadOnly) return Response::SlvErr;

  if (data_register(address) && table_busy_) {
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

  uint32_t enabled = strobe_mask(strobes);
  if (info->access == Access::WriteOneClear) {
    irq_cleared_ |= data & enabled & info->mask;
    return Response::Okay;
  }

  uint32_t merged = ((value(address) & ~enabled) | (data & enabled)) & info->mask;
  if (merged < info->minimum || merged > info->maximum) return Response::SlvErr;
  if (address == kRegReserveCells && merged >= uint32_t(sizes_.num_cells)) return Response::SlvErr;
  values_[address] = merged;

  if (address >= kRegTableData0 && address < kRegTableIndex) {
    data_.word[(address - kRegTableData0) / 4] = merged;
  }
  if (address == kRegReserveCells) frames_->set_reserve(merged);
  if (port >= 0 && info->offset == kPortCtrl) frames_->set_port_enable(port, merged & 1);
  if (port >= 0 && info->offset == kPortMaxLength) frames_->set_max_length(port, merged);
  return Response::Okay;
}

Response RegisterModel::table_command(uint32_t command, uint64_t write_cycle, bool observed_okay) {
  int table = int(command & 0xF);
  bool is_write = command & kTableWrite;
  uint32_t index = value(kRegTableIndex);
  if (table >= kTableCount || !table_index_valid(table, index, sizes_)) return Response::SlvErr;
  if (is_write && !table_info(table).writable) return Response::SlvErr;
  RowVerdict verdict = is_write ? table_row_verdict(table, data_, sizes_) : RowVerdict::Written;
  if (verdict == RowVerdict::Refused) return Response::SlvErr;
  (void)observed_okay;

  values_[kRegTableCommand] = command;
  table_busy_ = true;
  table_error_ = verdict == RowVerdict::TableError;
  if (is_write) {
    if (verdict != RowVerdict::Written) return Response::Okay;
    Row row = data_.masked(low_bits(table_info(table).row_bits));
    if (table == kTableTerminal) row = Row();
    rows_[row_key(table, index)] = row;
    Row full = data_;
    frames_->write_table(table, index, full, write_cycle);
  } else {
    data_ = table_row(table, index);
    for (int i = 0; i < 4; i++) values_[kRegTableData0 + 4 * i] = data_.word[i];
  }
  return Response::Okay;
}

Response RegisterModel::stat_command(uint32_t command, uint64_t write_cycle) {
  bool per_id = command & kStatTableId;
  if (!stat_row_valid(per_id, value(kRegStatIndex), sizes_)) return Response::SlvErr;
  values_[kRegStatCommand] = command;

  // A command written before init_done waits for the counters to clear.
  uint64_t start = std::max<uint64_t>(write_cycle, kInitCycles + 1);
  stat_busy_from_ = write_cycle + 1;
  stat_busy_until_ = start + 1 + (per_id ? kStatIdBusyCycles : kStatVlanBusyCycles);
  return Response::Okay;
}

ExpectedRead RegisterModel::read(uint32_t address, uint64_t read_cycle) const {
  ExpectedRead expected;
  int port = -1;
  const RegisterInfo* info = find_register(address, sizes_, &port);
  if (info == nullptr) {
    expected.response = Response::SlvErr;
    expected.check_mask = 0xFFFFFFFF;
    return expected;
  }

  expected.value = value(address);
  expected.check_mask = info->volatile_value ? 0 : 0xFFFFFFFF;

  // Table reads of block-owned state fill the data registers with values the model does not hold.
  uint32_t last_table = value(kRegTableCommand) & 0xF;
  bool data = address >= kRegTableData0 && address < kRegTableIndex;
  if (data && !(value(kRegTableCommand) & kTableWrite) && last_table < kTableCount &&
      (!table_info(last_table).writable || last_table == kTableTerminal)) {
    expected.check_mask = 0;
  }
  if (address == kRegStatus) {
    expected.value = table_error_ ? kStatusTableError : 0;
    if (!table_busy_) expected.check_mask |= kStatusTableBusy | kStatusTableError;
    if (!stat_busy_possible(read_cycle)) expected.check_mask |= kStatusStatBusy;
  }
  if (address == kRegFrameNumber) {
    expected.value = uint32_t(read_cycle / kFrameCycles);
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
