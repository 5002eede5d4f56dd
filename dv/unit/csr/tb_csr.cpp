// Unit test of the register block: register access, write channel ordering, errors, table commands and commits.
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <deque>
#include <set>
#include <string>
#include <vector>

#include "Vask_csr.h"
#include "verilated.h"

namespace {

constexpr uint32_t kId = 0x41534B31u;
constexpr uint16_t kStatus = 0x0004, kIrqStatus = 0x0014, kIrqEnable = 0x0018, kUplink = 0x001C;
constexpr uint16_t kHandover = 0x0020, kReserve = 0x0024, kCommit = 0x0028, kCommitStatus = 0x002C;
constexpr uint16_t kData0 = 0x0040, kIndex = 0x0050;
constexpr uint16_t kCmd = 0x0054, kStatIndex = 0x0100, kStatCmd = 0x0104, kStatData0 = 0x0110;
constexpr uint16_t kDriftLimit = 0x24, kIdleWords = 0x28, kDriftEvent = 0x60, kDriftStatus = 0x64;
constexpr uint16_t kRangingEvent = 0x68, kRangingStatus = 0x6C;
constexpr int kPorts = 4;
constexpr int kOwners = 8;
constexpr int kQueueBits = 106;  // drift head and status, ranging head and status
constexpr int kReqBits = 1 + 1 + 4 + 16 + 128;
constexpr int kRspBits = 1 + 1 + 1 + 128;
constexpr uint64_t kFrameCycles = 38880;
constexpr int kQueueRows = 256;
constexpr uint32_t kAggregates = 128 * kPorts;  // aggregate config and state rows
constexpr uint32_t kTableAggCfg = 13, kTableAggState = 14;

// Shadowed registers with their reset values and the bits they keep, from the register tables.
struct ShadowInfo {
  uint16_t address;  // global address, or port offset when port is true
  bool port;
  uint32_t reset;
  uint32_t mask;
};
const ShadowInfo kShadowed[] = {
    {kUplink, false, 1, 0x1},         {kHandover, false, 36000, 0xFFFF},
    {kReserve, false, 768, 0x1FFF},   {0x00, true, 1, 0x3},
    {0x04, true, 1522, 0x3FFF},       {0x08, true, 0x010304, 0xFFFFFF},
    {0x0C, true, 0x0104, 0xFFFF},     {0x10, true, 0, 0xFFFF7F07},
    {0x14, true, 0, 0xFF},            {0x18, true, 34000, 0xFFFF},
    {0x1C, true, 3, 0xFF},            {0x20, true, 64, 0xFFFF},
    {0x24, true, 0, 0xFF},            {0x28, true, 0, 0xFFFF},
};

// Register values the block runs with, kept as the firmware sees them.
struct RegSet {
  std::map<uint16_t, uint32_t> value;

  void reset() {
    value.clear();
    for (const auto& info : kShadowed) {
      if (!info.port) {
        value[info.address] = info.reset;
      } else {
        for (int p = 0; p < kPorts; ++p) value[0x1000 + 0x100 * p + info.address] = info.reset;
      }
    }
  }
  static const ShadowInfo* find(uint16_t address) {
    for (const auto& info : kShadowed) {
      if (!info.port && info.address == address) return &info;
      if (info.port && address >= 0x1000 && address < 0x1000 + 0x100 * kPorts &&
          (address & 0xFF) == info.address)
        return &info;
    }
    return nullptr;
  }
};

struct Request {
  uint64_t cycle;  // first cycle with valid high
  uint32_t table;
  uint32_t index;
  bool write;
  std::array<uint32_t, 4> data;
};

struct StagedRow {
  uint32_t table;
  uint32_t index;
  std::array<uint32_t, 4> data;
};

// The arguments go to the context before the model is built, because the
// model takes its random initial values when it is constructed.
VerilatedContext* with_arguments(VerilatedContext* context, int argc, char** argv) {
  context->commandArgs(argc, argv);
  return context;
}

struct Bench {
  Bench(int argc, char** argv) : top{with_arguments(&context, argc, argv)} {}

