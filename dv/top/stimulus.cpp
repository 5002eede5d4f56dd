#include "stimulus.h"

#include "harness.h"
#include "reg_map.h"

namespace ask {

namespace {

uint64_t frame_counter = 0;

void put16(std::vector<uint8_t>& bytes, uint32_t value) {
  bytes.push_back(uint8_t(value >> 8));
  bytes.push_back(uint8_t(value));
}

}  // namespace

uint64_t next_frame_id() { return ++frame_counter; }

FrameSpec tagged(int vid, uint32_t length, int terminal) {
  FrameSpec spec;
  spec.format = TagFormat::Dot1q;
  spec.vid = vid;
  spec.length = length;
  spec.terminal = terminal;
  return spec;
}

std::vector<uint8_t> build_frame(const FrameSpec& spec, std::mt19937& random) {
  std::vector<uint8_t> bytes;
  for (int i = 0; i < 12; i++) bytes.push_back(uint8_t(random()));
  uint32_t control = (uint32_t(spec.pcp) << 13) | (uint32_t(spec.dei) << 12) | uint32_t(spec.vid);
  switch (spec.format) {
    case TagFormat::Untagged:
      break;
    case TagFormat::Dot1q:
      put16(bytes, 0x8100);
      put16(bytes, control);
      break;
    case TagFormat::Dot1adStagCtag:
      put16(bytes, 0x88A8);
      put16(bytes, control);
      put16(bytes, 0x8100);
      put16(bytes, random() & 0xFFFF);
      break;
    case TagFormat::Dot1adStagOnly:
      put16(bytes, 0x88A8);
      put16(bytes, control);
      break;
  }
  put16(bytes, 0x0800);
  while (bytes.size() < spec.length) bytes.push_back(uint8_t(random()));
  bytes.resize(spec.length);
  if (spec.length >= kFrameIdOffset + 8) {
    for (int i = 0; i < 4; i++) bytes[kFrameIdOffset + i] = uint8_t(spec.id >> (24 - 8 * i));
  }
  return bytes;
}

FramerItem frame_item(const FrameSpec& spec, const std::vector<uint8_t>& bytes,
                      uint32_t idle_before) {
  FramerItem item;
  item.idle_before = idle_before;
  size_t words = (bytes.size() + 3) / 4;
  for (size_t w = 0; w < words; w++) {
    FramerWord word;
    word.sof = w == 0;
    word.eof = w + 1 == words;
    word.terminal = spec.terminal;
    word.alloc = spec.alloc;
    for (size_t i = 0; i < 4; i++) {
      size_t at = 4 * w + i;
      uint8_t byte = at < bytes.size() ? bytes[at] : 0;
      word.data |= uint32_t(byte) << (24 - 8 * i);
    }
    if (word.eof) {
      word.last_bytes = int(bytes.size() - 4 * (words - 1) - 1);
      word.fcs_error = spec.fcs_error;
    }
    item.words.push_back(word);
  }
  return item;
}

FramerItem stray_words(int count, std::mt19937& random) {
  FramerItem item;
  for (int i = 0; i < count; i++) {
    FramerWord word;
    word.data = random();
    word.eof = random() % 2;
    word.last_bytes = int(random() % 4);
    item.words.push_back(word);
  }
  return item;
}

// ROW BUILDERS
Row membership_row(int lo, int hi, int default_vid, int default_pcp) {
  Row row;
  row.set(0, 12, uint64_t(lo));
  row.set(48, 12, uint64_t(hi));
  for (int k = 1; k < 4; k++) {
    row.set(12 * k, 12, 1);
    row.set(48 + 12 * k, 12, 0);
  }
  row.set(96, 12, uint64_t(default_vid));
  row.set(108, 3, uint64_t(default_pcp));
  return row;
}

Row vlan_row(int policer, int queue, int group, int traffic_class, bool remark_dei,
             bool remark_pcp) {
  Row row;
  row.set(0, 12, uint64_t(policer));
  row.set(12, 8, uint64_t(queue));
  row.set(20, 5, uint64_t(group));
  row.set(25, 3, uint64_t(traffic_class));
  row.set(28, 1, remark_dei);
  row.set(29, 1, remark_pcp);
  row.set(30, 1, 1);
  return row;
}

Row policer_row(uint64_t cir, uint64_t pir, uint64_t cbs, uint64_t pbs, bool red_drop,
                bool color_aware, bool fill) {
  Row row;
  row.set(0, 35, cir);
  row.set(35, 35, pir);
  row.set(70, 24, cbs);
  row.set(94, 24, pbs);
  row.set(118, 1, red_drop);
  row.set(119, 1, color_aware);
  row.set(120, 1, fill);
  return row;
}

Row queue_admission_row(int green_alpha, int yellow_alpha, uint32_t green_thresh,
                        uint32_t yellow_thresh) {
  Row row;
  row.set(0, 4, uint64_t(green_alpha));
  row.set(4, 4, uint64_t(yellow_alpha));
  row.set(8, 21, green_thresh);
  row.set(29, 21, yellow_thresh);
  return row;
}

Row group_admission_row(uint32_t green_thresh, uint32_t yellow_thresh) {
  Row row;
  row.set(0, 21, green_thresh);
  row.set(21, 21, yellow_thresh);
  return row;
}

Row scaling_row(uint32_t lower, uint32_t upper) {
  Row row;
  row.set(0, 21, lower);
  row.set(21, 21, upper);
  return row;
}

uint32_t overhead_value(uint32_t guard, uint32_t preamble, uint32_t delimiter) {
  return guard | (preamble << 8) | (delimiter << 16);
}

Row scheduling_row(uint32_t quantum, int level) {
  Row row;
  row.set(0, 14, quantum);
  row.set(14, 3, uint64_t(level));
  return row;
}

void open_setup(Harness& harness, const OpenSetup& setup) {
  harness.wait_init_done();
  for (int p = 0; p < harness.sizes().num_ports; p++) {
    for (int t = 0; t < setup.terminals; t++) {
      harness.table_write(kTableMembership, uint32_t(kTerminalsPerPort * p + t),
                          membership_row(0, 4095, setup.vids.front(), t % 8));
    }
  }
  for (int q = 0; q < setup.queues; q++) {
    harness.table_write(kTableQueueAdmission, uint32_t(q),
                        queue_admission_row(15, 15, kThresholdMax, kThresholdMax));
    harness.table_write(kTableQueueScheduling, uint32_t(q), scheduling_row(setup.quantum, 0));
  }
  for (int g = 0; g < kNumGroups && g < setup.queues; g++) {
    harness.table_write(kTableGroupAdmission, uint32_t(g),
                        group_admission_row(kThresholdMax, kThresholdMax));
  }
  for (int i = 0; i < setup.policers; i++) {
    harness.table_write(kTablePolicerConfig, uint32_t(i),
                        policer_row(kRateUnlimited, kRateUnlimited, kBurstMax, kBurstMax, false,
                                    false, true));
  }
  for (size_t i = 0; i < setup.vids.size(); i++) {
    int queue = int(i) % setup.queues;
    harness.table_write(kTableVlan, uint32_t(setup.vids[i]),
                        vlan_row(int(i) % setup.policers, queue, queue % kNumGroups, int(i % 8),
                                 setup.remark_dei, setup.remark_pcp));
  }
}

}  // namespace ask
