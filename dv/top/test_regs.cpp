#include <algorithm>
#include <cstdio>
#include <memory>
#include <vector>

#include "Vask_top.h"
#include "harness.h"
#include "reg_map.h"
#include "stimulus.h"
#include "tests.h"

namespace ask {

namespace {

constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlvErr = 2;

Row random_row(std::mt19937& random) {
  Row row;
  for (int i = 0; i < 4; i++) row.word[i] = random();
  return row;
}

Row all_ones() {
  Row row;
  for (int i = 0; i < 4; i++) row.word[i] = 0xFFFFFFFF;
  return row;
}

std::vector<uint32_t> indices_of(int table, const Sizes& sizes) {
  uint32_t rows = table_rows(table, sizes);
  std::vector<uint32_t> indices = {0, rows - 1, rows / 2 + 1};
  if (table == kTableProfile || table == kTableDemand) {
    indices = {0, uint32_t(sizes.allocs_per_port - 1), 512u * uint32_t(sizes.num_ports - 1) + 3};
  }
  return indices;
}

// Legal values unlike the reset values, one per shadowed register.
std::vector<std::pair<uint32_t, uint32_t>> shadow_values(const Sizes& sizes) {
  std::vector<std::pair<uint32_t, uint32_t>> values = {
      {kRegUplink, 0}, {kRegHandoverCycle, 35000}, {kRegReserveCells, 700}};
  for (int p = 0; p < sizes.num_ports; p++) {
    uint32_t base = port_base(p);
    uint32_t step = uint32_t(p);
    values.push_back({base + kPortCtrl, 3});
    values.push_back({base + kPortMaxLength, 2000 + step});
    values.push_back({base + kPortOverhead, 0x020205 + step});
    values.push_back({base + kPortWindow, 0x0206 + step});
    values.push_back({base + kPortQuiet, 0x00400102 + step});
    values.push_back({base + kPortEncapWords, 2 + step});
    values.push_back({base + kPortDeadline, 33000 + step});
    values.push_back({base + kPortFaultLimit, 5 + step});
    values.push_back({base + kPortReportLag, 100 + step});
    values.push_back({base + kPortDriftLimit, 7 + step});
    values.push_back({base + kPortIdleWords, 9 + step});
  }
  return values;
}

void print_row(char* text, const Row& row) {
  std::snprintf(text, 40, "0x%08x%08x%08x%08x", row.word[3], row.word[2], row.word[1], row.word[0]);
}

// A write that starts in the cycle the read starts, on an idle bus.
void same_cycle(Harness& harness, uint32_t write_address, uint32_t data, uint32_t read_address,
                uint32_t expected_read) {
  auto write = harness.axil().post_write(write_address, data);
  auto read = harness.axil().post_read(read_address);
  harness.wait_until([&] { return write->done && read->done; }, 200, "a read and a write");
  harness.check(read->read_cycle == write->write_cycle,
                "read and write were not accepted in one cycle (AR %llu, W %llu)",
                (unsigned long long)read->read_cycle, (unsigned long long)write->write_cycle);
  harness.check(read->data == expected_read,
                "read of 0x%04x in the cycle of its write returned 0x%08x, expected old 0x%08x",
                read_address, read->data, expected_read);
}

}  // namespace

int test_regs(Harness& harness) {
  const Sizes& sizes = harness.sizes();
  std::mt19937& random = harness.random();
  harness.reset();

  // FIRST CYCLE
  // A read and a write start in cycle 0, and a table command goes in before init_done.
  auto first_read = harness.axil().post_read(kRegId);
  auto first_write = harness.axil().post_write(kRegIrqEnable, kIrqVlanInvalid);
  harness.step();
  harness.check(first_read->accepted && first_read->read_cycle == 0,
                "AR presented in cycle 0 was not accepted in cycle 0");
  harness.wait_until([&] { return first_read->done && first_write->done; }, 100, "cycle 0 access");
  harness.check(first_write->write_cycle == 0, "write presented in cycle 0 completed in cycle %llu",
                (unsigned long long)first_write->write_cycle);
  harness.check(first_read->data == kIdValue, "ID read in cycle 0 returned 0x%08x", first_read->data);

  Row early = vlan_row(7, 9, 3, 5, true, false);
  early.set(31, 1, 1);
  for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * i, early.word[i]);
  harness.write(kRegTableIndex, 77);
  uint32_t status = harness.read(kRegStatus);
  harness.check(!(status & kStatusInitDone), "init_done already set in cycle %llu",
                (unsigned long long)harness.cycle());
  harness.check(harness.write(kRegTableCommand, kTableVlan | kTableWrite) == kOkay,
                "table command before init_done refused");
  harness.check(harness.write(kRegTableCommand, kTableVlan) == kSlvErr,
                "second table command while the first waits for init_done was accepted");
  harness.check(harness.write(kRegTableData0, 0x12345678) == kSlvErr,
                "TBL_DATA0 write while a command is busy was accepted");
  harness.check(harness.write(kRegTableIndex, 3) == kSlvErr,
                "TBL_INDEX write while a command is busy was accepted");

