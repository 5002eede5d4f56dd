#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

#include "Vask_top.h"
#include "signals.h"
#include "verilated.h"

namespace ask {

namespace {

constexpr uint64_t kPrintLimit = 40;

}  // namespace

Harness::Harness(int argc, char** argv, const Sizes& sizes, uint32_t seed)
    : sizes_(sizes),
      context_(new VerilatedContext),
      top_(nullptr),
      random_(seed),
      model_(sizes),
      registers_(sizes, &model_),
      axil_(*this, seed * 7 + 1),
      uplink_(*this, seed * 7 + 2) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_ = new Vask_top(context_);
  for (int p = 0; p < sizes.num_ports; p++) {
    framers_.push_back(std::make_unique<FramerPort>());
  }
  top_->clk = 1;
  top_->rst_n = 1;
  top_->eval();
  registers_.add_apply_listener([this](uint64_t frame_start, uint64_t pass_start) {
    last_apply_frame_start_ = frame_start;
    last_apply_pass_start_ = pass_start;
  });
}

Harness::~Harness() {
  top_->final();
  delete top_;
  delete context_;
}

// RESET
void Harness::assert_reset_now() {
  top_->rst_n = 0;
  top_->eval();
  in_reset_ = true;
}

void Harness::reset(uint32_t low_cycles) {
  assert_reset_now();
  for (uint32_t i = 0; i < low_cycles; i++) step();

  model_.reset();
  registers_.reset();
  for (auto& framer : framers_) framer->reset();
  axil_.reset();
  uplink_.reset();
  cycle_ = 0;
  last_table_command_ = 0;
  last_apply_frame_start_ = 0;
  last_apply_pass_start_ = 0;
  last_end_cycle_ = 0;

  // Released just after a rising edge, so cycle 0 is the first cycle with rst_n high.
  top_->rst_n = 1;
  top_->eval();
  in_reset_ = false;
}

// ONE CYCLE
void Harness::step() {
  std::vector<std::pair<int, FramerWord>> presented;

  // DRIVE
  uint64_t valid = 0;
  for (int p = 0; p < sizes_.num_ports; p++) {
    FramerWord word;
    bool present = !in_reset_ && framers_[p]->next_word(cycle_, &word);
    if (!present) {
      word.kind = int(random_() % 3);
      word.sof = random_() & 1;
      word.eof = random_() & 1;
      word.data = random_();
      word.terminal = int(random_() % 128);
    } else {
      presented.push_back({p, word});
    }
    valid |= uint64_t(present) << p;
    put_bits(top_->framer_ing_kind, 2 * p, 2, uint64_t(word.kind));
    put_bits(top_->framer_ing_sof, p, 1, word.sof);
    put_bits(top_->framer_ing_eof, p, 1, word.eof);
    put_bits(top_->framer_ing_last_bytes, 2 * p, 2, uint64_t(word.last_bytes));
    put_bits(top_->framer_ing_fcs_error, p, 1, word.fcs_error);
    put_bits(top_->framer_ing_terminal, 7 * p, 7, uint64_t(word.terminal));
    put_bits(top_->framer_ing_alloc, 9 * p, 9, uint64_t(word.alloc));
    put_bits(top_->framer_ing_frame_tag, 2 * p, 2, uint64_t(word.frame_tag));
    put_bits(top_->framer_ing_data, 32 * p, 32, word.data);
  }
  put_bits(top_->framer_ing_valid, 0, sizes_.num_ports, valid);
  put_bits(top_->tl_framer_grant_ready, 0, sizes_.num_ports, grant_ready_);
  axil_.drive(top_, cycle_);
  uplink_.drive(top_, cycle_);

  context_->timeInc(1);
  top_->clk = 0;
  top_->eval();
  design_errors();

  // SAMPLE
  if (in_reset_) {
    bool quiet = !top_->s_axil_awready && !top_->s_axil_wready && !top_->s_axil_arready &&
                 !top_->s_axil_bvalid && !top_->s_axil_rvalid && !top_->m_axis_tvalid &&
                 get_bits(top_->tl_framer_grant_valid, 0, sizes_.num_ports) == 0;
    if (!quiet) {
      fail(cycle_, "ready or valid high during reset (awready %d wready %d arready %d bvalid %d "
                   "rvalid %d tvalid %d grant_valid 0x%llx)",
           top_->s_axil_awready, top_->s_axil_wready, top_->s_axil_arready, top_->s_axil_bvalid,
           top_->s_axil_rvalid, top_->m_axis_tvalid,
           (unsigned long long)get_bits(top_->tl_framer_grant_valid, 0, sizes_.num_ports));
    }
    checks_++;
  } else {
    axil_.sample(top_, cycle_);
    for (auto& [port, word] : presented) {
      model_.framer_word(port, word, cycle_);
      if (word.kind == 0 && word.eof) {
        last_end_cycle_ = cycle_;
        last_end_port_ = port;
      }
    }
    uplink_.sample(top_, cycle_);
    registers_.advance(cycle_);
    model_.tick(cycle_);
    for (auto& monitor : monitors_) monitor(cycle_);

    bool frame_start = cycle_ % kFrameCycles == 0;
    if (bool(top_->frame_start) != frame_start) {
      fail(cycle_, "frame_start expected %d, seen %d", frame_start, top_->frame_start);
    }
  }

  context_->timeInc(1);
  top_->clk = 1;
  top_->eval();
  design_errors();
  cycle_++;
  total_cycles_++;
  if (total_cycles_ > watchdog_ && !hung_) {
    hung_ = true;
    fail(cycle_, "watchdog: test still running after %llu cycles", (unsigned long long)watchdog_);
    throw std::runtime_error("watchdog");
  }
}

