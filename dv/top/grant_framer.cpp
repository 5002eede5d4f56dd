#include "grant_framer.h"

#include "harness.h"

namespace ask {

namespace {

// The burst receiver needs a few words to recognize the delimiter.
constexpr uint32_t kFoundDelay = 2;

}  // namespace

FramerWord queue_report_word(int terminal, int alloc, int frame_tag, uint32_t words) {
  FramerWord word;
  word.kind = 1;
  word.terminal = terminal;
  word.alloc = alloc;
  word.frame_tag = frame_tag & 3;
  word.data = words;
  return word;
}

DelimiterBehaviour shifted(int offset, uint64_t first, uint64_t last) {
  DelimiterBehaviour behaviour;
  behaviour.kind = DelimiterKind::Shifted;
  behaviour.offset = offset;
  behaviour.first = first;
  behaviour.last = last;
  return behaviour;
}

DelimiterBehaviour absent(uint64_t first, uint64_t last) {
  DelimiterBehaviour behaviour;
  behaviour.kind = DelimiterKind::Absent;
  behaviour.first = first;
  behaviour.last = last;
  return behaviour;
}

FramerWord delimiter_report_word(int terminal, int frame_tag, uint32_t word_position) {
  FramerWord word;
  word.kind = 2;
  word.terminal = terminal;
  word.frame_tag = frame_tag & 3;
  word.data = word_position & 0xFFFF;
  return word;
}

void GrantFramer::reset() {
  delimiters_on_ = true;
  behaviours_.clear();
  scheduled_.clear();
}

void GrantFramer::set_behaviour(int terminal, const DelimiterBehaviour& behaviour) {
  behaviours_.insert({terminal, behaviour});
}

void GrantFramer::schedule(uint64_t cycle, const FramerWord& word) {
  scheduled_.insert({cycle, word});
}

uint64_t GrantFramer::found_cycle(const PortMap& map, uint64_t frame_cycle, uint32_t word) {
  return frame_cycle + uint64_t(word + kFoundDelay) * map.config.step();
}

// BURSTS OF THE NEW FRAME
void GrantFramer::frame_started(const PortMap& map, uint64_t frame, uint64_t cycle) {
  if (!delimiters_on_ || !map.built || map.selection == Selection::Empty) return;
  for (const Burst& burst : map.bursts) {
    DelimiterBehaviour chosen;
    auto range = behaviours_.equal_range(burst.terminal);
    for (auto it = range.first; it != range.second; ++it) {
      if (frame >= it->second.first && frame <= it->second.last) chosen = it->second;
    }
    if (chosen.kind == DelimiterKind::Absent) continue;
    int offset = chosen.kind == DelimiterKind::Shifted ? chosen.offset : 0;
    int64_t word = int64_t(burst.delimiter) + offset;
    if (word < 0) continue;
    schedule(found_cycle(map, cycle, uint32_t(word)),
             delimiter_report_word(burst.terminal, int(frame & 3), uint32_t(word)));
  }
}

// Hands a word to the port one cycle ahead, so it is presented in its own cycle.
void GrantFramer::tick(uint64_t cycle) {
  while (!scheduled_.empty() && scheduled_.begin()->first <= cycle + 1) {
    harness_.framer(port_).send_side_word(scheduled_.begin()->second);
    scheduled_.erase(scheduled_.begin());
  }
}

}  // namespace ask
