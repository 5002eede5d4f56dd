#pragma once

#include <cstdint>
#include <vector>

namespace ask {

enum class TagFormat { Untagged, Dot1q, Dot1adStagCtag, Dot1adStagOnly };

enum class Verdict {
  Pending,
  Malformed,
  Runt,
  Oversize,
  FcsError,
  Truncated,
  NotMember,
  VlanInvalid,
  RedDrop,
  AdmitDrop,
  Admitted
};

enum class Color { Green, Yellow, Red };

// One word on a framer port, as presented to the block.
struct FramerWord {
  int kind = 0;
  bool sof = false;
  bool eof = false;
  int last_bytes = 3;
  bool fcs_error = false;
  int terminal = 0;
  int alloc = 0;
  int frame_tag = 0;
  uint32_t data = 0;
};

struct ParsedTag {
  TagFormat format = TagFormat::Untagged;
  int pcp = 0;
  bool dei = false;
  int vid = 0;
};

// A frame as the model follows it from its end word to the uplink.
struct Frame {
  uint64_t id = 0;
  int port = 0;
  int terminal = 0;
  int alloc = 0;
  std::vector<uint8_t> bytes;  // whole frame with its FCS
  uint32_t length = 0;
  bool fcs_error = false;
  ParsedTag tag;
  int vid = 0;  // after the terminal default
  int pcp = 0;
  uint64_t end_cycle = 0;    // E
  uint64_t slot_cycle = 0;   // S
  uint64_t police_cycle = 0; // I
  uint64_t admit_cycle = 0;  // A
  uint64_t select_cycle = 0;
  uint64_t first_beat_cycle = 0;  // U
  Verdict verdict = Verdict::Pending;
  Color color = Color::Green;  // final colour, after the aggregate
  Color vlan_color = Color::Green;
  Color aggregate_color = Color::Green;
  int policer = 0;
  int aggregate = 0;  // 128 * port + terminal
  bool aggregate_bit = false;
  bool took_aggregate = false;
  bool aggregate_red = false;
  int queue = 0;
  int group = 0;
  int traffic_class = 0;
  bool remark_dei = false;
  bool remark_pcp = false;
  uint32_t cells = 0;
};

ParsedTag parse_tag(const std::vector<uint8_t>& bytes);
std::vector<uint8_t> egress_bytes(const Frame& frame);
const char* verdict_name(Verdict verdict);
const char* color_name(Color color);

}  // namespace ask
