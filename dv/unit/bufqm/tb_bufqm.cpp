#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_bufqm.h"
#include "verilated.h"

#ifndef TB_NUM_PORTS
#define TB_NUM_PORTS 4
#endif
#ifndef TB_NUM_CELLS
#define TB_NUM_CELLS 8192
#endif

namespace {

constexpr int kPorts = TB_NUM_PORTS;
constexpr int kCells = TB_NUM_CELLS;
constexpr int kQueues = 256;
constexpr int kGroups = 32;
constexpr int kCellBytes = 128;
constexpr int kRowBytes = 32;
constexpr int kRowsPerCell = 4;
constexpr int kMaxLength = 9600;

// PACKED WIDTHS AND TABLES
constexpr int kCellReqW = 15;
constexpr int kCellRspW = 14;
constexpr int kRowW = 271;
constexpr int kReclaimW = 21;
constexpr int kTblQueueAdm = 3, kTblGroupAdm = 4, kTblQueueSch = 5;

enum Color { kGreen = 0, kYellow = 1, kRed = 2 };
enum Owner : uint8_t { kFree, kAssembly, kDecision, kReclaim, kQueued, kEgress };
const char* const kOwnerName[] = {"free list", "assembly", "decision path", "reclaim queue", "queued frame",
                                  "egress reader"};

// PACKED FIELD ACCESS
void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    words[bit / 32] &= ~(1u << (bit % 32));
    words[bit / 32] |= (uint32_t)((value >> i) & 1u) << (bit % 32);
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= (uint64_t)((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

// The port arrays change their C++ type with the number of ports, so both kinds are handled.
template <typename T>
void put(T& signal, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    for (int i = 0; i < width; ++i) {
      T bit = (T)((T)1 << (lsb + i));
      signal = ((value >> i) & 1) ? (T)(signal | bit) : (T)(signal & ~bit);
    }
  } else {
    put_bits(signal.data(), lsb, width, value);
  }
}

template <typename T>
uint64_t get(T& signal, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    return ((uint64_t)signal >> lsb) & (width >= 64 ? ~0ull : ((1ull << width) - 1));
  } else {
    return get_bits(signal.data(), lsb, width);
  }
}

struct Frame {
  uint32_t serial = 0;
  int port = 0;
  int length = 64;
  std::vector<uint8_t> bytes;
  std::vector<int> cells;
  int queue = 0, group = 0, tclass = 0, tag_fmt = 0;
  bool remark_pcp = false, remark_dei = false;
  int color = kGreen;
  bool red_drop = false, cls_drop = false, bad = false, truncated = false;
  int64_t slot = 0;
  int rows_read = 0;
};

struct QueueAdm {
  uint32_t green_alpha = 0, yellow_alpha = 0, green_thresh = 0, yellow_thresh = 0;
};
struct GroupAdm {
  uint32_t green_thresh = 0, yellow_thresh = 0;
};

// A row and the one before it, with the cycles in which a decision may see either.
template <typename Row>
struct Versioned {
  Row now, old;
  int64_t lo = -1, hi = -1;
};

struct CfgOp {
  int table = 0, index = 0;
  uint32_t data[4] = {};
};

struct Port {
  int frame = -1;  // open frame, by serial
  int next_row = 0, rows = 0;
  int64_t earliest_end = 0, row_time = 0, idle_until = 0;
  bool req_valid = false, req_first = false;
  int req_prev = 0, req_bank = 0;
  bool row_valid = false;
  int last_bank = 0;
  std::deque<std::pair<int, int>> reclaims;  // first cell, count
  int64_t last_reclaim = -100;
  int64_t last_slot = -100;

  // Line-rate stand-in: rows wait here after their last word, and may outlive their frame's end.
  struct RowWrite {
    uint32_t serial;
    int row;
    int64_t due;
  };
  std::deque<RowWrite> writes;
  int64_t word_end = 0;  // cycle after the open frame's end word
  int64_t words_in = 0;
};

struct Options {
  std::string test = "traffic";
  std::string lengths = "sweep";
  std::string ready = "always";
  uint64_t seed = 1;
  int cycles = 60000;
  bool trace = false;
};

// Pacer rate at 25 Gb/s in bytes per cycle with 16 fractional bits.
constexpr int64_t kRate25 = 658436;

struct Bench {
  Options opt;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_bufqm> top;
  std::mt19937_64 rng;
  int64_t cycle = 0;
  int64_t checks = 0, failures = 0;

  // STIMULUS CONTROL
  bool sources_on = false;
  bool exhaust = false;
  double tready_prob = 0.7;
  double load = 0.8;
  double bad_prob = 0.1, cls_drop_prob = 0.05, red_prob = 0.15;
  int reserve = 32;
  std::vector<int> queues;
  int forced_length[kPorts];  // 0 for random lengths
  int forced_queue = -1;
  bool forced_bad[kPorts] = {};
  bool line_rate = false;  // one word a cycle on every port, frames back to back
  int jumbo_percent = 0;   // share of 9,600-byte frames in a random mix
  int mix_max = 0;         // random lengths from 64 to this when no length is forced

  // CELL OWNERSHIP
  Owner owner[kCells];
  int owner_frame[kCells];

  // FRAMES AND PORTS
  std::map<uint32_t, Frame> frames;
  std::map<int, uint32_t> frame_by_first;  // first cell of a frame past assembly
  uint32_t next_serial = 1;
  Port ports[kPorts];

  // CLASSIFIER, POLICER AND DECISION EVENTS
  std::map<int64_t, uint32_t> desc_due, pol_due, decide_due;
  std::map<int64_t, uint32_t> reclaim_due;
  std::map<int64_t, int> admit_drop_due, red_drop_due;

  // CONFIGURATION
  Versioned<QueueAdm> qadm[kQueues];
  Versioned<GroupAdm> gadm[kGroups];
  std::deque<CfgOp> cfg_ops;
  bool cfg_active = false, cfg_drop = false;
  int64_t cfg_start = 0;

  // ADMISSION MODEL
  int64_t qgreen[kQueues] = {}, qyellow[kQueues] = {};
  int64_t ggreen[kGroups] = {}, gyellow[kGroups] = {};
  int64_t cells = 0;
  std::deque<std::pair<int64_t, uint32_t>> releases;  // first-beat cycle, frame

  // EGRESS MODEL
  std::deque<uint32_t> waiting[kQueues];  // admitted, not popped
  std::deque<uint32_t> popped, reading, leaving;
  uint32_t tx_frame = 0;
  int tx_beat = 0;

  // COUNTS
  int64_t admitted = 0, refused = 0, refused_cells = 0, red_dropped = 0, cls_dropped = 0, bad_reclaimed = 0;
  int64_t truncated = 0, none_answers = 0, sent = 0, rows_out = 0, cells_taken = 0, ambiguous = 0;
  int64_t resets = 0, rows_in = 0;

