// Unit test of the queue manager and uplink scheduler with a behavioural cell buffer.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_qmsch.h"
#include "verilated.h"

namespace {

constexpr int kCells = 1024;
constexpr int kQueues = 256;
constexpr int kGroups = 32;
constexpr int kLevels = 8;
constexpr int kDecideAge = 10;  // descriptor to decision
constexpr int kColorAge = 8;    // descriptor to policer result
constexpr int64_t kRate25 = 658436;
constexpr int64_t kRate10 = 263374;
constexpr int kTblQueueAdm = 3, kTblGroupAdm = 4, kTblQueueSch = 5, kTblVlan = 1;
constexpr int kTblQueueDepth = 9, kTblGroupDepth = 10;
enum Color { kGreen = 0, kYellow = 1, kRed = 2 };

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

struct Frame {
  int queue = 0, group = 0, tclass = 0, tag_fmt = 0;
  bool remark_pcp = false, remark_dei = false;
  int length = 64, first_cell = 0, cells = 1;
  int color = kGreen;
  bool cls_drop = false, red_drop = false;
  uint64_t desc_cycle = 0;
  std::vector<uint8_t> bytes;
};

struct QueueAdm {
  uint32_t green_alpha = 0, yellow_alpha = 0, green_thresh = 0, yellow_thresh = 0;
};
struct GroupAdm {
  uint32_t green_thresh = 0, yellow_thresh = 0;
};
struct QueueSch {
  uint32_t quantum = 0, level = 0;
};

struct Options {
  std::string test = "random";
  uint64_t seed = 1;
  int cycles = 40000;
  double frame_prob = 0.5, tready_prob = 0.7, read_ready_prob = 0.6, row_prob = 0.7;
  double cls_drop_prob = 0.05, red_prob = 0.15;
  bool uplink_25g = true;
};

struct Bench {
  Options opt;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_qmsch> top;
  std::mt19937_64 rng;
  int64_t cycle = 0;  // cycle number since the last reset
  int checks = 0, failures = 0;

  // CONFIGURATION MIRROR
  QueueAdm qadm[kQueues];
  GroupAdm gadm[kGroups];
  QueueSch qsch[kQueues];
  int reserve = 768;

  // FRAMES AND CELL NAMES
  std::map<int, Frame> frames;  // by frame number
  int next_frame = 0;
  std::vector<int> free_names;
  std::map<int, int> frame_of_cell;
  std::vector<int> active_queues;
  std::vector<int> active_groups;

  // ADMISSION MODEL
  int64_t qgreen[kQueues] = {}, qyellow[kQueues] = {}, qcells[kQueues] = {};
  int64_t ggreen[kGroups] = {}, gyellow[kGroups] = {};
  int64_t cells = 0;
  std::deque<std::pair<int64_t, int>> releases;  // first-beat cycle, frame
  std::map<int64_t, int> decisions;              // decision cycle, frame
  std::map<int64_t, int> pol_due;                // policer result cycle, frame
  std::map<int64_t, int> reclaim_due;            // reclaim cycle, frame
  std::map<int64_t, int> admit_drop_due, red_drop_due;
  int64_t vis_yellow[kGroups] = {};  // group yellow as seen on the output
  std::map<int64_t, std::vector<std::pair<int, int64_t>>> vis_changes;
  int admitted = 0, refused = 0, red_dropped = 0, cls_dropped = 0;
  int cover_release_edge = 0;  // release of the same queue with U in A - 5 to A - 2
  int cover_push_at_pop = 0;   // admission within two cycles of a selection of its queue
  int64_t last_sel_cycle[kQueues] = {};
  std::vector<std::pair<int64_t, int>> release_log;  // first-beat cycle, queue

  // UPLINK ORDER MODEL
  std::multimap<int64_t, int> joins;  // effective cycle, frame
  std::deque<int> counted[kQueues];
  std::deque<int> level_list[kLevels];
  int64_t deficit[kQueues] = {};
  int64_t join_quantum[kQueues] = {};
  int join_level[kQueues] = {};
  bool sel_pending = false;
  std::deque<int> selected;  // frames selected and not yet started
  int sent = 0;

  // PACER MODEL
  int64_t credit = 0;
  std::vector<int64_t> starts;
  int late_starts = 0;

  // BUFFER MODEL
  std::deque<std::pair<int, int>> rows_waiting;  // frame, row
  bool row_offered = false;
  int64_t last_offer = -10;  // last cycle with a row offered
  bool read_ready = false;

  // UPLINK CHECK
  int tx_frame = -1;
  int tx_beat = 0;
  int64_t bytes_by_queue[kQueues] = {};

  Bench(const Options& o, int argc, char** argv) : opt(o), rng(o.seed) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    top = std::make_unique<Vtb_qmsch>(context.get());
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

