// Front end: skew, DC removal, AGC, Gram-Schmidt, clip counters, LOS and suspect bit
#pragma once
#include <algorithm>
#include <array>
#include <functional>
#include <deque>
#include <map>
#include <vector>

#include "dvk_arith.h"
#include "dvk_types.h"

namespace dvk {

constexpr int FE_HOLD = 96;
constexpr int FE_DEBOUNCE = 16;
constexpr int FE_SETTLE = 96;
constexpr int FE_DROP_SYMBOLS = 32;

template <class A>
class Fe {
 public:
  using V = typename A::V;

  struct Out {
    SampleBeat<V> beat;
    bool los = true;
    bool settled = false;
    uint32_t clip_cnt[4] = {0, 0, 0, 0};
  };

  explicit Fe(const Config& config) : config_(config) {
    lanes_ = 2 * config.spc;
    l2_ = floor_log2(uint64_t(lanes_));
    fill_ = (16 + lanes_ - 1) / lanes_;
    // the drop compares the power of at least 32 symbols, so below P=32 it sums several beats
    window_ = std::max(1, FE_DROP_SYMBOLS / config.spc);
    event_stage_ = l2_ + 5 + (window_ > 1 ? 1 : 0);
    join_ = std::max(10, event_stage_ + 1);
    // loop registers carry 7 - L2 more fraction bits below P=64
    extra_ = std::max(0, 7 - l2_);
    settle_ = FE_SETTLE << extra_;
    gain_top_ = (int64_t(32768) << extra_) - 1;
    c1_top_ = int64_t(32767) << extra_;
    reset();
  }

  void reset() {
    clock_ = 0;
    for (auto& h : history_) h.assign(16, 0);
    raw_count_ = 0;
    flight_.clear();
    updates_.clear();
    emissions_.clear();
    held_.clear();
    load_loops();
    meter_ = 0;
    los_ = true;
    los_out_ = true;
    settled_out_ = false;
    debounce_ = 0;
    hold_ = FE_HOLD;
    recent_.assign(window_ - 1, 0);
    drops_ = 0;
    sequence_ = 0;
    meter_queue_.clear();
    los_queue_.clear();
    for (int i = 0; i < 4; ++i) clip_cnt_[i] = 0;
    clip_queue_.clear();
    status_queue_.clear();
    emissions_.clear();
    raw_flags_.clear();
  }

  // acq_restart at the end of the last stepped clock: loops to their initial values, hold
  // reloaded, history count cleared. The beat in stage 1 is dropped and the beat entering
  // stage 1 is the first of the new history, so it is an empty slot. Later beats keep going.
  void restart() {
    const int64_t now = clock_ - 1;
    std::deque<Beat> kept;
    for (auto& beat : flight_)
      if (beat.clock < now - 1) kept.push_back(beat);
    flight_ = kept;
    std::deque<Release> releases;
    for (auto& release : emissions_)
      if (release.clock_in < now - 1) releases.push_back(release);
    emissions_ = releases;
    for (auto& slot : held_)
      if (slot.clock_in >= now - 1) slot.data = false;
    raw_count_ = entered_now_ ? 1 : 0;
    for (auto& status : status_queue_) status.settled = false;
    settled_out_ = false;
    load_loops();
  }

  void load_loops() {
    for (int i = 0; i < 4; ++i) {
      dc_[i] = 0;
      gain_[i] = V(4096) * V(int64_t(1) << extra_);
    }
    for (int p = 0; p < 2; ++p) {
      c1_[p] = 0;
      c2_[p] = V(16384) * V(int64_t(1) << extra_);
    }
    hold_ = FE_HOLD;
    settled_run_ = 0;
    settled_ = false;
    for (auto it = updates_.begin(); it != updates_.end();)
      it = it->first <= clock_ ? updates_.erase(it) : std::next(it);
  }

