#pragma once

#include <cstdint>
#include <vector>

#include "frame.h"
#include "reg_map.h"
#include "row.h"

namespace ask {

struct Depth {
  uint64_t green = 0;
  uint64_t yellow = 0;
  uint64_t cells = 0;
};

// Color-aware admission with green and yellow byte depths per queue and group.
class AdmissionModel {
 public:
  explicit AdmissionModel(int num_cells);

  void reset();
  void set_queue_row(int queue, const Row& row) { queue_rows_[queue] = row; }
  void set_group_row(int group, const Row& row) { group_rows_[group] = row; }
  void set_reserve(uint32_t reserve) { reserve_ = reserve; }

  bool admit(Frame& frame);
  void release(const Frame& frame);

  const Depth& queue_depth(int queue) const { return queues_[queue]; }
  const Depth& group_depth(int group) const { return groups_[group]; }
  uint64_t cells() const { return cells_; }

  static uint32_t cells_for(uint32_t length) { return (length + 127) / 128; }

 private:
  int num_cells_;
  uint32_t reserve_ = 768;
  uint64_t cells_ = 0;
  std::vector<Depth> queues_;
  std::vector<Depth> groups_;
  std::vector<Row> queue_rows_;
  std::vector<Row> group_rows_;
};

}  // namespace ask
