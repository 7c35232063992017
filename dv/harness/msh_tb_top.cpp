// Top-level harness of msh_ofdm_rx: tuner and ADC, APB set-up, AXI4-Stream sink and checks
#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vmsh_ofdm_rx.h"
#include "msh_regs.h"
#include "msh_tb_apb.h"
#include "msh_tb_axis.h"
#include "msh_tb_bursts.h"
#include "msh_tb_util.h"

#ifndef MSH_ADC_W
#define MSH_ADC_W 12
#endif

// Branches of the build under test: 2 drives adc1_i and adc1_q from tuner1_gain
#ifndef MSH_ANTENNAS
#define MSH_ANTENNAS 1
#endif

#if VM_COVERAGE
#include <verilated_cov.h>
void msh_coverage_pick_file(VerilatedContext* context);
#endif

using msh_tb::ApbMaster;
using msh_tb::ApbOp;
using msh_tb::ApbPins;
using msh_tb::AxisPins;
using msh_tb::AxisSink;
using msh_tb::BurstSchedule;
using msh_tb::Config;
using msh_tb::Log;

namespace {

constexpr int kClocksPerSample = 4;
constexpr int kResetClocks = 8;
constexpr int kSegmentReacquire = 6;
constexpr uint64_t kApbMaxWait = 64;
constexpr uint32_t kIrqEnable = (1u << MSH_COUNTERS) - 1;

// soft reset under backpressure: how long to look for a held beat, and how long to hold it
constexpr uint64_t kStallSearchClocks = 400000;
constexpr uint64_t kStallHoldClocks = 64;

// sleep: how often the status is read while a sleep runs, and how long after the wake time the
// receiver may still be found entering sleep before the test gives up on it
constexpr uint64_t kSleepReadClocks = 64;
// near the wake time the status is read back to back; a read takes a few clocks
constexpr uint64_t kSleepNearClocks = 256;
constexpr uint64_t kApbReadClocks = 8;
// after the wake: the core reset releases within a few clocks, an AGC update needs 288 samples
constexpr uint64_t kGainCheckClocks = 64;
constexpr uint64_t kSleepLateClocks = 400000;

// tuner_gain changes at most once per AGC block of 288 accepted ADC samples, four clocks each
constexpr uint64_t kGainBlockClocks = 288 * 4;

// Cut of the stream by a CTRL write. The write waits for a carrier kept clear of either end of
// its symbol and comes a few clocks after the clearing writes, a carrier behind the presented
// one may still leave within the grace clocks, and IRQ_STATUS is read for the truncation bit
// until a while after the closing beat.
constexpr int kCutMargin = 100;
constexpr uint64_t kCutGrace = 3;
constexpr uint64_t kCutIrqClocks = 64;
constexpr uint64_t kCutSettleClocks = 4;
constexpr uint32_t kCutIrqBit = 1u << MSH_EVENT_FIFO_TRUNCATE;

// Branch registers of the two-branch build
constexpr uint32_t kRegBranchEnable = 0x090u;
constexpr uint32_t kRegDiversity = 0x094u;
constexpr uint32_t kRegBranchBase = 0x1C0u;
constexpr uint32_t kRegBranchStride = 16u;
constexpr uint32_t kBuildTwoBranchMask = 1u << 12;
constexpr uint32_t kDiversityReset = 0x04000308u;
constexpr uint32_t kDiversitySettleMask = 0xFFu;
constexpr uint32_t kStatusGainMask = 0x3FFu;
constexpr uint64_t kStatusGainSlack = 4;
const char* const kBranchRegNames[4] = {"branch_status", "branch_level", "branch_noise",
                                        "branch_pilot"};


// Tuner gain law of the model: 1/16 dB per step, 0 dB at 512
double tuner_gain(int word) { return std::pow(10.0, (word - 512) / 320.0); }

uint32_t field(int64_t value, uint32_t shift, uint32_t mask) {
  return (static_cast<uint32_t>(value) << shift) & mask;
}

uint32_t list_value(size_t base, size_t length) {
  return field(static_cast<int64_t>(base), MSH_LIST_BASE_SHIFT, MSH_LIST_BASE_MASK) |
         field(static_cast<int64_t>(length), MSH_LIST_LENGTH_SHIFT, MSH_LIST_LENGTH_MASK);
}

int quantize(double value, int adc_w) {
  const double full = std::ldexp(1.0, adc_w - 1) - 1.0;
  double scaled = std::nearbyint(value * full);
  if (scaled > full) scaled = full;
  if (scaled < -full - 1.0) scaled = -full - 1.0;
  return static_cast<int>(scaled);
}

// A stream of ADC codes, for an ADC that ignores its tuner (stuck, or its own noise)
int code_of(double value, int adc_w) {
  const double full = std::ldexp(1.0, adc_w - 1) - 1.0;
  double code = std::nearbyint(value);
  if (code > full) code = full;
  if (code < -full - 1.0) code = -full - 1.0;
  return static_cast<int>(code);
}

struct Stimulus {
  std::vector<float> iq;  // interleaved I/Q at the tuner input
  size_t samples() const { return iq.size() / 2; }
};

bool load_stimulus(const std::string& path, Stimulus& out) {
  FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) return false;
  std::fseek(file, 0, SEEK_END);
  long bytes = std::ftell(file);
  std::fseek(file, 0, SEEK_SET);
  out.iq.resize(bytes / sizeof(float));
  size_t got = std::fread(out.iq.data(), sizeof(float), out.iq.size(), file);
  std::fclose(file);
  return got == out.iq.size();
}

struct ModeMaps {
  std::vector<int64_t> cp, tps;
};

class Harness {
 public:
  Harness(const Config& cfg, VerilatedContext* context)
      : cfg_(cfg),
        context_(context),
        top_(new Vmsh_ofdm_rx{context}),
        apb_(log_, kApbMaxWait) {}

