#pragma once

#include <cstdint>
#include <map>
#include <random>
#include <vector>

#include "frame_model.h"

class Vask_top;

namespace ask {

class Harness;

enum class ReadyMode { Always, LineRate, Random, Stalled };

// A first beat with the cycle from which the pacer allowed it.
struct PacedStart {
  uint64_t cycle = 0;
  uint64_t allowed_cycle = 0;  // first cycle after the last frame with credit not negative
  uint64_t select_cycle = 0;
  uint32_t length = 0;
};

// MAC on the uplink: applies backpressure and checks every frame that leaves.
class UplinkMac {
 public:
  UplinkMac(Harness& harness, uint32_t seed) : harness_(harness), random_(seed) {}

  void reset();
  void set_mode(ReadyMode mode) { mode_ = mode; }
  void set_rate_25g(bool fast) { rate_25g_ = fast; }
  void set_ready_percent(int percent) { ready_percent_ = percent; }

  void drive(Vask_top* top, uint64_t cycle);
  void sample(Vask_top* top, uint64_t cycle);

  uint64_t frames_out() const { return frames_out_; }
  uint64_t bytes_out() const { return bytes_out_; }
  uint64_t last_beat_cycle() const { return last_beat_cycle_; }
  void clear_spacing() { starts_ = 0; }
  // Mean cycles between first beats, from the first frame to the last.
  double start_spacing() const {
    return starts_ < 2 ? 0.0 : double(last_start_ - first_start_) / double(starts_ - 1);
  }
  bool in_frame() const { return in_frame_; }
  uint64_t first_beat_cycle() const { return first_cycle_; }
  const Frame* current_frame() const { return expected_; }  // null when the model cannot name it
  uint64_t gap_cycles() const { return gap_cycles_; }
  uint64_t frames_with_gaps() const { return frames_with_gaps_; }
  // Every first beat of a frame the model names, while recording is on.
  void record_starts(bool record) { record_starts_ = record; }
  const std::vector<PacedStart>& paced_starts() const { return paced_starts_; }
  void clear_starts() { paced_starts_.clear(); }

 private:
  void finish_frame(uint64_t cycle);

  Harness& harness_;
  std::mt19937 random_;
  ReadyMode mode_ = ReadyMode::Always;
  bool rate_25g_ = true;
  int ready_percent_ = 70;
  bool tready_ = true;
  int64_t line_credit_ = 0;  // bytes, 16 fractional bits

  bool in_frame_ = false;
  Frame* expected_ = nullptr;
  std::vector<uint8_t> bytes_;
  uint64_t first_cycle_ = 0;
  bool held_ = false;
  uint32_t held_data_[4] = {0, 0, 0, 0};
  uint32_t held_keep_ = 0;
  bool held_last_ = false;

  int64_t pacer_credit_ = 0;  // bytes, 16 fractional bits
  bool allowed_ = false;
  uint64_t allowed_cycle_ = 0;
  bool record_starts_ = false;
  std::vector<PacedStart> paced_starts_;

  uint64_t frames_out_ = 0;
  uint64_t bytes_out_ = 0;
  uint64_t last_beat_cycle_ = 0;
  uint64_t first_start_ = 0;
  uint64_t last_start_ = 0;
  uint64_t starts_ = 0;
  std::map<int, uint64_t> last_admit_by_queue_;

  // GAP MONITOR
  bool gap_in_frame_ = false;
  uint64_t gap_cycles_ = 0;
  uint64_t frames_with_gaps_ = 0;
};

}  // namespace ask
