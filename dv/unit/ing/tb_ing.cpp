// Unit testbench for ask_ing with a buffer model and a reference model of the parser.
#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vask_ing.h"

#ifndef TB_PORT
#define TB_PORT 2
#endif

namespace {

// BIT FIELDS OF WIDE SIGNALS

template <typename W>
void put_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <typename W>
uint64_t get_bits(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((wide[bit / 32] >> (bit % 32)) & 1) value |= uint64_t(1) << i;
  }
  return value;
}

uint64_t field(uint64_t value, int lsb, int width) {
  return (value >> lsb) & ((width == 64) ? ~uint64_t(0) : ((uint64_t(1) << width) - 1));
}

// MEMBERSHIP ROW

struct MemberRow {
  int lo[4] = {0, 0, 0, 0};
  int hi[4] = {0, 0, 0, 0};
  int default_vid = 0;
  int default_pcp = 0;

  bool member(int vid) const {
    for (int k = 0; k < 4; k++) {
      if (lo[k] <= vid && vid <= hi[k]) return true;
    }
    return false;
  }

  std::vector<uint32_t> pack() const {
    std::vector<uint32_t> bits(4, 0);
    for (int k = 0; k < 4; k++) {
      put_bits(bits, 12 * k, 12, lo[k]);
      put_bits(bits, 48 + 12 * k, 12, hi[k]);
    }
    put_bits(bits, 96, 12, default_vid);
    put_bits(bits, 108, 3, default_pcp);
    return bits;
  }
};

// FRAMES

enum Status { GOOD, MALFORMED, RUNT, OVERSIZE, FCS, TRUNCATED, NOT_MEMBER };
const char* status_name[] = {"good", "malformed", "runt", "oversize", "fcs", "truncated", "not_member"};

struct Frame {
  std::vector<uint8_t> bytes;
  int terminal = 0;
  int alloc = 0;
  int tag = 0;
  bool fcs_error = false;
  size_t cut_words = 0;  // nonzero: the frame is cut after this many words by a new start word
  size_t span_words = 0;  // nonzero: the frame tag moves on after this many words, as at a grant end
  int other_alloc_percent = 0;  // words after the first that carry another index
};

struct Expected {
  Status status = GOOD;
  int vid = 0, pcp = 0, dei = 0, fmt = 0;
};

Expected classify(const Frame& frame, const MemberRow& row, int max_length) {
  Expected result;
  size_t length = frame.bytes.size();
  int tpid = length >= 14 ? (frame.bytes[12] << 8 | frame.bytes[13]) : 0;
  int inner = length >= 18 ? (frame.bytes[16] << 8 | frame.bytes[17]) : 0;
  int tci = length >= 16 ? (frame.bytes[14] << 8 | frame.bytes[15]) : 0;
  if (tpid == 0x8100) {
    result.fmt = 1;
  } else if (tpid == 0x88A8) {
    result.fmt = (inner == 0x8100) ? 2 : 3;
  } else {
    result.fmt = 0;
  }
  if (result.fmt == 0) {
    result.vid = row.default_vid;
    result.pcp = row.default_pcp;
    result.dei = 0;
  } else {
    result.vid = tci & 0xFFF;
    result.pcp = tci >> 13;
    result.dei = (tci >> 12) & 1;
  }
  if (frame.cut_words) {
    result.status = MALFORMED;
  } else if (length < 64) {
    result.status = RUNT;
  } else if (int(length) > max_length) {
    result.status = OVERSIZE;
  } else if (frame.fcs_error) {
    result.status = FCS;
  } else if (!row.member(result.vid)) {
    result.status = NOT_MEMBER;
  } else {
    result.status = GOOD;
  }
  return result;
}

// FRAMER WORDS

struct Word {
  int kind = 0;
  bool sof = false, eof = false;
  int last_bytes = 0;
  bool fcs = false;
  int terminal = 0, alloc = 0, tag = 0;
  uint32_t data = 0;
  int frame = -1;  // frame number for kind 0, -1 for a stray word
};

uint64_t pack_word(const Word& w) {
  uint64_t v = 0;
  v |= uint64_t(w.data);
  v |= uint64_t(w.tag & 3) << 32;
  v |= uint64_t(w.alloc & 0x1FF) << 34;
  v |= uint64_t(w.terminal & 0x7F) << 43;
  v |= uint64_t(w.fcs) << 50;
  v |= uint64_t(w.last_bytes & 3) << 51;
  v |= uint64_t(w.eof) << 53;
  v |= uint64_t(w.sof) << 54;
  v |= uint64_t(w.kind & 3) << 55;
  return v;
}

// BUFFER MODEL

