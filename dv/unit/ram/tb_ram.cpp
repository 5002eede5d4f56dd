// Unit test of the packed register-file wrapper as synthesis maps it, narrow entries sharing macro rows.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <vector>
#include "Vask_ram_2p.h"
#include "verilated.h"

static uint32_t plus_arg(VerilatedContext& ctx, const char* name, uint32_t fallback) {
  const char* arg = ctx.commandArgsPlusMatch(name);
  if (!arg || !*arg) return fallback;
  return (uint32_t)std::strtoul(arg + std::strlen(name) + 1, nullptr, 10);
}

int main(int argc, char** argv) {
  VerilatedContext ctx;
  ctx.commandArgs(argc, argv);
  const uint32_t width = plus_arg(ctx, "width=", 0);
  const uint32_t depth = plus_arg(ctx, "depth=", 0);
  const uint32_t lanes = plus_arg(ctx, "lanes=", 0);
  const uint32_t seed = plus_arg(ctx, "seed=", 1);
  if (width == 0 || depth == 0 || lanes == 0) {
    printf("FAIL width, depth and lanes must be given\n");
    return 1;
  }
  const uint32_t mask = (width >= 32) ? 0xffffffffu : ((1u << width) - 1);

  Vask_ram_2p top{&ctx};
  std::mt19937_64 rng(seed);
  std::vector<uint32_t> model(depth, 0);
  std::vector<bool> written(depth, false);

  // CLEAR
  // Every entry is written once through the wrapper before reads start.
  top.clk = 0;
  top.ren = 0;
  top.wen = 0;
  top.eval();
  auto tick = [&]() {
    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();
  };
  for (uint32_t entry = 0; entry < depth; ++entry) {
    uint32_t value = (uint32_t)rng() & mask;
    top.wen = 1;
    top.waddr = entry;
    top.wdata = value;
    tick();
    model[entry] = value;
    written[entry] = true;
  }
  top.wen = 0;

  // RANDOM TRAFFIC
  // Reads and writes often fall in one macro row, in neighbouring lanes or on the same entry.
  uint64_t checks = 0, fails = 0, same_row = 0, same_entry = 0;
  bool expect = false;
  uint32_t expected = 0, expected_entry = 0;
  const uint64_t cycles = 200000;
  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    bool read = (rng() % 4) != 0;
    bool write = (rng() % 3) != 0;
    uint32_t raddr = (uint32_t)(rng() % depth);
    uint32_t waddr = (uint32_t)(rng() % depth);
    uint32_t pick = (uint32_t)(rng() % 8);
    if (pick == 0) {
      waddr = raddr;
    } else if (pick < 3) {
      uint32_t base = raddr - raddr % lanes;
      waddr = base + (uint32_t)(rng() % lanes);
      if (waddr >= depth) waddr = raddr;
    }
    uint32_t value = (uint32_t)rng() & mask;
    top.ren = read;
    top.raddr = raddr;
    top.wen = write;
    top.waddr = waddr;
    top.wdata = value;
    top.eval();
    tick();

    // A packed RAM reads zero in the cycle after no read.
    expect = true;
    expected = 0;
    expected_entry = raddr;
    if (read) {
      expected = model[raddr];
      if (write && waddr / lanes == raddr / lanes) ++same_row;
      if (write && waddr == raddr) ++same_entry;
    }
    if (write) model[waddr] = value;
    if (expect) {
      ++checks;
      if ((top.rdata & mask) != expected) {
        if (++fails < 20) {
          printf("FAIL cycle %llu entry %u expected %x seen %x\n", (unsigned long long)cycle,
                 expected_entry, expected, top.rdata & mask);
        }
      }
    }
  }

  printf("ram: %u x %u bits, %u lanes: %llu reads beside a write to the same row, %llu to the same entry\n",
         depth, width, lanes, (unsigned long long)same_row, (unsigned long long)same_entry);
  if (same_row < 1000 || same_entry < 1000) {
    printf("FAIL too few reads beside writes to the same row\n");
    ++fails;
  }
  printf("unit-ram: %llu checks, %llu failures\n", (unsigned long long)checks, (unsigned long long)fails);
  top.final();
  return fails == 0 ? 0 : 1;
}