  // A snapshot written before init_done waits for the counters, so it is
  // still busy when STATUS is read beside the next index write.
  harness.write(kRegStatIndex, 21);
  harness.check(harness.write(kRegStatCommand, kStatClear) == kOkay,
                "counter command before init_done refused");
  auto busy_write = harness.axil().post_write(kRegStatIndex, 22);
  auto busy_status = harness.axil().post_read(kRegStatus);
  harness.wait_until([&] { return busy_write->done && busy_status->done; }, 200, "STAT_INDEX");
  harness.check(busy_write->write_cycle == busy_status->read_cycle,
                "STAT_INDEX write and STATUS read not in one cycle");
  harness.check(busy_status->data & kStatusStatBusy,
                "stat_busy low in cycle %llu after a counter command before init_done",
                (unsigned long long)busy_status->read_cycle);
  harness.check(!(busy_status->data & kStatusStatBusy) || busy_write->response == kSlvErr,
                "STAT_INDEX write accepted while stat_busy was set");
  harness.check(harness.write(kRegStatCommand, kStatTableId) == kSlvErr,
                "counter command accepted while one waits for init_done");
  harness.check(harness.read(kRegStatIndex) == 21, "STAT_INDEX changed while stat_busy was set");
  uint32_t stat_command = harness.read(kRegStatCommand);
  harness.check(stat_command == kStatClear, "STAT_CMD reads 0x%x after a refused command",
                stat_command);

  bool init_seen = false;
  while (!init_seen && harness.cycle() < 12000) {
    auto read = harness.axil().post_read(kRegStatus);
    harness.wait_until([&] { return read->done; }, 100, "STATUS");
    init_seen = read->data & kStatusInitDone;
    if (!init_seen) {
      harness.check(read->data & kStatusTableBusy,
                    "table command reported done in cycle %llu before init_done",
                    (unsigned long long)read->read_cycle);
    } else {
      harness.check(read->read_cycle <= 8192 + 8, "init_done first seen in cycle %llu",
                    (unsigned long long)read->read_cycle);
    }
  }
  harness.check(init_seen, "init_done never rose");
  harness.wait_table_idle();
  Row early_back = harness.table_read(kTableVlan, 77);
  harness.check(early_back == early.masked(table_read_mask(kTableVlan)),
                "VLAN row written before init_done reads back 0x%08x", early_back.word[0]);
  harness.table_write(kTableVlan, 77, Row());

  // RESET VALUES
  int count = 0;
  const RegisterInfo* global = global_registers(&count);
  for (int i = 0; i < count; i++) {
    if (global[i].offset >= kRegTableData0 && global[i].offset <= kRegTableCommand) continue;
    uint32_t value = harness.read(global[i].offset);
    if (global[i].offset == kRegFreeCells) {
      harness.check(value == uint32_t(sizes.num_cells), "FREE_CELLS reads %u after reset", value);
    }
    if (global[i].offset == kRegStatus) {
      harness.check((value & ~kStatusTableError) == kStatusInitDone, "STATUS reads 0x%x when idle",
                    value);
    }
  }
  const RegisterInfo* port = port_registers(&count);
  for (int p = 0; p < sizes.num_ports; p++) {
    for (int i = 0; i < count; i++) harness.read(port_base(p) + port[i].offset);
  }

  // UNMAPPED ADDRESSES
  std::vector<uint32_t> unmapped = {0x0030, 0x0034, 0x0038, 0x003C, 0x0058, 0x007C, 0x008C,
                                    0x00FC, 0x0108, 0x010C, 0x0140, 0x0800, 0x0FFC, 0x102C,
                                    0x103C, 0x105C, 0x1070, 0x10FC, 0x2000, 0x8000, 0xFFFC};
  if (sizes.num_ports < 16) {
    unmapped.push_back(port_base(sizes.num_ports));
    unmapped.push_back(port_base(sizes.num_ports) + kPortMaxLength);
  }
  for (uint32_t address : unmapped) {
    uint32_t response = 0;
    uint32_t value = harness.read(address, &response);
    harness.check(response == kSlvErr && value == 0, "read of unmapped 0x%04x: resp %u data 0x%x",
                  address, response, value);
    harness.check(harness.write(address, 0xFFFFFFFF) == kSlvErr, "write of unmapped 0x%04x accepted",
                  address);
  }

