#pragma once

#include <cstdint>
#include <memory>

#include "harness.h"
#include "stats_model.h"

namespace ask {

// Accesses to STAT_INDEX, STAT_CMD and STAT_DATA0 to STAT_DATA11 bypass the register model,
// which does not follow the counters.
class StatAccess {
 public:
  explicit StatAccess(Harness& harness) : harness_(harness) {}

  uint32_t read(uint32_t address) {
    auto read = harness_.axil().post_read(address);
    read->check = false;
    harness_.wait_until([&] { return read->done; }, 2000, "a statistics read");
    harness_.check(read->response == 0, "read 0x%04x: SLVERR", address);
    last_read_cycle_ = read->read_cycle;
    return read->data;
  }

  uint32_t write(uint32_t address, uint32_t data, bool expect_okay = true) {
    auto write = post(address, data);
    harness_.wait_until([&] { return write->done; }, 2000, "a statistics write");
    harness_.check((write->response == 0) == expect_okay,
                   "write 0x%04x data 0x%x: expected %s, seen bresp %u", address, data,
                   expect_okay ? "OKAY" : "SLVERR", write->response);
    return write->response;
  }

  // Registers past the row's counters must read zero.
  StatRow data(int counters) {
    StatRow row;
    for (int i = 0; i < counters; i++) {
      uint64_t low = read(kRegStatData0 + 8 * uint32_t(i));
      uint64_t high = read(kRegStatData0 + 8 * uint32_t(i) + 4);
      row.value[i] = low | (high << 32);
    }
    for (int i = 2 * counters; i < kStatDataRegisters; i++) {
      uint32_t unused = read(kRegStatData0 + 4 * uint32_t(i));
      harness_.check(unused == 0, "STAT_DATA%d of a %d-counter snapshot reads 0x%x", i, counters,
                     unused);
    }
    return row;
  }

 protected:
  std::shared_ptr<AxiWrite> post(uint32_t address, uint32_t data) {
    auto write = std::make_shared<AxiWrite>();
    write->address = address;
    write->data = data;
    write->check = false;
    harness_.axil().post(write);
    return write;
  }

  // stat_busy must read clear from W + done on.
  void wait_idle(uint64_t write_cycle, uint64_t done) {
    for (int i = 0; i < 400; i++) {
      bool busy = read(kRegStatus) & kStatusStatBusy;
      if (busy && last_read_cycle_ >= write_cycle + done) {
        harness_.fail(last_read_cycle_, "stat_busy still set %llu cycles after the command in "
                      "cycle %llu, expected clear from W + %llu",
                      (unsigned long long)(last_read_cycle_ - write_cycle),
                      (unsigned long long)write_cycle, (unsigned long long)done);
      }
      if (!busy) return;
    }
    harness_.fail(harness_.cycle(), "stat_busy never fell after the command in cycle %llu",
                  (unsigned long long)write_cycle);
  }

  Harness& harness_;
  uint64_t last_read_cycle_ = 0;
};

}  // namespace ask
