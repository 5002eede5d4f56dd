#include "reg_map.h"

namespace ask {

namespace {

const RegisterInfo kGlobal[] = {
    {kRegId, "ID", Access::ReadOnly, kIdValue, 0xFFFFFFFF, 0, 0xFFFFFFFF, false},
    {kRegStatus, "STATUS", Access::ReadOnly, 0, 0xF, 0, 0xFFFFFFFF, true},
    {kRegFrameNumber, "FRAME_NUMBER", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegPassCycles, "PASS_CYCLES", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegFreeCells, "FREE_CELLS", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegIrqStatus, "IRQ_STATUS", Access::WriteOneClear, 0, kIrqMask, 0, 0xFFFFFFFF, true},
    {kRegIrqEnable, "IRQ_ENABLE", Access::ReadWrite, 0, kIrqMask, 0, 0xFFFFFFFF, false},
    {kRegUplink, "UPLINK", Access::ReadWrite, 1, 0x1, 0, 0xFFFFFFFF, false},
    {kRegHandoverCycle, "HANDOVER_CYCLE", Access::ReadWrite, 36000, 0xFFFF, 0, 38000, false},
    {kRegReserveCells, "RESERVE_CELLS", Access::ReadWrite, 768, 0x1FFF, 0, 0xFFFFFFFF, false},
    {kRegCommit, "COMMIT", Access::Command, 0, 0x1, 0, 0xFFFFFFFF, false},
    {kRegCommitStatus, "COMMIT_STATUS", Access::ReadOnly, 0, kCommitRowsMask | kCommitPending, 0,
     0xFFFFFFFF, true},
    {kRegTableData0, "TBL_DATA0", Access::ReadWrite, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, false},
    {kRegTableData0 + 4, "TBL_DATA1", Access::ReadWrite, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, false},
    {kRegTableData0 + 8, "TBL_DATA2", Access::ReadWrite, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, false},
    {kRegTableData0 + 12, "TBL_DATA3", Access::ReadWrite, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, false},
    {kRegTableIndex, "TBL_INDEX", Access::ReadWrite, 0, 0xFFFF, 0, 0xFFFFFFFF, false},
    {kRegTableCommand, "TBL_CMD", Access::Command, 0, 0x10F, 0, 0xFFFFFFFF, false},
    {kRegVlanInvalidDrops, "VLAN_INVALID_DROPS", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegAdmitDrops, "ADMIT_DROPS", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegRedDrops, "RED_DROPS", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatIndex, "STAT_INDEX", Access::ReadWrite, 0, 0xFFFF, 0, 0xFFFFFFFF, false},
    {kRegStatCommand, "STAT_CMD", Access::Command, 0, 0x103, 0, 0xFFFFFFFF, false},
    {kRegStatData0, "STAT_DATA0", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatData0 + 4, "STAT_DATA1", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatData0 + 8, "STAT_DATA2", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatData0 + 12, "STAT_DATA3", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatData0 + 16, "STAT_DATA4", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatData0 + 20, "STAT_DATA5", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatData0 + 24, "STAT_DATA6", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatData0 + 28, "STAT_DATA7", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatData0 + 32, "STAT_DATA8", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatData0 + 36, "STAT_DATA9", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatData0 + 40, "STAT_DATA10", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kRegStatData0 + 44, "STAT_DATA11", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
};

const RegisterInfo kPort[] = {
    {kPortCtrl, "PORT_CTRL", Access::ReadWrite, 1, 0x3, 0, 0xFFFFFFFF, false},
    {kPortMaxLength, "MAX_LENGTH", Access::ReadWrite, 1522, 0x3FFF, 64, 9600, false},
    {kPortOverhead, "OVERHEAD", Access::ReadWrite, 0x010304, 0xFFFFFF, 0, 0xFFFFFFFF, false},
    {kPortWindow, "WINDOW", Access::ReadWrite, 0x0104, 0xFFFF, 0, 0xFFFFFFFF, false},
    {kPortQuiet, "QUIET", Access::ReadWrite, 0, 0xFFFF7F07, 0, 0xFFFFFFFF, false},
    {kPortEncapWords, "ENCAP_WORDS", Access::ReadWrite, 0, 0xFF, 0, 0xFFFFFFFF, false},
    {kPortDeadline, "DEADLINE", Access::ReadWrite, 34000, 0xFFFF, 0, 38879, false},
    {kPortFaultLimit, "FAULT_LIMIT", Access::ReadWrite, 3, 0xFF, 0, 0xFFFFFFFF, false},
    {kPortReportLag, "REPORT_LAG", Access::ReadWrite, 64, 0xFFFF, 0, 1024, false},
    {kPortDriftLimit, "DRIFT_LIMIT", Access::ReadWrite, 0, 0xFF, 0, 0xFFFFFFFF, false},
    {kPortIdleWords, "IDLE_WORDS", Access::ReadWrite, 0, 0xFFFF, 0, 0xFFFFFFFF, false},
    {kPortRuntDrops, "RUNT_DROPS", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kPortFcsDrops, "FCS_DROPS", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kPortOversizeDrops, "OVERSIZE_DROPS", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kPortMemberDrops, "MEMBER_DROPS", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kPortMalformedDrops, "MALFORMED_DROPS", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kPortTruncatedDrops, "TRUNCATED_DROPS", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kPortReportsIgnored, "REPORTS_IGNORED", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kPortDriftEvent, "DRIFT_EVENT", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kPortDriftStatus, "DRIFT_STATUS", Access::ReadOnly, 0, 0xFFFF00FF, 0, 0xFFFFFFFF, true},
    {kPortRangingEvent, "RANGING_EVENT", Access::ReadOnly, 0, 0xFFFFFFFF, 0, 0xFFFFFFFF, true},
    {kPortRangingStatus, "RANGING_STATUS", Access::ReadOnly, 0, 0xFFFF00FF, 0, 0xFFFFFFFF, true},
};

const TableInfo kTables[kTableCount] = {
    {"membership", true, 111},
    {"VLAN", true, 32},
    {"policer config", true, 120},
    {"queue admission", true, 50},
    {"group admission", true, 42},
    {"queue scheduling", true, 17},
    {"profile", true, 123},
    {"group scaling", true, 42},
    {"demand", false, 98},
    {"queue depth", false, 56},
    {"group depth", false, 42},
    {"terminal", true, 28},
    {"policer state", false, 128},
    {"aggregate config", true, 120},
    {"aggregate state", false, 128},
};

}  // namespace

const RegisterInfo* global_registers(int* count) {
  *count = sizeof(kGlobal) / sizeof(kGlobal[0]);
  return kGlobal;
}

const RegisterInfo* port_registers(int* count) {
  *count = sizeof(kPort) / sizeof(kPort[0]);
  return kPort;
}

const RegisterInfo* find_register(uint32_t address, const Sizes& sizes, int* port) {
  *port = -1;
  if (address < 0x1000) {
    for (const RegisterInfo& info : kGlobal) {
      if (info.offset == address) return &info;
    }
    return nullptr;
  }
  uint32_t index = (address - 0x1000) / 0x100;
  if (index >= uint32_t(sizes.num_ports)) return nullptr;
  for (const RegisterInfo& info : kPort) {
    if (port_base(index) + info.offset == address) {
      *port = int(index);
      return &info;
    }
  }
  return nullptr;
}

const TableInfo& table_info(int table) { return kTables[table]; }

uint32_t table_rows(int table, const Sizes& sizes) {
  switch (table) {
    case kTableMembership:
    case kTableTerminal:
    case kTableAggregateConfig:
    case kTableAggregateState:
      return kTerminalsPerPort * sizes.num_ports;
    case kTableVlan:
      return kNumVlans;
    case kTablePolicerConfig:
    case kTablePolicerState:
      return sizes.num_policers;
    case kTableQueueAdmission:
    case kTableQueueScheduling:
    case kTableQueueDepth:
      return kNumQueues;
    case kTableGroupAdmission:
    case kTableGroupScaling:
    case kTableGroupDepth:
      return kNumGroups;
    case kTableProfile:
    case kTableDemand:
      return 512 * sizes.num_ports;
    default:
      return 0;
  }
}

bool table_index_valid(int table, uint32_t index, const Sizes& sizes) {
  if (table < 0 || table >= kTableCount) return false;
  if (index >= table_rows(table, sizes)) return false;
  if (table == kTableProfile || table == kTableDemand) {
    return int(index % 512) < sizes.allocs_per_port;
  }
  return true;
}

bool register_shadowed(uint32_t address, const Sizes& sizes) {
  if (address == kRegUplink || address == kRegHandoverCycle || address == kRegReserveCells) {
    return true;
  }
  int port = -1;
  const RegisterInfo* info = find_register(address, sizes, &port);
  return info != nullptr && port >= 0 && info->access == Access::ReadWrite;
}

bool commit_exempt(uint32_t address) {
  return address == kRegIrqStatus || address == kRegIrqEnable || address == kRegStatIndex ||
         address == kRegStatCommand;
}

bool table_staged(int table) {
  return table == kTablePolicerConfig || table == kTableProfile || table == kTableGroupScaling ||
         table == kTableTerminal || table == kTableAggregateConfig;
}

bool table_replayed_late(int table) {
  return table == kTablePolicerConfig || table == kTableAggregateConfig;
}

uint64_t staged_row_cycles(int table) {
  return table_replayed_late(table) ? kPolicerRowCycles : kPassRowCycles;
}

ReplayPlan replay_plan(uint64_t frame_start, const std::vector<int>& tables) {
  ReplayPlan plan;
  for (size_t i = 0; i < tables.size(); i++) {
    if (!table_replayed_late(tables[i])) plan.order.push_back(i);
  }
  size_t pass_rows = plan.order.size();
  for (size_t i = 0; i < tables.size(); i++) {
    if (table_replayed_late(tables[i])) plan.order.push_back(i);
  }
  uint64_t cycle = frame_start - 1;
  for (size_t position : plan.order) {
    plan.cycles.push_back(cycle);
    cycle += staged_row_cycles(tables[position]);
  }
  plan.pass_start = frame_start + kPassRowCycles * pass_rows;
  plan.pending_end = cycle + 1;
  return plan;
}

uint64_t commit_frame_start(uint64_t commit_cycle) {
  uint64_t earliest = commit_cycle + kCommitLead;
  return (earliest + kFrameCycles - 1) / kFrameCycles * kFrameCycles;
}

bool stat_row_valid(bool per_id, uint32_t row, const Sizes& sizes) {
  if (!per_id) return row < kStatVlanRows;
  return row / 512 < uint32_t(sizes.num_ports) && row % 512 < uint32_t(sizes.allocs_per_port);
}

// Table 3 of STAT_CMD is unknown and refused like a row out of range.
bool stat_command_valid(uint32_t command, uint32_t row, const Sizes& sizes) {
  switch (command & kStatTableMask) {
    case 0: return stat_row_valid(false, row, sizes);
    case kStatTableId: return stat_row_valid(true, row, sizes);
    case kStatTableAggregate: return row < uint32_t(kTerminalsPerPort * sizes.num_ports);
    default: return false;
  }
}

// The register block refuses a VLAN row naming a policer the build does not
// have. A group scaling row with Up <= Lo only fails in its owner, which
// cannot divide by the span, so it is answered OKAY and leaves table_error.
RowVerdict table_row_verdict(int table, const Row& row, const Sizes& sizes) {
  if (table == kTableVlan && row.get(0, 12) >= uint64_t(sizes.num_policers)) {
    return RowVerdict::Refused;
  }
  if (table == kTableGroupScaling) {
    uint64_t lower = row.get(0, 21);
    uint64_t upper = row.get(21, 21);
    if (upper > 0 && upper <= lower) return RowVerdict::TableError;
  }
  return RowVerdict::Written;
}

bool table_row_accepted(int table, const Row& row, const Sizes& sizes) {
  return table_row_verdict(table, row, sizes) == RowVerdict::Written;
}

Row table_read_mask(int table) {
  Row mask = low_bits(kTables[table].row_bits);
  if (table == kTableTerminal) return Row();
  return mask;
}

}  // namespace ask
