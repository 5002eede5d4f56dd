// Unit test of the register block: register access, write channel ordering, errors and table commands.
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <deque>
#include <string>

#include "Vask_csr.h"
#include "verilated.h"

namespace {

constexpr uint32_t kId = 0x41534B31u;
constexpr uint16_t kStatus = 0x0004, kIrqStatus = 0x0014, kIrqEnable = 0x0018, kUplink = 0x001C;
constexpr uint16_t kHandover = 0x0020, kReserve = 0x0024, kData0 = 0x0040, kIndex = 0x0050;
constexpr uint16_t kCmd = 0x0054, kStatIndex = 0x0100, kStatCmd = 0x0104, kStatData0 = 0x0110;
constexpr uint16_t kDriftLimit = 0x24, kIdleWords = 0x28, kDriftEvent = 0x60, kDriftStatus = 0x64;
constexpr uint16_t kRangingEvent = 0x68, kRangingStatus = 0x6C;
constexpr int kPorts = 4;
constexpr int kOwners = 8;
constexpr int kQueueBits = 106;  // drift head and status, ranging head and status
constexpr int kReqBits = 1 + 1 + 4 + 16 + 128;
constexpr int kRspBits = 1 + 1 + 1 + 128;

struct Bench {
  VerilatedContext context;
  Vask_csr top{&context};
  uint64_t cycle = 0;
  int checks = 0;
  int failures = 0;
  // Owner stand-in: acknowledges a request after a fixed delay, stores rows per table.
  std::map<uint64_t, std::array<uint32_t, 4>> rows;
  int owner_delay = 3;
  int owner_wait = -1;
  bool owner_init_done = false;
  int pending_owner_seen = -1;
  bool owner_error = false;
  // Timeline stand-in: per port drift and ranging queues popped by the register block.
  std::deque<uint32_t> drift[kPorts];
  std::deque<uint32_t> ranging[kPorts];
  uint32_t dropped = 0;
  int drift_pops[kPorts] = {};
  int ranging_pops[kPorts] = {};
  // Counter stand-in: a command finishes after stat_delay cycles with stat_words.
  int stat_commands = 0;
  uint32_t last_stat_command = 0;
  int stat_delay = -1;
  int stat_wait = -1;
  uint32_t stat_words[12] = {};

  void check(bool ok, const std::string& what, uint64_t expected, uint64_t seen) {
    ++checks;
    if (!ok) {
      ++failures;
      std::printf("FAIL cycle %llu: %s expected 0x%llx seen 0x%llx\n", (unsigned long long)cycle,
                  what.c_str(), (unsigned long long)expected, (unsigned long long)seen);
    }
  }

  static uint32_t bits(const uint32_t* words, int lsb, int width) {
    uint64_t value = 0;
    for (int i = 0; i < width; ++i) {
      int bit = lsb + i;
      value |= (uint64_t)((words[bit / 32] >> (bit % 32)) & 1u) << i;
    }
    return (uint32_t)value;
  }
  static void set_bits(uint32_t* words, int lsb, int width, uint32_t value) {
    for (int i = 0; i < width; ++i) {
      int bit = lsb + i;
      words[bit / 32] &= ~(1u << (bit % 32));
      words[bit / 32] |= ((value >> i) & 1u) << (bit % 32);
    }
  }

  // Configuration request fields, packed MSB first: valid, write, table_id, index, data.
  bool req_valid() { return bits(top.csr_all_cfg_req.data(), kReqBits - 1, 1); }
  bool req_write() { return bits(top.csr_all_cfg_req.data(), kReqBits - 2, 1); }
  uint32_t req_table() { return bits(top.csr_all_cfg_req.data(), 128 + 16, 4); }
  uint32_t req_index() { return bits(top.csr_all_cfg_req.data(), 128, 16); }

  static uint32_t head(const std::deque<uint32_t>& queue) {
    return queue.empty() ? 0 : queue.front() | 0x80000000u;
  }

