#include "uplink.h"

#include <algorithm>

#include "Vask_top.h"
#include "harness.h"

namespace ask {

namespace {

constexpr int64_t kRate25g = 658436;
constexpr int64_t kRate10g = 263374;

}  // namespace

void UplinkMac::reset() {
  in_frame_ = false;
  expected_ = nullptr;
  bytes_.clear();
  held_ = false;
  gap_in_frame_ = false;
  pacer_credit_ = 0;
  allowed_ = false;
  paced_starts_.clear();
  line_credit_ = 0;
  last_admit_by_queue_.clear();
}

void UplinkMac::drive(Vask_top* top, uint64_t cycle) {
  (void)cycle;
  int64_t rate = rate_25g_ ? kRate25g : kRate10g;
  switch (mode_) {
    case ReadyMode::Always:
      tready_ = true;
      break;
    case ReadyMode::Stalled:
      tready_ = false;
      break;
    case ReadyMode::Random:
      tready_ = int(random_() % 100) < ready_percent_;
      break;
    case ReadyMode::LineRate:
      line_credit_ = std::min<int64_t>(line_credit_ + rate, int64_t(16) << 16);
      tready_ = line_credit_ >= 0;
      break;
  }
  top->m_axis_tready = tready_;
}

void UplinkMac::sample(Vask_top* top, uint64_t cycle) {
  bool tvalid = top->m_axis_tvalid;
  uint32_t keep = top->m_axis_tkeep;
  bool last = top->m_axis_tlast;
  uint32_t data[4];
  for (int i = 0; i < 4; i++) data[i] = top->m_axis_tdata[i];

  if (held_) {
    bool same = tvalid && keep == held_keep_ && last == held_last_;
    for (int i = 0; i < 4; i++) same = same && data[i] == held_data_[i];
    if (!same) harness_.fail(cycle, "uplink beat changed or withdrawn while tready was low");
  }
  held_ = tvalid && !tready_;
  if (held_) {
    for (int i = 0; i < 4; i++) held_data_[i] = data[i];
    held_keep_ = keep;
    held_last_ = last;
  }

  // GAP MONITOR
  if (in_frame_ && !tvalid) {
    gap_cycles_++;
    if (!gap_in_frame_) {
      frames_with_gaps_++;
      harness_.fail(cycle, "tvalid low %llu cycles after the first beat, before the tlast beat",
                    (unsigned long long)(cycle - first_cycle_));
    }
    gap_in_frame_ = true;
  }

  // PACER
  // The truncation test cannot name a frame at its first beat, so it skips this check.
  bool exact = !harness_.model().truncation_possible();
  int64_t rate = harness_.uplink_25g() ? kRate25g : kRate10g;
  int64_t debit = 0;
  if (exact && tvalid && !in_frame_ && pacer_credit_ < 0) {
    harness_.fail(cycle, "first beat presented with pacer credit %.3f bytes, expected it not negative",
                  double(pacer_credit_) / 65536.0);
  }
  if (!in_frame_ && !allowed_ && pacer_credit_ >= 0) {
    allowed_ = true;
    allowed_cycle_ = cycle;
  }
  if (tvalid && tready_ && !in_frame_) {
    Frame* next = exact && !harness_.model().selected().empty() ? harness_.model().selected().front() : nullptr;
    if (next != nullptr) debit = int64_t(next->length + 20) << 16;
    if (next != nullptr && record_starts_) {
      paced_starts_.push_back({cycle, allowed_ ? allowed_cycle_ : cycle, next->select_cycle,
                               next->length});
    }
    allowed_ = false;
  }
  pacer_credit_ = std::min(pacer_credit_ + rate - debit, rate);

  if (!tvalid || !tready_) return;

  // FIRST BEAT
  if (!in_frame_) {
    in_frame_ = true;
    gap_in_frame_ = false;
    first_cycle_ = cycle;
    if (starts_++ == 0) first_start_ = cycle;
    last_start_ = cycle;
    bytes_.clear();
    expected_ = nullptr;
    if (!harness_.model().truncation_possible()) {
      expected_ = harness_.model().first_beat(cycle);
      if (expected_ == nullptr) {
        harness_.fail(cycle, "uplink frame started with no frame selected by the model");
      } else if (expected_->select_cycle >= cycle) {
        harness_.fail(cycle, "frame %llu started before its selection in cycle %llu",
                      (unsigned long long)expected_->id,
                      (unsigned long long)expected_->select_cycle);
      }
    }
  }

  // BEAT
  last_beat_cycle_ = cycle;
  uint32_t full = 0xFFFF;
  if (!last && keep != full) harness_.fail(cycle, "tkeep 0x%04x on a beat that is not the last", keep);
  if (last && (keep == 0 || (keep & (keep + 1)) != 0)) {
    harness_.fail(cycle, "tkeep 0x%04x on the last beat is not a run of low ones", keep);
  }
  int count = 0;
  for (int i = 0; i < 16; i++) {
    if ((keep >> i) & 1) {
      bytes_.push_back(uint8_t(data[i / 4] >> (8 * (i % 4))));
      count++;
    }
  }
  if (mode_ == ReadyMode::LineRate) line_credit_ -= int64_t(count + (last ? 24 : 0)) << 16;
  if (last) finish_frame(cycle);
}

void UplinkMac::finish_frame(uint64_t cycle) {
  in_frame_ = false;
  frames_out_++;
  bytes_out_ += bytes_.size();
  harness_.count_check();

  FrameModel& model = harness_.model();
  Frame* frame = expected_;
  if (model.truncation_possible()) {
    frame = model.frame_by_id(frame_id_of(bytes_));
    if (frame == nullptr) {
      harness_.fail(cycle, "uplink frame of %zu bytes matches no frame sent", bytes_.size());
      return;
    }
    if (frame->first_beat_cycle != 0) {
      harness_.fail(cycle, "frame %llu left twice", (unsigned long long)frame->id);
    }
    frame->first_beat_cycle = first_cycle_;
    if (frame->verdict != Verdict::Admitted) {
      harness_.fail(cycle, "frame %llu left although the model gave it %s",
                    (unsigned long long)frame->id, verdict_name(frame->verdict));
    }
    uint64_t& previous = last_admit_by_queue_[frame->queue];
    if (frame->admit_cycle <= previous) {
      harness_.fail(cycle, "frame %llu left out of order in queue %d", (unsigned long long)frame->id,
                    frame->queue);
    }
    previous = frame->admit_cycle;
  }
  if (frame == nullptr) return;

  std::vector<uint8_t> expected = egress_bytes(*frame);
  if (expected.size() != bytes_.size()) {
    harness_.fail(cycle, "frame %llu: expected %zu bytes, seen %zu (seen id %llu)",
                  (unsigned long long)frame->id, expected.size(), bytes_.size(),
                  (unsigned long long)frame_id_of(bytes_));
    return;
  }
  for (size_t i = 0; i < expected.size(); i++) {
    if (expected[i] != bytes_[i]) {
      harness_.fail(cycle, "frame %llu (%s) byte %zu: expected 0x%02x, seen 0x%02x (seen id %llu)",
                    (unsigned long long)frame->id, color_name(frame->color), i, expected[i],
                    bytes_[i], (unsigned long long)frame_id_of(bytes_));
      return;
    }
  }
}

}  // namespace ask
