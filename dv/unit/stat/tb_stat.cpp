// Unit test of the statistics against a counter model written from the interface note.
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vask_stat.h"
#include "verilated.h"

#ifndef STAT_PORTS
#define STAT_PORTS 4
#endif
#ifndef STAT_ALLOCS
#define STAT_ALLOCS 512
#endif

namespace {

constexpr int kPorts = STAT_PORTS;
constexpr int kAllocs = STAT_ALLOCS;
constexpr int kVlans = 4096;
constexpr int kAggs = 128 * kPorts;
constexpr int kCounters = 6;
constexpr int kDataWords = 12;
constexpr uint64_t kInitBound = 8192;

// Rules of the interface note, with V = W + 1 the cycle in which the command
// reaches the unit: frames with A <= W + 4 and charges in cycles up to W are
// in the snapshot. Per-aggregate rows follow the per-VLAN rule.
constexpr uint64_t kVlanReach = 3;  // A <= V + 3
constexpr uint64_t kVlanDoneBound = 4;
constexpr uint64_t kGrantDoneBound = 515;

// Stage offsets from the admission cycle A
constexpr uint64_t kDescBeforeA = 10;
constexpr uint64_t kColorBeforeA = 2;

// Port layouts of the packed structs
constexpr int kDescDrop = 69;
constexpr int kDescVid = 57;
constexpr int kDescLength = 21;
constexpr int kChargeBits = 28;
constexpr int kChargeAlloc = 19;
constexpr int kCmdTable = 17;
constexpr int kResultAggRed = 12;
constexpr int kResultAgg = 3;
constexpr int kCmdClear = 16;

enum Color { kGreen = 0, kYellow = 1, kRed = 2 };
enum Table { kVlanTable = 0, kGrantTable = 1, kAggTable = 2 };

struct Row {
  uint64_t value[kCounters] = {0, 0, 0, 0, 0, 0};
};

struct Frame {
  bool drop = false;
  int vid = 0;
  int length = 64;
  Color color = kGreen;  // color leaving the policer
  bool red_drop = false;  // with color red: dropped, else re-marked
  int agg = 0;  // given for every frame, counted only with agg_red
  bool agg_red = false;  // the aggregate turned the frame red
};

struct Charge {
  bool valid = false;
  int alloc = 0;
  uint32_t words = 0;
};

struct Command {
  Table table = kVlanTable;
  bool clear = false;
  int row = 0;
};

const char* table_name(Table table) {
  return table == kGrantTable ? "ID" : (table == kAggTable ? "aggregate" : "VLAN");
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    words[bit / 32] &= ~(1u << (bit % 32));
    words[bit / 32] |= uint32_t((value >> i) & 1u) << (bit % 32);
  }
}

uint32_t* words_of(uint32_t& value) { return &value; }
template <std::size_t N>
uint32_t* words_of(VlWide<N>& value) {
  return value.data();
}

// The arguments go to the context before the model is built, because the
// model takes its random initial values when it is constructed.
VerilatedContext* with_arguments(VerilatedContext* context, int argc, char** argv) {
  context->commandArgs(argc, argv);
  return context;
}

struct Bench {
  Bench(int argc, char** argv) : top{with_arguments(&context, argc, argv)} {}

  VerilatedContext context;
  Vask_stat top;
  std::mt19937_64 rng{1};
  uint64_t cycle = 0;
  int checks = 0;
  int failures = 0;
  bool in_reset = false;

  // Model
  std::vector<Row> vlan = std::vector<Row>(kVlans);
  std::vector<Row> grant = std::vector<Row>(kPorts * 512);
  std::vector<Row> aggs = std::vector<Row>(kAggs);
  std::set<int> touched_vlans;
  std::set<int> touched_ids;
  std::set<int> touched_aggs;

  // Stimulus keyed by cycle
  std::map<uint64_t, Frame> descs;
  std::map<uint64_t, Frame> colors;
  std::map<uint64_t, Frame> admissions;
  std::map<uint64_t, std::array<Charge, kPorts>> charges;

