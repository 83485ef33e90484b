// Butterfly equalizer: four 15-tap T/2 FIR filters, beat number, window export
#pragma once
#include <deque>
#include <vector>

#include "dvk_arith.h"
#include "dvk_types.h"

namespace dvk {

constexpr int MEQ_TAPS = 15;
constexpr int MEQ_HISTORY = 23;
constexpr int MEQ_LATENCY = 7;

template <class V>
struct TapSet {
  bool valid = false;
  std::vector<Cplx<V>> tap = std::vector<Cplx<V>>(4 * MEQ_TAPS);  // filter * 15 + tap, 1.0 = 512
  int offset = 0;
};

template <class V>
struct SymbolBeat {
  bool valid = false;
  bool suspect = false;
  int beat = 0;
  int turn = 0;                 // CPR slip tag A_p, 2 bits per polarization, X low
  int offset = 0;               // clamped window offset the beat was filtered with
  std::vector<Cplx<V>> sym;     // pol * P + lane
  std::vector<uint8_t> jump;    // CPR winner-jump flag per symbol, empty for none
  std::vector<Cplx<V>> window;  // pol * (2S + 14) + element
};

template <class A>
class Meq {
 public:
  using V = typename A::V;

  explicit Meq(const Config& config) : config_(config) {
    lanes_ = 2 * config.spc;
    grad_ = std::min(config.spc, 16);
    fill_ = (MEQ_HISTORY + lanes_ - 1) / lanes_;
    reset();
  }

  void reset() {
    taps_ = TapSet<V>{};
    restart();
  }

  void restart() {
    filled_ = 0;
    beat_count_ = 0;
    suspects_.clear();
    pipe_.clear();
    history_[0].assign(MEQ_HISTORY, Cplx<V>{});
    history_[1].assign(MEQ_HISTORY, Cplx<V>{});
  }

  SymbolBeat<V> step(const SampleBeat<V>& in, const TapSet<V>& taps) {
    if (taps.valid) taps_ = taps;
    SymbolBeat<V> stage;
    if (in.valid) stage = filter(in);
    pipe_.push_back(stage);
    SymbolBeat<V> out;
    if (pipe_.size() > size_t(MEQ_LATENCY)) {
      out = pipe_.front();
      pipe_.pop_front();
    }
    return out;
  }

 private:
  SymbolBeat<V> filter(const SampleBeat<V>& in) {
    SymbolBeat<V> out;
    suspects_.push_back(in.suspect);
    while (int(suspects_.size()) > fill_ + 1) suspects_.pop_front();

    // x(j) for j = -23 .. 2P-1
    std::vector<Cplx<V>> x[2];
    for (int q = 0; q < 2; ++q) {
      x[q] = history_[q];
      for (int l = 0; l < lanes_; ++l) x[q].push_back(in.smp[q * lanes_ + l]);
      history_[q].assign(x[q].end() - MEQ_HISTORY, x[q].end());
    }
    if (filled_ < fill_) {
      ++filled_;
      return out;
    }

    int offset = std::max(-2, std::min(2, taps_.offset));
    const int elements = lanes_ + 14;
    std::vector<Cplx<V>> w[2];
    for (int q = 0; q < 2; ++q) {
      w[q].resize(elements);
      for (int e = 0; e < elements; ++e) w[q][e] = x[q][e + 2 * offset - 19 + MEQ_HISTORY];
    }

    out.valid = true;
    out.offset = offset;
    out.beat = beat_count_;
    beat_count_ = (beat_count_ + 1) % (SF_LEN / config_.spc);
    for (bool s : suspects_) out.suspect = out.suspect || s;
    out.sym.resize(2 * config_.spc);
    for (int p = 0; p < 2; ++p) {
      for (int n = 0; n < config_.spc; ++n) {
        V re = 0, im = 0;
        for (int q = 0; q < 2; ++q) {
          for (int k = 0; k < MEQ_TAPS; ++k) {
            const auto& h = taps_.tap[(2 * p + q) * MEQ_TAPS + k];
            const auto& v = w[q][2 * n + k];
            re += h.re * v.re - h.im * v.im;
            im += h.re * v.im + h.im * v.re;
          }
        }
        out.sym[p * config_.spc + n] = {A::rnd_sat(re, 9, 10), A::rnd_sat(im, 9, 10)};
      }
    }
    const int exported = 2 * grad_ + 14;
    out.window.resize(2 * exported);
    for (int q = 0; q < 2; ++q)
      for (int e = 0; e < exported; ++e) out.window[q * exported + e] = w[q][e];
    return out;
  }

  Config config_;
  int lanes_, grad_, fill_;
  TapSet<V> taps_;
  int filled_ = 0;
  int beat_count_ = 0;
  std::deque<bool> suspects_;
  std::vector<Cplx<V>> history_[2];
  std::deque<SymbolBeat<V>> pipe_;
};

}  // namespace dvk
