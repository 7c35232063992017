// AXI4-Stream sink and per-beat checks of the top-level harness
#pragma once

#include <cstdint>
#include <cstdio>
#include <set>
#include <vector>

#include "msh_tb_util.h"

namespace msh_tb {

// msh_axis_data_t and msh_axis_user_t, as the interface specification lays them out
struct Beat {
  uint64_t data;
  uint32_t user;
  bool last;
  int re() const { return static_cast<int16_t>(data & 0xFFFF); }
  int im() const { return static_cast<int16_t>((data >> 16) & 0xFFFF); }
  int csi() const { return (data >> 32) & 0xFF; }
  int index() const { return (data >> 40) & 0x1FFF; }
  bool scattered() const { return (data >> 53) & 1; }
  bool continual() const { return (data >> 54) & 1; }
  bool tps() const { return (data >> 55) & 1; }
  bool truncated() const { return (data >> 56) & 1; }
  bool tag_valid() const { return (data >> 57) & 1; }
  uint32_t data_reserved() const { return static_cast<uint32_t>(data >> 58); }
  int sym_in_frame() const { return user & 0x7F; }
  int frame() const { return (user >> 7) & 0x3; }
  int count() const { return (user >> 9) & 0x1FF; }
  uint32_t user_reserved() const { return user >> 18; }
};

struct AxisPins {
  uint8_t tvalid, tready, tlast;
  uint64_t tdata;
  uint32_t tuser;
};

class AxisSink {
 public:
  enum class Pace { kRandom, kStall };

  AxisSink(Log& log, FILE* beats, uint64_t seed, double ready_probability, Pace pace,
           int stall_on, int stall_off)
      : log_(log),
        beats_(beats),
        random_(seed),
        ready_probability_(ready_probability),
        pace_(pace),
        stall_on_(stall_on),
        stall_off_(stall_off) {}

  void set_geometry(int carriers, const std::vector<int64_t>& cp, const std::vector<int64_t>& tps) {
    carriers_ = carriers;
    cp_ = std::set<int64_t>(cp.begin(), cp.end());
    tps_ = std::set<int64_t>(tps.begin(), tps.end());
  }

  uint64_t symbols() const { return symbols_; }
  uint64_t segment_symbols() const { return segment_symbols_; }
  uint64_t truncated() const { return truncated_; }
  uint64_t beats() const { return beat_count_; }
  bool open_symbol() const { return open_; }
  // carrier index the open symbol expects next
  int next_carrier() const { return open_ ? next_index_ : 0; }
  int carriers() const { return carriers_; }

  // A reset segment starts: stream continuity is not carried across it
  void new_segment(uint64_t cycle, int kind) {
    open_ = false;
    have_previous_ = false;
    pending_valid_ = false;
    segment_symbols_ = 0;
    phase_known_ = false;
    write_record(cycle, 0, 0, 0x100 | kind);
  }

  // Soft reset window: after the grace clocks only a truncated closing beat may pass
  void soft_reset(bool on, uint64_t cycle) {
    soft_ = on;
    soft_start_ = cycle;
    soft_beats_ = 0;
  }

  // Hold tready low regardless of the pace, for a reset under backpressure
  void force_stall(bool on) { forced_stall_ = on; }

  void drive(AxisPins& pins) {
    bool ready;
    if (forced_stall_) {
      ready = false;
    } else if (pace_ == Pace::kStall) {
      ready = (stall_phase_ % (stall_on_ + stall_off_)) >= static_cast<uint64_t>(stall_on_);
      ++stall_phase_;
    } else {
      ready = random_.uniform() < ready_probability_;
    }
    pins.tready = ready;
  }

  void sample(const AxisPins& pins, uint64_t cycle, bool in_reset) {
    if (in_reset) {
      if (pins.tvalid) log_.fail(cycle, "AXIS: tvalid high during hardware reset");
      pending_valid_ = false;
      return;
    }
    // stalled beat must hold
    if (pending_valid_) {
      if (!pins.tvalid)
        log_.fail(cycle, "AXIS: tvalid dropped without a handshake");
      else if (pins.tdata != pending_.tdata || pins.tuser != pending_.tuser ||
               pins.tlast != pending_.tlast)
        log_.fail(cycle, "AXIS: beat changed while stalled (tdata %016llx -> %016llx)",
                  static_cast<unsigned long long>(pending_.tdata),
                  static_cast<unsigned long long>(pins.tdata));
    }
    pending_valid_ = pins.tvalid && !pins.tready;
    pending_ = pins;
    if (pins.tvalid && pins.tready) accept(Beat{pins.tdata, pins.tuser, pins.tlast != 0}, cycle);
  }

 private:
  static constexpr uint64_t kSoftGrace = 3;

  void write_record(uint64_t cycle, uint64_t data, uint32_t user, uint32_t flags) {
    uint64_t record[3] = {cycle, data, (static_cast<uint64_t>(flags) << 32) | user};
    std::fwrite(record, sizeof(record), 1, beats_);
  }

