#include "frame_model.h"

#include <algorithm>

namespace ask {

uint64_t frame_id_of(const std::vector<uint8_t>& bytes) {
  if (bytes.size() < kFrameIdOffset + 4) return 0;
  uint64_t id = 0;
  for (size_t i = 0; i < 4; i++) id = (id << 8) | bytes[kFrameIdOffset + i];
  return id;
}

FrameModel::FrameModel(const Sizes& sizes)
    : sizes_(sizes),
      ports_(sizes.num_ports),
      membership_rows_(kTerminalsPerPort * sizes.num_ports),
      vlan_rows_(kNumVlans),
      policer_(sizes.num_policers),
      aggregates_(kTerminalsPerPort * sizes.num_ports),
      admission_(sizes.num_cells) {
  reset();
}

void FrameModel::reset() {
  for (PortState& port : ports_) port = PortState();
  for (Row& row : membership_rows_) row = Row();
  for (Row& row : vlan_rows_) row = Row();
  pending_vlan_.clear();
  policer_.reset();
  aggregates_.reset();
  admission_.reset();
  scheduler_.reset();
  events_.clear();
  selected_.clear();
  next_selection_ = 0;
  awaiting_first_beat_ = false;
  reserve_waiting_ = false;
  counters_ = FrameCounters();
  counters_.port.resize(sizes_.num_ports);
  irq_bits_ = 0;
}

void FrameModel::write_table(int table, uint32_t index, const Row& row, uint64_t write_cycle) {
  switch (table) {
    case kTableMembership:
      membership_rows_[index] = row;
      break;
    case kTableVlan:
      pending_vlan_.push_back({write_cycle + 3, int(index), row});
      break;
    case kTablePolicerConfig:
      policer_.stage_config(int(index), row, write_cycle);
      break;
    case kTableAggregateConfig:
      aggregates_.stage_config(int(index), row, write_cycle);
      break;
    case kTableQueueAdmission:
      admission_.set_queue_row(int(index), row);
      break;
    case kTableGroupAdmission:
      admission_.set_group_row(int(index), row);
      break;
    case kTableQueueScheduling:
      scheduler_.set_queue_row(int(index), row);
      break;
    default:
      break;
  }
}

uint64_t FrameModel::slot_cycle(int port, uint64_t end_cycle) const {
  uint64_t slot = end_cycle + 4;
  uint64_t offset = uint64_t(4 * port);
  while (slot % 16 != offset) slot++;
  return slot;
}

void FrameModel::framer_word(int port, const FramerWord& word, uint64_t cycle) {
  PortState& state = ports_[port];
  if (!state.enable || word.kind != 0) return;

  if (word.sof) {
    if (state.open) counters_.port[port].malformed++;
    state.open = true;
    state.words = 0;
    state.first = word;
    state.bytes.clear();
  } else if (!state.open) {
    counters_.port[port].malformed++;
    return;
  }

  state.words++;
  if (state.bytes.size() < 9600 + 8) {
    for (int i = 0; i < 4; i++) state.bytes.push_back(uint8_t(word.data >> (24 - 8 * i)));
  }
  if (word.eof) end_frame(port, word, cycle);
}

void FrameModel::end_frame(int port, const FramerWord& last, uint64_t cycle) {
  PortState& state = ports_[port];
  state.open = false;
  counters_.frames_ended++;

  auto owned = std::make_unique<Frame>();
  Frame* frame = owned.get();
  frames_.push_back(std::move(owned));
  frame->port = port;
  frame->terminal = state.first.terminal;
  frame->alloc = state.first.alloc;
  frame->end_cycle = cycle;
  frame->length = 4 * (state.words - 1) + uint32_t(last.last_bytes) + 1;
  frame->fcs_error = last.fcs_error;
  frame->bytes = state.bytes;
  if (frame->bytes.size() > frame->length) frame->bytes.resize(frame->length);
  frame->id = frame_id_of(frame->bytes);
  if (frame->id != 0) by_id_[frame->id] = frame;

  PortCounters& counters = counters_.port[port];
  if (frame->length < 64) {
    frame->verdict = Verdict::Runt;
    counters.runt++;
    return;
  }
  if (frame->length > state.max_length) {
    frame->verdict = Verdict::Oversize;
    counters.oversize++;
    return;
  }
  if (frame->fcs_error) {
    frame->verdict = Verdict::FcsError;
    counters.fcs++;
    return;
  }

  const Row& member = membership_rows_[kTerminalsPerPort * port + frame->terminal];
  frame->tag = parse_tag(frame->bytes);
  if (frame->tag.format == TagFormat::Untagged) {
    frame->vid = int(member.get(96, 12));
    frame->pcp = int(member.get(108, 3));
  } else {
    frame->vid = frame->tag.vid;
    frame->pcp = frame->tag.pcp;
  }
  bool in_range = false;
  for (int k = 0; k < 4; k++) {
    int lo = int(member.get(12 * k, 12));
    int hi = int(member.get(48 + 12 * k, 12));
    if (lo <= frame->vid && frame->vid <= hi) in_range = true;
  }
  if (!in_range) {
    frame->verdict = Verdict::NotMember;
    counters.member++;
    return;
  }

  frame->slot_cycle = slot_cycle(port, cycle);
  frame->police_cycle = frame->slot_cycle + 2;
  frame->admit_cycle = frame->slot_cycle + 12;
  schedule(frame->slot_cycle, kLookup, frame);
}

void FrameModel::schedule(uint64_t cycle, Phase phase, Frame* frame) {
  events_[cycle].push_back({phase, frame});
}

void FrameModel::lookup(Frame* frame, uint64_t cycle) {
  while (!pending_vlan_.empty() && pending_vlan_.front().visible_cycle <= cycle) {
    vlan_rows_[pending_vlan_.front().vid] = pending_vlan_.front().row;
    pending_vlan_.pop_front();
  }
  const Row& row = vlan_rows_[frame->vid];
  if (!row.get(30, 1)) {
    frame->verdict = Verdict::VlanInvalid;
    counters_.vlan_invalid++;
    irq_bits_ |= kIrqVlanInvalid;
    return;
  }
  frame->policer = int(row.get(0, 12));
  frame->queue = int(row.get(12, 8));
  frame->group = int(row.get(20, 5));
  frame->traffic_class = int(row.get(25, 3));
  frame->remark_dei = row.get(28, 1);
  frame->remark_pcp = row.get(29, 1);
  frame->aggregate_bit = row.get(31, 1);
  frame->aggregate = kTerminalsPerPort * frame->port + frame->terminal;
  if (frame->policer >= sizes_.num_policers) frame->policer %= sizes_.num_policers;
  schedule(frame->police_cycle, kPolice, frame);
}

void FrameModel::police(Frame* frame, uint64_t cycle) {
  bool dei = frame->tag.format != TagFormat::Untagged && frame->tag.dei;
  LaneResult result = police_lanes(policer_, aggregates_, frame->policer, frame->aggregate,
                                   frame->aggregate_bit, frame->length, dei, cycle);
  frame->vlan_color = result.vlan;
  frame->aggregate_color = result.aggregate;
  frame->color = result.final;
  frame->took_aggregate = result.took_aggregate;
  frame->aggregate_red = result.aggregate_red;
  if (result.aggregate_red) counters_.aggregate_red++;
  if (result.drop) {
    frame->verdict = Verdict::RedDrop;
    counters_.red++;
    counters_.frames_decided++;
    irq_bits_ |= kIrqRedDrop;
    return;
  }
  schedule(frame->admit_cycle, kAdmit, frame);
}

void FrameModel::admit(Frame* frame) {
  counters_.frames_decided++;
  if (!truncation_possible_ && !admission_.admit(*frame)) {
    frame->verdict = Verdict::AdmitDrop;
    counters_.admit++;
    irq_bits_ |= kIrqAdmitDrop;
    return;
  }
  frame->verdict = Verdict::Admitted;
  counters_.frames_admitted++;
  counters_.colors[int(frame->color)]++;
  if (!truncation_possible_) schedule(frame->admit_cycle + 4, kJoin, frame);
}

Frame* FrameModel::first_beat(uint64_t cycle) {
  if (selected_.empty()) return nullptr;
  Frame* frame = selected_.front();
  selected_.pop_front();
  frame->first_beat_cycle = cycle;
  awaiting_first_beat_ = false;
  next_selection_ = cycle + 1;
  schedule(cycle + 4, kRelease, frame);
  return frame;
}

void FrameModel::tick(uint64_t cycle) {
  policer_.run_config_ops(cycle);
  aggregates_.run_config_ops(cycle);

  auto found = events_.find(cycle);
  if (found != events_.end()) {
    std::vector<std::pair<Phase, Frame*>> work = std::move(found->second);
    events_.erase(found);
    std::stable_sort(work.begin(), work.end(),
                     [](const auto& a, const auto& b) { return a.first < b.first; });
    for (auto& [phase, frame] : work) {
      switch (phase) {
        case kRelease:
          admission_.release(*frame);
          break;
        case kLookup:
          lookup(frame, cycle);
          break;
        case kPolice:
          police(frame, cycle);
          break;
        case kAdmit:
          admit(frame);
          break;
        case kJoin:
          scheduler_.join(frame);
          break;
      }
    }
  }

  if (!awaiting_first_beat_ && cycle >= next_selection_ && scheduler_.backlogged()) {
    Frame* frame = scheduler_.select();
    frame->select_cycle = cycle;
    selected_.push_back(frame);
    awaiting_first_beat_ = true;
  }

  if (reserve_waiting_) {
    admission_.set_reserve(reserve_);
    reserve_waiting_ = false;
  }
}

Frame* FrameModel::frame_by_id(uint64_t id) {
  auto found = by_id_.find(id);
  return found == by_id_.end() ? nullptr : found->second;
}

size_t FrameModel::frames_waiting() const {
  size_t count = selected_.size();
  for (const auto& [cycle, work] : events_) {
    for (const auto& [phase, frame] : work) {
      if (phase != kRelease) count++;
    }
  }
  return count + (scheduler_.backlogged() ? 1 : 0);
}

}  // namespace ask