  // READ-ONLY REGISTERS
  std::vector<uint32_t> read_only = {kRegId,         kRegStatus,           kRegFrameNumber,
                                     kRegPassCycles, kRegFreeCells,        kRegVlanInvalidDrops,
                                     kRegAdmitDrops, kRegRedDrops,         kRegCommitStatus};
  for (int i = 0; i < kStatDataRegisters; i++) read_only.push_back(kRegStatData0 + 4 * uint32_t(i));
  for (int p = 0; p < sizes.num_ports; p++) {
    for (uint32_t offset = kPortRuntDrops; offset <= kPortReportsIgnored; offset += 4) {
      read_only.push_back(port_base(p) + offset);
    }
    for (uint32_t offset = kPortDriftEvent; offset <= kPortRangingStatus; offset += 4) {
      read_only.push_back(port_base(p) + offset);
    }
  }
  for (uint32_t address : read_only) {
    uint32_t before = harness.read(address);
    harness.check(harness.write(address, ~before) == kSlvErr, "write of read-only 0x%04x accepted",
                  address);
    if (address != kRegStatus && address != kRegFrameNumber && address != kRegPassCycles) {
      uint32_t after = harness.read(address);
      harness.check(after == before, "read-only 0x%04x changed from 0x%x to 0x%x by a write",
                    address, before, after);
    }
  }

  // READ-WRITE REGISTERS
  global = global_registers(&count);
  std::vector<const RegisterInfo*> writable;
  std::vector<uint32_t> addresses;
  for (int i = 0; i < count; i++) {
    if (global[i].access == Access::ReadWrite) {
      writable.push_back(&global[i]);
      addresses.push_back(global[i].offset);
    }
  }
  port = port_registers(&count);
  for (int p = 0; p < sizes.num_ports; p++) {
    for (int i = 0; i < count; i++) {
      if (port[i].access == Access::ReadWrite) {
        writable.push_back(&port[i]);
        addresses.push_back(port_base(p) + port[i].offset);
      }
    }
  }
  for (size_t i = 0; i < writable.size(); i++) {
    const RegisterInfo& info = *writable[i];
    uint32_t address = addresses[i];
    uint32_t patterns[] = {0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5, uint32_t(random()), 0};
    for (uint32_t pattern : patterns) {
      // The model decides legality, and the read after the write checks the value.
      harness.write(address, pattern);
      harness.read(address);
    }
    harness.check(harness.write(address, info.reset) == kOkay, "restoring 0x%04x refused", address);
    harness.read(address);
  }

  // LEGAL RANGES
  struct Limit {
    uint32_t offset;
    uint32_t bad;
    uint32_t good;
  };
  std::vector<Limit> global_limits = {{kRegHandoverCycle, 38001, 38000},
                                      {kRegHandoverCycle, 0xFFFF, 0}};
  if (sizes.num_cells <= 0x1FFF) {
    global_limits.push_back({kRegReserveCells, uint32_t(sizes.num_cells), uint32_t(sizes.num_cells - 1)});
  }
  for (const Limit& limit : global_limits) {
    uint32_t before = harness.read(limit.offset);
    harness.check(harness.write(limit.offset, limit.bad) == kSlvErr, "0x%04x accepted %u",
                  limit.offset, limit.bad);
    harness.check(harness.read(limit.offset) == before, "0x%04x changed by a refused write",
                  limit.offset);
    harness.check(harness.write(limit.offset, limit.good) == kOkay, "0x%04x refused %u",
                  limit.offset, limit.good);
    harness.write(limit.offset, before);
  }
  std::vector<Limit> port_limits = {{kPortMaxLength, 63, 64},     {kPortMaxLength, 9601, 9600},
                                    {kPortMaxLength, 0, 1522},    {kPortDeadline, 38880, 38879},
                                    {kPortReportLag, 1025, 1024}, {kPortReportLag, 0xFFFF, 0}};
  for (int p = 0; p < sizes.num_ports; p++) {
    for (const Limit& limit : port_limits) {
      uint32_t address = port_base(p) + limit.offset;
      uint32_t before = harness.read(address);
      harness.check(harness.write(address, limit.bad) == kSlvErr, "0x%04x accepted %u", address,
                    limit.bad);
      harness.check(harness.read(address) == before, "0x%04x changed by a refused write", address);
      harness.check(harness.write(address, limit.good) == kOkay, "0x%04x refused %u", address,
                    limit.good);
      harness.write(address, before);
    }
  }

  // SHADOWS AND COMMIT
  harness.check(harness.write(kRegCommit, 0xFFFFFFFE) == kOkay, "COMMIT with bit 0 clear refused");
  harness.check(harness.read(kRegCommitStatus) == 0, "COMMIT with bit 0 clear armed an apply");
  harness.check(harness.read(kRegCommit) == 0, "COMMIT does not read as zero");
  harness.check(harness.write(kRegTableData0, 0x600D) == kOkay,
                "TBL_DATA0 refused after COMMIT with bit 0 clear");

  std::vector<std::pair<uint32_t, uint32_t>> shadows = shadow_values(sizes);
  std::vector<std::pair<uint32_t, uint32_t>> resets;
  for (const auto& [address, value] : shadows) {
    int register_port = -1;
    resets.push_back({address, find_register(address, sizes, &register_port)->reset});
    harness.check(harness.write(address, value) == kOkay, "shadow 0x%04x refused 0x%x", address,
                  value);
  }