  VerilatedContext context;
  Vask_csr top;
  uint64_t cycle = 0;
  int checks = 0;
  int failures = 0;
  // Owner stand-in: acknowledges a request after a fixed delay, stores rows per table.
  std::map<uint64_t, std::array<uint32_t, 4>> rows;
  int owner_delay = 3;
  int policer_delay = -1;  // policer rows, when set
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
  // Owner answers with an error for these table and index keys.
  std::set<uint64_t> error_keys;
  // Shadow and active register model, the apply cycle and the snapshot it installs.
  RegSet shadow;
  RegSet active;
  RegSet apply_snapshot;
  uint64_t apply_at = UINT64_MAX;
  // Requests and pass starts seen on the outputs.
  std::vector<Request> requests;
  std::vector<uint64_t> pass_starts;
  bool request_valid_before = false;
  uint64_t last_write_cycle = 0;
  uint64_t last_read_cycle = 0;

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
      bool error = owner_error || error_keys.count(key) != 0;
      set_bits(rsp, owner * kRspBits + kRspBits - 2, 1, 1);
      set_bits(rsp, owner * kRspBits + kRspBits - 3, 1, error ? 1 : 0);
      if (!error && !req_write()) {
        auto& row = rows[key];
        for (int w = 0; w < 4; ++w) set_bits(rsp, owner * kRspBits + w * 32, 32, row[w]);
      } else if (!error) {
        std::array<uint32_t, 4> row{};
        for (int w = 0; w < 4; ++w) row[w] = bits(top.csr_all_cfg_req.data(), w * 32, 32);
        rows[key] = row;
      }
    }
  }

  static int owner_of(uint32_t table) {
    static const int owners[15] = {0, 1, 2, 3, 3, 4, 6, 6, 5, 3, 3, 7, 2, 2, 2};
    return table < 15 ? owners[table] : 0;
  }

  // Frame timer stand-in, with cycles counted from reset.
  void drive_timer() {
    top.timer_csr_frame_cycle = (uint16_t)(cycle % kFrameCycles);
    top.timer_csr_frame_start = (cycle % kFrameCycles) == 0;
  }

  // Active registers packed as the block's run-time register struct: ports 3 to 0, then
  // handover cycle, uplink rate and reserved cells in the low 30 bits.
  void pack_active(uint32_t* words, int count) {
    std::memset(words, 0, sizeof(uint32_t) * count);
    auto& v = active.value;
    set_bits(words, 0, 13, v[kReserve]);
    set_bits(words, 13, 1, v[kUplink]);
    set_bits(words, 14, 16, v[kHandover]);
    for (int p = 0; p < kPorts; ++p) {
      int base = 30 + 146 * p;
      uint16_t port = 0x1000 + 0x100 * p;
      set_bits(words, base + 0, 16, v[port + 0x28]);
      set_bits(words, base + 16, 16, v[port + 0x20]);
      set_bits(words, base + 32, 8, v[port + 0x1C]);
      set_bits(words, base + 40, 16, v[port + 0x18]);
      set_bits(words, base + 56, 8, v[port + 0x14]);
      set_bits(words, base + 64, 16, v[port + 0x10] >> 16);
      set_bits(words, base + 80, 7, v[port + 0x10] >> 8);
      set_bits(words, base + 87, 3, v[port + 0x10]);
      set_bits(words, base + 90, 8, v[port + 0x0C] >> 8);
      set_bits(words, base + 98, 8, v[port + 0x0C]);
      set_bits(words, base + 106, 8, v[port + 0x08] >> 16);
      set_bits(words, base + 114, 8, v[port + 0x08] >> 8);
      set_bits(words, base + 122, 8, v[port + 0x08]);
      set_bits(words, base + 130, 14, v[port + 0x04]);
      set_bits(words, base + 144, 1, v[port + 0x00] >> 1);
      set_bits(words, base + 145, 1, v[port + 0x00]);
    }
  }

  // The active copy only changes at an apply, and the timeline sees the active drift limits.
  void monitor() {
    if (cycle == apply_at) {
      active = apply_snapshot;
      apply_at = UINT64_MAX;
    }
    constexpr int kRegBits = 30 + 146 * kPorts;
    constexpr int kWords = (kRegBits + 31) / 32;
    uint32_t expected[kWords];
    pack_active(expected, kWords);
    const uint32_t* seen = top.csr_all_regs.data();
    bool same = true;
    for (int w = 0; w < kWords; ++w) {
      uint32_t mask = (w == kWords - 1 && kRegBits % 32) ? ((1u << (kRegBits % 32)) - 1) : ~0u;
      if ((expected[w] ^ seen[w]) & mask) same = false;
    }
    if (!same) check(false, "active registers", expected[0], seen[0]);
    for (int p = 0; p < kPorts; ++p) {
      uint32_t limit = (top.csr_tl_drift_limit >> (8 * p)) & 0xFF;
      uint32_t want = active.value[0x1000 + 0x100 * p + 0x24];
      if (limit != want) check(false, "active drift limit of port " + std::to_string(p), want, limit);
    }
    if (top.csr_all_pass_start) pass_starts.push_back(cycle);
    bool valid = req_valid();
    if (valid && !request_valid_before) {
      Request request{cycle, req_table(), req_index(), req_write(), {}};
      for (int w = 0; w < 4; ++w) request.data[w] = bits(top.csr_all_cfg_req.data(), w * 32, 32);
      requests.push_back(request);
    }
    request_valid_before = valid;
  }

  void step() {
    drive_owners();
    drive_queues();
    drive_stat();
    drive_timer();
    top.clk = 0;
    top.eval();
    sample_queues();
    sample_stat();
    monitor();
    top.clk = 1;
    top.eval();
    ++cycle;
    drive_timer();
    if (req_valid()) {
      bool policer_row = req_table() == 2 || req_table() == kTableAggCfg;
      if (owner_wait < 0) owner_wait = (policer_delay >= 0 && policer_row) ? policer_delay
                                                                         : owner_delay;
      else if (owner_wait == 0) owner_wait = -1;
      else --owner_wait;
    } else {
      owner_wait = -1;
    }
  }

  // The frame timer restarts with the block, as the whole block shares one reset.
  void reset() {
    // A falling edge of rst_n resets the flops and the checker's reset state
    // before the first clock, whatever their random initial values
    top.rst_n = 1;
    top.eval();
    top.rst_n = 0;
    top.s_axil_awvalid = top.s_axil_wvalid = top.s_axil_arvalid = 0;
    top.s_axil_bready = top.s_axil_rready = 1;
    top.s_axil_awprot = top.s_axil_arprot = 0;

    // Inputs that only some tests drive start from zero, not from random initial values
    top.unit_csr_status = 0;
    top.ing_csr_event = 0;
    top.dem_csr_report_ignored = 0;
    top.buf_csr_free_cells = 0;
    top.dba_csr_pass_cycles = 0;
    top.timer_csr_frame_number = 0;
    top.clk = 0;
    top.eval();
    for (int i = 0; i < 2; ++i) {
      drive_owners();
      top.clk = 0;
      top.eval();
      top.clk = 1;
      top.eval();
    }
    top.rst_n = 1;
    cycle = 0;
    shadow.reset();
    active.reset();
    apply_at = UINT64_MAX;
    requests.clear();
    pass_starts.clear();
    request_valid_before = false;
    owner_wait = -1;
    drive_timer();
  }

  void run_until(uint64_t target) {
    while (cycle < target) step();
  }

  void run_to_frame_cycle(uint64_t frame_cycle) {
    while (cycle % kFrameCycles != frame_cycle) step();
  }

  // First frame start that a COMMIT written in cycle w can use.
  static uint64_t apply_frame(uint64_t w) {
    return (w + 3 + kFrameCycles - 1) / kFrameCycles * kFrameCycles;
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
      last_write_cycle = cycle;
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
      last_read_cycle = cycle;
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

void register_tests(Bench& bench) {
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
  bench.check(bench.write(kCmd, 15) == 2, "unknown table", 2, 0);
  bench.check(bench.write(kCmd, 0x10F) == 2, "write to an unknown table", 2, 0);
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
  bench.check(((bench.top.csr_tl_drift_limit >> 16) & 0xFF) == 0,
              "port 2 drift limit waits for an apply",
              0, (bench.top.csr_tl_drift_limit >> 16) & 0xFF);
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
    bench.write(kData0, 100u | (50u << 12));
    bench.write(kData0 + 4, 0);
    bench.owner_error = true;
    bench.check(bench.write(kCmd, 0x100 | 1) == 0, "VLAN write answered by the owner", 0, 2);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.owner_error = false;
    bench.check((bench.read(kStatus) & 7) == 5, "table_error after an error answer", 5,
                bench.read(kStatus) & 7);
    bench.check(bench.write(kCmd, 1) == 0, "VLAN read", 0, 2);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.check((bench.read(kStatus) & 7) == 1, "table_error cleared by the next command", 1,
                bench.read(kStatus) & 7);
  }

  // Aggregate config and state reads go to the policer, at both index edges
  {
    struct Case {
      uint32_t table;
      uint32_t index;
      std::array<uint32_t, 4> row;
    };
    const Case cases[] = {
        {kTableAggCfg, 0, {0x00C0FFEE, 0x11111111, 0x22222222, 0x00800033}},
        {kTableAggCfg, kAggregates - 1, {0xA5A5A5A5, 0x5A5A5A5A, 0x01234567, 0x00FEDCBA}},
        {kTableAggState, 0, {0x76543210, 0xFEDCBA98, 0x13579BDF, 0x2468ACE0}},
        {kTableAggState, kAggregates - 1, {0xDEADBEEF, 0x0BADF00D, 0x8BADF00D, 0xFACEFEED}},
    };
    for (const auto& test : cases) {
      std::string what = "table " + std::to_string(test.table) + " row " + std::to_string(test.index);
      bench.rows[((uint64_t)test.table << 16) | test.index] = test.row;
      bench.write(kIndex, test.index);
      size_t requests = bench.requests.size();
      bench.check(bench.write(kCmd, test.table) == 0, what + " read command", 0, 2);
      uint64_t written = bench.last_write_cycle;
      for (int i = 0; i < 10; ++i) bench.step();
      bool one = bench.requests.size() == requests + 1;
      bench.check(one, what + ": one request", requests + 1, bench.requests.size());
      if (one) {
        const Request& request = bench.requests.back();
        bench.check(request.cycle == written + 1 && !request.write && request.table == test.table &&
                        request.index == test.index,
                    what + ": read request in W + 1", (test.table << 16) | test.index,
                    (request.table << 16) | request.index);
      }
      bench.check((bench.read(kStatus) & 7) == 1, what + ": answered by the policer", 1,
                  bench.read(kStatus) & 7);
      for (int w = 0; w < 4; ++w) {
        uint32_t word = bench.read(kData0 + 4 * w);
        bench.check(word == test.row[w], what + ": TBL_DATA" + std::to_string(w), test.row[w], word);
      }
      bench.check(bench.read(kCmd) == test.table, what + ": TBL_CMD read-back", test.table,
                  bench.read(kCmd));
    }

    // Range and read-only errors reach no owner
    size_t requests = bench.requests.size();
    const uint32_t refused[][2] = {
        {kTableAggCfg, kAggregates},          {0x100 | kTableAggCfg, kAggregates},
        {kTableAggState, kAggregates},        {0x100 | kTableAggState, 0},
        {0x100 | kTableAggState, kAggregates - 1}, {kTableAggCfg, 0xFFFF},
    };
    for (const auto& command : refused) {
      bench.write(kIndex, command[1]);
      bench.check(bench.write(kCmd, command[0]) == 2,
                  "TBL_CMD " + std::to_string(command[0]) + " at row " + std::to_string(command[1]),
                  2, 0);
    }
    for (int i = 0; i < 10; ++i) bench.step();
    bench.check(bench.requests.size() == requests, "refused aggregate commands reach no owner",
                requests, bench.requests.size());
    bench.check(bench.read(kCommitStatus) == 0, "refused aggregate writes stage nothing", 0,
                bench.read(kCommitStatus));

    // An error answer from the policer on a state read, cleared by a staged aggregate write
    bench.write(kIndex, 5);
    bench.owner_error = true;
    bench.check(bench.write(kCmd, kTableAggState) == 0, "aggregate state read", 0, 2);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.owner_error = false;
    bench.check((bench.read(kStatus) & 7) == 5, "table_error after the policer's error", 5,
                bench.read(kStatus) & 7);
    bench.write(kIndex, kAggregates - 1);
    bench.check(bench.write(kCmd, 0x100 | kTableAggCfg) == 0, "aggregate config write staged", 0,
                2);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.check(bench.requests.size() == requests + 1, "a staged aggregate write stays off the bus",
                requests + 1, bench.requests.size());
    bench.check((bench.read(kStatus) & 7) == 1, "staging clears table_error, busy stays low", 1,
                bench.read(kStatus) & 7);
    bench.check(bench.read(kCommitStatus) == (1u << 16), "one aggregate row staged", 1u << 16,
                bench.read(kCommitStatus));
    bench.check(bench.read(kCmd) == (0x100 | kTableAggCfg), "TBL_CMD after a staged write",
                0x100 | kTableAggCfg, bench.read(kCmd));
  }

  // A VLAN row with its aggregate bit goes out as written
  {
    const uint32_t row = 0x80000000u | 0x40000000u | (3u << 12) | 4095u;
    bench.write(kData0, row);
    bench.write(kIndex, 100);
    size_t requests = bench.requests.size();
    bench.check(bench.write(kCmd, 0x101) == 0, "VLAN write with bit 31 set", 0, 2);
    for (int i = 0; i < 10; ++i) bench.step();
    bool one = bench.requests.size() == requests + 1;
    bench.check(one, "VLAN write on the bus", requests + 1, bench.requests.size());
    if (one) {
      bench.check(bench.requests.back().data[0] == row, "VLAN row keeps bit 31", row,
                  bench.requests.back().data[0]);
    }
    bench.write(kData0, 0);
    bench.check(bench.write(kCmd, 1) == 0, "VLAN read back", 0, 2);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.check(bench.read(kData0) == row, "VLAN row read with bit 31", row, bench.read(kData0));
  }

  // Counter commands of the per-aggregate table, and table 3
  {
    bench.stat_delay = 4;
    struct Case {
      uint32_t index;
      uint32_t command;
      bool okay;
      uint32_t readback;  // STAT_CMD after the write
    };
    // The packed command is table in 18:17, clear in 16 and the row in 15:0.
    const Case cases[] = {
        {kAggregates - 1, 0x102, true, 0x102},
        {0, 0x002, true, 0x002},
        {kAggregates, 0x002, false, 0x002},
        {0xFFFF, 0x102, false, 0x002},
        {0, 0x003, false, 0x002},
        {0, 0x103, false, 0x002},
        {kAggregates - 1, 0x1FE, true, 0x102},
        {4095, 0x0FC, true, 0x000},
        {0, 0x0FF, false, 0x000},
    };
    for (const auto& test : cases) {
      std::string what = "STAT_CMD " + std::to_string(test.command) + " at row " +
                         std::to_string(test.index);
      bench.write(kStatIndex, test.index);
      int commands = bench.stat_commands;
      uint32_t resp = bench.write(kStatCmd, test.command);
      bench.check(resp == (test.okay ? 0u : 2u), what + ": response", test.okay ? 0 : 2, resp);
      bench.check(bench.stat_commands == commands + (test.okay ? 1 : 0), what + ": commands issued",
                  commands + (test.okay ? 1 : 0), bench.stat_commands);
      if (test.okay) {
        uint32_t want = ((test.readback & 3u) << 17) | ((test.readback >> 8) << 16) | test.index;
        bench.check(bench.last_stat_command == want, what + ": packed command", want,
                    bench.last_stat_command);
      }
      for (int i = 0; i < 10; ++i) bench.step();
      bench.check((bench.read(kStatus) & 8) == 0, what + ": stat_busy low after", 0,
                  bench.read(kStatus) & 8);
      bench.check(bench.read(kStatCmd) == test.readback, what + ": STAT_CMD read-back",
                  test.readback, bench.read(kStatCmd));
    }
    bench.stat_delay = -1;
  }
}

