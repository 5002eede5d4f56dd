#pragma once

#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

#include "frame.h"

namespace ask {

// One item is a run of framer words, sent after a number of idle cycles.
struct FramerItem {
  std::vector<FramerWord> words;
  uint32_t idle_before = 0;
  uint32_t spacing = 0;  // extra idle cycles between words
};

// Framer of one port. It cannot be held off, so every queued word goes out on time.
class FramerPort {
 public:
  FramerPort() = default;

  void reset();
  void set_rate_low(bool low) { rate_low_ = low; }
  bool rate_low() const { return rate_low_; }

  void send(const FramerItem& item) { items_.push_back(item); }
  // Reports and delimiter words go out in the next free word slot, between frame words.
  void send_side_word(const FramerWord& word) { side_words_.push_back(word); }

  bool busy() const { return !items_.empty() || !side_words_.empty(); }

  // Chooses the word of this cycle. Returns false when the port is idle.
  bool next_word(uint64_t cycle, FramerWord* word);

 private:
  bool rate_low_ = false;
  std::deque<FramerItem> items_;
  std::deque<FramerWord> side_words_;
  size_t position_ = 0;
  bool started_ = false;
  uint64_t slot_cycle_ = 0;
  uint64_t item_cycle_ = 0;
};

}  // namespace ask
