// Burst schedule of the top-level harness: sleep and wake requests, with what the checks need
#pragma once

#include <cstdint>
#include <cstdio>
#include <vector>

#include "msh_regs.h"
#include "msh_tb_apb.h"
#include "msh_tb_axis.h"
#include "msh_tb_util.h"

namespace msh_tb {

// Each burst ends with a sleep request at a planned clock, with WAKE_TIME and TUNER_LEAD written
// first, and wakes by the timer or by a wake request a planned time after the request. The
// stream starts a new segment at the wake unless the entry is expected to be cancelled. CTRL
// writes of the schedule come at planned clocks after a request, each between two STATUS reads.
// Status and counters are recorded at each request and at the end; the Python checks judge them.
class BurstSchedule {
 public:
  BurstSchedule(Log& log, ApbMaster& apb) : log_(log), apb_(apb) {}

  void load(const Config& cfg, FILE* status) {
    status_ = status;
    sleep_at_ = cfg.list("burst_sleep_at");
    wake_time_ = cfg.list("burst_wake_time");
    lead_ = cfg.list("burst_tuner_lead");
    wake_request_ = cfg.list("burst_wake_request");
    segment_ = cfg.list("burst_segment");
    drift_at_ = cfg.list("burst_drift_at");
    ctrl_burst_ = cfg.list("burst_ctrl_burst");
    ctrl_at_ = cfg.list("burst_ctrl_at");
    ctrl_value_ = cfg.list("burst_ctrl_value");
    quiet_clocks_ = static_cast<uint64_t>(cfg.integer("burst_quiet_clocks", 0));
    const size_t bursts = sleep_at_.size();
    if (wake_time_.size() != bursts || lead_.size() != bursts || wake_request_.size() != bursts ||
        segment_.size() != bursts || ctrl_at_.size() != ctrl_burst_.size() ||
        ctrl_value_.size() != ctrl_burst_.size())
      log_.fail(0, "burst schedule: lists of different lengths");
    request_clock_.assign(bursts, 0);
  }

  bool enabled() const { return !sleep_at_.empty(); }
  // from the request to the wake clock the tuner may be off
  bool sleeping() const { return active_; }
  bool done() const { return !enabled() || finished_; }

  // Before the clock: requests and reads, each only on an idle bus
  void before_clock(uint64_t cycle, bool configured, const AxisSink& sink, uint64_t want) {
    if (!enabled() || !configured || !apb_.idle() || finished_) return;
    if (!active_ && next_ < sleep_at_.size() && !pending_request_ &&
        cycle >= static_cast<uint64_t>(sleep_at_[next_])) {
      request_sleep();
      return;
    }
    if (active_ && q_ && wake_request_[next_] && !wake_sent_ &&
        cycle + kWriteClocks >= q_ + static_cast<uint64_t>(wake_request_[next_])) {
      request_wake();
      return;
    }
    if (ctrl_next_ < ctrl_at_.size()) {
      const size_t burst = static_cast<size_t>(ctrl_burst_[ctrl_next_]);
      const uint64_t at = static_cast<uint64_t>(ctrl_at_[ctrl_next_]);
      if (burst < request_clock_.size() && request_clock_[burst] &&
          cycle + kWriteClocks >= request_clock_[burst] + at) {
        write_ctrl(burst);
        return;
      }
    }
    if (!active_ && next_ == sleep_at_.size() && !final_read_ && ctrl_next_ == ctrl_at_.size() &&
        sink.symbols() >= symbols_at_wake_ + want) {
      final_read_ = true;
      record_state(next_, true);
    }
  }

  // After the outputs are sampled
  void after_sample(uint64_t cycle, bool tuner, bool irq, bool tvalid, AxisSink& sink) {
    if (!enabled()) return;
    irq_ = irq;
    if (tvalid) last_valid_ = cycle;
    if (cycle > 0 && tuner != tuner_) std::fprintf(status_, "burst_tuner %llu %d\n", ull(cycle),
                                                  tuner ? 1 : 0);
    tuner_ = tuner;
    for (size_t k = 0; k < drift_at_.size(); ++k)
      if (cycle == static_cast<uint64_t>(drift_at_[k]))
        std::fprintf(status_, "burst_drift %zu %llu %d\n", k, ull(cycle), tuner ? 1 : 0);
    if (active_ && wake_clock_ && cycle >= wake_clock_) {
      active_ = false;
      std::fprintf(status_, "burst_wake %zu %llu\n", next_, ull(cycle));
      pending_segment_ = segment_[next_] != 0;
      symbols_at_wake_ = sink.symbols();
      ++next_;
    }
    // The stream restarts once the symbols from before the sleep have left, which a late wake
    // can follow: the output must have been quiet for the gap no running receiver leaves.
    if (pending_segment_ && !sink.open_symbol() && cycle >= last_valid_ + quiet_clocks_) {
      pending_segment_ = false;
      sink.new_segment(cycle, kSegmentKind);
      symbols_at_wake_ = sink.symbols();
    }
  }

 private:
  static constexpr uint64_t kWriteClocks = 2;
  static constexpr int kSegmentKind = 5;

  static unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

