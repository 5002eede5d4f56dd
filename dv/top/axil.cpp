#include "axil.h"

#include "Vask_top.h"
#include "harness.h"

namespace ask {

void AxiLiteMaster::reset() {
  writes_.clear();
  write_responses_.clear();
  reads_.clear();
  read_responses_.clear();
  awvalid_ = wvalid_ = arvalid_ = false;
  bvalid_before_ = rvalid_before_ = false;
}

std::shared_ptr<AxiWrite> AxiLiteMaster::post_write(uint32_t address, uint32_t data,
                                                    uint32_t strobes) {
  auto write = std::make_shared<AxiWrite>();
  write->address = address;
  write->data = data;
  write->strobes = strobes;
  writes_.push_back(write);
  return write;
}

std::shared_ptr<AxiRead> AxiLiteMaster::post_read(uint32_t address) {
  auto read = std::make_shared<AxiRead>();
  read->address = address;
  reads_.push_back(read);
  return read;
}

bool AxiLiteMaster::idle() const {
  return writes_.empty() && write_responses_.empty() && reads_.empty() && read_responses_.empty();
}

void AxiLiteMaster::drive(Vask_top* top, uint64_t cycle) {
  awvalid_ = wvalid_ = arvalid_ = false;

  if (!writes_.empty()) {
    AxiWrite& write = *writes_.front();
    if (!write.started) {
      write.started = true;
      write.start_cycle = cycle;
    }
    awvalid_ = !write.address_done && cycle >= write.start_cycle + write.address_delay;
    wvalid_ = !write.data_done && cycle >= write.start_cycle + write.data_delay;
    top->s_axil_awaddr = write.address;
    top->s_axil_wdata = write.data;
    top->s_axil_wstrb = write.strobes;
  } else {
    top->s_axil_awaddr = random_() & 0xFFFC;
    top->s_axil_wdata = random_();
    top->s_axil_wstrb = random_() & 0xF;
  }
  top->s_axil_awprot = random_() & 7;
  top->s_axil_awvalid = awvalid_;
  top->s_axil_wvalid = wvalid_;

  if (!reads_.empty()) {
    reads_.front()->started = true;
    arvalid_ = true;
    top->s_axil_araddr = reads_.front()->address;
  } else {
    top->s_axil_araddr = random_() & 0xFFFC;
  }
  top->s_axil_arprot = random_() & 7;
  top->s_axil_arvalid = arvalid_;

  bready_ = random_ready_ ? (random_() % 4 != 0) : true;
  rready_ = random_ready_ ? (random_() % 4 != 0) : true;
  top->s_axil_bready = bready_;
  top->s_axil_rready = rready_;
}

void AxiLiteMaster::sample(Vask_top* top, uint64_t cycle) {
  bool bvalid = top->s_axil_bvalid;
  bool rvalid = top->s_axil_rvalid;

  // WRITE RESPONSES
  if (bvalid) {
    if (write_responses_.empty()) {
      harness_.fail(cycle, "bvalid with no write outstanding");
    } else {
      AxiWrite& write = *write_responses_.front();
      if (!write.response_seen) {
        write.response_seen = true;
        write.response = top->s_axil_bresp;
        if (cycle != write.write_cycle + 1) {
          harness_.fail(cycle, "write 0x%04x: bvalid rose in cycle %llu, expected W + 1 = %llu",
                        write.address, (unsigned long long)cycle,
                        (unsigned long long)(write.write_cycle + 1));
        }
        if (harness_.registers().write_held(write.write_cycle)) {
          harness_.fail(cycle, "write 0x%04x accepted in cycle %llu, within %llu cycles of a "
                        "staged group scaling row", write.address,
                        (unsigned long long)write.write_cycle,
                        (unsigned long long)kScalingStageHold);
        }
        write.expected = harness_.registers().write(write.address, write.data, write.strobes,
                                                    write.write_cycle, write.response == 0);
        bool okay = write.response == 0;
        if (write.check && write.expected != Response::Either &&
            okay != (write.expected == Response::Okay)) {
          harness_.fail(cycle, "write 0x%04x data 0x%08x: expected %s, seen bresp %u",
                        write.address, write.data,
                        write.expected == Response::Okay ? "OKAY" : "SLVERR", write.response);
        }
        harness_.count_check();
      } else if (top->s_axil_bresp != write.response) {
        harness_.fail(cycle, "bresp changed while bvalid was high");
      }
      if (bready_) {
        write.done = true;
        write_responses_.pop_front();
      }
    }
  }

  // READ RESPONSES
  if (rvalid) {
    if (read_responses_.empty()) {
      harness_.fail(cycle, "rvalid with no read outstanding");
    } else {
      AxiRead& read = *read_responses_.front();
      if (!read.response_seen) {
        read.response_seen = true;
        read.data = top->s_axil_rdata;
        read.response = top->s_axil_rresp;
        if (cycle != read.read_cycle + 1) {
          harness_.fail(cycle, "read 0x%04x: rvalid rose in cycle %llu, expected AR + 1 = %llu",
                        read.address, (unsigned long long)cycle,
                        (unsigned long long)(read.read_cycle + 1));
        }
        bool okay = read.response == 0;
        if (read.check && okay != (read.expected.response == Response::Okay)) {
          harness_.fail(cycle, "read 0x%04x: expected %s, seen rresp %u", read.address,
                        read.expected.response == Response::Okay ? "OKAY" : "SLVERR",
                        read.response);
        }
        uint32_t mask = read.expected.check_mask;
        if (read.check && (read.data & mask) != (read.expected.value & mask)) {
          harness_.fail(cycle, "read 0x%04x: expected 0x%08x, seen 0x%08x (mask 0x%08x)",
                        read.address, read.expected.value, read.data, mask);
        }
        if (read.address == kRegStatus && !(read.data & kStatusTableBusy) &&
            read.read_cycle > harness_.last_table_command_cycle() + 1) {
          harness_.registers().table_idle_seen();
        }
        harness_.count_check();
      } else if (top->s_axil_rdata != read.data || top->s_axil_rresp != read.response) {
        harness_.fail(cycle, "read data changed while rvalid was high");
      }
      if (rready_) {
        read.done = true;
        read_responses_.pop_front();
      }
    }
  }

  // READ ADDRESS
  if (arvalid_ && top->s_axil_arready) {
    if (rvalid) {
      harness_.fail(cycle, "AR handshake while rvalid was high");
    }
    auto read = reads_.front();
    reads_.pop_front();
    read->accepted = true;
    read->read_cycle = cycle;
    read->expected = harness_.registers().read(read->address, cycle);
    read_responses_.push_back(read);
  }

  // WRITE ADDRESS AND DATA
  if (!writes_.empty()) {
    auto write = writes_.front();
    bool address_now = awvalid_ && top->s_axil_awready;
    bool data_now = wvalid_ && top->s_axil_wready;
    if ((address_now || data_now) && bvalid) {
      harness_.fail(cycle, "AW or W handshake while bvalid was high");
    }
    if (address_now) write->address_done = true;
    if (data_now) write->data_done = true;
    if ((address_now || data_now) && write->address_done && write->data_done) {
      write->write_cycle = cycle;
      if (write->address == kRegTableCommand) harness_.note_table_command(cycle);
      writes_.pop_front();
      write_responses_.push_back(write);
    }
  }

  bvalid_before_ = bvalid && !bready_;
  rvalid_before_ = rvalid && !rready_;
}

}  // namespace ask