  // Command in flight
  bool command_busy = false;
  Command command;
  uint64_t command_cycle = 0;
  bool have_expected = true;
  Row expected;
  bool compare_next = false;
  int commands_done = 0;
  uint64_t init_cycle = ~0ull;
  int vlan_meets = 0;
  int grant_meets = 0;
  int agg_meets = 0;
  int agg_clears_at_last_in = 0;  // clear of the frame's aggregate, A = W + 4
  int agg_clears_at_first_out = 0;  // clear of the frame's aggregate, A = W + 5
  int last_agg_clear_row = -1;
  uint64_t last_agg_clear_cycle = 0;  // the model's snapshot cycle, W + 4
  bool read_all_aggs = false;  // read back rows without agg_red frames too

  void check(bool ok, const char* what, uint64_t expected_value, uint64_t seen_value) {
    ++checks;
    if (!ok) {
      ++failures;
      if (failures <= 40) {
        std::printf("FAIL cycle %llu: %s expected 0x%llx seen 0x%llx\n",
                    (unsigned long long)cycle, what, (unsigned long long)expected_value,
                    (unsigned long long)seen_value);
      }
    }
  }

  // RESET AND CLOCK
  void reset(int low_cycles) {
    in_reset = true;
    top.rst_n = 0;
    clear_inputs();
    for (int i = 0; i < low_cycles; ++i) edge();
    // Released just after a rising edge, so cycle 0 is the first cycle with rst_n high.
    top.rst_n = 1;
    in_reset = false;
    cycle = 0;
    descs.clear();
    colors.clear();
    admissions.clear();
    charges.clear();
    command_busy = false;
    have_expected = true;
    compare_next = false;
    init_cycle = ~0ull;
    last_agg_clear_row = -1;
    for (Row& row : vlan) row = Row();
    for (Row& row : grant) row = Row();
    for (Row& row : aggs) row = Row();
  }

  void edge() {
    top.clk = 0;
    top.eval();
    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();
  }

  void clear_inputs() {
    top.cls_stat_desc_valid = 0;
    std::memset(words_of(top.cls_stat_desc), 0, sizeof(top.cls_stat_desc));
    top.pol_stat_result_valid = 0;
    top.pol_stat_result = 0;
    top.tl_stat_charge_valid = 0;
    std::memset(words_of(top.tl_stat_charge), 0, sizeof(top.tl_stat_charge));
    top.csr_stat_cmd_valid = 0;
    top.csr_stat_cmd = 0;
  }

  // STIMULUS
  // A frame admitted at A (a multiple of four) shows its descriptor at A - 10
  // and its color at A - 2.
  bool schedule_frame(uint64_t a, const Frame& frame) {
    if (a % 4 != 0 || a < cycle + kDescBeforeA || admissions.count(a)) return false;
    descs[a - kDescBeforeA] = frame;
    if (!frame.drop) colors[a - kColorBeforeA] = frame;
    admissions[a] = frame;
    return true;
  }

  void schedule_charge(uint64_t at, int port, int alloc, uint32_t words) {
    Charge& charge = charges[at][port];
    charge.valid = true;
    charge.alloc = alloc;
    charge.words = words;
  }

  void issue_command(const Command& next, uint64_t at) {
    command = next;
    command_cycle = at;
    command_busy = true;
    have_expected = false;
  }

  void drive() {
    clear_inputs();
    auto desc = descs.find(cycle);
    if (desc != descs.end()) {
      top.cls_stat_desc_valid = 1;
      uint32_t* words = words_of(top.cls_stat_desc);
      set_bits(words, kDescDrop, 1, desc->second.drop);
      set_bits(words, kDescVid, 12, desc->second.vid);
      set_bits(words, kDescLength, 14, desc->second.length);
    }
    auto color = colors.find(cycle);
    if (color != colors.end()) {
      top.pol_stat_result_valid = 1;
      const Frame& frame = color->second;
      bool drop = frame.color == kRed && frame.red_drop;
      top.pol_stat_result = uint16_t((uint32_t(frame.agg_red) << kResultAggRed) |
                                     (uint32_t(frame.agg) << kResultAgg) |
                                     (uint32_t(frame.color) << 1) | (drop ? 1u : 0u));
    }
    auto charge = charges.find(cycle);
    if (charge != charges.end()) {
      uint32_t* words = words_of(top.tl_stat_charge);
      for (int p = 0; p < kPorts; ++p) {
        const Charge& c = charge->second[p];
        if (!c.valid) continue;
        top.tl_stat_charge_valid |= 1u << p;
        set_bits(words, kChargeBits * p, 16, c.words);
        set_bits(words, kChargeBits * p + 16, 3, rng() & 7);
        set_bits(words, kChargeBits * p + kChargeAlloc, 9, c.alloc);
      }
    }
    if (command_busy && command_cycle == cycle) {
      top.csr_stat_cmd_valid = 1;
      top.csr_stat_cmd = (uint32_t(command.table) << kCmdTable) |
                         (uint32_t(command.clear) << kCmdClear) | uint32_t(command.row);
    }
  }