// COMMIT TESTS
// Expected cycles follow the interface note: a COMMIT written in W applies at the first frame
// start F >= W + 3, the profile, group scaling and terminal rows go first in staging order and
// then the policer and aggregate rows together in staging order, row k acts as a table command
// written in W_k with W_0 = F - 1 and slots of 4 cycles, or 16 for a policer or aggregate row,
// and the pass starts in W_a + 1 after the last row of the first kind. The commit is pending up
// to W_n.

std::array<uint32_t, 4> replay_data(const StagedRow& row);

struct Commit {
  uint64_t written;  // W
  uint64_t frame;    // F
  std::vector<StagedRow> rows;       // in replay order
  std::vector<uint64_t> row_cycles;  // W_k
  uint64_t pass;                     // P
  uint64_t end;                      // W_n
};

struct CommitBench {
  Bench& bench;
  std::vector<StagedRow> staged;
  std::set<uint64_t> frames_with_rows;  // frame starts whose pass waits for a replay
  std::map<uint64_t, uint64_t> pass_after;  // frame start to its late pass start

  explicit CommitBench(Bench& b) : bench(b) {}

  static bool beside_pass(uint32_t table) { return table == 2 || table == kTableAggCfg; }
  static uint64_t slot(uint32_t table) { return beside_pass(table) ? 16 : 4; }