  void drive_queues() {
    uint32_t* queues = top.tl_csr_queues.data();
    std::memset(queues, 0, sizeof(uint32_t) * ((kQueueBits * kPorts + 31) / 32));
    for (int p = 0; p < kPorts; ++p) {
      int base = p * kQueueBits;
      set_bits(queues, base, 5, (uint32_t)ranging[p].size());
      set_bits(queues, base + 5, 16, dropped);
      set_bits(queues, base + 21, 32, head(ranging[p]));
      set_bits(queues, base + 53, 5, (uint32_t)drift[p].size());
      set_bits(queues, base + 58, 16, dropped);
      set_bits(queues, base + 74, 32, head(drift[p]));
    }
  }

  void sample_queues() {
    for (int p = 0; p < kPorts; ++p) {
      if ((top.csr_tl_pops >> (2 * p + 1)) & 1u) {
        ++drift_pops[p];
        if (!drift[p].empty()) drift[p].pop_front();
      }
      if ((top.csr_tl_pops >> (2 * p)) & 1u) {
        ++ranging_pops[p];
        if (!ranging[p].empty()) ranging[p].pop_front();
      }
    }
  }

  void drive_stat() {
    top.stat_csr_init_done = owner_init_done;
    top.stat_csr_done = stat_wait == 0;
    for (int i = 0; i < 12; ++i) top.stat_csr_data[i] = stat_words[i];
  }

  void sample_stat() {
    if (stat_wait >= 0) --stat_wait;
    if (top.csr_stat_cmd_valid) {
      ++stat_commands;
      last_stat_command = top.csr_stat_cmd;
      if (stat_delay >= 0) stat_wait = stat_delay;
    }
  }

  void drive_owners() {
    uint32_t* rsp = top.unit_csr_cfg_rsp.data();
    std::memset(rsp, 0, sizeof(uint32_t) * ((kRspBits * kOwners + 31) / 32));
    for (int o = 0; o < kOwners; ++o) {
      set_bits(rsp, o * kRspBits + kRspBits - 1, 1, owner_init_done ? 1 : 0);
    }
    if (owner_wait == 0 && req_valid()) {
      int owner = owner_of(req_table());
      uint64_t key = ((uint64_t)req_table() << 16) | req_index();
      set_bits(rsp, owner * kRspBits + kRspBits - 2, 1, 1);
      set_bits(rsp, owner * kRspBits + kRspBits - 3, 1, owner_error ? 1 : 0);
      if (!owner_error && !req_write()) {
        auto& row = rows[key];
        for (int w = 0; w < 4; ++w) set_bits(rsp, owner * kRspBits + w * 32, 32, row[w]);
      } else if (!owner_error) {
        std::array<uint32_t, 4> row{};
        for (int w = 0; w < 4; ++w) row[w] = bits(top.csr_all_cfg_req.data(), w * 32, 32);
        rows[key] = row;
      }
    }
  }

  static int owner_of(uint32_t table) {
    static const int owners[13] = {0, 1, 2, 3, 3, 4, 6, 6, 5, 3, 3, 7, 2};
    return table < 13 ? owners[table] : 0;
  }

  void step() {
    drive_owners();
    drive_queues();
    drive_stat();
    top.clk = 0;
    top.eval();
    sample_queues();
    sample_stat();
    top.clk = 1;
    top.eval();
    ++cycle;
    if (req_valid()) {
      if (owner_wait < 0) owner_wait = owner_delay;
      else if (owner_wait == 0) owner_wait = -1;
      else --owner_wait;
    } else {
      owner_wait = -1;
    }
  }

  void reset() {
    top.rst_n = 0;
    top.s_axil_awvalid = top.s_axil_wvalid = top.s_axil_arvalid = 0;
    top.s_axil_bready = top.s_axil_rready = 1;
    top.clk = 0;
    top.eval();
    step();
    step();
    top.rst_n = 1;
    cycle = 0;
  }

