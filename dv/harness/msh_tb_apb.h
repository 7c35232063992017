// APB4 master of the top-level harness
#pragma once

#include <cstdint>
#include <deque>
#include <functional>

#include "msh_tb_util.h"

namespace msh_tb {

struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  bool check_error = true;
  bool expect_error = false;
  bool check_data = false;
  uint32_t expect_data = 0;
  uint32_t expect_mask = 0xFFFFFFFF;
  std::function<void(uint32_t data, bool error, uint64_t cycle)> done;
};

// Pins as plain values, copied to and from the model by the harness
struct ApbPins {
  uint8_t psel, penable, pwrite, pstrb, pprot;
  uint32_t paddr, pwdata;
  uint8_t pready, pslverr;
  uint32_t prdata;
};

class ApbMaster {
 public:
  enum class Phase { kIdle, kSetup, kAccess };

  ApbMaster(Log& log, uint64_t max_wait) : log_(log), max_wait_(max_wait) {}

  void push(const ApbOp& op) { queue_.push_back(op); }
  void write(uint32_t addr, uint32_t data,
             std::function<void(uint32_t, bool, uint64_t)> done = nullptr) {
    ApbOp op;
    op.write = true;
    op.addr = addr;
    op.data = data;
    op.done = done;
    push(op);
  }
  void read(uint32_t addr, std::function<void(uint32_t, bool, uint64_t)> done = nullptr) {
    ApbOp op;
    op.addr = addr;
    op.done = done;
    push(op);
  }
  void expect(uint32_t addr, uint32_t value, uint32_t mask = 0xFFFFFFFF) {
    ApbOp op;
    op.addr = addr;
    op.check_data = true;
    op.expect_data = value;
    op.expect_mask = mask;
    push(op);
  }

  bool idle() const { return queue_.empty() && phase_ == Phase::kIdle; }
  // Abandon the transfer in flight, as a master in reset does
  void reset() {
    if (phase_ != Phase::kIdle) queue_.pop_front();
    phase_ = Phase::kIdle;
  }
  uint64_t completed() const { return completed_; }

  // Before the clock edge: drive the pins for this cycle
  void drive(ApbPins& pins) {
    if (phase_ == Phase::kIdle && !queue_.empty()) {
      phase_ = Phase::kSetup;
      wait_ = 0;
    } else if (phase_ == Phase::kSetup) {
      phase_ = Phase::kAccess;
    }
    pins.pprot = 0;
    if (phase_ == Phase::kIdle) {
      pins.psel = 0;
      pins.penable = 0;
      pins.pwrite = 0;
      pins.pstrb = 0;
      return;
    }
    const ApbOp& op = queue_.front();
    pins.psel = 1;
    pins.penable = phase_ == Phase::kAccess;
    pins.pwrite = op.write;
    pins.paddr = op.addr;
    pins.pwdata = op.write ? op.data : 0;
    pins.pstrb = op.write ? op.strb : 0;
  }

  // Settled outputs just before the edge: a transfer completes at this edge
  void sample(const ApbPins& pins, uint64_t cycle) {
    if (phase_ != Phase::kAccess) return;
    if (!pins.pready) {
      if (++wait_ > max_wait_) {
        log_.fail(cycle, "APB: no pready after %llu wait cycles at 0x%04x",
                  static_cast<unsigned long long>(wait_), queue_.front().addr);
        wait_ = 0;
      }
      return;
    }
    ApbOp op = queue_.front();
    queue_.pop_front();
    phase_ = Phase::kIdle;
    ++completed_;
    bool error = pins.pslverr;
    if (op.check_error && error != op.expect_error)
      log_.fail(cycle, "APB: %s 0x%04x pslverr %d, expected %d", op.write ? "write" : "read",
                op.addr, error, op.expect_error);
    if (op.check_data && ((pins.prdata ^ op.expect_data) & op.expect_mask))
      log_.fail(cycle, "APB: read 0x%04x gave 0x%08x, expected 0x%08x mask 0x%08x", op.addr,
                pins.prdata, op.expect_data, op.expect_mask);
    if (op.done) op.done(op.write ? 0 : pins.prdata, error, cycle);
  }

 private:
  Log& log_;
  uint64_t max_wait_;
  std::deque<ApbOp> queue_;
  Phase phase_ = Phase::kIdle;
  uint64_t wait_ = 0;
  uint64_t completed_ = 0;
};

}  // namespace msh_tb
