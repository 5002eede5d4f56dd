// Unit test of the register block: register access, write channel ordering, errors and table commands.
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <string>

#include "Vask_csr.h"
#include "verilated.h"

namespace {

constexpr uint32_t kId = 0x41534B31u;
constexpr uint16_t kStatus = 0x0004, kIrqStatus = 0x0014, kIrqEnable = 0x0018, kUplink = 0x001C;
constexpr uint16_t kHandover = 0x0020, kReserve = 0x0024, kData0 = 0x0040, kIndex = 0x0050;
constexpr uint16_t kCmd = 0x0054;
constexpr int kOwners = 8;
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
      if (!req_write()) {
        auto& row = rows[key];
        for (int w = 0; w < 4; ++w) set_bits(rsp, owner * kRspBits + w * 32, 32, row[w]);
      } else {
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
    top.clk = 0;
    top.eval();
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

  // Writes, byte strobes and read-back
  bench.check(bench.write(kIrqEnable, 0xA5A5A5A5) == 0, "IRQ_ENABLE write OKAY", 0, 0);
  bench.check(bench.read(kIrqEnable) == 0x0005A5A5, "IRQ_ENABLE keeps bits 19:0", 0x0005A5A5,
              bench.read(kIrqEnable));
  bench.write(kIrqEnable, 0x00FF0000, 0x4);
  bench.check(bench.read(kIrqEnable) == 0x000FA5A5, "byte strobe", 0x000FA5A5, bench.read(kIrqEnable));
  bench.check(bench.write(kReserve, 0xFFFF1FFF) == 0, "RESERVE_CELLS ignores bits above 12", 0, 0);
  bench.check(bench.read(kReserve) == 0x1FFF, "RESERVE_CELLS field", 0x1FFF, bench.read(kReserve));
  bench.write(kReserve, 768);
  bench.write(0x1310, 0x00200105);
  bench.check(bench.read(0x1310) == 0x00200105, "port 3 QUIET", 0x00200105, bench.read(0x1310));

  // Errors
  bench.check(bench.write(0x0000, 1) == 2, "write to ID is SLVERR", 2, 0);
  bench.check(bench.write(0x0100, 1) == 2, "unmapped write is SLVERR", 2, 0);
  bench.read(0x0100, &resp);
  bench.check(resp == 2, "unmapped read is SLVERR", 2, resp);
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

  std::printf("%d checks, %d failures\n", bench.checks, bench.failures);
  bench.top.final();
  return (bench.failures == 0 && bench.checks > 0) ? 0 : 1;
}