  int run() {
    if (!load_stimulus(cfg_.str("stimulus"), stimulus_)) {
      log_.fail(0, "cannot read stimulus %s", cfg_.str("stimulus").c_str());
      return 1;
    }
    const std::string modes[3] = {"2K", "4K", "8K"};
    for (int m = 0; m < 3; ++m) {
      maps_[m].cp = cfg_.list("cp_" + modes[m]);
      maps_[m].tps = cfg_.list("tps_" + modes[m]);
    }
    mode_ = static_cast<int>(cfg_.integer("mode"));
    branch_mask_ = static_cast<uint32_t>(cfg_.integer("branch_enable", 1));
#if MSH_ANTENNAS > 1
    branch_poll_ = cfg_.integer("branch_poll", 1) != 0;
    raw1_ = cfg_.integer("stimulus1_raw", 0) != 0;
    if (!load_stimulus(cfg_.str("stimulus1"), stimulus1_) ||
        stimulus1_.samples() != stimulus_.samples()) {
      log_.fail(0, "cannot read branch 1 stimulus %s of the length of branch 0",
                cfg_.str("stimulus1").c_str());
      return 1;
    }
#else
    if (branch_mask_ != 1 || cfg_.has("stimulus1")) {
      log_.fail(0, "branch settings of a two-branch test in a one-branch harness");
      return 1;
    }
#endif
    beats_file_ = std::fopen(cfg_.str("beats").c_str(), "wb");
    status_file_ = std::fopen(cfg_.str("status").c_str(), "w");
    if (!beats_file_ || !status_file_) {
      log_.fail(0, "cannot open output files");
      return 1;
    }
    AxisSink::Pace pace =
        cfg_.str("ready_pace") == "stall" ? AxisSink::Pace::kStall : AxisSink::Pace::kRandom;
    sink_.reset(new AxisSink(log_, beats_file_, cfg_.integer("seed") * 7919 + 17,
                             cfg_.real("ready_probability", 1.0), pace,
                             static_cast<int>(cfg_.integer("stall_on", 0)),
                             static_cast<int>(cfg_.integer("stall_off", 1))));
    sink_->set_geometry(static_cast<int>(cfg_.integer("carriers")), maps_[mode_].cp,
                        maps_[mode_].tps);

    const uint64_t budget = cfg_.integer("cycle_budget");
    const uint64_t want_symbols = cfg_.integer("want_symbols");
    // a run with no signal to lock to ends at a clock instead of a symbol count
    const uint64_t end_at = cfg_.integer("end_at", 0);
    const uint64_t hw_reset_at = cfg_.integer("hw_reset_at", 0);
    const uint64_t hw_reset_len = cfg_.integer("hw_reset_len", 16);
    const uint64_t soft_reset_at = cfg_.integer("soft_reset_at", 0);
    const uint64_t soft_reset_len = cfg_.integer("soft_reset_len", 2000);
    const uint64_t poll_interval = cfg_.integer("poll_interval", 4096);
    acq_watch_ = cfg_.integer("acq_watch", 0);
    adc_early_at_ = cfg_.integer("adc_early_at", 0);
    soft_reset_stall_ = cfg_.integer("soft_reset_stall", 0) != 0;
    sleep_after_ = cfg_.integer("sleep_after_symbols", 0);
    sleep_wake_time_ = cfg_.integer("sleep_wake_time", 0);
    sleep_tuner_lead_ = cfg_.integer("sleep_tuner_lead", 0);
    sleep_drain_timeout_ = cfg_.integer("sleep_drain_timeout", 0);
    sleep_stall_ = cfg_.integer("sleep_stall", 0) != 0;
    reacquire_segment_ = cfg_.integer("reacquire_segment", 0) != 0;
    sleep_track_delay_ = cfg_.integer("sleep_track_delay", 0);
    sleep_warm_ = cfg_.integer("sleep_warm", 0) != 0;
    sleep_wake_request_ = cfg_.integer("sleep_wake_request", 0);
    cut_at_ = cfg_.integer("cut_at", 0);
    cut_ctrl_ = static_cast<uint32_t>(cfg_.integer("cut_ctrl", 0));
    cut_len_ = cfg_.integer("cut_len", 3000);
    cut_stall_ = cfg_.integer("cut_stall", 0);
    if (cut_at_) cut_phase_ = Cut::kWait;
    bursts_.load(cfg_, status_file_);

    // Initial reset with a real falling edge, then configuration from the first clock after it.
    // The build counts start values as edges, so a flop behind a reset net that starts low is
    // reset at time 0, but clocks and gated clocks also tick once on random start values; the
    // checkers start after the first clock edge, once every flop has been reset.
    context_->assertOn(false);
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
    rst_n_ = 0;
    tick();
    context_->assertOn(true);
    for (int i = 1; i < kResetClocks; ++i) tick();
    release_reset(true);

    bool done = false;
    while (!done) {
      if (hw_reset_at && cycle_ == hw_reset_at) {
        log_.note(cycle_, "hardware reset for %llu clocks, symbols so far %llu",
                  static_cast<unsigned long long>(hw_reset_len),
                  static_cast<unsigned long long>(sink_->symbols()));
        rst_n_ = 0;
        apb_.reset();
        irq_read_valid_ = false;
        sink_->new_segment(cycle_, 1);
        for (uint64_t i = 0; i < hw_reset_len; ++i) tick();
        release_reset(false);
      }
      if (soft_reset_at && cycle_ >= soft_reset_at && !soft_started_)
        begin_soft_reset(soft_reset_at, soft_reset_len);
      if (stall_release_pending_ && soft_pending_release_ &&
          cycle_ >= soft_effective_ + kStallHoldClocks) {
        stall_release_pending_ = false;
        sink_->force_stall(false);
      }
      if (soft_pending_release_ && cycle_ >= soft_release_at_ && apb_.idle()) end_soft_reset();
      if (sleep_after_ && !sleep_started_ && configured_ && apb_.idle() &&
          sink_->segment_symbols() >= sleep_after_ && sink_->open_symbol())
        request_sleep();
      if (sleep_track_delay_ && !sleep_started_ && configured_ && apb_.idle()) {
        if (!track_seen_)
          read_track();
        else if (cycle_ >= track_seen_ + sleep_track_delay_)
          request_sleep();
      }
      if (sleep_wake_request_ && sleep_q_ && !wake_request_sent_ && apb_.idle() &&
          cycle_ >= sleep_q_ + sleep_wake_time_ + sleep_wake_request_)
        request_wake();
      if (sleep_active_ && sleep_q_ && apb_.idle() && cycle_ >= sleep_next_read_) sleep_read();
      if (cut_phase_ != Cut::kOff && cut_phase_ != Cut::kDone) cut_before_clock();
      bursts_.before_clock(cycle_, configured_, *sink_, want_symbols);
      if (reacquire_pending_ && !sink_->open_symbol()) {
        reacquire_pending_ = false;
        log_.note(cycle_, "acquisition %u, a new stream segment", acq_done_count_);
        sink_->new_segment(cycle_, kSegmentReacquire);
      }
      if (poll_interval && cycle_ % poll_interval == 0 && apb_.idle() && configured_ &&
          !soft_active_ && !sleep_active_ && !cut_active())
        poll();
      if (acq_watch_ && !acq_seen_ && cycle_ >= acq_watch_next_ && apb_.idle() && configured_ &&
          !soft_active_ && !sleep_active_ && !cut_active())
        watch_acquisition();
      tick();

      if (cycle_ >= budget) {
        log_.fail(cycle_, "watchdog: %llu of %llu symbols after %llu clocks",
                  static_cast<unsigned long long>(sink_->segment_symbols()),
                  static_cast<unsigned long long>(want_symbols),
                  static_cast<unsigned long long>(cycle_));
        done = true;
      }
      if (sample_index_ >= stimulus_.samples()) {
        log_.fail(cycle_, "stimulus exhausted after %zu samples", stimulus_.samples());
        done = true;
      }
      bool resets_done = (!hw_reset_at || cycle_ > hw_reset_at) &&
                         (!soft_reset_at || (soft_started_ && !soft_active_)) &&
                         (!(sleep_after_ || sleep_track_delay_) || sleep_done_) &&
                         (!sleep_wake_request_ || wake_request_sent_) &&
                         (!cut_at_ || cut_phase_ == Cut::kDone) && bursts_.done();
      if (sink_->segment_symbols() >= want_symbols && cycle_ >= end_at && resets_done &&
          apb_.idle()) {
        if (epilogue_started_) {
          done = true;
        } else {
          epilogue_started_ = true;
          epilogue();
        }
      }
    }
    if (!irq_checks_)
      log_.fail(cycle_, "irq: no two equal IRQ_STATUS reads, the line was never checked");
    std::fprintf(status_file_, "irq_checks %llu %llu\n", static_cast<unsigned long long>(cycle_),
                 static_cast<unsigned long long>(irq_checks_));

    std::fclose(beats_file_);
    std::fclose(status_file_);
    top_->final();
    std::printf("harness: %llu clocks, %llu beats, %llu symbols, %llu truncated, %llu APB "
                "transfers, %llu failures\n",
                static_cast<unsigned long long>(cycle_),
                static_cast<unsigned long long>(sink_->beats()),
                static_cast<unsigned long long>(sink_->symbols()),
                static_cast<unsigned long long>(sink_->truncated()),
                static_cast<unsigned long long>(apb_.completed()),
                static_cast<unsigned long long>(log_.failures()));
    std::printf("harness: %s\n", log_.failures() ? "FAIL" : "PASS");
    return log_.failures() ? 1 : 0;
  }

 private:
  // One clock: drive inputs, settle, sample outputs before the edge, then the edge
  void tick() {
    ApbPins apb_pins{};
    AxisPins axis_pins{};
    if (rst_n_) apb_.drive(apb_pins);
    sink_->drive(axis_pins);
    drive_adc();

    top_->rst_n = rst_n_;
    top_->psel = apb_pins.psel;
    top_->penable = apb_pins.penable;
    top_->pwrite = apb_pins.pwrite;
    top_->paddr = apb_pins.paddr;
    top_->pwdata = apb_pins.pwdata;
    top_->pstrb = apb_pins.pstrb;
    top_->pprot = apb_pins.pprot;
    top_->m_axis_tready = axis_pins.tready;
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);