struct BufferModel {
  int num_cells;
  std::vector<int> owner;  // -1 free, 1 taken by the port
  std::vector<int> link;
  std::vector<std::vector<std::vector<uint8_t>>> rows;
  std::deque<int> free_list[2];

  explicit BufferModel(int cells) : num_cells(cells), owner(cells, -1), link(cells, -1) {
    rows.assign(cells, std::vector<std::vector<uint8_t>>(4, std::vector<uint8_t>(32, 0)));
    for (int c = 0; c < cells; c++) free_list[c & 1].push_back(c);
  }
  int free_count() const { return int(free_list[0].size() + free_list[1].size()); }
};

// TESTBENCH

class Bench {
 public:
  Bench(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    const char* arg = context->commandArgsPlusMatch("test=");
    test = (arg && *arg) ? std::string(arg + 6) : "random";
    arg = context->commandArgsPlusMatch("seed=");
    seed = (arg && *arg) ? std::atoi(arg + 6) : 1;
    rng.seed(seed);
    dut.reset(new Vask_ing(context.get()));
    int cells = (test == "exhaust") ? 12 : 1024;
    buffer.reset(new BufferModel(cells));
  }

  int run();

 private:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vask_ing> dut;
  std::unique_ptr<BufferModel> buffer;
  std::mt19937 rng;
  std::string test;
  int seed = 1;
  uint64_t cycle = 0;
  long checks = 0;
  long failures = 0;

  // settings
  int max_length = 1000;
  int encap_words = 3;
  bool enable = true;
  int word_spacing = 1;  // cycles per framer word at most
  int idle_percent = 10;
  int ready_percent = 70;
  int max_rsp_latency = 6;
  int egress_delay = 17;  // descriptor to the egress read, at least 20 cycles after the end word
  bool wide_rows = false;
  bool vary_encap = false;

  // membership as the model sees it, with the cycle of each write
  struct RowWrite {
    uint64_t cycle;
    MemberRow row;
  };
  std::map<int, std::vector<RowWrite>> member_history;

  // framer stream
  std::deque<Word> stream;
  std::vector<Frame> frames;
  std::vector<uint64_t> end_cycle;

  // expectations
  struct PendingDesc {
    uint64_t cycle;
    int frame;
    Expected accepted[2];
    int choices;
  };
  std::deque<PendingDesc> expected_desc;
  struct UsedEvent {
    uint64_t cycle;
    int alloc;
    int tag;
    int words;
  };
  std::deque<UsedEvent> expected_used;
  long used_tag_changes = 0;  // frame words whose tag differs from their first word's
  long expected_events[7] = {0, 0, 0, 0, 0, 0, 0};
  long seen_events[7] = {0, 0, 0, 0, 0, 0, 0};
  long flexible_events = 0;  // frames whose status may go either way
  long descriptors_seen = 0;
  std::deque<std::pair<uint64_t, Word>> expected_grant_events;
  struct DataCheck {
    uint64_t cycle;
    int frame;
    int first_cell;
    int cell_count;
  };
  std::deque<DataCheck> data_checks;

  // cell request state
  bool request_seen = false;
  uint64_t request_due = 0;

  // configuration bus
  bool cfg_active = false;
  bool cfg_write = false;
  int cfg_index = 0;
  std::vector<uint32_t> cfg_data = std::vector<uint32_t>(4, 0);
  bool cfg_acked = false;
  std::vector<uint32_t> cfg_rdata = std::vector<uint32_t>(4, 0);

  void fail(const std::string& what, const std::string& expected, const std::string& seen) {
    failures++;
    if (failures <= 40) {
      std::printf("FAIL cycle %llu: %s: expected %s, seen %s\n", (unsigned long long)cycle,
                  what.c_str(), expected.c_str(), seen.c_str());
    }
  }

  void check(bool ok, const std::string& what, const std::string& expected,
             const std::string& seen) {
    checks++;
    if (!ok) fail(what, expected, seen);
  }

  int random(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }
  bool chance(int percent) { return random(0, 99) < percent; }

  MemberRow row_at(int terminal, uint64_t at) const;
  void drive_regs();
  void step(const Word* word);
  void sample(const Word* word);
  void handle_buffer_inputs();
  void cfg_access(bool write, int index, const std::vector<uint32_t>& data, bool expect_ack);
  MemberRow random_row();
  Frame random_frame(int kind_hint);
  void queue_frame(const Frame& frame);
  void queue_stray();
  void queue_report();
  void run_stream(bool mid_writes, long limit = -1);
  void apply_reset();
  void wait_init_done();
  void program_rows();
  void drain(int cycles);
  void finish_frame_expectations(int frame_number, uint64_t end);
};

