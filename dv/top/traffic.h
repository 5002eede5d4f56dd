#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "stimulus.h"

namespace ask {

class Harness;

// Sends one frame on a port and returns its id.
uint64_t send_frame(Harness& harness, int port, FrameSpec spec, uint32_t idle_before = 0);

// Sends frames that end in chosen cycles, on framers that are idle when it is
// made. A frame placed earlier than the port's last word allows is not sent,
// and the test fails.
class FrameTimer {
 public:
  explicit FrameTimer(Harness& harness);

  uint64_t send_ending(int port, FrameSpec spec, uint64_t end_cycle);
  uint64_t next_free(int port) const;

 private:
  Harness& harness_;
  std::vector<uint64_t> next_free_;  // first cycle after the port's last queued word
};

// Runs until no commit is pending and the pass start of the last apply has passed.
void wait_applied(Harness& harness);

// Waits for the framers, the decision path and the uplink to go quiet.
bool drain(Harness& harness, uint64_t limit = 400000);

// Compares every drop counter, the frame-path interrupt bits and FREE_CELLS with the model.
void check_counters(Harness& harness);

// Reads a policer state row and compares it with the model's context.
void check_policer_state(Harness& harness, int policer);

std::string color_note(Harness& harness);
std::string rate_note(Harness& harness, uint64_t frames, uint64_t cycles);

}  // namespace ask