  Out step(const AdcBeat& in, const bool clip_clear[4]) {
    const int64_t c = clock_;

    // loop updates that become visible in this clock
    for (auto it = updates_.begin(); it != updates_.end() && it->first <= c;) {
      it->second(*this);
      it = updates_.erase(it);
    }

    // stages that read loop registers in this clock
    for (auto& beat : flight_) {
      int64_t r = c - beat.clock;
      if (r == 1) stage_skew(beat);
      if (r == 2) stage_dc(beat);
      if (r == 3) stage_gain(beat);
      if (r == 5) stage_c1(beat);
      if (r == 8) stage_c2(beat);
    }

    // clip counters, one beat's count in the clock of its tree output
    int64_t counted[4] = {0, 0, 0, 0};
    while (!clip_queue_.empty() && clip_queue_.front().first <= c) {
      for (int i = 0; i < 4; ++i) counted[i] = clip_queue_.front().second[i];
      clip_queue_.pop_front();
    }
    uint32_t next_cnt[4];
    for (int i = 0; i < 4; ++i) {
      uint64_t sum = clip_clear[i] ? uint64_t(counted[i]) : uint64_t(clip_cnt_[i]) + uint64_t(counted[i]);
      next_cnt[i] = uint32_t(std::min<uint64_t>(sum, 0xFFFFFFFFull));
    }

    // power meter and LOS stages of earlier beats
    while (!los_queue_.empty() && los_queue_.front().first <= c) {
      los_stage(los_queue_.front().first, los_queue_.front().second);
      los_queue_.pop_front();
    }
    while (!meter_queue_.empty() && meter_queue_.front().clock <= c) {
      meter(meter_queue_.front());
      meter_queue_.pop_front();
    }

    entered_now_ = false;
    if (in.valid) accept(in, c);

    // held beats leave J + 2 clocks after their successor arrived
    Out out;
    while (!emissions_.empty() && emissions_.front().clock <= c) {
      const Release& release = emissions_.front();
      while (!flight_.empty() && flight_.front().clock < release.clock_in) flight_.pop_front();
      bool suspect = false;
      for (int64_t k = release.sequence - fill_; k <= release.sequence + window_; ++k)
        if (k >= 0 && k < int64_t(raw_flags_.size())) suspect = suspect || raw_flags_[k];
      out.beat = emit(flight_.front(), suspect);
      flight_.pop_front();
      emissions_.pop_front();
    }
    while (!status_queue_.empty() && status_queue_.front().clock <= c) {
      los_out_ = status_queue_.front().los;
      settled_out_ = status_queue_.front().settled;
      status_queue_.pop_front();
    }
    out.los = los_out_;
    out.settled = settled_out_;
    for (int i = 0; i < 4; ++i) {
      out.clip_cnt[i] = clip_cnt_[i];
      clip_cnt_[i] = next_cnt[i];
    }
    ++clock_;
    return out;
  }

  int join_stage() const { return join_; }
  int drop_window() const { return window_; }
  int64_t drop_events() const { return drops_; }

  void configure(const int skew[4], int los_level) {
    for (int t = 0; t < 4; ++t) config_.skew[t] = skew[t];
    config_.los_level = los_level;
  }

 private:
  struct Beat {
    int64_t clock = 0;
    int64_t raw = 0;
    int64_t sequence = 0;
    std::vector<int> window[4];
    std::vector<int> x[4];
    std::vector<V> d[4], z[4], v[2], q[2];
  };

  struct Meter {
    int64_t clock;
    int64_t sequence;
    int64_t power;
    int64_t clips;
  };

  struct Status {
    int64_t clock;
    bool los;
    bool settled;
  };