    apb_pins.pready = top_->pready;
    apb_pins.pslverr = top_->pslverr;
    apb_pins.prdata = top_->prdata;
    axis_pins.tvalid = top_->m_axis_tvalid;
    axis_pins.tdata = top_->m_axis_tdata;
    axis_pins.tuser = top_->m_axis_tuser;
    axis_pins.tlast = top_->m_axis_tlast;
    // Before the first clock edge of the power-on reset, a flop behind a reset synchronizer whose
    // random start value is already low has seen no reset edge in simulation, so outputs are
    // checked from the first edge on.
    irq_pin_ = top_->irq;
    last_valid_ = top_->m_axis_tvalid;
    last_tlast_ = top_->m_axis_tlast;
    bool quiet_apb = !rst_n_ || first_after_reset_;
    if (quiet_apb && top_->pready && cycle_ > 0)
      log_.fail(cycle_, "APB: pready high %s", rst_n_ ? "in the first clock after reset"
                                                      : "during reset");
    if (rst_n_) apb_.sample(apb_pins, cycle_);
    // judged before this clock's beat is taken, which may be the closing beat itself
    bool closed_before = soft_closed();
    if (cycle_ > 0) sink_->sample(axis_pins, cycle_, !rst_n_);
    if (cut_phase_ == Cut::kCutting) cut_sample(axis_pins);
    if (irq_check_pending_ && cycle_ == irq_check_at_) {
      irq_check_pending_ = false;
      ++irq_checks_;
      if (irq_pin_ != irq_check_expect_)
        log_.fail(cycle_, "irq %d in the clock after an IRQ_STATUS read of 0x%08x with only "
                          "bit %u enabled", irq_pin_ ? 1 : 0, irq_check_status_,
                  MSH_EVENT_FIFO_TRUNCATE);
    }
    if (soft_active_ && closed_before && axis_pins.tvalid && !stalled_before_)
      log_.fail(cycle_, "AXIS: tvalid raised during soft reset with no symbol to close");
    stalled_before_ = axis_pins.tvalid && !axis_pins.tready;
    if (rst_n_ && cycle_ > 0 && top_->tuner_gain != gain_word_) {
      if (++gain_changes_ <= 8)
        log_.note(cycle_, "tuner_gain %d -> %d", gain_word_, static_cast<int>(top_->tuner_gain));
      if (configured_ && !soft_active_ && gain_changed_ &&
          cycle_ - gain_change_cycle_ < kGainBlockClocks)
        log_.fail(cycle_, "tuner_gain changed twice within %llu clocks",
                  static_cast<unsigned long long>(cycle_ - gain_change_cycle_));
      gain_changed_ = true;
      gain_change_cycle_ = cycle_;
    }
#if MSH_ANTENNAS > 1
    if (top_->tuner_gain != gain_word_) gain_before_ = gain_word_;
#endif
    gain_word_ = top_->tuner_gain;
    bool tuner = top_->tuner_enable != 0;
    if (sleep_active_ && tuner != tuner_on_) {
      if (tuner) {
        tuner_rise_ = cycle_;
      } else {
        tuner_fall_ = cycle_;
        gain_at_sleep_ = gain_word_;
      }
      std::fprintf(status_file_, "tuner %llu %d\n", static_cast<unsigned long long>(cycle_),
                   tuner ? 1 : 0);
    }
    // the AGC takes the retained word in its first clock out of reset and changes it at the
    // earliest one measurement block later
    if (sleep_q_ && cycle_ == sleep_q_ + sleep_wake_time_ + kGainCheckClocks) {
      std::fprintf(status_file_, "gain_after_wake %llu %d %d\n",
                   static_cast<unsigned long long>(cycle_), gain_word_, gain_at_sleep_);
      // without a fall there is no retained word to compare, and the wake check reports that
      if (tuner_fall_ && gain_word_ != gain_at_sleep_)
        log_.fail(cycle_, "SLEEP: tuner_gain %d after the wake, %d when the tuner went off",
                  gain_word_, gain_at_sleep_);
    }
    bursts_.after_sample(cycle_, tuner, irq_pin_, last_valid_, *sink_);
    if (rst_n_ && cycle_ > 0 && !sleep_active_ && !bursts_.sleeping() && !tuner &&
        (branch_mask_ & 1))
      log_.fail(cycle_, "tuner_enable low while no sleep runs");
    // a disabled branch's tuner is off once the receiver has sent a symbol
    const bool steady = rst_n_ && configured_ && sink_->symbols() > 0 && !sleep_active_ &&
                        !bursts_.sleeping() && !soft_active_;
    if (steady && tuner && !(branch_mask_ & 1))
      log_.fail(cycle_, "tuner_enable high with branch 0 disabled");
    tuner_on_ = tuner;
#if MSH_ANTENNAS > 1
    sample_branch1(steady);
#endif

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    first_after_reset_ = false;
    ++cycle_;
  }

#if MSH_ANTENNAS > 1
  // Branch 1's tuner: its gain word obeys the AGC block rule, its enable follows BRANCH_ENABLE
  void sample_branch1(bool steady) {
    const int word = top_->tuner1_gain;
    if (rst_n_ && cycle_ > 0 && word != gain1_word_) {
      if (++gain1_changes_ <= 8) log_.note(cycle_, "tuner1_gain %d -> %d", gain1_word_, word);
      if (configured_ && !soft_active_ && gain1_changed_ &&
          cycle_ - gain1_change_cycle_ < kGainBlockClocks)
        log_.fail(cycle_, "tuner1_gain changed twice within %llu clocks",
                  static_cast<unsigned long long>(cycle_ - gain1_change_cycle_));
      gain1_changed_ = true;
      gain1_change_cycle_ = cycle_;
    }
    if (word != gain1_word_) gain1_before_ = gain1_word_;
    gain1_word_ = word;
    const bool tuner = top_->tuner1_enable != 0;
    if (tuner != tuner1_on_)
      std::fprintf(status_file_, "tuner1 %llu %d\n", static_cast<unsigned long long>(cycle_),
                   tuner ? 1 : 0);
    const bool enabled = (branch_mask_ >> 1) & 1;
    if (steady && tuner != enabled)
      log_.fail(cycle_, "tuner1_enable %d with branch 1 %s", tuner ? 1 : 0,
                enabled ? "enabled" : "disabled");
    tuner1_on_ = tuner;
  }
