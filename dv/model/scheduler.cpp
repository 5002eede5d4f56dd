#include "scheduler.h"

namespace ask {

SchedulerModel::SchedulerModel() : queues_(kNumQueues), rows_(kNumQueues) {}

void SchedulerModel::reset() {
  for (QueueState& queue : queues_) queue = QueueState();
  for (Row& row : rows_) row = Row();
  for (auto& level : levels_) level.clear();
}

void SchedulerModel::join(Frame* frame) {
  QueueState& queue = queues_[frame->queue];
  if (!queue.listed) {
    queue.listed = true;
    queue.quantum = int64_t(rows_[frame->queue].get(0, 14));
    queue.level = int(rows_[frame->queue].get(14, 3));
    queue.deficit = queue.quantum;
    levels_[queue.level].push_back(frame->queue);
  }
  queue.frames.push_back(frame);
}

bool SchedulerModel::backlogged() const {
  for (const auto& level : levels_) {
    if (!level.empty()) return true;
  }
  return false;
}

Frame* SchedulerModel::select() {
  for (int level = 7; level >= 0; level--) {
    std::deque<int>& list = levels_[level];
    if (list.empty()) continue;

    int index = list.front();
    QueueState& queue = queues_[index];
    Frame* frame = queue.frames.front();
    queue.frames.pop_front();
    queue.deficit -= int64_t(frame->length);
    if (queue.frames.empty()) {
      list.pop_front();
      queue.listed = false;
      queue.deficit = 0;
    } else if (queue.deficit <= 0) {
      list.pop_front();
      list.push_back(index);
      queue.deficit += queue.quantum;
    }
    return frame;
  }
  return nullptr;
}

}  // namespace ask