MemberRow Bench::row_at(int terminal, uint64_t at) const {
  MemberRow row;
  auto found = member_history.find(terminal);
  if (found == member_history.end()) return row;
  for (const RowWrite& write : found->second) {
    if (write.cycle <= at) row = write.row;
  }
  return row;
}

void Bench::drive_regs() {
  auto& regs = dut->csr_ing_regs;
  for (int i = 0; i < 5; i++) regs[i] = 0;
  put_bits(regs, 16, 16, 64);            // report_lag
  put_bits(regs, 56, 8, encap_words);    // encap_words
  put_bits(regs, 130, 14, max_length);   // max_length
  put_bits(regs, 145, 1, enable ? 1 : 0);
}

void Bench::handle_buffer_inputs() {
  // cell response
  dut->buf_ing_cell_rsp_valid = 0;
  dut->buf_ing_cell_rsp = 0;
  if (dut->ing_buf_cell_req_valid) {
    if (!request_seen) {
      request_seen = true;
      request_due = cycle + random(1, max_rsp_latency);
    }
    if (cycle >= request_due) {
      uint32_t req = dut->ing_buf_cell_req;
      int bank = req & 1;
      int prev = (req >> 1) & 0x1FFF;
      bool first = (req >> 14) & 1;
      int cell = -1;
      if (!buffer->free_list[bank].empty()) {
        cell = buffer->free_list[bank].front();
        buffer->free_list[bank].pop_front();
      } else if (!buffer->free_list[!bank].empty()) {
        cell = buffer->free_list[!bank].front();
        buffer->free_list[!bank].pop_front();
      }
      if (cell >= 0) {
        buffer->owner[cell] = 1;
        buffer->link[cell] = -1;
        if (!first) {
          check(prev < buffer->num_cells && buffer->owner[prev] == 1, "link from a held cell",
                "held", "cell " + std::to_string(prev) + " not held");
          if (prev < buffer->num_cells) buffer->link[prev] = cell;
        }
        dut->buf_ing_cell_rsp = cell;
      } else {
        dut->buf_ing_cell_rsp = 1u << 13;
      }
      dut->buf_ing_cell_rsp_valid = 1;
      request_seen = false;
    }
  }
  dut->buf_ing_row_ready = chance(ready_percent) ? 1 : 0;
}

void Bench::step(const Word* word) {
  drive_regs();
  if (word) {
    dut->framer_ing_valid = 1;
    dut->framer_ing_word = pack_word(*word);
  } else {
    dut->framer_ing_valid = 0;
    dut->framer_ing_word = pack_word(Word{3});
  }
  for (int i = 0; i < 5; i++) dut->csr_ing_cfg_req[i] = 0;
  if (cfg_active && !cfg_acked) {
    for (int i = 0; i < 4; i++) dut->csr_ing_cfg_req[i] = cfg_data[i];
    put_bits(dut->csr_ing_cfg_req, 128, 16, cfg_index);
    put_bits(dut->csr_ing_cfg_req, 144, 4, 0);
    put_bits(dut->csr_ing_cfg_req, 148, 1, cfg_write ? 1 : 0);
    put_bits(dut->csr_ing_cfg_req, 149, 1, 1);
  }
  handle_buffer_inputs();
  dut->clk = 0;
  dut->eval();
  sample(word);
  dut->clk = 1;
  dut->eval();
  cycle++;
}