#endif

  bool soft_closed() const {
    return cycle_ > soft_effective_ + 3 && !sink_->open_symbol();
  }

  void drive_adc() {
    bool strobe = (cycle_ % kClocksPerSample) == 0;
    top_->adc_valid = strobe;
    // one valid a single clock after an accepted sample, which the receiver must drop
    if (!strobe && adc_early_at_ && !adc_early_done_ && configured_ && cycle_ >= adc_early_at_ &&
        (cycle_ % kClocksPerSample) == 1) {
      const int adc_mask = (1 << MSH_ADC_W) - 1;
      top_->adc_valid = 1;
      top_->adc_i = (1 << (MSH_ADC_W - 2)) & adc_mask;
      top_->adc_q = -(1 << (MSH_ADC_W - 2)) & adc_mask;
      adc_early_done_ = true;
      std::fprintf(status_file_, "adc_early %llu\n", static_cast<unsigned long long>(cycle_));
      return;
    }
    if (!strobe) return;
    if (sample_index_ >= stimulus_.samples()) {
      top_->adc_i = 0;
      top_->adc_q = 0;
#if MSH_ANTENNAS > 1
      top_->adc1_i = 0;
      top_->adc1_q = 0;
#endif
      return;
    }
    double gain = tuner_on_ ? tuner_gain(gain_word_) : 0.0;
    const int adc_mask = (1 << MSH_ADC_W) - 1;
    top_->adc_i = quantize(stimulus_.iq[2 * sample_index_] * gain, MSH_ADC_W) & adc_mask;
    top_->adc_q = quantize(stimulus_.iq[2 * sample_index_ + 1] * gain, MSH_ADC_W) & adc_mask;
#if MSH_ANTENNAS > 1
    const double i1 = stimulus1_.iq[2 * sample_index_];
    const double q1 = stimulus1_.iq[2 * sample_index_ + 1];
    if (raw1_) {
      top_->adc1_i = code_of(i1, MSH_ADC_W) & adc_mask;
      top_->adc1_q = code_of(q1, MSH_ADC_W) & adc_mask;
    } else {
      double gain1 = tuner1_on_ ? tuner_gain(gain1_word_) : 0.0;
      top_->adc1_i = quantize(i1 * gain1, MSH_ADC_W) & adc_mask;
      top_->adc1_q = quantize(q1 * gain1, MSH_ADC_W) & adc_mask;
    }
#endif
    ++sample_index_;
  }

  void release_reset(bool first_time) {
    rst_n_ = 1;
    first_after_reset_ = true;
    if (!first_time) sink_->new_segment(cycle_, 2);
    // this read has its setup phase in the first clock after the release
    apb_.expect(MSH_REG_ID, MSH_ID_VALUE);
    configure(first_time);
  }

  // Register set-up of a run; maps are loaded only once since no reset clears them
  void configure(bool load_maps) {
    configured_ = false;
    apb_.read(MSH_REG_BUILD, [this](uint32_t value, bool, uint64_t cycle) {
      int adc_w = (value & MSH_BUILD_ADC_W_MASK) >> MSH_BUILD_ADC_W_SHIFT;
      int max_fft_log2 = (value & MSH_BUILD_MAX_FFT_LOG2_MASK) >> MSH_BUILD_MAX_FFT_LOG2_SHIFT;
      int modes = static_cast<int>(cfg_.integer("modes_in_build", 3));
      if (max_fft_log2 != 10 + modes)
        log_.fail(cycle, "BUILD: MAX_FFT_LOG2 %d, harness set up for %d modes", max_fft_log2,
                  modes);
      if (adc_w != MSH_ADC_W)
        log_.fail(cycle, "BUILD: ADC_W %d, harness built for %d", adc_w, MSH_ADC_W);
      const bool two = (value & kBuildTwoBranchMask) != 0;
      if (two != (MSH_ANTENNAS > 1))
        log_.fail(cycle, "BUILD: TWO_BRANCH %d, harness built for %d branches", two ? 1 : 0,
                  MSH_ANTENNAS);
    });
    const uint32_t cp_list[3] = {MSH_REG_CP_LIST_2K, MSH_REG_CP_LIST_4K, MSH_REG_CP_LIST_8K};
    const uint32_t tps_list[3] = {MSH_REG_TPS_LIST_2K, MSH_REG_TPS_LIST_4K, MSH_REG_TPS_LIST_8K};
    const int modes = static_cast<int>(cfg_.integer("modes_in_build", 3));
    uint32_t cp_base = 0, tps_base = 0;
    for (int m = 0; m < modes; ++m) {
      const ModeMaps& maps = maps_[m];
      if (load_maps) {
        for (size_t i = 0; i < maps.cp.size(); ++i)
          apb_.write(MSH_MAP_ENTRY(MSH_MAP_CP_BASE, cp_base + i),
                     static_cast<uint32_t>(maps.cp[i]));
        for (size_t i = 0; i < maps.tps.size(); ++i)
          apb_.write(MSH_MAP_ENTRY(MSH_MAP_TPS_BASE, tps_base + i),
                     static_cast<uint32_t>(maps.tps[i]));
      }
      // read back the first and last entry of each list
      apb_.expect(MSH_MAP_ENTRY(MSH_MAP_CP_BASE, cp_base), static_cast<uint32_t>(maps.cp.front()),
                  MSH_MAP_CP_ENTRY_MASK);
      apb_.expect(MSH_MAP_ENTRY(MSH_MAP_TPS_BASE, tps_base + maps.tps.size() - 1),
                  static_cast<uint32_t>(maps.tps.back()), MSH_MAP_TPS_ENTRY_MASK);
      apb_.write(cp_list[m], list_value(cp_base, maps.cp.size()));
      apb_.write(tps_list[m], list_value(tps_base, maps.tps.size()));
      cp_base += maps.cp.size();
      tps_base += maps.tps.size();
    }
    uint32_t mode_value = field(cfg_.integer("bandwidth_code"), MSH_MODE_BANDWIDTH_SHIFT,
                                MSH_MODE_BANDWIDTH_MASK);
    if (cfg_.integer("mode_auto", 1))
      mode_value |= MSH_MODE_MODE_AUTO_MASK;
    else
      mode_value |= field(mode_, MSH_MODE_MODE_SHIFT, MSH_MODE_MODE_MASK);
    if (cfg_.integer("guard_auto", 1))
      mode_value |= MSH_MODE_GUARD_AUTO_MASK;
    else
      mode_value |= field(cfg_.integer("guard_code"), MSH_MODE_GUARD_SHIFT, MSH_MODE_GUARD_MASK);
    apb_.write(MSH_REG_MODE, mode_value);
    apb_.write(MSH_REG_RATE_NOMINAL, static_cast<uint32_t>(cfg_.integer("rate_nominal")));

    // prefilter set of a bandwidth other than the reset one, loaded after every reset because a
    // hardware reset restores the 8 MHz set
    if (cfg_.has("prefilter")) {
      const std::vector<int64_t> prefilter = cfg_.list("prefilter");
      if (prefilter.size() != MSH_MAP_PREFILTER_DEPTH)
        log_.fail(cycle_, "config: %zu prefilter coefficients", prefilter.size());
      for (size_t i = 0; i < prefilter.size(); ++i)
        apb_.write(MSH_MAP_ENTRY(MSH_MAP_PREFILTER_BASE, i),
                   static_cast<uint32_t>(prefilter[i]) & MSH_MAP_PREFILTER_ENTRY_MASK);
      if (!prefilter.empty())
        apb_.expect(MSH_MAP_ENTRY(MSH_MAP_PREFILTER_BASE, 0),
                    static_cast<uint32_t>(prefilter[0]) & MSH_MAP_PREFILTER_ENTRY_MASK,
                    MSH_MAP_PREFILTER_ENTRY_MASK);
    }

    // DC and I/Q correction on unless the test turns them off, AGC as the test asks, manual gain
    uint32_t cond = (cfg_.integer("dc_enable", 1) ? MSH_COND_DC_ENABLE_MASK : 0u) |
                    (cfg_.integer("iq_enable", 1) ? MSH_COND_IQ_ENABLE_MASK : 0u) |
                    (MSH_COND_RESET & MSH_COND_AGC_SHIFT_MASK) |
                    field(cfg_.integer("manual_gain"), MSH_COND_AGC_MANUAL_GAIN_SHIFT,
                          MSH_COND_AGC_MANUAL_GAIN_MASK);
    if (cfg_.integer("agc", 0)) cond |= MSH_COND_AGC_ENABLE_MASK;
    apb_.write(MSH_REG_COND, cond);
    if (load_maps && cfg_.integer("branch_registers", 0)) branch_register_checks();
    // the one-branch build takes 1 here too, so both builds see the same transfers
    if (cfg_.has("branch_enable")) {
      apb_.write(kRegBranchEnable, branch_mask_);
      apb_.expect(kRegBranchEnable, branch_mask_);
    }
#if MSH_ANTENNAS > 1
    if (cfg_.has("diversity")) apb_.write(kRegDiversity, static_cast<uint32_t>(
                                                             cfg_.integer("diversity")));
#endif
    if (cfg_.has("acq_timeout"))
      apb_.write(MSH_REG_ACQ_TIMEOUT, field(cfg_.integer("acq_timeout"),
                                            MSH_ACQ_TIMEOUT_TIMEOUT_SHIFT,
                                            MSH_ACQ_TIMEOUT_TIMEOUT_MASK));
    apb_.write(MSH_REG_IRQ_ENABLE, kIrqEnable);
    // linear interpolation, and a CSI scale that keeps a unit channel near the middle of the field
    apb_.write(MSH_REG_EQUALIZER,
               field(MSH_FREQ_INTERP_LINEAR, MSH_EQUALIZER_FREQ_INTERP_SHIFT,
                     MSH_EQUALIZER_FREQ_INTERP_MASK) |
                   field(cfg_.integer("csi_scale", 64), MSH_EQUALIZER_CSI_SCALE_SHIFT,
                         MSH_EQUALIZER_CSI_SCALE_MASK));
    apb_.expect(MSH_REG_MODE, mode_value);
    apb_.write(MSH_REG_CTRL, MSH_CTRL_RUN_MASK, [this](uint32_t, bool, uint64_t cycle) {
      configured_ = true;
      acq_seen_ = false;
      acq_watch_next_ = cycle;
      std::fprintf(status_file_, "run %llu\n", static_cast<unsigned long long>(cycle));
    });
  }

  // Branch registers after reset: reset values, and the writes that are refused with pslverr
  void branch_register_checks() {
    auto refused = [this](uint32_t addr, uint32_t data) {
      ApbOp op;
      op.write = true;
      op.addr = addr;
      op.data = data;
      op.expect_error = true;
      apb_.push(op);
    };
    apb_.expect(kRegBranchEnable, 1u);
    refused(kRegBranchEnable, 0u);
#if MSH_ANTENNAS > 1
    apb_.expect(kRegDiversity, kDiversityReset);
    refused(kRegDiversity, kDiversityReset & ~kDiversitySettleMask);
    apb_.expect(kRegDiversity, kDiversityReset);
    for (uint32_t branch = 0; branch < MSH_ANTENNAS; ++branch)
      refused(kRegBranchBase + kRegBranchStride * branch, 0u);
#else
    // a bit for a branch the build lacks, and the two-branch registers, which it does not map
    refused(kRegBranchEnable, 2u);
    ApbOp read;
    read.addr = kRegDiversity;
    read.expect_error = true;
    apb_.push(read);
#endif
    apb_.expect(kRegBranchEnable, 1u);
  }

  // With soft_reset_stall the reset waits for a beat inside a symbol held by tready low, and
  // tready stays low until the bit has been set for kStallHoldClocks
  void begin_soft_reset(uint64_t at, uint64_t length) {
    if (soft_reset_stall_) {
      bool held = last_valid_ && stalled_before_ && !last_tlast_;
      if (!held && cycle_ < at + kStallSearchClocks) return;
      if (!held)
        log_.fail(cycle_, "soft reset: no beat held inside a symbol within %llu clocks",
                  static_cast<unsigned long long>(kStallSearchClocks));
      else
        log_.note(cycle_, "soft reset under backpressure, a beat held inside a symbol");
      std::fprintf(status_file_, "soft_stall %llu %d\n", static_cast<unsigned long long>(cycle_),
                   held ? 1 : 0);
      sink_->force_stall(true);
      stall_release_pending_ = true;
    }
    soft_started_ = true;
    start_soft_reset(length);
  }

  void start_soft_reset(uint64_t length) {
    log_.note(cycle_, "soft reset for %llu clocks, symbols so far %llu",
              static_cast<unsigned long long>(length),
              static_cast<unsigned long long>(sink_->symbols()));
    soft_active_ = true;
    const uint32_t set = MSH_CTRL_RUN_MASK | MSH_CTRL_SOFT_RESET_MASK;
    apb_.write(MSH_REG_CTRL, set, [this, length](uint32_t, bool, uint64_t cycle) {
      soft_effective_ = cycle;
      soft_release_at_ = cycle + length;
      soft_pending_release_ = true;
      sink_->soft_reset(true, cycle);
    });
    apb_.expect(MSH_REG_CTRL, set, set);
  }

  void end_soft_reset() {
    soft_pending_release_ = false;
    if (sink_->open_symbol())
      log_.fail(cycle_, "soft reset: open symbol not closed by a truncated beat before the bit "
                        "cleared");
    apb_.write(MSH_REG_CTRL, MSH_CTRL_RUN_MASK, [this](uint32_t, bool, uint64_t cycle) {
      soft_active_ = false;
      sink_->soft_reset(false, cycle);
      sink_->new_segment(cycle, 3);
    });
    // first access after the soft reset ends: queued now, its setup is in the next clock
    apb_.expect(MSH_REG_ID, MSH_ID_VALUE);
    apb_.expect(MSH_REG_CTRL, MSH_CTRL_RUN_MASK, MSH_CTRL_RUN_MASK | MSH_CTRL_SOFT_RESET_MASK);
  }

  void poll() {
    apb_.read(MSH_REG_STATUS, [this](uint32_t value, bool, uint64_t cycle) {
      std::fprintf(status_file_, "status %llu %08x\n", static_cast<unsigned long long>(cycle),
                   value);
      if (value & MSH_STATUS_TPS_LOCK_MASK) read_tps_word();
      if (acq_watch_ && (value & MSH_STATUS_ACQ_DONE_MASK)) read_acq_result();
    });
    apb_.read(MSH_REG_COUNTER(MSH_EVENT_FIFO_TRUNCATE), [this](uint32_t value, bool,
                                                                 uint64_t cycle) {
      std::fprintf(status_file_, "truncate_count %llu %u\n",
                   static_cast<unsigned long long>(cycle), value & MSH_COUNTER_COUNT_MASK);
    });
    apb_.read(MSH_REG_COUNTER(MSH_EVENT_WINDOW_MOVE), [this](uint32_t value, bool,
                                                               uint64_t cycle) {
      std::fprintf(status_file_, "window_move_count %llu %u\n",
                   static_cast<unsigned long long>(cycle), value & MSH_COUNTER_COUNT_MASK);
    });
    apb_.read(MSH_REG_COUNTER(MSH_EVENT_ADC_DROP), [this](uint32_t value, bool, uint64_t cycle) {
      std::fprintf(status_file_, "adc_drop_count %llu %u\n", static_cast<unsigned long long>(cycle),
                   value & MSH_COUNTER_COUNT_MASK);
    });
    apb_.read(MSH_REG_COUNTER(MSH_EVENT_MOVE_CLAMP), [this](uint32_t value, bool,
                                                              uint64_t cycle) {
      std::fprintf(status_file_, "move_clamp_count %llu %u\n",
                   static_cast<unsigned long long>(cycle), value & MSH_COUNTER_COUNT_MASK);
    });
    auto record = [this](const char* name) {
      return [this, name](uint32_t value, bool, uint64_t cycle) {
        std::fprintf(status_file_, "%s %llu %08x\n", name, static_cast<unsigned long long>(cycle),
                     value);
      };
    };
    // after a lock loss the receiver acquires again and searches a new pilot phase, so the
    // symbols from the new acquisition on are judged as a stream of their own
    if (reacquire_segment_)
      apb_.read(MSH_REG_COUNTER(MSH_EVENT_ACQ_DONE), [this](uint32_t value, bool, uint64_t) {
        uint32_t count = value & MSH_COUNTER_COUNT_MASK;
        if (count > acq_done_count_ && acq_done_count_) reacquire_pending_ = true;
        acq_done_count_ = count;
      });
#if MSH_ANTENNAS > 1
    if (branch_poll_) poll_branches();
#endif
    apb_.read(MSH_REG_WINDOW, record("window"));
    apb_.read(MSH_REG_FINE_TIMING_STATUS, record("fine_timing_status"));
    apb_.read(MSH_REG_RATE_CORR, record("rate_corr"));
    apb_.read(MSH_REG_OFFSET, record("offset"));
    poll_tracking();
    read_irq_status();
  }

