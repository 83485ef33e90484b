// Carrier phase recovery: blind phase search, unwrapping, decisions for the equalizer update
#pragma once
#include <cmath>
#include <deque>
#include <vector>

#include "dvk_arith.h"
#include "dvk_foe.h"
#include "dvk_meq.h"
#include "dvk_types.h"

namespace dvk {

constexpr int CPR_HALF = 16;

template <class V>
struct DecisionBeat {
  bool valid = false;
  int beat = 0;
  std::vector<Cplx<V>> decision;  // pol * S + lane
  std::vector<Cplx<V>> phasor;
};

template <class A>
class Cpr {
 public:
  using V = typename A::V;

  struct Out {
    SymbolBeat<V> beat;
    bool res_valid = false;
    int res_phase = 0;
    DecisionBeat<V> dec;
  };

  explicit Cpr(const Config& config) : config_(config), spc_(config.spc) {
    phases_ = config.qam64_en ? 32 : 16;
    grad_ = std::min(spc_, 16);
    look_ = (CPR_HALF + spc_ - 1) / spc_;
    look_dec_ = (grad_ + 15) / spc_;
    const int lp = floor_log2(uint64_t(spc_));
    const int lb = floor_log2(uint64_t(phases_));
    dec_latency_ = 3 + (lp + 1) / 2 + 1 + (lb + 1) / 2;
    main_latency_ = dec_latency_ + 1 + (lp + 2) / 2 + 4;
    for (int b = 0; b < phases_; ++b) {
      int address = (((b - phases_ / 2) * 256 / phases_) % 1024 + 1024) % 1024;
      test_.push_back(foe_sincos(address));
    }
    reset();
  }

  void reset() {
    clock_ = 0;
    restart();
  }

  void restart() {
    history_.clear();
    count_ = 0;
    last_winner_[0] = last_winner_[1] = phases_ / 2;
    carry_[0] = carry_[1] = 0;
    applied_[0] = applied_[1] = 0;
    request_ = Slip{};
    unwrap_queue_.clear();
    pending_beats_.clear();
    main_queue_.clear();
    dec_queue_.clear();
  }

  Out step(const SymbolBeat<V>& in, const std::vector<Cplx<V>>& foe_phasor, int mod) {
    const int64_t c = clock_;
    if (in.valid) accept(in, foe_phasor, mod, c);

    // unwrap in its last clock, then the slip turn registered in the clock before
    while (!unwrap_queue_.empty() && unwrap_queue_.front().clock <= c) {
      unwrap(unwrap_queue_.front());
      unwrap_queue_.pop_front();
    }
    if (request_.valid) {
      carry_[request_.pol] = (carry_[request_.pol] + request_.turn) & 3;
      applied_[request_.pol] = (applied_[request_.pol] + request_.turn) & 3;
    }
    request_ = Slip{};

    Out out;
    while (!main_queue_.empty() && main_queue_.front().clock <= c) {
      out.beat = main_queue_.front().beat;
      out.res_valid = true;
      out.res_phase = main_queue_.front().res;
      main_queue_.pop_front();
    }
    while (!dec_queue_.empty() && dec_queue_.front().clock <= c) {
      out.dec = dec_queue_.front().dec;
      dec_queue_.pop_front();
    }
    ++clock_;
    return out;
  }

  // FRM slip request presented in the clock of the last step(), added to the carry at the end of the next
  void request_slip(bool valid, int pol, int turn) {
    request_ = Slip{};
    if (valid) request_ = {true, pol & 1, turn & 3};
  }

 private:
  struct Slip {
    bool valid = false;
    int pol = 0, turn = 0;
  };

  struct Unwrap {
    int64_t clock;
    int64_t index;
    std::vector<int> winners;  // pol * P + lane
  };

