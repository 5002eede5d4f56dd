#include "framer.h"

namespace ask {

void FramerPort::reset() {
  items_.clear();
  side_words_.clear();
  position_ = 0;
  started_ = false;
  slot_cycle_ = 0;
  item_cycle_ = 0;
}

bool FramerPort::next_word(uint64_t cycle, FramerWord* word) {
  uint64_t step = rate_low_ ? 4 : 1;
  if (cycle < slot_cycle_) return false;

  if (!started_ && !items_.empty()) {
    item_cycle_ = cycle + items_.front().idle_before;
    started_ = true;
  }
  bool item_ready = !items_.empty() && cycle >= item_cycle_;

  if (!side_words_.empty()) {
    *word = side_words_.front();
    side_words_.pop_front();
    slot_cycle_ = cycle + step;
    return true;
  }
  if (!item_ready) return false;

  FramerItem& item = items_.front();
  *word = item.words[position_++];
  slot_cycle_ = cycle + step + item.spacing;
  if (position_ == item.words.size()) {
    items_.pop_front();
    position_ = 0;
    started_ = false;
  }
  return true;
}

}  // namespace ask
