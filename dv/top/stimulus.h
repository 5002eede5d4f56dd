#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "frame.h"
#include "framer.h"
#include "row.h"

namespace ask {

class Harness;

struct FrameSpec {
  int terminal = 0;
  int alloc = 0;
  TagFormat format = TagFormat::Dot1q;
  int vid = 1;
  int pcp = 0;
  bool dei = false;
  uint32_t length = 64;
  bool fcs_error = false;
  uint64_t id = 0;
};

std::vector<uint8_t> build_frame(const FrameSpec& spec, std::mt19937& random);
FramerItem frame_item(const FrameSpec& spec, const std::vector<uint8_t>& bytes,
                      uint32_t idle_before = 0);
FramerItem stray_words(int count, std::mt19937& random);
FrameSpec tagged(int vid, uint32_t length, int terminal = 0);  // 802.1Q, PCP 0

// ROW BUILDERS
Row membership_row(int lo, int hi, int default_vid, int default_pcp);
Row vlan_row(int policer, int queue, int group, int traffic_class, bool remark_dei,
             bool remark_pcp);
Row policer_row(uint64_t cir, uint64_t pir, uint64_t cbs, uint64_t pbs, bool red_drop,
                bool color_aware, bool fill);
Row queue_admission_row(int green_alpha, int yellow_alpha, uint32_t green_thresh,
                        uint32_t yellow_thresh);
Row group_admission_row(uint32_t green_thresh, uint32_t yellow_thresh);
Row scaling_row(uint32_t lower, uint32_t upper);
uint32_t overhead_value(uint32_t guard, uint32_t preamble, uint32_t delimiter);
Row scheduling_row(uint32_t quantum, int level);

constexpr uint32_t kThresholdMax = (1u << 21) - 1;
constexpr uint64_t kRateUnlimited = (uint64_t(1) << 35) - 1;
constexpr uint64_t kBurstMax = (uint64_t(1) << 24) - 1;

// Opens every terminal to every VID, gives every queue and group the whole
// buffer and one level, and makes the listed VIDs valid on green policers.
// The policer rows are only staged, so traffic must wait for a commit.
struct OpenSetup {
  std::vector<int> vids = {1};
  int policers = 1;        // VID i uses policer i % policers
  int queues = 1;          // and queue i % queues
  bool remark_dei = false;
  bool remark_pcp = false;
  int terminals = 4;       // membership rows written per port
  uint32_t quantum = 9600;
};

void open_setup(Harness& harness, const OpenSetup& setup);
uint64_t next_frame_id();

}  // namespace ask