void Bench::sample(const Word* word) {
  // grant-path events seen this cycle
  while (!expected_grant_events.empty() && expected_grant_events.front().first < cycle) {
    const Word& w = expected_grant_events.front().second;
    fail(w.kind == 1 ? "report event" : "delimiter event", "pulse", "none");
    expected_grant_events.pop_front();
  }
  bool report = dut->ing_dem_report_valid;
  bool delim = dut->ing_tl_delim_valid;
  if (report || delim) {
    bool ok = !expected_grant_events.empty() && expected_grant_events.front().first == cycle;
    if (ok) {
      const Word& w = expected_grant_events.front().second;
      if (report) {
        uint64_t value = dut->ing_dem_report;
        check(w.kind == 1 && field(value, 0, 32) == w.data && field(value, 32, 2) == uint64_t(w.tag) &&
                  field(value, 34, 9) == uint64_t(w.alloc),
              "report event", "matching report", "other fields");
      } else {
        uint32_t value = dut->ing_tl_delim;
        check(w.kind == 2 && field(value, 0, 16) == (w.data & 0xFFFF) &&
                  field(value, 16, 2) == uint64_t(w.tag),
              "delimiter event", "matching word", "other fields");
      }
      expected_grant_events.pop_front();
    } else {
      fail("grant-path event", "none", "unexpected pulse");
    }
  }
  if (word && enable && (word->kind == 1 || word->kind == 2)) {
    expected_grant_events.push_back({cycle + 1, *word});
  }

  // drop events
  uint32_t events = dut->ing_csr_event;
  const int event_bit[7] = {-1, 2, 5, 4, 6, 1, 3};
  for (int s = 1; s < 7; s++) {
    if ((events >> event_bit[s]) & 1) seen_events[s]++;
  }
  check(((events >> 0) & 1) == 0, "report_ignored", "low", "high");

  // used words, one event per frame word in the next cycle
  while (!expected_used.empty() && expected_used.front().cycle < cycle) {
    fail("used event", "pulse", "none");
    expected_used.pop_front();
  }
  if (dut->ing_dem_used_valid) {
    uint32_t value = dut->ing_dem_used;
    if (expected_used.empty() || expected_used.front().cycle != cycle) {
      fail("used event", "none", "pulse");
    } else {
      UsedEvent want = expected_used.front();
      expected_used.pop_front();
      bool ok = int(field(value, 18, 9)) == want.alloc && int(field(value, 16, 2)) == want.tag &&
                int(field(value, 0, 16)) == want.words;
      check(ok, "used event",
            "alloc " + std::to_string(want.alloc) + " tag " + std::to_string(want.tag) +
                " words " + std::to_string(want.words),
            "alloc " + std::to_string(field(value, 18, 9)) + " tag " +
                std::to_string(field(value, 16, 2)) + " words " +
                std::to_string(field(value, 0, 16)));
    }
  }
  if (word && enable && word->kind == 0) {
    expected_used.push_back({cycle + 1, word->alloc, word->tag, 1 + (word->sof ? encap_words : 0)});
  }

  // descriptors
  while (!expected_desc.empty() && expected_desc.front().cycle < cycle) {
    PendingDesc& pending = expected_desc.front();
    bool may_drop = false;
    for (int i = 0; i < pending.choices; i++) may_drop |= pending.accepted[i].status != GOOD;
    if (!may_drop && test != "exhaust") {
      fail("descriptor of frame " + std::to_string(pending.frame), "pulse", "none");
    }
    expected_desc.pop_front();
  }
  if (dut->ing_cls_desc_valid) {
    auto& desc = dut->ing_cls_desc;
    if (expected_desc.empty() || expected_desc.front().cycle != cycle) {
      fail("descriptor", "none", "pulse");
    } else {
      PendingDesc pending = expected_desc.front();
      expected_desc.pop_front();
      descriptors_seen++;
      const Frame& frame = frames[pending.frame];
      bool matched = false;
      for (int i = 0; i < pending.choices; i++) {
        const Expected& e = pending.accepted[i];
        if (e.status != GOOD) continue;
        int length = int(frame.bytes.size());
        matched = int(get_bits(desc, 82, 2)) == TB_PORT &&
                  int(get_bits(desc, 75, 7)) == frame.terminal &&
                  int(get_bits(desc, 66, 9)) == frame.alloc && int(get_bits(desc, 54, 12)) == e.vid &&
                  int(get_bits(desc, 51, 3)) == e.pcp && int(get_bits(desc, 50, 1)) == e.dei &&
                  int(get_bits(desc, 48, 2)) == e.fmt && int(get_bits(desc, 34, 14)) == length &&
                  int(get_bits(desc, 0, 8)) == (length + 127) / 128;
        if (matched) break;
      }
      check(matched, "descriptor of frame " + std::to_string(pending.frame), "matching fields",
            "vid " + std::to_string(get_bits(desc, 54, 12)) + " length " +
                std::to_string(get_bits(desc, 34, 14)) + " cells " +
                std::to_string(get_bits(desc, 0, 8)));
      // the chain must run from first to last cell
      int first = int(get_bits(desc, 21, 13));
      int last = int(get_bits(desc, 8, 13));
      int count = int(get_bits(desc, 0, 8));
      int cell = first;
      for (int i = 1; i < count && cell >= 0 && cell < buffer->num_cells; i++) cell = buffer->link[cell];
      check(cell == last, "chain end", std::to_string(last), std::to_string(cell));
      data_checks.push_back({cycle + egress_delay, pending.frame, first, count});
    }
  }

  // row writes
  if (dut->ing_buf_row_valid && dut->buf_ing_row_ready) {
    auto& row = dut->ing_buf_row;
    int cell = int(get_bits(row, 258, 13));
    int index = int(get_bits(row, 256, 2));
    bool held = cell < buffer->num_cells && buffer->owner[cell] == 1;
    check(held, "row written to a held cell", "held", "cell " + std::to_string(cell));
    if (held) {
      for (int b = 0; b < 32; b++) buffer->rows[cell][index][b] = uint8_t(get_bits(row, 8 * b, 8));
    }
  }

  // reclaim
  if (dut->ing_buf_reclaim_valid) {
    uint32_t value = dut->ing_buf_reclaim;
    int cell = int(field(value, 8, 13));
    int count = int(field(value, 0, 8));
    for (int i = 0; i < count; i++) {
      bool held = cell >= 0 && cell < buffer->num_cells && buffer->owner[cell] == 1;
      check(held, "reclaimed cell held", "held", "cell " + std::to_string(cell));
      if (!held) break;
      int next = buffer->link[cell];
      buffer->owner[cell] = -1;
      buffer->free_list[cell & 1].push_back(cell);
      cell = next;
    }
  }

  // frame data, then the egress read frees the chain
  while (!data_checks.empty() && data_checks.front().cycle <= cycle) {
    DataCheck item = data_checks.front();
    data_checks.pop_front();
    const Frame& frame = frames[item.frame];
    int cell = item.first_cell;
    bool same = true;
    for (size_t j = 0; j < frame.bytes.size() && same; j++) {
      if (j > 0 && j % 128 == 0) cell = buffer->link[cell];
      if (cell < 0 || cell >= buffer->num_cells) {
        same = false;
        break;
      }
      same = buffer->rows[cell][(j % 128) / 32][j % 32] == frame.bytes[j];
    }
    check(same, "stored bytes of frame " + std::to_string(item.frame), "frame bytes", "other bytes");
    cell = item.first_cell;
    for (int i = 0; i < item.cell_count && cell >= 0 && cell < buffer->num_cells; i++) {
      int next = buffer->link[cell];
      check(buffer->owner[cell] == 1, "egress frees a held cell", "held", "free");
      buffer->owner[cell] = -1;
      buffer->free_list[cell & 1].push_back(cell);
      cell = next;
    }
  }

  // configuration bus
  auto& rsp = dut->ing_csr_cfg_rsp;
  if (get_bits(rsp, 129, 1)) {
    check(cfg_active && !cfg_acked, "table ack", "with a request", "without one");
    cfg_acked = true;
    for (int i = 0; i < 4; i++) cfg_rdata[i] = uint32_t(get_bits(rsp, 32 * i, 32));
    check(get_bits(rsp, 128, 1) == 0, "table error", "0", "1");
  }
}