  // MODEL
  Row& model_row(Table table, int row) {
    if (table == kGrantTable) return grant[row];
    if (table == kAggTable) return aggs[row];
    return vlan[row];
  }

  void model_snapshot() {
    Row& row = model_row(command.table, command.row);
    expected = row;
    have_expected = true;
    if (command.clear) row = Row();
    if (command.table == kAggTable && command.clear) {
      last_agg_clear_row = command.row;
      last_agg_clear_cycle = cycle;
      auto admission = admissions.find(cycle);
      if (admission != admissions.end() && !admission->second.drop &&
          admission->second.agg_red && admission->second.agg == command.row) {
        ++agg_clears_at_last_in;
      }
    }
  }

  void model_step() {
    auto admission = admissions.find(cycle);
    if (admission != admissions.end() && !admission->second.drop) {
      const Frame& frame = admission->second;
      Row& row = vlan[frame.vid];
      Color counted = (frame.color == kRed && !frame.red_drop) ? kYellow : frame.color;
      row.value[2 * counted] += uint64_t(frame.length);
      row.value[2 * counted + 1] += 1;
      touched_vlans.insert(frame.vid);
      if (command_busy && command.table == kVlanTable && command.row == frame.vid &&
          cycle + 8 >= command_cycle && cycle <= command_cycle + 8) {
        ++vlan_meets;
      }
      if (frame.agg_red) {
        aggs[frame.agg].value[0] += uint64_t(frame.length);
        aggs[frame.agg].value[1] += 1;
        touched_aggs.insert(frame.agg);
        if (command_busy && command.table == kAggTable && command.row == frame.agg &&
            cycle + 8 >= command_cycle && cycle <= command_cycle + 8) {
          ++agg_meets;
        }
        if (frame.agg == last_agg_clear_row && cycle == last_agg_clear_cycle + 1) {
          ++agg_clears_at_first_out;
        }
      }
    }
    if (!have_expected && command.table != kGrantTable && command_cycle + kVlanReach == cycle) {
      model_snapshot();
    }

    auto charge = charges.find(cycle);
    if (charge != charges.end()) {
      for (int p = 0; p < kPorts; ++p) {
        const Charge& c = charge->second[p];
        if (!c.valid || c.words == 0) continue;
        int id = 512 * p + c.alloc;
        grant[id].value[0] += c.words;
        grant[id].value[1] += 1;
        touched_ids.insert(id);
        if (command_busy && command.table == kGrantTable && command.row == id &&
            cycle + 4 >= command_cycle &&
            cycle <= command_cycle + 4) {
          ++grant_meets;
        }
      }
    }
    if (!have_expected && command.table == kGrantTable && command_cycle == cycle + 1) {
      model_snapshot();
    }
  }