#if MSH_ANTENNAS > 1
  // Each branch's status, level, noise and pilot averages, and both tuner words
  void poll_branches() {
    std::fprintf(status_file_, "tuner_words %llu %d %d\n",
                 static_cast<unsigned long long>(cycle_), gain_word_, gain1_word_);
    for (uint32_t branch = 0; branch < MSH_ANTENNAS; ++branch)
      for (uint32_t reg = 0; reg < 4; ++reg)
        apb_.read(kRegBranchBase + kRegBranchStride * branch + 4u * reg,
                  [this, branch, reg](uint32_t value, bool, uint64_t cycle) {
                    std::fprintf(status_file_, "%s %llu %u %08x\n", kBranchRegNames[reg],
                                 static_cast<unsigned long long>(cycle), branch, value);
                    if (reg == 0) check_status_gain(branch, value, cycle);
                  });
  }

  // BRANCHa_STATUS.GAIN of an enabled branch is its tuner word, or the word before a change
  // made in the last few clocks
  void check_status_gain(uint32_t branch, uint32_t value, uint64_t cycle) {
    if (!((branch_mask_ >> branch) & 1) || soft_active_) return;
    const int gain = static_cast<int>(value & kStatusGainMask);
    const int word = branch ? gain1_word_ : gain_word_;
    const int before = branch ? gain1_before_ : gain_before_;
    const uint64_t changed = branch ? gain1_change_cycle_ : gain_change_cycle_;
    if (gain != word && !(gain == before && cycle <= changed + kStatusGainSlack))
      log_.fail(cycle, "BRANCH%u_STATUS.GAIN %d, tuner word %d", branch, gain, word);
  }