void Bench::cfg_access(bool write, int index, const std::vector<uint32_t>& data, bool expect_ack) {
  cfg_active = true;
  cfg_acked = false;
  cfg_write = write;
  cfg_index = index;
  cfg_data = data;
  int waited = 0;
  while (!cfg_acked && waited < 20) {
    Word* none = nullptr;
    step(none);
    waited++;
  }
  check(cfg_acked == expect_ack, "table access to index " + std::to_string(index),
        expect_ack ? "ack" : "no ack", cfg_acked ? "ack" : "no ack");
  cfg_active = false;
  if (write && cfg_acked) {
    MemberRow row;
    for (int k = 0; k < 4; k++) {
      row.lo[k] = int(get_bits(data, 12 * k, 12));
      row.hi[k] = int(get_bits(data, 48 + 12 * k, 12));
    }
    row.default_vid = int(get_bits(data, 96, 12));
    row.default_pcp = int(get_bits(data, 108, 3));
    member_history[index & 127].push_back({cycle, row});
  }
  step(nullptr);
}

MemberRow Bench::random_row() {
  MemberRow row;
  for (int k = 0; k < 4; k++) {
    row.lo[k] = random(0, 40);
    row.hi[k] = row.lo[k] + random(-5, 20);
    if (row.hi[k] < 0) row.hi[k] = 0;
  }
  if (wide_rows || chance(50)) {
    int k = random(0, 3);
    row.lo[k] = 0;
    row.hi[k] = 4095;
  }
  row.default_vid = random(0, 60);
  row.default_pcp = random(0, 7);
  return row;
}

