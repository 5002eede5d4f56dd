#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "frame_model.h"
#include "reg_map.h"
#include "row.h"

namespace ask {

enum class Response { Okay, SlvErr, Either };

struct ExpectedRead {
  Response response = Response::Okay;
  uint32_t value = 0;
  uint32_t check_mask = 0;  // bits whose value the model knows
};

// AXI4-Lite view of the registers and tables, forwarding settings to the frame model.
class RegisterModel {
 public:
  using RowListener =
      std::function<void(int table, uint32_t index, const Row& row, uint64_t write_cycle)>;
  using ApplyListener = std::function<void(uint64_t frame_start, uint64_t pass_start)>;

  RegisterModel(const Sizes& sizes, FrameModel* frames);

  void reset();

  // A write whose later handshake was in cycle W. The observed response only
  // settles the cases the specification leaves open (a table command that
  // may still be busy).
  Response write(uint32_t address, uint32_t data, uint32_t strobes, uint64_t write_cycle,
                 bool observed_okay);
  ExpectedRead read(uint32_t address, uint64_t read_cycle) const;

  // Once per cycle out of reset, after the agents have sampled.
  void advance(uint64_t cycle);

  // A STATUS read that showed no command busy.
  void table_idle_seen() { table_busy_ = false; }

  // ACTIVE AND SHADOW VALUES
  uint32_t value(uint32_t address) const;   // what the block uses
  uint32_t shadow(uint32_t address) const;  // what a read returns
  Row table_row(int table, uint32_t index) const;

  // Rows are reported when they reach their table, replayed or immediate.
  // Rows that the owner refuses are not reported.
  void add_row_listener(RowListener listener) { row_listeners_.push_back(std::move(listener)); }
  void add_apply_listener(ApplyListener listener) {
    apply_listeners_.push_back(std::move(listener));
  }

  // COMMIT
  bool commit_armed() const { return armed_; }
  uint64_t armed_frame_start() const { return frame_start_; }
  uint64_t armed_pass_start() const { return pass_start_; }
  int staged_rows() const { return int(staged_.size()); }
  bool commit_pending(uint64_t cycle) const;
  // W_n, the last cycle of the pending window.
  uint64_t armed_pending_end() const { return pending_until_; }
  // Last cycle of the apply, whichever of the pass start and W_n comes later.
  uint64_t armed_apply_end() const { return std::max(pass_start_, pending_until_); }
  // A write handshake in this cycle would break the hold after a staged scaling row.
  bool write_held(uint64_t write_cycle) const {
    return write_cycle >= write_hold_from_ && write_cycle <= write_hold_until_;
  }
  uint32_t commit_status(uint64_t cycle) const;

 private:
  struct StagedRow {
    int table;
    uint32_t index;
    Row row;
    uint64_t staged_cycle;  // the TBL_CMD write
    uint64_t replay_cycle;  // W_k once armed
  };

  Response table_command(uint32_t command, uint64_t write_cycle, bool observed_okay);
  Response stat_command(uint32_t command, uint64_t write_cycle);
  Response commit_command(uint32_t command, uint64_t write_cycle, bool observed_okay);
  void write_row(int table, uint32_t index, const Row& data, uint64_t write_cycle);
  void apply_shadows();
  bool data_register(uint32_t address) const;
  bool stat_busy_possible(uint64_t cycle) const;

  Sizes sizes_;
  FrameModel* frames_;
  std::map<uint32_t, uint32_t> values_;  // shadows and unshadowed registers
  std::map<uint32_t, uint32_t> active_;  // shadowed registers only
  uint32_t irq_cleared_ = 0;
  bool table_busy_ = false;
  bool table_error_ = false;
  uint64_t stat_busy_from_ = 0;   // first cycle with stat_busy set
  uint64_t stat_busy_until_ = 0;  // first cycle it must read as zero
  std::map<uint64_t, Row> rows_;
  Row data_;

  // Staged rows, the armed apply and its replay
  std::deque<StagedRow> staged_;
  std::vector<uint64_t> replayed_cycles_;  // W_k of the rows of the current apply already gone
  bool armed_ = false;
  uint64_t frame_start_ = 0;    // F
  uint64_t pass_start_ = 0;     // P
  uint64_t pending_from_ = 1;   // W + 1 of the latest COMMIT
  uint64_t pending_until_ = 0;  // W_n of the latest COMMIT
  uint64_t replay_from_ = 0;    // F - 1 of the latest apply with rows
  uint64_t write_hold_from_ = 1;   // W + 1 of the latest staged scaling row
  uint64_t write_hold_until_ = 0;  // W + 33
  bool shadows_applied_ = false;

  std::vector<RowListener> row_listeners_;
  std::vector<ApplyListener> apply_listeners_;
};

}  // namespace ask
