#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "frame.h"
#include "reg_map.h"
#include "row.h"

namespace ask {

// Strict priority over deficit round robin, one selection at a time.
class SchedulerModel {
 public:
  SchedulerModel();

  void reset();
  void set_queue_row(int queue, const Row& row) { rows_[queue] = row; }

  void join(Frame* frame);
  bool backlogged() const;
  Frame* select();

 private:
  struct QueueState {
    std::deque<Frame*> frames;
    bool listed = false;
    int64_t deficit = 0;
    int64_t quantum = 0;
    int level = 0;
  };

  std::vector<QueueState> queues_;
  std::vector<Row> rows_;
  std::deque<int> levels_[8];
};

}  // namespace ask