Frame Bench::random_frame(int kind_hint) {
  Frame frame;
  int length;
  int pick = random(0, 99);
  if (kind_hint == 64) {
    length = 64;
  } else if (pick < 15) {
    length = random(1, 63);
  } else if (pick < 30) {
    length = random(60, 70);
  } else if (pick < 85) {
    length = random(64, 600);
  } else if (pick < 95) {
    length = random(600, max_length + 8);
  } else {
    length = random(max_length, max_length + 300);
  }
  frame.bytes.resize(length);
  for (auto& b : frame.bytes) b = uint8_t(random(0, 255));
  int format = random(0, 3);
  auto put16 = [&](size_t at, int value) {
    if (at < frame.bytes.size()) frame.bytes[at] = uint8_t(value >> 8);
    if (at + 1 < frame.bytes.size()) frame.bytes[at + 1] = uint8_t(value);
  };
  int tci = (random(0, 7) << 13) | (random(0, 1) << 12) | random(0, 60);
  if (format == 1) {
    put16(12, 0x8100);
    put16(14, tci);
  } else if (format == 2) {
    put16(12, 0x88A8);
    put16(14, tci);
    put16(16, 0x8100);
  } else if (format == 3) {
    put16(12, 0x88A8);
    put16(14, tci);
    put16(16, random(0, 1) ? 0x0800 : 0x88A8);
  } else {
    put16(12, random(0, 1) ? 0x0800 : 0x86DD);
  }
  frame.terminal = random(0, 7) * 17 % 128;
  frame.alloc = random(0, 511);
  frame.tag = random(0, 3);
  frame.fcs_error = chance(6);
  return frame;
}

void Bench::queue_frame(const Frame& frame) {
  int number = int(frames.size());
  frames.push_back(frame);
  size_t length = frame.bytes.size();
  size_t words = (length + 3) / 4;
  size_t sent = frame.cut_words ? frame.cut_words : words;
  for (size_t w = 0; w < sent; w++) {
    Word word;
    word.kind = 0;
    word.sof = (w == 0);
    word.eof = !frame.cut_words && (w == words - 1);
    word.terminal = frame.terminal;
    word.alloc = frame.alloc;
    word.tag = frame.tag;
    if (frame.span_words) word.tag = int((frame.tag + w / frame.span_words) % 4);
    if (w > 0 && chance(frame.other_alloc_percent)) word.alloc = (frame.alloc + random(1, 511)) % 512;
    used_tag_changes += word.tag != frame.tag;
    word.frame = number;
    for (int b = 0; b < 4; b++) {
      size_t j = 4 * w + b;
      uint8_t value = j < length ? frame.bytes[j] : uint8_t(random(0, 255));
      word.data |= uint32_t(value) << (24 - 8 * b);
    }
    if (word.eof) {
      word.last_bytes = int((length - 1) % 4);
      word.fcs = frame.fcs_error;
    }
    stream.push_back(word);
    if (chance(5)) queue_report();
  }
}

void Bench::queue_stray() {
  Word word;
  word.kind = 0;
  word.sof = false;
  word.eof = chance(50);
  word.data = uint32_t(random(0, 0x7FFFFFFF));
  word.frame = -1;
  stream.push_back(word);
}

void Bench::queue_report() {
  Word word;
  word.kind = random(1, 2);
  word.alloc = random(0, 511);
  word.tag = random(0, 3);
  word.terminal = random(0, 127);
  word.data = uint32_t(random(0, 0x7FFFFFFF));
  stream.push_back(word);
}

// Expectations are set when the end word (or the cutting start word) is presented.
void Bench::finish_frame_expectations(int number, uint64_t end) {
  const Frame& frame = frames[number];
  MemberRow early = row_at(frame.terminal, end >= 8 ? end - 8 : 0);
  MemberRow late = row_at(frame.terminal, end + 2);
  Expected first = classify(frame, early, max_length);
  Expected second = classify(frame, late, max_length);
  if (!enable) return;
  if (first.status == second.status) {
    expected_events[first.status]++;
  } else {
    flexible_events++;
  }
  if (first.status == GOOD || second.status == GOOD) {
    PendingDesc pending{end + 3, number, {first, second}, 2};
    expected_desc.push_back(pending);
  }
}

void Bench::run_stream(bool mid_writes, long limit) {
  while (!stream.empty() && limit-- != 0) {
    if (mid_writes && chance(1) && !cfg_active) {
      MemberRow row = random_row();
      int terminal = random(0, 7) * 17 % 128;
      cfg_access(true, 128 * TB_PORT + terminal, row.pack(), true);
    }
    bool idle = chance(idle_percent);
    if (idle) {
      step(nullptr);
      continue;
    }
    if (vary_encap && chance(2)) encap_words = random(0, 255);
    Word word = stream.front();
    stream.pop_front();
    if (enable && word.kind == 0) {
      if (word.frame < 0) {
        expected_events[MALFORMED]++;
      } else if (word.sof && word.frame > 0 && frames[word.frame - 1].cut_words) {
        finish_frame_expectations(word.frame - 1, cycle);
      }
      if (word.eof && word.frame >= 0) finish_frame_expectations(word.frame, cycle);
    }
    step(&word);
    for (int i = 1; i < word_spacing; i++) step(nullptr);
  }
}

void Bench::drain(int cycles) {
  for (int i = 0; i < cycles; i++) step(nullptr);
}