  // OUTPUTS
  void sample() {
    // The unit may answer before the model's snapshot cycle when no frame can
    // fall between them, and the data registers hold until the next command.
    if (compare_next && have_expected) {
      compare_next = false;
      const uint32_t* data = top.stat_csr_data.data();
      for (int k = 0; k < kDataWords; ++k) {
        uint64_t want = 0;
        if (command.table == kVlanTable || k < 4) {
          want = uint32_t(expected.value[k / 2] >> (32 * (k % 2)));
        }
        char what[96];
        std::snprintf(what, sizeof(what), "%s row %d STAT_DATA%d", table_name(command.table),
                      command.row, k);
        check(data[k] == want, what, want, data[k]);
      }
      ++commands_done;
    }
    if (top.stat_csr_done) {
      check(command_busy && cycle >= command_cycle + 1, "done without a command", 1, 0);
      // A command that arrives before init_done waits for the clear.
      uint64_t bound = command.table == kGrantTable ? kGrantDoneBound : kVlanDoneBound;
      uint64_t from = std::max(command_cycle, init_cycle);
      check(cycle <= from + bound, "command took too long", from + bound, cycle);
      command_busy = false;
      compare_next = true;
    }
  }

  void step() {
    drive();
    top.eval();
    if (top.stat_csr_init_done && init_cycle > cycle) init_cycle = cycle;
    sample();
    model_step();
    edge();
    ++cycle;
  }

  void wait_init() {
    uint64_t start = cycle;
    while (!top.stat_csr_init_done) {
      step();
      if (cycle > start + kInitBound) {
        check(false, "init_done within 8,192 cycles", kInitBound, cycle - start);
        return;
      }
    }
  }

  void settle() {
    while (command_busy || compare_next) step();
  }

  void run_command(const Command& next, uint64_t at) {
    issue_command(next, at);
    uint64_t limit = cycle + kGrantDoneBound + 16;
    while ((command_busy || compare_next) && cycle < limit) step();
    check(!command_busy, "command never finished", 0, 1);
  }

