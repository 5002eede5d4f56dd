#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "frame.h"
#include "grant_model.h"

namespace ask {

class Harness;

FramerWord queue_report_word(int terminal, int alloc, int frame_tag, uint32_t words);
FramerWord delimiter_report_word(int terminal, int frame_tag, uint32_t word);

enum class DelimiterKind { Found, Shifted, Absent };

// Where a terminal's burst delimiter is found, for frames first to last.
struct DelimiterBehaviour {
  DelimiterKind kind = DelimiterKind::Found;
  int offset = 0;  // words from the expected delimiter word
  uint64_t first = 0;
  uint64_t last = ~uint64_t(0);
};

DelimiterBehaviour shifted(int offset, uint64_t first = 0, uint64_t last = ~uint64_t(0));
DelimiterBehaviour absent(uint64_t first, uint64_t last);

// Report side of one port's framer: the delimiter found for each burst of
// the current map, and reports that a test places on given cycles.
class GrantFramer {
 public:
  GrantFramer(Harness& harness, int port) : harness_(harness), port_(port) {}

  void reset();
  void set_reports(bool on) { delimiters_on_ = on; }
  void set_behaviour(int terminal, const DelimiterBehaviour& behaviour);
  void clear_behaviours() { behaviours_.clear(); }

  // The word goes out in the cycle given, or in the next free slot after it.
  void schedule(uint64_t cycle, const FramerWord& word);
  void frame_started(const PortMap& map, uint64_t frame, uint64_t cycle);
  void tick(uint64_t cycle);

  // Cycle in which a delimiter found at this word is presented.
  static uint64_t found_cycle(const PortMap& map, uint64_t frame_cycle, uint32_t word);

 private:
  Harness& harness_;
  int port_;
  bool delimiters_on_ = true;
  std::multimap<int, DelimiterBehaviour> behaviours_;
  std::multimap<uint64_t, FramerWord> scheduled_;
};

}  // namespace ask
