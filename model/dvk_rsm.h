// Resampler: timing FIFO, cubic Farrow interpolator and gearbox
#pragma once
#include <algorithm>
#include <deque>
#include <vector>

#include "dvk_arith.h"
#include "dvk_types.h"

namespace dvk {

constexpr int RSM_FIFO_DEPTH = 64;
constexpr int RSM_POP_DELAY = 3;
constexpr int RSM_GEARBOX_IN = 18;
constexpr int RSM_HISTORY = 6;

struct TimingWord {
  bool valid = false;
  int64_t mu = 0;
  int64_t step = 0;
};

// Lagrange cubic through x(-1), x(0), x(1), x(2) at fraction f / 2^15
template <class A>
typename A::V farrow(typename A::V xm1, typename A::V x0, typename A::V x1, typename A::V x2, typename A::V f) {
  using V = typename A::V;
  V d3 = -xm1 + 3 * x0 - 3 * x1 + x2;
  V d2 = 3 * xm1 - 6 * x0 + 3 * x1;
  V d1 = -2 * xm1 - 3 * x0 + 6 * x1 - x2;
  V t2 = d2 + A::asr(d3 * f, 15);
  V t1 = d1 + A::asr(t2 * f, 15);
  V t0 = A::asr(t1 * f, 15);
  if (A::exact) return A::rnd_sat(t0 * 10923 + x0 * 65536, 16, 10);
  return A::sat(t0 / 6.0 + x0, 10);
}

template <class A>
class Rsm {
 public:
  using V = typename A::V;

  struct Out {
    SampleBeat<V> beat;
    bool overflow = false;
  };

  explicit Rsm(const Config& config) : config_(config), lanes_(2 * config.spc) {
    step_max_ = std::min<int64_t>(32767, (int64_t(1) << 21) / (lanes_ + 2));
    reset();
  }

  void reset() {
    fifo_.clear();
    parity_ = 0;
    clock_ = 0;
    restart();
    out_ = Out{};
    flight_.clear();
  }

  // acq_restart keeps the FIFO and the parity
  void restart() {
    history_valid_ = false;
    history_.assign(2 * RSM_HISTORY, Cplx<V>{});
    held_.clear();
    aligned_ = false;
    prev_suspect_ = false;
  }

  // integration errors the bound checker asserts against: words lost to a full FIFO, pops of an empty one
  int64_t discarded() const { return discarded_; }
  int64_t empty_pops() const { return empty_pops_; }

  // With acq_restart high in this clock, the beat popping now only fills the history and
  // samples reaching the gearbox now are discarded.
  Out step(const SampleBeat<V>& in, const TimingWord& word, bool acq_restart = false) {
    const int64_t c = clock_;
    Out presented = out_;
    out_ = Out{};
    if (acq_restart) restart();

    // gearbox, every clock: an output leaves whenever 2P samples are held, with or without an arrival
    bool arrived = false;
    while (!flight_.empty() && flight_.front().clock + RSM_GEARBOX_IN <= c) {
      if (!acq_restart) gearbox(&flight_.front());
      arrived = true;
      flight_.pop_front();
    }
    if (!arrived && !acq_restart) gearbox(nullptr);

    // pop for the beat presented three clocks ago; words pushed up to last clock are readable
    for (auto& beat : flight_) {
      if (beat.clock + RSM_POP_DELAY == c) interpolate(beat);
    }
    if (word.valid) {
      if (int(fifo_.size()) < RSM_FIFO_DEPTH) fifo_.push_back(word);
      else ++discarded_;
    }
    if (in.valid) flight_.push_back(Beat{c, in, {}, {}, 0, false});
    ++clock_;
    return presented;
  }

  // The gearbox alone, one call per clock, for its unit test: the samples that reach it in this
  // clock (count = x.size()) with the parity of their input beat. flush is acq_restart. Returns
  // the outputs presented in this clock, as step() does.
  Out gearbox_step(bool flush, bool valid, int parity, const std::vector<Cplx<V>>& x, const std::vector<Cplx<V>>& y,
                   const std::vector<uint8_t>& suspect) {
    Out presented = out_;
    out_ = Out{};
    if (flush) {
      restart();
    } else if (valid) {
      const int count = int(x.size());
      Beat beat{clock_, {}, {}, suspect, parity, false};
      beat.out.resize(2 * count);
      for (int j = 0; j < count; ++j) {
        beat.out[j] = x[j];
        beat.out[count + j] = y[j];
      }
      gearbox(&beat);
    } else {
      gearbox(nullptr);
    }
    ++clock_;
    return presented;
  }