  struct Stored {
    SymbolBeat<V> beat;
    std::vector<Cplx<V>> phasor;
    int64_t index;                       // valid beats since reset
    std::vector<std::vector<int>> dist;  // [pol * P + lane][b]
    std::vector<std::vector<Cplx<int64_t>>> decision;
  };

  struct MainOut {
    int64_t clock;
    SymbolBeat<V> beat;
    int res;
  };

  struct DecOut {
    int64_t clock;
    DecisionBeat<V> dec;
  };

  int effective(int mod) const {
    if (mod == 3) return MOD_QPSK;
    if (mod == MOD_64QAM && !config_.qam64_en) return MOD_16QAM;
    return mod;
  }

  void accept(const SymbolBeat<V>& in, const std::vector<Cplx<V>>& foe_phasor, int mod_in, int64_t c) {
    const int mod = effective(mod_in);
    const int levels = 1 << dim_bits(mod);
    const int d = grid_step(mod);
    const int shift = mod == MOD_64QAM ? 3 : (mod == MOD_16QAM ? 4 : 5);
    Stored s;
    s.beat = in;
    s.phasor = foe_phasor;
    s.index = count_++;
    s.dist.assign(2 * spc_, std::vector<int>(phases_));
    s.decision.assign(2 * spc_, std::vector<Cplx<int64_t>>(phases_));
    for (int i = 0; i < 2 * spc_; ++i) {
      // the search works on integer words in both builds
      int64_t x = std::llround(A::real(in.sym[i].re)), y = std::llround(A::real(in.sym[i].im));
      for (int b = 0; b < phases_; ++b) {
        int64_t ri = floor_shift(x * test_[b].re + y * test_[b].im, 10);
        int64_t rq = floor_shift(y * test_[b].re - x * test_[b].im, 10);
        int64_t ei, eq, li, lq;
        slice(ri, levels, d, li, ei);
        slice(rq, levels, d, lq, eq);
        int64_t ai = std::min<int64_t>((ei >= 0 ? ei : -ei - 1) >> shift, 7);
        int64_t aq = std::min<int64_t>((eq >= 0 ? eq : -eq - 1) >> shift, 7);
        s.dist[i][b] = int(std::min<int64_t>(ai * ai + aq * aq, 63));
        s.decision[i][b] = {li * d, lq * d};
      }
    }
    history_.push_back(s);
    while (int(history_.size()) > look_ + look_dec_ + 3) history_.pop_front();

    const int64_t newest = s.index;
    if (newest - look_dec_ >= 0) decide(newest - look_dec_, c);
    if (newest - look_ >= 0) main_output(newest - look_, c);
  }

  static void slice(int64_t r, int levels, int d, int64_t& level, int64_t& error) {
    int64_t i = (r >= 0 ? r / (2 * d) : -((-r + 2 * d - 1) / (2 * d))) + levels / 2;
    i = clamp(i, 0, levels - 1);
    level = 2 * i - (levels - 1);
    error = r - level * d;
  }

  const Stored* find(int64_t index) const {
    for (const auto& s : history_)
      if (s.index == index) return &s;
    return nullptr;
  }

  // winner of the 33-symbol window centred on lane j of beat m, polarization p
  int winner(int64_t m, int p, int j) const {
    std::vector<int> sum(phases_, 0);
    for (int k = -CPR_HALF; k <= CPR_HALF; ++k) {
      int64_t g = m * spc_ + j + k;
      if (g < 0) continue;
      const Stored* s = find(g / spc_);
      if (!s) continue;
      for (int b = 0; b < phases_; ++b) sum[b] += s->dist[p * spc_ + int(g % spc_)][b];
    }
    int best = 0;
    for (int b = 1; b < phases_; ++b)
      if (sum[b] < sum[best]) best = b;
    return best;
  }

