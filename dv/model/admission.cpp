#include "admission.h"

namespace ask {

AdmissionModel::AdmissionModel(int num_cells)
    : num_cells_(num_cells),
      queues_(kNumQueues),
      groups_(kNumGroups),
      queue_rows_(kNumQueues),
      group_rows_(kNumGroups) {}

void AdmissionModel::reset() {
  for (Depth& depth : queues_) depth = Depth();
  for (Depth& depth : groups_) depth = Depth();
  for (Row& row : queue_rows_) row = Row();
  for (Row& row : group_rows_) row = Row();
  cells_ = 0;
  reserve_ = 768;
}

bool AdmissionModel::admit(Frame& frame) {
  const Row& queue_row = queue_rows_[frame.queue];
  const Row& group_row = group_rows_[frame.group];
  Depth& queue = queues_[frame.queue];
  Depth& group = groups_[frame.group];
  uint64_t length = frame.length;
  uint64_t cells = cells_for(frame.length);
  bool yellow = frame.color != Color::Green;

  int64_t limit_cells = int64_t(num_cells_) - int64_t(reserve_);
  int64_t spare = limit_cells - int64_t(cells_);
  uint64_t free_bytes = spare > 0 ? 128 * uint64_t(spare) : 0;
  uint64_t queue_total = queue.green + queue.yellow;
  uint64_t group_total = group.green + group.yellow;
  uint64_t alpha = yellow ? queue_row.get(4, 4) : queue_row.get(0, 4);
  uint64_t dynamic_limit = (free_bytes << alpha) / 16;

  bool pass = int64_t(cells_ + cells) <= limit_cells;
  pass = pass && queue_total + length <= queue_row.get(8, 21);
  pass = pass && group_total + length <= group_row.get(0, 21);
  pass = pass && queue_total + length <= dynamic_limit;
  if (yellow) {
    pass = pass && queue.yellow + length <= queue_row.get(29, 21);
    pass = pass && group.yellow + length <= group_row.get(21, 21);
  }
  if (!pass) return false;

  uint64_t& queue_color = yellow ? queue.yellow : queue.green;
  uint64_t& group_color = yellow ? group.yellow : group.green;
  queue_color += length;
  group_color += length;
  queue.cells += cells;
  cells_ += cells;
  frame.cells = uint32_t(cells);
  return true;
}

void AdmissionModel::release(const Frame& frame) {
  bool yellow = frame.color != Color::Green;
  Depth& queue = queues_[frame.queue];
  Depth& group = groups_[frame.group];
  (yellow ? queue.yellow : queue.green) -= frame.length;
  (yellow ? group.yellow : group.green) -= frame.length;
  queue.cells -= frame.cells;
  cells_ -= frame.cells;
}

}  // namespace ask
