#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <random>

#include "register_model.h"

class Vask_top;

namespace ask {

class Harness;

struct AxiWrite {
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t strobes = 0xF;
  uint32_t address_delay = 0;  // cycles from start to awvalid
  uint32_t data_delay = 0;     // cycles from start to wvalid
  bool check = true;           // compare the response with the model

  uint64_t start_cycle = 0;
  bool started = false;
  bool address_done = false;
  bool data_done = false;
  uint64_t write_cycle = 0;  // W
  bool response_seen = false;
  bool done = false;
  uint32_t response = 0;
  Response expected = Response::Okay;
};

struct AxiRead {
  uint32_t address = 0;
  bool check = true;

  bool started = false;
  uint64_t read_cycle = 0;  // AR handshake
  bool accepted = false;
  bool response_seen = false;
  bool done = false;
  uint32_t data = 0;
  uint32_t response = 0;
  ExpectedRead expected;
};

// AXI4-Lite master on all five channels. Writes and reads run independently.
class AxiLiteMaster {
 public:
  AxiLiteMaster(Harness& harness, uint32_t seed) : harness_(harness), random_(seed) {}

  void reset();
  void set_random_ready(bool random) { random_ready_ = random; }

  std::shared_ptr<AxiWrite> post_write(uint32_t address, uint32_t data, uint32_t strobes = 0xF);
  std::shared_ptr<AxiRead> post_read(uint32_t address);
  void post(const std::shared_ptr<AxiWrite>& write) { writes_.push_back(write); }

  bool idle() const;

  void drive(Vask_top* top, uint64_t cycle);
  void sample(Vask_top* top, uint64_t cycle);

 private:
  Harness& harness_;
  std::mt19937 random_;
  bool random_ready_ = false;

  std::deque<std::shared_ptr<AxiWrite>> writes_;
  std::deque<std::shared_ptr<AxiWrite>> write_responses_;
  std::deque<std::shared_ptr<AxiRead>> reads_;
  std::deque<std::shared_ptr<AxiRead>> read_responses_;

  bool bready_ = true;
  bool rready_ = true;
  bool awvalid_ = false;
  bool wvalid_ = false;
  bool arvalid_ = false;
  bool bvalid_before_ = false;
  bool rvalid_before_ = false;
};

}  // namespace ask
