#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "stimulus.h"

namespace ask {

class Harness;

// Sends one frame on a port and returns its id.
uint64_t send_frame(Harness& harness, int port, FrameSpec spec, uint32_t idle_before = 0);

// Waits for the framers, the decision path and the uplink to go quiet.
bool drain(Harness& harness, uint64_t limit = 400000);

// Compares every drop counter, the frame-path interrupt bits and FREE_CELLS with the model.
void check_counters(Harness& harness);

// Reads a policer state row and compares it with the model's context.
void check_policer_state(Harness& harness, int policer);

std::string color_note(Harness& harness);
std::string rate_note(Harness& harness, uint64_t frames, uint64_t cycles);

}  // namespace ask
