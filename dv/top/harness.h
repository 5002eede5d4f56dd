#pragma once

#include <cstdarg>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "axil.h"
#include "frame_model.h"
#include "framer.h"
#include "register_model.h"
#include "uplink.h"

class Vask_top;
class VerilatedContext;

namespace ask {

// Clock, reset and the agents around one ask_top.
class Harness {
 public:
  Harness(int argc, char** argv, const Sizes& sizes, uint32_t seed);
  ~Harness();

  // CYCLES
  void reset(uint32_t low_cycles = 8);
  void assert_reset_now();
  void step();
  void run(uint64_t cycles);
  bool wait_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  uint64_t cycle() const { return cycle_; }
  uint64_t last_end_cycle() const { return last_end_cycle_; }
  int last_end_port() const { return last_end_port_; }
  void set_watchdog(uint64_t cycles) { watchdog_ = cycles; }
  // Called in every cycle out of reset, after the agents have sampled.
  void add_monitor(std::function<void(uint64_t)> monitor) { monitors_.push_back(std::move(monitor)); }
  void set_grant_ready(uint64_t ports) { grant_ready_ = ports; }  // from the next cycle

  // AGENTS
  const Sizes& sizes() const { return sizes_; }
  FrameModel& model() { return model_; }
  RegisterModel& registers() { return registers_; }
  FramerPort& framer(int port) { return *framers_[port]; }
  AxiLiteMaster& axil() { return axil_; }
  UplinkMac& uplink() { return uplink_; }
  Vask_top* top() { return top_; }
  std::mt19937& random() { return random_; }

  // REGISTER ACCESS
  uint32_t write(uint32_t address, uint32_t data, uint32_t strobes = 0xF);
  uint32_t read(uint32_t address, uint32_t* response = nullptr);
  // Accesses whose W or AR handshake falls in a chosen cycle, checked to have done so.
  uint32_t write_at(uint64_t cycle, uint32_t address, uint32_t data);
  uint32_t read_at(uint64_t cycle, uint32_t address, uint32_t* response = nullptr);
  bool wait_table_idle(uint64_t limit = 10000);
  bool wait_init_done();
  // A row of a staged table only joins the queue, so nothing waits for table_busy.
  uint32_t table_write(int table, uint32_t index, const Row& row);
  Row table_read(int table, uint32_t index, uint32_t* response = nullptr);
  void note_table_command(uint64_t cycle) { last_table_command_ = cycle; }
  uint64_t last_table_command_cycle() const { return last_table_command_; }
  bool uplink_25g() const { return registers_.value(kRegUplink) & 1; }

  // COMMIT
  uint32_t commit();
  void commit_and_wait();
  uint64_t last_apply_frame_start() const { return last_apply_frame_start_; }
  uint64_t last_apply_pass_start() const { return last_apply_pass_start_; }
  // Checks COMMIT_STATUS pending in P - 1 and a TBL_INDEX write taken in P.
  void check_pass_edge(uint64_t pending_end);

  // CHECKS
  void fail(uint64_t cycle, const char* format, ...);
  void check(bool condition, const char* format, ...);
  void count_check() { checks_++; }
  uint64_t failures() const { return failures_; }
  bool traffic_idle() const;
  bool top_valid() const;
  int finish(const std::string& test, const std::string& note);

 private:
  void design_errors();

  Sizes sizes_;
  VerilatedContext* context_;
  Vask_top* top_;
  std::mt19937 random_;
  FrameModel model_;
  RegisterModel registers_;
  std::vector<std::unique_ptr<FramerPort>> framers_;
  AxiLiteMaster axil_;
  UplinkMac uplink_;
  std::vector<std::function<void(uint64_t)>> monitors_;
  uint64_t grant_ready_ = ~uint64_t(0);

  uint64_t cycle_ = 0;
  uint64_t total_cycles_ = 0;
  uint64_t watchdog_ = 1500000;
  uint64_t last_end_cycle_ = 0;
  int last_end_port_ = 0;
  uint64_t checks_ = 0;
  uint64_t failures_ = 0;
  uint64_t last_table_command_ = 0;
  uint64_t last_apply_frame_start_ = 0;
  uint64_t last_apply_pass_start_ = 0;
  bool in_reset_ = false;
  bool hung_ = false;
};

}  // namespace ask