  uint32_t write_shadow(uint16_t address, uint32_t value) {
    uint32_t resp = bench.write(address, value);
    const ShadowInfo* info = RegSet::find(address);
    if (resp == 0 && info) bench.shadow.value[address] = value & info->mask;
    return resp;
  }

  void check_shadow(const std::string& when) {
    for (auto& [address, value] : bench.shadow.value) {
      uint32_t seen = bench.read(address);
      bench.check(seen == value, when + ": read of shadow " + std::to_string(address), value, seen);
    }
  }

  uint32_t commit_status() { return bench.read(kCommitStatus); }

  // Writes the table window and a write command; an accepted command is staged.
  uint32_t stage(uint32_t table, uint32_t index, std::array<uint32_t, 4> data) {
    for (int w = 0; w < 4; ++w) bench.write(kData0 + 4 * w, data[w]);
    bench.write(kIndex, index);
    uint32_t resp = bench.write(kCmd, 0x100 | table);
    if (resp == 0) staged.push_back({table, index, data});
    return resp;
  }

  // Arms a commit in the current cycle and records what it must do.
  Commit commit() {
    Commit c;
    uint32_t resp = bench.write(kCommit, 1);
    bench.check(resp == 0, "COMMIT accepted", 0, resp);
    c.written = bench.last_write_cycle;
    c.frame = Bench::apply_frame(c.written);
    for (const auto& row : staged) {
      if (!beside_pass(row.table)) c.rows.push_back(row);
    }
    for (const auto& row : staged) {
      if (beside_pass(row.table)) c.rows.push_back(row);
    }
    staged.clear();
    uint64_t w = c.frame - 1;
    c.pass = c.frame;
    for (const auto& row : c.rows) {
      c.row_cycles.push_back(w);
      w += slot(row.table);
      if (!beside_pass(row.table)) c.pass = w + 1;
    }
    c.end = w;
    bench.apply_snapshot = bench.shadow;
    bench.apply_at = c.frame;
    if (!c.rows.empty()) {
      frames_with_rows.insert(c.frame);
      pass_after[c.frame] = c.pass;
    }
    return c;
  }

  // COMMIT_STATUS read back to back from now to past W_n: pending from W + 1 to W_n, and the row
  // count falling by one in each W_k.
  int check_status_through(const Commit& c) {
    int reads = 0;
    while (bench.cycle < c.end + 3) {
      uint32_t value = commit_status();
      uint64_t at = bench.last_read_cycle;
      uint32_t fallen = 0;
      for (uint64_t w : c.row_cycles) fallen += (w < at) ? 1 : 0;
      uint32_t rows = (uint32_t)c.rows.size() - fallen;
      uint32_t pending = (at >= c.written + 1 && at <= c.end) ? 1 : 0;
      bench.check(value == ((rows << 16) | pending),
                  "COMMIT_STATUS read in cycle " + std::to_string(at), (rows << 16) | pending,
                  value);
      ++reads;
    }
    return reads;
  }

  // Every replayed row on the bus in W_k + 1 with its own fields, and nothing else in between.
  void check_replay(const Commit& c) {
    std::vector<Request> seen;
    for (const auto& request : bench.requests) {
      if (request.cycle >= c.frame - 1 && request.cycle <= c.end) seen.push_back(request);
    }
    bench.check(seen.size() == c.rows.size(), "replayed rows of the commit at " +
                std::to_string(c.written), c.rows.size(), seen.size());
    for (size_t k = 0; k < c.rows.size() && k < seen.size(); ++k) {
      const auto& row = c.rows[k];
      const auto& request = seen[k];
      std::string what = "replayed row " + std::to_string(k);
      bench.check(request.cycle == c.row_cycles[k] + 1, what + " on the bus in W_k + 1",
                  c.row_cycles[k] + 1, request.cycle);
      bench.check(request.write && request.table == row.table && request.index == row.index,
                  what + " table and index", (row.table << 16) | row.index,
                  (request.table << 16) | request.index);
      std::array<uint32_t, 4> want = replay_data(row);
      bench.check(request.data == want, what + " data", want[1], request.data[1]);
      if (request.data != want) {
        std::printf("  table %u index %u want %08x %08x %08x %08x seen %08x %08x %08x %08x\n",
                    row.table, row.index, want[3], want[2], want[1], want[0], request.data[3],
                    request.data[2], request.data[1], request.data[0]);
      }
    }
  }