  // RESET
  void clear_model() {
    frames.clear();
    frame_of_cell.clear();
    free_names.clear();
    for (int c = kCells - 1; c >= 0; --c) free_names.push_back(c);
    std::memset(qgreen, 0, sizeof qgreen);
    std::memset(qyellow, 0, sizeof qyellow);
    std::memset(qcells, 0, sizeof qcells);
    std::memset(ggreen, 0, sizeof ggreen);
    std::memset(gyellow, 0, sizeof gyellow);
    std::memset(vis_yellow, 0, sizeof vis_yellow);
    cells = 0;
    releases.clear();
    decisions.clear();
    pol_due.clear();
    reclaim_due.clear();
    admit_drop_due.clear();
    red_drop_due.clear();
    vis_changes.clear();
    joins.clear();
    for (auto& d : counted) d.clear();
    for (auto& l : level_list) l.clear();
    std::memset(deficit, 0, sizeof deficit);
    sel_pending = false;
    selected.clear();
    release_log.clear();
    std::memset(last_sel_cycle, 0, sizeof last_sel_cycle);
    credit = 0;
    last_credit = 0;
    starts.clear();
    rows_waiting.clear();
    row_offered = false;
    last_offer = -10;
    tx_frame = -1;
    tx_beat = 0;
    for (auto& q : qadm) q = QueueAdm();
    for (auto& g : gadm) g = GroupAdm();
    for (auto& q : qsch) q = QueueSch();
  }

  void idle_inputs() {
    top->cls_qm_desc_valid = 0;
    top->pol_qm_result_valid = 0;
    top->buf_sch_read_ready = 0;
    top->buf_sch_row_valid = 0;
    top->m_axis_tready = 0;
    std::memset(top->csr_all_cfg_req.data(), 0, sizeof(uint32_t) * 5);
    top->csr_qm_reserve_cells = reserve;
    top->csr_sch_uplink_25g = opt.uplink_25g;
  }