  // Shadows written without COMMIT wait across frame starts.
  harness.run(kFrameCycles + 100 - harness.cycle() % kFrameCycles);
  for (const auto& [address, value] : shadows) {
    uint32_t seen = harness.read(address);
    harness.check(seen == value, "shadow 0x%04x reads 0x%x after a frame start, written 0x%x",
                  address, seen, value);
  }
  harness.check(harness.read(kRegCommitStatus) == 0, "COMMIT_STATUS set with no COMMIT");

  // While pending, only the interrupt and counter window registers take writes.
  uint64_t commit_cycle = harness.cycle() + 2;
  uint64_t frame_start = (commit_cycle / kFrameCycles + 1) * kFrameCycles;
  harness.check(harness.write_at(commit_cycle, kRegCommit, 0xFFFFFFFF) == kOkay,
                "COMMIT in cycle %llu refused", (unsigned long long)commit_cycle);
  harness.check(harness.read(kRegCommitStatus) == kCommitPending,
                "COMMIT_STATUS not pending after COMMIT");
  harness.check(harness.read(kRegCommit) == 0, "COMMIT does not read as zero while pending");
  for (const auto& [address, value] : shadows) {
    harness.check(harness.read(address) == value, "shadow 0x%04x lost while pending", address);
    harness.check(harness.write(address, value ^ 1) == kSlvErr,
                  "shadow 0x%04x written while pending", address);
  }
  for (uint32_t address : {kRegTableData0, kRegTableData0 + 12, kRegTableIndex, kRegTableCommand,
                           kRegCommit}) {
    uint32_t before = harness.read(address);
    harness.check(harness.write(address, 0x101) == kSlvErr, "0x%04x written while pending",
                  address);
    harness.check(harness.read(address) == before, "refused write changed 0x%04x", address);
  }
  harness.check(harness.write(kRegIrqEnable, kIrqRedDrop) == kOkay,
                "IRQ_ENABLE refused while pending");
  harness.check(harness.read(kRegIrqEnable) == kIrqRedDrop, "IRQ_ENABLE write lost while pending");
  harness.write(kRegIrqEnable, 0);
  harness.check(harness.write(kRegStatIndex, 5) == kOkay, "STAT_INDEX refused while pending");
  harness.check(harness.read(kRegStatIndex) == 5, "STAT_INDEX write lost while pending");
  harness.write(kRegStatIndex, 0);
  harness.check_pass_edge(frame_start);
  for (const auto& [address, value] : shadows) {
    harness.check(harness.read(address) == value, "shadow 0x%04x changed by the apply", address);
  }

  // Put the reset values back in the shadows, and let the table commits below apply them.
  for (const auto& [address, value] : resets) {
    harness.check(harness.write(address, value) == kOkay, "restoring shadow 0x%04x refused",
                  address);
    harness.check(harness.read(address) == value, "shadow 0x%04x reads back wrong", address);
  }

  // BYTE STROBES
  harness.write(kRegTableData0, 0x11223344);
  harness.write(kRegTableData0, 0xAABBCCDD, 0x5);
  harness.check(harness.read(kRegTableData0) == 0x11BB33DD, "TBL_DATA0 strobes 0x5 misapplied");
  harness.write(kRegIrqEnable, 0x000F0001);
  harness.write(kRegIrqEnable, 0x000FFFFF, 0x2);
  harness.check(harness.read(kRegIrqEnable) == 0x000FFF01, "IRQ_ENABLE strobes 0x2 misapplied");
  harness.write(kRegIrqEnable, 0xFFFFFFFF, 0x8);
  harness.check(harness.read(kRegIrqEnable) == 0x0F0FFF01, "IRQ_ENABLE strobes 0x8 misapplied");
  harness.write(kRegIrqEnable, 0);
  harness.check(harness.write(kRegTableIndex, 0x1234, 0x0) == kOkay, "write with no strobes refused");
  harness.read(kRegTableIndex);

  // BACK TO BACK
  std::vector<std::shared_ptr<AxiWrite>> burst;
  std::vector<std::shared_ptr<AxiRead>> reads;
  for (int i = 0; i < 12; i++) {
    burst.push_back(harness.axil().post_write(kRegTableData0 + 4 * (i % 4), random()));
    reads.push_back(harness.axil().post_read(kRegTableData0 + 4 * ((i + 2) % 4)));
  }
  harness.wait_until([&] { return harness.axil().idle(); }, 400, "back-to-back accesses");
  for (size_t i = 1; i < burst.size(); i++) {
    harness.check(burst[i]->write_cycle <= burst[i - 1]->write_cycle + 2,
                  "back-to-back writes %zu apart by %llu cycles", i,
                  (unsigned long long)(burst[i]->write_cycle - burst[i - 1]->write_cycle));
  }
  for (size_t i = 1; i < reads.size(); i++) {
    harness.check(reads[i]->read_cycle <= reads[i - 1]->read_cycle + 2,
                  "back-to-back reads %zu apart by %llu cycles", i,
                  (unsigned long long)(reads[i]->read_cycle - reads[i - 1]->read_cycle));
  }