  void accept(const AdcBeat& in, int64_t c) {
    const int64_t raw = raw_count_++;

    // skew window
    Beat beat;
    beat.clock = c;
    beat.raw = raw;
    for (int t = 0; t < 4; ++t) {
      beat.window[t] = history_[t];
      beat.window[t].insert(beat.window[t].end(), in.code[t].begin(), in.code[t].end());
      history_[t].assign(beat.window[t].end() - 16, beat.window[t].end());
    }

    // clip flags and raw power
    std::array<int64_t, 4> clips{};
    int64_t total_clips = 0, squares = 0;
    for (int t = 0; t < 4; ++t) {
      for (int l = 0; l < lanes_; ++l) {
        int code = in.code[t][l];
        if (code == -128 || code == 127) ++clips[t];
        squares += int64_t(code) * code;
      }
      total_clips += clips[t];
    }
    clip_queue_.push_back({c + 2 + l2_, clips});

    int64_t power = std::min<int64_t>(65535, squares >> l2_);
    meter_queue_.push_back({c + event_stage_, sequence_, power, total_clips});
    beat.sequence = sequence_++;
    entered_now_ = true;

    // The join holds the last drop-window beats. The oldest leaves when a new one arrives, and
    // its suspect window is read then. A beat without history is an empty slot.
    if (raw >= fill_) flight_.push_back(beat);
    held_.push_back(Held{beat.sequence, c, raw >= fill_});
    if (int(held_.size()) > window_) {
      const Held& oldest = held_.front();
      if (oldest.data) emissions_.push_back({oldest.sequence, oldest.clock_in, c + join_ + 2});
      held_.pop_front();
    }
  }

  // event stage: events against the meter, meter and hold in the next clock, LOS one stage later
  void meter(const Meter& entry) {
    int64_t sum = entry.power;
    for (int64_t power : recent_) sum += power;
    bool drop = 4 * sum < meter_ * window_;
    if (window_ > 1) {
      recent_.pop_front();
      recent_.push_back(entry.power);
    }
    drops_ += drop;
    bool low = entry.power < config_.los_level;
    bool burst = entry.clips > 2 * config_.spc;
    bool event = drop || low || burst;
    bool flag = event || hold_ != 0;
    meter_ = meter_ - (meter_ >> 3) + (entry.power >> 3);
    hold_ = event ? FE_HOLD : std::max(0, hold_ - 1);
    if (int64_t(raw_flags_.size()) <= entry.sequence) raw_flags_.resize(entry.sequence + 1, 0);
    raw_flags_[entry.sequence] = flag;
    los_queue_.push_back({entry.clock + 1, meter_});
  }

  // stage L2+6: LOS debounce and settling from the meter after the beat
  void los_stage(int64_t clock, int64_t meter_after) {
    // a beat counts towards settling when LOS was already clear before it
    bool below = meter_after < config_.los_level;
    const bool was_los = los_;
    if (below != los_) {
      if (++debounce_ >= FE_DEBOUNCE) {
        los_ = below;
        debounce_ = 0;
      }
    } else {
      debounce_ = 0;
    }
    if (los_) {
      settled_ = false;
      settled_run_ = 0;
    } else if (!was_los && ++settled_run_ >= settle_) {
      settled_ = true;
    }
    status_queue_.push_back({clock + 1, los_, settled_});
  }

  SampleBeat<V> emit(const Beat& beat, bool suspect) const {
    SampleBeat<V> out;
    out.valid = true;
    out.suspect = suspect;
    out.smp.resize(2 * lanes_);
    for (int p = 0; p < 2; ++p)
      for (int l = 0; l < lanes_; ++l) out.smp[p * lanes_ + l] = {beat.z[2 * p][l], beat.q[p][l]};
    return out;
  }

  static int64_t sign_extend5(int v) { return (v & 0x10) ? int64_t(v | ~0x1F) : int64_t(v & 0x1F); }

  // stage 1: skew with the setting of this clock
  void stage_skew(Beat& beat) {
    for (int t = 0; t < 4; ++t) {
      int s = int(clamp(sign_extend5(config_.skew[t]), -8, 8));
      beat.x[t].resize(lanes_);
      for (int l = 0; l < lanes_; ++l) beat.x[t][l] = beat.window[t][8 + l + s];
    }
  }

  // stage 2 to 3: DC removal, dc update from the skewed codes
  void stage_dc(Beat& beat) {
    for (int t = 0; t < 4; ++t) {
      V sum = 0;
      beat.d[t].resize(lanes_);
      for (int l = 0; l < lanes_; ++l) {
        beat.d[t][l] = A::sat(V(16 * beat.x[t][l]) - A::asr(dc_[t], 8 + extra_), 14);
        sum += V(beat.x[t][l]);
      }
      V step = A::asr(sum * V(int64_t(1) << (12 - l2_)), 4);
      updates_.emplace(beat.clock + 3 + l2_, [t, step](Fe& fe) {
        fe.dc_[t] = A::sat(fe.dc_[t] - A::asr(fe.dc_[t], 4 + fe.extra_) + step, 21 + fe.extra_);
      });
    }
  }

