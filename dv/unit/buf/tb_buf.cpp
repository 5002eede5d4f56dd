// Unit testbench of ask_buf: random traffic against a cell ownership and row data model.
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vask_buf.h"
#include "verilated.h"

#ifndef TB_NUM_PORTS
#define TB_NUM_PORTS 4
#endif
#ifndef TB_NUM_CELLS
#define TB_NUM_CELLS 8192
#endif

namespace {

constexpr int NUM_PORTS = TB_NUM_PORTS;
constexpr int NUM_CELLS = TB_NUM_CELLS;
constexpr int NUM_SOURCES = NUM_PORTS + 1;
constexpr int QM_SOURCE = NUM_PORTS;
constexpr int ROWS_PER_CELL = 4;
constexpr int ROW_WORDS = 8;
constexpr int MAX_WAIT = 6;

// PACKED FIELD WIDTHS
constexpr int CELL_W = 13;
constexpr int CELL_REQ_W = 1 + CELL_W + 1;
constexpr int CELL_RSP_W = 1 + CELL_W;
constexpr int ROW_WRITE_W = CELL_W + 2 + 256;
constexpr int RECLAIM_W = CELL_W + 8;

using Row = std::array<uint32_t, ROW_WORDS>;

// BIT ACCESS ON VERILATED PORTS
template <typename T>
void put_bits(T& port, int lsb, int width, uint64_t value) {
  static_assert(std::is_integral<T>::value, "integral port");
  uint64_t mask = (width >= 64) ? ~0ULL : ((1ULL << width) - 1);
  uint64_t full = static_cast<uint64_t>(port);
  full &= ~(mask << lsb);
  full |= (value & mask) << lsb;
  port = static_cast<T>(full);
}

template <std::size_t N>
void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t& word = port[bit / 32];
    uint32_t mask = 1u << (bit % 32);
    word = ((value >> i) & 1) ? (word | mask) : (word & ~mask);
  }
}