  // One pass start in every frame so far: in F, or in P for a frame whose apply replays rows.
  void check_pass_starts() {
    uint64_t frames = bench.cycle / kFrameCycles + 1;
    std::vector<uint64_t> expected;
    for (uint64_t f = 0; f < frames; ++f) {
      uint64_t start = f * kFrameCycles;
      expected.push_back(pass_after.count(start) ? pass_after[start] : start);
    }
    while (!expected.empty() && expected.back() >= bench.cycle) expected.pop_back();
    bench.check(bench.pass_starts == expected, "pass starts, one per frame",
                expected.empty() ? 0 : expected.back(),
                bench.pass_starts.empty() ? 0 : bench.pass_starts.back());
    if (bench.pass_starts != expected) {
      size_t n = std::max(expected.size(), bench.pass_starts.size());
      for (size_t i = 0; i < n; ++i) {
        std::printf("  pass %zu expected %lld seen %lld\n", i,
                    i < expected.size() ? (long long)expected[i] : -1LL,
                    i < bench.pass_starts.size() ? (long long)bench.pass_starts[i] : -1LL);
      }
    }
  }
};

// A replayed group scaling row carries K = floor(2^32 / (Up - Lo)) in bits 74:42, or zero
// there when Up <= Lo. Rows of the other tables go out as written.
std::array<uint32_t, 4> replay_data(const StagedRow& row) {
  std::array<uint32_t, 4> data = row.data;
  if (row.table != 7) return data;
  uint32_t lower = Bench::bits(data.data(), 0, 21);
  uint32_t upper = Bench::bits(data.data(), 21, 21);
  uint64_t reciprocal = upper > lower ? (uint64_t{1} << 32) / (upper - lower) : 0;
  Bench::set_bits(data.data(), 42, 22, (uint32_t)reciprocal);
  Bench::set_bits(data.data(), 64, 11, (uint32_t)(reciprocal >> 22));
  return data;
}

std::array<uint32_t, 4> row_data(uint32_t seed) {
  return {0x11110000u ^ seed * 0x9E3779B9u, 0x22220000u ^ seed * 0x85EBCA6Bu,
          0x33330000u ^ seed * 0xC2B2AE35u, 0x44440000u ^ seed * 0x27D4EB2Fu};
}

// A group scaling row with Lo and Up in bytes (Lo in 20:0, Up in 41:21).
std::array<uint32_t, 4> scaling_row(uint32_t lower, uint32_t upper) {
  uint64_t bits = (uint64_t)lower | ((uint64_t)upper << 21);
  return {(uint32_t)bits, (uint32_t)(bits >> 32), 0, 0};
}