  // stage 3 to 5: AGC, gain update from z squared
  void stage_gain(Beat& beat) {
    for (int t = 0; t < 4; ++t) {
      V sum = 0;
      beat.z[t].resize(lanes_);
      for (int l = 0; l < lanes_; ++l) {
        beat.z[t][l] = A::rnd_sat(beat.d[t][l] * A::asr(gain_[t], extra_), 16, 10);
        sum += beat.z[t][l] * beat.z[t][l];
      }
      V step = A::asr(sum, l2_ + 5);
      updates_.emplace(beat.clock + 7 + l2_, [t, step](Fe& fe) {
        fe.gain_[t] = A::lim(fe.gain_[t] + 128 - step, 0, V(fe.gain_top_));
      });
    }
  }

  // stage 5 to 8: subtract the I projection
  void stage_c1(Beat& beat) {
    for (int p = 0; p < 2; ++p) {
      beat.v[p].resize(lanes_);
      for (int l = 0; l < lanes_; ++l) {
        V v14 = beat.z[2 * p + 1][l] * 16384 - A::asr(c1_[p], extra_) * beat.z[2 * p][l];
        beat.v[p][l] = A::rnd_sat(v14, 14, 12);
      }
    }
  }

  // stage 8 to 10: Q gain, then both Gram-Schmidt updates
  void stage_c2(Beat& beat) {
    for (int p = 0; p < 2; ++p) {
      V cross = 0, power = 0;
      beat.q[p].resize(lanes_);
      for (int l = 0; l < lanes_; ++l) {
        beat.q[p][l] = A::rnd_sat(A::asr(c2_[p], extra_) * beat.v[p][l], 14, 10);
        cross += beat.z[2 * p][l] * beat.q[p][l];
        power += beat.q[p][l] * beat.q[p][l];
      }
      V step1 = A::asr(cross, l2_ + 3);
      V step2 = A::asr(power, l2_ + 4);
      updates_.emplace(beat.clock + 12 + l2_, [p, step1, step2](Fe& fe) {
        fe.c1_[p] = A::lim(fe.c1_[p] + step1, V(-fe.c1_top_), V(fe.c1_top_));
        fe.c2_[p] = A::lim(fe.c2_[p] + 256 - step2, 0, V(fe.gain_top_));
      });
    }
  }

  struct Release {
    int64_t sequence;
    int64_t clock_in;
    int64_t clock;
  };

  struct Held {
    int64_t sequence;
    int64_t clock_in;
    bool data;
  };

  Config config_;
  int lanes_, l2_, fill_, window_, event_stage_, join_, extra_, settle_;
  int64_t gain_top_, c1_top_;
  int64_t clock_ = 0;
  int64_t raw_count_ = 0;
  std::vector<int> history_[4];
  V dc_[4], gain_[4], c1_[2], c2_[2];
  int64_t meter_ = 0;
  int hold_ = 0;
  std::deque<int64_t> recent_;
  int64_t drops_ = 0;
  bool los_ = true, los_out_ = true;
  int debounce_ = 0;
  bool settled_ = false, settled_out_ = false;
  int settled_run_ = 0;
  uint32_t clip_cnt_[4];
  std::deque<std::pair<int64_t, std::array<int64_t, 4>>> clip_queue_;
  std::deque<Status> status_queue_;
  std::vector<uint8_t> raw_flags_;
  std::multimap<int64_t, std::function<void(Fe&)>> updates_;
  std::deque<Beat> flight_;
  std::deque<Release> emissions_;
  std::deque<Held> held_;
  std::deque<Meter> meter_queue_;
  std::deque<std::pair<int64_t, int64_t>> los_queue_;
  int64_t sequence_ = 0;
  bool entered_now_ = false;
};

}  // namespace dvk