template <typename T>
uint64_t get_bits(const T& port, int lsb, int width) {
  static_assert(std::is_integral<T>::value, "integral port");
  uint64_t mask = (width >= 64) ? ~0ULL : ((1ULL << width) - 1);
  return (static_cast<uint64_t>(port) >> lsb) & mask;
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((port[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <typename T>
void put_row(T& port, int lsb, const Row& row) {
  for (int w = 0; w < ROW_WORDS; w++) put_bits(port, lsb + 32 * w, 32, row[w]);
}

template <typename T>
Row get_row(const T& port, int lsb) {
  Row row;
  for (int w = 0; w < ROW_WORDS; w++) row[w] = static_cast<uint32_t>(get_bits(port, lsb + 32 * w, 32));
  return row;
}

// REFERENCE MODEL
enum class Owner { FREE, ASSEMBLY, QUEUED, RETURNING };

struct Frame {
  std::vector<int> cells;
  std::vector<Row> rows;
  int length = 0;
};

struct PortState {
  enum class Phase { IDLE, REQUEST, WRITE } phase = Phase::IDLE;
  int gap = 0;
  Frame frame;
  int planned_rows = 0;
  bool bad = false;
  bool truncated = false;
  int rows_in_cell = 0;
  int next_row = 0;
  int preferred_bank = 0;
  Row row_data{};
  int wait = 0;
};

struct ReclaimSource {
  std::deque<Frame> pending;
  uint64_t last_pulse = 0;
  bool pulsed_ever = false;
};

class Bench {
 public:
  Bench(int argc, char** argv) : context_(new VerilatedContext), dut_(nullptr) {
    context_->commandArgs(argc, argv);
    dut_.reset(new Vask_buf{context_.get()});
    const char* arg = context_->commandArgsPlusMatch("test=");
    test_ = (arg && *arg) ? std::string(arg).substr(6) : "traffic";
    arg = context_->commandArgsPlusMatch("seed=");
    uint64_t seed = (arg && *arg) ? std::strtoull(std::string(arg).substr(6).c_str(), nullptr, 10) : 1;
    rng_.seed(seed);
    owner_.assign(NUM_CELLS, Owner::FREE);
    ports_.resize(NUM_PORTS);
    sources_.resize(NUM_SOURCES);
  }

  int run() {
    reset(4);
    if (test_ == "traffic") {
      test_traffic(NUM_CELLS >= 8192 ? 80000 : 60000, true);
    } else if (test_ == "exhaust") {
      test_exhaust();
    } else if (test_ == "reclaim_rate") {
      test_reclaim_rate();
    } else if (test_ == "read_rate") {
      test_read_rate();
    } else if (test_ == "reclaim_backlog") {
      test_reclaim_backlog();
    } else {
      std::printf("unknown test %s\n", test_.c_str());
      return 1;
    }
    dut_->final();
    std::printf("buf %s: %lu checks, %lu failures, %lu cycles\n", test_.c_str(), checks_, failures_, cycle_);
    return (failures_ == 0 && checks_ > 0) ? 0 : 1;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vask_buf> dut_;
  std::string test_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t failures_ = 0;

  std::vector<Owner> owner_;
  std::vector<PortState> ports_;
  std::vector<ReclaimSource> sources_;
  uint64_t virtual_walker_free_ = 0;
  std::deque<uint64_t> virtual_done_;  // conservative finish times of pulsed chains
  std::vector<Frame> pool_;             // good frames waiting for the queue manager
  std::deque<Frame> egress_commands_;   // frames waiting for the reader to accept
  std::deque<std::pair<Row, bool>> expected_rows_;
  bool generate_ = true;
  int max_rows_ = 12;
  int row_gap_ = 3;
  int frame_gap_ = 20;
  int bad_percent_ = 25;
  int drop_percent_ = 20;
  int row_ready_percent_ = 70;
  int qm_percent_ = 10;
  uint64_t rows_out_ = 0;
  uint64_t truncated_ = 0;
  uint64_t first_row_cycle_ = 0;
  uint64_t last_row_cycle_ = 0;
  bool paced_ = true;
  uint64_t chains_pulsed_ = 0;

  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(int percent) { return rand_int(0, 99) < percent; }
  Row random_row() {
    Row row;
    for (auto& w : row) w = static_cast<uint32_t>(rng_());
    return row;
  }

  void check(bool ok, const char* what, uint64_t expected, uint64_t seen) {
    checks_++;
    if (!ok) {
      failures_++;
      if (failures_ <= 20) {
        std::printf("FAIL cycle %lu: %s, expected %lu, seen %lu\n", cycle_, what, expected, seen);
      }
    }
  }

  // CLOCK AND RESET
  void step() {
    dut_->clk = 0;
    dut_->eval();
    observe();
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    cycle_++;
  }

  void idle_inputs() {
    dut_->ing_buf_cell_req_valid = 0;
    dut_->ing_buf_row_valid = 0;
    dut_->ing_buf_reclaim_valid = 0;
    dut_->qm_buf_reclaim_valid = 0;
    dut_->sch_buf_read_valid = 0;
    dut_->sch_buf_row_ready = 0;
  }

  void reset(int cycles) {
    idle_inputs();
    // Take rst_n high first so that its fall is an edge even from a random initial state.
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 0;
      dut_->eval();
      dut_->clk = 1;
      dut_->eval();
      context_->timeInc(1);
    }
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    owner_.assign(NUM_CELLS, Owner::FREE);
    for (auto& port : ports_) port = PortState{};
    for (auto& source : sources_) source = ReclaimSource{};
    pool_.clear();
    egress_commands_.clear();
    expected_rows_.clear();
    virtual_walker_free_ = 0;
    virtual_done_.clear();
    cycle_ = 0;
  }

  uint32_t free_cells() { return static_cast<uint32_t>(dut_->buf_csr_free_cells); }

  // INPUT DRIVE
  void drive_port(int p) {
    PortState& port = ports_[p];
    bool req_valid = port.phase == PortState::Phase::REQUEST;
    bool row_valid = port.phase == PortState::Phase::WRITE && port.wait == 0;
    put_bits(dut_->ing_buf_cell_req_valid, p, 1, req_valid);
    put_bits(dut_->ing_buf_row_valid, p, 1, row_valid);
    if (req_valid) {
      bool first = port.frame.cells.empty();
      int prev = first ? 0 : port.frame.cells.back();
      uint64_t req = (static_cast<uint64_t>(first) << (CELL_W + 1)) | (static_cast<uint64_t>(prev) << 1) |
                     static_cast<uint64_t>(port.preferred_bank);
      put_bits(dut_->ing_buf_cell_req, p * CELL_REQ_W, CELL_REQ_W, req);
    }
    if (row_valid) {
      int lsb = p * ROW_WRITE_W;
      put_row(dut_->ing_buf_row, lsb, port.row_data);
      put_bits(dut_->ing_buf_row, lsb + 256, 2, port.next_row % ROWS_PER_CELL);
      put_bits(dut_->ing_buf_row, lsb + 258, CELL_W, port.frame.cells.back());
    }
  }

  void drive_reclaim(int s, const Frame& frame) {
    uint64_t value = (static_cast<uint64_t>(frame.cells.front()) << 8) | frame.cells.size();
    if (s == QM_SOURCE) {
      dut_->qm_buf_reclaim_valid = 1;
      dut_->qm_buf_reclaim = static_cast<uint32_t>(value);
    } else {
      put_bits(dut_->ing_buf_reclaim_valid, s, 1, 1);
      put_bits(dut_->ing_buf_reclaim, s * RECLAIM_W, RECLAIM_W, value);
    }
  }

  // Reclaims are paced as the block paces them: a conservative walker model keeps at most three
  // chains outstanding, so no source queue can fill.
  void drive_sources() {
    dut_->ing_buf_reclaim_valid = 0;
    dut_->qm_buf_reclaim_valid = 0;
    if (!paced_) {
      drive_sources_unpaced();
      return;
    }
    while (!virtual_done_.empty() && virtual_done_.front() <= cycle_) virtual_done_.pop_front();
    int first = rand_int(0, NUM_SOURCES - 1);
    for (int k = 0; k < NUM_SOURCES; k++) {
      int s = (first + k) % NUM_SOURCES;
      ReclaimSource& source = sources_[s];
      if (source.pending.empty()) continue;
      if (source.pulsed_ever && cycle_ - source.last_pulse < 4) continue;
      if (virtual_done_.size() >= 3) continue;
      Frame frame = source.pending.front();
      source.pending.pop_front();
      drive_reclaim(s, frame);
      source.last_pulse = cycle_;
      source.pulsed_ever = true;
      uint64_t start = std::max<uint64_t>(virtual_walker_free_, cycle_);
      virtual_walker_free_ = start + 3 * frame.cells.size() + 4;
      virtual_done_.push_back(virtual_walker_free_);
      for (int c : frame.cells) {
        check(owner_[c] == Owner::ASSEMBLY || owner_[c] == Owner::QUEUED, "reclaimed cell owned", 1, 0);
        owner_[c] = Owner::RETURNING;
      }
    }
  }

  // Every source pulses as often as the interface allows, in turn, whatever the walker is doing.
  void drive_sources_unpaced() {
    const uint64_t period = std::max(4, NUM_SOURCES);
    for (int s = 0; s < NUM_SOURCES; s++) {
      ReclaimSource& source = sources_[s];
      if (source.pending.empty() || (cycle_ + s) % period != 0) continue;
      Frame frame = source.pending.front();
      source.pending.pop_front();
      drive_reclaim(s, frame);
      source.last_pulse = cycle_;
      source.pulsed_ever = true;
      chains_pulsed_++;
      for (int c : frame.cells) {
        check(owner_[c] == Owner::ASSEMBLY || owner_[c] == Owner::QUEUED, "reclaimed cell owned", 1, 0);
        owner_[c] = Owner::RETURNING;
      }
    }
  }

  void drive_egress() {
    dut_->sch_buf_read_valid = !egress_commands_.empty();
    if (!egress_commands_.empty()) {
      const Frame& frame = egress_commands_.front();
      dut_->sch_buf_read = (static_cast<uint32_t>(frame.cells.front()) << 14) | frame.length;
    }
    dut_->sch_buf_row_ready = chance(row_ready_percent_);
  }

  void drive() {
    for (int p = 0; p < NUM_PORTS; p++) drive_port(p);
    drive_sources();
    drive_egress();
    if (!pool_.empty() && chance(qm_percent_)) {
      int pick = rand_int(0, static_cast<int>(pool_.size()) - 1);
      Frame frame = pool_[pick];
      pool_[pick] = pool_.back();
      pool_.pop_back();
      if (chance(drop_percent_)) {
        sources_[QM_SOURCE].pending.push_back(frame);
      } else {
        egress_commands_.push_back(frame);
      }
    }
  }

  // OUTPUT OBSERVATION
  void finish_frame(int p) {
    PortState& port = ports_[p];
    if (!port.frame.cells.empty()) {
      if (port.bad || port.truncated) {
        sources_[p].pending.push_back(port.frame);
      } else {
        for (int c : port.frame.cells) owner_[c] = Owner::QUEUED;
        pool_.push_back(port.frame);
      }
    }
    port.phase = PortState::Phase::IDLE;
    port.gap = rand_int(0, frame_gap_);
  }

  void start_frame(PortState& port) {
    port.frame = Frame{};
    int rows = chance(5) ? rand_int(2, 300) : rand_int(2, max_rows_);
    port.planned_rows = rows;
    port.frame.length = 32 * (rows - 1) + rand_int(1, 32);
    port.bad = chance(bad_percent_);
    port.truncated = false;
    port.next_row = 0;
    port.preferred_bank = rand_int(0, 1);
    port.wait = 0;
    port.phase = PortState::Phase::REQUEST;
  }

  void start_cell_row(PortState& port) {
    port.row_data = random_row();
    port.wait = rand_int(0, row_gap_);
  }

  void observe_port(int p) {
    PortState& port = ports_[p];
    bool rsp_valid = get_bits(dut_->buf_ing_cell_rsp_valid, p, 1);
    uint64_t rsp = get_bits(dut_->buf_ing_cell_rsp, p * CELL_RSP_W, CELL_RSP_W);
    bool row_ready = get_bits(dut_->buf_ing_row_ready, p, 1);
    if (rsp_valid) {
      check(port.phase == PortState::Phase::REQUEST, "response only to a request", 1, 0);
    }
    switch (port.phase) {
      case PortState::Phase::IDLE:
        if (generate_ && port.gap-- <= 0) start_frame(port);
        break;
      case PortState::Phase::REQUEST:
        port.wait++;
        if (rsp_valid) {
          check(port.wait <= MAX_WAIT + 1, "cell answered in time", MAX_WAIT, port.wait - 1);
          port.wait = 0;
          bool none = (rsp >> CELL_W) & 1;
          int cell = static_cast<int>(rsp & ((1u << CELL_W) - 1));
          if (none) {
            truncated_++;
            port.truncated = true;
            finish_frame(p);
            break;
          }
          check(cell < NUM_CELLS, "cell index in range", NUM_CELLS - 1, cell);
          check(owner_[cell] == Owner::FREE || owner_[cell] == Owner::RETURNING, "allocated cell was free", 0,
                static_cast<uint64_t>(owner_[cell]));
          owner_[cell] = Owner::ASSEMBLY;
          port.frame.cells.push_back(cell);
          port.preferred_bank = 1 - (cell & 1);
          port.rows_in_cell = std::min(ROWS_PER_CELL, port.planned_rows - port.next_row);
          port.phase = PortState::Phase::WRITE;
          start_cell_row(port);
        }
        break;
      case PortState::Phase::WRITE:
        if (port.wait > 0) {
          port.wait--;
          break;
        }
        if (row_ready) {
          port.frame.rows.push_back(port.row_data);
          port.next_row++;
          port.rows_in_cell--;
          if (port.next_row == port.planned_rows) {
            finish_frame(p);
          } else if (port.rows_in_cell == 0) {
            port.phase = PortState::Phase::REQUEST;
            port.wait = 0;
          } else {
            start_cell_row(port);
          }
        } else {
          port.wait = 0;
        }
        break;
    }
  }

  void observe() {
    for (int p = 0; p < NUM_PORTS; p++) observe_port(p);
    if (dut_->sch_buf_read_valid && dut_->buf_sch_read_ready) {
      const Frame& frame = egress_commands_.front();
      for (size_t r = 0; r < frame.rows.size(); r++) {
        expected_rows_.emplace_back(frame.rows[r], r + 1 == frame.rows.size());
      }
      for (int c : frame.cells) {
        check(owner_[c] == Owner::QUEUED, "read cell queued", 0, 0);
        owner_[c] = Owner::RETURNING;
      }
      egress_commands_.pop_front();
    }
    if (dut_->buf_sch_row_valid && dut_->sch_buf_row_ready) {
      bool expected_any = !expected_rows_.empty();
      check(expected_any, "row expected", 1, 0);
      if (expected_any) {
        Row seen = get_row(dut_->buf_sch_row, 0);
        bool last = get_bits(dut_->buf_sch_row, 256, 1);
        const auto& expected = expected_rows_.front();
        for (int w = 0; w < ROW_WORDS; w++) {
          check(seen[w] == expected.first[w], "row data word", expected.first[w], seen[w]);
        }
        check(last == expected.second, "row last flag", expected.second, last);
        expected_rows_.pop_front();
      }
      if (rows_out_ == 0) first_row_cycle_ = cycle_;
      last_row_cycle_ = cycle_;
      rows_out_++;
    }
  }

  void cycle() {
    drive();
    step();
  }

  bool ports_idle() {
    for (auto& port : ports_) {
      if (port.phase != PortState::Phase::IDLE) return false;
    }
    return true;
  }

  bool sources_idle() {
    for (auto& source : sources_) {
      if (!source.pending.empty()) return false;
    }
    return true;
  }

  // Stop new frames and run until every frame has been read or reclaimed.
  void drain() {
    generate_ = false;
    qm_percent_ = 100;
    uint64_t limit = cycle_ + 400000;
    while (cycle_ < limit && !(ports_idle() && pool_.empty() && sources_idle() && egress_commands_.empty() &&
                               expected_rows_.empty())) {
      cycle();
    }
    check(cycle_ < limit, "traffic drained", 1, 0);
    for (int i = 0; i < 3 * NUM_CELLS / 8 + 200; i++) cycle();
    check(free_cells() == NUM_CELLS, "free cells after drain", NUM_CELLS, free_cells());
    int held = 0;
    for (int c = 0; c < NUM_CELLS; c++) held += (owner_[c] == Owner::ASSEMBLY || owner_[c] == Owner::QUEUED);
    check(held == 0, "model holds no cell after drain", 0, held);
  }

  // Allocate from port 0 until none is answered; every cell must come out exactly once.
  // Chains after the first long_chains ones hold one cell each.
  void allocate_all(int chain_cells, std::vector<Frame>& chains, int long_chains = -1) {
    std::vector<int> seen_count(NUM_CELLS, 0);
    std::vector<int> order;
    Frame chain;
    idle_inputs();
    bool none_seen = false;
    uint64_t limit = cycle_ + 20 * NUM_CELLS;
    int bank = 0;
    int wait = 0;
    while (!none_seen && cycle_ < limit) {
      bool first = chain.cells.empty();
      int prev = first ? 0 : chain.cells.back();
      dut_->ing_buf_cell_req_valid = 1;
      dut_->ing_buf_cell_req = 0;
      uint64_t req = (static_cast<uint64_t>(first) << (CELL_W + 1)) | (static_cast<uint64_t>(prev) << 1) | bank;
      put_bits(dut_->ing_buf_cell_req, 0, CELL_REQ_W, req);
      dut_->clk = 0;
      dut_->eval();
      bool got = dut_->buf_ing_cell_rsp_valid & 1;
      uint64_t rsp = get_bits(dut_->buf_ing_cell_rsp, 0, CELL_RSP_W);
      dut_->clk = 1;
      dut_->eval();
      context_->timeInc(1);
      cycle_++;
      if (!got) {
        wait++;
        continue;
      }
      check(wait <= MAX_WAIT, "exhaustion answer in time", MAX_WAIT, wait);
      wait = 0;
      if ((rsp >> CELL_W) & 1) {
        none_seen = true;
        continue;
      }
      int cell = static_cast<int>(rsp & ((1u << CELL_W) - 1));
      check(cell < NUM_CELLS, "cell in range", NUM_CELLS, cell);
      if (cell < NUM_CELLS) seen_count[cell]++;
      order.push_back(cell);
      chain.cells.push_back(cell);
      bank = 1 - bank;
      int size = (long_chains < 0 || static_cast<int>(chains.size()) < long_chains) ? chain_cells : 1;
      if (static_cast<int>(chain.cells.size()) == size) {
        chains.push_back(chain);
        chain = Frame{};
      }
    }
    idle_inputs();
    if (!chain.cells.empty()) chains.push_back(chain);
    check(none_seen, "none answered when all cells are taken", 1, 0);
    int once = 0;
    for (int c = 0; c < NUM_CELLS; c++) once += (seen_count[c] == 1);
    check(once == NUM_CELLS, "every cell handed out exactly once", NUM_CELLS, once);
    check(order.size() == static_cast<size_t>(NUM_CELLS), "cells handed out", NUM_CELLS, order.size());
    check(free_cells() == 0, "free cells at exhaustion", 0, free_cells());
    for (int c : order) owner_[c] = Owner::ASSEMBLY;
  }

  void reclaim_all(std::vector<Frame>& chains, uint32_t expected_free = NUM_CELLS) {
    for (size_t i = 0; i < chains.size(); i++) {
      sources_[i % NUM_SOURCES].pending.push_back(chains[i]);
    }
    uint64_t limit = cycle_ + 40 * NUM_CELLS;
    while (cycle_ < limit && !(sources_idle() && free_cells() == expected_free)) cycle();
    for (int i = 0; i < 20; i++) cycle();
    check(free_cells() == expected_free, "free cells after reclaim", expected_free, free_cells());
  }

  void exhaust_and_recover() {
    std::vector<Frame> chains;
    generate_ = false;
    allocate_all(37, chains);
    reclaim_all(chains);
    chains.clear();
    allocate_all(64, chains);
    reclaim_all(chains);
  }

  // TESTS
  void test_traffic(uint64_t cycles, bool mid_reset) {
    generate_ = true;
    uint64_t reset_at = cycles / 4;
    uint64_t end = cycles;
    uint64_t total = 0;
    while (total < end) {
      // The queue manager stalls for a while so that the buffer runs out of cells.
      bool stall = total >= 2 * end / 5 && total < 4 * end / 5;
      qm_percent_ = stall ? 0 : 15;
      frame_gap_ = stall ? 0 : 20;
      row_gap_ = stall ? 0 : 3;
      cycle();
      total++;
      if (mid_reset && total == reset_at) {
        // Every port asks for a cell in the first cycle after reset.
        reset(3);
        generate_ = true;
        for (auto& port : ports_) start_frame(port);
      }
    }
    std::printf("traffic: %lu rows read, %lu frames truncated, %u free before drain\n", rows_out_, truncated_,
                free_cells());
    check(truncated_ > 0, "frames truncated while the buffer was full", 1, 0);
    drain();
    exhaust_and_recover();
  }

  void test_exhaust() { exhaust_and_recover(); }

  void test_reclaim_rate() {
    generate_ = false;
    const int chain_cells = std::min(60, NUM_CELLS / (2 * NUM_SOURCES));
    std::vector<Frame> chains;
    std::vector<Frame> all_chains;
    allocate_all(chain_cells, all_chains);
    for (int s = 0; s < NUM_SOURCES; s++) chains.push_back(all_chains[s]);
    std::vector<Frame> rest(all_chains.begin() + NUM_SOURCES, all_chains.end());
    reclaim_all(rest, NUM_CELLS - NUM_SOURCES * chain_cells);
    for (auto& chain : chains) {
      for (int c : chain.cells) owner_[c] = Owner::ASSEMBLY;
    }
    virtual_done_.clear();
    virtual_walker_free_ = cycle_;
    uint32_t start_free = free_cells();
    uint64_t start = cycle_;
    for (int s = 0; s < NUM_SOURCES; s++) sources_[s].pending.push_back(chains[s]);
    while (free_cells() < NUM_CELLS && cycle_ < start + 100000) cycle();
    uint64_t cells = NUM_CELLS - start_free;
    uint64_t took = cycle_ - start;
    std::printf("reclaim: %lu cells in %lu cycles (%.3f cells per cycle)\n", cells, took,
                static_cast<double>(cells) / took);
    check(took <= 2 * cells + 8, "reclaim at one cell per two cycles", 2 * cells + 8, took);
  }

  // Each source frees one chain of 128 cells, then every other cell follows as a one-cell chain at
  // the highest legal pulse rate. The chains pile up behind the long ones far beyond any traffic
  // bound, and every cell must still come back exactly once.
  void test_reclaim_backlog() {
    generate_ = false;
    paced_ = false;
    const int long_cells = 128;
    std::vector<Frame> long_chains;
    std::vector<Frame> all_chains;
    allocate_all(long_cells, long_chains, NUM_SOURCES);
    for (auto& chain : long_chains) {
      if (static_cast<int>(chain.cells.size()) == long_cells) {
        all_chains.push_back(chain);
        continue;
      }
      for (int c : chain.cells) {
        Frame single;
        single.cells.push_back(c);
        all_chains.push_back(single);
      }
    }
    check(all_chains.size() == static_cast<size_t>(NUM_CELLS - NUM_SOURCES * (long_cells - 1)), "chains built",
          NUM_CELLS - NUM_SOURCES * (long_cells - 1), all_chains.size());

    // The long chains go first, one from each source.
    for (size_t i = 0; i < all_chains.size(); i++) sources_[i % NUM_SOURCES].pending.push_back(all_chains[i]);
    uint64_t start = cycle_;
    uint64_t peak = 0;
    uint64_t limit = cycle_ + 40 * NUM_CELLS;
    while (cycle_ < limit && !(sources_idle() && free_cells() == NUM_CELLS)) {
      cycle();
      // Chains finished so far are at most the long ones plus the single cells returned after them.
      uint64_t returned = free_cells();
      uint64_t long_total = static_cast<uint64_t>(NUM_SOURCES) * long_cells;
      uint64_t finished = std::min<uint64_t>(NUM_SOURCES, returned) +
                          (returned > long_total ? returned - long_total : 0);
      if (chains_pulsed_ > finished) peak = std::max(peak, chains_pulsed_ - finished);
    }
    for (int i = 0; i < 20; i++) cycle();
    std::printf("backlog: %lu chains pulsed in %lu cycles, at least %lu waiting at once\n", chains_pulsed_,
                cycle_ - start, peak);
    check(free_cells() == NUM_CELLS, "free cells after the backlog", NUM_CELLS, free_cells());
    check(peak > static_cast<uint64_t>(NUM_PORTS) * long_cells, "more chains waiting than long cells per port",
          NUM_PORTS * long_cells, peak);
    for (int c = 0; c < NUM_CELLS; c++) owner_[c] = Owner::FREE;
    std::vector<Frame> again;
    allocate_all(37, again);
  }

  void test_read_rate() {
    generate_ = true;
    qm_percent_ = 0;
    bad_percent_ = 0;
    row_gap_ = 0;
    max_rows_ = 40;
    while (pool_.size() < 60) cycle();
    generate_ = false;
    while (!ports_idle()) cycle();
    for (int i = 0; i < 20; i++) cycle();
    uint64_t rows = 0;
    for (auto& frame : pool_) {
      rows += frame.rows.size();
      egress_commands_.push_back(frame);
    }
    pool_.clear();
    row_ready_percent_ = 100;
    rows_out_ = 0;
    uint64_t start = cycle_;
    while (!(egress_commands_.empty() && expected_rows_.empty()) && cycle_ < start + 100000) cycle();
    uint64_t span = last_row_cycle_ - first_row_cycle_ + 1;
    std::printf("read: %lu rows in %lu cycles from the first row, first row %lu cycles after the first command\n",
                rows_out_, span, first_row_cycle_ - start);
    check(rows_out_ == rows, "rows read", rows, rows_out_);
    check(span == rows, "one row per cycle with no writes", rows, span);
    drain();
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