void commit_tests(Bench& bench) {
  CommitBench cb(bench);
  bench.owner_init_done = true;
  // Owners answer as the design's do: a replayed row in W_k + 2, a policer row in W_k + 13.
  bench.owner_delay = 1;
  bench.policer_delay = 12;
  for (int i = 0; i < 20; ++i) bench.step();

  // Shadows change at once and the active copy waits
  {
    bench.check(cb.commit_status() == 0, "COMMIT_STATUS after reset", 0, 0);
    bench.check(bench.read(kCommit) == 0, "COMMIT reads as zero", 0, 0);
    cb.write_shadow(kUplink, 0);
    cb.write_shadow(kHandover, 30000);
    cb.write_shadow(kReserve, 1000);
    const uint32_t port_values[] = {3, 2000, 0x020508, 0x0206, 0x00400103, 5,
                                    33000, 7, 100, 0x33, 0x1234};
    const uint16_t offsets[] = {0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24, 0x28};
    for (int i = 0; i < 11; ++i) {
      uint16_t address = 0x1100 + offsets[i];
      bench.check(cb.write_shadow(address, port_values[i]) == 0, "shadow write", 0, 1);
    }
    cb.write_shadow(0x1224, 0x44);
    cb.write_shadow(0x1328, 0xABCD);
    cb.check_shadow("before any commit");

    // A staging write clears table_error, stays idle and puts nothing on the bus.
    bench.error_keys.insert((1ull << 16) | 9);
    bench.write(kData0, 5);
    bench.write(kIndex, 9);
    bench.write(kCmd, 0x101);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.error_keys.clear();
    bench.check((bench.read(kStatus) & 6) == 4, "table_error from an immediate VLAN write", 4,
                bench.read(kStatus) & 6);
    size_t requests = bench.requests.size();
    bench.check(cb.stage(7, 3, scaling_row(1000, 5000)) == 0, "staged group scaling write", 0, 2);
    uint64_t staged_at = bench.last_write_cycle;
    bench.check((bench.read(kStatus) & 6) == 0, "staging clears table_error and leaves busy low", 0,
                bench.read(kStatus) & 6);
    bench.check(bench.last_read_cycle < staged_at + 10, "reads are not held by the divide",
                staged_at + 10, bench.last_read_cycle);
    bench.write(kData0, 0);
    bench.check(bench.last_write_cycle == staged_at + 34,
                "next write accepted 34 cycles after a scaling row with Up > Lo", staged_at + 34,
                bench.last_write_cycle);
    bench.check(cb.stage(2, 100, row_data(1)) == 0, "staged policer write", 0, 2);
    bench.check(cb.stage(6, 513, row_data(2)) == 0, "staged profile write", 0, 2);
    bench.check(cb.stage(11, 200, row_data(3)) == 0, "staged terminal write", 0, 2);
    bench.check(cb.stage(7, 31, scaling_row(0, 0)) == 0, "staged group scaling write", 0, 2);
    staged_at = bench.last_write_cycle;
    bench.write(kData0, 0);
    bench.check(bench.last_write_cycle == staged_at + 2, "no hold after a row with Up = 0",
                staged_at + 2, bench.last_write_cycle);
    bench.check(cb.stage(2, 4095, row_data(4)) == 0, "staged policer write", 0, 2);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.check(bench.requests.size() == requests, "staging puts nothing on the bus", requests,
                bench.requests.size());
    bench.check(bench.read(kCmd) == 0x102, "TBL_CMD returns the last staged command", 0x102,
                bench.read(kCmd));
    bench.check(cb.commit_status() == (6u << 16), "COMMIT_STATUS counts staged rows", 6u << 16,
                cb.commit_status());

    // Read commands of staged tables are immediate.
    bench.rows[(6ull << 16) | 513] = {0xA, 0xB, 0xC, 0xD};
    bench.write(kIndex, 513);
    bench.check(bench.write(kCmd, 6) == 0, "profile read while rows are staged", 0, 2);
    uint64_t read_written = bench.last_write_cycle;
    for (int i = 0; i < 10; ++i) bench.step();
    bench.check(!bench.requests.empty() && bench.requests.back().cycle == read_written + 1 &&
                    !bench.requests.back().write,
                "profile read on the bus in W + 1", read_written + 1,
                bench.requests.empty() ? 0 : bench.requests.back().cycle);
    bench.check(bench.read(kData0) == 0xA, "read returns the active row", 0xA, bench.read(kData0));

    // COMMIT with bit 0 clear does nothing.
    bench.check(bench.write(kCommit, 0x2) == 0, "COMMIT with bit 0 clear", 0, 2);
    bench.check(cb.commit_status() == (6u << 16), "nothing armed", 6u << 16, cb.commit_status());

    // Nothing moves at the next frame start without a COMMIT.
    bench.run_until(kFrameCycles + 100);
    bench.check(cb.commit_status() == (6u << 16), "rows wait for a COMMIT", 6u << 16,
                cb.commit_status());
    cb.check_shadow("a frame later");
  }

  // COMMIT in F - 2 waits a frame, and everything but the four window registers is refused
  {
    bench.run_to_frame_cycle(kFrameCycles - 2);
    Commit c = cb.commit();
    bench.check(c.frame == c.written + 2 + kFrameCycles, "COMMIT in F - 2 applies a frame later",
                c.written + 2 + kFrameCycles, c.frame);
    bench.check(cb.commit_status() == ((6u << 16) | 1), "COMMIT_STATUS pending", (6u << 16) | 1,
                cb.commit_status());

    // Pending refusals
    size_t requests = bench.requests.size();
    uint32_t status_before = bench.read(kStatus);
    const uint16_t refused[] = {kUplink, kHandover, kReserve, 0x1000, 0x1104, 0x1208, 0x130C,
                                0x1010, 0x1114, 0x1218, 0x131C, 0x1020, 0x1124, 0x1228,
                                kData0, kData0 + 4, kData0 + 8, kData0 + 12, kIndex, kCommit};
    for (uint16_t address : refused) {
      bench.check(bench.write(address, 0x5) == 2,
                  "write while pending is SLVERR at " + std::to_string(address), 2, 0);
    }
    bench.check(bench.write(kCmd, 0x101) == 2, "immediate table command while pending", 2, 0);
    bench.check(bench.write(kCmd, 0x106) == 2, "staged table command while pending", 2, 0);
    bench.check(bench.write(kCmd, 0x006) == 2, "table read command while pending", 2, 0);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.check(bench.requests.size() == requests, "refused commands reach no owner", requests,
                bench.requests.size());
    bench.check(bench.read(kStatus) == status_before, "STATUS unchanged", status_before,
                bench.read(kStatus));
    bench.check(cb.commit_status() == ((6u << 16) | 1), "refusals stage nothing", (6u << 16) | 1,
                cb.commit_status());
    cb.check_shadow("refused writes");

    // The four exceptions act as usual.
    bench.check(bench.write(kIrqEnable, 0x00100001) == 0, "IRQ_ENABLE while pending", 0, 2);
    bench.check(bench.read(kIrqEnable) == 0x00100001, "IRQ_ENABLE written", 0x00100001,
                bench.read(kIrqEnable));
    bench.top.unit_csr_status = 1u << 8;  // red_drop, IRQ_STATUS bit 18
    bench.step();
    bench.top.unit_csr_status = 0;
    bench.check(bench.read(kIrqStatus) == (1u << 18), "event while pending", 1u << 18,
                bench.read(kIrqStatus));
    bench.check(bench.write(kIrqStatus, 1u << 18) == 0, "IRQ_STATUS while pending", 0, 2);
    bench.check(bench.read(kIrqStatus) == 0, "IRQ_STATUS cleared", 0, bench.read(kIrqStatus));
    bench.write(kIrqEnable, 0);
    bench.check(bench.write(kStatIndex, 12) == 0, "STAT_INDEX while pending", 0, 2);
    bench.check(bench.read(kStatIndex) == 12, "STAT_INDEX written", 12, bench.read(kStatIndex));
    int commands = bench.stat_commands;
    bench.stat_delay = 4;
    bench.check(bench.write(kStatCmd, 0) == 0, "STAT_CMD while pending", 0, 2);
    bench.check(bench.stat_commands == commands + 1, "counter command issued", commands + 1,
                bench.stat_commands);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.stat_delay = -1;

    // The frame start between W and F is a plain one.
    bench.run_until(c.frame - 4);
    bench.check(bench.requests.size() == requests, "no row before the apply", requests,
                bench.requests.size());

    // COMMIT_STATUS from F - 4 to past W_n, one read after another.
    bench.check(c.pass == c.frame + 16 && c.end == c.frame + 47,
                "four rows ahead of the pass and two policer rows beside it", c.frame + 47, c.end);
    int reads = cb.check_status_through(c);
    bench.check(reads > 20, "COMMIT_STATUS read through the replay", 20, reads);
    cb.check_replay(c);
    cb.check_shadow("after the apply");
  }

  // Staging just before a COMMIT in F - 3, and a write in P
  {
    bench.run_to_frame_cycle(kFrameCycles - 60);
    cb.write_shadow(kReserve, 555);
    cb.write_shadow(0x1310, 0x12340502);
    cb.stage(11, 3, row_data(5));
    for (int w = 0; w < 4; ++w) bench.write(kData0 + 4 * w, row_data(6)[w]);
    bench.write(kIndex, 7);
    bench.run_to_frame_cycle(kFrameCycles - 5);
    bench.check(bench.write(kCmd, 0x106) == 0, "profile staged in F - 5", 0, 2);
    cb.staged.push_back({6, 7, row_data(6)});
    bench.check(bench.cycle % kFrameCycles == kFrameCycles - 3, "next write in F - 3",
                kFrameCycles - 3, bench.cycle % kFrameCycles);
    Commit c = cb.commit();
    bench.check(c.frame == c.written + 3, "COMMIT in F - 3 applies at F", c.written + 3, c.frame);
    bench.run_until(c.pass);
    bench.check(bench.write(kReserve, 777) == 0, "write in P", 0, 2);
    bench.check(bench.last_write_cycle == c.pass, "that write acted in P", c.pass,
                bench.last_write_cycle);
    bench.shadow.value[kReserve] = 777;
    cb.check_replay(c);
  }

  // COMMIT in F - 1 and in F, with no rows: the pass stays at F
  {
    bench.run_to_frame_cycle(kFrameCycles - 20);
    cb.write_shadow(kUplink, 1);
    bench.run_to_frame_cycle(kFrameCycles - 1);
    Commit c = cb.commit();
    bench.check(c.frame == c.written + 1 + kFrameCycles, "COMMIT in F - 1 applies a frame later",
                c.written + 1 + kFrameCycles, c.frame);
    bench.run_until(c.frame + 10);
    cb.write_shadow(0x1000, 0);
    bench.run_to_frame_cycle(0);
    Commit d = cb.commit();
    bench.check(d.frame == d.written + kFrameCycles, "COMMIT in F applies at the next F",
                d.written + kFrameCycles, d.frame);
    bench.run_until(d.frame + 10);
    bench.check(cb.commit_status() == 0, "COMMIT_STATUS idle", 0, cb.commit_status());
  }

  // COMMIT while a table command is busy is refused and arms nothing
  {
    bench.owner_delay = 12;
    bench.write(kIndex, 1);
    bench.write(kCmd, 1);
    bench.check(bench.write(kCommit, 1) == 2, "COMMIT while table_busy", 2, 0);
    bench.check(cb.commit_status() == 0, "nothing armed", 0, cb.commit_status());
    bench.owner_delay = 1;
    for (int i = 0; i < 20; ++i) bench.step();
    cb.write_shadow(kHandover, 12345);
    cb.stage(2, 1, row_data(7));
    uint64_t next = (bench.cycle / kFrameCycles + 1) * kFrameCycles;
    size_t requests = bench.requests.size();
    bench.run_until(next + 200);
    bench.check(bench.requests.size() == requests, "no replay without an accepted COMMIT",
                requests, bench.requests.size());
    bench.check(cb.commit_status() == (1u << 16), "row still staged", 1u << 16,
                cb.commit_status());
  }

  // An owner error on a replayed row sets table_error and the replay goes on
  {
    bench.error_keys.insert((7ull << 16) | 9);
    bench.error_keys.insert((7ull << 16) | 10);
    cb.stage(7, 9, scaling_row(50, 10));
    cb.stage(6, 2, row_data(8));
    cb.stage(7, 10, scaling_row(70, 60));
    bench.run_to_frame_cycle(1000);
    Commit c = cb.commit();
    bench.run_until(c.end + 5);
    cb.check_replay(c);
    bench.check((bench.read(kStatus) & 6) == 4, "table_error after the refused last row", 4,
                bench.read(kStatus) & 6);
    bench.error_keys.clear();
  }

  // Full queue
  {
    for (int k = 0; k < kQueueRows; ++k) {
      uint32_t resp = cb.stage(7, k % 32, scaling_row(k, k + 1 + 1000 * (k % 3)));
      if (resp != 0) bench.check(false, "staging row " + std::to_string(k), 0, resp);
    }
    bench.check(cb.commit_status() == (256u << 16), "queue holds 256 rows", 256u << 16,
                cb.commit_status());
    bench.check(bench.write(kCmd, 0x102) == 2, "staging into a full queue", 2, 0);
    bench.check(bench.write(kCmd, 0x10B) == 2, "terminal row into a full queue", 2, 0);
    bench.check(bench.write(kCmd, 0x100 | kTableAggCfg) == 2, "aggregate row into a full queue",
                2, 0);
    bench.check(cb.commit_status() == (256u << 16), "still 256 rows", 256u << 16,
                cb.commit_status());
    bench.check(bench.write(kCmd, 0x001) == 0, "immediate command beside a full queue", 0, 2);
    for (int i = 0; i < 10; ++i) bench.step();
    bench.run_to_frame_cycle(kFrameCycles - 400);
    Commit c = cb.commit();
    bench.check(c.pass == c.frame + 1024, "256 group scaling rows take 1,024 cycles",
                c.frame + 1024, c.pass);
    bench.run_until(c.end + 5);
    cb.check_replay(c);
    bench.check(cb.commit_status() == 0, "queue empty after the apply", 0, cb.commit_status());
    uint64_t seen_pass = 0;
    for (uint64_t start : bench.pass_starts) {
      if (start >= c.frame && start < c.frame + kFrameCycles) seen_pass = start;
    }
    std::printf("apply of 256 group scaling rows: pass start %llu cycles after the frame start\n",
                (unsigned long long)(seen_pass - c.frame));
  }

  // Full queue of both kinds: the policer rows fill from the far end and run beside the pass,
  // and the commit stays pending until the last of them
  {
    for (int k = 0; k < kQueueRows; ++k) {
      uint32_t resp = (k % 2 == 0) ? cb.stage(2, 50 + k, row_data(100 + k))
                                   : cb.stage(k % 4 == 1 ? 6 : 11, k, row_data(100 + k));
      if (resp != 0) bench.check(false, "staging mixed row " + std::to_string(k), 0, resp);
    }
    bench.check(cb.commit_status() == (256u << 16), "mixed queue holds 256 rows", 256u << 16,
                cb.commit_status());
    bench.check(bench.write(kCmd, 0x106) == 2, "profile row into a full mixed queue", 2, 0);
    bench.run_to_frame_cycle(kFrameCycles - 100);
    Commit c = cb.commit();
    bench.check(c.pass == c.frame + 512 && c.end == c.frame - 1 + 512 + 16 * 128,
                "128 rows ahead of the pass and 128 policer rows beside it", c.frame + 512, c.pass);
    bench.run_until(c.pass);
    bench.check(bench.write(kReserve, 9) == 2, "write refused while policer rows replay", 2, 0);
    bench.run_until(c.end);
    bench.check(bench.write(kReserve, 10) == 2, "write refused in W_n", 2, 0);
    bench.check(bench.last_write_cycle == c.end, "that write acted in W_n", c.end,
                bench.last_write_cycle);
    bench.check(cb.write_shadow(kReserve, 11) == 0, "write accepted after W_n", 0, 2);
    cb.check_replay(c);
    bench.check(cb.commit_status() == 0, "mixed queue empty after the apply", 0,
                cb.commit_status());
  }

  // Policer rows alone leave the pass at F
  {
    for (int k = 0; k < 3; ++k) cb.stage(2, 7 + k, row_data(400 + k));
    bench.run_to_frame_cycle(kFrameCycles - 50);
    Commit c = cb.commit();
    bench.check(c.pass == c.frame, "policer rows alone: pass at F", c.frame, c.pass);
    bench.run_until(c.end + 5);
    cb.check_replay(c);
  }

  // Policer and aggregate rows replay together in staging order, after the rows the pass reads
  {
    cb.stage(kTableAggCfg, kAggregates - 1, row_data(500));
    cb.stage(2, 40, row_data(501));
    cb.stage(6, 20, row_data(502));
    cb.stage(kTableAggCfg, 0, row_data(503));
    cb.stage(11, 127, row_data(504));
    cb.stage(kTableAggCfg, 300, row_data(505));
    cb.stage(2, 41, row_data(506));
    cb.stage(kTableAggCfg, 301, row_data(507));
    bench.check(cb.commit_status() == (8u << 16), "eight mixed rows staged", 8u << 16,
                cb.commit_status());

    // A read of the aggregate config table is immediate and returns the active row.
    bench.rows[((uint64_t)kTableAggCfg << 16) | 300] = {0x300A, 0x300B, 0x300C, 0x300D};
    bench.write(kIndex, 300);
    size_t requests = bench.requests.size();
    bench.check(bench.write(kCmd, kTableAggCfg) == 0, "aggregate read while rows are staged", 0,
                2);
    uint64_t read_written = bench.last_write_cycle;
    for (int i = 0; i < 10; ++i) bench.step();
    bench.check(bench.requests.size() == requests + 1 &&
                    bench.requests.back().cycle == read_written + 1 &&
                    !bench.requests.back().write &&
                    bench.requests.back().table == kTableAggCfg,
                "aggregate read on the bus in W + 1", read_written + 1,
                bench.requests.empty() ? 0 : bench.requests.back().cycle);
    bench.check(bench.read(kData0) == 0x300A, "aggregate read returns the active row", 0x300A,
                bench.read(kData0));
    bench.write(kIndex, kAggregates);
    bench.check(bench.write(kCmd, 0x100 | kTableAggCfg) == 2, "aggregate row past the last", 2, 0);
    bench.check(cb.commit_status() == (8u << 16), "still eight rows", 8u << 16,
                cb.commit_status());

    bench.run_to_frame_cycle(kFrameCycles - 300);
    Commit c = cb.commit();
    bench.check(c.rows.size() == 8 && c.rows[2].table == kTableAggCfg && c.rows[3].table == 2,
                "model order: profile, terminal, then policer and aggregate rows as staged", 8,
                c.rows.size());
    bench.check(c.pass == c.frame + 8 && c.end == c.frame - 1 + 8 + 16 * 6,
                "two rows ahead of the pass and six policer and aggregate rows beside it",
                c.frame - 1 + 8 + 16 * 6, c.end);
    bench.check(bench.write(kIndex, 5) == 2, "TBL_INDEX while pending", 2, 0);
    bench.check(bench.write(kCmd, 0x100 | kTableAggCfg) == 2, "aggregate write while pending", 2,
                0);
    bench.check(bench.write(kCmd, kTableAggState) == 2, "aggregate state read while pending", 2, 0);
    int reads = cb.check_status_through(c);
    bench.check(reads > 20, "COMMIT_STATUS read through the mixed replay", 20, reads);
    cb.check_replay(c);
    bench.check(bench.write(kIndex, 5) == 0, "TBL_INDEX after W_n", 0, 2);
    bench.check(bench.write(kCmd, kTableAggState) == 0, "aggregate state read after W_n", 0, 2);
    for (int i = 0; i < 10; ++i) bench.step();
  }

  // Aggregate rows alone leave the pass at F, and every W_k of them is 3 mod 4
  {
    for (uint32_t k = 0; k < 4; ++k) cb.stage(kTableAggCfg, 128 * k + 5, row_data(600 + k));
    bench.run_to_frame_cycle(kFrameCycles - 80);
    Commit c = cb.commit();
    bench.check(c.pass == c.frame && c.end == c.frame - 1 + 64, "aggregate rows alone", c.frame,
                c.pass);
    bench.run_until(c.end + 5);
    cb.check_replay(c);
    for (uint64_t w : c.row_cycles) {
      bench.check(w % 4 == 3, "aggregate row W_k is 3 mod 4", 3, w % 4);
    }
  }

  cb.check_pass_starts();

  // Reset in the middle of a replay
  {
    for (int k = 0; k < 5; ++k) cb.stage(2, 10 + k, row_data(20 + k));
    cb.write_shadow(kReserve, 100);
    bench.run_to_frame_cycle(kFrameCycles - 300);
    Commit c = cb.commit();
    bench.run_until(c.row_cycles[2] + 5);
    size_t seen = 0;
    for (const auto& request : bench.requests) seen += request.cycle >= c.frame - 1 ? 1 : 0;
    bench.check(seen == 3, "three rows before the reset", 3, seen);
    bench.reset();
    cb.staged.clear();
    cb.frames_with_rows.clear();
    cb.pass_after.clear();
    bench.run_until(200);
    bench.check(bench.requests.empty(), "no row after the reset", 0, bench.requests.size());
    bench.check(cb.commit_status() == 0, "reset empties the queue", 0, cb.commit_status());
    cb.check_shadow("after reset");

    // The next commit replays only rows staged after the reset.
    cb.stage(11, 1, row_data(30));
    Commit d = cb.commit();
    bench.run_until(d.pass + 100);
    cb.check_replay(d);
    bench.check(bench.requests.size() == 1, "one row after the reset", 1, bench.requests.size());
    cb.check_pass_starts();
  }
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  bench.reset();
  std::string test = bench.context.commandArgsPlusMatch("test=");
  if (test == "+test=commit") {
    commit_tests(bench);
  } else {
    register_tests(bench);
  }
  std::printf("%d checks, %d failures\n", bench.checks, bench.failures);
  bench.top.final();
  return (bench.failures == 0 && bench.checks > 0) ? 0 : 1;
}