  Bench(const Options& o, int argc, char** argv) : opt(o), rng(o.seed) {
    for (auto& l : forced_length) l = 0;
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    top = std::make_unique<Vtb_bufqm>(context.get());
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

  void check(bool ok, const char* what, int64_t expected, int64_t seen) {
    ++checks;
    if (!ok) {
      ++failures;
      if (failures < 40) {
        std::printf("FAIL cycle %lld: %s expected %lld seen %lld\n", (long long)cycle, what,
                    (long long)expected, (long long)seen);
      }
    }
  }

  // OWNERSHIP MOVES
  // Cells given back through a reclaim or read out by the reader may already be on a free list.
  bool returnable(int c) { return owner[c] == kFree || owner[c] == kReclaim || owner[c] == kEgress; }

  void move_cells(Frame& f, Owner from, Owner to, const char* what) {
    for (int c : f.cells) {
      if (owner[c] != from || owner_frame[c] != (int)f.serial) {
        check(false, what, from, owner[c]);
        if (failures < 40) {
          std::printf("  cell %d of frame %u owned by the %s of frame %d\n", c, f.serial, kOwnerName[owner[c]],
                      owner_frame[c]);
        }
      }
      owner[c] = to;
      owner_frame[c] = (int)f.serial;
    }
  }

  int count_owned(Owner who) {
    int n = 0;
    for (int c = 0; c < kCells; ++c) n += owner[c] == who;
    return n;
  }

  // RESET
  void clear_model() {
    for (int c = 0; c < kCells; ++c) {
      owner[c] = kFree;
      owner_frame[c] = -1;
    }
    frames.clear();
    frame_by_first.clear();
    for (auto& p : ports) p = Port();
    desc_due.clear();
    pol_due.clear();
    decide_due.clear();
    reclaim_due.clear();
    admit_drop_due.clear();
    red_drop_due.clear();
    for (auto& q : qadm) q = Versioned<QueueAdm>();
    for (auto& g : gadm) g = Versioned<GroupAdm>();
    cfg_ops.clear();
    cfg_active = false;
    cfg_drop = false;
    std::memset(qgreen, 0, sizeof qgreen);
    std::memset(qyellow, 0, sizeof qyellow);
    std::memset(ggreen, 0, sizeof ggreen);
    std::memset(gyellow, 0, sizeof gyellow);
    cells = 0;
    releases.clear();
    for (auto& w : waiting) w.clear();
    popped.clear();
    reading.clear();
    leaving.clear();
    tx_frame = 0;
    tx_beat = 0;
    wire_open = false;
    gap_in_frame = false;
    could_start = false;
    pacer_credit = 0;
    mac_credit = 0;
    last_tlast = -100;
    read_at.clear();
  }

  void idle_inputs() {
    top->ing_buf_cell_req_valid = 0;
    top->ing_buf_row_valid = 0;
    top->ing_buf_reclaim_valid = 0;
    top->cls_qm_desc_valid = 0;
    top->pol_qm_result_valid = 0;
    top->m_axis_tready = 0;
    std::memset(top->csr_all_cfg_req.data(), 0, sizeof(uint32_t) * 5);
    top->csr_qm_reserve_cells = reserve;
    top->csr_sch_uplink_25g = 1;
  }

  // Pulls the asynchronous reset for a few cycles; the next drive() is cycle 0.
  void reset(int hold) {
    idle_inputs();
    top->rst_n = 1;
    top->eval();
    top->rst_n = 0;
    top->eval();
    for (int i = 0; i < hold; ++i) {
      top->clk = 0;
      top->eval();
      check(!top->m_axis_tvalid && !top->qm_sch_admit_valid && !top->buf_ing_cell_rsp_valid &&
                !top->buf_ing_row_ready,
            "nothing accepted in reset", 0, 1);
      top->clk = 1;
      top->eval();
    }
    top->clk = 0;
    top->rst_n = 1;
    top->eval();
    top->clk = 1;
    top->eval();
    cycle = 0;
    clear_model();
    ++resets;
  }

  // CONFIGURATION
  void queue_cfg(int table, int index, const uint32_t data[4]) {
    CfgOp op;
    op.table = table;
    op.index = index;
    std::memcpy(op.data, data, sizeof op.data);
    cfg_ops.push_back(op);
  }

  void set_queue_adm(int q, const QueueAdm& row) {
    uint32_t d[4] = {};
    put_bits(d, 0, 4, row.green_alpha);
    put_bits(d, 4, 4, row.yellow_alpha);
    put_bits(d, 8, 21, row.green_thresh);
    put_bits(d, 29, 21, row.yellow_thresh);
    queue_cfg(kTblQueueAdm, q, d);
  }

  void set_group_adm(int g, const GroupAdm& row) {
    uint32_t d[4] = {};
    put_bits(d, 0, 21, row.green_thresh);
    put_bits(d, 21, 21, row.yellow_thresh);
    queue_cfg(kTblGroupAdm, g, d);
  }

  void set_queue_sch(int q, int quantum, int level) {
    uint32_t d[4] = {};
    put_bits(d, 0, 14, quantum);
    put_bits(d, 14, 3, level);
    queue_cfg(kTblQueueSch, q, d);
  }

  // A row may be seen old or new from the cycle its request is presented to eight cycles after the
  // acknowledgement.
  void cfg_acked(const CfgOp& op) {
    if (op.table == kTblQueueAdm) {
      auto& v = qadm[op.index];
      v.old = v.now;
      v.now.green_alpha = (uint32_t)get_bits(op.data, 0, 4);
      v.now.yellow_alpha = (uint32_t)get_bits(op.data, 4, 4);
      v.now.green_thresh = (uint32_t)get_bits(op.data, 8, 21);
      v.now.yellow_thresh = (uint32_t)get_bits(op.data, 29, 21);
      v.lo = cfg_start;
      v.hi = cycle + 8;
    } else if (op.table == kTblGroupAdm) {
      auto& v = gadm[op.index];
      v.old = v.now;
      v.now.green_thresh = (uint32_t)get_bits(op.data, 0, 21);
      v.now.yellow_thresh = (uint32_t)get_bits(op.data, 21, 21);
      v.lo = cfg_start;
      v.hi = cycle + 8;
    }
  }

  void drive_cfg() {
    uint32_t* req = top->csr_all_cfg_req.data();
    if (cfg_drop) {
      std::memset(req, 0, sizeof(uint32_t) * 5);
      cfg_drop = false;
      return;
    }
    if (!cfg_active && !cfg_ops.empty()) {
      const CfgOp& op = cfg_ops.front();
      std::memset(req, 0, sizeof(uint32_t) * 5);
      for (int w = 0; w < 4; ++w) put_bits(req, 32 * w, 32, op.data[w]);
      put_bits(req, 128, 16, op.index);
      put_bits(req, 144, 4, op.table);
      put_bits(req, 148, 1, 1);
      put_bits(req, 149, 1, 1);
      cfg_active = true;
      cfg_start = cycle;
    }
  }

  void observe_cfg() {
    bool qm_ack = get_bits(top->qm_csr_cfg_rsp.data(), 129, 1);
    bool sch_ack = get_bits(top->sch_csr_cfg_rsp.data(), 129, 1);
    if (!qm_ack && !sch_ack) return;
    check(cfg_active, "acknowledgement with a request", 1, 0);
    if (!cfg_active) return;
    const CfgOp& op = cfg_ops.front();
    int want_owner = op.table == kTblQueueSch ? 1 : 0;
    check((sch_ack ? 1 : 0) == want_owner && !(qm_ack && sch_ack), "table owner", want_owner, sch_ack);
    const uint32_t* rsp = qm_ack ? top->qm_csr_cfg_rsp.data() : top->sch_csr_cfg_rsp.data();
    check(!get_bits(rsp, 128, 1), "table write error", 0, 1);
    cfg_acked(op);
    cfg_ops.pop_front();
    cfg_active = false;
    cfg_drop = true;
  }

  bool init_done() {
    return get_bits(top->qm_csr_cfg_rsp.data(), 130, 1) && get_bits(top->sch_csr_cfg_rsp.data(), 130, 1);
  }

  void configure() {
    // Every queue gets a scheduling row before its admission row, so nothing is admitted at quantum 0.
    for (int q : queues) set_queue_sch(q, pick(kMaxLength, 16000), pick(0, 7));
    for (int g = 0; g < 4; ++g) {
      GroupAdm row;
      row.green_thresh = g == 3 ? pick(20000, 60000) : (1u << 21) - 1;
      row.yellow_thresh = g == 3 ? pick(5000, 20000) : (1u << 21) - 1;
      set_group_adm(g, row);
    }
    for (size_t i = 0; i < queues.size(); ++i) {
      QueueAdm row;
      if (i % 3 == 2) {
        row.green_alpha = pick(1, 6);
        row.yellow_alpha = pick(0, 3);
        row.green_thresh = pick(4000, 40000);
        row.yellow_thresh = pick(1000, 15000);
      } else {
        row.green_alpha = 15;
        row.yellow_alpha = pick(10, 14);
        row.green_thresh = (1u << 21) - 1;
        row.yellow_thresh = (1u << 21) - 1;
      }
      set_queue_adm(queues[i], row);
    }
  }

  // INGRESS STAND-IN
  void open_frame(int p) {
    Frame f;
    f.serial = next_serial++;
    f.port = p;
    double r = uniform();
    if (forced_length[p] > 0) {
      f.length = forced_length[p];
    } else if (mix_max > 0) {
      f.length = pick(0, 99) < jumbo_percent ? kMaxLength : pick(64, mix_max);
    } else if (exhaust) {
      f.length = r < 0.5 ? pick(64, 512) : pick(1000, kMaxLength);
    } else if (r < 0.2) {
      f.length = 64;
    } else if (r < 0.93) {
      f.length = pick(64, 1518);
    } else {
      f.length = pick(1519, kMaxLength);
    }
    f.queue = queues[pick(0, (int)queues.size() - 1)];
    f.tclass = pick(0, 7);
    f.tag_fmt = pick(0, 3);
    f.remark_pcp = uniform() < 0.5;
    f.remark_dei = uniform() < 0.5;
    f.bad = forced_length[p] > 0 ? forced_bad[p] : uniform() < bad_prob;
    f.cls_drop = forced_length[p] > 0 ? false : uniform() < cls_drop_prob;
    if (exhaust) {
      f.queue = queues[3 * pick(0, (int)queues.size() / 3 - 1) + pick(0, 1)];
      f.bad = false;
      f.cls_drop = false;
    }
    if (forced_queue >= 0) f.queue = forced_queue;
    f.group = f.queue % 4;
    double c = uniform();
    f.color = c < red_prob ? kRed : (c < 0.5 ? kYellow : kGreen);
    f.red_drop = f.color == kRed && uniform() < 0.5;
    if ((exhaust || forced_length[p] > 0) && f.red_drop) f.color = kYellow;
    if (f.color != kRed) f.red_drop = false;
    f.bytes.resize(f.length);
    for (auto& b : f.bytes) b = (uint8_t)pick(0, 255);
    for (int i = 0; i < 4; ++i) f.bytes[i] = (uint8_t)(f.serial >> (24 - 8 * i));
    Port& port = ports[p];
    port.frame = (int)f.serial;
    port.next_row = 0;
    port.rows = (f.length + kRowBytes - 1) / kRowBytes;
    port.earliest_end = cycle + (f.length + 3) / 4;  // one word a cycle
    port.row_time = cycle;
    if (line_rate) {
      // Word w arrives in cycle open + w, and a row can be written in the cycle after its last word.
      int words = (f.length + 3) / 4;
      port.word_end = cycle + words;
      port.words_in += words;
      for (int r = 0; r < port.rows; ++r) {
        port.writes.push_back({f.serial, r, cycle + std::min(8 * (r + 1), words)});
      }
    }
    frames[f.serial] = std::move(f);
  }

  // The frame slot follows the end word, which the line-rate stand-in passes before its last row
  // is written.
  void close_frame(int p, int64_t end_word = -1) {
    Port& port = ports[p];
    Frame& f = frames[port.frame];
    port.frame = -1;
    if (end_word < 0) end_word = cycle;
    bool busy_port = forced_length[p] > 0 || exhaust || uniform() < load;
    port.idle_until = line_rate ? cycle : cycle + (busy_port ? pick(0, 4) : pick(10, 200));
    if (f.truncated || f.bad) {
      if (!f.cells.empty()) port.reclaims.push_back({f.cells.front(), (int)f.cells.size()});
      if (f.bad && !f.truncated) ++bad_reclaimed;
      if (f.cells.empty()) frames.erase(f.serial);
      return;
    }
    // Frame slot, then the classifier and policer at their fixed offsets.
    int64_t slot = end_word + 4;
    while (slot % 16 != 4 * p) ++slot;
    check(slot >= port.last_slot + 16, "one frame per port slot", port.last_slot + 16, slot);
    port.last_slot = slot;
    f.slot = slot;
    move_cells(f, kAssembly, kDecision, "descriptor issued for cells in assembly");
    frame_by_first[f.cells.front()] = f.serial;
    desc_due[slot + 2] = f.serial;
    if (!f.cls_drop) pol_due[slot + 10] = f.serial;
    decide_due[slot + 12] = f.serial;
  }

  // LINE-RATE INGRESS STAND-IN
  // Frames follow each other with no idle word. Cells are asked for as soon as the frame needs
  // another, and rows are written in order once their last word is in and their cell is known.
  void drive_line_port(int p) {
    Port& port = ports[p];
    if (port.frame >= 0 && cycle >= port.word_end) {
      Frame& f = frames[port.frame];
      int needed = (f.length + kCellBytes - 1) / kCellBytes;
      bool cells_known = f.truncated || (int)f.cells.size() == needed;
      check(cells_known, "every cell answered by the end word", needed, f.cells.size());
      // A truncated frame's rows are never written, so its reclaim cannot overtake them.
      if (f.truncated) {
        while (!port.writes.empty() && port.writes.back().serial == f.serial) port.writes.pop_back();
      }
      close_frame(p, port.word_end - 1);
    }
    if (port.frame < 0 && sources_on) open_frame(p);

    if (port.frame >= 0 && !port.req_valid) {
      Frame& f = frames[port.frame];
      int needed = (f.length + kCellBytes - 1) / kCellBytes;
      if (!f.truncated && (int)f.cells.size() < needed) {
        port.req_valid = true;
        port.req_first = f.cells.empty();
        port.req_prev = f.cells.empty() ? 0 : f.cells.back();
        port.req_bank = port.req_first ? pick(0, 1) : 1 - port.last_bank;
      }
    }

    port.row_valid = false;
    if (!port.writes.empty()) {
      const Port::RowWrite& w = port.writes.front();
      auto it = frames.find(w.serial);
      check(it != frames.end(), "row of a known frame", 1, 0);
      if (it != frames.end() && cycle >= w.due && w.row / kRowsPerCell < (int)it->second.cells.size()) {
        port.row_valid = true;
      }
    }
  }

  void drive_port(int p) {
    Port& port = ports[p];
    if (line_rate) {
      drive_line_port(p);
    } else {
      drive_ingress_port(p);
    }

    put(top->ing_buf_cell_req_valid, p, 1, port.req_valid);
    put(top->ing_buf_cell_req, kCellReqW * p, 1, port.req_bank);
    put(top->ing_buf_cell_req, kCellReqW * p + 1, 13, port.req_prev);
    put(top->ing_buf_cell_req, kCellReqW * p + 14, 1, port.req_first);

    put(top->ing_buf_row_valid, p, 1, port.row_valid);
    if (port.row_valid) {
      uint32_t serial = line_rate ? port.writes.front().serial : (uint32_t)port.frame;
      int row = line_rate ? port.writes.front().row : port.next_row;
      const Frame& f = frames[serial];
      int base = kRowW * p;
      uint32_t* w = top->ing_buf_row.data();
      for (int k = 0; k < kRowBytes; ++k) {
        int index = kRowBytes * row + k;
        put_bits(w, base + 8 * k, 8, index < f.length ? f.bytes[index] : 0);
      }
      put_bits(w, base + 256, 2, row % kRowsPerCell);
      put_bits(w, base + 258, 13, f.cells[row / kRowsPerCell]);
    }

    drive_reclaim(p);
  }

  void drive_ingress_port(int p) {
    Port& port = ports[p];
    if (port.frame < 0 && sources_on && cycle >= port.idle_until) open_frame(p);

    // Cell request, row write and frame end
    port.row_valid = false;
    if (port.frame >= 0) {
      Frame& f = frames[port.frame];
      if (!port.req_valid && !f.truncated && port.next_row < port.rows &&
          port.next_row / kRowsPerCell >= (int)f.cells.size()) {
        port.req_valid = true;
        port.req_first = f.cells.empty();
        port.req_prev = f.cells.empty() ? 0 : f.cells.back();
        port.req_bank = port.req_first ? pick(0, 1) : 1 - port.last_bank;
      }
      bool stored = f.truncated || port.next_row == port.rows;
      if (stored && !port.req_valid && cycle >= port.earliest_end) {
        close_frame(p);
      } else if (!f.truncated && port.next_row < port.rows && port.next_row / kRowsPerCell < (int)f.cells.size() &&
                 cycle >= port.row_time) {
        port.row_valid = true;
      }
    }
  }

  // Reclaim pulses at least four cycles apart
  void drive_reclaim(int p) {
    Port& port = ports[p];
    bool pulse = !port.reclaims.empty() && cycle >= port.last_reclaim + 4;
    put(top->ing_buf_reclaim_valid, p, 1, pulse);
    if (pulse) {
      auto [first, count] = port.reclaims.front();
      port.reclaims.pop_front();
      port.last_reclaim = cycle;
      if (opt.trace) std::printf("%lld: port %d reclaim cell %d count %d\n", (long long)cycle, p, first, count);
      put(top->ing_buf_reclaim, kReclaimW * p, 8, count);
      put(top->ing_buf_reclaim, kReclaimW * p + 8, 13, first);
      uint32_t serial = (uint32_t)owner_frame[first];
      auto it = frames.find(serial);
      check(it != frames.end(), "reclaimed frame known", 1, 0);
      if (it != frames.end()) {
        move_cells(it->second, kAssembly, kReclaim, "ingress reclaim of cells in assembly");
        frames.erase(it);
      }
    }
  }

  void observe_port(int p) {
    Port& port = ports[p];
    if (get(top->buf_ing_cell_rsp_valid, p, 1)) {
      check(port.req_valid, "answer to a request", 1, 0);
      bool none = get(top->buf_ing_cell_rsp, kCellRspW * p + 13, 1);
      int c = (int)get(top->buf_ing_cell_rsp, kCellRspW * p, 13);
      port.req_valid = false;
      Frame* f = port.frame >= 0 ? &frames[port.frame] : nullptr;
      if (none) {
        ++none_answers;
        if (f && !f->truncated) {
          f->truncated = true;
          ++truncated;
        }
      } else {
        check(c < kCells, "cell index in range", kCells, c);
        if (c < kCells) {
          if (!returnable(c)) {
            check(false, "cell handed out while owned", kFree, owner[c]);
            if (failures < 40) {
              std::printf("  cell %d still held by the %s of frame %d\n", c, kOwnerName[owner[c]],
                          owner_frame[c]);
            }
          }
          owner[c] = kAssembly;
          owner_frame[c] = f ? (int)f->serial : -2;
          ++cells_taken;
          if (f) {
            f->cells.push_back(c);
            port.last_bank = c & 1;
          }
        }
      }
    }
    if (port.row_valid && get(top->buf_ing_row_ready, p, 1)) {
      if (line_rate) {
        ++rows_in;
        port.writes.pop_front();
      } else {
        ++port.next_row;
        port.row_time = cycle + 1 + (uniform() < 0.5 ? 0 : pick(1, 8));
      }
    }
  }

  // CLASSIFIER AND POLICER STAND-IN
  void drive_classifier() {
    top->cls_qm_desc_valid = 0;
    top->pol_qm_result_valid = 0;
    auto d = desc_due.find(cycle);
    if (d != desc_due.end()) {
      const Frame& f = frames[d->second];
      uint32_t* w = top->cls_qm_desc.data();
      std::memset(w, 0, sizeof(uint32_t) * 3);
      put_bits(w, 0, 8, f.cells.size());
      put_bits(w, 8, 13, f.cells.front());
      put_bits(w, 21, 14, f.length);
      put_bits(w, 35, 2, f.tag_fmt);
      put_bits(w, 37, 1, f.remark_dei);
      put_bits(w, 38, 1, f.remark_pcp);
      put_bits(w, 39, 3, f.tclass);
      put_bits(w, 42, 5, f.group);
      put_bits(w, 47, 8, f.queue);
      put_bits(w, 55, 2, f.port);
      put_bits(w, 57, 12, pick(0, 4095));
      put_bits(w, 69, 1, f.cls_drop);
      top->cls_qm_desc_valid = 1;
      desc_due.erase(d);
    }
    auto r = pol_due.find(cycle);
    if (r != pol_due.end()) {
      const Frame& f = frames[r->second];
      top->pol_qm_result_valid = 1;
      top->pol_qm_result = (uint8_t)((f.color << 1) | (f.red_drop ? 1 : 0));
      pol_due.erase(r);
    }
  }

  // ADMISSION MODEL
  bool admits(const Frame& f, const QueueAdm& qa, const GroupAdm& ga) {
    int64_t limit = kCells - reserve;
    int64_t n = f.cells.size();
    int64_t avail = std::max<int64_t>(0, limit - cells);
    int64_t free_bytes = (int64_t)kCellBytes * avail;
    bool yellow = f.color != kGreen;
    int64_t q = qgreen[f.queue] + qyellow[f.queue];
    int64_t g = ggreen[f.group] + gyellow[f.group];
    int64_t length = f.length;
    bool ok = cells + n <= limit;
    ok = ok && q + length <= qa.green_thresh && g + length <= ga.green_thresh;
    uint32_t alpha = yellow ? qa.yellow_alpha : qa.green_alpha;
    ok = ok && q + length <= ((free_bytes << alpha) >> 4);
    if (yellow) ok = ok && qyellow[f.queue] + length <= qa.yellow_thresh && gyellow[f.group] + length <= ga.yellow_thresh;
    return ok;
  }

  void apply_releases() {
    while (!releases.empty() && releases.front().first <= cycle - 4) {
      const Frame& f = frames[releases.front().second];
      bool yellow = f.color != kGreen;
      (yellow ? qyellow : qgreen)[f.queue] -= f.length;
      (yellow ? gyellow : ggreen)[f.group] -= f.length;
      cells -= f.cells.size();
      releases.pop_front();
    }
  }

  void decide() {
    auto it = decide_due.find(cycle);
    if (it == decide_due.end()) return;
    uint32_t serial = it->second;
    decide_due.erase(it);
    Frame& f = frames[serial];
    bool seen = top->qm_sch_admit_valid;
    if (f.cls_drop || (f.color == kRed && f.red_drop)) {
      check(!seen, "no admission for a dropped frame", 0, 1);
      reclaim_due[cycle + 1] = serial;
      if (f.cls_drop) {
        ++cls_dropped;
      } else {
        red_drop_due[cycle + 1] = 1;
        ++red_dropped;
      }
      return;
    }
    auto& qv = qadm[f.queue];
    auto& gv = gadm[f.group];
    bool q_open = cycle >= qv.lo && cycle <= qv.hi;
    bool g_open = cycle >= gv.lo && cycle <= gv.hi;
    bool want = admits(f, qv.now, gv.now);
    bool differs = (q_open && admits(f, qv.old, gv.now) != want) || (g_open && admits(f, qv.now, gv.old) != want) ||
                   (q_open && g_open && admits(f, qv.old, gv.old) != want);
    if (differs) {
      ++ambiguous;
      want = seen;
    }
    check(seen == want, "admission decision", want, seen);
    if (seen) {
      uint32_t word = top->qm_sch_admit;
      check((int)(word >> 14) == f.queue, "admitted queue", f.queue, word >> 14);
      check((int)(word & 0x3FFF) == f.length, "admitted length", f.length, word & 0x3FFF);
      bool yellow = f.color != kGreen;
      (yellow ? qyellow : qgreen)[f.queue] += f.length;
      (yellow ? gyellow : ggreen)[f.group] += f.length;
      cells += f.cells.size();
      move_cells(f, kDecision, kQueued, "admission of cells in the decision path");
      waiting[f.queue].push_back(serial);
      ++admitted;
      return;
    }
    reclaim_due[cycle + 1] = serial;
    admit_drop_due[cycle + 1] = 1;
    ++refused;
    if (cells + (int64_t)f.cells.size() > kCells - reserve) ++refused_cells;
  }

  void observe_decisions() {
    apply_releases();
    bool expected = decide_due.count(cycle) != 0;
    decide();
    if (!expected) check(!top->qm_sch_admit_valid, "admission without a decision", 0, 1);

    // Reclaim and drop pulses in A + 1
    auto r = reclaim_due.find(cycle);
    bool pulse = top->qm_buf_reclaim_valid;
    check(pulse == (r != reclaim_due.end()), "queue manager reclaim pulse", r != reclaim_due.end(), pulse);
    if (pulse && r != reclaim_due.end()) {
      Frame& f = frames[r->second];
      uint32_t word = top->qm_buf_reclaim;
      check((int)(word >> 8) == f.cells.front(), "reclaimed first cell", f.cells.front(), word >> 8);
      check((int)(word & 0xFF) == (int)f.cells.size(), "reclaimed cell count", f.cells.size(), word & 0xFF);
      move_cells(f, kDecision, kReclaim, "queue manager reclaim of cells in the decision path");
      if (opt.trace) std::printf("%lld: queue manager reclaim count %zu\n", (long long)cycle, f.cells.size());
      frame_by_first.erase(f.cells.front());
      frames.erase(r->second);
    }
    if (r != reclaim_due.end()) reclaim_due.erase(r);
    bool admit_drop = admit_drop_due.erase(cycle) != 0;
    bool red_drop = red_drop_due.erase(cycle) != 0;
    check(top->qm_csr_admit_drop == admit_drop, "admission drop pulse", admit_drop, top->qm_csr_admit_drop);
    check(top->qm_csr_red_drop == red_drop, "red drop pulse", red_drop, top->qm_csr_red_drop);
  }

  // EGRESS
  Frame* frame_at(int first_cell, const char* what) {
    auto it = frame_by_first.find(first_cell);
    check(it != frame_by_first.end(), what, first_cell, -1);
    if (it == frame_by_first.end()) return nullptr;
    return &frames[it->second];
  }

  void observe_egress() {
    // Pop: the oldest admitted frame of its queue
    if (top->qm_sch_pop_valid) {
      uint64_t d = top->qm_sch_pop_desc;
      int first = (int)((d >> 8) & 0x1FFF);
      int queue = (int)((d >> 49) & 0xFF);
      check(queue < kQueues && !waiting[queue].empty(), "pop of a queue holding frames", 1, 0);
      Frame* f = frame_at(first, "popped frame known");
      if (f && queue < kQueues && !waiting[queue].empty()) {
        check(waiting[queue].front() == f->serial, "pop in admission order", waiting[queue].front(), f->serial);
        check(f->queue == queue, "popped queue", f->queue, queue);
        check((int)(d & 0xFF) == (int)f->cells.size(), "popped cell count", f->cells.size(), d & 0xFF);
        check((int)((d >> 21) & 0x3FFF) == f->length, "popped length", f->length, (d >> 21) & 0x3FFF);
        check((int)((d >> 42) & 3) == f->color, "popped color", f->color, (d >> 42) & 3);
        check((int)((d >> 44) & 0x1F) == f->group, "popped group", f->group, (d >> 44) & 0x1F);
        waiting[queue].pop_front();
        popped.push_back(f->serial);
      }
    }

    // Read command: cells move to the reader
    if (top->sch_buf_read_valid && top->buf_sch_read_ready) {
      uint32_t cmd = top->sch_buf_read;
      int first = (int)(cmd >> 14);
      int length = (int)(cmd & 0x3FFF);
      check(!popped.empty(), "read command after a pop", 1, 0);
      Frame* f = frame_at(first, "read frame known");
      if (f && !popped.empty()) {
        check(popped.front() == f->serial, "read in selection order", popped.front(), f->serial);
        check(length == f->length, "read length", f->length, length);
        popped.pop_front();
        move_cells(*f, kQueued, kEgress, "read command for cells not queued");
        reading.push_back(f->serial);
        leaving.push_back(f->serial);
        read_at[f->serial] = cycle;
      }
    }

    // Rows read from the buffer
    if (top->buf_sch_row_valid && top->sch_buf_row_ready) {
      ++rows_out;
      check(!reading.empty(), "row with a read command", 1, 0);
      if (!reading.empty()) {
        Frame& f = frames[reading.front()];
        int rows = (f.length + kRowBytes - 1) / kRowBytes;
        int r = f.rows_read++;
        uint32_t* w = top->buf_sch_row.data();
        int bad_bytes = 0;
        for (int k = 0; k < kRowBytes; ++k) {
          int index = kRowBytes * r + k;
          if (index < f.length && (uint8_t)get_bits(w, 8 * k, 8) != f.bytes[index]) ++bad_bytes;
        }
        check(bad_bytes == 0, "row bytes from the buffer", 0, bad_bytes);
        if (bad_bytes && failures < 40) std::printf("  frame %u row %d of %d\n", f.serial, r, rows);
        bool last = get_bits(w, 256, 1);
        check(last == (r == rows - 1), "last row flag", r == rows - 1, last);
        if (r == rows - 1) reading.pop_front();
      }
    }
  }

  uint8_t expected_byte(const Frame& f, int index) {
    uint8_t b = f.bytes[index];
    if (index != 14 || f.tag_fmt == 0) return b;
    if (f.remark_pcp) b = (uint8_t)((b & 0x1F) | (f.tclass << 5));
    if (f.color == kRed) {
      b |= 0x10;
    } else if (f.remark_dei) {
      b = (uint8_t)((b & ~0x10) | (f.color == kYellow ? 0x10 : 0));
    }
    return b;
  }

  void observe_uplink() {
    if (!(top->m_axis_tvalid && top->m_axis_tready)) return;
    uint32_t* data = top->m_axis_tdata.data();
    if (tx_frame == 0) {
      uint32_t serial = 0;
      for (int i = 0; i < 4; ++i) serial = (serial << 8) | (uint32_t)get_bits(data, 8 * i, 8);
      check(!leaving.empty(), "frame on the uplink after its read command", 1, 0);
      if (leaving.empty()) return;
      check(serial == leaving.front(), "frame leaves in selection order", leaving.front(), serial);
      tx_frame = leaving.front();
      leaving.pop_front();
      tx_beat = 0;
      Frame& f = frames[tx_frame];
      releases.push_back({cycle, tx_frame});
    }
    Frame& f = frames[tx_frame];
    int out_length = f.length - 4;
    int beats = (out_length + 15) / 16;
    int bad_bytes = 0;
    int present = std::min(16, out_length - 16 * tx_beat);
    for (int i = 0; i < present; ++i) {
      if ((uint8_t)get_bits(data, 8 * i, 8) != expected_byte(f, 16 * tx_beat + i)) ++bad_bytes;
    }
    check(bad_bytes == 0, "uplink bytes", 0, bad_bytes);
    if (bad_bytes && failures < 40) std::printf("  frame %u beat %d of %d\n", f.serial, tx_beat, beats);
    bool last = tx_beat == beats - 1;
    uint32_t keep = last ? (present == 16 ? 0xFFFF : (1u << present) - 1) : 0xFFFF;
    check(top->m_axis_tkeep == keep, "tkeep", keep, top->m_axis_tkeep);
    check(top->m_axis_tlast == last, "tlast", last, top->m_axis_tlast);
    ++tx_beat;
    if (last) {
      ++sent;
      tx_frame = 0;
    }
  }

  // LINE MONITOR
  // Every cycle: no tvalid gap inside a frame, the pacer credit, and first beats that came later than
  // the pacer allowed while a frame was read and the wire was free.
  bool mac_ready = false;  // tready from a 25 Gb/s MAC instead of always high
  int64_t mac_credit = 0;
  bool wire_open = false, gap_in_frame = false, could_start = false;
  int64_t pacer_credit = 0, last_tlast = -100;
  int64_t gap_cycles = 0, gap_frames = 0, late_starts = 0;
  std::vector<std::pair<int64_t, int>> starts;  // first-beat cycle, length
  std::map<uint32_t, int64_t> read_at;          // read command cycle of each frame

  void drive_ready() {
    if (mac_ready) {
      mac_credit = std::min<int64_t>(mac_credit + kRate25, int64_t(16) << 16);
      top->m_axis_tready = mac_credit >= 0;
    } else {
      top->m_axis_tready = uniform() < tready_prob;
    }
  }

  void observe_line() {
    bool tvalid = top->m_axis_tvalid, tready = top->m_axis_tready, tlast = top->m_axis_tlast;
    if (wire_open && !tvalid) {
      ++gap_cycles;
      if (!gap_in_frame) {
        ++gap_frames;
        check(false, "tvalid high from a frame's first beat to its tlast beat", 1, 0);
      }
      gap_in_frame = true;
    }
    if (tvalid) wire_open = !(tready && tlast);
    if (!wire_open) gap_in_frame = false;

    int64_t debit = 0;
    bool first = tvalid && tready && tx_frame == 0 && !leaving.empty();
    if (first) {
      int length = frames[leaving.front()].length;
      debit = (int64_t)(length + 20) << 16;
      if (could_start && sources_on && line_rate && !mac_ready) {
        ++late_starts;
        if (late_starts < 10) std::printf("late first beat at cycle %lld, length %d\n", (long long)cycle, length);
      }
      if (sources_on) starts.push_back({cycle, length});
    }
    if (mac_ready && tvalid && tready) {
      int out = tx_frame == 0 ? 0 : frames[tx_frame].length - 4;
      int beat = tx_frame == 0 ? 0 : tx_beat;
      if (first) out = frames[leaving.front()].length - 4;
      int bytes = std::min(16, out - 16 * beat);
      mac_credit -= (int64_t)(bytes + (tlast ? 24 : 0)) << 16;
    }
    // A frame read while the uplink is idle can start two cycles after its read command at the
    // earliest, as the interface note allows.
    if (tvalid && tready && tlast) last_tlast = cycle;
    could_start = tready && pacer_credit >= 0 && tx_frame == 0 && !first && last_tlast < cycle &&
                  !leaving.empty() && cycle >= read_at[leaving.front()] + 2;
    if (first) read_at.erase(leaving.front());
    pacer_credit = std::min<int64_t>(kRate25, pacer_credit + kRate25 - debit);
  }

  // Frames that left are dropped from the model once their release has been applied.
  void retire() {
    while (!retired.empty() && retired.front().first <= cycle - 8) {
      auto it = frames.find(retired.front().second);
      if (it != frames.end() && it->second.rows_read == (it->second.length + kRowBytes - 1) / kRowBytes) {
        auto first = frame_by_first.find(it->second.cells.front());
        if (first != frame_by_first.end() && first->second == it->first) frame_by_first.erase(first);
        frames.erase(it);
      }
      retired.pop_front();
    }
  }
  std::deque<std::pair<int64_t, uint32_t>> retired;

  // FREE COUNT BOUNDS
  void observe_free_count() {
    if ((cycle & 63) != 0) return;
    int held = count_owned(kAssembly) + count_owned(kDecision) + count_owned(kQueued);
    int free_now = count_owned(kFree);
    int seen = (int)top->buf_csr_free_cells;
    check(seen <= kCells - held + 2, "free cells at most the cells not held", kCells - held, seen);
    check(seen >= free_now - 2, "free cells at least the cells never taken", free_now, seen);
  }

  // ONE CYCLE
  void tick() {
    drive_cfg();
    for (int p = 0; p < kPorts; ++p) drive_port(p);
    drive_classifier();
    drive_ready();
    top->csr_qm_reserve_cells = reserve;
    top->clk = 0;
    top->eval();

    if (opt.trace && line_rate) {
      std::printf("%lld:", (long long)cycle);
      for (int p = 0; p < kPorts; ++p) {
        bool valid = get(top->ing_buf_row_valid, p, 1), ready = get(top->buf_ing_row_ready, p, 1);
        int bank = (int)get(top->ing_buf_row, kRowW * p + 258, 1);
        std::printf(" %c%d", valid ? (ready ? 'W' : 'w') : '.', bank);
      }
      std::printf(" rd %d/%d tv %d\n", (int)top->buf_sch_row_valid, (int)top->sch_buf_row_ready,
                  (int)top->m_axis_tvalid);
    }
    for (int p = 0; p < kPorts; ++p) observe_port(p);
    observe_cfg();
    observe_decisions();
    uint32_t before = tx_frame;
    observe_egress();
    observe_line();
    observe_uplink();
    if (before != 0 && tx_frame == 0) retired.push_back({cycle, before});
    retire();
    observe_free_count();

    top->clk = 1;
    top->eval();
    ++cycle;
  }

  void run(int n) {
    for (int i = 0; i < n; ++i) tick();
  }

  bool busy() {
    if (!cfg_ops.empty() || cfg_active) return true;
    for (auto& p : ports) {
      if (p.frame >= 0 || !p.reclaims.empty() || p.req_valid) return true;
    }
    if (!desc_due.empty() || !decide_due.empty() || !reclaim_due.empty()) return true;
    if (!popped.empty() || !reading.empty() || !leaving.empty() || tx_frame != 0) return true;
    for (auto& w : waiting) {
      if (!w.empty()) return true;
    }
    return false;
  }

  void drain() {
    sources_on = false;
    mac_ready = false;
    tready_prob = 0.8;
    int64_t guard = 0;
    while (busy() && guard < 400000) {
      tick();
      ++guard;
    }
    check(!busy(), "traffic drained", 0, 1);
    run(400);
  }

  void wait_init() {
    int waited = 0;
    while (!init_done() && waited < 10000) {
      tick();
      ++waited;
    }
    check(init_done(), "tables cleared", 1, 0);
  }

  // END OF RUN: every cell free, then every cell handed out exactly once
  void final_checks() {
    for (int c = 0; c < kCells; ++c) {
      if (!returnable(c)) {
        check(false, "cell still held after the drain", kFree, owner[c]);
        if (failures < 40) std::printf("  cell %d held by the %s of frame %d\n", c, kOwnerName[owner[c]], owner_frame[c]);
      }
      owner[c] = kFree;
    }
    check((int)top->buf_csr_free_cells == kCells, "free cells after the drain", kCells, top->buf_csr_free_cells);

    std::vector<int> seen(kCells, 0);
    int handed = 0;
    bool none_seen = false;
    int64_t guard = 0;
    while (!none_seen && guard < 8L * kCells + 100) {
      put(top->ing_buf_cell_req_valid, 0, 1, 1);
      put(top->ing_buf_cell_req, 0, 1, handed & 1);
      put(top->ing_buf_cell_req, 1, 13, 0);
      put(top->ing_buf_cell_req, 14, 1, 1);
      top->m_axis_tready = 1;
      top->clk = 0;
      top->eval();
      if (get(top->buf_ing_cell_rsp_valid, 0, 1)) {
        if (get(top->buf_ing_cell_rsp, 13, 1)) {
          none_seen = true;
        } else {
          int c = (int)get(top->buf_ing_cell_rsp, 0, 13);
          if (c < kCells) ++seen[c];
          ++handed;
        }
      }
      top->clk = 1;
      top->eval();
      ++cycle;
      ++guard;
    }
    top->ing_buf_cell_req_valid = 0;
    int twice = 0, missing = 0;
    for (int c = 0; c < kCells; ++c) {
      twice += seen[c] > 1;
      missing += seen[c] == 0;
    }
    check(none_seen, "none answered once every cell is taken", 1, 0);
    check(handed == kCells, "cells handed out before none", kCells, handed);
    check(twice == 0, "cells handed out twice", 0, twice);
    check(missing == 0, "cells never handed out", 0, missing);
  }

  // TEST
  void pick_queues() {
    queues.clear();
    std::set<int> used;
    while (used.size() < 12) used.insert(pick(0, kQueues - 1));
    queues.assign(used.begin(), used.end());
  }

  void set_reserve(int cells_held_back) {
    bool was_on = sources_on;
    sources_on = false;
    int64_t guard = 0;
    while (guard < 20000) {
      bool open = !decide_due.empty();
      for (auto& p : ports) open = open || p.frame >= 0;
      if (!open) break;
      tick();
      ++guard;
    }
    run(16);
    reserve = cells_held_back;
    run(16);
    sources_on = was_on;
  }

  void traffic_phases(int cycles) {
    sources_on = true;
    exhaust = false;
    tready_prob = 0.7;
    run(cycles / 3);

    // Uplink stalled and frames only for queues limited by cells. The reserve is raised first so that
    // admission runs out of cells soon, then dropped to zero so that the buffer itself runs out. It only
    // changes while no decision is pending, so the model never has to guess its timing.
    int saved_reserve = reserve;
    exhaust = true;
    tready_prob = 0.0;
    set_reserve(reserve);
    set_reserve((int)std::clamp<int64_t>(kCells - cells - kCells / 32, 0, kCells - 1));
    int64_t cells_before = refused_cells;
    int64_t guard = 0;
    while (refused_cells - cells_before < 20 && guard < 50000) {
      tick();
      ++guard;
    }
    check(refused_cells > cells_before, "refusals for lack of cells", 1, 0);

    set_reserve(0);
    int64_t none_before = none_answers;
    guard = 0;
    while (none_answers - none_before < 20 && guard < 150000) {
      tick();
      ++guard;
    }
    check(none_answers > none_before, "buffer exhausted", 1, 0);
    run(500);
    set_reserve(saved_reserve);
    exhaust = false;
    tready_prob = 0.95;
    run(cycles / 6);
    tready_prob = 0.5;
    run(cycles / 6);
  }

  // One port frees a jumbo chain through the walker while the others send minimum frames that
  // admission refuses, so the queue manager's reclaims arrive every four to sixteen cycles.
  void test_reclaim_burst() {
    reserve = kCells / 8;
    pick_queues();
    reset(4);
    configure();
    int refuse_queue = queues.front();
    set_queue_adm(refuse_queue, QueueAdm());
    wait_init();
    run(50);
    forced_queue = refuse_queue;
    forced_length[0] = kMaxLength;
    forced_bad[0] = true;
    for (int p = 1; p < kPorts; ++p) forced_length[p] = 64;
    sources_on = true;
    tready_prob = 1.0;
    run(opt.cycles);
    sources_on = false;
    drain();
    std::printf("frames: %lld refused, %lld bad reclaimed, %lld sent\n", (long long)refused,
                (long long)bad_reclaimed, (long long)sent);
    check(refused > 0 && bad_reclaimed > 0, "refusals beside jumbo reclaims", 1, 0);
    final_checks();
  }

  // Four ports at line rate into one queue that the uplink drains at 25 Gb/s. The queue overflows,
  // so admission refuses part of every length and the uplink always has a frame waiting.
  void test_line_rate() {
    reserve = 32;
    bad_prob = 0.0;
    cls_drop_prob = 0.0;
    red_prob = 0.0;
    queues = {pick(0, kQueues - 1)};
    reset(4);
    int queue = queues.front();
    bool sweep = opt.lengths == "sweep";
    set_queue_sch(queue, 16000, pick(0, 7));
    set_group_adm(queue % 4, GroupAdm{(1u << 21) - 1, (1u << 21) - 1});
    uint32_t limit = sweep ? 4096 : 48000;
    set_queue_adm(queue, QueueAdm{15, 15, limit, limit});
    wait_init();
    run(50);

    forced_queue = queue;
    line_rate = true;
    mac_ready = opt.ready == "mac";
    tready_prob = 1.0;
    sources_on = true;
    int64_t start = cycle;
    if (sweep) {
      int phase = std::max(400, opt.cycles / 67);
      for (int length = 64; length <= 130; ++length) {
        for (int p = 0; p < kPorts; ++p) forced_length[p] = length;
        run(phase);
      }
    } else {
      for (int p = 0; p < kPorts; ++p) forced_length[p] = opt.lengths == "jumbo" ? kMaxLength : 0;
      mix_max = 1518;
      jumbo_percent = 10;
      run(opt.cycles);
    }
    int64_t elapsed = cycle - start;
    int64_t words = 0;
    for (auto& port : ports) words += port.words_in - std::max<int64_t>(0, port.word_end - cycle);
    sources_on = false;
    for (auto& l : forced_length) l = 0;
    drain();

    // Line rate over consecutive starts, by the length of the earlier frame.
    std::map<int, std::pair<int64_t, int64_t>> by_length;  // line bytes, cycles
    int64_t line_bytes = 0, line_cycles = 0;
    for (size_t i = 10; i + 1 < starts.size(); ++i) {
      int64_t bytes = starts[i].second + 20, cycles = starts[i + 1].first - starts[i].first;
      by_length[starts[i].second].first += bytes;
      by_length[starts[i].second].second += cycles;
      line_bytes += bytes;
      line_cycles += cycles;
    }
    double rate = (double)kRate25 / 65536.0;
    double worst = 2.0;
    int worst_length = 0;
    for (auto& [length, sums] : by_length) {
      double share = (double)sums.first / (double)sums.second / rate;
      if (share < worst) {
        worst = share;
        worst_length = length;
      }
    }
    double share = line_cycles ? (double)line_bytes / (double)line_cycles / rate : 0.0;
    std::printf("ingress: %.4f words per cycle per port, %lld rows written\n",
                (double)words / (double)elapsed / kPorts, (long long)rows_in);
    std::printf("uplink: %zu frames started, %lld sent, %zu lengths, %.3f Gb/s, %.5f of 25 Gb/s line rate\n",
                starts.size(), (long long)sent, by_length.size(),
                (double)line_bytes / (double)line_cycles * 8 * 0.31104, share);
    if (sweep) std::printf("lowest share of one length: %.5f at %d bytes\n", worst, worst_length);
    std::printf("frames: %lld admitted, %lld refused; %lld first beats later than the pacer allowed, %lld frames "
                "with a tvalid gap (%lld cycles)\n",
                (long long)admitted, (long long)refused, (long long)late_starts, (long long)gap_frames,
                (long long)gap_cycles);
    check((double)words >= 0.999 * (double)elapsed * kPorts, "ports at line rate", elapsed * kPorts, words);
    check(refused > 0, "admission refusals, so the uplink queue stayed full", 1, 0);
    check(gap_frames == 0, "frames with a tvalid gap", 0, gap_frames);
    if (!mac_ready) check(late_starts == 0, "first beats later than the pacer allowed", 0, late_starts);
    if (sweep) check(by_length.size() == 67, "lengths measured", 67, by_length.size());
    check(starts.size() > 40, "frames measured", 40, starts.size());
    final_checks();
  }

  void test_traffic(bool reset_mid) {
    reserve = kCells > 1024 ? pick(256, 1024) : pick(32, 200);
    pick_queues();
    reset(4);
    configure();
    wait_init();
    traffic_phases(opt.cycles / 2);

    if (reset_mid) {
      // Reset with cells in every stage, then traffic from the first cycle after it.
      tready_prob = 0.6;
      int64_t guard = 0;
      while (guard < 20000 && !(count_owned(kAssembly) && count_owned(kDecision) && count_owned(kQueued) &&
                                count_owned(kEgress) && count_owned(kReclaim))) {
        tick();
        ++guard;
      }
      std::printf("reset at cycle %lld: cells in assembly %d, decision %d, queued %d, egress %d, reclaim %d\n",
                  (long long)cycle, count_owned(kAssembly), count_owned(kDecision), count_owned(kQueued),
                  count_owned(kEgress), count_owned(kReclaim));
      check(count_owned(kDecision) > 0 && count_owned(kQueued) > 0, "cells in flight at the reset", 1, 0);
      reset(3);
      sources_on = true;
      tready_prob = 0.7;
      configure();
      run(400);
      traffic_phases(opt.cycles / 2);
    }

    drain();
    std::printf("reserve %d cells, %lld refusals for lack of cells\n", reserve, (long long)refused_cells);
    std::printf("frames: %lld admitted, %lld refused, %lld red drops, %lld invalid VLAN, %lld bad reclaimed, "
                "%lld truncated, %lld sent\n",
                (long long)admitted, (long long)refused, (long long)red_dropped, (long long)cls_dropped,
                (long long)bad_reclaimed, (long long)truncated, (long long)sent);
    std::printf("cells: %lld taken, %lld none answers, %lld rows read, %lld decisions near a table write, "
                "free %u of %d before the final checks\n",
                (long long)cells_taken, (long long)none_answers, (long long)rows_out, (long long)ambiguous,
                (unsigned)top->buf_csr_free_cells, kCells);
    check(admitted > 0 && refused > 0 && red_dropped > 0 && cls_dropped > 0, "every drop kind seen", 1, 0);
    check(bad_reclaimed > 0 && truncated > 0 && sent > 0, "bad and truncated frames seen", 1, 0);
    final_checks();
  }
};

}  // namespace

int main(int argc, char** argv) {
  Options opt;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) opt.test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) opt.seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
    if (arg == "+trace") opt.trace = true;
    if (arg.rfind("+cycles=", 0) == 0) opt.cycles = std::atoi(arg.c_str() + 8);
    if (arg.rfind("+lengths=", 0) == 0) opt.lengths = arg.substr(9);
    if (arg.rfind("+ready=", 0) == 0) opt.ready = arg.substr(7);
  }
  Bench bench(opt, argc, argv);
  if (opt.test == "traffic") {
    bench.test_traffic(true);
  } else if (opt.test == "reclaim-burst") {
    bench.test_reclaim_burst();
  } else if (opt.test == "line-rate") {
    bench.test_line_rate();
  } else if (opt.test == "steady") {
    bench.test_traffic(false);
  } else {
    std::printf("unknown test %s\n", opt.test.c_str());
    return 2;
  }
  bench.top->final();
  std::printf("%s %s: %lld checks, %lld failures, %lld cycles in the last run\n", bench.failures ? "FAIL" : "PASS",
              opt.test.c_str(), (long long)bench.checks, (long long)bench.failures, (long long)bench.cycle);
  return bench.failures ? 1 : 0;
}