  // CHANNEL SKEW
  // Address first, data first and both late, with reads of the same register racing them.
  for (int i = 0; i < 12; i++) {
    auto write = std::make_shared<AxiWrite>();
    write->address = kRegTableData0 + 4 * uint32_t(i % 4);
    write->data = uint32_t(random());
    write->address_delay = i % 3 == 0 ? 0 : uint32_t(1 + random() % 6);
    write->data_delay = i % 3 == 1 ? 0 : uint32_t(1 + random() % 6);
    harness.axil().post(write);
    harness.axil().post_read(write->address);
    harness.axil().post_read(write->address);
    harness.wait_until([&] { return harness.axil().idle(); }, 200, "skewed write");
    uint64_t later = write->start_cycle + std::max(write->address_delay, write->data_delay);
    harness.check(write->write_cycle == later, "skewed write took effect in cycle %llu, expected %llu",
                  (unsigned long long)write->write_cycle, (unsigned long long)later);
  }
  harness.axil().set_random_ready(true);
  for (int i = 0; i < 40; i++) {
    harness.axil().post_write(kRegTableData0 + 4 * uint32_t(i % 4), uint32_t(random()));
    harness.axil().post_read(kRegTableData0 + 4 * uint32_t(random() % 4));
  }
  harness.wait_until([&] { return harness.axil().idle(); }, 2000, "accesses under random ready");
  harness.axil().set_random_ready(false);

  // ONE CYCLE, ONE REGISTER
  harness.write(kRegTableData0 + 8, 0xCAFEF00D);
  same_cycle(harness, kRegTableData0 + 8, 0x0BADBEEF, kRegTableData0 + 8, 0xCAFEF00D);
  harness.check(harness.read(kRegTableData0 + 8) == 0x0BADBEEF, "TBL_DATA2 lost its write");
  same_cycle(harness, port_base(0) + kPortQuiet, 0x00100105, port_base(0) + kPortQuiet, 0);
  harness.write(port_base(0) + kPortQuiet, 0);

  // EVENT QUEUES
  // Nothing has produced a drift or ranging event, so every pop finds its queue empty.
  for (int p = 0; p < sizes.num_ports; p++) {
    for (uint32_t offset : {kPortDriftEvent, kPortRangingEvent, kPortDriftEvent, kPortRangingEvent,
                            kPortDriftStatus, kPortRangingStatus}) {
      uint32_t response = 0;
      uint32_t value = harness.read(port_base(p) + offset, &response);
      harness.check(response == kOkay && value == 0, "empty queue register 0x%04x: resp %u data 0x%x",
                    port_base(p) + offset, response, value);
    }
  }

  // COUNTER SNAPSHOTS
  // No frame has been counted, so every snapshot is zero.
  uint32_t aggregates = uint32_t(kTerminalsPerPort * sizes.num_ports);
  std::vector<std::pair<uint32_t, uint32_t>> snapshots = {
      {0, 0}, {kStatVlanRows - 1, kStatClear}, {0, kStatTableId},
      {512u * uint32_t(sizes.num_ports - 1) + uint32_t(sizes.allocs_per_port - 1),
       kStatTableId | kStatClear},
      {0, kStatTableAggregate}, {aggregates - 1, kStatTableAggregate | kStatClear},
      {aggregates / 2 + 1, kStatTableAggregate}, {aggregates - 2, 0xFFFFFEFE}};
  for (const auto& snapshot : snapshots) {
    harness.write(kRegStatIndex, snapshot.first);
    harness.check(harness.write(kRegStatCommand, snapshot.second) == kOkay,
                  "counter command 0x%x on row %u refused", snapshot.second, snapshot.first);
    uint64_t written = harness.cycle();
    bool busy = true;
    while (busy && harness.cycle() < written + 600) busy = harness.read(kRegStatus) & kStatusStatBusy;
    harness.check(!busy, "counter command 0x%x on row %u still busy", snapshot.second, snapshot.first);
    for (int i = 0; i < kStatDataRegisters; i++) {
      uint32_t value = harness.read(kRegStatData0 + 4 * uint32_t(i));
      harness.check(value == 0, "STAT_DATA%d reads 0x%x for unused row %u", i, value,
                    snapshot.first);
    }
    uint32_t last_command = harness.read(kRegStatCommand);
    harness.check(last_command == (snapshot.second & (kStatTableMask | kStatClear)),
                  "STAT_CMD reads 0x%x after 0x%x", last_command, snapshot.second);
  }
  std::vector<std::pair<uint32_t, uint32_t>> bad_rows = {
      {kStatVlanRows, 0}, {0xFFFF, 0}, {0xFFFF, kStatTableId},
      {512u * uint32_t(sizes.num_ports), kStatTableId}};
  if (sizes.allocs_per_port < 512) bad_rows.push_back({uint32_t(sizes.allocs_per_port), kStatTableId});
  for (uint32_t row : {aggregates, aggregates + 1, 0xFFFFu}) {
    bad_rows.push_back({row, kStatTableAggregate});
    bad_rows.push_back({row, kStatTableAggregate | kStatClear});
  }
  for (uint32_t row : {0u, 5u, aggregates - 1}) {
    bad_rows.push_back({row, kStatTableMask});
    bad_rows.push_back({row, kStatTableMask | kStatClear});
  }
  for (const auto& bad_row : bad_rows) {
    uint32_t before = harness.read(kRegStatCommand);
    harness.write(kRegStatIndex, bad_row.first);
    harness.check(harness.write(kRegStatCommand, bad_row.second) == kSlvErr,
                  "counter command 0x%x on row %u accepted", bad_row.second, bad_row.first);
    harness.check(!(harness.read(kRegStatus) & kStatusStatBusy),
                  "refused counter command on row %u set stat_busy", bad_row.first);
    harness.check(harness.read(kRegStatCommand) == before, "refused counter command changed STAT_CMD");
  }
  harness.write(kRegStatIndex, 0);

