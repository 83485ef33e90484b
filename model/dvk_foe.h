// Frequency offset estimator: coarse 4th-power estimate, fine loop, parallel phase ramp
#pragma once
#include <cmath>
#include <deque>
#include <vector>

#include "dvk_arith.h"
#include "dvk_meq.h"
#include "dvk_types.h"

namespace dvk {

constexpr int FOE_LATENCY = 2;
constexpr int FOE_RAMP = 4;

// cosine and sine of 2 pi a / 1024, 1024 for 1.0
inline Cplx<int64_t> foe_sincos(int address) {
  auto c = [](int i) { return int64_t(std::lround(1024.0 * std::cos(2.0 * M_PI * i / 1024.0))); };
  auto s = [](int i) { return int64_t(std::lround(1024.0 * std::sin(2.0 * M_PI * i / 1024.0))); };
  int q = (address >> 8) & 3, i = address & 255;
  switch (q) {
    case 0: return {c(i), s(i)};
    case 1: return {-s(i), c(i)};
    case 2: return {-c(i), -s(i)};
    default: return {s(i), -c(i)};
  }
}

inline int64_t foe_atan(int i) { return std::lround(std::ldexp(std::atan(std::ldexp(1.0, -i)), 18) / (2.0 * M_PI)); }

template <class A>
class Foe {
 public:
  using V = typename A::V;

  struct Out {
    SymbolBeat<V> beat;
    std::vector<Cplx<V>> phasor;  // gradient lanes
    int fo_est = 0;
    bool fo_done = false;
  };

  explicit Foe(const Config& config) : config_(config), spc_(config.spc) {
    l2_ = floor_log2(uint64_t(2 * spc_));
    reset();
  }

  void reset() {
    clock_ = 0;
    restart();
  }

  void restart() {
    freq_ = 0;
    ofs_ = 0;
    nco_phase_ = nco_freq_ = nco_ofs_ = 0;
    base_ = 0;
    steps_.assign(spc_, 0);
    ramp_.assign(spc_, 0);
    phasor_.assign(spc_, Cplx<V>{V(1024), V(0)});
    pipe_.clear();
    sums_.clear();
    state_ = IDLE;
    res_seen_ = false;
  }

  // One clock: symbols, sequencer state, coarse length, residual word, correction pulse.
  Out step(const SymbolBeat<V>& in, int seq_state, int foe_len, bool res_valid, int res_phase, bool corr_valid,
           bool corr_sign) {
    Out out = present();
    advance(in, seq_state, foe_len, res_valid, res_phase, corr_valid, corr_sign);
    return out;
  }

  // outputs of this clock, which depend on no input of this clock
  Out present() {
    const int64_t c = clock_;
    Out out;
    out.fo_est = int(freq_ >> 12);
    if (out.fo_est >= (1 << 19)) out.fo_est -= 1 << 20;
    out.fo_done = state_ == DONE;
    while (!pipe_.empty() && pipe_.front().clock <= c) {
      out.beat = pipe_.front().beat;
      out.phasor = pipe_.front().phasor;
      pipe_.pop_front();
    }
    return out;
  }

  void advance(const SymbolBeat<V>& in, int seq_state, int foe_len, bool res_valid, int res_phase, bool corr_valid,
               bool corr_sign) {
    const int64_t c = clock_;

    // derotate with the phasors that are ready, then advance the ramp
    if (in.valid) {
      SymbolBeat<V> beat = in;
      for (int p = 0; p < 2; ++p) {
        for (int k = 0; k < spc_; ++k) {
          const auto& x = in.sym[p * spc_ + k];
          const auto& ph = phasor_[k];
          beat.sym[p * spc_ + k] = {A::rnd_sat(x.re * ph.re - x.im * ph.im, 10, 10),
                                    A::rnd_sat(x.re * ph.im + x.im * ph.re, 10, 10)};
        }
      }
      std::vector<Cplx<V>> lanes(phasor_.begin(), phasor_.begin() + std::min(spc_, 16));
      pipe_.push_back({c + FOE_LATENCY, beat, lanes});
      advance_ramp();
      coarse_input(in, c);
    }

    coarse_clock(c, seq_state, foe_len);

    // one change of freq_reg per clock: coarse load, correction, residual
    const bool fine = seq_state >= 6 && seq_state <= 9;
    if (load_now_) {
      freq_ = uint32_t(cordic_z_ & 0xFFFFF) << 12;
      load_now_ = false;
    } else if (corr_valid) {
      freq_ += corr_sign ? uint32_t(0) - (uint32_t(1) << 30) : (uint32_t(1) << 30);
    } else if (res_valid && fine) {
      int64_t e = int64_t(int16_t(res_phase));
      int64_t d = res_seen_ ? int64_t(int16_t(uint16_t(res_phase - res_last_))) : 0;
      // a step over an eighth of a turn is a quadrant slip of the phase search
      if (d > 8192 || d < -8192) d = 0;
      freq_ += uint32_t(floor_shift(e * 4 + d * 1024, floor_log2(uint64_t(spc_))));
      ofs_ = uint32_t(int64_t(ofs_) + floor_shift(e, 2)) & 0xFFFFF;
    }

    // the previous residual word, also when it lost
    if (res_valid && fine) {
      res_last_ = res_phase;
      res_seen_ = true;
    }
    if (!fine) res_seen_ = false;
    ++clock_;
  }