  void reset(int hold) {
    // A falling edge on the reset makes the asynchronous reset act at once.
    idle_inputs();
    top->rst_n = 1;
    top->eval();
    top->rst_n = 0;
    for (int i = 0; i < hold; ++i) {
      top->clk = 0;
      top->eval();
      check(!top->m_axis_tvalid && !top->sch_buf_read_valid && !top->qm_sch_admit_valid,
            "no transfer in reset", 0, 1);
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
  }

  // ONE CYCLE: DRIVE, OBSERVE, CHECK, CLOCK
  void tick() {
    top->clk = 0;
    top->eval();
    observe();
    top->clk = 1;
    top->eval();
    ++cycle;
  }

  // CONFIGURATION BUS
  bool rsp_init_done() {
    return get_bits(top->qm_csr_cfg_rsp.data(), 130, 1) &&
           get_bits(top->sch_csr_cfg_rsp.data(), 130, 1);
  }

  // Returns true when an owner acknowledged; owner 0 is the queue manager, 1 the scheduler.
  bool cfg_access(bool write, int table, int index, const uint32_t data[4], uint32_t rdata[4],
                  bool* error, int* owner, int timeout = 64) {
    uint32_t* req = top->csr_all_cfg_req.data();
    std::memset(req, 0, sizeof(uint32_t) * 5);
    for (int w = 0; w < 4; ++w) put_bits(req, 32 * w, 32, data ? data[w] : 0);
    put_bits(req, 128, 16, index);
    put_bits(req, 144, 4, table);
    put_bits(req, 148, 1, write);
    put_bits(req, 149, 1, 1);
    bool acked = false;
    for (int t = 0; t < timeout && !acked; ++t) {
      drive(false, 64, 64);
      top->clk = 0;
      top->eval();
      bool qm_ack = get_bits(top->qm_csr_cfg_rsp.data(), 129, 1);
      bool sch_ack = get_bits(top->sch_csr_cfg_rsp.data(), 129, 1);
      check(!(qm_ack && sch_ack), "one owner acknowledges", 0, 1);
      if (qm_ack || sch_ack) {
        const uint32_t* rsp = qm_ack ? top->qm_csr_cfg_rsp.data() : top->sch_csr_cfg_rsp.data();
        *error = get_bits(rsp, 128, 1);
        for (int w = 0; w < 4; ++w) rdata[w] = (uint32_t)get_bits(rsp, 32 * w, 32);
        *owner = qm_ack ? 0 : 1;
        acked = true;
      }
      observe();
      top->clk = 1;
      top->eval();
      ++cycle;
      if (acked) std::memset(req, 0, sizeof(uint32_t) * 5);
    }
    std::memset(req, 0, sizeof(uint32_t) * 5);
    // A second acknowledgement would mean the request was served twice.
    for (int t = 0; t < 3; ++t) {
      drive(false, 64, 64);
      top->clk = 0;
      top->eval();
      check(!get_bits(top->qm_csr_cfg_rsp.data(), 129, 1) &&
                !get_bits(top->sch_csr_cfg_rsp.data(), 129, 1),
            "single acknowledgement", 0, 1);
      observe();
      top->clk = 1;
      top->eval();
      ++cycle;
    }
    return acked;
  }

  void cfg_write_expect(int table, int index, const uint32_t data[4], bool expect_error,
                        int expect_owner) {
    uint32_t rdata[4];
    bool error = false;
    int owner = -1;
    bool acked = cfg_access(true, table, index, data, rdata, &error, &owner);
    check(acked, "table write acknowledged", 1, acked);
    check(error == expect_error, "table write error flag", expect_error, error);
    check(owner == expect_owner, "table write owner", expect_owner, owner);
  }

  void cfg_read_expect(int table, int index, const uint32_t expect[4], bool expect_error,
                       int expect_owner) {
    uint32_t rdata[4];
    bool error = false;
    int owner = -1;
    bool acked = cfg_access(false, table, index, nullptr, rdata, &error, &owner);
    check(acked, "table read acknowledged", 1, acked);
    check(error == expect_error, "table read error flag", expect_error, error);
    check(owner == expect_owner, "table read owner", expect_owner, owner);
    if (!expect_error) {
      for (int w = 0; w < 4; ++w) check(rdata[w] == expect[w], "table read data", expect[w], rdata[w]);
    }
  }

  void set_queue_adm(int q, const QueueAdm& row) {
    uint32_t d[4] = {};
    put_bits(d, 0, 4, row.green_alpha);
    put_bits(d, 4, 4, row.yellow_alpha);
    put_bits(d, 8, 21, row.green_thresh);
    put_bits(d, 29, 21, row.yellow_thresh);
    cfg_write_expect(kTblQueueAdm, q, d, false, 0);
    qadm[q] = row;
  }

  void set_group_adm(int g, const GroupAdm& row) {
    uint32_t d[4] = {};
    put_bits(d, 0, 21, row.green_thresh);
    put_bits(d, 21, 21, row.yellow_thresh);
    cfg_write_expect(kTblGroupAdm, g, d, false, 0);
    gadm[g] = row;
  }

  void set_queue_sch(int q, const QueueSch& row) {
    uint32_t d[4] = {};
    put_bits(d, 0, 14, row.quantum);
    put_bits(d, 14, 3, row.level);
    cfg_write_expect(kTblQueueSch, q, d, false, 1);
    qsch[q] = row;
  }

  void wait_init() {
    int waited = 0;
    while (!rsp_init_done() && waited < 10000) {
      drive(false, 64, 64);
      tick();
      ++waited;
    }
    check(rsp_init_done(), "tables cleared within the limit", 1, 0);
    check(waited <= 8192, "clear time", 8192, waited);
  }

  // FRAME SOURCE
  void new_frame(int length) {
    if (free_names.empty() || active_queues.empty()) return;
    Frame f;
    f.queue = active_queues[pick(0, (int)active_queues.size() - 1)];
    f.group = active_groups[f.queue % active_groups.size()];
    f.tclass = pick(0, 7);
    f.tag_fmt = pick(0, 3);
    f.remark_pcp = uniform() < 0.5;
    f.remark_dei = uniform() < 0.5;
    f.length = length;
    f.cells = (length + 127) / 128;
    f.first_cell = free_names.back();
    free_names.pop_back();
    f.cls_drop = uniform() < opt.cls_drop_prob;
    double r = uniform();
    f.color = r < opt.red_prob ? kRed : (r < 0.5 ? kYellow : kGreen);
    f.red_drop = f.color == kRed && uniform() < 0.5;
    f.desc_cycle = cycle;
    f.bytes.resize(length);
    for (auto& b : f.bytes) b = (uint8_t)pick(0, 255);
    int id = next_frame++;
    frames[id] = f;
    frame_of_cell[f.first_cell] = id;
    decisions[cycle + kDecideAge] = id;
    if (!f.cls_drop) pol_due[cycle + kColorAge] = id;

    uint32_t* d = top->cls_qm_desc.data();
    std::memset(d, 0, sizeof(uint32_t) * 3);
    put_bits(d, 0, 8, f.cells);
    put_bits(d, 8, 13, f.first_cell);
    put_bits(d, 21, 14, f.length);
    put_bits(d, 35, 2, f.tag_fmt);
    put_bits(d, 37, 1, f.remark_dei);
    put_bits(d, 38, 1, f.remark_pcp);
    put_bits(d, 39, 3, f.tclass);
    put_bits(d, 42, 5, f.group);
    put_bits(d, 47, 8, f.queue);
    put_bits(d, 55, 2, 0);
    put_bits(d, 57, 12, pick(0, 4095));
    put_bits(d, 69, 1, f.cls_drop);
    top->cls_qm_desc_valid = 1;
  }

  void free_name(int id) {
    Frame& f = frames[id];
    frame_of_cell.erase(f.first_cell);
    free_names.push_back(f.first_cell);
  }

  // ADMISSION MODEL
  void apply_release(int id) {
    const Frame& f = frames[id];
    bool yellow = f.color != kGreen;
    (yellow ? qyellow : qgreen)[f.queue] -= f.length;
    (yellow ? gyellow : ggreen)[f.group] -= f.length;
    qcells[f.queue] -= f.cells;
    cells -= f.cells;
  }

  bool decide(int id) {
    Frame& f = frames[id];
    while (!releases.empty() && releases.front().first <= cycle - 4) {
      apply_release(releases.front().second);
      releases.pop_front();
    }
    if (f.cls_drop || f.red_drop) return false;
    for (auto it = release_log.rbegin(); it != release_log.rend() && it->first >= cycle - 5; ++it) {
      if (it->second == f.queue && it->first <= cycle - 2) ++cover_release_edge;
    }
    if (cycle - last_sel_cycle[f.queue] <= 2 && last_sel_cycle[f.queue] > 0) ++cover_push_at_pop;
    bool yellow = f.color != kGreen;
    int64_t room = (int64_t)kCells - reserve;
    int64_t free_bytes = 128 * std::max<int64_t>(0, room - cells);
    uint32_t alpha = yellow ? qadm[f.queue].yellow_alpha : qadm[f.queue].green_alpha;
    int64_t limit = (free_bytes << alpha) / 16;
    int64_t q_total = qgreen[f.queue] + qyellow[f.queue];
    int64_t g_total = ggreen[f.group] + gyellow[f.group];
    bool ok = cells + f.cells <= room;
    ok = ok && q_total + f.length <= qadm[f.queue].green_thresh;
    ok = ok && g_total + f.length <= gadm[f.group].green_thresh;
    ok = ok && q_total + f.length <= limit;
    if (yellow) {
      ok = ok && qyellow[f.queue] + f.length <= qadm[f.queue].yellow_thresh;
      ok = ok && gyellow[f.group] + f.length <= gadm[f.group].yellow_thresh;
    }
    if (ok) {
      (yellow ? qyellow : qgreen)[f.queue] += f.length;
      (yellow ? gyellow : ggreen)[f.group] += f.length;
      qcells[f.queue] += f.cells;
      cells += f.cells;
    }
    return ok;
  }

  // UPLINK ORDER MODEL
  void apply_joins() {
    auto range = joins.equal_range(cycle);
    for (auto it = range.first; it != range.second; ++it) {
      const Frame& f = frames[it->second];
      if (counted[f.queue].empty()) {
        int level = (int)qsch[f.queue].level;
        join_level[f.queue] = level;
        join_quantum[f.queue] = qsch[f.queue].quantum;
        deficit[f.queue] = qsch[f.queue].quantum;
        level_list[level].push_back(f.queue);
      }
      counted[f.queue].push_back(it->second);
    }
    joins.erase(range.first, range.second);
  }

  int select() {
    for (int level = kLevels - 1; level >= 0; --level) {
      if (level_list[level].empty()) continue;
      int q = level_list[level].front();
      int id = counted[q].front();
      counted[q].pop_front();
      deficit[q] -= frames[id].length;
      if (counted[q].empty()) {
        level_list[level].pop_front();
        deficit[q] = 0;
      } else if (deficit[q] <= 0) {
        level_list[level].pop_front();
        level_list[level].push_back(q);
        deficit[q] += join_quantum[q];
      }
      return id;
    }
    return -1;
  }

  // PER-CYCLE OBSERVATION
  void observe() {
    // Decisions and their outputs.
    auto dec = decisions.find(cycle);
    bool expect_admit = false;
    int dec_id = -1;
    if (dec != decisions.end()) {
      dec_id = dec->second;
      expect_admit = decide(dec_id);
      Frame& f = frames[dec_id];
      if (expect_admit) {
        ++admitted;
        joins.emplace(cycle + 4, dec_id);
        if (f.color != kGreen) vis_changes[cycle + 1].push_back({f.group, f.length});
      } else {
        reclaim_due[cycle + 1] = dec_id;
        if (f.cls_drop) {
          ++cls_dropped;
        } else if (f.red_drop) {
          ++red_dropped;
          red_drop_due[cycle + 1] = dec_id;
        } else {
          ++refused;
          admit_drop_due[cycle + 1] = dec_id;
        }
      }
      decisions.erase(dec);
    }
    check(top->qm_sch_admit_valid == expect_admit, "admission decision", expect_admit,
          top->qm_sch_admit_valid);
    if (expect_admit && top->qm_sch_admit_valid) {
      uint32_t ev = top->qm_sch_admit;
      check((int)(ev >> 14) == frames[dec_id].queue, "admit queue", frames[dec_id].queue, ev >> 14);
      check((int)(ev & 0x3fff) == frames[dec_id].length, "admit length", frames[dec_id].length,
            ev & 0x3fff);
    }

    auto rec = reclaim_due.find(cycle);
    check(top->qm_buf_reclaim_valid == (rec != reclaim_due.end()), "reclaim pulse",
          rec != reclaim_due.end(), top->qm_buf_reclaim_valid);
    if (rec != reclaim_due.end()) {
      const Frame& f = frames[rec->second];
      if (top->qm_buf_reclaim_valid) {
        check((int)(top->qm_buf_reclaim >> 8) == f.first_cell, "reclaim first cell", f.first_cell,
              top->qm_buf_reclaim >> 8);
        check((int)(top->qm_buf_reclaim & 0xff) == f.cells, "reclaim cell count", f.cells,
              top->qm_buf_reclaim & 0xff);
      }
      free_name(rec->second);
      frames.erase(rec->second);
      reclaim_due.erase(rec);
    }
    bool want_admit_drop = admit_drop_due.erase(cycle) > 0;
    bool want_red_drop = red_drop_due.erase(cycle) > 0;
    check(top->qm_csr_admit_drop == want_admit_drop, "admission drop count", want_admit_drop,
          top->qm_csr_admit_drop);
    check(top->qm_csr_red_drop == want_red_drop, "red drop count", want_red_drop,
          top->qm_csr_red_drop);

    // Group yellow depths as seen by the mapper.
    auto vc = vis_changes.find(cycle);
    if (vc != vis_changes.end()) {
      for (auto& change : vc->second) vis_yellow[change.first] += change.second;
      vis_changes.erase(vc);
    }
    for (int g = 0; g < kGroups; ++g) {
      uint64_t seen = get_bits(top->qm_map_group_yellow.data(), 21 * g, 21);
      if ((int64_t)seen != vis_yellow[g]) {
        check(false, "group yellow depth", vis_yellow[g], (int64_t)seen);
        vis_yellow[g] = (int64_t)seen;
      }
    }

    // Selection.
    apply_joins();
    int expect_sel = -1;
    if (!sel_pending) {
      expect_sel = select();
      if (expect_sel >= 0) {
        last_sel_cycle[frames[expect_sel].queue] = cycle;
        sel_pending = true;
        selected.push_back(expect_sel);
      }
    }
    check(top->sch_qm_pop_valid == (expect_sel >= 0), "selection cycle", expect_sel >= 0,
          top->sch_qm_pop_valid);
    if (expect_sel >= 0 && top->sch_qm_pop_valid) {
      check(top->sch_qm_pop_queue == frames[expect_sel].queue, "selected queue",
            frames[expect_sel].queue, top->sch_qm_pop_queue);
    }

    // Buffer reader.
    if (top->sch_buf_read_valid && read_ready) {
      uint32_t cmd = top->sch_buf_read;
      int first_cell = (int)(cmd >> 14);
      int length = (int)(cmd & 0x3fff);
      auto it = frame_of_cell.find(first_cell);
      check(it != frame_of_cell.end(), "read command names a queued frame", 1, 0);
      if (it != frame_of_cell.end()) {
        check(length == frames[it->second].length, "read command length",
              frames[it->second].length, length);
        int rows = (length + 31) / 32;
        for (int r = 0; r < rows; ++r) rows_waiting.push_back({it->second, r});
      }
    }
    if (top->buf_sch_row_valid && top->sch_buf_row_ready && !rows_waiting.empty()) {
      int id = rows_waiting.front().first;
      int r = rows_waiting.front().second;
      rows_waiting.pop_front();
      row_offered = false;
      if (r == (frames[id].length + 31) / 32 - 1) free_name(id);
    }

    // Uplink beats and the pacer.
    bool first_taken = false;
    if (top->m_axis_tvalid && top->m_axis_tready) {
      if (tx_frame < 0) {
        check(!selected.empty(), "frame leaves after its selection", 1, 0);
        if (!selected.empty()) {
          tx_frame = selected.front();
          selected.pop_front();
        }
        tx_beat = 0;
        first_taken = true;
      }
      if (tx_frame >= 0) check_beat();
    }
    // The credit gains the rate in every cycle, the cycle of a debit included.
    int64_t rate = opt.uplink_25g ? kRate25 : kRate10;
    int64_t debit = 0;
    if (first_taken) {
      check(credit >= 0, "first beat at a credit that is not negative", 0, credit);
      if (starts.size() >= 10 && last_credit >= 0) ++late_starts;
      starts.push_back(cycle);
      const Frame& f = frames[tx_frame];
      releases.push_back({cycle, tx_frame});
      release_log.push_back({cycle, f.queue});
      release_due[cycle + 1] = tx_frame;
      if (f.color != kGreen) vis_changes[cycle + 2].push_back({f.group, -f.length});
      sel_pending = false;
      debit = (int64_t)(f.length + 20) << 16;
    }
    last_credit = credit;
    credit = std::min<int64_t>(rate, credit + rate - debit);

    auto rel = release_due.find(cycle);
    check(top->sch_qm_release_valid == (rel != release_due.end()), "release pulse",
          rel != release_due.end(), top->sch_qm_release_valid);
    if (rel != release_due.end()) {
      const Frame& f = frames[rel->second];
      uint64_t ev = top->sch_qm_release;
      check((int)(ev >> 29) == f.queue, "release queue", f.queue, ev >> 29);
      check((int)((ev >> 24) & 31) == f.group, "release group", f.group, (ev >> 24) & 31);
      check((int)((ev >> 22) & 3) == f.color, "release color", f.color, (ev >> 22) & 3);
      check((int)((ev >> 8) & 0x3fff) == f.length, "release length", f.length, (ev >> 8) & 0x3fff);
      check((int)(ev & 0xff) == f.cells, "release cells", f.cells, ev & 0xff);
      release_due.erase(rel);
    }
  }

  std::map<int64_t, int> release_due;
  int64_t last_credit = 0;

  void check_beat() {
    const Frame& f = frames[tx_frame];
    int out = f.length - 4;
    int beats = (out + 15) / 16;
    bool last = tx_beat == beats - 1;
    check(top->m_axis_tlast == last, "tlast", last, top->m_axis_tlast);
    int valid_bytes = last ? out - 16 * tx_beat : 16;
    uint32_t keep = valid_bytes == 16 ? 0xffff : ((1u << valid_bytes) - 1);
    check(top->m_axis_tkeep == keep, "tkeep", keep, top->m_axis_tkeep);
    for (int i = 0; i < valid_bytes; ++i) {
      int index = 16 * tx_beat + i;
      uint8_t want = f.bytes[index];
      if (index == 14 && f.tag_fmt != 0) {
        if (f.remark_pcp) want = (uint8_t)((want & 0x1f) | (f.tclass << 5));
        if (f.color == kRed) {
          want |= 0x10;
        } else if (f.remark_dei) {
          want = (uint8_t)((want & ~0x10) | (f.color == kYellow ? 0x10 : 0));
        }
      }
      uint8_t seen = (uint8_t)get_bits(top->m_axis_tdata.data(), 8 * i, 8);
      if (seen != want) {
        check(false, "uplink byte", want, seen);
        break;
      }
    }
    ++checks;
    ++tx_beat;
    if (last) {
      bytes_by_queue[f.queue] += f.length;
      ++sent;
      tx_frame = -1;
    }
  }

  // INPUTS FOR THE NEXT CYCLE
  void drive(bool traffic, int length_lo, int length_hi) {
    top->cls_qm_desc_valid = 0;
    top->pol_qm_result_valid = 0;
    if (traffic && (cycle % 4) == 2 && uniform() < opt.frame_prob) {
      new_frame(pick(length_lo, length_hi));
    }
    auto pol = pol_due.find(cycle);
    if (pol != pol_due.end()) {
      const Frame& f = frames[pol->second];
      top->pol_qm_result_valid = 1;
      top->pol_qm_result = (uint8_t)((f.color << 1) | (f.red_drop ? 1 : 0));
      pol_due.erase(pol);
    }
    read_ready = uniform() < opt.read_ready_prob;
    top->buf_sch_read_ready = read_ready;
    // The buffer may hold back a frame's first row, but after it offers a row in at least one of
    // any two cycles.
    bool due = !rows_waiting.empty() && rows_waiting.front().second > 0 && last_offer != cycle - 1;
    if (!row_offered && !rows_waiting.empty() && (due || uniform() < opt.row_prob)) row_offered = true;
    if (row_offered) last_offer = cycle;
    top->buf_sch_row_valid = row_offered;
    if (row_offered) {
      int id = rows_waiting.front().first;
      int r = rows_waiting.front().second;
      auto known = frames.find(id);
      check(known != frames.end(), "row offered for a frame the buffer model holds", 1, 0);
      if (known == frames.end()) {
        row_offered = false;
        rows_waiting.pop_front();
        top->buf_sch_row_valid = 0;
        top->m_axis_tready = uniform() < opt.tready_prob;
        return;
      }
      const Frame& f = known->second;
      uint32_t* w = top->buf_sch_row.data();
      for (int k = 0; k < 32; ++k) {
        int index = 32 * r + k;
        put_bits(w, 8 * k, 8, index < f.length ? f.bytes[index] : 0xEE);
      }
      put_bits(w, 256, 1, r == (f.length + 31) / 32 - 1);
    }
    top->m_axis_tready = uniform() < opt.tready_prob;
  }

  void run(int cycles, bool traffic, int length_lo, int length_hi) {
    for (int i = 0; i < cycles; ++i) {
      drive(traffic, length_lo, length_hi);
      tick();
    }
  }

  bool drained() {
    return decisions.empty() && selected.empty() && tx_frame < 0 && joins.empty() &&
           rows_waiting.empty() && release_due.empty() && reclaim_due.empty() &&
           std::all_of(std::begin(counted), std::end(counted),
                       [](const std::deque<int>& d) { return d.empty(); });
  }

  void drain() {
    int guard = 0;
    while (!drained() && guard < 400000) {
      drive(false, 64, 64);
      tick();
      ++guard;
    }
    run(20, false, 64, 64);
    check(drained(), "every admitted frame left", 1, 0);
  }

  // DEPTH TABLES AGAINST THE MODEL
  void check_depth_tables() {
    while (!releases.empty()) {
      apply_release(releases.front().second);
      releases.pop_front();
    }
    for (int q : active_queues) {
      uint32_t want[4] = {};
      put_bits(want, 0, 21, (uint64_t)qgreen[q]);
      put_bits(want, 21, 21, (uint64_t)qyellow[q]);
      put_bits(want, 42, 14, (uint64_t)qcells[q]);
      cfg_read_expect(kTblQueueDepth, q, want, false, 0);
    }
    for (int g : active_groups) {
      uint32_t want[4] = {};
      put_bits(want, 0, 21, (uint64_t)ggreen[g]);
      put_bits(want, 21, 21, (uint64_t)gyellow[g]);
      cfg_read_expect(kTblGroupDepth, g, want, false, 0);
    }
  }

  // SET-UP OF QUEUES
  void setup_random_queues(int nqueues, int ngroups, bool tight, int quantum_lo = 1522) {
    active_queues.clear();
    active_groups.clear();
    std::vector<int> all(kQueues);
    for (int q = 0; q < kQueues; ++q) all[q] = q;
    std::shuffle(all.begin(), all.end(), rng);
    active_queues.assign(all.begin(), all.begin() + nqueues);
    active_queues[0] = 255;
    std::vector<int> groups(kGroups);
    for (int g = 0; g < kGroups; ++g) groups[g] = g;
    std::shuffle(groups.begin(), groups.end(), rng);
    active_groups.assign(groups.begin(), groups.begin() + ngroups);
    active_groups[0] = 31;
    for (int q : active_queues) {
      QueueAdm a;
      a.green_alpha = tight ? pick(2, 8) : 15;
      a.yellow_alpha = tight ? pick(0, (int)a.green_alpha) : 15;
      a.green_thresh = tight ? pick(3000, 40000) : 2000000;
      a.yellow_thresh = tight ? pick(1500, (int)a.green_thresh) : 2000000;
      set_queue_adm(q, a);
      QueueSch s;
      s.quantum = pick(quantum_lo, std::max(quantum_lo, 4000));
      s.level = pick(0, 3) * 2 + (q & 1);
      set_queue_sch(q, s);
    }
    for (int g : active_groups) {
      GroupAdm a;
      a.green_thresh = tight ? pick(20000, 120000) : 2000000;
      a.yellow_thresh = tight ? pick(5000, (int)a.green_thresh) : 2000000;
      set_group_adm(g, a);
    }
  }

  // TESTS
  void test_random() {
    reserve = pick(64, 600);
    top->csr_qm_reserve_cells = reserve;
    wait_init();
    setup_random_queues(12, 4, true);
    // Light load, overload with slow uplink, light load with a fast uplink, and 10 Gb/s.
    const double load[4] = {0.06, 0.5, 0.1, 0.04};
    for (int phase = 0; phase < 4; ++phase) {
      opt.frame_prob = load[phase];
      opt.tready_prob = phase == 1 ? 0.3 : (phase == 2 ? 1.0 : 0.7);
      opt.uplink_25g = phase != 3;
      top->csr_sch_uplink_25g = opt.uplink_25g;
      run(opt.cycles / 4, true, 64, 1518);
      // Rewrite a scheduling row while frames are queued.
      if (phase == 1) {
        QueueSch s = qsch[active_queues[1]];
        s.level = 7;
        set_queue_sch(active_queues[1], s);
      }
    }
    drain();
    check_depth_tables();
    check(admitted > 100 && refused > 10 && red_dropped > 10, "traffic mix", 1, 0);
    check(cover_release_edge > 0, "releases next to a decision on their queue", 1, 0);
    check(cover_push_at_pop > 0, "admissions next to a selection of their queue", 1, 0);
    std::printf("admitted %d refused %d red dropped %d class dropped %d sent %d\n", admitted,
                refused, red_dropped, cls_dropped, sent);
    std::printf("releases next to a decision %d, admissions next to a selection %d\n",
                cover_release_edge, cover_push_at_pop);
  }

  void test_throughput(bool line_rate) {
    reserve = 0;
    top->csr_qm_reserve_cells = 0;
    wait_init();
    active_queues = {7};
    active_groups = {3};
    set_queue_adm(7, QueueAdm{15, 15, 2000000, 2000000});
    set_group_adm(3, GroupAdm{2000000, 2000000});
    set_queue_sch(7, QueueSch{1600, 2});
    opt.frame_prob = 1.0;
    opt.tready_prob = 1.0;
    opt.read_ready_prob = 1.0;
    opt.row_prob = 1.0;
    opt.cls_drop_prob = 0.0;
    opt.red_prob = 0.0;
    run(20000, true, 64, 64);
    drain();
    size_t n = starts.size();
    check(n > 1000, "frames measured", 1000, (int64_t)n);
    check(late_starts == 0, "frames that waited once the credit was not negative", 0, late_starts);
    if (n > 100) {
      double interval = (double)(starts[n - 50] - starts[50]) / (double)(n - 100);
      double ideal = 84.0 / (658436.0 / 65536.0);
      std::printf("minimum frames at 25 Gb/s: %.4f cycles apart, line rate %.4f\n", interval,
                  ideal);
      if (line_rate) {
        check(std::abs(interval - ideal) < 0.01, "back-to-back interval (x1e4)",
              (int64_t)(ideal * 1e4), (int64_t)(interval * 1e4));
      }
    }
  }

  // One queue near empty, so that pushes meet pops and releases meet decisions.
  void test_hazard() {
    reserve = 0;
    top->csr_qm_reserve_cells = 0;
    wait_init();
    active_queues = {42};
    active_groups = {9};
    set_queue_adm(42, QueueAdm{15, 15, 400, 300});
    set_group_adm(9, GroupAdm{2000000, 250});
    set_queue_sch(42, QueueSch{1522, 4});
    opt.frame_prob = 0.45;
    opt.tready_prob = 1.0;
    opt.read_ready_prob = 1.0;
    opt.row_prob = 1.0;
    opt.cls_drop_prob = 0.02;
    opt.red_prob = 0.2;
    run(opt.cycles, true, 64, 130);
    drain();
    check_depth_tables();
    check(cover_release_edge > 100, "releases next to a decision on their queue", 100,
          cover_release_edge);
    check(cover_push_at_pop > 100, "admissions next to a selection of their queue", 100,
          cover_push_at_pop);
    std::printf("admitted %d refused %d; releases next to a decision %d, admissions next to a "
                "selection %d\n", admitted, refused, cover_release_edge, cover_push_at_pop);
  }

  void test_drr() {
    reserve = 0;
    top->csr_qm_reserve_cells = 0;
    wait_init();
    active_queues = {10, 11};
    active_groups = {0};
    set_group_adm(0, GroupAdm{2000000, 2000000});
    for (int q : {10, 11, 12}) set_queue_adm(q, QueueAdm{15, 15, 2000000, 2000000});
    set_queue_sch(10, QueueSch{1600, 3});
    set_queue_sch(11, QueueSch{3200, 3});
    set_queue_sch(12, QueueSch{1600, 6});
    opt.frame_prob = 0.9;
    opt.tready_prob = 0.9;
    opt.cls_drop_prob = 0.0;
    opt.red_prob = 0.0;
    opt.uplink_25g = false;
    top->csr_sch_uplink_25g = 0;
    run(30000, true, 200, 1518);
    // A higher level goes first whenever it has a frame.
    active_queues = {10, 11, 12};
    run(6000, true, 200, 1518);
    int64_t b10 = bytes_by_queue[10], b11 = bytes_by_queue[11];
    drain();
    // Lengths that divide the quantum drive the deficit to exactly zero.
    for (int q : {13, 14}) {
      set_queue_adm(q, QueueAdm{15, 15, 2000000, 2000000});
      set_queue_sch(q, QueueSch{1600, 1});
    }
    active_queues = {13, 14};
    run(8000, true, 400, 400);
    drain();
    double share = (double)b11 / (double)std::max<int64_t>(1, b10);
    std::printf("backlogged shares: queue 10 %lld bytes, queue 11 %lld bytes, ratio %.3f\n",
                (long long)b10, (long long)b11, share);
    check(share > 1.8 && share < 2.2, "share ratio (x1000)", 2000, (int64_t)(share * 1000));
  }

  void test_tables() {
    // A request held from the first cycle after reset is served once the clear is done.
    uint32_t d[4] = {0x1234, 0, 0, 0};
    uint32_t r[4];
    bool error = false;
    int owner = -1;
    bool acked = cfg_access(true, kTblQueueSch, 5, d, r, &error, &owner, 2000);
    check(acked && !error && owner == 1, "request at cycle 0 served after the clear", 1, acked);
    check(rsp_init_done(), "clear done before the first answer", 1, 0);
    QueueSch s5{0x1234 & 0x3fff, 0};
    uint32_t want[4] = {};
    put_bits(want, 0, 14, s5.quantum);
    cfg_read_expect(kTblQueueSch, 5, want, false, 1);

    set_queue_adm(255, QueueAdm{3, 9, 123456, 654321});
    uint32_t qa[4] = {};
    put_bits(qa, 0, 4, 3);
    put_bits(qa, 4, 4, 9);
    put_bits(qa, 8, 21, 123456);
    put_bits(qa, 29, 21, 654321);
    cfg_read_expect(kTblQueueAdm, 255, qa, false, 0);
    set_group_adm(31, GroupAdm{77777, 1999999});
    uint32_t ga[4] = {};
    put_bits(ga, 0, 21, 77777);
    put_bits(ga, 21, 21, 1999999);
    cfg_read_expect(kTblGroupAdm, 31, ga, false, 0);
    set_queue_sch(200, QueueSch{9600, 7});
    uint32_t sa[4] = {};
    put_bits(sa, 0, 14, 9600);
    put_bits(sa, 14, 3, 7);
    cfg_read_expect(kTblQueueSch, 200, sa, false, 1);

    // Cleared rows read as zero.
    uint32_t zero[4] = {};
    cfg_read_expect(kTblQueueAdm, 17, zero, false, 0);
    cfg_read_expect(kTblQueueSch, 17, zero, false, 1);
    cfg_read_expect(kTblQueueDepth, 17, zero, false, 0);
    cfg_read_expect(kTblGroupDepth, 17, zero, false, 0);

    // Errors.
    cfg_write_expect(kTblQueueAdm, 256, d, true, 0);
    cfg_write_expect(kTblGroupAdm, 32, d, true, 0);
    cfg_write_expect(kTblQueueSch, 300, d, true, 1);
    cfg_write_expect(kTblQueueDepth, 3, d, true, 0);
    cfg_write_expect(kTblGroupDepth, 3, d, true, 0);
    cfg_read_expect(kTblGroupDepth, 40, zero, true, 0);
    // A table of another unit is left alone.
    acked = cfg_access(false, kTblVlan, 3, nullptr, r, &error, &owner, 30);
    check(!acked, "no answer for a table of another unit", 0, acked);
  }

  void test_reset() {
    wait_init();
    setup_random_queues(8, 3, false);
    run(6000, true, 64, 1518);
    // Reset in the middle of traffic, then start over with a fresh model.
    reset(3);
    check(!rsp_init_done(), "clear starts again after reset", 0, 1);
    wait_init();
    // Jumbo frames need quanta of at least the largest frame.
    setup_random_queues(8, 3, false, 9600);
    run(6000, true, 64, 9600);
    drain();
    check_depth_tables();
  }
};

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  Options opt;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) opt.test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) opt.seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
    if (arg.rfind("+cycles=", 0) == 0) opt.cycles = std::atoi(arg.c_str() + 8);
  }
  Bench bench(opt, argc, argv);
  if (opt.test == "tables") {
    // The request is presented while the reset is released.
    bench.top->rst_n = 0;
    bench.idle_inputs();
    bench.top->clk = 0;
    bench.top->eval();
    bench.top->clk = 1;
    bench.top->eval();
    bench.top->rst_n = 1;
    bench.cycle = 0;
    bench.clear_model();
    bench.test_tables();
  } else {
    bench.reset(4);
    if (opt.test == "random") {
      bench.test_random();
    } else if (opt.test == "throughput") {
      bench.test_throughput(false);
    } else if (opt.test == "line-rate") {
      bench.test_throughput(true);
    } else if (opt.test == "hazard") {
      bench.test_hazard();
    } else if (opt.test == "drr") {
      bench.test_drr();
    } else if (opt.test == "reset") {
      bench.test_reset();
    } else {
      std::printf("unknown test %s\n", opt.test.c_str());
      return 2;
    }
  }
  bench.top->final();
  std::printf("%s: %d checks, %d failures\n", opt.test.c_str(), bench.checks, bench.failures);
  return (bench.failures == 0 && bench.checks > 0) ? 0 : 1;
}