  // TABLES
  for (int table = 0; table < kTableCount; table++) {
    const TableInfo& info = table_info(table);
    for (uint32_t index : indices_of(table, sizes)) {
      if (!info.writable) {
        for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * i, 0);
        harness.write(kRegTableIndex, index);
        harness.check(harness.write(kRegTableCommand, uint32_t(table) | kTableWrite) == kSlvErr,
                      "write to read-only table %d accepted", table);
        Row row = harness.table_read(table, index);
        Row expected;
        if (table == kTablePolicerState || table == kTableAggregateState) {
          row.set(112, 16, 0);  // refresh ops move last
        }
        harness.check(row == expected, "%s row %u reads 0x%08x%08x%08x%08x after reset", info.name,
                      index, row.word[3], row.word[2], row.word[1], row.word[0]);
        continue;
      }
      if (table_staged(table)) continue;

      // VLAN patterns keep their policer inside the build, and refusals are tested below.
      Row patterns[] = {all_ones(), random_row(random)};
      Row expected;
      for (Row& pattern : patterns) {
        if (table == kTableVlan) pattern.set(0, 12, pattern.get(0, 12) % uint64_t(sizes.num_policers));
        bool written = table_row_accepted(table, pattern, sizes);
        harness.check(harness.table_write(table, index, pattern) == kOkay,
                      "%s row %u write refused", info.name, index);
        Row row = harness.table_read(table, index);
        if (written) expected = pattern.masked(table_read_mask(table));
        if (table == kTablePolicerConfig || table == kTableAggregateConfig) expected.set(120, 8, 0);
        harness.check(row == expected,
                      "%s row %u reads 0x%08x%08x%08x%08x, expected 0x%08x%08x%08x%08x", info.name,
                      index, row.word[3], row.word[2], row.word[1], row.word[0], expected.word[3],
                      expected.word[2], expected.word[1], expected.word[0]);
      }
      harness.table_write(table, index, Row());
    }