  void decide(int64_t m, int64_t c) {
    const Stored* s = find(m);
    DecisionBeat<V> dec;
    dec.valid = true;
    dec.beat = s->beat.beat;
    dec.decision.resize(2 * grad_);
    dec.phasor.resize(2 * grad_);
    for (int p = 0; p < 2; ++p) {
      for (int j = 0; j < grad_; ++j) {
        int b = winner(m, p, j);
        const auto& dv = s->decision[p * spc_ + j][b];
        dec.decision[p * grad_ + j] = {V(dv.re), V(dv.im)};
        const auto& f = s->phasor[j];
        const auto& t = test_[b];
        dec.phasor[p * grad_ + j] = {A::rnd_sat(f.re * V(t.re) + f.im * V(t.im), 10, 12),
                                     A::rnd_sat(f.im * V(t.re) - f.re * V(t.im), 10, 12)};
      }
    }
    dec_queue_.push_back({c + dec_latency_, dec});
  }

  // winners now, unwrap in its last clock so that a slip turn can reach the carry
  void main_output(int64_t m, int64_t c) {
    Unwrap u;
    u.clock = c + main_latency_ - 5;
    u.index = m;
    u.winners.resize(2 * spc_);
    for (int p = 0; p < 2; ++p)
      for (int j = 0; j < spc_; ++j) u.winners[p * spc_ + j] = winner(m, p, j);
    SymbolBeat<V> beat = find(m)->beat;
    for (int64_t k = m - look_; k <= m + look_; ++k) {
      const Stored* o = k >= 0 ? find(k) : nullptr;
      if (o && o->beat.suspect) beat.suspect = true;
    }
    pending_beats_.push_back(beat);
    unwrap_queue_.push_back(u);
  }

  void unwrap(const Unwrap& u) {
    SymbolBeat<V> beat = pending_beats_.front();
    pending_beats_.pop_front();
    const SymbolBeat<V> source = beat;
    beat.turn = applied_[0] | applied_[1] << 2;
    int res = 0;
    for (int p = 0; p < 2; ++p) {
      for (int j = 0; j < spc_; ++j) {
        int b = u.winners[p * spc_ + j];
        int delta = b - last_winner_[p];
        int step = delta < -phases_ / 2 ? 1 : (delta > phases_ / 2 ? -1 : 0);
        carry_[p] = (carry_[p] + step + 4) % 4;
        last_winner_[p] = b;
        int q = carry_[p];
        int t = (b + phases_ * q) % (4 * phases_);
        if (p == 0 && j == 0) {
          int64_t phase = (((t - phases_ / 2) % (4 * phases_)) + 4 * phases_) % (4 * phases_);
          res = int(int16_t(uint16_t(phase * 65536 / (4 * phases_))));
        }
        int64_t xi = std::llround(A::real(source.sym[p * spc_ + j].re));
        int64_t xq = std::llround(A::real(source.sym[p * spc_ + j].im));
        int64_t ri = xi, rq = xq;
        for (int r = 0; r < q; ++r) {
          int64_t keep = ri;
          ri = rq;
          rq = -keep;
        }
        const auto& tp = test_[b];
        beat.sym[p * spc_ + j] = {A::rnd_sat(V(ri * tp.re + rq * tp.im), 10, 10),
                                  A::rnd_sat(V(rq * tp.re - ri * tp.im), 10, 10)};
      }
    }
    main_queue_.push_back({u.clock + 5, beat, res});
  }

  Config config_;
  int spc_, phases_, grad_, look_, look_dec_, dec_latency_, main_latency_;
  std::vector<Cplx<int64_t>> test_;
  int64_t clock_ = 0;
  std::deque<Stored> history_;
  int64_t count_ = 0;
  int last_winner_[2], carry_[2];
  int applied_[2] = {0, 0};  // A_p
  Slip request_;
  std::deque<Unwrap> unwrap_queue_;
  std::deque<SymbolBeat<V>> pending_beats_;
  std::deque<MainOut> main_queue_;
  std::deque<DecOut> dec_queue_;
};

}  // namespace dvk
