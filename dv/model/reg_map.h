#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

#include "row.h"

namespace ask {

constexpr uint64_t kFrameCycles = 38880;
constexpr uint64_t kInitCycles = 8192;  // longest table clear after reset

struct Sizes {
  int num_ports = 4;
  int allocs_per_port = 512;
  int num_policers = 4096;
  int num_cells = 8192;
};

// GLOBAL REGISTERS
constexpr uint32_t kRegId = 0x0000;
constexpr uint32_t kRegStatus = 0x0004;
constexpr uint32_t kRegFrameNumber = 0x0008;
constexpr uint32_t kRegPassCycles = 0x000C;
constexpr uint32_t kRegFreeCells = 0x0010;
constexpr uint32_t kRegIrqStatus = 0x0014;
constexpr uint32_t kRegIrqEnable = 0x0018;
constexpr uint32_t kRegUplink = 0x001C;
constexpr uint32_t kRegHandoverCycle = 0x0020;
constexpr uint32_t kRegReserveCells = 0x0024;
constexpr uint32_t kRegCommit = 0x0028;
constexpr uint32_t kRegCommitStatus = 0x002C;
constexpr uint32_t kRegTableData0 = 0x0040;
constexpr uint32_t kRegTableIndex = 0x0050;
constexpr uint32_t kRegTableCommand = 0x0054;
constexpr uint32_t kRegVlanInvalidDrops = 0x0080;
constexpr uint32_t kRegAdmitDrops = 0x0084;
constexpr uint32_t kRegRedDrops = 0x0088;
constexpr uint32_t kRegStatIndex = 0x0100;
constexpr uint32_t kRegStatCommand = 0x0104;
constexpr uint32_t kRegStatData0 = 0x0110;
constexpr int kStatDataRegisters = 12;

constexpr uint32_t kIdValue = 0x41534B31;
constexpr uint32_t kStatusInitDone = 1u << 0;
constexpr uint32_t kStatusTableBusy = 1u << 1;
constexpr uint32_t kStatusTableError = 1u << 2;
constexpr uint32_t kStatusStatBusy = 1u << 3;
constexpr uint32_t kTableWrite = 1u << 8;
constexpr uint32_t kStatTableId = 1u << 0;
constexpr uint32_t kStatTableAggregate = 2;
constexpr uint32_t kStatTableMask = 0x3;
constexpr uint32_t kStatClear = 1u << 8;
constexpr uint32_t kStatVlanRows = 4096;
constexpr uint64_t kStatVlanBusyCycles = 5;  // stat_busy reads zero from W + 6, per aggregate too
constexpr uint64_t kStatIdBusyCycles = 515;  // and from W + 516 per ID

// COMMIT
constexpr uint32_t kCommitArm = 1u << 0;
constexpr uint32_t kCommitPending = 1u << 0;
constexpr int kCommitRowsShift = 16;
constexpr uint32_t kCommitRowsMask = 0x1FFu << kCommitRowsShift;
constexpr int kStagedQueueRows = 256;
constexpr uint64_t kCommitLead = 3;         // F >= W + 3
constexpr uint64_t kPassRowCycles = 4;      // replay slot of a profile, group scaling or terminal row
constexpr uint64_t kPolicerRowCycles = 16;  // and of a policer or aggregate configuration row
constexpr uint64_t kScalingStageHold = 33;  // write channels held after staging a scaling row

constexpr uint32_t kIrqVlanInvalid = 1u << 16;
constexpr uint32_t kIrqAdmitDrop = 1u << 17;
constexpr uint32_t kIrqRedDrop = 1u << 18;
constexpr uint32_t kIrqReportIgnored = 1u << 19;
constexpr uint32_t irq_drift(int port) { return 1u << (20 + port); }
constexpr uint32_t irq_handover_cut(int port) { return 1u << (24 + port); }
constexpr uint32_t kIrqMask = 0x0FFFFFFF;

// PORT REGISTERS
constexpr uint32_t port_base(int port) { return 0x1000 + 0x100 * uint32_t(port); }
constexpr uint32_t kPortCtrl = 0x00;
constexpr uint32_t kPortMaxLength = 0x04;
constexpr uint32_t kPortOverhead = 0x08;
constexpr uint32_t kPortWindow = 0x0C;
constexpr uint32_t kPortQuiet = 0x10;
constexpr uint32_t kPortEncapWords = 0x14;
constexpr uint32_t kPortDeadline = 0x18;
constexpr uint32_t kPortFaultLimit = 0x1C;
constexpr uint32_t kPortReportLag = 0x20;
constexpr uint32_t kPortDriftLimit = 0x24;
constexpr uint32_t kPortIdleWords = 0x28;
constexpr uint32_t kPortRuntDrops = 0x40;
constexpr uint32_t kPortFcsDrops = 0x44;
constexpr uint32_t kPortOversizeDrops = 0x48;
constexpr uint32_t kPortMemberDrops = 0x4C;
constexpr uint32_t kPortMalformedDrops = 0x50;
constexpr uint32_t kPortTruncatedDrops = 0x54;
constexpr uint32_t kPortReportsIgnored = 0x58;
constexpr uint32_t kPortDriftEvent = 0x60;
constexpr uint32_t kPortDriftStatus = 0x64;
constexpr uint32_t kPortRangingEvent = 0x68;
constexpr uint32_t kPortRangingStatus = 0x6C;

enum class Access { ReadOnly, ReadWrite, WriteOneClear, Command };

struct RegisterInfo {
  uint32_t offset;
  const char* name;
  Access access;
  uint32_t reset;
  uint32_t mask;     // implemented field bits
  uint32_t minimum;  // legal range of the masked value
  uint32_t maximum;
  bool volatile_value;  // changed by the block itself
};

// TABLES
enum Table {
  kTableMembership = 0,
  kTableVlan = 1,
  kTablePolicerConfig = 2,
  kTableQueueAdmission = 3,
  kTableGroupAdmission = 4,
  kTableQueueScheduling = 5,
  kTableProfile = 6,
  kTableGroupScaling = 7,
  kTableDemand = 8,
  kTableQueueDepth = 9,
  kTableGroupDepth = 10,
  kTableTerminal = 11,
  kTablePolicerState = 12,
  kTableAggregateConfig = 13,
  kTableAggregateState = 14,
  kTableCount = 15
};

struct TableInfo {
  const char* name;
  bool writable;
  int row_bits;  // bits that read back after a write
};

constexpr int kNumQueues = 256;
constexpr int kNumGroups = 32;
constexpr int kNumVlans = 4096;
constexpr int kTerminalsPerPort = 128;

const RegisterInfo* global_registers(int* count);
const RegisterInfo* port_registers(int* count);
const RegisterInfo* find_register(uint32_t address, const Sizes& sizes, int* port);
const TableInfo& table_info(int table);
bool table_index_valid(int table, uint32_t index, const Sizes& sizes);

// Shadowed registers, staged tables and the first frame start an apply can use.
bool register_shadowed(uint32_t address, const Sizes& sizes);
bool commit_exempt(uint32_t address);
bool table_staged(int table);
bool table_replayed_late(int table);  // replayed after the pass rows, in 16-cycle slots
uint64_t staged_row_cycles(int table);
uint64_t commit_frame_start(uint64_t commit_cycle);

// Replay of an apply: the profile, group scaling and terminal rows in staging order, then the
// policer and aggregate rows in staging order.
struct ReplayPlan {
  std::vector<size_t> order;    // staging position of the row replayed k-th
  std::vector<uint64_t> cycles;  // W_k
  uint64_t pass_start = 0;       // P = F + 4 a
  uint64_t pending_end = 0;      // W_n + 1, the first cycle the commit is no longer pending
};
ReplayPlan replay_plan(uint64_t frame_start, const std::vector<int>& tables);

// How the block answers a table write of a given row.
enum class RowVerdict {
  Written,
  Refused,     // SLVERR on TBL_CMD, no request to the owner
  TableError,  // OKAY on TBL_CMD, the owner answers with STATUS.table_error
};

RowVerdict table_row_verdict(int table, const Row& row, const Sizes& sizes);
bool table_row_accepted(int table, const Row& row, const Sizes& sizes);
uint32_t table_rows(int table, const Sizes& sizes);
bool stat_row_valid(bool per_id, uint32_t row, const Sizes& sizes);
bool stat_command_valid(uint32_t command, uint32_t row, const Sizes& sizes);
Row table_read_mask(int table);

}  // namespace ask
