#include "frame.h"

#include <cstddef>

namespace ask {

namespace {

uint32_t be16(const std::vector<uint8_t>& bytes, size_t at) {
  if (at + 1 >= bytes.size()) return 0;
  return (uint32_t(bytes[at]) << 8) | bytes[at + 1];
}

}  // namespace

ParsedTag parse_tag(const std::vector<uint8_t>& bytes) {
  ParsedTag tag;
  uint32_t first = be16(bytes, 12);
  if (first == 0x8100) {
    tag.format = TagFormat::Dot1q;
  } else if (first == 0x88A8) {
    tag.format = be16(bytes, 16) == 0x8100 ? TagFormat::Dot1adStagCtag : TagFormat::Dot1adStagOnly;
  } else {
    return tag;
  }
  uint32_t control = be16(bytes, 14);
  tag.pcp = int(control >> 13);
  tag.dei = (control >> 12) & 1;
  tag.vid = int(control & 0xFFF);
  return tag;
}

std::vector<uint8_t> egress_bytes(const Frame& frame) {
  std::vector<uint8_t> out(frame.bytes.begin(), frame.bytes.begin() + (frame.length - 4));
  if (frame.tag.format == TagFormat::Untagged) return out;

  uint32_t control = (uint32_t(out[14]) << 8) | out[15];
  if (frame.remark_pcp) {
    control = (control & 0x1FFF) | (uint32_t(frame.traffic_class) << 13);
  }
  if (frame.remark_dei) {
    control = (control & ~0x1000u) | (frame.color == Color::Green ? 0 : 0x1000u);
  }
  if (frame.color == Color::Red) control |= 0x1000u;
  out[14] = uint8_t(control >> 8);
  out[15] = uint8_t(control);
  return out;
}

const char* verdict_name(Verdict verdict) {
  switch (verdict) {
    case Verdict::Pending: return "pending";
    case Verdict::Malformed: return "malformed";
    case Verdict::Runt: return "runt";
    case Verdict::Oversize: return "oversize";
    case Verdict::FcsError: return "fcs";
    case Verdict::Truncated: return "truncated";
    case Verdict::NotMember: return "not-member";
    case Verdict::VlanInvalid: return "vlan-invalid";
    case Verdict::RedDrop: return "red-drop";
    case Verdict::AdmitDrop: return "admit-drop";
    case Verdict::Admitted: return "admitted";
  }
  return "?";
}

const char* color_name(Color color) {
  switch (color) {
    case Color::Green: return "green";
    case Color::Yellow: return "yellow";
    case Color::Red: return "red";
  }
  return "?";
}

}  // namespace ask