// A reset in mid-traffic discards every frame, and the buffer is reset with the unit.
void Bench::apply_reset() {
  dut->rst_n = 0;
  for (int i = 0; i < 2; i++) {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    cycle++;
  }
  dut->clk = 0;
  dut->eval();
  dut->rst_n = 1;
  stream.clear();
  expected_desc.clear();
  expected_used.clear();
  expected_grant_events.clear();
  data_checks.clear();
  member_history.clear();
  for (int s = 0; s < 7; s++) expected_events[s] = seen_events[s] = 0;
  flexible_events = 0;
  descriptors_seen = 0;
  buffer.reset(new BufferModel(buffer->num_cells));
  request_seen = false;
  cfg_active = false;
}

void Bench::wait_init_done() {
  int waited = 0;
  while (!get_bits(dut->ing_csr_cfg_rsp, 130, 1) && waited < 400) {
    step(nullptr);
    waited++;
  }
  check(waited <= 130, "init_done after the clear", "at most 130 cycles",
        std::to_string(waited) + " cycles");
}

void Bench::program_rows() {
  for (int t = 0; t < 8; t++) {
    MemberRow row = random_row();
    cfg_access(true, 128 * TB_PORT + t * 17 % 128, row.pack(), true);
  }
}

int Bench::run() {
  dut->clk = 0;
  drive_regs();
  dut->eval();
  wide_rows = (test == "back_to_back");
  apply_reset();
  wait_init_done();
  program_rows();

  // table reads, and an index of another port that nobody here answers
  for (int t = 0; t < 8; t++) {
    int terminal = t * 17 % 128;
    cfg_access(false, 128 * TB_PORT + terminal, std::vector<uint32_t>(4, 0), true);
    std::vector<uint32_t> want = row_at(terminal, cycle).pack();
    bool same = true;
    for (int i = 0; i < 4; i++) same &= cfg_rdata[i] == want[i];
    check(same, "table read of terminal " + std::to_string(terminal), "written row", "other row");
  }
  cfg_access(false, 128 * ((TB_PORT + 1) % 4) + 3, std::vector<uint32_t>(4, 0), false);

  if (test == "reset") {
    // traffic, a reset in the middle of a frame, then a frame in the first cycle after it
    for (int round = 0; round < 4; round++) {
      for (int i = 0; i < 200; i++) queue_frame(random_frame(0));
      run_stream(true, random(500, 20000));
      apply_reset();
      idle_percent = 0;
      for (int i = 0; i < 60; i++) queue_frame(random_frame(0));
      run_stream(false);
      idle_percent = 10;
      drain(400);
      check(expected_used.empty() && expected_desc.empty(), "events after the reset", "all seen",
            "missing");
      check(buffer->free_count() == buffer->num_cells, "free cells after the reset",
            std::to_string(buffer->num_cells), std::to_string(buffer->free_count()));
      program_rows();
    }
    // a table write in the first cycle after reset waits for the clear
    apply_reset();
    uint64_t start = cycle;
    MemberRow row = random_row();
    cfg_active = true;
    cfg_acked = false;
    cfg_write = true;
    cfg_index = 128 * TB_PORT + 17;
    cfg_data = row.pack();
    while (!cfg_acked && cycle < start + 400) step(nullptr);
    cfg_active = false;
    check(cfg_acked && cycle - start > 128, "table write in the first cycle after reset",
          "ack after the clear", cfg_acked ? std::to_string(cycle - start) + " cycles" : "none");
    member_history[17].push_back({cycle, row});
    step(nullptr);
    cfg_access(false, cfg_index, std::vector<uint32_t>(4, 0), true);
    std::vector<uint32_t> want = row.pack();
    bool same = true;
    for (int i = 0; i < 4; i++) same &= cfg_rdata[i] == want[i];
    check(same, "table read after reset", "written row", "other row");
  }

  int count = 5000;
  bool mid_writes = false;
  if (test == "reset") {
    count = 0;
  } else if (test == "directed") {
    count = 0;
    for (int length : {64, 65, 127, 128, 129, 256, 257, 63, 61, 1, 4, 5, 1000, 1001, 999}) {
      Frame frame = random_frame(0);
      frame.bytes.resize(length, 0x5A);
      frame.fcs_error = false;
      queue_frame(frame);
    }
    Frame cut = random_frame(0);
    cut.bytes.resize(300, 1);
    cut.cut_words = 40;
    queue_frame(cut);
    Frame small_cut = random_frame(0);
    small_cut.bytes.resize(300, 2);
    small_cut.cut_words = 5;
    queue_frame(small_cut);
    Frame single = random_frame(0);
    single.bytes.resize(3);
    queue_frame(single);
    queue_stray();
    queue_stray();
    Frame last = random_frame(0);
    last.bytes.resize(200, 3);
    last.fcs_error = true;
    queue_frame(last);
    idle_percent = 0;
    run_stream(false);
  } else if (test == "spanning") {
    // Jumbo frames whose words move to the next frame tag every few words, as when a frame
    // is split over grants, with other indices now and then and ENCAP_WORDS changing
    max_length = 9600;
    vary_encap = true;
    count = 0;
    for (int i = 0; i < 300; i++) {
      Frame frame = random_frame(0);
      if (chance(60)) frame.bytes.resize(random(1500, 9600), uint8_t(i));
      frame.span_words = size_t(random(1, 400));
      frame.other_alloc_percent = chance(20) ? 3 : 0;
      if (chance(3)) frame.cut_words = size_t(random(1, int((frame.bytes.size() + 3) / 4)));
      queue_frame(frame);
      if (!frame.cut_words && chance(3)) queue_stray();
    }
    queue_frame(random_frame(0));
    run_stream(true);
    check(used_tag_changes > 1000, "words under a later tag than their first word's", "over 1000",
          std::to_string(used_tag_changes));
  } else if (test == "back_to_back") {
    idle_percent = 0;
    ready_percent = 100;
    max_rsp_latency = 6;
    count = 600;
    for (int i = 0; i < count; i++) {
      Frame frame = random_frame(64);
      frame.fcs_error = false;
      queue_frame(frame);
    }
    stream.erase(std::remove_if(stream.begin(), stream.end(), [](const Word& w) { return w.kind != 0; }),
                 stream.end());
    run_stream(false);
  } else {
    if (test == "low_rate") {
      word_spacing = 4;
      count = 600;
    }
    if (test == "exhaust") {
      count = 800;
      ready_percent = 90;
      egress_delay = 300;
    }
    if (test == "random") mid_writes = true;
    for (int i = 0; i < count; i++) {
      Frame frame = random_frame(0);
      if (chance(3)) {
        size_t words = (frame.bytes.size() + 3) / 4;
        if (words > 1) frame.cut_words = size_t(random(1, int(words) - 1));
      }
      queue_frame(frame);
      if (frame.cut_words) continue;
      if (chance(2)) queue_stray();
      if (test == "random" && chance(1)) {
        // a disabled stretch ignores every word
        run_stream(mid_writes);
        drain(3);
        enable = false;
        queue_frame(random_frame(0));
        queue_report();
        run_stream(false);
        drain(3);
        enable = true;
      }
    }
    Frame closing = random_frame(0);
    closing.cut_words = 0;
    queue_frame(closing);
    run_stream(mid_writes);
  }
  drain(egress_delay + 300);

  // results
  // Without free cells a good or non-member frame may end truncated instead.
  for (int s = 1; s < 7; s++) {
    if (test == "exhaust" && (s == TRUNCATED || s == NOT_MEMBER)) continue;
    bool ok = seen_events[s] >= expected_events[s] &&
              seen_events[s] <= expected_events[s] + flexible_events;
    check(ok, std::string(status_name[s]) + " drops", std::to_string(expected_events[s]),
          std::to_string(seen_events[s]));
  }
  if (test == "exhaust") {
    long want = expected_events[GOOD] + expected_events[NOT_MEMBER];
    long seen = descriptors_seen + seen_events[TRUNCATED] + seen_events[NOT_MEMBER];
    check(want == seen, "good, truncated and non-member frames", std::to_string(want),
          std::to_string(seen));
    check(seen_events[TRUNCATED] > 0, "truncated frames", "some", "none");
  } else {
    check(descriptors_seen == expected_events[GOOD] || flexible_events > 0, "descriptors",
          std::to_string(expected_events[GOOD]), std::to_string(descriptors_seen));
  }
  check(expected_used.empty(), "used events", "all seen",
        std::to_string(expected_used.size()) + " missing");
  check(expected_grant_events.empty(), "grant-path events", "all seen", "missing");
  check(buffer->free_count() == buffer->num_cells, "free cells after the drain",
        std::to_string(buffer->num_cells), std::to_string(buffer->free_count()));
  long total = 0;
  for (int s = 1; s < 7; s++) total += seen_events[s];
  std::printf("test %s seed %d: %zu frames, %ld descriptors, %ld drops, %llu cycles\n",
              test.c_str(), seed, frames.size(), descriptors_seen, total,
              (unsigned long long)cycle);
  for (int s = 1; s < 7; s++) std::printf("  %s %ld\n", status_name[s], seen_events[s]);
  dut->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  std::printf("%ld checks, %ld failures\n", checks, failures);
  return (failures == 0 && checks > 0) ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