 private:
  struct Beat {
    int64_t clock;
    SampleBeat<V> in;
    std::vector<Cplx<V>> out;
    std::vector<uint8_t> flag;
    int parity;
    bool fill;
  };

  void interpolate(Beat& beat) {
    TimingWord word;
    if (!fifo_.empty()) {
      word = fifo_.front();
      fifo_.pop_front();
    } else {
      ++empty_pops_;
    }
    int64_t mu = word.mu;
    int64_t s = std::max(-step_max_, std::min(step_max_, word.step));
    const int64_t unit = int64_t(1) << 15;
    int count = 0;
    std::vector<int64_t> q(lanes_ + 1);
    for (int j = 0; j <= lanes_; ++j) {
      q[j] = mu + floor_shift(j * s, 6);
      if (j * unit + q[j] < lanes_ * unit) count = j + 1;
    }
    beat.parity = parity_;
    if (count & 1) parity_ ^= 1;

    bool suspect = beat.in.suspect || prev_suspect_;
    prev_suspect_ = beat.in.suspect;
    beat.fill = !history_valid_;
    std::vector<Cplx<V>> window[2];
    for (int p = 0; p < 2; ++p) {
      window[p].assign(history_.begin() + p * RSM_HISTORY, history_.begin() + (p + 1) * RSM_HISTORY);
      for (int l = 0; l < lanes_; ++l) window[p].push_back(beat.in.smp[p * lanes_ + l]);
      std::copy(window[p].end() - RSM_HISTORY, window[p].end(), history_.begin() + p * RSM_HISTORY);
    }
    history_valid_ = true;
    if (beat.fill) return;

    beat.out.resize(2 * count);
    beat.flag.assign(count, suspect);
    for (int j = 0; j < count; ++j) {
      int64_t n = j + 2 + floor_shift(q[j], 15);
      V f = V(q[j] & (unit - 1));
      for (int p = 0; p < 2; ++p) {
        const auto& w = window[p];
        beat.out[p * count + j].re = farrow<A>(w[n - 1].re, w[n].re, w[n + 1].re, w[n + 2].re, f);
        beat.out[p * count + j].im = farrow<A>(w[n - 1].im, w[n].im, w[n + 1].im, w[n + 2].im, f);
      }
    }
  }

  void gearbox(const Beat* beat) {
    std::deque<Held> arriving;
    if (beat && !beat->fill) {
      int count = int(beat->flag.size());
      int first = 0;
      if (!aligned_) {
        if (beat->parity == 1 && count > 0) first = 1;
        if (count > first) aligned_ = true;
      }
      for (int j = first; j < count; ++j)
        arriving.push_back({beat->out[j], beat->out[count + j], bool(beat->flag[j])});
    }

    const int cap = 2 * lanes_;
    int total = int(held_.size() + arriving.size());
    int leaving = total >= lanes_ ? lanes_ : 0;
    if (total - leaving > cap && arriving.size() >= 2) {
      arriving.pop_back();
      arriving.pop_back();
      out_.overflow = true;
    }
    for (auto& h : arriving) held_.push_back(h);
    if (int(held_.size()) >= lanes_) {
      out_.beat.valid = true;
      out_.beat.smp.resize(2 * lanes_);
      for (int l = 0; l < lanes_; ++l) {
        out_.beat.smp[l] = held_.front().x;
        out_.beat.smp[lanes_ + l] = held_.front().y;
        out_.beat.suspect = out_.beat.suspect || held_.front().suspect;
        held_.pop_front();
      }
    }
  }

  struct Held {
    Cplx<V> x, y;
    bool suspect;
  };

  Config config_;
  int lanes_;
  int64_t step_max_;
  int64_t clock_ = 0;
  std::deque<TimingWord> fifo_;
  int parity_ = 0;
  bool history_valid_ = false;
  std::vector<Cplx<V>> history_;
  bool prev_suspect_ = false;
  std::deque<Beat> flight_;
  std::deque<Held> held_;
  bool aligned_ = false;
  Out out_;
  int64_t discarded_ = 0, empty_pops_ = 0;
};

}  // namespace dvk