#endif

  // STATUS read every acq_watch clocks from the RUN write until it shows ACQ_DONE, so the
  // acquisition time is known to a few clocks rather than to one poll
  void watch_acquisition() {
    acq_watch_next_ = cycle_ + acq_watch_;
    apb_.read(MSH_REG_STATUS, [this](uint32_t value, bool, uint64_t cycle) {
      std::fprintf(status_file_, "status %llu %08x\n", static_cast<unsigned long long>(cycle),
                   value);
      if (value & MSH_STATUS_ACQ_DONE_MASK) read_acq_result();
    });
  }

  void read_acq_result() {
    acq_seen_ = true;
    apb_.read(MSH_REG_ACQ_RESULT, [this](uint32_t value, bool, uint64_t cycle) {
      std::fprintf(status_file_, "acq_result %llu %08x\n",
                   static_cast<unsigned long long>(cycle), value);
    });
  }

  // carrier loop and lock losses, for the tracking checks
  void poll_tracking() {
    apb_.read(MSH_REG_NCO_FREQ, [this](uint32_t value, bool, uint64_t cycle) {
      std::fprintf(status_file_, "nco_freq %llu %08x\n", static_cast<unsigned long long>(cycle),
                   value);
    });
    apb_.read(MSH_REG_COUNTER(MSH_EVENT_LOCK_LOSS), [this](uint32_t value, bool,
                                                             uint64_t cycle) {
      std::fprintf(status_file_, "lock_loss_count %llu %u\n",
                   static_cast<unsigned long long>(cycle), value & MSH_COUNTER_COUNT_MASK);
    });
  }

  // IRQ_STATUS bits only set between clearing writes, so two equal reads mean it held that value
  // in between, and irq (registered, two clocks behind an event) must then follow it
  void read_irq_status() {
    apb_.read(MSH_REG_IRQ_STATUS, [this](uint32_t value, bool, uint64_t cycle) {
      std::fprintf(status_file_, "irq_status %llu %08x %d\n",
                   static_cast<unsigned long long>(cycle), value, irq_pin_ ? 1 : 0);
      if (irq_read_valid_ && value == irq_read_value_ && cycle >= irq_read_cycle_ + 2) {
        bool expect = (value & kIrqEnable) != 0;
        ++irq_checks_;
        if (irq_pin_ != expect)
          log_.fail(cycle, "irq %d with IRQ_STATUS 0x%08x held since clock %llu and IRQ_ENABLE "
                           "0x%08x", irq_pin_ ? 1 : 0, value,
                    static_cast<unsigned long long>(irq_read_cycle_), kIrqEnable);
      }
      irq_read_valid_ = true;
      irq_read_value_ = value;
      irq_read_cycle_ = cycle;
    });
  }

  // After the last symbol: the enable reads back, the line follows the status before and after
  // every status bit is cleared, and every event counter is read once more
  void epilogue() {
    if (!soft_active_) poll();
    apb_.expect(MSH_REG_IRQ_ENABLE, kIrqEnable);
    read_irq_status();
    read_irq_status();
    apb_.write(MSH_REG_IRQ_STATUS, kIrqEnable,
               [this](uint32_t, bool, uint64_t) { irq_read_valid_ = false; });
    read_irq_status();
    read_irq_status();
    read_irq_status();
    for (uint32_t event = 0; event < MSH_COUNTERS; ++event)
      apb_.read(MSH_REG_COUNTER(event), [this, event](uint32_t value, bool, uint64_t cycle) {
        std::fprintf(status_file_, "end_counter %llu %u %u\n",
                     static_cast<unsigned long long>(cycle), event,
                     value & MSH_COUNTER_COUNT_MASK);
      });
  }

  // Sleep request mid-burst: WAKE_TIME first, since the controller takes it with the request
  void request_sleep() {
    sleep_started_ = true;
    sleep_active_ = true;
    log_.note(cycle_, "sleep request, wake time %llu, tuner lead %llu, drain timeout %llu",
              static_cast<unsigned long long>(sleep_wake_time_),
              static_cast<unsigned long long>(sleep_tuner_lead_),
              static_cast<unsigned long long>(sleep_drain_timeout_));
    apb_.write(MSH_REG_WAKE_TIME, static_cast<uint32_t>(sleep_wake_time_));
    apb_.write(MSH_REG_TUNER_LEAD, static_cast<uint32_t>(sleep_tuner_lead_));
    apb_.write(MSH_REG_DRAIN_TIMEOUT, static_cast<uint32_t>(sleep_drain_timeout_));
    const uint32_t request =
        MSH_SLEEP_SLEEP_REQUEST_MASK | (sleep_warm_ ? MSH_SLEEP_WARM_START_MASK : 0u);
    apb_.write(MSH_REG_SLEEP, request, [this](uint32_t, bool, uint64_t cycle) {
      // the pulse comes in the clock after the write completes
      sleep_q_ = cycle + 1;
      sleep_next_read_ = cycle + kSleepReadClocks;
      std::fprintf(status_file_, "sleep_request %llu\n", static_cast<unsigned long long>(sleep_q_));
      if (sleep_stall_) sink_->force_stall(true);
    });
  }

  // STATUS back to back from the run start until RX_STATE reads TRACK
  void read_track() {
    apb_.read(MSH_REG_STATUS, [this](uint32_t value, bool, uint64_t cycle) {
      const uint32_t state = (value & MSH_STATUS_RX_STATE_MASK) >> MSH_STATUS_RX_STATE_SHIFT;
      if (track_seen_ || state != MSH_RX_STATE_TRACK) return;
      track_seen_ = cycle;
      std::fprintf(status_file_, "track_read %llu %08x\n", static_cast<unsigned long long>(cycle),
                   value);
    });
  }

  // The host's wake request after the wake time, which an awake receiver ignores
  void request_wake() {
    wake_request_sent_ = true;
    const uint32_t request = MSH_SLEEP_WAKE_REQUEST_MASK | MSH_SLEEP_WARM_START_MASK;
    apb_.write(MSH_REG_SLEEP, request, [this](uint32_t, bool, uint64_t cycle) {
      std::fprintf(status_file_, "wake_request %llu\n", static_cast<unsigned long long>(cycle));
    });
  }

  // While a sleep runs: the status every kSleepReadClocks, and with a stalled sink the drain
  // timeout counter, whose first count releases the stall
  void sleep_read() {
    const uint64_t wake_at = sleep_q_ + sleep_wake_time_;
    const uint64_t tuner_at = wake_at - sleep_tuner_lead_;
    const bool near = cycle_ + kSleepNearClocks >= wake_at;
    sleep_next_read_ = cycle_ + (near ? 0 : kSleepReadClocks);
    if (sleep_stall_ && !stall_released_) {
      apb_.read(MSH_REG_COUNTER(MSH_EVENT_DRAIN_TIMEOUT), [this](uint32_t value, bool,
                                                                   uint64_t cycle) {
        if ((value & MSH_COUNTER_COUNT_MASK) == 0 || stall_released_) return;
        log_.note(cycle, "drain timeout counted, sink stall released");
        std::fprintf(status_file_, "stall_release %llu\n", static_cast<unsigned long long>(cycle));
        stall_released_ = true;
        beats_at_release_ = sink_->beats();
        truncated_at_release_ = sink_->truncated();
        sink_->force_stall(false);
      });
    }
    apb_.read(MSH_REG_STATUS, [this, wake_at, tuner_at](uint32_t value, bool, uint64_t cycle) {
      if (!sleep_active_) return;
      const bool asleep = (value & MSH_STATUS_ASLEEP_MASK) != 0;
      const uint32_t state = (value & MSH_STATUS_RX_STATE_MASK) >> MSH_STATUS_RX_STATE_SHIFT;
      std::fprintf(status_file_, "sleep_status %llu %08x %d\n",
                   static_cast<unsigned long long>(cycle), value, tuner_on_ ? 1 : 0);
      if (asleep) {
        ++asleep_reads_;
        last_asleep_read_ = cycle;
        if (state != MSH_RX_STATE_SLEEP)
          log_.fail(cycle, "SLEEP: STATUS.RX_STATE %u while asleep", state);
        if (tuner_on_ && cycle < tuner_at)
          log_.fail(cycle, "SLEEP: tuner_enable high while asleep, %llu clocks before its lead",
                    static_cast<unsigned long long>(tuner_at - cycle));
        if (sink_->open_symbol()) log_.fail(cycle, "SLEEP: asleep with a symbol left open");
        if (last_valid_) log_.fail(cycle, "SLEEP: tvalid high while asleep");
        // after a flush only the presented beat and, inside a symbol, its closing beat leave
        if (sleep_stall_ && asleep_reads_ == 1) {
          uint64_t beats = sink_->beats() - beats_at_release_;
          uint64_t closing = sink_->truncated() - truncated_at_release_;
          std::fprintf(status_file_, "after_flush %llu %llu %llu\n",
                       static_cast<unsigned long long>(cycle),
                       static_cast<unsigned long long>(beats),
                       static_cast<unsigned long long>(closing));
          if (!stall_released_ || beats < 1 || beats > 2 || closing != beats - 1)
            log_.fail(cycle, "SLEEP: %llu beats (%llu closing) left after the flush, expected "
                      "the presented beat and at most one closing beat",
                      static_cast<unsigned long long>(beats),
                      static_cast<unsigned long long>(closing));
        }
        return;
      }
      if (asleep_reads_ == 0) {
        if (cycle > wake_at + kSleepLateClocks) {
          log_.fail(cycle, "SLEEP: STATUS.ASLEEP never set");
          finish_sleep(cycle);
        }
        return;
      }
      // the first read after the wake
      if (cycle < wake_at) log_.fail(cycle, "SLEEP: awake %llu clocks before the wake time",
                                     static_cast<unsigned long long>(wake_at - cycle));
      if (last_asleep_read_ + kApbReadClocks < wake_at)
        log_.fail(cycle, "SLEEP: last asleep read at %llu, %llu clocks before the wake time",
                  static_cast<unsigned long long>(last_asleep_read_),
                  static_cast<unsigned long long>(wake_at - last_asleep_read_));
      if (!tuner_fall_ || tuner_fall_ <= sleep_q_ || tuner_fall_ > last_asleep_read_)
        log_.fail(cycle, "SLEEP: tuner_enable fell at %llu, request at %llu",
                  static_cast<unsigned long long>(tuner_fall_),
                  static_cast<unsigned long long>(sleep_q_));
      if (tuner_rise_ != tuner_at)
        log_.fail(cycle, "SLEEP: tuner_enable rose at %llu, expected %llu (wake time %llu less "
                  "lead %llu)", static_cast<unsigned long long>(tuner_rise_),
                  static_cast<unsigned long long>(tuner_at),
                  static_cast<unsigned long long>(wake_at),
                  static_cast<unsigned long long>(sleep_tuner_lead_));
      if (sleep_stall_ && !stall_released_) log_.fail(cycle, "SLEEP: no drain timeout counted");
      finish_sleep(cycle);
    });
  }

  // After the wake: a new stream segment, lock times measured from here, and the counters
  void finish_sleep(uint64_t cycle) {
    sleep_active_ = false;
    sink_->new_segment(cycle, 4);
    std::fprintf(status_file_, "run %llu\n", static_cast<unsigned long long>(cycle));
    auto expect_count = [this](uint32_t event, const char* name, uint32_t expected) {
      apb_.read(MSH_REG_COUNTER(event), [this, name, expected](uint32_t value, bool,
                                                                 uint64_t at) {
        uint32_t count = value & MSH_COUNTER_COUNT_MASK;
        std::fprintf(status_file_, "%s_count %llu %u\n", name,
                     static_cast<unsigned long long>(at), count);
        if (count != expected)
          log_.fail(at, "SLEEP: %s counter %u, expected %u", name, count, expected);
      });
    };
    // a locked entry discards the three symbols after the request
    expect_count(MSH_EVENT_SLEEP_DISCARD, "sleep_discard", 3);
    expect_count(MSH_EVENT_DRAIN_TIMEOUT, "drain_timeout", sleep_stall_ ? 1 : 0);
    expect_count(MSH_EVENT_WAKE, "wake", 1);
    ApbOp last;
    last.write = false;
    last.addr = MSH_REG_ID;
    last.done = [this](uint32_t, bool, uint64_t) { sleep_done_ = true; };
    apb_.push(last);
  }

  bool cut_active() const { return cut_phase_ != Cut::kOff && cut_phase_ != Cut::kWait &&
                                   cut_phase_ != Cut::kDone; }

  // Cut by a CTRL write: only the truncation interrupt enabled and its status and counter
  // cleared first, the write while a carrier well inside a symbol is presented, then
  // IRQ_STATUS read back to back against irq, the counter read, and CTRL = RUN after cut_len
  void cut_before_clock() {
    if (cut_stalled_ && cycle_ >= cut_stall_until_) {
      cut_stalled_ = false;
      sink_->force_stall(false);
    }
    if (!apb_.idle()) return;
    if (cut_phase_ == Cut::kWait) {
      if (!configured_ || cycle_ < cut_at_ || soft_active_ || sleep_active_) return;
      cut_phase_ = Cut::kPreparing;
      apb_.write(MSH_REG_IRQ_ENABLE, kCutIrqBit);
      apb_.write(MSH_REG_IRQ_STATUS, kIrqEnable);
      const uint32_t counter = MSH_REG_COUNTER(MSH_EVENT_FIFO_TRUNCATE);
      apb_.write(counter, 0u, [this](uint32_t, bool, uint64_t cycle) {
        cut_prepared_ = cycle;
        cut_phase_ = Cut::kPrepared;
      });
      return;
    }
    if (cut_phase_ == Cut::kPrepared) {
      if (!cut_first_read_) {
        cut_first_read_ = true;
        cut_read_irq();
        return;
      }
      const int carrier = sink_->next_carrier();
      const bool inside = sink_->open_symbol() && last_valid_ && !last_tlast_ &&
                          carrier >= kCutMargin && carrier < sink_->carriers() - kCutMargin;
      if (cycle_ < cut_prepared_ + kCutSettleClocks || !inside) return;
      cut_phase_ = Cut::kWriting;
      if (cut_stall_) sink_->force_stall(true);
      cut_stalled_ = cut_stall_ != 0;
      cut_stall_until_ = cycle_ + cut_stall_;
      log_.note(cycle_, "cut: CTRL = 0x%x at carrier %d, tready low for %llu clocks", cut_ctrl_,
                carrier, static_cast<unsigned long long>(cut_stall_));
      apb_.write(MSH_REG_CTRL, cut_ctrl_, [this, carrier](uint32_t, bool, uint64_t cycle) {
        cut_clock_ = cycle;
        cut_phase_ = Cut::kCutting;
        std::fprintf(status_file_, "cut %llu %u %d\n", static_cast<unsigned long long>(cycle),
                     cut_ctrl_, carrier);
      });
      return;
    }
    if (cut_phase_ != Cut::kCutting) return;
    // without a closing beat the reads end a while after the stall
    const uint64_t last = cut_ended_ ? cut_last_beat_
                                     : std::max(cut_clock_, cut_stall_until_) + kCutIrqClocks;
    if (!cut_irq_done_) {
      if (cut_irq_set_reads_ < 2 && cycle_ <= last + kCutIrqClocks) {
        cut_read_irq();
        return;
      }
      cut_irq_done_ = true;
      if (!cut_irq_set_reads_)
        log_.fail(cycle_, "cut: IRQ_STATUS.FIFO_TRUNCATE not read set within %llu clocks of the "
                  "cut's last beat", static_cast<unsigned long long>(kCutIrqClocks));
      apb_.read(MSH_REG_COUNTER(MSH_EVENT_FIFO_TRUNCATE), [this](uint32_t value, bool,
                                                                   uint64_t cycle) {
        const uint32_t count = value & MSH_COUNTER_COUNT_MASK;
        std::fprintf(status_file_, "cut_counter %llu %u %llu\n",
                     static_cast<unsigned long long>(cycle), count,
                     static_cast<unsigned long long>(cut_closing_));
        if (count != cut_closing_)
          log_.fail(cycle, "cut: FIFO_TRUNCATE counter %u after %llu closing beats", count,
                    static_cast<unsigned long long>(cut_closing_));
      });
      return;
    }
    if (cycle_ < cut_clock_ + cut_len_ || cycle_ < cut_stall_until_) return;
    if (cut_closing_ != 1 || sink_->open_symbol())
      log_.fail(cycle_, "cut: %llu closing beats%s, expected one closing beat for the symbol "
                "open at the cut", static_cast<unsigned long long>(cut_closing_),
                sink_->open_symbol() ? " and the symbol still open" : "");
    cut_phase_ = Cut::kReleasing;
    apb_.write(MSH_REG_IRQ_ENABLE, kIrqEnable);
    apb_.write(MSH_REG_CTRL, MSH_CTRL_RUN_MASK, [this](uint32_t, bool, uint64_t cycle) {
      cut_phase_ = Cut::kDone;
      sink_->new_segment(cycle, 7);
      std::fprintf(status_file_, "run %llu\n", static_cast<unsigned long long>(cycle));
    });
    apb_.expect(MSH_REG_CTRL, MSH_CTRL_RUN_MASK, MSH_CTRL_RUN_MASK | MSH_CTRL_SOFT_RESET_MASK);
  }

  // irq is a register of IRQ_STATUS and IRQ_ENABLE, so in the clock after a read it equals the
  // enabled bits the read returned
  void cut_read_irq() {
    apb_.read(MSH_REG_IRQ_STATUS, [this](uint32_t value, bool, uint64_t cycle) {
      const bool set = (value & kCutIrqBit) != 0;
      std::fprintf(status_file_, "cut_irq_status %llu %08x %d\n",
                   static_cast<unsigned long long>(cycle), value, irq_pin_ ? 1 : 0);
      if (set) ++cut_irq_set_reads_;
      irq_check_pending_ = true;
      irq_check_at_ = cycle + 1;
      irq_check_expect_ = set;
      irq_check_status_ = value;
    });
  }

  // Beats after the cut: the presented carrier and, within the grace clocks, one behind it,
  // then one closing beat, then tvalid low until CTRL = RUN
  void cut_sample(const AxisPins& pins) {
    if (cycle_ <= cut_clock_) return;
    if (cycle_ == cut_clock_ + 1) cut_presented_ = pins.tvalid;
    if (cut_ended_ && pins.tvalid) {
      if (!cut_valid_after_end_)
        log_.fail(cycle_, "cut: tvalid high %llu clocks after the cut's last beat",
                  static_cast<unsigned long long>(cycle_ - cut_last_beat_));
      cut_valid_after_end_ = true;
      return;
    }
    if (!(pins.tvalid && pins.tready)) return;
    if ((pins.tdata >> 56) & 1) {
      ++cut_closing_;
      cut_ended_ = true;
      cut_last_beat_ = cycle_;
      std::fprintf(status_file_, "cut_closing %llu\n", static_cast<unsigned long long>(cycle_));
      return;
    }
    ++cut_regular_;
    const bool presented = cut_regular_ == 1 && cut_presented_;
    if (!presented && cycle_ > cut_clock_ + kCutGrace)
      log_.fail(cycle_, "cut: carrier %d accepted %llu clocks after the cut",
                static_cast<int>((pins.tdata >> 40) & 0x1FFF),
                static_cast<unsigned long long>(cycle_ - cut_clock_));
    if (pins.tlast) {
      cut_ended_ = true;
      cut_last_beat_ = cycle_;
    }
  }

  void read_tps_word() {
    auto record = [this](const char* name) {
      return [this, name](uint32_t value, bool, uint64_t cycle) {
        std::fprintf(status_file_, "%s %llu %08x\n", name, static_cast<unsigned long long>(cycle),
                     value);
      };
    };
    apb_.read(MSH_REG_TPS_WORD0, record("tps_word0"));
    apb_.read(MSH_REG_TPS_WORD1, record("tps_word1"));
    apb_.read(MSH_REG_TPS_WORD2, record("tps_word2"));
    apb_.read(MSH_REG_TPS_POSITION, record("tps_position"));
  }

  const Config& cfg_;
  VerilatedContext* context_;
  std::unique_ptr<Vmsh_ofdm_rx> top_;
  Log log_;
  ApbMaster apb_;
  std::unique_ptr<AxisSink> sink_;
  Stimulus stimulus_;
  ModeMaps maps_[3];
  int mode_ = 0;
  uint32_t branch_mask_ = 1;