  void drain(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  // Reads back every row the test touched, without clearing.
  void read_back() {
    settle();
    drain(24);
    for (int vid : touched_vlans) run_command({kVlanTable, false, vid}, cycle + 1);
    for (int id : touched_ids) run_command({kGrantTable, false, id}, cycle + 1);
    if (read_all_aggs) {
      for (int agg = 0; agg < kAggs; ++agg) run_command({kAggTable, false, agg}, cycle + 1);
    } else {
      for (int agg : touched_aggs) run_command({kAggTable, false, agg}, cycle + 1);
    }
  }

  int finish(const char* name) {
    std::printf("%s: %d checks, %d failures, %d commands, %d command/frame meetings, "
                "%d command/charge meetings, %d aggregate command/frame meetings\n",
                name, checks, failures, commands_done, vlan_meets, grant_meets, agg_meets);
    if (failures == 0) std::printf("PASS %s\n", name);
    return failures == 0 ? 0 : 1;
  }

  // RANDOM PIECES
  // A frame that its aggregate turned red leaves the policer red, as the
  // aggregate's color is the worse one. Its aggregate comes from aggs or,
  // with aggs empty, from the whole table.
  Frame random_frame(const std::vector<int>& vids, const std::vector<int>& agg_rows = {},
                     int agg_red_percent = 0) {
    Frame frame;
    frame.drop = (rng() % 10) == 0;
    frame.vid = vids[rng() % vids.size()];
    uint64_t pick = rng() % 8;
    frame.length = pick == 0 ? 9600 : (pick == 1 ? 64 : int(64 + rng() % 1500));
    frame.color = Color(rng() % 3);
    frame.red_drop = (rng() % 2) == 0;
    frame.agg = agg_rows.empty() ? int(rng() % kAggs) : agg_rows[rng() % agg_rows.size()];
    frame.agg_red = int(rng() % 100) < agg_red_percent;
    if (frame.agg_red) frame.color = kRed;
    return frame;
  }

  uint32_t random_words() {
    uint64_t pick = rng() % 10;
    if (pick == 0) return 0;
    if (pick == 1) return 65535;
    return uint32_t(1 + rng() % 3000);
  }
};

// Commands follow each other with random gaps so that their arrival takes
// every offset against the frames and charges of the same row.
void random_commands(Bench& b, uint64_t until, const std::vector<int>& vids,
                     const std::vector<int>& ids, int grant_share,
                     const std::vector<int>& aggs = {}, int agg_share = 0) {
  while (b.cycle < until) {
    if (!b.command_busy && !b.compare_next) {
      Command next;
      int pick = int(b.rng() % 100);
      if (!ids.empty() && pick < grant_share) {
        next.table = kGrantTable;
        next.row = ids[b.rng() % ids.size()];
      } else if (!aggs.empty() && (pick < grant_share + agg_share || vids.empty())) {
        next.table = kAggTable;
        next.row = aggs[b.rng() % aggs.size()];
      } else {
        next.table = kVlanTable;
        next.row = vids[b.rng() % vids.size()];
      }
      next.clear = (b.rng() % 2) == 0;
      b.issue_command(next, b.cycle + 1 + b.rng() % 6);
    }
    b.step();
  }
}

// A charge stream per port, at most one map of records long.
void schedule_streams(Bench& b, uint64_t from, uint64_t until, const std::vector<int>& allocs,
                      bool repeat_allocs) {
  for (int p = 0; p < kPorts; ++p) {
    uint64_t at = from + b.rng() % 8;
    while (at < until) {
      int length = 1 + int(b.rng() % std::min<size_t>(allocs.size(), 64));
      std::vector<int> order = allocs;
      std::shuffle(order.begin(), order.end(), b.rng);
      for (int k = 0; k < length && at < until; ++k, ++at) {
        int alloc = repeat_allocs ? allocs[b.rng() % allocs.size()] : order[k % order.size()];
        b.schedule_charge(at, p, alloc, b.random_words());
      }
      at += b.rng() % 24;
    }
  }
}

std::vector<int> grant_rows(const std::vector<int>& allocs) {
  std::vector<int> rows;
  for (int p = 0; p < kPorts; ++p) {
    for (int alloc : allocs) rows.push_back(512 * p + alloc);
  }
  return rows;
}

// One VID at line rate, every color, with reads and clears of that VID racing
// the stream at every offset.
int test_line_rate(Bench& b) {
  std::vector<int> vids = {1000};
  uint64_t start = b.cycle + 16;
  uint64_t until = start + 6000;
  for (uint64_t a = (start + 3) & ~3ull; a < until; a += 4) {
    Frame frame = b.random_frame(vids);
    frame.drop = false;
    frame.color = Color((a / 4) % 3);
    frame.red_drop = (a / 12) % 2 == 0;
    if ((a / 4) % 7 == 0) frame.color = Color(b.rng() % 3);
    b.schedule_frame(a, frame);
  }
  random_commands(b, until, vids, {}, 0);
  b.read_back();
  return b.finish("line-rate");
}

std::vector<int> edge_aggs() { return {0, 1, kAggs / 2, kAggs / 2 + 1, kAggs - 2, kAggs - 1}; }

// Random VIDs and aggregates, neighbours that share a RAM row included, and all
// ports charging together, with random commands on all three tables.
int test_random(Bench& b, int length) {
  std::vector<int> vids = {0, 1, 2, 3, 4094, 4095, 700, 701, 1234};
  std::vector<int> allocs = {0, 1, 2, 5, kAllocs - 1, kAllocs / 2};
  std::vector<int> ids = grant_rows(allocs);
  std::vector<int> aggs = edge_aggs();
  uint64_t start = b.cycle + 16;
  uint64_t until = start + uint64_t(length);
  for (uint64_t a = (start + 3) & ~3ull; a < until; a += 4) {
    if (b.rng() % 4 != 0) b.schedule_frame(a, b.random_frame(vids, aggs, 30));
  }
  schedule_streams(b, start, until, allocs, true);
  random_commands(b, until, vids, ids, 40, aggs, 25);
  b.read_all_aggs = true;
  b.read_back();
  return b.finish("random");
}

// Charge streams on all four ports at once, commands on charged IDs at every
// offset, and commands that wait behind a stream while their own ID is charged.
int test_grant(Bench& b) {
  std::vector<int> allocs;
  for (int i = 0; i < 40; ++i) allocs.push_back(i * (kAllocs / 40));
  std::vector<int> ids = grant_rows(allocs);
  uint64_t start = b.cycle + 8;
  uint64_t until = start + 8000;
  schedule_streams(b, start, until, allocs, false);
  random_commands(b, until, {}, ids, 100);

  // A full map's stream on port 0 with the command's own ID near its end
  b.settle();
  uint64_t at = b.cycle + 4;
  std::vector<int> order;
  for (int i = 0; i < kAllocs; ++i) order.push_back(i);
  std::shuffle(order.begin(), order.end(), b.rng);
  int target = order[kAllocs - 3];
  for (int k = 0; k < kAllocs; ++k) b.schedule_charge(at + k, 0, order[k], 100 + k);
  b.run_command({kGrantTable, true, target}, at + 1);
  b.read_back();
  return b.finish("grant");
}

// Reset in the middle of traffic with a command in the first cycle after it.
int test_reset(Bench& b) {
  std::vector<int> vids = {5, 6, 7};
  std::vector<int> allocs = {3, 4};
  std::vector<int> ids = grant_rows(allocs);
  std::vector<int> aggs = {9, 10, 11};
  uint64_t start = b.cycle + 16;
  uint64_t until = start + 400;
  for (uint64_t a = (start + 3) & ~3ull; a < until + 40; a += 4) {
    b.schedule_frame(a, b.random_frame(vids, aggs, 30));
  }
  schedule_streams(b, start, until + 40, allocs, true);
  random_commands(b, until, vids, ids, 40, aggs, 25);

  b.reset(3);
  b.issue_command({kVlanTable, true, 6}, 0);
  b.wait_init();
  b.settle();

  b.issue_command({kGrantTable, false, ids[1]}, b.cycle + 1);
  b.settle();
  b.issue_command({kAggTable, false, aggs[1]}, b.cycle + 1);
  b.settle();

  start = b.cycle + 16;
  until = start + 2000;
  for (uint64_t a = (start + 3) & ~3ull; a < until; a += 4) {
    b.schedule_frame(a, b.random_frame(vids, aggs, 30));
  }
  schedule_streams(b, start, until, allocs, true);
  random_commands(b, until, vids, ids, 40, aggs, 25);
  b.read_back();
  return b.finish("reset");
}

// Counters carried past 2^32: one VID with maximum frames at line rate, and
// one ID per port charged the maximum in back-to-back cycles, with reads racing.
int test_carry(Bench& b) {
  std::vector<int> vids = {2047};
  std::vector<int> ids;
  for (int p = 0; p < kPorts; ++p) ids.push_back(512 * p + 7);
  uint64_t start = b.cycle + 16;
  uint64_t until = start + 1900000;
  for (uint64_t a = (start + 3) & ~3ull; a < until; a += 4) {
    Frame frame;
    frame.vid = vids[0];
    frame.length = 9600;
    frame.color = (a / 4) % 50 == 0 ? kYellow : kGreen;
    b.schedule_frame(a, frame);
  }
  // Short streams put the carry on the last charge but one, whose high half
  // then reaches the last charge only through the forwarding.
  const uint64_t stream_lengths[] = {2, 3, 512, 5};
  for (int p = 0; p < kPorts; ++p) {
    uint64_t length = stream_lengths[p];
    for (uint64_t at = start; at < start + 250000; at += length + 4) {
      for (uint64_t k = 0; k < length; ++k) b.schedule_charge(at + k, p, 7, 65535);
    }
  }
  while (b.cycle < until) {
    if (!b.command_busy && !b.compare_next) {
      bool grant = (b.rng() % 2) == 0 && b.cycle < start + 260000;
      Command next{grant ? kGrantTable : kVlanTable, false,
                   grant ? ids[b.rng() % ids.size()] : vids[0]};
      b.issue_command(next, b.cycle + 1 + b.rng() % 2000);
    }
    b.step();
  }
  b.read_back();
  return b.finish("carry");
}

// Frames at line rate on random aggregates, three in four with agg_red, half of
// them on the row pairs of edge_aggs and half anywhere in the table, with
// commands on both frame tables. Every aggregate row is read back at the end,
// so a count at an aggregate without agg_red would show.
int test_agg_line_rate(Bench& b) {
  std::vector<int> vids = {40, 41, 3000};
  std::vector<int> hot = edge_aggs();
  uint64_t start = b.cycle + 16;
  uint64_t until = start + 16000;
  for (uint64_t a = (start + 3) & ~3ull; a < until; a += 4) {
    bool anywhere = (b.rng() % 2) == 0;
    Frame frame = b.random_frame(vids, anywhere ? std::vector<int>{} : hot, 75);
    frame.drop = (b.rng() % 20) == 0;
    b.schedule_frame(a, frame);
  }
  random_commands(b, until, vids, {}, 0, hot, 75);
  b.read_all_aggs = true;
  b.read_back();
  b.check(b.agg_meets > 0, "aggregate commands meeting their frames", 1, 0);
  return b.finish("agg-line-rate");
}

// Clears of one aggregate racing a line-rate stream on it and on the other
// aggregate of its RAM row, with arrivals at every offset, so frames fall at
// A = W + 4 (in the snapshot, then cleared) and at A = W + 5 (counted after).
int test_agg_race(Bench& b) {
  std::vector<int> vids = {77};
  int pair = 2 * int(b.rng() % (kAggs / 2));
  std::vector<int> aggs = {pair, pair + 1};
  uint64_t start = b.cycle + 16;
  uint64_t until = start + 12000;
  for (uint64_t a = (start + 3) & ~3ull; a < until; a += 4) {
    Frame frame = b.random_frame(vids, aggs, 85);
    frame.drop = false;
    b.schedule_frame(a, frame);
  }
  while (b.cycle < until) {
    if (!b.command_busy && !b.compare_next) {
      Command next;
      next.table = (b.rng() % 5) == 0 ? kVlanTable : kAggTable;
      next.row = next.table == kVlanTable ? vids[0] : aggs[b.rng() % 2];
      next.clear = (b.rng() % 4) != 0;
      b.issue_command(next, b.cycle + 1 + b.rng() % 6);
    }
    b.step();
  }
  b.read_all_aggs = true;
  b.read_back();
  b.check(b.agg_clears_at_last_in > 0, "clears meeting a frame at A = W + 4", 1, 0);
  b.check(b.agg_clears_at_first_out > 0, "clears meeting a frame at A = W + 5", 1, 0);
  std::printf("agg-race: %d clears at A = W + 4, %d at A = W + 5\n", b.agg_clears_at_last_in,
              b.agg_clears_at_first_out);
  return b.finish("agg-race");
}

// Red bytes of one aggregate carried past 2^32 by maximum frames at line rate,
// with reads racing.
int test_agg_carry(Bench& b) {
  std::vector<int> vids = {12};
  int agg = kAggs - 1;
  uint64_t start = b.cycle + 16;
  uint64_t until = start + 1900000;
  for (uint64_t a = (start + 3) & ~3ull; a < until; a += 4) {
    Frame frame;
    frame.vid = vids[0];
    frame.length = 9600;
    frame.color = kRed;
    frame.red_drop = (a / 4) % 2 == 0;
    frame.agg = agg;
    frame.agg_red = true;
    b.schedule_frame(a, frame);
  }
  while (b.cycle < until) {
    if (!b.command_busy && !b.compare_next) {
      bool vlan = (b.rng() % 4) == 0;
      Command next{vlan ? kVlanTable : kAggTable, false, vlan ? vids[0] : agg};
      b.issue_command(next, b.cycle + 1 + b.rng() % 2000);
    }
    b.step();
  }
  b.read_back();
  b.check(b.aggs[agg].value[0] >> 32 != 0, "aggregate bytes past 2^32", 1, 0);
  return b.finish("agg-carry");
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  std::string test = "random";
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }
  bench.rng.seed(seed);
  bench.reset(4);
  bench.wait_init();
  int status;
  if (test == "line_rate") {
    status = test_line_rate(bench);
  } else if (test == "grant") {
    status = test_grant(bench);
  } else if (test == "carry") {
    status = test_carry(bench);
  } else if (test == "reset") {
    status = test_reset(bench);
  } else if (test == "agg_line_rate") {
    status = test_agg_line_rate(bench);
  } else if (test == "agg_race") {
    status = test_agg_race(bench);
  } else if (test == "agg_carry") {
    status = test_agg_carry(bench);
  } else if (test == "random") {
    status = test_random(bench, 20000);
  } else {
    std::printf("unknown test %s\n", test.c_str());
    status = 1;
  }
  bench.top.final();
  return status;
}
