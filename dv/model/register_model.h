#pragma once

#include <cstdint>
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
  RegisterModel(const Sizes& sizes, FrameModel* frames);

  void reset();

  // A write whose later handshake was in cycle W. The observed response only
  // settles the cases the specification leaves open (a table command that
  // may still be busy).
  Response write(uint32_t address, uint32_t data, uint32_t strobes, uint64_t write_cycle,
                 bool observed_okay);
  ExpectedRead read(uint32_t address, uint64_t read_cycle) const;

  // A STATUS read that showed no command busy.
  void table_idle_seen() { table_busy_ = false; }

  uint32_t value(uint32_t address) const;
  Row table_row(int table, uint32_t index) const;

 private:
  Response table_command(uint32_t command, uint64_t write_cycle, bool observed_okay);
  Response stat_command(uint32_t command, uint64_t write_cycle);
  bool data_register(uint32_t address) const;
  bool stat_busy_possible(uint64_t cycle) const;

  Sizes sizes_;
  FrameModel* frames_;
  std::map<uint32_t, uint32_t> values_;
  uint32_t irq_cleared_ = 0;
  bool table_busy_ = false;
  bool table_error_ = false;
  uint64_t stat_busy_from_ = 0;   // first cycle with stat_busy set
  uint64_t stat_busy_until_ = 0;  // first cycle it must read as zero
  std::map<uint64_t, Row> rows_;
  Row data_;
};

}  // namespace ask