#if MSH_ANTENNAS > 1
  Stimulus stimulus1_;
  bool raw1_ = false, branch_poll_ = true;
  int gain1_word_ = 512, gain1_before_ = 512, gain_before_ = 512;
  bool gain1_changed_ = false, tuner1_on_ = false;
  uint64_t gain1_changes_ = 0, gain1_change_cycle_ = 0;
#endif
  FILE* beats_file_ = nullptr;
  FILE* status_file_ = nullptr;

  uint64_t cycle_ = 0;
  size_t sample_index_ = 0;
  uint8_t rst_n_ = 0;
  bool first_after_reset_ = false;
  bool configured_ = false;
  int gain_word_ = 512;
  bool gain_changed_ = false;
  uint64_t gain_changes_ = 0;
  uint64_t gain_change_cycle_ = 0;
  bool tuner_on_ = true;
  bool stalled_before_ = false;
  bool last_valid_ = false, last_tlast_ = false;
  bool irq_pin_ = false;
  bool reacquire_segment_ = false, reacquire_pending_ = false;
  uint32_t acq_done_count_ = 0;
  uint64_t acq_watch_ = 0, acq_watch_next_ = 0;
  bool acq_seen_ = false;
  bool irq_read_valid_ = false;
  uint32_t irq_read_value_ = 0;
  uint64_t irq_read_cycle_ = 0, irq_checks_ = 0;
  bool epilogue_started_ = false;
  uint64_t adc_early_at_ = 0;
  bool adc_early_done_ = false;
  bool soft_reset_stall_ = false, soft_started_ = false, stall_release_pending_ = false;

  uint64_t sleep_after_ = 0, sleep_wake_time_ = 0, sleep_tuner_lead_ = 0;
  uint64_t sleep_drain_timeout_ = 0, sleep_q_ = 0, sleep_next_read_ = 0;
  uint64_t tuner_fall_ = 0, tuner_rise_ = 0, asleep_reads_ = 0, last_asleep_read_ = 0;
  bool sleep_stall_ = false, sleep_started_ = false, sleep_active_ = false, sleep_done_ = false;
  bool stall_released_ = false;
  int gain_at_sleep_ = 0;
  uint64_t beats_at_release_ = 0, truncated_at_release_ = 0;

  bool soft_active_ = false, soft_pending_release_ = false;
  uint64_t soft_effective_ = 0, soft_release_at_ = 0;

  uint64_t sleep_track_delay_ = 0, track_seen_ = 0, sleep_wake_request_ = 0;
  bool sleep_warm_ = false, wake_request_sent_ = false;

  enum class Cut { kOff, kWait, kPreparing, kPrepared, kWriting, kCutting, kReleasing, kDone };
  Cut cut_phase_ = Cut::kOff;
  uint32_t cut_ctrl_ = 0;
  uint64_t cut_at_ = 0, cut_len_ = 0, cut_stall_ = 0, cut_stall_until_ = 0;
  uint64_t cut_prepared_ = 0, cut_clock_ = 0, cut_last_beat_ = 0;
  uint64_t cut_regular_ = 0, cut_closing_ = 0, cut_irq_set_reads_ = 0;
  bool cut_stalled_ = false, cut_first_read_ = false, cut_presented_ = false, cut_ended_ = false;
  bool cut_irq_done_ = false, cut_valid_after_end_ = false;
  bool irq_check_pending_ = false, irq_check_expect_ = false;
  uint64_t irq_check_at_ = 0;
  uint32_t irq_check_status_ = 0;

  BurstSchedule bursts_{log_, apb_};
};

#if VM_COVERAGE
// Counts are written once, when the run returns or when a failed assertion ends it
void write_coverage(void* data) {
  static bool written = false;
  if (written) return;
  written = true;
  auto* context = static_cast<VerilatedContext*>(data);
  msh_coverage_pick_file(context);
  context->coveragep()->write();
  VL_PRINTF("coverage: wrote %s\n", context->coverageFilename().c_str());
}
#endif

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->assertOn(true);
  const char* config_arg = context->commandArgsPlusMatch("config=");
  if (!config_arg || std::strlen(config_arg) <= std::strlen("+config=")) {
    std::fprintf(stderr, "FAIL usage: %s +config=FILE\n", argv[0]);
    return 2;
  }
  Config cfg;
  std::string path(config_arg + std::strlen("+config="));
  if (!cfg.load(path)) {
    std::fprintf(stderr, "FAIL cannot read %s\n", path.c_str());
    return 2;
  }
  Harness harness(cfg, context.get());
#if VM_COVERAGE
  Verilated::addExitCb(write_coverage, context.get());
  const int status = harness.run();
  write_coverage(context.get());
  return status;
#else
  return harness.run();
#endif
}