  void accept(const Beat& beat, uint64_t cycle) {
    ++beat_count_;
    write_record(cycle, beat.data, beat.user, beat.last ? 1 : 0);

    if (soft_ && cycle > soft_start_ + kSoftGrace) {
      ++soft_beats_;
      if (soft_beats_ > 2 || (soft_beats_ == 2 && !beat.truncated()))
        log_.fail(cycle, "AXIS: beat %llu accepted during soft reset is not the closing beat",
                  static_cast<unsigned long long>(soft_beats_));
    }
    if (beat.data_reserved() || beat.user_reserved())
      log_.fail(cycle, "AXIS: reserved bits set (tdata %016llx tuser %06x)",
                static_cast<unsigned long long>(beat.data), beat.user);

    if (beat.truncated()) {
      uint64_t others = beat.data & ~(1ull << 56);
      if (!beat.last) log_.fail(cycle, "AXIS: truncated closing beat without tlast");
      if (others) log_.fail(cycle, "AXIS: truncated closing beat with nonzero fields");
      // a symbol dropped before its first carrier is closed by a lone closing beat
      if (!open_) start_symbol(beat, cycle);
      ++truncated_;
      symbol_truncated_ = true;
      close_symbol(beat);
      return;
    }

    int expected_index = open_ ? next_index_ : 0;
    if (!open_) start_symbol(beat, cycle);
    if (beat.index() != expected_index)
      log_.fail(cycle, "AXIS: carrier index %d, expected %d", beat.index(), expected_index);
    if (beat.user != symbol_user_)
      log_.fail(cycle, "AXIS: tuser changed inside a symbol (%06x, %06x)", symbol_user_, beat.user);
    check_flags(beat, cycle);
    bool should_end = beat.index() == carriers_ - 1;
    if (beat.last != should_end)
      log_.fail(cycle, "AXIS: tlast %d at carrier %d of %d", beat.last, beat.index(), carriers_);
    next_index_ = beat.index() + 1;
    if (beat.last) close_symbol(beat);
  }

  void start_symbol(const Beat& beat, uint64_t cycle) {
    open_ = true;
    symbol_user_ = beat.user;
    symbol_class_ = -1;
    if (have_previous_) {
      int step = (beat.count() - previous_.count() + 544) % 272;
      // only a truncation lets a symbol go missing from the stream
      if (step == 0 || (step != 1 && !previous_truncated_))
        log_.fail(cycle, "AXIS: symbol count %d follows %d", beat.count(), previous_.count());
      if (beat.tag_valid() && previous_.tag_valid()) {
        int position = previous_.frame() * 68 + previous_.sym_in_frame();
        int expected = (position + step) % 272;
        if (beat.frame() * 68 + beat.sym_in_frame() != expected)
          log_.fail(cycle, "AXIS: tag frame %d symbol %d follows frame %d symbol %d", beat.frame(),
                    beat.sym_in_frame(), previous_.frame(), previous_.sym_in_frame());
      }
    }
    if (beat.tag_valid() && (beat.sym_in_frame() > 67))
      log_.fail(cycle, "AXIS: sym_in_frame %d", beat.sym_in_frame());
  }

  void check_flags(const Beat& beat, uint64_t cycle) {
    int k = beat.index();
    if (beat.continual() != (cp_.count(k) != 0))
      log_.fail(cycle, "AXIS: continual flag %d at carrier %d", beat.continual(), k);
    if (beat.tps() != (tps_.count(k) != 0))
      log_.fail(cycle, "AXIS: tps flag %d at carrier %d", beat.tps(), k);
    if (beat.scattered() && (k % 3) != 0)
      log_.fail(cycle, "AXIS: scattered flag off the pilot grid at carrier %d", k);
    if (k % 3 != 0) return;
    if (symbol_class_ < 0) {
      if (beat.scattered()) {
        symbol_class_ = k % 12;
        int expected = beat.tag_valid() ? 3 * (beat.sym_in_frame() % 4) : -1;
        if (expected >= 0 && symbol_class_ != expected)
          log_.fail(cycle, "AXIS: scattered pilots at k mod 12 = %d in symbol %d", symbol_class_,
                    beat.sym_in_frame());
        int phase = (symbol_class_ / 3 - beat.count() + 272 * 4) % 4;
        if (phase_known_ && phase != pilot_phase_)
          log_.fail(cycle, "AXIS: pilot phase against the count moved from %d to %d", pilot_phase_,
                    phase);
        phase_known_ = true;
        pilot_phase_ = phase;
      } else if (k >= 9) {
        log_.fail(cycle, "AXIS: no scattered pilot among carriers 0 to 9");
        symbol_class_ = 12;
      }
    } else if (beat.scattered() != ((k % 12) == symbol_class_)) {
      log_.fail(cycle, "AXIS: scattered flag %d at carrier %d, pilots at k mod 12 = %d",
                beat.scattered(), k, symbol_class_);
    }
  }

  void close_symbol(const Beat& beat) {
    open_ = false;
    previous_truncated_ = symbol_truncated_;
    symbol_truncated_ = false;
    ++symbols_;
    ++segment_symbols_;
    previous_ = Beat{0, symbol_user_, true};
    have_previous_ = true;
    (void)beat;
  }

  Log& log_;
  FILE* beats_;
  Random random_;
  double ready_probability_;
  Pace pace_;
  int stall_on_, stall_off_;
  uint64_t stall_phase_ = 0;
  bool forced_stall_ = false;

  int carriers_ = 0;
  std::set<int64_t> cp_, tps_;

  bool pending_valid_ = false;
  AxisPins pending_{};
  bool open_ = false;
  int next_index_ = 0;
  uint32_t symbol_user_ = 0;
  int symbol_class_ = -1;
  bool have_previous_ = false;
  bool symbol_truncated_ = false, previous_truncated_ = false;
  Beat previous_{};
  bool phase_known_ = false;
  int pilot_phase_ = 0;
  uint64_t symbols_ = 0, segment_symbols_ = 0, truncated_ = 0, beat_count_ = 0;

  bool soft_ = false;
  uint64_t soft_start_ = 0, soft_beats_ = 0;
};

}  // namespace msh_tb
