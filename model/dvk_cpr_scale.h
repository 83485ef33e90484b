// Scale normalization at the CPR's input: per-polarization gain from a decision-free power average
#pragma once
#include <cmath>
#include <cstdint>
#include <deque>
#include <vector>

#include "dvk_arith.h"
#include "dvk_ctl.h"
#include "dvk_meq.h"
#include "dvk_types.h"

namespace dvk {

constexpr int SCALE_W = 14;
constexpr int SCALE_ONE = 4096;
constexpr int SCALE_MAX = 16383;
constexpr int SCALE_BLOCK_LOG2 = 14;
constexpr int SCALE_DELAY = 16;  // gains of a block closed in clock c hold from clock c + 16 on

// mean power of the stream at the constellation scale, payload and known symbols
inline int scale_power(int mod) { return mod == MOD_64QAM ? 34632 : (mod == MOD_16QAM ? 33499 : 32768); }

// m_i = 2^h (1 + (f + 0.5) / 128) for i = 128 h + f
inline double scale_mantissa(int i) { return std::ldexp(1.0 + ((i & 127) + 0.5) / 128.0, i >> 7); }
inline int64_t scale_rsqrt(int i) { return int64_t(std::floor(65536.0 / std::sqrt(scale_mantissa(i)) + 0.5)); }
inline int64_t scale_sqrt(int i) { return int64_t(std::floor(32768.0 * std::sqrt(scale_mantissa(i)) + 0.5)); }

// table index and half exponent of a word of at least 8 bits
inline void scale_split(uint64_t x, int& index, int& half) {
  const int e = floor_log2(x);
  const int h = e & 1;
  index = 128 * h + int((x >> (e - 7)) & 127);
  half = (e - h) / 2;
}

// 4096 sqrt(T / (S / 2^14)) from the two tables, no divide
inline int64_t scale_gain_fixed(uint64_t sum, uint64_t target) {
  if (sum == 0 || floor_log2(sum) < 18) return SCALE_MAX;
  int i_s, j_s, i_t, j_t;
  scale_split(sum, i_s, j_s);
  scale_split(target, i_t, j_t);
  const int k = 12 + j_s - j_t;
  const int64_t a = (scale_sqrt(i_t) * scale_rsqrt(i_s) + (int64_t(1) << (k - 1))) >> k;
  return a > SCALE_MAX ? SCALE_MAX : a;
}

inline double scale_gain_float(double sum, double target) {
  if (sum <= 0) return SCALE_MAX;
  const double a = SCALE_ONE * std::sqrt(target / (sum / double(1 << SCALE_BLOCK_LOG2)));
  return a > SCALE_MAX ? SCALE_MAX : a;
}

template <class A>
class CprScale {
 public:
  using V = typename A::V;

  CprScale(const Config& config) : qam64_en_(config.qam64_en), block_(((1 << SCALE_BLOCK_LOG2) / config.spc)) {
    reset();
  }

  void reset() {
    previous_state_ = ST_IDLE;
    used_[0] = used_[1] = SCALE_ONE;
    restart();
  }

  void restart() {
    gain_[0] = gain_[1] = SCALE_ONE;
    sum_[0] = sum_[1] = 0;
    count_ = 0;
    pending_.clear();
  }

  // gain registers as the multiply used them in the clock of the last step()
  V used(int pol) const { return used_[pol]; }

  // One clock. Returns the beat after the multiply, with the gains of this clock. A block
  // closed here waits for targets() of the same clock.
  SymbolBeat<V> step(const SymbolBeat<V>& in, int mod, int seq_state, int64_t clock) {
    while (!pending_.empty() && pending_.front().clock <= clock) {
      const Update& u = pending_.front();
      if (u.ready)
        for (int p = 0; p < 2; ++p) gain_[p] = u.halve ? halfway(gain_[p], u.gain[p]) : u.gain[p];
      pending_.pop_front();
    }
    used_[0] = gain_[0];
    used_[1] = gain_[1];

    SymbolBeat<V> out = in;
    if (in.valid) {
      const int lanes = int(in.sym.size()) / 2;
      for (int i = 0; i < int(in.sym.size()); ++i) {
        const V a = gain_[i / lanes];
        out.sym[i] = {A::rnd_sat(in.sym[i].re * a, 12, 10), A::rnd_sat(in.sym[i].im * a, 12, 10)};
      }
    }

    // power of the input, counted beats only
    if (in.valid && !in.suspect) {
      const int lanes = int(in.sym.size()) / 2;
      for (int i = 0; i < int(in.sym.size()); ++i) {
        const V re = in.sym[i].re, im = in.sym[i].im;
        sum_[i / lanes] += re * re + im * im;
      }
      if (++count_ == block_) {
        Update u;
        u.clock = clock + SCALE_DELAY;
        u.closed = clock;
        u.mod = mod;
        u.halve = seq_state == ST_LOCKED;
        u.sum[0] = sum_[0];
        u.sum[1] = sum_[1];
        pending_.push_back(u);
        sum_[0] = sum_[1] = 0;
        count_ = 0;
      }
    }

    // entry to SIGNAL restarts the measure at the end of the clock
    const bool signal_entry = seq_state == ST_SIGNAL && previous_state_ != ST_SIGNAL;
    previous_state_ = seq_state;
    if (signal_entry) restart();
    return out;
  }

  // DMP sig_pow and noise_var (X, Y) and s_tb_swap as they are in the clock of the last step()
  void targets(const V sig_pow[2], const V noise_var[2], bool swap, int64_t clock) {
    if (pending_.empty() || pending_.back().closed != clock || pending_.back().ready) return;
    Update& u = pending_.back();
    for (int p = 0; p < 2; ++p) {
      const int f = p ^ int(swap);
      V noise = 0;
      if (A::real(sig_pow[f]) != 0) noise = 2 * (A::real(noise_var[f]) > SCALE_MAX ? V(SCALE_MAX) : noise_var[f]);
      const V target = V(power(u.mod)) + noise;
      if (A::exact)
        u.gain[p] = V(scale_gain_fixed(uint64_t(std::llround(A::real(u.sum[p]))),
                                       uint64_t(std::llround(A::real(target)))));
      else
        u.gain[p] = V(scale_gain_float(A::real(u.sum[p]), A::real(target)));
    }
    u.ready = true;
  }

 private:
  struct Update {
    int64_t clock = 0;   // first clock with the new gains
    int64_t closed = 0;  // clock of the closing beat
    int mod = 0;
    bool halve = false;  // closed in LOCKED
    bool ready = false;
    V sum[2] = {0, 0};
    V gain[2] = {0, 0};
  };

  // In LOCKED a block moves the gain only halfway to its measure. A full step, one block late, fed
  // the equalizer's gain wander back and left the gains alternating by about 2 % from block to block.
  static V halfway(V held, V measured) { return A::asr(held + measured + V(A::exact ? 1 : 0), 1); }

  int power(int mod) const {
    if (mod == 3) return scale_power(MOD_QPSK);
    if (mod == MOD_64QAM && !qam64_en_) return scale_power(MOD_16QAM);
    return scale_power(mod);
  }

  bool qam64_en_;
  int block_;
  int previous_state_ = 0;
  V gain_[2], used_[2];
  V sum_[2];
  int count_ = 0;
  std::deque<Update> pending_;
};

}  // namespace dvk