    // Indices past the end, and profile slots past ALLOCS_PER_PORT in small builds.
    std::vector<uint32_t> bad = {table_rows(table, sizes), 0xFFFF};
    if ((table == kTableProfile || table == kTableDemand) && sizes.allocs_per_port < 512) {
      bad.push_back(uint32_t(sizes.allocs_per_port));
    }
    for (uint32_t index : bad) {
      harness.write(kRegTableIndex, index);
      harness.check(harness.write(kRegTableCommand, uint32_t(table)) == kSlvErr,
                    "%s read of index %u accepted", info.name, index);
      if (!info.writable) continue;
      harness.check(harness.write(kRegTableCommand, uint32_t(table) | kTableWrite) == kSlvErr,
                    "%s index %u accepted", info.name, index);
    }
  }
  uint32_t queued = harness.read(kRegCommitStatus);
  harness.check(queued == 0, "COMMIT_STATUS reads 0x%x after staging writes out of range", queued);

  // STAGED TABLES
  // A staged row waits in the queue, so table reads return the active row
  // until the apply. Terminal rows follow later, once no map grants the IDs
  // that the profile rows enable.
  struct StagedRow {
    int table;
    uint32_t index;
    Row active;
  };
  std::vector<StagedRow> staged;
  for (int table = 0; table < kTableCount; table++) {
    if (!table_staged(table) || table == kTableTerminal) continue;
    for (uint32_t index : indices_of(table, sizes)) staged.push_back({table, index, Row()});
  }
  char row_text[40];
  char expected_row_text[40];
  for (int round = 0; round < 3; round++) {
    std::vector<Row> patterns;
    for (StagedRow& row : staged) {
      Row pattern = round == 0 ? all_ones() : round == 1 ? random_row(random) : Row();
      if (round == 1 && row.table == kTableProfile) pattern.set(122, 1, 0);
      patterns.push_back(pattern);
      harness.check(harness.table_write(row.table, row.index, pattern) == kOkay,
                    "%s row %u staging refused", table_info(row.table).name, row.index);
    }
    uint32_t status = harness.read(kRegStatus);
    harness.check(!(status & (kStatusTableBusy | kStatusTableError)),
                  "STATUS reads 0x%x after staging", status);
    uint32_t commit_status = harness.read(kRegCommitStatus);
    harness.check(commit_status == uint32_t(staged.size()) << kCommitRowsShift,
                  "COMMIT_STATUS reads 0x%x with %zu rows staged", commit_status, staged.size());
    for (const StagedRow& row : staged) {
      Row seen = harness.table_read(row.table, row.index);
      harness.check(seen == row.active, "%s row %u changed before its apply",
                    table_info(row.table).name, row.index);
    }

    harness.commit_and_wait();
    for (size_t i = 0; i < staged.size(); i++) {
      StagedRow& row = staged[i];
      if (table_row_accepted(row.table, patterns[i], sizes)) {
        row.active = patterns[i].masked(table_read_mask(row.table));
      }
      if (row.table == kTablePolicerConfig) row.active.set(120, 8, 0);
      Row seen = harness.table_read(row.table, row.index);
      print_row(row_text, seen);
      print_row(expected_row_text, row.active);
      harness.check(seen == row.active, "%s row %u reads %s after the apply, expected %s",
                    table_info(row.table).name, row.index, row_text, expected_row_text);
    }
  }

  for (uint32_t table = kTableCount; table < 16; table++) {
    harness.write(kRegTableIndex, 0);
    harness.check(harness.write(kRegTableCommand, table) == kSlvErr, "table %u read accepted", table);
    harness.check(harness.write(kRegTableCommand, table | kTableWrite) == kSlvErr,
                  "table %u write accepted", table);
  }
  harness.read(kRegTableCommand);

  // A command acts whatever its strobes.
  Row strobed = group_admission_row(12345, 678);
  for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * i, strobed.word[i]);
  harness.write(kRegTableIndex, 9);
  harness.check(harness.write(kRegTableCommand, kTableGroupAdmission | kTableWrite, 0x0) == kOkay,
                "table command with no strobes refused");
  harness.wait_table_idle();
  harness.check(harness.table_read(kTableGroupAdmission, 9) == strobed,
                "table command with no strobes did not write its row");
  harness.table_write(kTableGroupAdmission, 9, Row());

  // REFUSED ROWS
  // A VLAN row naming a policer beyond the build is refused by the register
  // block. With 4,096 policers every row is legal, so only the highest is written.
  char seen_text[40];
  char expected_text[40];
  Row kept = vlan_row(sizes.num_policers - 1, 17, 4, 2, true, false);
  kept.set(31, 1, 1);
  harness.check(harness.table_write(kTableVlan, 300, kept) == kOkay,
                "VLAN row naming policer %d refused", sizes.num_policers - 1);
  std::vector<uint32_t> beyond;
  if (sizes.num_policers < 4096) beyond = {uint32_t(sizes.num_policers), 4095u};
  for (bool valid : {true, false}) {
    for (uint32_t policer : beyond) {
      Row refused = vlan_row(int(policer), 18, 5, 1, false, true);
      refused.set(30, 1, valid);
      refused.set(31, 1, !valid);
      for (int i = 0; i < 4; i++) harness.write(kRegTableData0 + 4 * i, refused.word[i]);
      harness.write(kRegTableIndex, 300);
      uint32_t last_command = harness.read(kRegTableCommand);
      harness.check(harness.write(kRegTableCommand, kTableVlan | kTableWrite) == kSlvErr,
                    "VLAN row naming policer %u (valid %d) accepted", policer, int(valid));
      harness.check(!(harness.read(kRegStatus) & kStatusTableBusy),
                    "refused VLAN row left table_busy set");
      harness.check(harness.read(kRegTableCommand) == last_command,
                    "refused VLAN row changed TBL_CMD");
      Row row = harness.table_read(kTableVlan, 300);
      print_row(seen_text, row);
      print_row(expected_text, kept.masked(table_read_mask(kTableVlan)));
      harness.check(row == kept.masked(table_read_mask(kTableVlan)),
                    "VLAN row 300 reads %s after a refused write, expected %s", seen_text,
                    expected_text);
    }
  }
  harness.table_write(kTableVlan, 300, Row());

  // The scaling owner refuses Up <= Lo with a table error and keeps the old
  // row. The rows go through one apply in order, and the last one is refused.
  struct Scaling {
    uint32_t lower;
    uint32_t upper;
  };
  const Scaling scalings[] = {{100, 200}, {100, 100}, {5000, 4999}, {0x1FFFFF, 1},
                              {700, 0},   {0x1FFFFE, 0x1FFFFF}, {0, 1}, {0x1FFFFF, 0x1FFFFF}};
  Row scaling_kept;
  for (const Scaling& scaling : scalings) {
    Row written = scaling_row(scaling.lower, scaling.upper);
    bool refused = scaling.upper > 0 && scaling.upper <= scaling.lower;
    harness.check(harness.table_write(kTableGroupScaling, 6, written) == kOkay,
                  "group scaling row Lo %u Up %u answered SLVERR", scaling.lower, scaling.upper);
    uint32_t status = harness.read(kRegStatus);
    harness.check(!(status & kStatusTableError), "STATUS 0x%x after staging Lo %u Up %u", status,
                  scaling.lower, scaling.upper);
    if (!refused) scaling_kept = written;
  }
  harness.commit_and_wait();
  uint32_t scaling_status = harness.read(kRegStatus);
  harness.check(scaling_status & kStatusTableError,
                "STATUS 0x%x after an apply whose last group scaling row was refused",
                scaling_status);
  Row scaling_seen = harness.table_read(kTableGroupScaling, 6);
  print_row(seen_text, scaling_seen);
  print_row(expected_text, scaling_kept);
  harness.check(scaling_seen == scaling_kept,
                "group scaling row 6 reads %s after the apply, expected %s", seen_text,
                expected_text);
  harness.check(!(harness.read(kRegStatus) & kStatusTableError),
                "table_error not cleared by the next command");

  // A replayed terminal write clears the row whatever its data.
  harness.table_write(kTableGroupScaling, 6, Row());
  std::vector<uint32_t> terminals = indices_of(kTableTerminal, sizes);
  for (uint32_t index : terminals) {
    harness.check(harness.table_write(kTableTerminal, index, all_ones()) == kOkay,
                  "terminal row %u staging refused", index);
  }
  harness.commit_and_wait();
  for (uint32_t index : terminals) {
    Row seen = harness.table_read(kTableTerminal, index);
    print_row(seen_text, seen);
    harness.check(seen == Row(), "terminal row %u reads %s after a replayed write", index,
                  seen_text);
  }
  harness.check(harness.table_read(kTableGroupScaling, 6) == Row(),
                "group scaling row 6 not cleared");

  // INTERRUPTS
  // An untagged frame takes default VID 0, which the cleared membership row
  // admits, and the cleared VLAN row 0 then drops it as invalid.
  harness.write(kRegIrqStatus, 0xFFFFFFFF);
  harness.write(kRegIrqEnable, kIrqVlanInvalid);
  harness.check(!harness.top()->irq || (harness.read(kRegIrqStatus) & kIrqVlanInvalid) == 0,
                "irq high with no enabled status bit");
  FrameSpec spec;
  spec.format = TagFormat::Untagged;
  spec.length = 64;
  harness.framer(0).send(frame_item(spec, build_frame(spec, random)));
  harness.wait_until([&] { return harness.top()->irq; }, 200, "irq after a VLAN-invalid drop");
  uint32_t irq_status = harness.read(kRegIrqStatus);
  harness.check(irq_status & kIrqVlanInvalid, "IRQ_STATUS 0x%x lacks vlan_invalid", irq_status);
  harness.check(harness.read(kRegVlanInvalidDrops) == 1, "VLAN_INVALID_DROPS is not 1");
  harness.write(kRegIrqStatus, 0);
  harness.check(harness.read(kRegIrqStatus) & kIrqVlanInvalid, "writing zero cleared vlan_invalid");
  harness.write(kRegIrqStatus, 0xFFFFFFFF, 0xB);
  harness.check(harness.read(kRegIrqStatus) & kIrqVlanInvalid,
                "W1C without the strobe of byte 2 cleared vlan_invalid");
  harness.check(harness.top()->irq, "irq fell after writing zero to IRQ_STATUS");
  harness.write(kRegIrqEnable, 0);
  harness.step();
  harness.check(!harness.top()->irq, "irq high with IRQ_ENABLE zero");
  harness.write(kRegIrqEnable, kIrqVlanInvalid);
  harness.step();
  harness.check(harness.top()->irq, "irq low with an enabled bit set");
  harness.write(kRegIrqStatus, kIrqVlanInvalid);
  harness.check(!(harness.read(kRegIrqStatus) & kIrqVlanInvalid), "W1C did not clear vlan_invalid");
  harness.step();
  harness.check(!harness.top()->irq, "irq still high after W1C");
  harness.write(kRegIrqEnable, 0);

  // FRAME NUMBER
  harness.run(kFrameCycles + 10 - harness.cycle() % kFrameCycles);
  harness.read(kRegFrameNumber);

  harness.run(20);
  return harness.finish("regs", "");
}

}  // namespace ask