// An assertion in a bound checker stops nothing, so it is counted here as a failure.
void Harness::design_errors() {
  if (!context_->gotError() && !context_->gotFinish()) return;
  fail(cycle_, "assertion or $stop in the design, see the message above");
  context_->gotError(false);
  context_->gotFinish(false);
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

bool Harness::wait_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t i = 0; i < limit; i++) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  fail(cycle_, "timed out after %llu cycles waiting for %s", (unsigned long long)limit, what);
  return false;
}

bool Harness::traffic_idle() const {
  for (const auto& framer : framers_) {
    if (framer->busy()) return false;
  }
  return true;
}

bool Harness::top_valid() const { return top_->m_axis_tvalid; }

// REGISTER ACCESS
uint32_t Harness::write(uint32_t address, uint32_t data, uint32_t strobes) {
  auto write = axil_.post_write(address, data, strobes);
  wait_until([&] { return write->done; }, 2000, "a write response");
  return write->response;
}

uint32_t Harness::read(uint32_t address, uint32_t* response) {
  auto read = axil_.post_read(address);
  wait_until([&] { return read->done; }, 2000, "a read response");
  if (response != nullptr) *response = read->response;
  return read->data;
}

uint32_t Harness::write_at(uint64_t cycle, uint32_t address, uint32_t data) {
  check(cycle_ <= cycle, "write of 0x%04x wanted in cycle %llu, already %llu", address,
        (unsigned long long)cycle, (unsigned long long)cycle_);
  while (cycle_ < cycle) step();
  auto write = axil_.post_write(address, data);
  wait_until([&] { return write->done; }, 2000, "a write response");
  check(write->write_cycle == cycle, "write of 0x%04x took effect in cycle %llu, wanted %llu",
        address, (unsigned long long)write->write_cycle, (unsigned long long)cycle);
  return write->response;
}

uint32_t Harness::read_at(uint64_t cycle, uint32_t address, uint32_t* response) {
  check(cycle_ <= cycle, "read of 0x%04x wanted in cycle %llu, already %llu", address,
        (unsigned long long)cycle, (unsigned long long)cycle_);
  while (cycle_ < cycle) step();
  auto read = axil_.post_read(address);
  wait_until([&] { return read->done; }, 2000, "a read response");
  check(read->read_cycle == cycle, "read of 0x%04x accepted in cycle %llu, wanted %llu", address,
        (unsigned long long)read->read_cycle, (unsigned long long)cycle);
  if (response != nullptr) *response = read->response;
  return read->data;
}

bool Harness::wait_table_idle(uint64_t limit) {
  uint64_t start = cycle_;
  while (cycle_ - start < limit) {
    if (!(read(kRegStatus) & kStatusTableBusy)) return true;
  }
  fail(cycle_, "table command still busy after %llu cycles", (unsigned long long)limit);
  return false;
}