  void request_sleep() {
    const size_t burst = next_;
    pending_request_ = true;
    wake_sent_ = false;
    q_ = 0;
    wake_clock_ = 0;
    apb_.read(MSH_REG_STATUS, [this, burst](uint32_t value, bool, uint64_t cycle) {
      std::fprintf(status_, "burst_status %zu %llu %08x\n", burst, ull(cycle), value);
    });
    // WARM_FAIL is sticky, so it is read and cleared at every request to judge each wake alone
    apb_.read(MSH_REG_IRQ_STATUS, [this, burst](uint32_t value, bool, uint64_t cycle) {
      std::fprintf(status_, "burst_irq_request %zu %llu %08x %d\n", burst, ull(cycle), value,
                   irq_ ? 1 : 0);
    });
    apb_.write(MSH_REG_IRQ_STATUS, 1u << MSH_EVENT_WARM_FAIL);
    apb_.write(MSH_REG_WAKE_TIME, static_cast<uint32_t>(wake_time_[burst]));
    apb_.write(MSH_REG_TUNER_LEAD, static_cast<uint32_t>(lead_[burst]));
    const uint32_t request = MSH_SLEEP_SLEEP_REQUEST_MASK | MSH_SLEEP_WARM_START_MASK;
    apb_.write(MSH_REG_SLEEP, request, [this, burst](uint32_t, bool, uint64_t cycle) {
      // the pulse comes in the clock after the write completes
      q_ = cycle + 1;
      request_clock_[burst] = q_;
      active_ = true;
      pending_request_ = false;
      if (!wake_request_[burst]) wake_clock_ = q_ + static_cast<uint64_t>(wake_time_[burst]);
      std::fprintf(status_, "burst_sleep %zu %llu %lld %lld\n", burst, ull(q_),
                   static_cast<long long>(wake_time_[burst]), static_cast<long long>(lead_[burst]));
    });
    record_counters(burst);
  }

  void request_wake() {
    const size_t burst = next_;
    wake_sent_ = true;
    // the pulse comes in the clock after the write completes, and the wake in the clock after it
    const uint32_t request = MSH_SLEEP_WAKE_REQUEST_MASK | MSH_SLEEP_WARM_START_MASK;
    apb_.write(MSH_REG_SLEEP, request, [this, burst](uint32_t, bool, uint64_t cycle) {
      wake_clock_ = cycle + 2;
      std::fprintf(status_, "burst_wake_request %zu %llu\n", burst, ull(wake_clock_));
    });
  }

  // A CTRL write of the schedule, with STATUS read just before and after it
  void write_ctrl(size_t burst) {
    const size_t k = ctrl_next_++;
    const uint32_t value = static_cast<uint32_t>(ctrl_value_[k]);
    auto status = [this, burst, k](int after) {
      return [this, burst, k, after](uint32_t read, bool, uint64_t cycle) {
        std::fprintf(status_, "burst_ctrl_status %zu %zu %llu %08x %d\n", burst, k, ull(cycle),
                     read, after);
      };
    };
    apb_.read(MSH_REG_STATUS, status(0));
    apb_.write(MSH_REG_CTRL, value, [this, burst, k, value](uint32_t, bool, uint64_t cycle) {
      std::fprintf(status_, "burst_ctrl %zu %zu %llu %u\n", burst, k, ull(cycle), value);
    });
    apb_.read(MSH_REG_STATUS, status(1));
  }

  // WAKE, DRAIN_TIMEOUT, SLEEP_DISCARD, TPS_LOCK, WARM_FAIL, LOCK_LOSS, SEARCH_FAIL, ACQ_FAIL,
  // ACQ_DONE
  void record_counters(size_t tag) {
    const uint32_t events[] = {MSH_EVENT_WAKE,        MSH_EVENT_DRAIN_TIMEOUT,
                               MSH_EVENT_SLEEP_DISCARD, MSH_EVENT_TPS_LOCK,
                               MSH_EVENT_WARM_FAIL,   MSH_EVENT_LOCK_LOSS,
                               MSH_EVENT_SEARCH_FAIL, MSH_EVENT_ACQ_FAIL,
                               MSH_EVENT_ACQ_DONE};
    for (uint32_t event : events)
      apb_.read(MSH_REG_COUNTER(event), [this, tag, event](uint32_t value, bool, uint64_t cycle) {
        std::fprintf(status_, "burst_counter %zu %llu %u %u\n", tag, ull(cycle), event,
                     value & MSH_COUNTER_COUNT_MASK);
      });
  }

  void record_state(size_t tag, bool last) {
    record_counters(tag);
    apb_.read(MSH_REG_STATUS, [this, tag](uint32_t value, bool, uint64_t cycle) {
      std::fprintf(status_, "burst_status %zu %llu %08x\n", tag, ull(cycle), value);
    });
    apb_.read(MSH_REG_IRQ_STATUS, [this, tag, last](uint32_t value, bool, uint64_t cycle) {
      std::fprintf(status_, "burst_irq %zu %llu %08x %d\n", tag, ull(cycle), value, irq_ ? 1 : 0);
      if (last) finished_ = true;
    });
  }

  Log& log_;
  ApbMaster& apb_;
  FILE* status_ = nullptr;
  std::vector<int64_t> sleep_at_, wake_time_, lead_, wake_request_, segment_, drift_at_;
  std::vector<int64_t> ctrl_burst_, ctrl_at_, ctrl_value_;
  std::vector<uint64_t> request_clock_;
  size_t ctrl_next_ = 0;

  size_t next_ = 0;
  bool pending_request_ = false, active_ = false, wake_sent_ = false, pending_segment_ = false;
  bool final_read_ = false, finished_ = false;
  bool tuner_ = true, irq_ = false;
  uint64_t q_ = 0, wake_clock_ = 0, symbols_at_wake_ = 0, last_valid_ = 0, quiet_clocks_ = 0;
};

}  // namespace msh_tb