 private:
  enum { IDLE, ACC, ANGLE, DONE };

  struct Flight {
    int64_t clock;
    SymbolBeat<V> beat;
    std::vector<Cplx<V>> phasor;
  };

  void advance_ramp() {
    const uint32_t mask = 0xFFFFF;
    for (int k = 0; k < spc_; ++k) {
      auto t = foe_sincos(int((ramp_[k] >> 10) & 0x3FF));
      phasor_[k] = {V(t.re), V(-t.im)};
    }
    for (int k = 0; k < spc_; ++k) ramp_[k] = (base_ + steps_[k]) & mask;
    base_ = (nco_phase_ + nco_ofs_) & mask;
    for (int k = 0; k < spc_; ++k) steps_[k] = (uint32_t(k) * nco_freq_) & mask;
    nco_phase_ = (nco_phase_ + uint32_t(spc_) * nco_freq_) & mask;
    nco_freq_ = (freq_ >> 12) & mask;
    nco_ofs_ = ofs_;
  }

  // beat sum of the 4th-power correlation, on the FOE input
  void coarse_input(const SymbolBeat<V>& in, int64_t c) {
    if (state_ != ACC || taken_ >= target_ || in.suspect) return;
    ++taken_;
    int64_t sum_re = 0, sum_im = 0;
    for (int p = 0; p < 2; ++p) {
      std::vector<Cplx<int64_t>> z(spc_);
      for (int k = 0; k < spc_; ++k) {
        int64_t i = int64_t(in.sym[p * spc_ + k].re), q = int64_t(in.sym[p * spc_ + k].im);
        int64_t a = Fixed::rnd_sat(i * i - q * q, 6, 14), b = Fixed::rnd_sat(2 * i * q, 6, 14);
        z[k] = {Fixed::rnd_sat(a * a - b * b, 8, 16), Fixed::rnd_sat(2 * a * b, 8, 16)};
      }
      for (int k = 1; k < spc_; ++k) {
        int64_t wr = z[k].re * z[k - 1].re + z[k].im * z[k - 1].im;
        int64_t wi = z[k].im * z[k - 1].re - z[k].re * z[k - 1].im;
        sum_re += Fixed::rnd_sat(wr, 14, 14);
        sum_im += Fixed::rnd_sat(wi, 14, 14);
      }
    }
    sums_.push_back({c + 9 + l2_, sum_re, sum_im});
  }

  void coarse_clock(int64_t c, int seq_state, int foe_len) {
    if (seq_state != 5) {
      state_ = IDLE;
      sums_.clear();
      return;
    }
    switch (state_) {
      case IDLE:
        state_ = ACC;
        acc_re_ = acc_im_ = 0;
        taken_ = added_ = 0;
        target_ = 1 << std::min(foe_len, 10);
        break;
      case ACC:
        while (!sums_.empty() && sums_.front().clock <= c) {
          acc_re_ += sums_.front().re;
          acc_im_ += sums_.front().im;
          sums_.pop_front();
          if (++added_ == target_) {
            state_ = ANGLE;
            angle_clock_ = 0;
          }
        }
        break;
      case ANGLE:
        if (++angle_clock_ == 34) {
          cordic();
          load_now_ = true;
          state_ = DONE;
        }
        break;
      default:
        break;
    }
  }

  void cordic() {
    int64_t x = floor_shift(acc_re_, 2), y = floor_shift(acc_im_, 2), z = 0;
    if (x < 0) {
      z = y >= 0 ? (1 << 17) : -(1 << 17);
      x = -x;
      y = -y;
    }
    for (int i = 0; i < 16; ++i) {
      int64_t xs = floor_shift(x, i), ys = floor_shift(y, i);
      if (y >= 0) {
        x += ys;
        y -= xs;
        z += foe_atan(i);
      } else {
        x -= ys;
        y += xs;
        z -= foe_atan(i);
      }
    }
    cordic_z_ = z;
  }

  struct Sum {
    int64_t clock, re, im;
  };

  Config config_;
  int spc_, l2_;
  int64_t clock_ = 0;
  uint32_t freq_ = 0, ofs_ = 0;
  uint32_t nco_phase_ = 0, nco_freq_ = 0, nco_ofs_ = 0, base_ = 0;
  std::vector<uint32_t> steps_, ramp_;
  std::vector<Cplx<V>> phasor_;
  std::deque<Flight> pipe_;
  std::deque<Sum> sums_;
  int state_ = IDLE;
  int taken_ = 0, added_ = 0, target_ = 1, angle_clock_ = 0;
  int64_t acc_re_ = 0, acc_im_ = 0, cordic_z_ = 0;
  bool load_now_ = false;
  int res_last_ = 0;
  bool res_seen_ = false;
};

}  // namespace dvk