bool Harness::wait_init_done() {
  while (cycle_ < 12000) {
    auto read = axil_.post_read(kRegStatus);
    wait_until([&] { return read->done; }, 2000, "a read response");
    if (read->data & kStatusInitDone) {
      if (read->read_cycle > 8192 + 8) {
        fail(cycle_, "init_done first seen in cycle %llu, later than 8,192 cycles after reset",
             (unsigned long long)read->read_cycle);
      }
      count_check();
      return true;
    }
  }
  fail(cycle_, "init_done never rose");
  return false;
}

uint32_t Harness::table_write(int table, uint32_t index, const Row& row) {
  for (int i = 0; i < 4; i++) write(kRegTableData0 + 4 * i, row.word[i]);
  write(kRegTableIndex, index);
  uint32_t response = write(kRegTableCommand, uint32_t(table) | kTableWrite);
  if (!table_staged(table)) wait_table_idle();
  return response;
}

// COMMIT
uint32_t Harness::commit() { return write(kRegCommit, kCommitArm); }

void Harness::commit_and_wait() {
  wait_table_idle();
  uint32_t response = commit();
  check(response == 0, "COMMIT refused with response %u", response);
  if (response != 0 || !registers_.commit_armed()) return;
  uint64_t until = registers_.armed_apply_end();
  run(until + 1 - std::min(cycle_, until + 1));
  uint32_t status = read(kRegCommitStatus);
  check(status == 0, "COMMIT_STATUS reads 0x%08x after the apply's replay ended in %llu", status,
        (unsigned long long)until);
}

Row Harness::table_read(int table, uint32_t index, uint32_t* response) {
  write(kRegTableIndex, index);
  uint32_t command_response = write(kRegTableCommand, uint32_t(table));
  if (response != nullptr) *response = command_response;
  wait_table_idle();
  Row row;
  for (int i = 0; i < 4; i++) row.word[i] = read(kRegTableData0 + 4 * i);
  return row;
}

// The last cycle of the pending window and the first after it, the pass start P when no policer
// row is staged. Reads need two cycles each, so the edge is seen from both channels.
void Harness::check_pass_edge(uint64_t pending_end) {
  check(cycle_ + 1 <= pending_end, "end of the pending commit %llu wanted, already in cycle %llu",
        (unsigned long long)pending_end, (unsigned long long)cycle_);
  while (cycle_ + 1 < pending_end) step();
  auto edge_read = axil_.post_read(kRegCommitStatus);
  step();
  auto edge_write = axil_.post_write(kRegTableIndex, 0x1F);
  wait_until([&] { return edge_read->done && edge_write->done; }, 200,
             "COMMIT_STATUS and TBL_INDEX");
  check(edge_read->read_cycle + 1 == pending_end && edge_read->data == kCommitPending,
        "COMMIT_STATUS reads 0x%08x in cycle %llu, expected pending with no rows in W_n = %llu",
        edge_read->data, (unsigned long long)edge_read->read_cycle,
        (unsigned long long)(pending_end - 1));
  check(edge_write->write_cycle == pending_end && edge_write->response == 0,
        "TBL_INDEX write in cycle %llu answered %u, expected OKAY in W_n + 1 = %llu",
        (unsigned long long)edge_write->write_cycle, edge_write->response,
        (unsigned long long)pending_end);
  uint32_t status = read(kRegCommitStatus);
  check(status == 0, "COMMIT_STATUS reads 0x%08x after the replay", status);
}

// CHECKS
void Harness::fail(uint64_t cycle, const char* format, ...) {
  failures_++;
  if (failures_ > kPrintLimit) return;
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, text);
  if (failures_ == kPrintLimit) printf("further failures are counted but not printed\n");
}

void Harness::check(bool condition, const char* format, ...) {
  checks_++;
  if (condition) return;
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  fail(cycle_, "%s", text);
}

int Harness::finish(const std::string& test, const std::string& note) {
  bool passed = failures_ == 0 && checks_ > 0;
  printf("%s: %llu checks, %llu failures, %llu cycles%s%s\n", test.c_str(),
         (unsigned long long)checks_, (unsigned long long)failures_,
         (unsigned long long)total_cycles_, note.empty() ? "" : ", ", note.c_str());
  if (checks_ == 0) printf("%s: nothing was checked\n", test.c_str());
  printf("%s %s\n", passed ? "PASS" : "FAIL", test.c_str());
  return passed ? 0 : 1;
}

}  // namespace ask