  // One write with AW and W presented in the same cycle; returns BRESP.
  uint32_t write(uint16_t addr, uint32_t data, uint32_t strb = 0xF) {
    top.s_axil_awaddr = addr;
    top.s_axil_awvalid = 1;
    top.s_axil_wdata = data;
    top.s_axil_wstrb = strb;
    top.s_axil_wvalid = 1;
    bool aw_done = false, w_done = false;
    for (int guard = 0; guard < 100 && !(aw_done && w_done); ++guard) {
      top.eval();
      bool aw_fire = top.s_axil_awvalid && top.s_axil_awready;
      bool w_fire = top.s_axil_wvalid && top.s_axil_wready;
      step();
      if (aw_fire) { aw_done = true; top.s_axil_awvalid = 0; }
      if (w_fire) { w_done = true; top.s_axil_wvalid = 0; }
    }
    for (int guard = 0; guard < 100; ++guard) {
      top.eval();
      if (top.s_axil_bvalid) {
        uint32_t resp = top.s_axil_bresp;
        step();
        return resp;
      }
      step();
    }
    check(false, "write response", 1, 0);
    return 0xFF;
  }

  uint32_t read(uint16_t addr, uint32_t* resp = nullptr) {
    top.s_axil_araddr = addr;
    top.s_axil_arvalid = 1;
    for (int guard = 0; guard < 100; ++guard) {
      top.eval();
      bool fire = top.s_axil_arready;
      step();
      if (fire) break;
    }
    top.s_axil_arvalid = 0;
    for (int guard = 0; guard < 100; ++guard) {
      top.eval();
      if (top.s_axil_rvalid) {
        uint32_t data = top.s_axil_rdata;
        if (resp) *resp = top.s_axil_rresp;
        step();
        return data;
      }
      step();
    }
    check(false, "read response", 1, 0);
    return 0;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench;
  bench.context.commandArgs(argc, argv);
  bench.reset();
  uint32_t resp = 0;

  // Reset values, including an access in the first cycle after reset
  bench.check(bench.read(0x0000) == kId, "ID in the first cycle", kId, bench.read(0x0000));
  bench.check(bench.read(kUplink) == 1, "UPLINK reset", 1, bench.read(kUplink));
  bench.check(bench.read(kHandover) == 36000, "HANDOVER_CYCLE reset", 36000, bench.read(kHandover));
  bench.check(bench.read(kReserve) == 768, "RESERVE_CELLS reset", 768, bench.read(kReserve));
  bench.check(bench.read(0x1004) == 1522, "MAX_LENGTH reset", 1522, bench.read(0x1004));
  bench.check(bench.read(0x1008) == 0x010304, "OVERHEAD reset", 0x010304, bench.read(0x1008));
  bench.check(bench.read(0x1018) == 34000, "DEADLINE reset", 34000, bench.read(0x1018));
  bench.check((bench.read(kStatus) & 1) == 0, "init_done low while owners clear", 0,
              bench.read(kStatus) & 1);
  for (uint16_t port : {0x1000, 0x1300}) {
    bench.check(bench.read(port + kDriftLimit) == 0, "DRIFT_LIMIT reset", 0,
                bench.read(port + kDriftLimit));
    bench.check(bench.read(port + kIdleWords) == 0, "IDLE_WORDS reset", 0,
                bench.read(port + kIdleWords));
  }

  // Writes, byte strobes and read-back
  bench.check(bench.write(kIrqEnable, 0xA5A5A5A5) == 0, "IRQ_ENABLE write OKAY", 0, 0);
  bench.check(bench.read(kIrqEnable) == 0x05A5A5A5, "IRQ_ENABLE keeps bits 27:0", 0x05A5A5A5,
              bench.read(kIrqEnable));
  bench.write(kIrqEnable, 0x00FF0000, 0x4);
  bench.check(bench.read(kIrqEnable) == 0x05FFA5A5, "byte strobe 2", 0x05FFA5A5,
              bench.read(kIrqEnable));
  bench.write(kIrqEnable, 0xFF000000, 0x8);
  bench.check(bench.read(kIrqEnable) == 0x0FFFA5A5, "byte strobe 3", 0x0FFFA5A5,
              bench.read(kIrqEnable));
  bench.write(kIrqEnable, 0);
  bench.check(bench.write(kReserve, 0xFFFF1FFF) == 0, "RESERVE_CELLS ignores bits above 12", 0, 0);
  bench.check(bench.read(kReserve) == 0x1FFF, "RESERVE_CELLS field", 0x1FFF, bench.read(kReserve));
  bench.write(kReserve, 768);
  bench.write(0x1310, 0x00200105);
  bench.check(bench.read(0x1310) == 0x00200105, "port 3 QUIET", 0x00200105, bench.read(0x1310));

  // Errors
  bench.check(bench.write(0x0000, 1) == 2, "write to ID is SLVERR", 2, 0);
  for (uint16_t addr : {0x0108, 0x0140, 0x102C, 0x1070}) {
    bench.check(bench.write(addr, 1) == 2, "unmapped write is SLVERR at " + std::to_string(addr), 2, 0);
    uint32_t data = bench.read(addr, &resp);
    bench.check(resp == 2 && data == 0, "unmapped read is SLVERR at " + std::to_string(addr), 2,
                resp);
  }
  for (uint16_t offset : {kDriftEvent, kDriftStatus, kRangingEvent, kRangingStatus}) {
    bench.check(bench.write(0x1200 + offset, 0) == 2, "write to a queue register is SLVERR", 2, 0);
  }
  bench.check(bench.write(kStatData0 + 44, 0) == 2, "write to STAT_DATA11 is SLVERR", 2, 0);
  bench.check(bench.write(0x1004, 9601) == 2, "MAX_LENGTH above 9,600", 2, 0);
  bench.check(bench.read(0x1004) == 1522, "MAX_LENGTH unchanged", 1522, bench.read(0x1004));
  bench.check(bench.write(0x1020, 1025) == 2, "REPORT_LAG above 1,024", 2, 0);
  bench.check(bench.write(kHandover, 38001) == 2, "HANDOVER_CYCLE above 38,000", 2, 0);
  bench.check(bench.write(kHandover, 38000) == 0, "HANDOVER_CYCLE at 38,000", 0, 0);
  bench.write(kHandover, 36000);
  bench.check(bench.write(kCmd, 13) == 2, "unknown table", 2, 0);
  bench.write(kIndex, 4096);
  bench.check(bench.write(kCmd, 1) == 2, "VLAN index out of range", 2, 0);
  bench.check(bench.write(kCmd, 0x100 | 8) == 2, "write to the demand table", 2, 0);

  // Table command waits for init, then round trips through the owner
  bench.write(kIndex, 77);
  bench.write(kData0, 0x12345678);
  bench.write(kData0 + 12, 0xCAFEF00D);
  bench.check(bench.write(kCmd, 0x100 | 1) == 0, "VLAN write command", 0, 0);
  bench.check((bench.read(kStatus) & 2) == 2, "busy before init", 2, bench.read(kStatus) & 2);
  bench.check(bench.write(kData0, 0) == 2, "data write while busy", 2, 0);
  bench.owner_init_done = true;
  for (int i = 0; i < 20; ++i) bench.step();
  bench.check((bench.read(kStatus) & 3) == 1, "idle after init", 1, bench.read(kStatus) & 3);
  bench.write(kData0, 0);
  bench.write(kData0 + 12, 0);
  bench.check(bench.write(kCmd, 1) == 0, "VLAN read command", 0, 0);
  for (int i = 0; i < 10; ++i) bench.step();
  bench.check(bench.read(kData0) == 0x12345678, "row word 0", 0x12345678, bench.read(kData0));
  bench.check(bench.read(kData0 + 12) == 0xCAFEF00D, "row word 3", 0xCAFEF00D,
              bench.read(kData0 + 12));
  bench.check(bench.read(0x0054) == 1, "last command", 1, bench.read(0x0054));

  // Request timing: valid rises in W + 1
  {
    bench.top.s_axil_awaddr = kCmd;
    bench.top.s_axil_awvalid = 1;
    bench.top.s_axil_wdata = 1;
    bench.top.s_axil_wstrb = 0xF;
    bench.top.s_axil_wvalid = 1;
    bench.top.eval();
    bench.check(bench.top.s_axil_awready && bench.top.s_axil_wready, "ready for command", 1, 0);
    bench.check(!bench.req_valid(), "no request in W", 0, bench.req_valid());
    bench.step();
    bench.top.s_axil_awvalid = 0;
    bench.top.s_axil_wvalid = 0;
    bench.top.eval();
    bench.check(bench.req_valid(), "request in W + 1", 1, bench.req_valid());
    for (int i = 0; i < 10; ++i) bench.step();
  }

  // AW before W, and W before AW
  {
    bench.top.s_axil_awaddr = kReserve;
    bench.top.s_axil_awvalid = 1;
    bench.step();
    bench.top.s_axil_awvalid = 0;
    bench.step();
    bench.top.s_axil_wdata = 100;
    bench.top.s_axil_wstrb = 0xF;
    bench.top.s_axil_wvalid = 1;
    bench.step();
    bench.top.s_axil_wvalid = 0;
    bench.top.eval();
    bench.check(bench.top.s_axil_bvalid, "B after the later handshake", 1, bench.top.s_axil_bvalid);
    bench.step();
    bench.check(bench.read(kReserve) == 100, "AW then W", 100, bench.read(kReserve));
  }

  // Simultaneous read and write of one register returns the old value
  {
    bench.top.s_axil_awaddr = kReserve;
    bench.top.s_axil_awvalid = 1;
    bench.top.s_axil_wdata = 200;
    bench.top.s_axil_wvalid = 1;
    bench.top.s_axil_araddr = kReserve;
    bench.top.s_axil_arvalid = 1;
    bench.step();
    bench.top.s_axil_awvalid = bench.top.s_axil_wvalid = bench.top.s_axil_arvalid = 0;
    bench.top.eval();
    bench.check(bench.top.s_axil_rvalid && bench.top.s_axil_rdata == 100, "read beside write", 100,
                bench.top.s_axil_rdata);
    bench.step();
    bench.check(bench.read(kReserve) == 200, "write beside read", 200, bench.read(kReserve));
  }

  // Drift limit and idle words
  bench.write(0x1224, 0xFFFFFF81);
  bench.check(bench.read(0x1224) == 0x81, "DRIFT_LIMIT keeps bits 7:0", 0x81, bench.read(0x1224));
  bench.check(((bench.top.csr_tl_drift_limit >> 16) & 0xFF) == 0x81,
              "port 2 drift limit to the timeline",
              0x81, (bench.top.csr_tl_drift_limit >> 16) & 0xFF);
  bench.write(0x1224, 0x00000500, 0x2);
  bench.check(bench.read(0x1224) == 0x81, "DRIFT_LIMIT ignores byte 1", 0x81, bench.read(0x1224));
  bench.write(0x1224, 0);
  bench.write(0x1128, 0xABCD1234);
  bench.check(bench.read(0x1128) == 0x1234, "IDLE_WORDS keeps bits 15:0", 0x1234, bench.read(0x1128));
  bench.write(0x1128, 0x0000FF00, 0x2);
  bench.check(bench.read(0x1128) == 0xFF34, "IDLE_WORDS byte strobe", 0xFF34, bench.read(0x1128));
  bench.write(0x1128, 0);

  // Interrupt sources map to their IRQ_STATUS bits
  {
    // Event struct bits from the lowest: handover_cut, drift, red, admit, vlan_invalid,
    // ranging, delim_fault, clipped, pass_late.
    const int irq_of_event[27] = {24, 25, 26, 27, 20, 21, 22, 23, 18, 17, 16, 12, 13, 14,
                                  15, 8,  9,  10, 11, 4,  5,  6,  7,  0,  1,  2,  3};
    bench.write(kIrqStatus, 0xFFFFFFFF);
    for (int event = 0; event < 27; ++event) {
      bench.top.unit_csr_status = 1u << event;
      bench.step();
      bench.top.unit_csr_status = 0;
      uint32_t irq = bench.read(kIrqStatus);
      bench.check(irq == (1u << irq_of_event[event]),
                  "IRQ_STATUS after event bit " + std::to_string(event),
                  1u << irq_of_event[event], irq);
      bench.write(kIrqStatus, 0xFFFFFFFF);
    }
    bench.top.dem_csr_report_ignored = 0x4;
    bench.step();
    bench.top.dem_csr_report_ignored = 0;
    bench.check(bench.read(kIrqStatus) == (1u << 19), "report_ignored", 1u << 19,
                bench.read(kIrqStatus));
    bench.write(kIrqStatus, 0xFFFFFFFF);

    // W1C honours strobes, and irq follows the enabled bits.
    bench.top.unit_csr_status = (1u << 6) | (1u << 1);
    bench.step();
    bench.top.unit_csr_status = 0;
    bench.write(kIrqEnable, 1u << 25);
    bench.write(kIrqStatus, 0xFFFFFFFF, 0x4);
    bench.check(bench.read(kIrqStatus) == (1u << 25), "W1C with strobe 2 clears drift only", 1u << 25,
                bench.read(kIrqStatus));
    bench.check(bench.top.csr_irq, "irq with handover_cut enabled", 1, bench.top.csr_irq);
    bench.write(kIrqStatus, 0x02000000, 0x8);
    bench.check(bench.read(kIrqStatus) == 0, "W1C with strobe 3", 0, bench.read(kIrqStatus));
    bench.step();
    bench.check(!bench.top.csr_irq, "irq after W1C", 0, bench.top.csr_irq);
    bench.write(kIrqEnable, 0);
  }

  // Event queues pop on read and read zero when empty
  {
    bench.drift[1] = {(5u << 24) | (0x3Au << 16) | 0xFFFDu, (127u << 24) | (0xFFu << 16) | 0x0004u};
    bench.ranging[3] = {(0x7FFFu << 16) | 0x0123u};
    bench.dropped = 0x1234;
    bench.check(bench.read(0x1164) == (0x1234u << 16 | 2), "DRIFT_STATUS", 0x1234u << 16 | 2,
                bench.read(0x1164));
    bench.check(bench.read(0x136C) == (0x1234u << 16 | 1), "RANGING_STATUS", 0x1234u << 16 | 1,
                bench.read(0x136C));
    bench.check(bench.read(0x1060) == 0, "empty drift queue of port 0", 0, bench.read(0x1060));
    bench.check(bench.drift_pops[1] == 0, "status reads pop nothing", 0, bench.drift_pops[1]);
    uint32_t first = bench.read(0x1160);
    bench.check(first == 0x853AFFFDu, "first drift event", 0x853AFFFDu, first);
    uint32_t second = bench.read(0x1160);
    bench.check(second == 0xFFFF0004u, "second drift event", 0xFFFF0004u, second);
    uint32_t empty = bench.read(0x1160);
    bench.check(empty == 0, "drift queue empty", 0, empty);
    uint32_t event = bench.read(0x1368);
    bench.check(event == 0xFFFF0123u, "ranging event", 0xFFFF0123u, event);
    bench.check(bench.read(0x1368) == 0, "ranging queue empty", 0, 1);
    bench.check(bench.drift[1].empty() && bench.ranging[3].empty(), "queues drained", 1, 0);
    bench.check(bench.ranging_pops[1] == 0 && bench.drift_pops[3] == 0, "pops on other queues", 0,
                bench.ranging_pops[1] + bench.drift_pops[3]);
    bench.dropped = 0;
  }

  // Counter snapshots
  {
    bench.stat_delay = 6;
    bench.write(kStatIndex, 0xFFFF0005);
    bench.check(bench.read(kStatIndex) == 5, "STAT_INDEX keeps bits 15:0", 5, bench.read(kStatIndex));
    for (int i = 0; i < 12; ++i) bench.stat_words[i] = 0x1000u * (i + 1) + 0xAB;
    int commands = bench.stat_commands;
    bench.check(bench.write(kStatCmd, 0x100) == 0, "per-VLAN snapshot with clear", 0, 0);
    bench.check(bench.stat_commands == commands + 1, "one counter command", commands + 1,
                bench.stat_commands);
    bench.check(bench.last_stat_command == 0x10005u, "counter command fields", 0x10005u,
                bench.last_stat_command);
    for (int i = 0; i < 20; ++i) bench.step();
    bench.stat_delay = 40;
    bench.write(kStatIndex, 2047);
    bench.write(kStatCmd, 0x1);
    bench.check((bench.read(kStatus) & 8) == 8, "stat_busy while the snapshot runs", 8,
                bench.read(kStatus) & 8);
    bench.check(bench.write(kStatIndex, 7) == 2, "STAT_INDEX write while busy", 2, 0);
    bench.check(bench.write(kStatCmd, 0) == 2, "STAT_CMD write while busy", 2, 0);
    bench.check(bench.last_stat_command == 0x207FFu, "per-ID command fields", 0x207FFu,
                bench.last_stat_command);
    for (int i = 0; i < 50; ++i) bench.step();
    bench.check((bench.read(kStatus) & 8) == 0, "stat_busy clears when done", 0,
                bench.read(kStatus) & 8);
    for (int i = 0; i < 12; ++i) {
      uint32_t word = bench.read(kStatData0 + 4 * i);
      bench.check(word == bench.stat_words[i], "STAT_DATA" + std::to_string(i),
                  bench.stat_words[i], word);
    }
    bench.check(bench.read(kStatCmd) == 1, "STAT_CMD returns the last command", 1,
                bench.read(kStatCmd));
    bench.check(bench.read(kStatIndex) == 2047, "STAT_INDEX kept", 2047, bench.read(kStatIndex));

    commands = bench.stat_commands;
    const uint32_t bad[][2] = {{4096, 0}, {0xFFFF, 0x100}, {2048, 1}, {0xFFFF, 0x101}};
    for (const auto& row : bad) {
      bench.write(kStatIndex, row[0]);
      bench.check(bench.write(kStatCmd, row[1]) == 2,
                  "counter row out of range " + std::to_string(row[0]),
                  2, 0);
    }
    for (int i = 0; i < 10; ++i) bench.step();
    bench.check(bench.stat_commands == commands, "refused counter commands", commands,
                bench.stat_commands);
    bench.check(bench.read(kStatCmd) == 1, "STAT_CMD after refusals", 1, bench.read(kStatCmd));
    bench.stat_delay = -1;
  }

  // An owner's error answer sets table_error until the next command
  {
    bench.write(kIndex, 6);
    bench.write(kData0, 100u | (50u << 21));
    bench.write(kData0 + 4, 0);
    bench.owner_error = true;
    bench.check(bench.write(kCmd, 0x100 | 7) == 0, "group scaling write answered by the owner", 0, 2);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.owner_error = false;
    bench.check((bench.read(kStatus) & 7) == 5, "table_error after an error answer", 5,
                bench.read(kStatus) & 7);
    bench.check(bench.write(kCmd, 7) == 0, "group scaling read", 0, 2);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.check((bench.read(kStatus) & 7) == 1, "table_error cleared by the next command", 1,
                bench.read(kStatus) & 7);
  }

  std::printf("%d checks, %d failures\n", bench.checks, bench.failures);
  bench.top.final();
  return (bench.failures == 0 && bench.checks > 0) ? 0 : 1;
}
